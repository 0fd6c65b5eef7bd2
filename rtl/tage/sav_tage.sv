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
    output logic                      tage_fe_update_drop_o,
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
  logic update_tage_ready;
  logic predict;
  logic push;
  logic flip;

  assign predict = fe_tage_predict_valid_i && update_tage_ready && !fe_tage_restore_valid_i;
  assign push = fe_tage_push_valid_i && !fe_tage_restore_valid_i;
  assign flip = fe_tage_flip_i && !fe_tage_restore_valid_i;

  assign tage_fe_predict_ready_o = update_tage_ready;

  // ID CHECKS
  logic                              pred_p2_valid;
  logic         [       IdWidth-1:0] pred_p2_id;
  tage_record_t                      pred_p2_record;
  logic         [PushCountWidth-1:0] pred_p2_count;
  loop_info_t                        pred_p2_loop;
  logic         [PushCountWidth-1:0] hist_count_q;
  logic                              ids_accept;
  logic                              ids_restore;
  logic         [PushCountWidth-1:0] ids_restore_count;
  logic                              ids_update;
  logic         [       IdCount-1:0] ids_live;

  sav_tage_ids #(
      .IdCount(IdCount)
  ) u_ids (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (fe_tage_result_accept_i),
      .p2_valid_i     (pred_p2_valid),
      .p2_id_i        (pred_p2_id),
      .p2_count_i     (pred_p2_count),
      .accept_o       (ids_accept),
      .restore_i      (fe_tage_restore_valid_i),
      .restore_id_i   (fe_tage_restore_id_i),
      .restore_keep_i (fe_tage_restore_keep_i),
      .count_q_i      (hist_count_q),
      .restore_o      (ids_restore),
      .restore_count_o(ids_restore_count),
      .update_i       (fe_tage_update_valid_i),
      .update_id_i    (fe_tage_update_id_i),
      .update_o       (ids_update),
      .live_o         (ids_live),
      .error_o        (tage_fe_error_o)
  );

  // An update with train low only retires its ID, so the loop table, the
  // aging count and U1 see only the updates that train.
  logic update_train;

  assign update_train = ids_update && fe_tage_update_train_i;

  // HISTORIES
  folds_t                      hist_pred_folds;
  logic   [    PathLength-1:0] hist_pred_path;
  logic   [PushCountWidth-1:0] hist_pred_count;

  sav_tage_hist #(
      .IndexWidth(IndexWidth),
      .Slack     (Slack)
  ) u_hist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .push_taken_i   (fe_tage_push_taken_i),
      .push_path_i    (fe_tage_push_path_i),
      .flip_i         (flip),
      .restore_i      (ids_restore),
      .restore_count_i(ids_restore_count),
      .restore_push_i (fe_tage_restore_push_i),
      .restore_taken_i(fe_tage_restore_taken_i),
      .restore_path_i (fe_tage_restore_path_i),
      .folds_o        (hist_pred_folds),
      .path_o         (hist_pred_path),
      .count_o        (hist_pred_count),
      .count_q_o      (hist_count_q)
  );

  // TABLE READ PORTS
  // The predict owns the read ports in its P0 cycle, and the update pipeline
  // reads in any other cycle.
  logic        [BaseRowIndexWidth-1:0]                      pred_p0_base_row;
  tagged_row_t [     TaggedTables-1:0]                      pred_p0_tagged_row;
  logic        [  ScRowIndexWidth-1:0]                      pred_p0_bias_row;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] pred_p0_gehl_row;
  logic                                                     update_x0_base_read;
  logic                                                     update_x0_tagged_read;
  logic                                                     update_x0_sc_read;
  logic        [BaseRowIndexWidth-1:0]                      update_x0_base_row;
  tagged_row_t [     TaggedTables-1:0]                      update_x0_tagged_row;
  logic        [  ScRowIndexWidth-1:0]                      update_x0_bias_row;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] update_x0_gehl_row;
  logic                                                     base_read;
  logic                                                     tagged_read;
  logic                                                     sc_read;
  logic        [BaseRowIndexWidth-1:0]                      base_read_row;
  tagged_row_t [     TaggedTables-1:0]                      tagged_read_row;
  logic        [  ScRowIndexWidth-1:0]                      bias_read_row;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] gehl_read_row;

  assign base_read       = predict || update_x0_base_read;
  assign tagged_read     = predict || update_x0_tagged_read;
  assign sc_read         = predict || update_x0_sc_read;
  assign base_read_row   = predict ? pred_p0_base_row : update_x0_base_row;
  assign tagged_read_row = predict ? pred_p0_tagged_row : update_x0_tagged_row;
  assign bias_read_row   = predict ? pred_p0_bias_row : update_x0_bias_row;
  assign gehl_read_row   = predict ? pred_p0_gehl_row : update_x0_gehl_row;

  // TABLES
  logic                                                     tables_init_done;
  logic                                                     tables_init_last;
  logic        [     BaseRowWidth-1:0]                      tables_base_row;
  logic        [     TaggedTables-1:0][ TaggedRowWidth-1:0] tables_tagged_row;
  logic        [       ScRowWidth-1:0]                      tables_bias_row;
  logic        [       GehlTables-1:0][     ScRowWidth-1:0] tables_gehl_row;
  logic                                                     update_base_write;
  logic        [BaseRowIndexWidth-1:0]                      update_base_write_row;
  logic        [     BaseRowWidth-1:0]                      update_base_wdata;
  logic        [     TaggedTables-1:0]                      update_tagged_write;
  tagged_row_t [     TaggedTables-1:0]                      update_tagged_write_row;
  logic        [     TaggedTables-1:0][ TaggedRowWidth-1:0] update_tagged_wdata;
  logic                                                     update_bias_write;
  logic        [  ScRowIndexWidth-1:0]                      update_bias_write_row;
  logic        [       ScRowWidth-1:0]                      update_bias_wdata;
  logic        [       GehlTables-1:0]                      update_gehl_write;
  logic        [       GehlTables-1:0][ScRowIndexWidth-1:0] update_gehl_write_row;
  logic        [       GehlTables-1:0][     ScRowWidth-1:0] update_gehl_wdata;

  sav_tage_tables #(
      .TaggedEntries(TaggedEntries)
  ) u_tables (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (tables_init_done),
      .init_last_o       (tables_init_last),
      .base_read_i       (base_read),
      .base_read_row_i   (base_read_row),
      .base_row_o        (tables_base_row),
      .tagged_read_i     (tagged_read),
      .tagged_read_row_i (tagged_read_row),
      .tagged_row_o      (tables_tagged_row),
      .sc_read_i         (sc_read),
      .bias_read_row_i   (bias_read_row),
      .bias_row_o        (tables_bias_row),
      .gehl_read_row_i   (gehl_read_row),
      .gehl_row_o        (tables_gehl_row),
      .base_write_i      (update_base_write),
      .base_write_row_i  (update_base_write_row),
      .base_wdata_i      (update_base_wdata),
      .tagged_write_i    (update_tagged_write),
      .tagged_write_row_i(update_tagged_write_row),
      .tagged_wdata_i    (update_tagged_wdata),
      .bias_write_i      (update_bias_write),
      .bias_write_row_i  (update_bias_write_row),
      .bias_wdata_i      (update_bias_wdata),
      .gehl_write_i      (update_gehl_write),
      .gehl_write_row_i  (update_gehl_write_row),
      .gehl_wdata_i      (update_gehl_wdata)
  );

  assign tage_fe_init_done_o = tables_init_done;

  // PREDICTION PIPELINE
  logic       [UseAltWidth-1:0] update_pred_use_alt;
  logic       [ ThetaWidth-1:0] update_pred_theta;
  tage_pc_t                     pred_loop_p1_pc;
  loop_info_t                   loop_pred_p1_loop;

  sav_tage_pred #(
      .IdCount      (IdCount),
      .TaggedEntries(TaggedEntries)
  ) u_pred (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .predict_i      (predict),
      .predict_id_i   (fe_tage_predict_id_i),
      .predict_pc_i   (fe_tage_predict_pc_i),
      .folds_i        (hist_pred_folds),
      .path_i         (hist_pred_path),
      .count_i        (hist_pred_count),
      .p0_base_row_o  (pred_p0_base_row),
      .p0_tagged_row_o(pred_p0_tagged_row),
      .p0_bias_row_o  (pred_p0_bias_row),
      .p0_gehl_row_o  (pred_p0_gehl_row),
      .base_row_i     (tables_base_row),
      .tagged_row_i   (tables_tagged_row),
      .bias_row_i     (tables_bias_row),
      .gehl_row_i     (tables_gehl_row),
      .use_alt_i      (update_pred_use_alt),
      .theta_i        (update_pred_theta),
      .p1_pc_o        (pred_loop_p1_pc),
      .p1_loop_i      (loop_pred_p1_loop),
      .hold_i         (fe_tage_result_hold_i),
      .accept_i       (ids_accept),
      .restore_i      (ids_restore),
      .p2_valid_o     (pred_p2_valid),
      .p2_id_o        (pred_p2_id),
      .p2_taken_o     (tage_fe_result_taken_o),
      .p2_confident_o (tage_fe_result_confident_o),
      .p2_record_o    (pred_p2_record),
      .p2_count_o     (pred_p2_count),
      .p2_loop_o      (pred_p2_loop)
  );

  assign tage_fe_result_valid_o = pred_p2_valid;
  assign tage_fe_result_id_o    = pred_p2_id;

  // LOOP PREDICTOR
  sav_tage_loop #(
      .IdCount(IdCount)
  ) u_loop (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .p1_pc_i               (pred_loop_p1_pc),
      .live_i                (ids_live),
      .p2_valid_i            (pred_p2_valid),
      .p2_loop_i             (pred_p2_loop),
      .p1_loop_o             (loop_pred_p1_loop),
      .accept_i              (ids_accept),
      .accept_id_i           (pred_p2_id),
      .accept_loop_i         (pred_p2_loop),
      .accept_tage_sc_taken_i(pred_p2_record.tage_sc_taken),
      .update_i              (update_train),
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
      .predict_ready_o   (update_tage_ready),
      .predict_i         (predict),
      .accept_i          (ids_accept),
      .accept_id_i       (pred_p2_id),
      .accept_record_i   (pred_p2_record),
      .update_i          (update_train),
      .update_id_i       (fe_tage_update_id_i),
      .update_taken_i    (fe_tage_update_taken_i),
      .use_alt_o         (update_pred_use_alt),
      .theta_o           (update_pred_theta),
      .x0_base_read_o    (update_x0_base_read),
      .x0_tagged_read_o  (update_x0_tagged_read),
      .x0_sc_read_o      (update_x0_sc_read),
      .x0_base_row_o     (update_x0_base_row),
      .x0_tagged_row_o   (update_x0_tagged_row),
      .x0_bias_row_o     (update_x0_bias_row),
      .x0_gehl_row_o     (update_x0_gehl_row),
      .base_row_i        (tables_base_row),
      .tagged_row_i      (tables_tagged_row),
      .bias_row_i        (tables_bias_row),
      .gehl_row_i        (tables_gehl_row),
      .base_write_o      (update_base_write),
      .base_write_row_o  (update_base_write_row),
      .base_wdata_o      (update_base_wdata),
      .tagged_write_o    (update_tagged_write),
      .tagged_write_row_o(update_tagged_write_row),
      .tagged_wdata_o    (update_tagged_wdata),
      .bias_write_o      (update_bias_write),
      .bias_write_row_o  (update_bias_write_row),
      .bias_wdata_o      (update_bias_wdata),
      .gehl_write_o      (update_gehl_write),
      .gehl_write_row_o  (update_gehl_write_row),
      .gehl_wdata_o      (update_gehl_wdata),
      .drop_o            (tage_fe_update_drop_o),
      .alloc_o           (tage_fe_alloc_o)
  );

endmodule
