// 64-bit event counter with a synchronous clear.
module sav_csr_counter #(
    parameter int unsigned IncrementWidth = 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      counter_clear_i,
    input  logic [IncrementWidth-1:0] counter_increment_i,
    output logic [              63:0] counter_value_o
);

  logic [63:0] count_q;
  logic        count_enable;

  // A clear wins over an increment in the same cycle.
  assign count_enable = counter_clear_i || (counter_increment_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_enable) begin
      count_q <= counter_clear_i ? '0 : count_q + 64'(counter_increment_i);
    end
  end

  assign counter_value_o = count_q;

endmodule
