// Fetch target queue of predicted basic blocks.
module sav_ftq
  import sav_pkg::*;
#(
    parameter int unsigned FtqDepth = DefaultFtqDepth
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // back end
    input  logic                   be_ftq_redirect_valid_i,
    input  redirect_t              be_ftq_redirect_i,
    input  logic                   be_ftq_commit_valid_i,
    input  commit_t                be_ftq_commit_i,
    // fetch resteer
    input  logic                   fetch_ftq_resteer_valid_i,
    input  resteer_t               fetch_ftq_resteer_i,
    // push from the BPU
    input  logic                   bpu_ftq_push_valid_i,
    input  ftq_entry_t             bpu_ftq_push_entry_i,
    output logic                   ftq_bpu_ready_o,
    output block_id_t              ftq_bpu_tail_id_o,
    output ftq_entry_t             ftq_bpu_commit_entry_o,
    output ftq_entry_t             ftq_bpu_redirect_entry_o,
    output ftq_entry_t             ftq_bpu_resteer_entry_o,
    // fetch
    output logic                   ftq_fetch_valid_o,
    output block_id_t              ftq_fetch_id_o,
    output ftq_entry_t             ftq_fetch_entry_o,
    output ftq_xlate_t       [1:0] ftq_fetch_xlate_o,
    output logic                   ftq_fetch_next_valid_o,
    output ftq_entry_t             ftq_fetch_next_entry_o,
    input  logic                   fetch_ftq_advance_i,
    // prefetch engine
    output logic                   ftq_pfe_valid_o,
    output block_id_t              ftq_pfe_id_o,
    output ftq_entry_t             ftq_pfe_entry_o,
    input  logic                   pfe_ftq_advance_i,
    input  logic                   pfe_ftq_xlate_valid_i,
    input  ftq_xlate_write_t       pfe_ftq_xlate_i
);
endmodule
