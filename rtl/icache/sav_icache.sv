// Coherent 64 KiB 4-way L1 instruction cache with its ACE read master.
module sav_icache
  import sav_pkg::*;
#(
    parameter int unsigned MshrCount = DefaultMshrCount,
    parameter int unsigned PbLines   = DefaultPbLines
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               be_icache_redirect_valid_i,
    input  redirect_t          be_icache_redirect_i,
    // fetch
    input  logic               fetch_icache_req_valid_i,
    input  icache_fetch_req_t  fetch_icache_req_i,
    output logic               icache_fetch_req_ready_o,
    output logic               icache_fetch_resp_valid_o,
    output icache_fetch_resp_t icache_fetch_resp_o,
    input  logic               fetch_icache_kill_i,
    // walk
    input  logic               bpu_icache_walk_valid_i,
    input  icache_walk_req_t   bpu_icache_walk_i,
    output logic               icache_bpu_walk_ready_o,
    output logic               icache_bpu_walk_resp_valid_o,
    output icache_walk_resp_t  icache_bpu_walk_resp_o,
    // prefetch probes
    input  logic               pfe_icache_probe_valid_i,
    input  icache_probe_req_t  pfe_icache_probe_i,
    output logic               icache_pfe_probe_ready_o,
    // ACE read and snoop channels
    output logic               icache_ace_ar_valid_o,
    output ace_ar_t            icache_ace_ar_o,
    input  logic               ace_icache_ar_ready_i,
    input  logic               ace_icache_r_valid_i,
    input  ace_r_t             ace_icache_r_i,
    output logic               icache_ace_r_ready_o,
    output logic               icache_ace_rack_o,
    input  logic               ace_icache_ac_valid_i,
    input  ace_ac_t            ace_icache_ac_i,
    output logic               icache_ace_ac_ready_o,
    output logic               icache_ace_cr_valid_o,
    output ace_cr_t            icache_ace_cr_o,
    input  logic               ace_icache_cr_ready_i,
    output sav_events_t        icache_csr_events_o,
    output sav_status_t        icache_csr_status_o
);
endmodule
