// One-read one-write RAM wrapper that forwards a write to a read of the same row.
module sav_ram_1r1w_forward #(
    parameter int unsigned Depth      = 128,
    parameter int unsigned Width      = 64,
    parameter bit          ForceMacro = 1'b0  // macros even at 4,096 bits or less
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     read_i,
    input  logic [$clog2(Depth)-1:0] read_addr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] write_addr_i,
    input  logic [        Width-1:0] wdata_i
);

  logic [Width-1:0] ram_rdata;
  logic             collision;
  logic             forward_q;
  logic [Width-1:0] forward_data_q;

  sav_ram_1r1w #(
      .Depth     (Depth),
      .Width     (Width),
      .ForceMacro(ForceMacro)
  ) u_ram (
      .clk_i       (clk_i),
      .read_i      (read_i),
      .read_addr_i (read_addr_i),
      .rdata_o     (ram_rdata),
      .write_i     (write_i),
      .write_addr_i(write_addr_i),
      .wdata_i     (wdata_i)
  );

  // SAME-ROW FORWARDING
  // The macro returns unknown data for a row written in the read cycle, so the write data is
  // kept and returned in its place.
  assign collision = read_i && write_i && (read_addr_i == write_addr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else if (read_i) begin
      forward_q <= collision;
    end
  end

  always_ff @(posedge clk_i) begin
    if (collision) begin
      forward_data_q <= wdata_i;
    end
  end

  assign rdata_o = forward_q ? forward_data_q : ram_rdata;

endmodule
