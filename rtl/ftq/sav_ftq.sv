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
    input  logic                   pfe_ftq_rewind_i,
    input  logic                   pfe_ftq_xlate_valid_i,
    input  ftq_xlate_write_t       pfe_ftq_xlate_i
);

  localparam int unsigned IndexWidth = $clog2(FtqDepth);
  localparam int unsigned PointerWidth = IndexWidth + 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PointerWidth-1:0] pointer_t;

  // Only the block IDs and control fields of the back-end ports are read
  // here, the rest goes to the BPU.
  /* verilator lint_off UNUSEDSIGNAL */
  redirect_t redirect_unused;
  commit_t   commit_unused;
  assign redirect_unused = be_ftq_redirect_i;
  assign commit_unused   = be_ftq_commit_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // POINTERS AND ENTRIES
  pointer_t                       tail_q;
  pointer_t                       fetch_q;
  pointer_t                       prefetch_q;
  pointer_t                       commit_q;
  pointer_t                       tail_d;
  pointer_t                       fetch_d;
  pointer_t                       prefetch_d;
  pointer_t                       commit_d;
  logic                           pointer_enable;

  ftq_entry_t [FtqDepth-1:0]      entry_q;
  ftq_xlate_t [FtqDepth-1:0][1:0] xlate_q;

  // CYCLE EVENTS
  logic                           redirect;
  logic                           resteer;
  logic                           flush;
  logic                           push;
  logic                           commit_last;
  logic                           full;
  pointer_t                       redirect_pointer;
  pointer_t                       resteer_pointer;
  index_t                         commit_index;
  pointer_t                       xlate_pointer;
  pointer_t                       fetch_next_pointer;

  assign redirect           = be_ftq_redirect_valid_i;
  assign resteer            = fetch_ftq_resteer_valid_i && !redirect;
  assign flush              = redirect || resteer;
  assign full               = (tail_q - commit_q) == PointerWidth'(FtqDepth);
  assign push               = bpu_ftq_push_valid_i && !full && !flush;
  assign commit_last        = be_ftq_commit_valid_i && be_ftq_commit_i.last;

  assign redirect_pointer   = be_ftq_redirect_i.block_id[PointerWidth-1:0];
  assign resteer_pointer    = fetch_ftq_resteer_i.block_id[PointerWidth-1:0];
  assign commit_index       = be_ftq_commit_i.block_id[IndexWidth-1:0];
  assign xlate_pointer      = pfe_ftq_xlate_i.block_id[PointerWidth-1:0];
  assign fetch_next_pointer = fetch_q + 1'b1;

  // POINTER UPDATE
  pointer_t fetch_step;
  pointer_t prefetch_step;
  logic     fetch_passes_prefetch;

  assign fetch_step = fetch_q + PointerWidth'(fetch_ftq_advance_i);
  assign prefetch_step = prefetch_q + PointerWidth'(pfe_ftq_advance_i);

  // Both pointers sit in [commit, tail], so their distances from commit
  // order them across the wrap.
  assign fetch_passes_prefetch = (fetch_step - commit_q) > (prefetch_step - commit_q);

  always_comb begin
    tail_d     = tail_q + PointerWidth'(push);
    fetch_d    = fetch_step;
    prefetch_d = (fetch_passes_prefetch || pfe_ftq_rewind_i) ? fetch_step : prefetch_step;
    commit_d   = commit_q + PointerWidth'(commit_last);
    if (redirect) begin
      tail_d     = be_ftq_redirect_i.keep ? redirect_pointer + 1'b1 : redirect_pointer;
      fetch_d    = tail_d;
      prefetch_d = tail_d;
    end else if (resteer) begin
      tail_d     = fetch_ftq_resteer_i.keep ? resteer_pointer + 1'b1 : resteer_pointer;
      fetch_d    = tail_d;
      prefetch_d = tail_d;
    end
  end

  assign pointer_enable = push || commit_last || flush || fetch_ftq_advance_i || pfe_ftq_advance_i ||
                          pfe_ftq_rewind_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q     <= '0;
      fetch_q    <= '0;
      prefetch_q <= '0;
      commit_q   <= '0;
    end else if (pointer_enable) begin
      tail_q     <= tail_d;
      fetch_q    <= fetch_d;
      prefetch_q <= prefetch_d;
      commit_q   <= commit_d;
    end
  end

  // ENTRY WRITES
  index_t        redirect_index;
  index_t        resteer_index;
  index_t        tail_index;
  ftq_entry_t    resteer_entry;
  block_length_t resteer_distance;

  assign redirect_index = redirect_pointer[IndexWidth-1:0];
  assign resteer_index = resteer_pointer[IndexWidth-1:0];
  assign tail_index = tail_q[IndexWidth-1:0];
  assign resteer_entry = entry_q[resteer_index];

  // Cut length in parcels from the low bits only, because a block is never
  // longer than 2**BlockLengthWidth parcels.
  assign resteer_distance = fetch_ftq_resteer_i.pc[BlockLengthWidth:1] -
                            resteer_entry.start[BlockLengthWidth:1];

  always_ff @(posedge clk_i) begin
    if (redirect && be_ftq_redirect_i.keep) begin
      entry_q[redirect_index].next_pc <= be_ftq_redirect_i.target;
      entry_q[redirect_index].taken   <= be_ftq_redirect_i.taken;
    end
    if (resteer && fetch_ftq_resteer_i.keep) begin
      entry_q[resteer_index].length      <= resteer_distance;
      entry_q[resteer_index].next_pc     <= fetch_ftq_resteer_i.pc;
      entry_q[resteer_index].taken       <= 1'b0;
      entry_q[resteer_index].branch_type <= BR_NONE;
    end
    if (push) begin
      entry_q[tail_index] <= bpu_ftq_push_entry_i;
    end
  end

  // TRANSLATION SLOTS
  logic   xlate_write;
  logic   xlate_in_range;
  logic   xlate_page_match;
  index_t xlate_index;
  vpn_t   xlate_start_page;

  assign xlate_index = xlate_pointer[IndexWidth-1:0];
  assign xlate_start_page = entry_q[xlate_index].start[VaddrWidth-1:PageOffsetWidth];
  assign xlate_in_range = (xlate_pointer - commit_q) < (tail_q - commit_q);
  assign xlate_page_match = pfe_ftq_xlate_i.vpn == (xlate_start_page +
                                                     VpnWidth'(pfe_ftq_xlate_i.slot));
  assign xlate_write = pfe_ftq_xlate_valid_i && xlate_in_range && xlate_page_match && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlate_q <= '0;
    end else begin
      if (xlate_write) begin
        xlate_q[xlate_index][pfe_ftq_xlate_i.slot] <= pfe_ftq_xlate_i.xlate;
      end
      if (push) begin
        xlate_q[tail_index] <= '0;
      end
    end
  end

  // READ PORTS
  assign ftq_bpu_ready_o          = !full;
  assign ftq_bpu_tail_id_o        = block_id_t'(tail_q);
  assign ftq_bpu_commit_entry_o   = entry_q[commit_index];
  assign ftq_bpu_redirect_entry_o = entry_q[redirect_index];
  assign ftq_bpu_resteer_entry_o  = resteer_entry;

  assign ftq_fetch_valid_o        = fetch_q != tail_q;
  assign ftq_fetch_id_o           = block_id_t'(fetch_q);
  assign ftq_fetch_entry_o        = entry_q[fetch_q[IndexWidth-1:0]];
  assign ftq_fetch_xlate_o        = xlate_q[fetch_q[IndexWidth-1:0]];
  assign ftq_fetch_next_valid_o   = ftq_fetch_valid_o && (fetch_next_pointer != tail_q);
  assign ftq_fetch_next_entry_o   = entry_q[fetch_next_pointer[IndexWidth-1:0]];

  assign ftq_pfe_valid_o          = prefetch_q != tail_q;
  assign ftq_pfe_id_o             = block_id_t'(prefetch_q);
  assign ftq_pfe_entry_o          = entry_q[prefetch_q[IndexWidth-1:0]];

endmodule
