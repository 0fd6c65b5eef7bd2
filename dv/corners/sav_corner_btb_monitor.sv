// Copies the BTB write handshake into the corner package.
module sav_corner_btb_monitor
  import sav_pkg::*;
  import sav_bpu_pkg::*;
(
    input logic       clk_i,
    input logic       write_valid_i,
    input btb_write_t write_i,
    input logic       write_ready_i
);

  always_comb begin
    sav_corner_pkg::btb_write_seen = write_valid_i && write_ready_i;
    sav_corner_pkg::btb_write_offered = write_valid_i;
    sav_corner_pkg::btb_write_value = write_i;
  end

endmodule
