module sav_gshare_cover
  import sav_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           read_i,
    input logic [GshareRowIndexWidth-1:0] read_row_i,
    input logic                           write_i,
    input logic [GshareRowIndexWidth-1:0] write_row_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); train_and_predict_one_row :
  cover property (read_i && write_i && (read_row_i == write_row_i));

endmodule
