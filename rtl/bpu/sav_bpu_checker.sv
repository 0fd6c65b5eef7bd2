// Assertions on the BPU push, init-done, RAS and back-end protocol.
// verilator lint_off SYNCASYNCNET
// The reset is sampled by disable iff as well as released to the flops.
module sav_bpu_checker
  import sav_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_done_i,
    input logic                     push_valid_i,
    input logic                     ftq_ready_i,
    input logic                     redirect_valid_i,
    input logic                     commit_valid_i,
    input logic                     lookup_valid_i,
    input logic [RasIndexWidth-1:0] ras_top_i
);

  // FTQ PUSH
  assert_push_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> ftq_ready_i);

  assert_push_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> init_done_i);

  assert_lookup_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> init_done_i);

  // INIT-DONE
  assert_init_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_i |=> init_done_i);

  // RAS INDEX
  assert_ras_top_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      ras_top_i
  ) && (32'(ras_top_i) < RasDepth));

  // BACK-END PROTOCOL
  assert_redirect_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_valid_i |-> init_done_i);

  assert_commit_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_i |-> init_done_i);

endmodule
