// Chunk requests, fetch translation, alignment and decode packets.
module sav_fetch
  import sav_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     be_fetch_redirect_valid_i,
    input  redirect_t                be_fetch_redirect_i,
    // fetch target queue
    input  logic                     ftq_fetch_valid_i,
    input  block_id_t                ftq_fetch_id_i,
    input  ftq_entry_t               ftq_fetch_entry_i,
    input  ftq_xlate_t         [1:0] ftq_fetch_xlate_i,
    input  logic                     ftq_fetch_next_valid_i,
    input  ftq_entry_t               ftq_fetch_next_entry_i,
    output logic                     fetch_ftq_advance_o,
    // resteer to the FTQ and BPU
    output logic                     fetch_bpu_resteer_valid_o,
    output resteer_t                 fetch_bpu_resteer_o,
    // translation
    output logic                     fetch_xlate_req_valid_o,
    output xlate_req_t               fetch_xlate_req_o,
    input  logic                     xlate_fetch_req_ready_i,
    input  logic                     xlate_fetch_resp_valid_i,
    input  xlate_resp_t              xlate_fetch_resp_i,
    // instruction cache
    output logic                     fetch_icache_req_valid_o,
    output icache_fetch_req_t        fetch_icache_req_o,
    input  logic                     icache_fetch_req_ready_i,
    input  logic                     icache_fetch_resp_valid_i,
    input  icache_fetch_resp_t       icache_fetch_resp_i,
    output logic                     fetch_icache_kill_o,
    // decode
    output logic                     fetch_dec_valid_o,
    output dec_packet_t              fetch_dec_packet_o,
    input  logic                     dec_fetch_ready_i,
    output sav_events_t              fetch_csr_events_o
);
endmodule
