// Two-cycle predecoder of one 64-byte line for the probe walk.
module sav_predec
  import sav_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          bpu_predec_valid_i,
    input  predec_chunk_t bpu_predec_chunk_i,
    output logic          predec_bpu_valid_o,
    output predec_line_t  predec_bpu_line_o
);
endmodule
