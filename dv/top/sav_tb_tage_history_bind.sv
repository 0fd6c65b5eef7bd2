// The commit port and the FTQ push are taken from the enclosing sav_bpu.
bind sav_tage sav_tb_tage_history #(
    .IdCount(IdCount)
) u_sav_tb_tage_history (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .predict_valid_i (fe_tage_predict_valid_i),
    .predict_id_i    (fe_tage_predict_id_i),
    .predict_ready_i (tage_fe_predict_ready_o),
    .result_valid_i  (tage_fe_result_valid_o),
    .result_id_i     (tage_fe_result_id_o),
    .accept_i        (fe_tage_result_accept_i),
    .push_valid_i    (fe_tage_push_valid_i),
    .push_taken_i    (fe_tage_push_taken_i),
    .flip_i          (fe_tage_flip_i),
    .restore_valid_i (fe_tage_restore_valid_i),
    .restore_id_i    (fe_tage_restore_id_i),
    .restore_keep_i  (fe_tage_restore_keep_i),
    .restore_push_i  (fe_tage_restore_push_i),
    .restore_taken_i (fe_tage_restore_taken_i),
    .update_valid_i  (fe_tage_update_valid_i),
    .update_id_i     (fe_tage_update_id_i),
    .ftq_push_valid_i(sav_bpu.bpu_ftq_push_valid_o),
    .ftq_ready_i     (sav_bpu.ftq_bpu_ready_i),
    .ftq_push_entry_i(sav_bpu.bpu_ftq_push_entry_o),
    .ftq_tail_id_i   (sav_bpu.ftq_bpu_tail_id_i),
    .commit_valid_i  (sav_bpu.be_bpu_commit_valid_i),
    .commit_i        (sav_bpu.be_bpu_commit_i)
);
