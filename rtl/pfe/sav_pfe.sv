// Prefetch engine: scans the FTQ ahead of fetch and probes the L1-I.
module sav_pfe
  import sav_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              be_pfe_redirect_valid_i,
    input  redirect_t         be_pfe_redirect_i,
    input  logic              fetch_pfe_resteer_valid_i,
    input  sav_config_t       csr_pfe_config_i,
    // fetch target queue
    input  logic              ftq_pfe_valid_i,
    input  block_id_t         ftq_pfe_id_i,
    input  ftq_entry_t        ftq_pfe_entry_i,
    output logic              pfe_ftq_advance_o,
    output logic              pfe_ftq_xlate_valid_o,
    output ftq_xlate_write_t  pfe_ftq_xlate_o,
    // throttled prefetch during a walk
    input  logic              bpu_pfe_walk_active_i,
    input  vaddr_t            bpu_pfe_walk_start_i,
    // translation
    output logic              pfe_xlate_req_valid_o,
    output xlate_req_t        pfe_xlate_req_o,
    input  logic              xlate_pfe_req_ready_i,
    input  logic              xlate_pfe_resp_valid_i,
    input  xlate_resp_t       xlate_pfe_resp_i,
    // probes
    output logic              pfe_icache_probe_valid_o,
    output icache_probe_req_t pfe_icache_probe_o,
    input  logic              icache_pfe_probe_ready_i,
    output sav_events_t       pfe_csr_events_o
);
endmodule
