// Block prediction pipeline with gshare, RAS, probe walk and commit training.
module sav_bpu
  import sav_pkg::*;
#(
    parameter int unsigned BtbEntries = DefaultBtbEntries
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
    input  ftq_entry_t        ftq_bpu_commit_entry_i,
    input  ftq_entry_t        ftq_bpu_redirect_entry_i,
    input  ftq_entry_t        ftq_bpu_resteer_entry_i,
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
endmodule
