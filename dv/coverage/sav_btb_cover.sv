module sav_btb_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic fifo_hit,
    input logic promotion_push,
    input logic promotion_write,
    input logic queue_push,
    input logic queue_drop,
    input logic head_valid,
    input logic same_set,
    input logic head_forced,
    input logic far_hit,
    input logic far_write,
    input logic far_fifo_write
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); fifo_hit_seen :
  cover property (fifo_hit);
  fifo_promotion_queued :
  cover property (promotion_push);
  fifo_promotion_written :
  cover property (promotion_write);
  write_queue_same_set :
  cover property (queue_push && head_valid && same_set);
  write_queue_drop :
  cover property (queue_drop);
  write_forced :
  cover property (head_forced);

  // FAR TARGETS
  far_target_hit :
  cover property (far_hit);
  far_target_written :
  cover property (far_write);
  far_target_written_by_fifo :
  cover property (far_fifo_write);

endmodule
