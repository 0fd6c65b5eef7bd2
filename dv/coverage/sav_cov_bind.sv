// UNIT TOPS
// Each unit testbench holds one of these, and each DPI call acts only once.
bind sav_ftq sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
bind sav_fetch sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
bind sav_icache sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
bind sav_predec sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
bind sav_btb sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
bind sav_bpu sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
bind sav_pfe sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
bind sav_csr sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

// COVER POINTS
bind sav_icache sav_icache_cover #(
    .MshrCount(MshrCount),
    .PbLines  (PbLines),
    .FtqDepth (FtqDepth)
) u_sav_icache_cover (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .be_icache_redirect_valid_i(be_icache_redirect_valid_i),
    .be_icache_redirect_i      (be_icache_redirect_i),
    .fetch_icache_kill_i       (fetch_icache_kill_i),
    .ftq_icache_fetch_id_i     (ftq_icache_fetch_id_i),
    .fetch_icache_req_valid_i  (fetch_icache_req_valid_i),
    .icache_fetch_req_ready_o  (icache_fetch_req_ready_o),
    .icache_fetch_resp_valid_o (icache_fetch_resp_valid_o),
    .pfe_icache_probe_valid_i  (pfe_icache_probe_valid_i),
    .icache_pfe_probe_ready_o  (icache_pfe_probe_ready_o),
    .icache_pfe_pb_full_o      (icache_pfe_pb_full_o),
    .icache_pfe_demand_miss_o  (icache_pfe_demand_miss_o),
    .ace_icache_ac_valid_i     (ace_icache_ac_valid_i),
    .ace_icache_ac_i           (ace_icache_ac_i),
    .icache_ace_ac_ready_o     (icache_ace_ac_ready_o),
    .icache_ace_cr_valid_o     (icache_ace_cr_valid_o),
    .icache_ace_cr_o           (icache_ace_cr_o),
    .ace_icache_cr_ready_i     (ace_icache_cr_ready_i),
    .ace_icache_r_valid_i      (ace_icache_r_valid_i),
    .ace_icache_r_i            (ace_icache_r_i),
    .snoop_kill                (u_lookup.snoop_kill_l1),
    .snoop_held                (u_lookup.lookup_snoop_held_o),
    .array_hit                 (u_lookup.array_hit),
    .pb_hit                    (u_lookup.pb_hit),
    .mshr_hit                  (u_lookup.mshr_hit),
    .mshr_usable               (u_lookup.mshr_usable),
    .mshr_index                (u_lookup.mshr_index),
    .fetch_lookup              (u_lookup.fetch_l1),
    .walk_lookup               (u_lookup.walk_l1),
    .lookup_line               (u_lookup.l1_line_q),
    .probe_retry               (u_lookup.probe_retry),
    .retry_issue               (u_lookup.retry_issue),
    .memo_set_install          (u_lookup.memo_valid_q && u_lookup.move_into_memo_set),
    .snoop_first_stage         (snoop_lookup_valid),
    .retry_valid               (u_lookup.retry_valid_q),
    .probe_first               (u_lookup.probe_first),
    .prefetched_array_hit      (u_lookup.fetch_array && u_lookup.array_hit_prefetched),
    .fetch_pb_slot             (u_lookup.pb_slot),
    .lookup_renew              (lookup_renew),
    .probe_mshr_hit            (mshr_lookup_hit[1]),
    .probe_mshr_index          (mshr_lookup_hit_index[1]),
    .probe_pb_hit              (pb_lookup_hit[1]),
    .probe_pb_slot             (pb_lookup_hit_slot[1]),
    .lookup_probes             (lookup_probes),
    .fetch_beat_now            (|u_lookup.beat_now),
    .lookup_mshr_join_valid    (lookup_mshr_join_valid),
    .lookup_mshr_join_index    (lookup_mshr_join_index),
    .lookup_mshr_join_demand   (lookup_mshr_join_demand),
    .lookup_mshr_join_walk     (lookup_mshr_join_walk),
    .lookup_mshr_alloc_valid   (lookup_mshr_alloc_valid),
    .lookup_mshr_alloc_walk    (lookup_mshr_alloc_walk),
    .lookup_pb_promote         (lookup_pb_promote),
    .lookup_fence              (lookup_fence),
    .lookup_move_keep          (lookup_move_keep),
    .mshr_valid                (mshr_valid),
    .mshr_prefetch             (mshr_prefetch),
    .mshr_fresh                (mshr_fresh),
    .mshr_demand               (mshr_demand),
    .mshr_poison               (mshr_poison),
    .mshr_received             (mshr_received),
    .pb_valid                  (pb_valid),
    .pb_unread                 (pb_unread),
    .pb_block                  (pb_block),
    .pb_prefetched             (pb_prefetched),
    .pb_promote                (pb_promote),
    .pb_no_room                (pb_no_room),
    .fill_move_valid           (fill_move_valid),
    .pb_insert                 (fill_pb_insert),
    .pb_insert_unread          (fill_pb_insert_unread),
    .fill_move_pb              (fill_move_pb),
    .fill_move_index           (fill_move_index),
    .fill_lookup_force         (fill_lookup_force),
    .install_write             (install_write),
    .move_line                 (move_line)
);

