// Copies the BTB write queue's drop into the corner package.
module sav_corner_wq_monitor
  import sav_pkg::*;
  import sav_bpu_pkg::*;
(
    input logic     clk_i,
    input logic     push_valid_i,
    input btb_set_t push_set_i,
    input btb_tag_t push_tag_i,
    input logic     push_drop_i,
    input int       count_i
);

  always_comb begin
    sav_corner_pkg::queue_drop = push_valid_i && push_drop_i;
    sav_corner_pkg::queue_drop_set = push_set_i;
    sav_corner_pkg::queue_drop_tag = push_tag_i;
    sav_corner_pkg::queue_count = count_i;
  end

endmodule
