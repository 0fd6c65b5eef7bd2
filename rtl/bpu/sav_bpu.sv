// Block prediction pipeline with gshare or sav_tage, RAS, probe walk and commit training.
module sav_bpu
  import sav_pkg::*;
  import sav_bpu_pkg::*;
#(
    parameter  int unsigned BtbEntries        = DefaultBtbEntries,
    parameter  int unsigned FtqDepth          = DefaultFtqDepth,
    parameter  bit          UseTage           = 1'b0,
    parameter  int unsigned TageTaggedEntries = sav_tage_pkg::DefaultTaggedEntries,
    localparam int unsigned IdWidth           = $clog2(FtqDepth)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              be_bpu_redirect_valid_i,
    input  redirect_t         be_bpu_redirect_i,
    input  logic              be_bpu_commit_valid_i,
    input  commit_t           be_bpu_commit_i,
    input  logic              fetch_bpu_resteer_valid_i,
    input  resteer_t          fetch_bpu_resteer_i,
    // fetch target queue
    output logic              bpu_ftq_push_valid_o,
    output ftq_entry_t        bpu_ftq_push_entry_o,
    input  logic              ftq_bpu_ready_i,
    input  block_id_t         ftq_bpu_tail_id_i,
    input  ftq_training_t     ftq_bpu_commit_entry_i,
    input  ftq_repair_t       ftq_bpu_repair_entry_i,
    // walk translation
    output logic              bpu_xlate_req_valid_o,
    output xlate_req_t        bpu_xlate_req_o,
    input  logic              xlate_bpu_req_ready_i,
    input  logic              xlate_bpu_resp_valid_i,
    input  xlate_resp_t       xlate_bpu_resp_i,
    // walk probes
    output logic              bpu_icache_walk_valid_o,
    output icache_walk_req_t  bpu_icache_walk_o,
    input  logic              icache_bpu_walk_ready_i,
    input  logic              icache_bpu_walk_resp_valid_i,
    input  icache_walk_resp_t icache_bpu_walk_resp_i,
    // throttled prefetch during a walk
    output logic              bpu_pfe_walk_active_o,
    output vaddr_t            bpu_pfe_walk_start_o,
    output logic              bpu_top_init_done_o,
    output sav_events_t       bpu_csr_events_o
);

  // BTB
  logic                                           btb_bpu_init_done;
  logic                                           btb_bpu_lookup_ready;
  logic                                           bpu_btb_lookup_valid;
  vaddr_t                                         bpu_btb_lookup_start;
  logic                                           bpu_btb_lookup_ignore;
  logic                                           btb_bpu_hit;
  logic                                           btb_bpu_fifo_hit;
  logic            [             BtbWayWidth-1:0] btb_bpu_hit_way;
  logic            [             BtbWayWidth-1:0] btb_bpu_victim_way;
  btb_entry_t                                     btb_bpu_entry;
  vaddr_t                                         btb_bpu_fall_through;
  logic                                           bpu_btb_accept;
  logic            [                VpnWidth-1:0] btb_bpu_far_page;
  logic                                           bpu_btb_write_valid;
  btb_write_t                                     bpu_btb_write;
  logic                                           btb_bpu_write_ready;
  logic                                           bpu_btb_fifo_push_valid;
  sav_events_t                                    btb_bpu_events;

  // RAS
  ras_checkpoint_t                                ras_top;
  logic                                           ras_restore;
  ras_checkpoint_t                                ras_restore_checkpoint;
  logic                                           ras_pop;
  logic                                           ras_push;
  vaddr_t                                         ras_push_value;

  // COMMIT TRAINING
  logic                                           gshare_write;
  logic            [     GshareRowIndexWidth-1:0] gshare_write_row;
  logic            [          GshareRowWidth-1:0] gshare_write_data;
  logic                                           btb_write_valid;
  btb_write_t                                     btb_write;

  // PROBE WALK
  logic                                           bpu_walk_start;
  vaddr_t                                         bpu_walk_start_pc;
  logic            [             BtbWayWidth-1:0] bpu_walk_way;
  logic                                           bpu_walk_abort;
  logic                                           walk_bpu_idle;
  logic                                           walk_bpu_lookup_ok;
  logic                                           walk_bpu_result_valid;
  walk_result_t                                   walk_bpu_result;
  logic                                           bpu_walk_result_accept;
  logic                                           walk_btb_install_valid;
  btb_write_t                                     walk_btb_install;
  logic                                           btb_walk_install_ready;
  logic                                           walk_btb_fifo_valid;
  vaddr_t                                         walk_btb_fifo_start;
  btb_entry_t                                     walk_btb_fifo_entry;
  logic            [                VpnWidth-1:0] walk_btb_fifo_target_page;
  logic                                           btb_walk_fifo_ready;

  // DIRECTION PREDICTOR PORTS
  logic                                           tage_bpu_init_done;
  logic                                           tage_bpu_predict_ready;
  logic                                           bpu_tage_predict_valid;
  logic            [                 IdWidth-1:0] bpu_tage_predict_id;
  vaddr_t                                         bpu_tage_predict_pc;
  logic                                           bpu_tage_predict_late;
  logic                                           tage_bpu_result_taken;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only.
  logic                                           tage_bpu_result_valid;
  logic            [                 IdWidth-1:0] tage_bpu_result_id;
  logic            [sav_tage_pkg::ErrorWidth-1:0] tage_bpu_error;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           bpu_tage_result_hold;
  logic                                           bpu_tage_result_accept;
  logic                                           bpu_tage_push_valid;
  logic                                           bpu_tage_push_taken;
  logic                                           bpu_tage_push_path;
  logic                                           bpu_tage_flip;
  logic                                           bpu_tage_restore_valid;
  logic            [                 IdWidth-1:0] bpu_tage_restore_id;
  logic                                           bpu_tage_restore_keep;
  logic                                           bpu_tage_restore_push;
  logic                                           bpu_tage_restore_taken;
  logic                                           bpu_tage_restore_path;
  logic                                           train_tage_update_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The FTQ slot bits of the block ID are the sav_tage ID.
  block_id_t                                      train_tage_update_id;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           train_tage_update_train;
  logic                                           train_tage_update_taken;

  // PREDICTION PIPELINE
  sav_bpu_pred #(
      .UseTage (UseTage),
      .FtqDepth(FtqDepth)
  ) u_pred (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .be_bpu_redirect_valid_i  (be_bpu_redirect_valid_i),
      .be_bpu_redirect_i        (be_bpu_redirect_i),
      .fetch_bpu_resteer_valid_i(fetch_bpu_resteer_valid_i),
      .fetch_bpu_resteer_i      (fetch_bpu_resteer_i),
      .bpu_ftq_push_valid_o     (bpu_ftq_push_valid_o),
      .bpu_ftq_push_entry_o     (bpu_ftq_push_entry_o),
      .ftq_bpu_ready_i          (ftq_bpu_ready_i),
      .ftq_bpu_tail_id_i        (ftq_bpu_tail_id_i),
      .ftq_bpu_repair_entry_i   (ftq_bpu_repair_entry_i),
      .bpu_top_init_done_o      (bpu_top_init_done_o),
      .bpu_csr_events_o         (bpu_csr_events_o),
      .btb_bpu_init_done_i      (btb_bpu_init_done),
      .btb_bpu_lookup_ready_i   (btb_bpu_lookup_ready),
      .bpu_btb_lookup_valid_o   (bpu_btb_lookup_valid),
      .bpu_btb_lookup_start_o   (bpu_btb_lookup_start),
      .bpu_btb_lookup_ignore_o  (bpu_btb_lookup_ignore),
      .btb_bpu_hit_i            (btb_bpu_hit),
      .btb_bpu_fifo_hit_i       (btb_bpu_fifo_hit),
      .btb_bpu_hit_way_i        (btb_bpu_hit_way),
      .btb_bpu_victim_way_i     (btb_bpu_victim_way),
      .btb_bpu_entry_i          (btb_bpu_entry),
      .btb_bpu_fall_through_i   (btb_bpu_fall_through),
      .bpu_btb_accept_o         (bpu_btb_accept),
      .btb_bpu_far_page_i       (btb_bpu_far_page),
      .bpu_btb_write_valid_o    (bpu_btb_write_valid),
      .bpu_btb_write_o          (bpu_btb_write),
      .btb_bpu_write_ready_i    (btb_bpu_write_ready),
      .bpu_btb_fifo_push_valid_o(bpu_btb_fifo_push_valid),
      .btb_bpu_events_i         (btb_bpu_events),
      .top_i                    (ras_top),
      .restore_o                (ras_restore),
      .restore_checkpoint_o     (ras_restore_checkpoint),
      .pop_o                    (ras_pop),
      .push_o                   (ras_push),
      .push_value_o             (ras_push_value),
      .gshare_write_i           (gshare_write),
      .gshare_write_row_i       (gshare_write_row),
      .gshare_write_data_i      (gshare_write_data),
      .btb_write_valid_i        (btb_write_valid),
      .btb_write_i              (btb_write),
      .bpu_walk_start_o         (bpu_walk_start),
      .bpu_walk_start_pc_o      (bpu_walk_start_pc),
      .bpu_walk_way_o           (bpu_walk_way),
      .bpu_walk_abort_o         (bpu_walk_abort),
      .walk_bpu_idle_i          (walk_bpu_idle),
      .walk_bpu_lookup_ok_i     (walk_bpu_lookup_ok),
      .walk_bpu_result_valid_i  (walk_bpu_result_valid),
      .walk_bpu_result_i        (walk_bpu_result),
      .bpu_walk_result_accept_o (bpu_walk_result_accept),
      .walk_btb_install_valid_i (walk_btb_install_valid),
      .walk_btb_install_i       (walk_btb_install),
      .btb_walk_install_ready_o (btb_walk_install_ready),
      .walk_btb_fifo_valid_i    (walk_btb_fifo_valid),
      .btb_walk_fifo_ready_o    (btb_walk_fifo_ready),
      .tage_bpu_init_done_i     (tage_bpu_init_done),
      .tage_bpu_predict_ready_i (tage_bpu_predict_ready),
      .bpu_tage_predict_valid_o (bpu_tage_predict_valid),
      .bpu_tage_predict_id_o    (bpu_tage_predict_id),
      .bpu_tage_predict_pc_o    (bpu_tage_predict_pc),
      .bpu_tage_predict_late_o  (bpu_tage_predict_late),
      .tage_bpu_result_taken_i  (tage_bpu_result_taken),
      .bpu_tage_result_hold_o   (bpu_tage_result_hold),
      .bpu_tage_result_accept_o (bpu_tage_result_accept),
      .bpu_tage_push_valid_o    (bpu_tage_push_valid),
      .bpu_tage_push_taken_o    (bpu_tage_push_taken),
      .bpu_tage_push_path_o     (bpu_tage_push_path),
      .bpu_tage_flip_o          (bpu_tage_flip),
      .bpu_tage_restore_valid_o (bpu_tage_restore_valid),
      .bpu_tage_restore_id_o    (bpu_tage_restore_id),
      .bpu_tage_restore_keep_o  (bpu_tage_restore_keep),
      .bpu_tage_restore_push_o  (bpu_tage_restore_push),
      .bpu_tage_restore_taken_o (bpu_tage_restore_taken),
      .bpu_tage_restore_path_o  (bpu_tage_restore_path)
  );

  // TAGE
  if (UseTage) begin : g_tage
    // Errors are asserted in the BPU checker, and sav_csr does not count
    // allocations.
    // verilator lint_off UNUSEDSIGNAL
    logic tage_result_confident;
    logic tage_alloc;
    // verilator lint_on UNUSEDSIGNAL

    sav_tage #(
        .IdCount      (FtqDepth),
        .TaggedEntries(TageTaggedEntries)
    ) u_tage (
        .clk_i                     (clk_i),
        .rst_ni                    (rst_ni),
        .fe_tage_predict_valid_i   (bpu_tage_predict_valid),
        .fe_tage_predict_id_i      (bpu_tage_predict_id),
        .fe_tage_predict_pc_i      (bpu_tage_predict_pc),
        .fe_tage_predict_late_i    (bpu_tage_predict_late),
        .fe_tage_predict_late_pc_i (btb_bpu_fall_through),
        .tage_fe_predict_ready_o   (tage_bpu_predict_ready),
        .tage_fe_result_valid_o    (tage_bpu_result_valid),
        .tage_fe_result_id_o       (tage_bpu_result_id),
        .tage_fe_result_taken_o    (tage_bpu_result_taken),
        .tage_fe_result_confident_o(tage_result_confident),
        .fe_tage_result_hold_i     (bpu_tage_result_hold),
        .fe_tage_result_accept_i   (bpu_tage_result_accept),
        .fe_tage_push_valid_i      (bpu_tage_push_valid),
        .fe_tage_push_taken_i      (bpu_tage_push_taken),
        .fe_tage_push_path_i       (bpu_tage_push_path),
        .fe_tage_flip_i            (bpu_tage_flip),
        .fe_tage_restore_valid_i   (bpu_tage_restore_valid),
        .fe_tage_restore_id_i      (bpu_tage_restore_id),
        .fe_tage_restore_keep_i    (bpu_tage_restore_keep),
        .fe_tage_restore_push_i    (bpu_tage_restore_push),
        .fe_tage_restore_taken_i   (bpu_tage_restore_taken),
        .fe_tage_restore_path_i    (bpu_tage_restore_path),
        .fe_tage_update_valid_i    (train_tage_update_valid),
        .fe_tage_update_id_i       (train_tage_update_id[IdWidth-1:0]),
        .fe_tage_update_train_i    (train_tage_update_train),
        .fe_tage_update_taken_i    (train_tage_update_taken),
        .tage_fe_init_done_o       (tage_bpu_init_done),
        .tage_fe_alloc_o           (tage_alloc),
        .tage_fe_error_o           (tage_bpu_error)
    );
  end else begin : g_no_tage
    // verilator lint_off UNUSEDSIGNAL
    logic unused_tage;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_tage = ^{bpu_tage_predict_valid, bpu_tage_predict_id, bpu_tage_predict_pc,
                           bpu_tage_predict_late,
                           bpu_tage_result_hold, bpu_tage_result_accept, bpu_tage_push_valid,
                           bpu_tage_push_taken, bpu_tage_push_path, bpu_tage_flip,
                           bpu_tage_restore_valid, bpu_tage_restore_id, bpu_tage_restore_keep,
                           bpu_tage_restore_push, bpu_tage_restore_taken,
                           bpu_tage_restore_path, train_tage_update_valid, train_tage_update_id,
                           train_tage_update_train, train_tage_update_taken};
    assign tage_bpu_init_done = 1'b1;
    assign tage_bpu_predict_ready = 1'b1;
    assign tage_bpu_result_taken = 1'b0;
    assign tage_bpu_result_valid = 1'b0;
    assign tage_bpu_result_id = '0;
    assign tage_bpu_error = '0;
  end

  // BTB
  sav_btb #(
      .BtbEntries(BtbEntries)
  ) u_btb (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .btb_bpu_init_done_o            (btb_bpu_init_done),
      .btb_bpu_lookup_ready_o         (btb_bpu_lookup_ready),
      .bpu_btb_lookup_valid_i         (bpu_btb_lookup_valid),
      .bpu_btb_lookup_start_i         (bpu_btb_lookup_start),
      .bpu_btb_lookup_ignore_i        (bpu_btb_lookup_ignore),
      .btb_bpu_hit_o                  (btb_bpu_hit),
      .btb_bpu_fifo_hit_o             (btb_bpu_fifo_hit),
      .btb_bpu_hit_way_o              (btb_bpu_hit_way),
      .btb_bpu_victim_way_o           (btb_bpu_victim_way),
      .btb_bpu_entry_o                (btb_bpu_entry),
      .btb_bpu_fall_through_o         (btb_bpu_fall_through),
      .bpu_btb_accept_i               (bpu_btb_accept),
      .btb_bpu_far_page_o             (btb_bpu_far_page),
      .bpu_btb_write_valid_i          (bpu_btb_write_valid),
      .bpu_btb_write_i                (bpu_btb_write),
      .btb_bpu_write_ready_o          (btb_bpu_write_ready),
      .bpu_btb_fifo_push_valid_i      (bpu_btb_fifo_push_valid),
      .bpu_btb_fifo_push_start_i      (walk_btb_fifo_start),
      .bpu_btb_fifo_push_entry_i      (walk_btb_fifo_entry),
      .bpu_btb_fifo_push_target_page_i(walk_btb_fifo_target_page),
      .btb_bpu_events_o               (btb_bpu_events)
  );

  // RAS
  sav_bpu_ras u_ras (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .top_o               (ras_top),
      .restore_i           (ras_restore),
      .restore_checkpoint_i(ras_restore_checkpoint),
      .pop_i               (ras_pop),
      .push_i              (ras_push),
      .push_value_i        (ras_push_value)
  );

  // COMMIT TRAINING
  sav_bpu_train u_train (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .commit_valid_i     (be_bpu_commit_valid_i),
      .commit_i           (be_bpu_commit_i),
      .commit_entry_i     (ftq_bpu_commit_entry_i),
      .redirect_valid_i   (be_bpu_redirect_valid_i),
      .redirect_i         (be_bpu_redirect_i),
      .gshare_write_o     (gshare_write),
      .gshare_write_row_o (gshare_write_row),
      .gshare_write_data_o(gshare_write_data),
      .tage_update_valid_o(train_tage_update_valid),
      .tage_update_id_o   (train_tage_update_id),
      .tage_update_train_o(train_tage_update_train),
      .tage_update_taken_o(train_tage_update_taken),
      .btb_write_valid_o  (btb_write_valid),
      .btb_write_o        (btb_write)
  );

  // PROBE WALK
  sav_bpu_walk u_walk (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .bpu_walk_start_i           (bpu_walk_start),
      .bpu_walk_start_pc_i        (bpu_walk_start_pc),
      .bpu_walk_way_i             (bpu_walk_way),
      .bpu_walk_abort_i           (bpu_walk_abort),
      .walk_bpu_idle_o            (walk_bpu_idle),
      .walk_bpu_lookup_ok_o       (walk_bpu_lookup_ok),
      .walk_bpu_active_o          (bpu_pfe_walk_active_o),
      .walk_bpu_start_o           (bpu_pfe_walk_start_o),
      .walk_bpu_result_valid_o    (walk_bpu_result_valid),
      .walk_bpu_result_o          (walk_bpu_result),
      .bpu_walk_result_accept_i   (bpu_walk_result_accept),
      .walk_xlate_req_valid_o     (bpu_xlate_req_valid_o),
      .walk_xlate_req_o           (bpu_xlate_req_o),
      .xlate_walk_req_ready_i     (xlate_bpu_req_ready_i),
      .xlate_walk_resp_valid_i    (xlate_bpu_resp_valid_i),
      .xlate_walk_resp_i          (xlate_bpu_resp_i),
      .walk_icache_req_valid_o    (bpu_icache_walk_valid_o),
      .walk_icache_req_o          (bpu_icache_walk_o),
      .icache_walk_req_ready_i    (icache_bpu_walk_ready_i),
      .icache_walk_resp_valid_i   (icache_bpu_walk_resp_valid_i),
      .icache_walk_resp_i         (icache_bpu_walk_resp_i),
      .walk_btb_install_valid_o   (walk_btb_install_valid),
      .walk_btb_install_o         (walk_btb_install),
      .btb_walk_install_ready_i   (btb_walk_install_ready),
      .walk_btb_fifo_valid_o      (walk_btb_fifo_valid),
      .walk_btb_fifo_start_o      (walk_btb_fifo_start),
      .walk_btb_fifo_entry_o      (walk_btb_fifo_entry),
      .walk_btb_fifo_target_page_o(walk_btb_fifo_target_page),
      .btb_walk_fifo_ready_i      (btb_walk_fifo_ready)
  );

endmodule
