module sav_cov_file (
    input logic clk_i,
    input logic rst_ni
);
  import "DPI-C" function void sav_cov_file_name();
  import "DPI-C" function void sav_cov_zero();

  initial sav_cov_file_name();

  // Counts from before the reset reached every flop come from random initial state. They can
  // be cleared on the third clock edge with reset held (see sav_cov_zero).
  int unsigned reset_edges = 0;

  always @(posedge clk_i) begin
    if (!rst_ni && (reset_edges < 3)) begin
      reset_edges++;
      if (reset_edges == 3) sav_cov_zero();
    end
  end
endmodule
