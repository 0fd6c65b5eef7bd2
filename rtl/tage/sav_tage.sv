// TAGE-SC-L conditional branch direction predictor.
module sav_tage
  import sav_tage_pkg::*;
#(
    parameter int unsigned IdCount = DefaultIdCount,
    parameter int unsigned TaggedEntries = DefaultTaggedEntries,
    parameter int unsigned AgingPeriodLog2 = DefaultAgingPeriodLog2,
    localparam int unsigned IdWidth = $clog2(IdCount)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // predict
    input  logic                      fe_tage_predict_valid_i,
    input  logic     [   IdWidth-1:0] fe_tage_predict_id_i,
    input  tage_pc_t                  fe_tage_predict_pc_i,
    input  logic                      fe_tage_predict_late_i,
    input  tage_pc_t                  fe_tage_predict_late_pc_i,
    output logic                      tage_fe_predict_ready_o,
    // result in P2
    output logic                      tage_fe_result_valid_o,
    output logic     [   IdWidth-1:0] tage_fe_result_id_o,
    output logic                      tage_fe_result_taken_o,
    output logic                      tage_fe_result_confident_o,
    input  logic                      fe_tage_result_hold_i,
    input  logic                      fe_tage_result_accept_i,
    // history
    input  logic                      fe_tage_push_valid_i,
    input  logic                      fe_tage_push_taken_i,
    input  logic                      fe_tage_push_path_i,
    input  logic                      fe_tage_flip_i,
    input  logic                      fe_tage_restore_valid_i,
    input  logic     [   IdWidth-1:0] fe_tage_restore_id_i,
    input  logic                      fe_tage_restore_keep_i,
    input  logic                      fe_tage_restore_push_i,
    input  logic                      fe_tage_restore_taken_i,
    input  logic                      fe_tage_restore_path_i,
    // commit update
    input  logic                      fe_tage_update_valid_i,
    input  logic     [   IdWidth-1:0] fe_tage_update_id_i,
    input  logic                      fe_tage_update_taken_i,
    input  logic                      fe_tage_update_train_i,
    // status
    output logic                      tage_fe_init_done_o,
    output logic                      tage_fe_alloc_o,
    output logic     [ErrorWidth-1:0] tage_fe_error_o
);

  localparam int unsigned IndexWidth = $clog2(TaggedEntries);
  localparam int unsigned TaggedRowIndexWidth = IndexWidth - TaggedColumnWidth;
  localparam int unsigned Slack = IdCount + SlackBeyondIds;

  typedef logic [TaggedRowIndexWidth-1:0] tagged_row_t;

  // REQUESTS OF THE CYCLE
  // A restore takes the place of the predict, push and flip of its cycle,
  // even when it is rejected.
  logic update_ready;
  logic predict_p0;
  logic push_p0;
  logic flip_p0;

  assign predict_p0 = fe_tage_predict_valid_i && update_ready && !fe_tage_restore_valid_i;
  assign push_p0 = fe_tage_push_valid_i && !fe_tage_restore_valid_i;
  assign flip_p0 = fe_tage_flip_i && !fe_tage_restore_valid_i;

  assign tage_fe_predict_ready_o = update_ready;

  // ID CHECKS
  logic                              pred_valid_p2;
  logic         [       IdWidth-1:0] pred_id_p2;
  tage_record_t                      pred_record_p2;
  logic         [PushCountWidth-1:0] pred_count_p2;
  loop_info_t                        pred_loop_p2;
  logic         [PushCountWidth-1:0] hist_count_q;
  logic                              ids_accept_p2;
  logic                              ids_restore;
  logic         [PushCountWidth-1:0] ids_restore_depth;
  logic                              ids_update_u0;
  logic         [       IdCount-1:0] ids_live;

  sav_tage_ids #(
      .IdCount(IdCount)
  ) u_ids (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (fe_tage_result_accept_i),
      .p2_valid_i     (pred_valid_p2),
      .p2_id_i        (pred_id_p2),
      .p2_count_i     (pred_count_p2),
      .accept_o       (ids_accept_p2),
      .push_i         (push_p0),
      .count_q_i      (hist_count_q),
      .restore_i      (fe_tage_restore_valid_i),
      .restore_id_i   (fe_tage_restore_id_i),
      .restore_keep_i (fe_tage_restore_keep_i),
      .restore_push_i (fe_tage_restore_push_i),
      .restore_o      (ids_restore),
      .restore_depth_o(ids_restore_depth),
      .update_i       (fe_tage_update_valid_i),
      .update_id_i    (fe_tage_update_id_i),
      .update_o       (ids_update_u0),
      .live_o         (ids_live),
      .error_o        (tage_fe_error_o)
  );

  // An update with train low only retires its ID, so the loop table, the
  // aging count and U1 see only the updates that train.
  logic update_train_u0;

  assign update_train_u0 = ids_update_u0 && fe_tage_update_train_i;

  // HISTORIES
  folds_t                      hist_pred_folds_p0;
  logic   [    PathLength-1:0] hist_pred_path_p0;
  logic   [PushCountWidth-1:0] hist_pred_count_p0;

  sav_tage_hist #(
      .IndexWidth(IndexWidth),
      .Slack     (Slack)
  ) u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push_p0),
      .push_taken_i   (fe_tage_push_taken_i),
      .push_path_i    (fe_tage_push_path_i),
      .flip_i         (flip_p0),
      .restore_i      (ids_restore),
      .restore_depth_i(ids_restore_depth),
      .restore_push_i (fe_tage_restore_push_i),
      .restore_taken_i(fe_tage_restore_taken_i),
      .restore_path_i (fe_tage_restore_path_i),
      .folds_o        (hist_pred_folds_p0),
      .path_o         (hist_pred_path_p0),
      .count_o        (hist_pred_count_p0),
      .count_q_o      (hist_count_q)
  );

  // TABLE READ PORTS
  // The predict owns the read ports in its P0 cycle, and the update pipeline
  // reads in any other cycle. Its X0 and X1 therefore line up with P0 and P1,
  // and the shared port signals carry the predictor's stage names.
  logic        [BaseRowIndexWidth-1:0]                      pred_base_row_p0;
  tagged_row_t [     TaggedTables-1:0]                      pred_tagged_row_p0;
  logic        [  ScRowIndexWidth-1:0]                      pred_bias_row_p0;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] pred_gehl_row_p0;
  logic                                                     update_base_read_x0;
  logic                                                     update_tagged_read_x0;
  logic                                                     update_sc_read_x0;
  logic        [BaseRowIndexWidth-1:0]                      update_base_row_x0;
  tagged_row_t [     TaggedTables-1:0]                      update_tagged_row_x0;
  logic        [  ScRowIndexWidth-1:0]                      update_bias_row_x0;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] update_gehl_row_x0;
  logic                                                     base_read_p0;
  logic                                                     tagged_read_p0;
  logic                                                     sc_read_p0;
  logic        [BaseRowIndexWidth-1:0]                      base_read_row_p0;
  tagged_row_t [     TaggedTables-1:0]                      tagged_read_row_p0;
  logic        [  ScRowIndexWidth-1:0]                      bias_read_row_p0;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] gehl_read_row_p0;

  assign base_read_p0       = predict_p0 || update_base_read_x0;
  assign tagged_read_p0     = predict_p0 || update_tagged_read_x0;
  assign sc_read_p0         = predict_p0 || update_sc_read_x0;
  assign base_read_row_p0   = predict_p0 ? pred_base_row_p0 : update_base_row_x0;
  assign tagged_read_row_p0 = predict_p0 ? pred_tagged_row_p0 : update_tagged_row_x0;
  assign bias_read_row_p0   = predict_p0 ? pred_bias_row_p0 : update_bias_row_x0;
  assign gehl_read_row_p0   = predict_p0 ? pred_gehl_row_p0 : update_gehl_row_x0;

  // TABLES
  logic                                                     tables_init_done;
  logic                                                     tables_init_last;
  logic        [     BaseRowWidth-1:0]                      tables_base_row_p1;
  logic        [     TaggedTables-1:0][ TaggedRowWidth-1:0] tables_tagged_row_p1;
  logic        [       ScRowWidth-1:0]                      tables_bias_row_p1;
  logic        [       GehlTables-1:0][     ScRowWidth-1:0] tables_gehl_row_p1;
  logic                                                     update_base_write_x2;
  logic        [BaseRowIndexWidth-1:0]                      update_base_row_x2;
  logic        [     BaseRowWidth-1:0]                      update_base_wdata_x2;
  logic        [     TaggedTables-1:0]                      update_tagged_write_x2;
  tagged_row_t [     TaggedTables-1:0]                      update_tagged_row_x2;
  logic        [     TaggedTables-1:0][ TaggedRowWidth-1:0] update_tagged_wdata_x2;
  logic                                                     update_bias_write_x2;
  logic        [  ScRowIndexWidth-1:0]                      update_bias_row_x2;
  logic        [       ScRowWidth-1:0]                      update_bias_wdata_x2;
  logic        [       GehlTables-1:0]                      update_gehl_write_x2;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] update_gehl_row_x2;
  logic        [       GehlTables-1:0][     ScRowWidth-1:0] update_gehl_wdata_x2;

  sav_tage_tables #(
      .TaggedEntries(TaggedEntries)
  ) u_tables (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (tables_init_done),
      .init_last_o       (tables_init_last),
      .base_read_i       (base_read_p0),
      .base_read_row_i   (base_read_row_p0),
      .base_row_o        (tables_base_row_p1),
      .tagged_read_i     (tagged_read_p0),
      .tagged_read_row_i (tagged_read_row_p0),
      .tagged_row_o      (tables_tagged_row_p1),
      .sc_read_i         (sc_read_p0),
      .bias_read_row_i   (bias_read_row_p0),
      .bias_row_o        (tables_bias_row_p1),
      .gehl_read_row_i   (gehl_read_row_p0),
      .gehl_row_o        (tables_gehl_row_p1),
      .base_write_i      (update_base_write_x2),
      .base_write_row_i  (update_base_row_x2),
      .base_wdata_i      (update_base_wdata_x2),
      .tagged_write_i    (update_tagged_write_x2),
      .tagged_write_row_i(update_tagged_row_x2),
      .tagged_wdata_i    (update_tagged_wdata_x2),
      .bias_write_i      (update_bias_write_x2),
      .bias_write_row_i  (update_bias_row_x2),
      .bias_wdata_i      (update_bias_wdata_x2),
      .gehl_write_i      (update_gehl_write_x2),
      .gehl_write_row_i  (update_gehl_row_x2),
      .gehl_wdata_i      (update_gehl_wdata_x2)
  );

  assign tage_fe_init_done_o = tables_init_done;

  // PREDICTION PIPELINE
  logic       [UseAltWidth-1:0] update_pred_use_alt_p1;
  logic       [ ThetaWidth-1:0] update_pred_theta_p1;
  tage_pc_t                     pred_loop_pc_p1;
  loop_info_t                   loop_pred_loop_p1;

  sav_tage_pred #(
      .IdCount      (IdCount),
      .TaggedEntries(TaggedEntries)
  ) u_pred (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .predict_i      (predict_p0),
      .predict_id_i   (fe_tage_predict_id_i),
      .predict_pc_i   (fe_tage_predict_pc_i),
      .late_i         (fe_tage_predict_late_i),
      .late_pc_i      (fe_tage_predict_late_pc_i),
      .folds_i        (hist_pred_folds_p0),
      .path_i         (hist_pred_path_p0),
      .count_i        (hist_pred_count_p0),
      .p0_base_row_o  (pred_base_row_p0),
      .p0_tagged_row_o(pred_tagged_row_p0),
      .p0_bias_row_o  (pred_bias_row_p0),
      .p0_gehl_row_o  (pred_gehl_row_p0),
      .base_row_i     (tables_base_row_p1),
      .tagged_row_i   (tables_tagged_row_p1),
      .bias_row_i     (tables_bias_row_p1),
      .gehl_row_i     (tables_gehl_row_p1),
      .use_alt_i      (update_pred_use_alt_p1),
      .theta_i        (update_pred_theta_p1),
      .p1_pc_o        (pred_loop_pc_p1),
      .p1_loop_i      (loop_pred_loop_p1),
      .hold_i         (fe_tage_result_hold_i),
      .accept_i       (ids_accept_p2),
      .restore_i      (ids_restore),
      .p2_valid_o     (pred_valid_p2),
      .p2_id_o        (pred_id_p2),
      .p2_taken_o     (tage_fe_result_taken_o),
      .p2_confident_o (tage_fe_result_confident_o),
      .p2_record_o    (pred_record_p2),
      .p2_count_o     (pred_count_p2),
      .p2_loop_o      (pred_loop_p2)
  );

  assign tage_fe_result_valid_o = pred_valid_p2;
  assign tage_fe_result_id_o    = pred_id_p2;

  // LOOP PREDICTOR
  sav_tage_loop #(
      .IdCount(IdCount)
  ) u_loop (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .p1_pc_i               (pred_loop_pc_p1),
      .live_i                (ids_live),
      .p2_valid_i            (pred_valid_p2),
      .p2_loop_i             (pred_loop_p2),
      .p1_loop_o             (loop_pred_loop_p1),
      .accept_i              (ids_accept_p2),
      .accept_id_i           (pred_id_p2),
      .accept_loop_i         (pred_loop_p2),
      .accept_tage_sc_taken_i(pred_record_p2.tage_sc_taken),
      .retire_i              (ids_update_u0),
      .p2_taken_i            (tage_fe_result_taken_o),
      .restore_i             (ids_restore),
      .restore_id_i          (fe_tage_restore_id_i),
      .restore_keep_i        (fe_tage_restore_keep_i),
      .restore_push_i        (fe_tage_restore_push_i),
      .restore_taken_i       (fe_tage_restore_taken_i),
      .update_i              (update_train_u0),
      .update_id_i           (fe_tage_update_id_i),
      .update_taken_i        (fe_tage_update_taken_i)
  );

  // UPDATE PATH
  sav_tage_update #(
      .IdCount        (IdCount),
      .TaggedEntries  (TaggedEntries),
      .AgingPeriodLog2(AgingPeriodLog2)
  ) u_update (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (tables_init_done),
      .init_last_i       (tables_init_last),
      .predict_ready_o   (update_ready),
      .predict_p0_i      (predict_p0),
      .accept_p2_i       (ids_accept_p2),
      .accept_id_p2_i    (pred_id_p2),
      .accept_record_p2_i(pred_record_p2),
      .update_u0_i       (update_train_u0),
      .update_id_u0_i    (fe_tage_update_id_i),
      .update_taken_u0_i (fe_tage_update_taken_i),
      .use_alt_o         (update_pred_use_alt_p1),
      .theta_o           (update_pred_theta_p1),
      .base_read_x0_o    (update_base_read_x0),
      .tagged_read_x0_o  (update_tagged_read_x0),
      .sc_read_x0_o      (update_sc_read_x0),
      .base_row_x0_o     (update_base_row_x0),
      .tagged_row_x0_o   (update_tagged_row_x0),
      .bias_row_x0_o     (update_bias_row_x0),
      .gehl_row_x0_o     (update_gehl_row_x0),
      .base_data_x1_i    (tables_base_row_p1),
      .tagged_data_x1_i  (tables_tagged_row_p1),
      .bias_data_x1_i    (tables_bias_row_p1),
      .gehl_data_x1_i    (tables_gehl_row_p1),
      .base_write_x2_o   (update_base_write_x2),
      .base_row_x2_o     (update_base_row_x2),
      .base_wdata_x2_o   (update_base_wdata_x2),
      .tagged_write_x2_o (update_tagged_write_x2),
      .tagged_row_x2_o   (update_tagged_row_x2),
      .tagged_wdata_x2_o (update_tagged_wdata_x2),
      .bias_write_x2_o   (update_bias_write_x2),
      .bias_row_x2_o     (update_bias_row_x2),
      .bias_wdata_x2_o   (update_bias_wdata_x2),
      .gehl_write_x2_o   (update_gehl_write_x2),
      .gehl_row_x2_o     (update_gehl_row_x2),
      .gehl_wdata_x2_o   (update_gehl_wdata_x2),
      .alloc_x1_o        (tage_fe_alloc_o)
  );

endmodule
