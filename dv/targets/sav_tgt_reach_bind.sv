// Binds the ITLB-reach check, in the target simulator only.
bind sav_tgt_top sav_tgt_reach_monitor u_tgt_reach_monitor (
    .clk_i            (u_tb.clk),
    .rst_ni           (u_tb.rst_n),
    .window_open_i    (window_open),
    .mmu_req_valid_i  (u_tb.mmu_req_valid),
    .mmu_req_ready_i  (u_tb.mmu_req_ready),
    .mmu_req_i        (u_tb.mmu_req),
    .mmu_resp_valid_i (u_tb.mmu_resp_valid),
    .mmu_resp_i       (u_tb.mmu_resp),
    .fetch_req_valid_i(u_tb.u_dut.fetch_icache_req_valid),
    .fetch_req_i      (u_tb.u_dut.fetch_icache_req),
    .fetch_req_ready_i(u_tb.u_dut.icache_fetch_req_ready),
    .ar_valid_i       (u_tb.ar_valid),
    .ar_i             (u_tb.ar),
    .ar_ready_i       (u_tb.ar_ready),
    .walk_max_i       (u_tb.u_mmu.walk_max),
    .llc_latency_i    (u_tb.u_llc.fixed_latency)
);
