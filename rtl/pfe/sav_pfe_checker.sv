// Bound assertions for the prefetch engine handshakes and translation records.
module sav_pfe_checker
  import sav_pkg::*;
#(
    parameter  int unsigned FtqDepth      = DefaultFtqDepth,
    parameter  int unsigned JobDepth      = 4,
    localparam int unsigned JobIndexWidth = $clog2(JobDepth),
    localparam int unsigned MissedPages   = 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  be_pfe_redirect_valid_i,
    input logic                                  fetch_pfe_resteer_valid_i,
    input sav_config_t                           csr_pfe_config_i,
    input logic                                  ftq_pfe_valid_i,
    input block_id_t                             ftq_pfe_id_i,
    input block_id_t                             ftq_pfe_fetch_id_i,
    input block_id_t                             ftq_pfe_tail_id_i,
    input logic                                  pfe_ftq_advance_o,
    input logic                                  pfe_ftq_rewind_o,
    input logic                                  pfe_ftq_xlate_valid_o,
    input ftq_xlate_write_t                      pfe_ftq_xlate_o,
    input logic                                  pfe_xlate_req_valid_o,
    input xlate_req_t                            pfe_xlate_req_o,
    input logic                                  xlate_pfe_req_ready_i,
    input logic                                  xlate_pfe_resp_valid_i,
    input xlate_resp_t                           xlate_pfe_resp_i,
    input logic                                  xlate_pfe_demand_valid_i,
    input logic                                  bpu_pfe_walk_active_i,
    input vaddr_t                                bpu_pfe_walk_start_i,
    input logic                                  pfe_icache_probe_valid_o,
    input icache_probe_req_t                     pfe_icache_probe_o,
    input logic                                  icache_pfe_probe_ready_i,
    input logic                                  icache_pfe_pb_full_i,
    input logic                                  icache_pfe_demand_miss_i,
    input block_id_t                             icache_pfe_read_id_i,
    input logic                                  probe_throttled_i,
    input sav_events_t                           pfe_csr_events_o,
    // pages dropped by the ITLB
    input logic              [  MissedPages-1:0] missed_valid_i,
    input block_id_t         [  MissedPages-1:0] missed_block_i,
    input logic                                  missed_return_i,
    // probe job queue
    input logic                                  job_push_i,
    input logic              [JobIndexWidth-1:0] job_tail_i,
    input logic              [     JobDepth-1:0] job_expired_i
);

  localparam int unsigned Outstanding = 2;

  logic       flush;
  logic [2:0] in_flight_q;  // requests offered or accepted and not answered

  assign flush = be_pfe_redirect_valid_i || fetch_pfe_resteer_valid_i;

  // HELPER STATE
  // Counts accepted requests against answers, from the ports only. The arbiter discards
  // every answer in flight at a redirect or resteer, so the count restarts there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (flush) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 3'(pfe_xlate_req_valid_o && xlate_pfe_req_ready_i) -
          3'(xlate_pfe_resp_valid_i);
    end
  end

  // TRANSLATION HANDSHAKE
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfe_xlate_req_valid_o && !xlate_pfe_req_ready_i && !flush |=>
      pfe_xlate_req_valid_o && $stable(
      pfe_xlate_req_o
  ))
  else $error("pfe: translation request withdrawn or changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfe_xlate_req_valid_o |-> pfe_xlate_req_o.prefetch)
  else $error("pfe: translation request not of prefetch kind");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xlate_pfe_resp_valid_i |-> in_flight_q != '0)
  else $error("pfe: translation answer with no request in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= 3'(Outstanding))
  else $error("pfe: more than %0d translations in flight", Outstanding);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        pfe_xlate_req_valid_o,
        pfe_ftq_advance_o,
        pfe_ftq_xlate_valid_o,
        pfe_icache_probe_valid_o,
        pfe_csr_events_o
      }
  ))
  else $error("pfe: unknown control output");

  // FTQ
  assert property (@(posedge clk_i) disable iff (!rst_ni) pfe_ftq_advance_o |-> ftq_pfe_valid_i)
  else $error("pfe: advance with no entry at the prefetch pointer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfe_ftq_xlate_valid_o |-> pfe_ftq_xlate_o.xlate.valid &&
      (pfe_ftq_xlate_o.xlate.result == XLATE_OK))
  else $error("pfe: translation record that is not a hit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush |-> !pfe_ftq_advance_o && !pfe_ftq_xlate_valid_o)
  else $error("pfe: FTQ update in the cycle of a redirect or resteer");

  // PREFETCH SWITCHED OFF
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !csr_pfe_config_i.prefetch_enable |-> !pfe_ftq_advance_o && !pfe_ftq_xlate_valid_o)
  else $error("pfe: FTQ update with prefetch switched off");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !csr_pfe_config_i.prefetch_enable && !pfe_xlate_req_valid_o |=> !pfe_xlate_req_valid_o)
  else $error("pfe: new translation request with prefetch switched off");

  // PROBE HANDSHAKE
  // An offered probe is withdrawn only by a redirect, a resteer or the enable going low.
  logic probe_accept;
  logic probe_waiting;

  assign probe_accept  = pfe_icache_probe_valid_o && icache_pfe_probe_ready_i;
  assign probe_waiting = pfe_icache_probe_valid_o && !icache_pfe_probe_ready_i;

  // A held probe keeps its line and block. Its fresh mark may only fall, when fetch leaves
  // the block.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_waiting && !flush |=> !csr_pfe_config_i.prefetch_enable ||
      (pfe_icache_probe_valid_o && $stable(
      pfe_icache_probe_o.line
  ) && $stable(
      pfe_icache_probe_o.block_id
  ) && !$rose(
      pfe_icache_probe_o.fresh
  )))
  else $error("pfe: probe withdrawn or changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !csr_pfe_config_i.prefetch_enable |-> !pfe_icache_probe_valid_o)
  else $error("pfe: probe offered with prefetch switched off");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_pfe_pb_full_i && !probe_waiting |=> !pfe_icache_probe_valid_o)
  else $error("pfe: new probe offered while the prefetch buffer is full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pfe_csr_events_o.prefetch_issued == $past(
      probe_accept
  ))
  else $error("pfe: prefetch_issued does not follow the probe handshakes");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      pfe_icache_probe_valid_o ? pfe_icache_probe_o : '0
  ))
  else $error("pfe: unknown probe payload");

  // THROTTLED PROBES PER WALK
  // A throttled probe is loaded only while its walk runs, so it is first offered in the cycle
  // after an active one and belongs to the walk then running. Its lines are 1 to N lines past
  // the walk start line, in order, for the largest depth N (at most 8) seen during the walk.
  // Only the line index in the page is compared, because the start PA is not seen here.
  localparam int unsigned LineIndexWidth = PageOffsetWidth - LineOffsetWidth;

  typedef logic [LineIndexWidth-1:0] line_index_t;

  logic                            walk_q;
  logic                            walk_begin;
  logic                            probe_waiting_q;
  logic                            throttled_offer;
  logic        [ThrottleWidth-1:0] depth;
  logic        [ThrottleWidth-1:0] max_depth_q;
  logic        [              4:0] throttled_q;
  line_index_t                     start_line_q;
  line_index_t                     offset;
  line_index_t                     last_offset_q;

  assign walk_begin = bpu_pfe_walk_active_i && !walk_q;
  assign depth = (csr_pfe_config_i.throttle_depth > ThrottleWidth'(ThrottleMax)) ?
      ThrottleWidth'(ThrottleMax) : csr_pfe_config_i.throttle_depth;
  assign throttled_offer = pfe_icache_probe_valid_o && !probe_waiting_q && probe_throttled_i;
  assign offset = pfe_icache_probe_o.line[LineIndexWidth-1:0] - start_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q          <= 1'b0;
      probe_waiting_q <= 1'b0;
      max_depth_q     <= '0;
      throttled_q     <= '0;
      start_line_q    <= '0;
      last_offset_q   <= '0;
    end else begin
      walk_q          <= bpu_pfe_walk_active_i;
      probe_waiting_q <= probe_waiting;
      if (walk_begin) begin
        max_depth_q   <= depth;
        throttled_q   <= '0;
        start_line_q  <= bpu_pfe_walk_start_i[PageOffsetWidth-1:LineOffsetWidth];
        last_offset_q <= '0;
      end else begin
        if (bpu_pfe_walk_active_i && (depth > max_depth_q)) begin
          max_depth_q <= depth;
        end
        if (throttled_offer) begin
          throttled_q   <= throttled_q + 1'b1;
          last_offset_q <= offset;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) throttled_offer |-> $past(
      bpu_pfe_walk_active_i
  ))
  else $error("pfe: throttled probe first offered after its walk ended");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      throttled_offer |-> (offset > last_offset_q) && (32'(offset) <= 32'(max_depth_q)))
  else
    $error(
        "pfe: throttled probe of line %0d past the walk start, after line %0d, depth %0d",
        offset,
        last_offset_q,
        max_depth_q
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) throttled_q <= 5'(max_depth_q))
  else
    $error(
        "pfe: more throttled probes in a walk than its depth (%0d of %0d)", throttled_q, max_depth_q
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_pfe_walk_active_i |-> !pfe_ftq_advance_o)
  else $error("pfe: FTQ scan advanced during a walk");

  // BLOCK MARKS
  // A probe is offered as fresh only for a block that fetch had not left in the cycle before.
  // A throttled probe names the block after the one that its walk pushes, the FTQ tail, which
  // nothing else moves while the walk runs.
  block_id_t read_id_q;
  block_id_t walk_tail_q;
  logic      flush_q;
  logic      probe_fresh_left;
  logic      walk_steady;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_id_q   <= '0;
      walk_tail_q <= '0;
      flush_q     <= 1'b0;
    end else begin
      read_id_q <= icache_pfe_read_id_i;
      flush_q   <= flush;
      if (walk_begin) begin
        walk_tail_q <= ftq_pfe_tail_id_i;
      end
    end
  end

  assign probe_fresh_left = pfe_icache_probe_valid_o && pfe_icache_probe_o.fresh &&
      fetch_left_block(
      pfe_icache_probe_o.block_id, read_id_q, FtqDepth
  );
  assign walk_steady = bpu_pfe_walk_active_i && walk_q && !flush && !flush_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni) !probe_fresh_left)
  else $error("pfe: probe offered as fresh for a block that fetch has left");

  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_steady |-> $stable(
      ftq_pfe_tail_id_i
  ))
  else $error("pfe: FTQ tail moved during a walk");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      throttled_offer |-> pfe_icache_probe_o.block_id ==
      ((walk_tail_q + 1'b1) & block_id_t'(2 * FtqDepth - 1)))
  else $error("pfe: throttled probe does not name the block after its walk");

  // POINTER RETURN
  // A return follows a demand miss once four probes were taken since the last restart,
  // or follows by one cycle a demand translation that hit.
  logic [2:0] taken_since_q;
  logic       demand_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_since_q <= '0;
      demand_hit_q  <= 1'b0;
    end else begin
      demand_hit_q <= xlate_pfe_demand_valid_i && (xlate_pfe_resp_i.result == XLATE_OK) && !flush;
      if (flush || pfe_ftq_rewind_o || !csr_pfe_config_i.prefetch_enable) begin
        taken_since_q <= '0;
      end else if (probe_accept && !probe_throttled_i && (taken_since_q != 3'd4)) begin
        taken_since_q <= taken_since_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfe_ftq_rewind_o |-> !flush && csr_pfe_config_i.prefetch_enable)
  else $error("pfe: return in a flush cycle or with prefetch switched off");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfe_ftq_rewind_o |-> demand_hit_q || (missed_return_i && !bpu_pfe_walk_active_i) ||
      (icache_pfe_demand_miss_i &&
      (taken_since_q == 3'd4) && (ftq_pfe_id_i != ftq_pfe_fetch_id_i)))
  else
    $error(
        "pfe: return with no demand miss ahead of fetch, demand translation hit or list release"
    );

  // PAGES DROPPED BY THE ITLB
  // A remembered page is held at most until the cycle after the fetch pointer moves past the
  // block whose translation dropped it. A return of the list is due from a release that left
  // no page remembered, and is made in the first cycle with no walk.
  localparam int unsigned PointerWidth = $clog2(FtqDepth) + 1;

  logic [MissedPages-1:0] missed_behind;

  for (genvar page = 0; page < MissedPages; page++) begin : g_missed
    logic [PointerWidth-1:0] lead;

    assign lead = PointerWidth'(missed_block_i[page] - ftq_pfe_fetch_id_i);
    assign missed_behind[page] = missed_valid_i[page] && lead[PointerWidth-1];

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        missed_behind[page] |=> !missed_valid_i[page])
    else $error("pfe: dropped page %0d still remembered after fetch passed its block", page);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      missed_return_i
  ) |-> $past(
      (|missed_behind) && ((missed_valid_i & ~missed_behind) == '0)
  ))
  else $error("pfe: list return due with no release that emptied the list");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      missed_return_i && !bpu_pfe_walk_active_i && !flush && csr_pfe_config_i.prefetch_enable
      |-> pfe_ftq_rewind_o)
  else $error("pfe: list return due and not made");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(missed_valid_i))
  else $error("pfe: unknown state of the dropped-page list");

  // PROBE JOB QUEUE
  // The throttled-job expiry of a slot is never set before a job was written into it, so no
  // control flop follows the random start of the job payload.
  logic [JobDepth-1:0] job_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_written_q <= '0;
    end else if (job_push_i) begin
      job_written_q[job_tail_i] <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      job_expired_i
  ) && ((job_expired_i & ~job_written_q) == '0))
  else $error("pfe: throttled-job expiry set in a job slot never written (%b)", job_expired_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pfe_ftq_rewind_o |-> !pfe_ftq_advance_o)
  else $error("pfe: FTQ scan advanced in the cycle of a return");

  // DROPPED PREFETCHES
  // An offered probe withdrawn by a flush, or by the enable going low, counts one a cycle
  // later, and so may a translation that failed while prefetch was enabled or in the cycle in
  // which the enable went low. A miss that a demand answer covers is not counted, and the
  // checker cannot see that, so only the bounds are checked.
  logic                      withdrawn;
  logic                      translation_failed;
  logic                      waiting_kept_q;  // offered and neither taken nor flushed
  logic                      enable_q;
  logic                      withdrawn_q;
  logic [DropCountWidth-1:0] drop_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_kept_q <= 1'b0;
      enable_q       <= 1'b0;
      withdrawn_q    <= 1'b0;
      drop_limit_q   <= '0;
    end else begin
      waiting_kept_q <= probe_waiting && !flush;
      enable_q       <= csr_pfe_config_i.prefetch_enable;
      withdrawn_q    <= withdrawn;
      drop_limit_q   <= DropCountWidth'(withdrawn) + DropCountWidth'(translation_failed);
    end
  end

  assign withdrawn = (probe_waiting && flush) ||
      (waiting_kept_q && !csr_pfe_config_i.prefetch_enable);
  assign translation_failed = xlate_pfe_resp_valid_i && !flush &&
      (csr_pfe_config_i.prefetch_enable || enable_q) && (xlate_pfe_resp_i.result != XLATE_OK);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      withdrawn_q |-> pfe_csr_events_o.prefetch_dropped != '0)
  else $error("pfe: withdrawn probe not counted as dropped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfe_csr_events_o.prefetch_dropped <= drop_limit_q)
  else $error("pfe: more dropped prefetches counted than withdrawals and failed answers");

  sav_events_t other_events;

  always_comb begin
    other_events = pfe_csr_events_o;
    other_events.prefetch_issued = 1'b0;
    other_events.prefetch_dropped = '0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) other_events == '0)
  else $error("pfe: event outside its own set");

endmodule
