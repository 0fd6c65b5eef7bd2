// Fetch target queue of predicted basic blocks.
module sav_ftq
  import sav_pkg::*;
#(
    parameter int unsigned FtqDepth     = DefaultFtqDepth,
    parameter bit          StoreHistory = 1'b1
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
    output ftq_training_t          ftq_bpu_commit_entry_o,
    output ftq_repair_t            ftq_bpu_repair_entry_o,
    // fetch
    output logic                   ftq_fetch_valid_o,
    output block_id_t              ftq_fetch_id_o,
    output ftq_block_t             ftq_fetch_entry_o,
    output ftq_xlate_t       [1:0] ftq_fetch_xlate_o,
    input  logic                   fetch_ftq_advance_i,
    // prefetch engine
    output logic                   ftq_pfe_valid_o,
    output block_id_t              ftq_pfe_id_o,
    output ftq_extent_t            ftq_pfe_entry_o,
    input  logic                   pfe_ftq_advance_i,
    input  logic                   pfe_ftq_rewind_i,
    input  logic                   pfe_ftq_xlate_valid_i,
    input  ftq_xlate_write_t       pfe_ftq_xlate_i,
    // event counters
    output sav_events_t            ftq_csr_events_o
);

  localparam int unsigned IndexWidth = $clog2(FtqDepth);
  localparam int unsigned PointerWidth = IndexWidth + 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PointerWidth-1:0] pointer_t;

  // Predictor state that only redirect, resteer and commit read
  typedef struct packed {
    br_type_e               branch_type;
    logic                   btb_miss;
    logic                   btb_hit;
    logic [BtbWayWidth-1:0] btb_way;
    ras_checkpoint_t        ras;
  } recovery_t;

  // gshare history and row, not kept when sav_tage predicts
  typedef struct packed {
    logic [GhistWidth-1:0]     ghist;
    logic [GshareRowWidth-1:0] gshare_row;
  } history_t;

  // Only the block IDs and control fields of the back-end ports are read
  // here, the rest goes to the BPU.
  /* verilator lint_off UNUSEDSIGNAL */
  redirect_t redirect_unused;
  commit_t   commit_unused;
  assign redirect_unused = be_ftq_redirect_i;
  assign commit_unused   = be_ftq_commit_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // POINTERS AND ENTRIES
  pointer_t                         tail_q;
  pointer_t                         fetch_q;
  pointer_t                         prefetch_q;
  pointer_t                         commit_q;
  pointer_t                         tail_d;
  pointer_t                         fetch_d;
  pointer_t                         prefetch_d;
  pointer_t                         commit_d;
  logic                             pointer_enable;

  ftq_block_t [  FtqDepth-1:0]      block_q;
  // Recovery state stays in flops, not behind sav_ram_1r1w. A repair and a
  // commit can both read it in the cycle they arrive, and the wrapper has
  // one read port with a registered output.
  recovery_t  [  FtqDepth-1:0]      recovery_q;
  history_t                         commit_history;
  logic       [GhistWidth-1:0]      repair_ghist;
  ftq_xlate_t [  FtqDepth-1:0][1:0] xlate_q;

  // CYCLE EVENTS
  logic                             redirect;
  logic                             resteer;
  logic                             flush;
  logic                             push;
  logic                             commit_last;
  logic                             full;
  pointer_t                         redirect_pointer;
  pointer_t                         resteer_pointer;
  index_t                           commit_index;
  pointer_t                         xlate_pointer;

  assign redirect         = be_ftq_redirect_valid_i;
  assign resteer          = fetch_ftq_resteer_valid_i && !redirect;
  assign flush            = redirect || resteer;
  assign full             = (tail_q - commit_q) == PointerWidth'(FtqDepth);
  assign push             = bpu_ftq_push_valid_i && !full && !flush;
  assign commit_last      = be_ftq_commit_valid_i && be_ftq_commit_i.last;

  assign redirect_pointer = be_ftq_redirect_i.block_id[PointerWidth-1:0];
  assign resteer_pointer  = fetch_ftq_resteer_i.block_id[PointerWidth-1:0];
  assign commit_index     = be_ftq_commit_i.block_id[IndexWidth-1:0];
  assign xlate_pointer    = pfe_ftq_xlate_i.block_id[PointerWidth-1:0];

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
    prefetch_d = fetch_passes_prefetch ? fetch_step : prefetch_step;
    commit_d   = commit_q + PointerWidth'(commit_last);
    // A rewind moves a prefetch pointer that is ahead back to the fetch
    // pointer's next value. Any other prefetch pointer already sits there, or
    // one block behind when fetch passes it in this cycle and takes it along.
    if (pfe_ftq_rewind_i) begin
      prefetch_d = fetch_step;
    end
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
  index_t        repair_index;
  vaddr_t        repair_start;
  block_length_t resteer_distance;
  ftq_block_t    push_block;
  recovery_t     push_recovery;

  assign redirect_index = redirect_pointer[IndexWidth-1:0];
  assign resteer_index = resteer_pointer[IndexWidth-1:0];
  assign tail_index = tail_q[IndexWidth-1:0];

  // Redirect and resteer share one read port, and a redirect wins.
  assign repair_index = redirect ? redirect_index : resteer_index;
  assign repair_start = block_q[repair_index].start;

  // Cut length in parcels from the low bits only, because a block is never
  // longer than 2**BlockLengthWidth parcels.
  assign resteer_distance = fetch_ftq_resteer_i.pc[BlockLengthWidth:1] -
                            repair_start[BlockLengthWidth:1];

  assign push_block = '{
          start: bpu_ftq_push_entry_i.start,
          length: bpu_ftq_push_entry_i.length,
          next_pc: bpu_ftq_push_entry_i.next_pc,
          taken: bpu_ftq_push_entry_i.taken
      };
  assign push_recovery = '{
          branch_type: bpu_ftq_push_entry_i.branch_type,
          btb_miss: bpu_ftq_push_entry_i.btb_miss,
          btb_hit: bpu_ftq_push_entry_i.btb_hit,
          btb_way: bpu_ftq_push_entry_i.btb_way,
          ras: bpu_ftq_push_entry_i.ras
      };

  // Writes are decoded to one enable per entry, so no shifter is built
  // across the whole array.
  logic [FtqDepth-1:0] push_select;
  logic [FtqDepth-1:0] redirect_select;
  logic [FtqDepth-1:0] resteer_select;

  always_comb begin
    push_select     = '0;
    redirect_select = '0;
    resteer_select  = '0;
    if (push) begin
      push_select[tail_index] = 1'b1;
    end
    if (redirect && be_ftq_redirect_i.keep) begin
      redirect_select[redirect_index] = 1'b1;
    end
    if (resteer && fetch_ftq_resteer_i.keep) begin
      resteer_select[resteer_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < FtqDepth; entry++) begin
      if (redirect_select[entry]) begin
        block_q[entry].next_pc <= be_ftq_redirect_i.target;
        block_q[entry].taken   <= be_ftq_redirect_i.taken;
      end
      if (resteer_select[entry]) begin
        block_q[entry].length         <= resteer_distance;
        block_q[entry].next_pc        <= fetch_ftq_resteer_i.pc;
        block_q[entry].taken          <= 1'b0;
        recovery_q[entry].branch_type <= BR_NONE;
      end
      if (push_select[entry]) begin
        block_q[entry]    <= push_block;
        recovery_q[entry] <= push_recovery;
      end
    end
  end

  // HISTORY ENTRIES
  if (StoreHistory) begin : g_history
    history_t [FtqDepth-1:0] history_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned entry = 0; entry < FtqDepth; entry++) begin
        if (push_select[entry]) begin
          history_q[entry] <= '{
              ghist: bpu_ftq_push_entry_i.ghist,
              gshare_row: bpu_ftq_push_entry_i.gshare_row
          };
        end
      end
    end

    assign commit_history = history_q[commit_index];
    assign repair_ghist   = history_q[repair_index].ghist;
  end else begin : g_no_history
    // verilator lint_off UNUSEDSIGNAL
    logic unused_history;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_history = ^{bpu_ftq_push_entry_i.ghist, bpu_ftq_push_entry_i.gshare_row};
    assign commit_history = '0;
    assign repair_ghist   = '0;
  end

  // TRANSLATION SLOTS
  logic   xlate_write;
  logic   xlate_in_range;
  logic   xlate_page_match;
  index_t xlate_index;
  vpn_t   xlate_start_page;

  assign xlate_index = xlate_pointer[IndexWidth-1:0];
  assign xlate_start_page = block_q[xlate_index].start[VaddrWidth-1:PageOffsetWidth];
  assign xlate_in_range = (xlate_pointer - commit_q) < (tail_q - commit_q);
  assign xlate_page_match = pfe_ftq_xlate_i.vpn == (xlate_start_page +
                                                     VpnWidth'(pfe_ftq_xlate_i.slot));
  assign xlate_write = pfe_ftq_xlate_valid_i && xlate_in_range && xlate_page_match && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlate_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < FtqDepth; entry++) begin
        if (xlate_write && (xlate_index == index_t'(entry))) begin
          xlate_q[entry][pfe_ftq_xlate_i.slot] <= pfe_ftq_xlate_i.xlate;
        end
        if (push_select[entry]) begin
          xlate_q[entry] <= '0;
        end
      end
    end
  end

  // COMMITTED BTB MISS
  // The event leaves a flop, because sav_csr is laid out apart from the FTQ.
  logic committed_miss;
  logic committed_miss_q;

  assign committed_miss = commit_last && recovery_q[commit_index].btb_miss;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_miss_q <= 1'b0;
    end else begin
      committed_miss_q <= committed_miss;
    end
  end

  always_comb begin
    ftq_csr_events_o                    = '0;
    ftq_csr_events_o.committed_btb_miss = committed_miss_q;
  end

  // READ PORTS
  index_t fetch_index;
  index_t prefetch_index;

  assign fetch_index = fetch_q[IndexWidth-1:0];
  assign prefetch_index = prefetch_q[IndexWidth-1:0];

  assign ftq_bpu_ready_o = !full;
  assign ftq_bpu_tail_id_o = block_id_t'(tail_q);
  assign ftq_bpu_commit_entry_o = '{
          start: block_q[commit_index].start,
          length: block_q[commit_index].length,
          next_pc: block_q[commit_index].next_pc,
          taken: block_q[commit_index].taken,
          branch_type: recovery_q[commit_index].branch_type,
          btb_hit: recovery_q[commit_index].btb_hit,
          btb_way: recovery_q[commit_index].btb_way,
          ghist: commit_history.ghist,
          gshare_row: commit_history.gshare_row
      };
  assign ftq_bpu_repair_entry_o = '{
          start: repair_start,
          btb_hit: recovery_q[repair_index].btb_hit,
          btb_way: recovery_q[repair_index].btb_way,
          ghist: repair_ghist,
          ras: recovery_q[repair_index].ras
      };

  assign ftq_fetch_valid_o = fetch_q != tail_q;
  assign ftq_fetch_id_o = block_id_t'(fetch_q);
  assign ftq_fetch_entry_o = block_q[fetch_index];
  assign ftq_fetch_xlate_o = xlate_q[fetch_index];

  assign ftq_pfe_valid_o = prefetch_q != tail_q;
  assign ftq_pfe_id_o = block_id_t'(prefetch_q);
  assign ftq_pfe_entry_o = '{
          start: block_q[prefetch_index].start,
          length: block_q[prefetch_index].length
      };

endmodule
