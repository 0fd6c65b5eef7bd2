// Binds the FTQ checker into every sav_ftq instance.
bind sav_ftq sav_ftq_checker #(
    .FtqDepth(FtqDepth)
) u_sav_ftq_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .be_ftq_redirect_valid_i  (be_ftq_redirect_valid_i),
    .be_ftq_redirect_i        (be_ftq_redirect_i),
    .be_ftq_commit_valid_i    (be_ftq_commit_valid_i),
    .be_ftq_commit_i          (be_ftq_commit_i),
    .fetch_ftq_resteer_valid_i(fetch_ftq_resteer_valid_i),
    .fetch_ftq_resteer_i      (fetch_ftq_resteer_i),
    .push                     (push),
    .push_btb_miss            (bpu_ftq_push_entry_i.btb_miss),
    .full                     (full),
    .fetch_ftq_advance_i      (fetch_ftq_advance_i),
    .pfe_ftq_advance_i        (pfe_ftq_advance_i),
    .pfe_ftq_rewind_i         (pfe_ftq_rewind_i),
    .pfe_ftq_xlate_valid_i    (pfe_ftq_xlate_valid_i),
    .pfe_ftq_xlate_i          (pfe_ftq_xlate_i),
    .tail_q                   (tail_q),
    .fetch_q                  (fetch_q),
    .prefetch_q               (prefetch_q),
    .commit_q                 (commit_q),
    .ftq_csr_events_o         (ftq_csr_events_o)
);
