// Binds the BPU checker.
bind sav_bpu sav_bpu_checker u_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_i     (bpu_top_init_done_o),
    .push_valid_i    (bpu_ftq_push_valid_o),
    .ftq_ready_i     (ftq_bpu_ready_i),
    .redirect_valid_i(be_bpu_redirect_valid_i),
    .commit_valid_i  (be_bpu_commit_valid_i),
    .lookup_valid_i  (lookup_valid),
    .ras_top_i       (ras_top.top)
);
