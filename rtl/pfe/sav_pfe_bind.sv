// Binds the prefetch engine checker (simulation file list only).
bind sav_pfe sav_pfe_checker u_pfe_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .be_pfe_redirect_valid_i  (be_pfe_redirect_valid_i),
    .fetch_pfe_resteer_valid_i(fetch_pfe_resteer_valid_i),
    .csr_pfe_config_i         (csr_pfe_config_i),
    .ftq_pfe_valid_i          (ftq_pfe_valid_i),
    .pfe_ftq_advance_o        (pfe_ftq_advance_o),
    .pfe_ftq_xlate_valid_o    (pfe_ftq_xlate_valid_o),
    .pfe_ftq_xlate_o          (pfe_ftq_xlate_o),
    .pfe_xlate_req_valid_o    (pfe_xlate_req_valid_o),
    .pfe_xlate_req_o          (pfe_xlate_req_o),
    .xlate_pfe_req_ready_i    (xlate_pfe_req_ready_i),
    .xlate_pfe_resp_valid_i   (xlate_pfe_resp_valid_i),
    .bpu_pfe_walk_active_i    (bpu_pfe_walk_active_i),
    .bpu_pfe_walk_start_i     (bpu_pfe_walk_start_i),
    .pfe_icache_probe_valid_o (pfe_icache_probe_valid_o),
    .pfe_icache_probe_o       (pfe_icache_probe_o),
    .icache_pfe_probe_ready_i (icache_pfe_probe_ready_i),
    .icache_pfe_pb_full_i     (icache_pfe_pb_full_i),
    .probe_throttled_i        (probe_throttled),
    .pfe_csr_events_o         (pfe_csr_events_o)
);
