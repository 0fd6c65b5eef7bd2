// The sav_tage testbench holds one data file writer of its own.
bind sav_tage sav_cov_file u_sav_cov_file (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind sav_tage sav_tage_cover #(
    .Slack         (IdCount + sav_tage_pkg::SlackBeyondIds),
    .TaggedRowWidth($clog2(TaggedEntries) - sav_tage_pkg::TaggedColumnWidth)
) u_sav_tage_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .p1_valid          (u_pred.p1_valid_q),
    .provider          (u_pred.provider_p1),
    .alternate_selected(u_pred.provider_new_p1 && !u_pred.use_alt_i[sav_tage_pkg::UseAltWidth-1]),
    .provider_taken    (u_pred.provider_taken_p1),
    .alternate_taken   (u_pred.alternate_taken_p1),
    .sc_override       (u_pred.sc_override_p1),
    .loop_used         (u_pred.p1_loop_i.used),
    .loop_taken        (u_pred.p1_loop_i.taken),
    .tage_sc_taken     (u_pred.tage_sc_taken_p1),
    .restore           (u_hist.restore_i),
    .count_q           (u_hist.count_q_o),
    .restore_count     (8'(u_hist.count_q_o - u_hist.restore_depth_i)),
    .predict           (u_pred.predict_i),
    .push              (u_hist.push_i),
    .flip              (u_hist.flip_i),
    .retire_only       (u_ids.update_o && !fe_tage_update_train_i),
    .u1_valid          (u_update.valid_u1_q),
    .train             (u_update.train_u1),
    .queue_full        (u_update.queue_full),
    .alloc             (tage_fe_alloc_o),
    .no_candidate      (u_update.no_candidate_x1),
    .x1_update         (u_update.update_x1),
    .sweep_start       (u_update.sweep_start_u0),
    .sweep_issue       (u_update.sweep_issue_x0),
    .sweep_active      (u_update.sweep_active_q),
    .queue_valid       (u_update.queue_valid),
    .steal             (u_update.steal_x0),
    .x1_valid          (u_update.valid_x1_q),
    .x2_tagged_write   (u_update.tagged_write_x2_q),
    .x2_tagged_row     (u_update.tagged_row_x2_q),
    .x1_tagged_row     (u_update.tagged_row_x1_q),
    .x2_base_write     (u_update.base_write_x2_q),
    .x2_base_row       (u_update.base_row_x2_q),
    .x1_base_row       (u_update.base_row_x1_q),
    .x2_bias_write     (u_update.bias_write_x2_q),
    .x2_bias_row       (u_update.bias_row_x2_q),
    .x1_bias_row       (u_update.bias_row_x1_q)
);
