// Binds the BPU and walk checkers.
bind sav_bpu sav_bpu_checker #(
    .UseTage(UseTage),
    .IdWidth(IdWidth)
) u_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (bpu_top_init_done_o),
    .push_valid_i       (bpu_ftq_push_valid_o),
    .ftq_ready_i        (ftq_bpu_ready_i),
    .redirect_valid_i   (be_bpu_redirect_valid_i),
    .commit_valid_i     (be_bpu_commit_valid_i),
    .commit_last_i      (be_bpu_commit_i.last),
    .commit_block_i     (be_bpu_commit_i.block_id),
    .lookup_valid_i     (bpu_btb_lookup_valid),
    .ras_top_i          (ras_top.top),
    .ras_top_value_i    (ras_top.value),
    .ras_stack_top_i    (u_ras.stack_q[ras_top.top]),
    .walk_start_i       (bpu_walk_start),
    .walk_idle_i        (walk_bpu_idle),
    .walk_active_i      (bpu_pfe_walk_active_o),
    .walk_result_valid_i(walk_bpu_result_valid),
    .walk_req_valid_i   (bpu_icache_walk_valid_o),
    .walk_req_i         (bpu_icache_walk_o),
    .walk_req_ready_i   (icache_bpu_walk_ready_i),
    .walk_resp_valid_i  (icache_bpu_walk_resp_valid_i),
    .xlate_req_valid_i  (bpu_xlate_req_valid_o),
    .xlate_req_i        (bpu_xlate_req_o),
    .xlate_req_ready_i  (xlate_bpu_req_ready_i),
    .flush_i            (bpu_walk_abort),
    .btb_far_write_i    (u_btb.bpu_far_write),
    .fifo_push_far_i    (bpu_btb_fifo_push_valid && walk_btb_fifo_entry.far_target),
    .tage_accept_i      (bpu_tage_result_accept),
    .tage_result_valid_i(tage_bpu_result_valid),
    .tage_result_id_i   (tage_bpu_result_id),
    .tail_id_i          (ftq_bpu_tail_id_i),
    .tage_error_i       (tage_bpu_error)
);

bind sav_bpu_walk sav_bpu_walk_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .result_valid_i(walk_bpu_result_valid_o),
    .result_state_i(state_q == WALK_RESULT),
    .idle_i(walk_bpu_idle_o),
    .idle_state_i((state_q == WALK_IDLE) && !active_q),
    .lookup_ok_i(walk_bpu_lookup_ok_o),
    .lookup_ok_state_i((state_q == WALK_IDLE) || (((state_q == WALK_RESULT) ||
                        (state_q == WALK_FILL)) && !(|branch_mask_q) && !fifo_valid_q)),
    .install_valid_i(walk_btb_install_valid_o),
    .install_state_i(install_pending_q && (state_q == WALK_FILL))
);
