// APB registers: prefetch controls, protocol status and event counters.
module sav_csr
  import sav_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           apb_csr_psel_i,
    input  logic                           apb_csr_penable_i,
    input  apb_req_t                       apb_csr_req_i,
    output logic        [ApbDataWidth-1:0] csr_apb_prdata_o,
    output logic                           csr_apb_pready_o,
    output logic                           csr_apb_pslverr_o,
    input  sav_events_t                    top_csr_events_i,
    input  sav_status_t                    icache_csr_status_i,
    output sav_config_t                    csr_top_config_o
);
endmodule