bind sav_bpu_walk sav_walk_cover u_sav_walk_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .scan       (state_q == WALK_SCAN),
    .any_branch (any_branch),
    .last_line  (last_line),
    .line_count (line_count_q),
    .xlate_fault(xlate_fault),
    .line_error (line_error),
    .abort      (bpu_walk_abort_i),
    .walking    (walking),
    .line_fire  (line_fire),
    .carry_valid(carry_valid_q),
    .next_page  (next_page),
    .fifo_push  (walk_btb_fifo_valid_o && btb_walk_fifo_ready_i)
);

bind sav_btb sav_btb_cover u_sav_btb_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fifo_hit       (btb_bpu_fifo_hit_o),
    .promotion_push (queue_push_valid && queue_push_fifo && queue_ready),
    .promotion_write(head_write && head_fifo),
    .queue_push     (queue_push_valid && queue_ready),
    .queue_drop     (queue_drop),
    .head_valid     (head_valid),
    .same_set       (queue_push_set == head_set),
    .head_forced    (head_forced),
    .far_hit        ((btb_bpu_hit_o || btb_bpu_fifo_hit_o) && btb_bpu_entry_o.far_target),
    .far_write      (bpu_far_write),
    .far_fifo_write (fifo_push_far_write)
);

bind sav_ftq sav_ftq_cover u_sav_ftq_cover (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .be_ftq_redirect_valid_i  (be_ftq_redirect_valid_i),
    .be_ftq_redirect_i        (be_ftq_redirect_i),
    .be_ftq_commit_valid_i    (be_ftq_commit_valid_i),
    .fetch_ftq_resteer_valid_i(fetch_ftq_resteer_valid_i),
    .fetch_ftq_resteer_i      (fetch_ftq_resteer_i),
    .bpu_ftq_push_valid_i     (bpu_ftq_push_valid_i),
    .full                     (full),
    .pfe_ftq_rewind_i         (pfe_ftq_rewind_i),
    .fetch_ftq_advance_i      (fetch_ftq_advance_i),
    .fetch_level_prefetch     (fetch_q == prefetch_q)
);

