// Binds the cold-BTB and fetch lookup monitors, in the target simulator only.
bind sav_btb sav_tgt_btb_monitor u_tgt_btb_monitor (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .lookup_valid_i         (bpu_btb_lookup_valid_i),
    .lookup_ready_i         (btb_bpu_lookup_ready_o),
    .lookup_start_i         (bpu_btb_lookup_start_i),
    .fifo_hit_i             (btb_bpu_fifo_hit_o),
    .accept_i               (bpu_btb_accept_i),
    .write_valid_i          (bpu_btb_write_valid_i),
    .write_i                (bpu_btb_write_i),
    .write_ready_i          (btb_bpu_write_ready_o),
    .fifo_push_valid_i      (bpu_btb_fifo_push_valid_i),
    .fifo_push_start_i      (bpu_btb_fifo_push_start_i),
    .fifo_push_entry_i      (bpu_btb_fifo_push_entry_i),
    .fifo_push_target_page_i(bpu_btb_fifo_push_target_page_i),
    .train_drop_i           (btb_bpu_events_o.train_drop)
);

bind sav_top sav_tgt_fetch_monitor u_tgt_fetch_monitor (
    .clk_i            (clk_i),
    .rst_ni           (rst_sync_n),
    .fetch_req_valid_i(fetch_icache_req_valid),
    .fetch_req_i      (fetch_icache_req),
    .fetch_req_ready_i(icache_fetch_req_ready),
    .walk_active_i    (bpu_pfe_walk_active),
    .dec_valid_i      (ifu_dec_valid_o),
    .dec_ready_i      (dec_ifu_ready_i)
);

bind sav_icache_lookup sav_tgt_lookup_monitor u_tgt_lookup_monitor (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fetch_push_i  (lookup_fetchq_push_o),
    .fetch_update_i(lookup_fetchq_update_o),
    .fetch_line_i  (lookup_fetchq_line_o),
    .demand_miss_i (lookup_csr_demand_miss_o),
    .pb_hit_i      (lookup_csr_pb_hit_o),
    .mshr_merge_i  (lookup_csr_mshr_merge_o)
);
