// The redirect and the FTQ tail are taken from the enclosing sav_bpu.
bind sav_tage sav_tb_tage_flush #(
    .IdCount(IdCount)
) u_sav_tb_tage_flush (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .predict_valid_i (fe_tage_predict_valid_i),
    .predict_id_i    (fe_tage_predict_id_i),
    .predict_ready_i (tage_fe_predict_ready_o),
    .result_valid_i  (tage_fe_result_valid_o),
    .result_id_i     (tage_fe_result_id_o),
    .accept_i        (fe_tage_result_accept_i),
    .push_valid_i    (fe_tage_push_valid_i),
    .restore_valid_i (fe_tage_restore_valid_i),
    .restore_id_i    (fe_tage_restore_id_i),
    .restore_keep_i  (fe_tage_restore_keep_i),
    .restore_push_i  (fe_tage_restore_push_i),
    .update_valid_i  (fe_tage_update_valid_i),
    .redirect_valid_i(sav_bpu.be_bpu_redirect_valid_i),
    .redirect_i      (sav_bpu.be_bpu_redirect_i),
    .ftq_tail_id_i   (sav_bpu.ftq_bpu_tail_id_i),
    .ftq_ready_i     (sav_bpu.ftq_bpu_ready_i)
);