bind sav_pfe sav_pfe_cover u_sav_pfe_cover (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .csr_pfe_config_i        (csr_pfe_config_i),
    .bpu_pfe_walk_active_i   (bpu_pfe_walk_active_i),
    .ftq_pfe_valid_i         (ftq_pfe_valid_i),
    .pfe_icache_probe_valid_o(pfe_icache_probe_valid_o),
    .icache_pfe_probe_ready_i(icache_pfe_probe_ready_i),
    .icache_pfe_pb_full_i    (icache_pfe_pb_full_i),
    .xlate_pfe_resp_valid_i  (xlate_pfe_resp_valid_i),
    .xlate_pfe_resp_i        (xlate_pfe_resp_i),
    .probe_throttled         (probe_throttled),
    .flush                   (flush),
    .enable                  (enable),
    .icache_pfe_demand_miss_i(icache_pfe_demand_miss_i),
    .ahead                   (ahead),
    .rewind                  (rewind),
    .rescan_q                (rescan_q),
    .missed_release          (|missed_passed),
    .missed_return_q         (missed_return_q),
    .response_pop            (response_pop),
    .response_ok             (response_ok),
    .demand_cover            (demand_cover),
    .abandoned               (abandoned),
    .skip_q                  (skip_q),
    .trim                    (trim),
    .scan_slot_done          (scan_slot_done),
    .scan_pass               (scan_pass)
);

bind sav_csr sav_csr_cover u_sav_csr_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .top_csr_events_i   (merged_events),
    .events_q           (events_q),
    .counter_clear      (counter_clear),
    .write_status       (write_status),
    .read_counter_low   (read_counter_low),
    .apb_csr_req_i      (apb_csr_req_i),
    .apb_csr_psel_i     (apb_csr_psel_i),
    .apb_csr_penable_i  (apb_csr_penable_i),
    .csr_apb_pready_o   (csr_apb_pready_o),
    .csr_apb_pslverr_o  (csr_apb_pslverr_o),
    .icache_csr_status_i(icache_csr_status_i)
);

bind sav_bpu_gshare sav_gshare_cover u_sav_gshare_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .read_i     (read_i),
    .read_row_i (read_row_i),
    .write_i    (write_i),
    .write_row_i(write_row_i)
);

bind sav_xlate_arb sav_xlate_cover u_sav_xlate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .push      (push),
    .pop       (pop),
    .head_stale(pending_q[head_q].stale),
    .flush_i   (flush_i)
);

bind sav_top sav_top_cover u_sav_top_cover (
    .clk_i(clk_i),
    .rst_ni(rst_sync_n),
    .init_done(ifu_be_init_done_o),
    .redirect_valid(be_ifu_redirect_valid_i),
    .commit_valid(be_ifu_commit_valid_i),
    .ftq_full(u_ftq.full),
    .prefill_taken(u_bpu.walk_btb_install_valid && u_bpu.btb_walk_install_ready),
    .resteer_valid(fetch_resteer_valid),
    .stale_prefetch_answer(u_xlate_arb.pop && u_xlate_arb.pending_q[u_xlate_arb.head_q].stale &&
                           (u_xlate_arb.pending_q[u_xlate_arb.head_q].client == 2'd2)),
    .tail_flush_b2(be_ifu_redirect_valid_i && !be_ifu_redirect_i.keep &&
                   (be_ifu_redirect_i.cause == sav_pkg::CAUSE_EXCEPTION) &&
                   (be_ifu_redirect_i.block_id == u_ftq.ftq_bpu_tail_id_o) &&
                   u_bpu.bpu_tage_result_accept && u_bpu.bpu_tage_restore_valid &&
                   !u_bpu.bpu_tage_restore_keep)
);

bind sav_fetch sav_fetch_cover u_sav_fetch_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .fetch_dec_valid_o (fetch_dec_valid_o),
    .fetch_dec_packet_o(fetch_dec_packet_o),
    .dec_fetch_ready_i (dec_fetch_ready_i)
);

bind sav_bpu_ras sav_ras_cover u_sav_ras_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .restore_i(restore_i),
    .pop_i    (pop_i),
    .push_i   (push_i)
);

bind sav_bpu_train sav_train_cover u_sav_train_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .redirect_valid_i(redirect_valid_i),
    .redirect_i      (redirect_i),
    .terminating     (terminating),
    .corrected       (corrected),
    .commit_block    (commit_i.block_id),
    .btb_write_valid (btb_write_valid),
    .entry_differs   (entry_differs)
);
