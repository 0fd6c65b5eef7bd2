// Protocol and invariant assertions for the fetch target queue.
module sav_ftq_checker
  import sav_pkg::*;
#(
    parameter int unsigned FtqDepth = DefaultFtqDepth
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  be_ftq_redirect_valid_i,
    input redirect_t                             be_ftq_redirect_i,
    input logic                                  be_ftq_commit_valid_i,
    input commit_t                               be_ftq_commit_i,
    input logic                                  fetch_ftq_resteer_valid_i,
    input resteer_t                              fetch_ftq_resteer_i,
    input logic                                  push,
    input logic                                  push_btb_miss,
    input logic                                  full,
    input logic                                  fetch_ftq_advance_i,
    input logic                                  pfe_ftq_advance_i,
    input logic                                  pfe_ftq_rewind_i,
    input logic                                  pfe_ftq_xlate_valid_i,
    input ftq_xlate_write_t                      pfe_ftq_xlate_i,
    input logic             [$clog2(FtqDepth):0] tail_q,
    input logic             [$clog2(FtqDepth):0] fetch_q,
    input logic             [$clog2(FtqDepth):0] prefetch_q,
    input logic             [$clog2(FtqDepth):0] commit_q,
    input sav_events_t                           ftq_csr_events_o
);

  localparam int unsigned PointerWidth = $clog2(FtqDepth) + 1;

  localparam block_id_t UnusedIdBits = ~block_id_t'((1 << PointerWidth) - 1);

  typedef logic [PointerWidth-1:0] pointer_t;

  pointer_t fetch_distance;
  pointer_t prefetch_distance;
  pointer_t tail_distance;
  pointer_t redirect_distance;
  pointer_t resteer_distance;

  assign fetch_distance    = fetch_q - commit_q;
  assign prefetch_distance = prefetch_q - commit_q;
  assign tail_distance     = tail_q - commit_q;
  assign redirect_distance = pointer_t'(be_ftq_redirect_i.block_id) - commit_q;
  assign resteer_distance  = pointer_t'(fetch_ftq_resteer_i.block_id) - commit_q;

  // REWIND TARGET
  // A prefetch pointer ahead of the fetch pointer's next value takes that
  // value, and any other stays. A pointer that fetch passes in the rewind
  // cycle is left to a_prefetch_not_behind.
  pointer_t fetch_next;
  pointer_t fetch_next_distance;
  logic     rewind;
  logic     rewind_q;
  pointer_t rewind_target_q;

  assign fetch_next = fetch_q + pointer_t'(fetch_ftq_advance_i);
  assign fetch_next_distance = fetch_next - commit_q;
  assign rewind = pfe_ftq_rewind_i && !be_ftq_redirect_valid_i && !fetch_ftq_resteer_valid_i &&
      (prefetch_distance >= fetch_next_distance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewind_q        <= 1'b0;
      rewind_target_q <= '0;
    end else begin
      rewind_q        <= rewind;
      rewind_target_q <= (prefetch_distance > fetch_next_distance) ? fetch_next : prefetch_q;
    end
  end

`ifdef FORMAL
  // IMMEDIATE FORM
  // Yosys reads only this part. The properties are proven together, because
  // each one needs the others as induction strengthening.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (tail_distance <= pointer_t'(FtqDepth))
      else $error("ftq: more blocks than entries");
      assert (fetch_distance <= tail_distance)
      else $error("ftq: fetch pointer outside [commit, tail]");
      assert (prefetch_distance <= tail_distance)
      else $error("ftq: prefetch pointer outside [commit, tail]");
      assert (fetch_distance <= prefetch_distance)
      else $error("ftq: prefetch pointer behind fetch");
      assert (!push || !full)
      else $error("ftq: push accepted while full");
    end
  end
`else
  // POINTER ORDER
  a_tail_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_distance <= pointer_t'(FtqDepth));

  a_fetch_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_distance <= tail_distance);

  a_prefetch_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prefetch_distance <= tail_distance);

  a_prefetch_not_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_distance <= prefetch_distance);

  // PUSH AND ADVANCE
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full);

  a_fetch_advance_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_ftq_advance_i && !be_ftq_redirect_valid_i && !fetch_ftq_resteer_valid_i
      |-> fetch_q != tail_q);

  a_prefetch_advance_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfe_ftq_advance_i && !be_ftq_redirect_valid_i && !fetch_ftq_resteer_valid_i
      |-> prefetch_q != tail_q);

  // PREFETCH REWIND
  a_rewind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewind_q |-> prefetch_q == rewind_target_q);

  // BACK END
  a_redirect_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_ftq_redirect_valid_i |-> redirect_distance <= fetch_distance);

  a_keep_redirect_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_ftq_redirect_valid_i && be_ftq_redirect_i.keep |-> redirect_distance < tail_distance);

  a_redirect_id_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_ftq_redirect_valid_i |-> (be_ftq_redirect_i.block_id & UnusedIdBits) == '0);

  a_commit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_ftq_commit_valid_i |-> pointer_t'(be_ftq_commit_i.block_id) == commit_q);

  a_commit_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_ftq_commit_valid_i |-> commit_q != tail_q);

  // A block's last update needs all of it delivered, so fetch has passed it.
  a_last_commit_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_ftq_commit_valid_i && be_ftq_commit_i.last |-> commit_q != fetch_q);

  a_drop_redirect_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      be_ftq_redirect_valid_i && !be_ftq_redirect_i.keep && be_ftq_commit_valid_i &&
      be_ftq_commit_i.last |-> redirect_distance != '0);

  // FETCH RESTEER
  a_resteer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_ftq_resteer_valid_i && !be_ftq_redirect_valid_i
      |-> resteer_distance < fetch_distance || (resteer_distance == fetch_distance &&
                                                fetch_q != tail_q));

  a_resteer_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_ftq_resteer_valid_i && !be_ftq_redirect_valid_i && be_ftq_commit_valid_i &&
      be_ftq_commit_i.last |-> resteer_distance != '0);

  // PREFETCH TRANSLATION
  a_xlate_id_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfe_ftq_xlate_valid_i |-> (pfe_ftq_xlate_i.block_id & UnusedIdBits) == '0);

  // COMMITTED BTB MISS
  // A copy of the pushed flags, kept apart from the entries, names the cycle after the
  // last commit update of every flagged block.
  localparam int unsigned IndexWidth = $clog2(FtqDepth);

  logic        [FtqDepth-1:0] miss_flag_q;
  logic                       miss_expected_q;
  logic                       commit_last;
  sav_events_t                other_events;

  assign commit_last = be_ftq_commit_valid_i && be_ftq_commit_i.last;

  always_ff @(posedge clk_i) begin
    if (push) begin
      miss_flag_q[tail_q[IndexWidth-1:0]] <= push_btb_miss;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_expected_q <= 1'b0;
    end else begin
      miss_expected_q <= commit_last && miss_flag_q[commit_q[IndexWidth-1:0]];
    end
  end

  always_comb begin
    other_events = ftq_csr_events_o;
    other_events.committed_btb_miss = 1'b0;
  end

  a_committed_miss_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ftq_csr_events_o.committed_btb_miss == miss_expected_q);

  a_events_own_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) other_events == '0);
`endif

endmodule
