bind sav_ftq sav_tb_ftq_monitor #(
    .FtqDepth(FtqDepth)
) u_sav_tb_ftq_monitor (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .redirect_valid_i(be_ftq_redirect_valid_i),
    .push_valid_i    (bpu_ftq_push_valid_i),
    .push_entry_i    (bpu_ftq_push_entry_i),
    .push_ready_i    (ftq_bpu_ready_o),
    .tail_id_i       (ftq_bpu_tail_id_o),
    .slot_btb_miss_o ()
);
