// Assertions on the BPU push, init-done, RAS and back-end protocol.
// verilator lint_off SYNCASYNCNET
// The reset is sampled by disable iff as well as released to the flops.
module sav_bpu_checker
  import sav_pkg::*;
#(
    parameter bit          UseTage = 1'b0,
    parameter int unsigned IdWidth = 5
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            init_done_i,
    input logic                                            push_valid_i,
    input logic                                            ftq_ready_i,
    input logic                                            redirect_valid_i,
    input logic                                            commit_valid_i,
    input logic                                            commit_last_i,
    input block_id_t                                       commit_block_i,
    input logic                                            lookup_valid_i,
    input logic             [           RasIndexWidth-1:0] ras_top_i,
    input vaddr_t                                          ras_top_value_i,
    input vaddr_t                                          ras_stack_top_i,
    input logic                                            walk_start_i,
    input logic                                            walk_idle_i,
    input logic                                            walk_active_i,
    input logic                                            walk_result_valid_i,
    input logic                                            walk_req_valid_i,
    input icache_walk_req_t                                walk_req_i,
    input logic                                            walk_req_ready_i,
    input logic                                            walk_resp_valid_i,
    input logic                                            xlate_req_valid_i,
    input xlate_req_t                                      xlate_req_i,
    input logic                                            xlate_req_ready_i,
    input logic                                            flush_i,
    input logic                                            btb_far_write_i,
    input logic                                            fifo_push_far_i,
    // sav_tage
    input logic                                            tage_accept_i,
    input logic                                            tage_result_valid_i,
    input logic             [                 IdWidth-1:0] tage_result_id_i,
    input block_id_t                                       tail_id_i,
    input logic             [sav_tage_pkg::ErrorWidth-1:0] tage_error_i
);

  // SAV_TAGE USE
  // Every kept prediction is the one of the block that takes the FTQ tail,
  // and the BPU never breaks sav_tage's protocol.
  if (UseTage) begin : g_tage
    logic [IdWidth:0] oldest_block_q;  // oldest FTQ block not yet committed

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        oldest_block_q <= '0;
      end else if (commit_valid_i && commit_last_i) begin
        oldest_block_q <= commit_block_i[IdWidth:0] + 1'b1;
      end
    end

    assert_tage_accept_is_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tage_accept_i |->
        tage_result_valid_i && (tage_result_id_i == tail_id_i[IdWidth-1:0]));

    // The tail slot still belongs to the oldest block while its commit has
    // not gone past the port, the commit cycle itself included.
    assert_tage_accept_not_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tage_accept_i |->
        ((tail_id_i[IdWidth:0] - oldest_block_q) != {1'b1, {IdWidth{1'b0}}}));

    assert_tage_no_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tage_error_i == '0);
  end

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

  assert_ras_top_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ras_top_value_i == ras_stack_top_i);

  // BACK-END PROTOCOL
  assert_redirect_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_valid_i |-> init_done_i);

  assert_commit_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_i |-> init_done_i);

  // FAR-TARGET TABLE
  // A far FIFO push never meets the far write of the BTB's write register.
  assert_one_far_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push_far_i |-> !btb_far_write_i);

  // PROBE WALK
  assert_walk_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_start_i |-> walk_idle_i);

  assert_walk_active_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_start_i |-> !walk_active_i);

  assert_no_push_during_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (push_valid_i && walk_active_i) |-> walk_result_valid_i);

  // One line request in flight: both responses come back before the next
  logic [1:0] walk_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_due_q <= '0;
    end else if (walk_req_valid_i && walk_req_ready_i) begin
      walk_due_q <= 2'd2;
    end else if (walk_resp_valid_i && (walk_due_q != '0)) begin
      walk_due_q <= walk_due_q - 1'b1;
    end
  end

  assert_walk_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_req_valid_i |-> (walk_due_q == '0));

  assert_walk_no_extra_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_resp_valid_i |-> (walk_due_q != '0));

  assert_walk_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (walk_req_valid_i && !walk_req_ready_i && !flush_i) |=> walk_req_valid_i && $stable(
      walk_req_i
  ));

  assert_xlate_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (xlate_req_valid_i && !xlate_req_ready_i && !flush_i) |=>
      xlate_req_valid_i && $stable(
      xlate_req_i
  ));

  assert_xlate_demand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xlate_req_valid_i |-> !xlate_req_i.prefetch);

  assert_walk_req_only_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (walk_req_valid_i || xlate_req_valid_i) |-> walk_active_i);

endmodule
