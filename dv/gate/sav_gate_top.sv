// Typed wrapper of the synthesized sav_top netlist for the top-level testbench.
module sav_gate_top
  import sav_pkg::*;
#(
    parameter int unsigned BtbEntries        = 1024,
    parameter int unsigned FtqDepth          = 8,
    parameter int unsigned MshrCount         = 4,
    parameter int unsigned PbLines           = 4,
    // The netlist is of the gshare build. These two only match the testbench's list.
    parameter bit          UseTage           = 1'b0,
    parameter int unsigned TageTaggedEntries = 1024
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

  // The netlist is the smallest tested build, so the testbench must be built at its sizes.
  initial begin
    if (BtbEntries != 1024 || FtqDepth != 8 || MshrCount != 4 || PbLines != 4)
      $fatal(1, "the netlist is the build with BTB 1,024, FTQ 8, MSHRs 4 and PB 4");
  end

  sav_top u_netlist (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ifu_be_init_done_o     (ifu_be_init_done_o),
      .be_ifu_redirect_valid_i(be_ifu_redirect_valid_i),
      .be_ifu_redirect_i      (be_ifu_redirect_i),
      .be_ifu_commit_valid_i  (be_ifu_commit_valid_i),
      .be_ifu_commit_i        (be_ifu_commit_i),
      .ifu_dec_valid_o        (ifu_dec_valid_o),
      .ifu_dec_packet_o       (ifu_dec_packet_o),
      .dec_ifu_ready_i        (dec_ifu_ready_i),
      .ifu_mmu_req_valid_o    (ifu_mmu_req_valid_o),
      .ifu_mmu_req_o          (ifu_mmu_req_o),
      .mmu_ifu_req_ready_i    (mmu_ifu_req_ready_i),
      .mmu_ifu_resp_valid_i   (mmu_ifu_resp_valid_i),
      .mmu_ifu_resp_i         (mmu_ifu_resp_i),
      .ifu_ace_ar_valid_o     (ifu_ace_ar_valid_o),
      .ifu_ace_ar_o           (ifu_ace_ar_o),
      .ace_ifu_ar_ready_i     (ace_ifu_ar_ready_i),
      .ace_ifu_r_valid_i      (ace_ifu_r_valid_i),
      .ace_ifu_r_i            (ace_ifu_r_i),
      .ifu_ace_r_ready_o      (ifu_ace_r_ready_o),
      .ifu_ace_rack_o         (ifu_ace_rack_o),
      .ace_ifu_ac_valid_i     (ace_ifu_ac_valid_i),
      .ace_ifu_ac_i           (ace_ifu_ac_i),
      .ifu_ace_ac_ready_o     (ifu_ace_ac_ready_o),
      .ifu_ace_cr_valid_o     (ifu_ace_cr_valid_o),
      .ifu_ace_cr_o           (ifu_ace_cr_o),
      .ace_ifu_cr_ready_i     (ace_ifu_cr_ready_i),
      .ifu_ace_cd_valid_o     (ifu_ace_cd_valid_o),
      .ifu_ace_cd_o           (ifu_ace_cd_o),
      .ace_ifu_cd_ready_i     (ace_ifu_cd_ready_i),
      .ifu_ace_aw_valid_o     (ifu_ace_aw_valid_o),
      .ifu_ace_aw_o           (ifu_ace_aw_o),
      .ace_ifu_aw_ready_i     (ace_ifu_aw_ready_i),
      .ifu_ace_w_valid_o      (ifu_ace_w_valid_o),
      .ifu_ace_w_o            (ifu_ace_w_o),
      .ace_ifu_w_ready_i      (ace_ifu_w_ready_i),
      .ace_ifu_b_valid_i      (ace_ifu_b_valid_i),
      .ace_ifu_b_i            (ace_ifu_b_i),
      .ifu_ace_b_ready_o      (ifu_ace_b_ready_o),
      .ifu_ace_wack_o         (ifu_ace_wack_o),
      .apb_ifu_psel_i         (apb_ifu_psel_i),
      .apb_ifu_penable_i      (apb_ifu_penable_i),
      .apb_ifu_req_i          (apb_ifu_req_i),
      .ifu_apb_prdata_o       (ifu_apb_prdata_o),
      .ifu_apb_pready_o       (ifu_apb_pready_o),
      .ifu_apb_pslverr_o      (ifu_apb_pslverr_o)
  );

  // CACHE FETCH PORT
  // The testbench checks every chunk at the fetch port of the L1-I by name. The netlist keeps
  // the hierarchy, so the nets are read at the ports of its cache instance.
  logic               fetch_icache_req_valid;
  icache_fetch_req_t  fetch_icache_req;
  logic               icache_fetch_req_ready;
  logic               icache_fetch_resp_valid;
  icache_fetch_resp_t icache_fetch_resp;
  logic               fetch_icache_kill;

  assign fetch_icache_req_valid  = u_netlist.u_icache.fetch_icache_req_valid_i;
  assign fetch_icache_req        = u_netlist.u_icache.fetch_icache_req_i;
  assign icache_fetch_req_ready  = u_netlist.u_icache.icache_fetch_req_ready_o;
  assign icache_fetch_resp_valid = u_netlist.u_icache.icache_fetch_resp_valid_o;
  assign icache_fetch_resp       = u_netlist.u_icache.icache_fetch_resp_o;
  assign fetch_icache_kill       = u_netlist.u_icache.fetch_icache_kill_i;

endmodule
