// Savona-IFU instruction-delivery front end.
module sav_top
  import sav_pkg::*;
#(
    parameter int unsigned BtbEntries        = DefaultBtbEntries,
    parameter int unsigned FtqDepth          = DefaultFtqDepth,
    parameter int unsigned MshrCount         = DefaultMshrCount,
    parameter int unsigned PbLines           = DefaultPbLines,
    parameter bit          UseTage           = 1'b0,
    parameter int unsigned TageTaggedEntries = sav_tage_pkg::DefaultTaggedEntries
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    output logic                           ifu_be_init_done_o,
    // back end
    input  logic                           be_ifu_redirect_valid_i,
    input  redirect_t                      be_ifu_redirect_i,
    input  logic                           be_ifu_commit_valid_i,
    input  commit_t                        be_ifu_commit_i,
    // decode
    output logic                           ifu_dec_valid_o,
    output dec_packet_t                    ifu_dec_packet_o,
    input  logic                           dec_ifu_ready_i,
    // translation
    output logic                           ifu_mmu_req_valid_o,
    output xlate_req_t                     ifu_mmu_req_o,
    input  logic                           mmu_ifu_req_ready_i,
    input  logic                           mmu_ifu_resp_valid_i,
    input  xlate_resp_t                    mmu_ifu_resp_i,
    // ACE read and snoop channels
    output logic                           ifu_ace_ar_valid_o,
    output ace_ar_t                        ifu_ace_ar_o,
    input  logic                           ace_ifu_ar_ready_i,
    input  logic                           ace_ifu_r_valid_i,
    input  ace_r_t                         ace_ifu_r_i,
    output logic                           ifu_ace_r_ready_o,
    output logic                           ifu_ace_rack_o,
    input  logic                           ace_ifu_ac_valid_i,
    input  ace_ac_t                        ace_ifu_ac_i,
    output logic                           ifu_ace_ac_ready_o,
    output logic                           ifu_ace_cr_valid_o,
    output ace_cr_t                        ifu_ace_cr_o,
    input  logic                           ace_ifu_cr_ready_i,
    output logic                           ifu_ace_cd_valid_o,
    output ace_cd_t                        ifu_ace_cd_o,
    input  logic                           ace_ifu_cd_ready_i,
    // ACE write channels, tied off
    output logic                           ifu_ace_aw_valid_o,
    output ace_aw_t                        ifu_ace_aw_o,
    input  logic                           ace_ifu_aw_ready_i,
    output logic                           ifu_ace_w_valid_o,
    output ace_w_t                         ifu_ace_w_o,
    input  logic                           ace_ifu_w_ready_i,
    input  logic                           ace_ifu_b_valid_i,
    input  ace_b_t                         ace_ifu_b_i,
    output logic                           ifu_ace_b_ready_o,
    output logic                           ifu_ace_wack_o,
    // APB registers
    input  logic                           apb_ifu_psel_i,
    input  logic                           apb_ifu_penable_i,
    input  apb_req_t                       apb_ifu_req_i,
    output logic        [ApbDataWidth-1:0] ifu_apb_prdata_o,
    output logic                           ifu_apb_pready_o,
    output logic                           ifu_apb_pslverr_o
);

  // RESET
  // sav_csr holds the synchronizer, so every unit's reset leaves a flop of a laid-out unit.
  logic                     rst_sync_n;

  // INTERNAL NETS
  logic                     ftq_bpu_ready;
  block_id_t                ftq_bpu_tail_id;
  ftq_training_t            ftq_bpu_commit_entry;
  ftq_repair_t              ftq_bpu_repair_entry;
  logic                     bpu_ftq_push_valid;
  ftq_entry_t               bpu_ftq_push_entry;
  logic                     ftq_fetch_valid;
  block_id_t                ftq_fetch_id;
  ftq_block_t               ftq_fetch_entry;
  ftq_xlate_t         [1:0] ftq_fetch_xlate;
  logic                     fetch_ftq_advance;
  fetch_progress_t          fetch_pfe_progress;
  logic                     ftq_pfe_valid;
  block_id_t                ftq_pfe_id;
  ftq_extent_t              ftq_pfe_entry;
  logic                     pfe_ftq_advance;
  logic                     pfe_ftq_rewind;
  logic                     pfe_ftq_xlate_valid;
  ftq_xlate_write_t         pfe_ftq_xlate;
  logic                     fetch_resteer_valid;
  resteer_t                 fetch_resteer;
  logic                     fetch_arb_req_valid;
  xlate_req_t               fetch_arb_req;
  logic                     arb_fetch_req_ready;
  logic                     arb_fetch_resp_valid;
  logic                     bpu_arb_req_valid;
  xlate_req_t               bpu_arb_req;
  logic                     arb_bpu_req_ready;
  logic                     arb_bpu_resp_valid;
  logic                     pfe_arb_req_valid;
  xlate_req_t               pfe_arb_req;
  logic                     arb_pfe_req_ready;
  logic                     arb_pfe_resp_valid;
  xlate_resp_t              arb_client_resp;
  logic                     arb_pfe_demand_valid;
  vpn_t                     arb_pfe_demand_vpn;
  logic                     fetch_icache_req_valid;
  icache_fetch_req_t        fetch_icache_req;
  logic                     icache_fetch_req_ready;
  logic                     icache_fetch_resp_valid;
  icache_fetch_resp_t       icache_fetch_resp;
  logic                     fetch_icache_kill;
  logic                     bpu_icache_walk_valid;
  icache_walk_req_t         bpu_icache_walk;
  logic                     icache_bpu_walk_ready;
  logic                     icache_bpu_walk_resp_valid;
  icache_walk_resp_t        icache_bpu_walk_resp;
  logic                     pfe_icache_probe_valid;
  icache_probe_req_t        pfe_icache_probe;
  logic                     icache_pfe_probe_ready;
  logic                     icache_pfe_pb_full;
  logic                     icache_pfe_demand_miss;
  block_id_t                icache_pfe_read_id;
  logic                     bpu_pfe_walk_active;
  vaddr_t                   bpu_pfe_walk_start;
  sav_config_t              csr_config;
  sav_status_t              icache_csr_status;
  sav_events_t              ftq_csr_events;
  sav_events_t              fetch_csr_events;
  sav_events_t              bpu_csr_events;
  sav_events_t              pfe_csr_events;
  sav_events_t              icache_csr_events;
  logic                     bpu_init_done;

  // BLOCK PREDICTION
  sav_bpu #(
      .BtbEntries       (BtbEntries),
      .FtqDepth         (FtqDepth),
      .UseTage          (UseTage),
      .TageTaggedEntries(TageTaggedEntries)
  ) u_bpu (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_sync_n),
      .be_bpu_redirect_valid_i     (be_ifu_redirect_valid_i),
      .be_bpu_redirect_i           (be_ifu_redirect_i),
      .be_bpu_commit_valid_i       (be_ifu_commit_valid_i),
      .be_bpu_commit_i             (be_ifu_commit_i),
      .fetch_bpu_resteer_valid_i   (fetch_resteer_valid),
      .fetch_bpu_resteer_i         (fetch_resteer),
      .bpu_ftq_push_valid_o        (bpu_ftq_push_valid),
      .bpu_ftq_push_entry_o        (bpu_ftq_push_entry),
      .ftq_bpu_ready_i             (ftq_bpu_ready),
      .ftq_bpu_tail_id_i           (ftq_bpu_tail_id),
      .ftq_bpu_commit_entry_i      (ftq_bpu_commit_entry),
      .ftq_bpu_repair_entry_i      (ftq_bpu_repair_entry),
      .bpu_xlate_req_valid_o       (bpu_arb_req_valid),
      .bpu_xlate_req_o             (bpu_arb_req),
      .xlate_bpu_req_ready_i       (arb_bpu_req_ready),
      .xlate_bpu_resp_valid_i      (arb_bpu_resp_valid),
      .xlate_bpu_resp_i            (arb_client_resp),
      .bpu_icache_walk_valid_o     (bpu_icache_walk_valid),
      .bpu_icache_walk_o           (bpu_icache_walk),
      .icache_bpu_walk_ready_i     (icache_bpu_walk_ready),
      .icache_bpu_walk_resp_valid_i(icache_bpu_walk_resp_valid),
      .icache_bpu_walk_resp_i      (icache_bpu_walk_resp),
      .bpu_pfe_walk_active_o       (bpu_pfe_walk_active),
      .bpu_pfe_walk_start_o        (bpu_pfe_walk_start),
      .bpu_top_init_done_o         (bpu_init_done),
      .bpu_csr_events_o            (bpu_csr_events)
  );

  // FETCH TARGET QUEUE
  sav_ftq #(
      .FtqDepth    (FtqDepth),
      .StoreHistory(!UseTage)
  ) u_ftq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .be_ftq_redirect_valid_i  (be_ifu_redirect_valid_i),
      .be_ftq_redirect_i        (be_ifu_redirect_i),
      .be_ftq_commit_valid_i    (be_ifu_commit_valid_i),
      .be_ftq_commit_i          (be_ifu_commit_i),
      .fetch_ftq_resteer_valid_i(fetch_resteer_valid),
      .fetch_ftq_resteer_i      (fetch_resteer),
      .bpu_ftq_push_valid_i     (bpu_ftq_push_valid),
      .bpu_ftq_push_entry_i     (bpu_ftq_push_entry),
      .ftq_bpu_ready_o          (ftq_bpu_ready),
      .ftq_bpu_tail_id_o        (ftq_bpu_tail_id),
      .ftq_bpu_commit_entry_o   (ftq_bpu_commit_entry),
      .ftq_bpu_repair_entry_o   (ftq_bpu_repair_entry),
      .ftq_fetch_valid_o        (ftq_fetch_valid),
      .ftq_fetch_id_o           (ftq_fetch_id),
      .ftq_fetch_entry_o        (ftq_fetch_entry),
      .ftq_fetch_xlate_o        (ftq_fetch_xlate),
      .fetch_ftq_advance_i      (fetch_ftq_advance),
      .ftq_pfe_valid_o          (ftq_pfe_valid),
      .ftq_pfe_id_o             (ftq_pfe_id),
      .ftq_pfe_entry_o          (ftq_pfe_entry),
      .pfe_ftq_advance_i        (pfe_ftq_advance),
      .pfe_ftq_rewind_i         (pfe_ftq_rewind),
      .pfe_ftq_xlate_valid_i    (pfe_ftq_xlate_valid),
      .pfe_ftq_xlate_i          (pfe_ftq_xlate),
      .ftq_csr_events_o         (ftq_csr_events)
  );

  // FETCH
  sav_fetch u_fetch (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .be_fetch_redirect_valid_i(be_ifu_redirect_valid_i),
      .be_fetch_redirect_i      (be_ifu_redirect_i),
      .ftq_fetch_valid_i        (ftq_fetch_valid),
      .ftq_fetch_id_i           (ftq_fetch_id),
      .ftq_fetch_entry_i        (ftq_fetch_entry),
      .ftq_fetch_xlate_i        (ftq_fetch_xlate),
      .fetch_ftq_advance_o      (fetch_ftq_advance),
      .fetch_pfe_progress_o     (fetch_pfe_progress),
      .fetch_bpu_resteer_valid_o(fetch_resteer_valid),
      .fetch_bpu_resteer_o      (fetch_resteer),
      .fetch_xlate_req_valid_o  (fetch_arb_req_valid),
      .fetch_xlate_req_o        (fetch_arb_req),
      .xlate_fetch_req_ready_i  (arb_fetch_req_ready),
      .xlate_fetch_resp_valid_i (arb_fetch_resp_valid),
      .xlate_fetch_resp_i       (arb_client_resp),
      .fetch_icache_req_valid_o (fetch_icache_req_valid),
      .fetch_icache_req_o       (fetch_icache_req),
      .icache_fetch_req_ready_i (icache_fetch_req_ready),
      .icache_fetch_resp_valid_i(icache_fetch_resp_valid),
      .icache_fetch_resp_i      (icache_fetch_resp),
      .fetch_icache_kill_o      (fetch_icache_kill),
      .fetch_dec_valid_o        (ifu_dec_valid_o),
      .fetch_dec_packet_o       (ifu_dec_packet_o),
      .dec_fetch_ready_i        (dec_ifu_ready_i),
      .fetch_csr_events_o       (fetch_csr_events)
  );

  // PREFETCH ENGINE
  sav_pfe #(
      .FtqDepth(FtqDepth)
  ) u_pfe (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .be_pfe_redirect_valid_i  (be_ifu_redirect_valid_i),
      .be_pfe_redirect_i        (be_ifu_redirect_i),
      .fetch_pfe_resteer_valid_i(fetch_resteer_valid),
      .csr_pfe_config_i         (csr_config),
      .ftq_pfe_valid_i          (ftq_pfe_valid),
      .ftq_pfe_id_i             (ftq_pfe_id),
      .ftq_pfe_entry_i          (ftq_pfe_entry),
      .ftq_pfe_fetch_id_i       (ftq_fetch_id),
      .ftq_pfe_tail_id_i        (ftq_bpu_tail_id),
      .fetch_pfe_progress_i     (fetch_pfe_progress),
      .pfe_ftq_advance_o        (pfe_ftq_advance),
      .pfe_ftq_rewind_o         (pfe_ftq_rewind),
      .pfe_ftq_xlate_valid_o    (pfe_ftq_xlate_valid),
      .pfe_ftq_xlate_o          (pfe_ftq_xlate),
      .bpu_pfe_walk_active_i    (bpu_pfe_walk_active),
      .bpu_pfe_walk_start_i     (bpu_pfe_walk_start),
      .pfe_xlate_req_valid_o    (pfe_arb_req_valid),
      .pfe_xlate_req_o          (pfe_arb_req),
      .xlate_pfe_req_ready_i    (arb_pfe_req_ready),
      .xlate_pfe_resp_valid_i   (arb_pfe_resp_valid),
      .xlate_pfe_resp_i         (arb_client_resp),
      .xlate_pfe_demand_valid_i (arb_pfe_demand_valid),
      .xlate_pfe_demand_vpn_i   (arb_pfe_demand_vpn),
      .pfe_icache_probe_valid_o (pfe_icache_probe_valid),
      .pfe_icache_probe_o       (pfe_icache_probe),
      .icache_pfe_probe_ready_i (icache_pfe_probe_ready),
      .icache_pfe_pb_full_i     (icache_pfe_pb_full),
      .icache_pfe_demand_miss_i (icache_pfe_demand_miss),
      .icache_pfe_read_id_i     (icache_pfe_read_id),
      .pfe_csr_events_o         (pfe_csr_events)
  );

  // TRANSLATION PORT
  sav_xlate_arb u_xlate_arb (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .be_arb_redirect_valid_i  (be_ifu_redirect_valid_i),
      .fetch_arb_resteer_valid_i(fetch_resteer_valid),
      .fetch_arb_req_valid_i    (fetch_arb_req_valid),
      .fetch_arb_req_i          (fetch_arb_req),
      .arb_fetch_req_ready_o    (arb_fetch_req_ready),
      .arb_fetch_resp_valid_o   (arb_fetch_resp_valid),
      .bpu_arb_req_valid_i      (bpu_arb_req_valid),
      .bpu_arb_req_i            (bpu_arb_req),
      .arb_bpu_req_ready_o      (arb_bpu_req_ready),
      .arb_bpu_resp_valid_o     (arb_bpu_resp_valid),
      .pfe_arb_req_valid_i      (pfe_arb_req_valid),
      .pfe_arb_req_i            (pfe_arb_req),
      .arb_pfe_req_ready_o      (arb_pfe_req_ready),
      .arb_pfe_resp_valid_o     (arb_pfe_resp_valid),
      .arb_client_resp_o        (arb_client_resp),
      .arb_pfe_demand_valid_o   (arb_pfe_demand_valid),
      .arb_pfe_demand_vpn_o     (arb_pfe_demand_vpn),
      .arb_mmu_req_valid_o      (ifu_mmu_req_valid_o),
      .arb_mmu_req_o            (ifu_mmu_req_o),
      .mmu_arb_req_ready_i      (mmu_ifu_req_ready_i),
      .mmu_arb_resp_valid_i     (mmu_ifu_resp_valid_i),
      .mmu_arb_resp_i           (mmu_ifu_resp_i)
  );

  // INSTRUCTION CACHE
  sav_icache #(
      .MshrCount(MshrCount),
      .PbLines  (PbLines),
      .FtqDepth (FtqDepth)
  ) u_icache (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_sync_n),
      .be_icache_redirect_valid_i  (be_ifu_redirect_valid_i),
      .be_icache_redirect_i        (be_ifu_redirect_i),
      .fetch_icache_req_valid_i    (fetch_icache_req_valid),
      .fetch_icache_req_i          (fetch_icache_req),
      .icache_fetch_req_ready_o    (icache_fetch_req_ready),
      .icache_fetch_resp_valid_o   (icache_fetch_resp_valid),
      .icache_fetch_resp_o         (icache_fetch_resp),
      .fetch_icache_kill_i         (fetch_icache_kill),
      .ftq_icache_fetch_id_i       (ftq_fetch_id),
      .bpu_icache_walk_valid_i     (bpu_icache_walk_valid),
      .bpu_icache_walk_i           (bpu_icache_walk),
      .icache_bpu_walk_ready_o     (icache_bpu_walk_ready),
      .icache_bpu_walk_resp_valid_o(icache_bpu_walk_resp_valid),
      .icache_bpu_walk_resp_o      (icache_bpu_walk_resp),
      .pfe_icache_probe_valid_i    (pfe_icache_probe_valid),
      .pfe_icache_probe_i          (pfe_icache_probe),
      .icache_pfe_probe_ready_o    (icache_pfe_probe_ready),
      .icache_pfe_pb_full_o        (icache_pfe_pb_full),
      .icache_pfe_demand_miss_o    (icache_pfe_demand_miss),
      .icache_pfe_read_id_o        (icache_pfe_read_id),
      .icache_ace_ar_valid_o       (ifu_ace_ar_valid_o),
      .icache_ace_ar_o             (ifu_ace_ar_o),
      .ace_icache_ar_ready_i       (ace_ifu_ar_ready_i),
      .ace_icache_r_valid_i        (ace_ifu_r_valid_i),
      .ace_icache_r_i              (ace_ifu_r_i),
      .icache_ace_r_ready_o        (ifu_ace_r_ready_o),
      .icache_ace_rack_o           (ifu_ace_rack_o),
      .ace_icache_ac_valid_i       (ace_ifu_ac_valid_i),
      .ace_icache_ac_i             (ace_ifu_ac_i),
      .icache_ace_ac_ready_o       (ifu_ace_ac_ready_o),
      .icache_ace_cr_valid_o       (ifu_ace_cr_valid_o),
      .icache_ace_cr_o             (ifu_ace_cr_o),
      .ace_icache_cr_ready_i       (ace_ifu_cr_ready_i),
      .icache_csr_events_o         (icache_csr_events),
      .icache_csr_status_o         (icache_csr_status)
  );

  // REGISTERS
  sav_csr u_csr (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .csr_top_rst_no         (rst_sync_n),
      .apb_csr_psel_i         (apb_ifu_psel_i),
      .apb_csr_penable_i      (apb_ifu_penable_i),
      .apb_csr_req_i          (apb_ifu_req_i),
      .csr_apb_prdata_o       (ifu_apb_prdata_o),
      .csr_apb_pready_o       (ifu_apb_pready_o),
      .csr_apb_pslverr_o      (ifu_apb_pslverr_o),
      .be_csr_redirect_valid_i(be_ifu_redirect_valid_i),
      .ftq_csr_events_i       (ftq_csr_events),
      .fetch_csr_events_i     (fetch_csr_events),
      .bpu_csr_events_i       (bpu_csr_events),
      .pfe_csr_events_i       (pfe_csr_events),
      .icache_csr_events_i    (icache_csr_events),
      .icache_csr_status_i    (icache_csr_status),
      .csr_top_config_o       (csr_config)
  );

  assign ifu_be_init_done_o = bpu_init_done;

  // TIED-OFF CHANNELS
  // Lines are always clean, so nothing is written back and CD carries no data.
  assign ifu_ace_cd_valid_o = 1'b0;
  assign ifu_ace_cd_o       = '0;
  assign ifu_ace_aw_valid_o = 1'b0;
  assign ifu_ace_aw_o       = '0;
  assign ifu_ace_w_valid_o  = 1'b0;
  assign ifu_ace_w_o        = '0;
  assign ifu_ace_b_ready_o  = 1'b1;
  assign ifu_ace_wack_o     = 1'b0;

  logic unused_tied_inputs;
  assign unused_tied_inputs = ^{ace_ifu_cd_ready_i, ace_ifu_aw_ready_i, ace_ifu_w_ready_i,
                                ace_ifu_b_valid_i, ace_ifu_b_i};

endmodule
