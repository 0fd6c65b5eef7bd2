// Prefetch engine: scans the FTQ ahead of fetch and probes the L1-I.
module sav_pfe
  import sav_pkg::*;
#(
    parameter int unsigned FtqDepth = DefaultFtqDepth
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              be_pfe_redirect_valid_i,
    input  redirect_t         be_pfe_redirect_i,
    input  logic              fetch_pfe_resteer_valid_i,
    input  sav_config_t       csr_pfe_config_i,
    // fetch target queue
    input  logic              ftq_pfe_valid_i,
    input  block_id_t         ftq_pfe_id_i,
    input  ftq_extent_t       ftq_pfe_entry_i,
    input  block_id_t         ftq_pfe_fetch_id_i,
    input  block_id_t         ftq_pfe_tail_id_i,
    input  fetch_progress_t   fetch_pfe_progress_i,
    output logic              pfe_ftq_advance_o,
    output logic              pfe_ftq_rewind_o,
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
    input  logic              xlate_pfe_demand_valid_i,
    input  vpn_t              xlate_pfe_demand_vpn_i,
    // probes
    output logic              pfe_icache_probe_valid_o,
    output icache_probe_req_t pfe_icache_probe_o,
    input  logic              icache_pfe_probe_ready_i,
    input  logic              icache_pfe_pb_full_i,
    input  logic              icache_pfe_demand_miss_i,
    input  block_id_t         icache_pfe_read_id_i,
    output sav_events_t       pfe_csr_events_o
);

  localparam int unsigned Outstanding = 2;  // translations issued and not answered
  localparam int unsigned PendingIndexWidth = 1;
  localparam int unsigned PendingCountWidth = 2;
  localparam int unsigned JobDepth = 4;
  localparam int unsigned JobIndexWidth = $clog2(JobDepth);
  localparam int unsigned PageBytesWidth = PageOffsetWidth + 1;
  localparam int unsigned LineIndexWidth = PageOffsetWidth - LineOffsetWidth;
  localparam int unsigned PageChunkWidth = PageOffsetWidth - ChunkOffsetWidth;
  localparam int unsigned PointerWidth = $clog2(FtqDepth) + 1;
  localparam int unsigned TakenDepth = 4;
  localparam int unsigned AheadBlocks = 2;
  localparam int unsigned MissedPages = 2;
  localparam int unsigned MissedIndexWidth = $clog2(MissedPages);

  typedef logic [LineIndexWidth-1:0] line_index_t;
  typedef logic [ThrottleWidth-1:0] depth_t;
  typedef logic [PointerWidth-1:0] pointer_t;

  typedef struct packed {
    block_id_t                block_id;
    logic                     slot;
    vpn_t                     vpn;
    logic                     record;    // FTQ-directed, so the answer is recorded in the entry
    logic [JobIndexWidth-1:0] job;
  } pending_t;

  typedef enum logic [1:0] {
    MEMO_EMPTY,
    MEMO_PENDING,
    MEMO_HIT
  } memo_state_e;

  logic                                     flush;
  logic                                     enable;
  logic                                     enable_q;
  logic                                     probe_flush;
  logic                                     rewind;
  logic                                     restart;  // flush or rewind
  depth_t                                   depth;

  // pointer return
  logic             [       TakenDepth-1:0] history_valid_q;
  pointer_t         [       TakenDepth-1:0] history_block_q;  // blocks of the last probes taken
  logic                                     taken_valid;
  block_id_t                                taken_block;
  pointer_t                                 prefetch_pointer;
  pointer_t                                 fetch_pointer;
  logic             [       PointerWidth:0] oldest_distance;
  logic             [       PointerWidth:0] fetch_distance;
  logic                                     ahead;
  logic                                     skip_q;  // pass over what fetch has requested

  // lines of the fetch block already requested by fetch
  logic                                     fetch_requested;
  vpn_t                                     fetch_vpn;
  logic                                     fetch_start_page;
  logic             [     LineIndexWidth:0] fetch_resume;  // first line not requested
  logic                                     trim;
  logic                                     trim_page;
  logic                                     trim_slot;

  // pages dropped by the ITLB, and the latest demand translation
  logic             [      MissedPages-1:0] missed_valid_q;
  vpn_t             [      MissedPages-1:0] missed_vpn_q;
  pointer_t         [      MissedPages-1:0] missed_block_q;  // block whose translation missed
  pointer_t         [      MissedPages-1:0] missed_lead;  // block ahead of the fetch pointer
  logic             [      MissedPages-1:0] missed_passed;  // fetch has moved past the block
  logic             [      MissedPages-1:0] missed_head_match;
  logic             [      MissedPages-1:0] missed_demand_match;
  logic             [ MissedIndexWidth-1:0] missed_slot;
  logic                                     missed_drop;
  logic                                     missed_record;
  logic                                     missed_lose;  // dropped page finds the list full
  logic                                     missed_lost_q;
  logic                                     missed_return;
  logic                                     missed_return_q;
  logic                                     demand_hit;
  logic                                     rescan_q;
  logic                                     demand_valid_q;
  vpn_t                                     demand_vpn_q;
  ppn_t                                     demand_ppn_q;
  logic                                     demand_cover;
  ppn_t                                     response_ppn;

  // scan
  logic                                     scan_second_slot;
  logic                                     scan_crosses;
  logic             [   PageBytesWidth-1:0] scan_end_offset;  // last byte, from the start page
  vpn_t                                     scan_start_vpn;
  vpn_t                                     scan_vpn;
  vpn_t                                     scan_below;
  line_index_t                              scan_first;
  line_index_t                              scan_block_first;
  logic                                     scan_empty;
  logic                                     scan_pass;
  line_index_t                              scan_last;
  logic                                     scan_memo_match;
  logic                                     scan_slot_done;  // listed as a job
  logic                                     scan_slot_end;  // listed or passed over
  logic                                     scan_last_slot;
  logic                                     progress_valid_q;
  logic                                     progress_lost;
  block_id_t                                progress_id_q;

  // throttled sequence
  logic                                     walk_active_q;
  logic                                     walk_begin;
  logic                                     throttle_armed_q;
  depth_t                                   throttle_count_q;
  vpn_t                                     throttle_vpn_q;
  vpn_t                                     throttle_vpn_next_q;
  line_index_t                              throttle_line_q;  // last line listed
  logic                                     throttle_carry;
  vpn_t                                     throttle_vpn;
  vpn_t                                     throttle_below;
  line_index_t                              throttle_line;
  logic                                     throttle_want;
  logic                                     throttle_step;
  block_id_t                                throttle_block;

  // page source, from the scan or the throttled sequence
  logic                                     source_throttle;
  logic                                     source_valid;
  vpn_t                                     source_vpn;
  vpn_t                                     source_below;
  line_index_t                              source_first;
  line_index_t                              source_last;
  logic                                     source_memo_match;
  logic                                     source_memo_hit;
  logic                                     source_memo_wait;
  logic                                     source_hit;
  logic                                     source_issue;
  logic                                     source_done;

  // translations in flight
  pending_t         [      Outstanding-1:0] pending_q;
  logic             [      Outstanding-1:0] pending_live_q;  // job still queued
  logic             [PendingIndexWidth-1:0] pending_head_q;
  logic             [PendingIndexWidth-1:0] pending_tail_q;
  logic             [PendingCountWidth-1:0] pending_count_q;
  pending_t                                 pending_head;
  logic                                     request_valid_q;
  xlate_req_t                               request_q;
  logic                                     request_accept;
  logic                                     response_pop;
  logic                                     response_ok;
  logic                                     response_record;
  logic                                     response_drop;

  // page memo
  memo_state_e                              memo_state_q;
  vpn_t                                     memo_vpn_q;
  vpn_t                                     memo_below_q;  // memo_vpn_q - 1
  ppn_t                                     memo_ppn_q;
  logic                                     memo_answer;
  logic                                     memo_seed;

  // translation write to the FTQ
  logic                                     write_valid_q;
  ftq_xlate_write_t                         write_q;
  logic             [   DropCountWidth-1:0] dropped_q;

  // job queue
  logic                                     job_space;
  logic             [    JobIndexWidth-1:0] job_tail;
  logic                                     probe_throttled;
  logic                                     issued;
  logic                                     abandoned;

  // CONTROL
  assign flush = be_pfe_redirect_valid_i || fetch_pfe_resteer_valid_i;
  assign enable = csr_pfe_config_i.prefetch_enable;
  assign probe_flush = flush || !enable;
  assign restart = flush || rewind;
  assign depth = (csr_pfe_config_i.throttle_depth > depth_t'(ThrottleMax)) ?
      depth_t'(ThrottleMax) : csr_pfe_config_i.throttle_depth;

  // ENTRY PAGES
  // A block touches its start page and, when its last byte lies beyond it, the next page.
  // Lines are listed by their index in the page, so no full-width add is needed.
  assign scan_start_vpn = ftq_pfe_entry_i.start[VaddrWidth-1:PageOffsetWidth];
  assign scan_end_offset = PageBytesWidth'(ftq_pfe_entry_i.start[PageOffsetWidth-1:0]) +
      PageBytesWidth'({ftq_pfe_entry_i.length, 1'b0}) - PageBytesWidth'(1);
  assign scan_crosses = scan_end_offset[PageOffsetWidth];
  assign scan_second_slot = progress_valid_q && (progress_id_q == ftq_pfe_id_i);
  assign scan_vpn = scan_second_slot ? scan_start_vpn + VpnWidth'(1) : scan_start_vpn;
  assign scan_below = scan_second_slot ? scan_start_vpn : scan_start_vpn - VpnWidth'(1);
  assign scan_block_first = scan_second_slot ? '0 :
      ftq_pfe_entry_i.start[PageOffsetWidth-1:LineOffsetWidth];
  assign scan_last = (scan_crosses && !scan_second_slot) ? '1 :
      scan_end_offset[PageOffsetWidth-1:LineOffsetWidth];
  assign scan_last_slot = scan_second_slot || !scan_crosses;

  // FETCH PROGRESS
  // After a return the block at the fetch pointer is listed from the first line that fetch has
  // not requested. Fetch lies in the start page or the next, so its page is compared with the
  // start page only, and a slot whose lines fetch has all requested is passed over.
  assign fetch_requested = fetch_pfe_progress_i.started || fetch_pfe_progress_i.shared;
  assign fetch_vpn = fetch_pfe_progress_i.next_chunk[ChunkVaWidth-1:PageChunkWidth];
  assign fetch_start_page = fetch_vpn == scan_start_vpn;
  assign fetch_resume = (LineIndexWidth + 1)'(fetch_pfe_progress_i.next_chunk[PageChunkWidth-1:1]) +
      (LineIndexWidth + 1)'(fetch_pfe_progress_i.next_chunk[0]);
  assign trim = skip_q && fetch_requested && (ftq_pfe_id_i == ftq_pfe_fetch_id_i);
  assign trim_page = trim && (fetch_start_page != scan_second_slot);
  assign trim_slot = trim && !scan_second_slot && !fetch_start_page;
  assign scan_first = trim_page ? fetch_resume[LineIndexWidth-1:0] : scan_block_first;
  assign scan_empty = trim_slot || (trim_page && (fetch_resume > (LineIndexWidth + 1)'(scan_last)));

  // The second slot compares the start page with the page below the memo, which keeps the
  // page increment out of the compare.
  assign scan_memo_match = scan_second_slot ? (memo_below_q == scan_start_vpn) :
      (memo_vpn_q == scan_start_vpn);

  // THROTTLED SEQUENCE
  // A walk starts on the rising edge of its active flag. The lines after the walk start are
  // listed one per job while the count is below the depth, and a redirect, a resteer or the
  // enable going low ends the sequence until the next walk. Their jobs name the block after
  // the one that the walk will push (the FTQ tail while the walk runs, because nothing else is
  // pushed before it), because a line past the walked block is read by a later block. A line
  // of the walked block loses its mark when fetch reads it.
  assign walk_begin = bpu_pfe_walk_active_i && !walk_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q    <= 1'b0;
      throttle_armed_q <= 1'b0;
      throttle_count_q <= '0;
    end else begin
      walk_active_q <= bpu_pfe_walk_active_i;
      if (probe_flush || !bpu_pfe_walk_active_i) begin
        throttle_armed_q <= 1'b0;
      end else if (walk_begin) begin
        throttle_armed_q <= 1'b1;
      end
      if (walk_begin) begin
        throttle_count_q <= '0;
      end else if (throttle_step) begin
        throttle_count_q <= throttle_count_q + 1'b1;
      end
    end
  end

  // The page after the current one is kept in a register, so crossing into it costs a mux.
  assign throttle_carry = &throttle_line_q;
  assign throttle_line  = throttle_line_q + 1'b1;
  assign throttle_vpn   = throttle_carry ? throttle_vpn_next_q : throttle_vpn_q;
  assign throttle_below = throttle_carry ? throttle_vpn_q : throttle_vpn_q - VpnWidth'(1);
  assign throttle_want  = throttle_armed_q && bpu_pfe_walk_active_i && (throttle_count_q < depth);
  assign throttle_block = (ftq_pfe_tail_id_i + 1'b1) & block_id_t'(2 * FtqDepth - 1);

  always_ff @(posedge clk_i) begin
    if (walk_begin) begin
      throttle_vpn_q      <= bpu_pfe_walk_start_i[VaddrWidth-1:PageOffsetWidth];
      throttle_vpn_next_q <= bpu_pfe_walk_start_i[VaddrWidth-1:PageOffsetWidth] + VpnWidth'(1);
      throttle_line_q     <= bpu_pfe_walk_start_i[PageOffsetWidth-1:LineOffsetWidth];
    end else if (throttle_step) begin
      throttle_line_q <= throttle_line;
      if (throttle_carry) begin
        throttle_vpn_q      <= throttle_vpn_next_q;
        throttle_vpn_next_q <= throttle_vpn_next_q + VpnWidth'(1);
      end
    end
  end

  // PAGE SOURCE
  // The scan pauses while a walk runs, because the BPU is not pushing.
  assign source_throttle = bpu_pfe_walk_active_i;
  assign source_valid = enable && !restart &&
      (source_throttle ? throttle_want : (ftq_pfe_valid_i && !scan_empty));
  assign source_vpn = source_throttle ? throttle_vpn : scan_vpn;
  assign source_below = source_throttle ? throttle_below : scan_below;
  assign source_first = source_throttle ? throttle_line : scan_first;
  assign source_last = source_throttle ? throttle_line : scan_last;
  assign source_memo_match = source_throttle ? (memo_vpn_q == throttle_vpn) : scan_memo_match;

  // A page equal to the memo takes its translation, or waits for the memo's answer, so a run
  // of blocks in one page costs one translation.
  assign source_memo_hit = (memo_state_q == MEMO_HIT) && source_memo_match;
  assign source_memo_wait = (memo_state_q == MEMO_PENDING) && source_memo_match;
  assign source_hit = source_valid && source_memo_hit && job_space &&
      (source_throttle || !response_record);
  assign source_issue = source_valid && !source_memo_hit && !source_memo_wait && job_space &&
      (pending_count_q < PendingCountWidth'(Outstanding)) && !request_valid_q;
  assign source_done = source_hit || source_issue;

  assign scan_pass = enable && !restart && !source_throttle && ftq_pfe_valid_i && scan_empty;
  assign scan_slot_done = source_done && !source_throttle;
  assign scan_slot_end = scan_slot_done || scan_pass;
  assign throttle_step = source_done && source_throttle;
  assign pfe_ftq_advance_o = scan_slot_end && scan_last_slot;

  // A block left half scanned restarts at its first page. That happens after a flush, the
  // enable going low, or the prefetch pointer moving on, which it can do many times during a
  // walk, so a stale progress ID could otherwise match a later block with the same ID.
  assign progress_lost = progress_valid_q && (progress_id_q != ftq_pfe_id_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_valid_q <= 1'b0;
      progress_id_q    <= '0;
    end else if (probe_flush || rewind || scan_slot_end || progress_lost) begin
      progress_valid_q <= !probe_flush && !rewind && scan_slot_end && !scan_last_slot;
      progress_id_q    <= ftq_pfe_id_i;
    end
  end

  // TRANSLATION REQUEST
  // The request leaves from a register, and a new one is loaded only into an empty register
  // so the MMU ready does not reach the FTQ advance. It stays offered until accepted even if
  // prefetch is switched off, because it already holds a place in the pending order.
  assign request_accept = request_valid_q && xlate_pfe_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (flush) begin
      request_valid_q <= 1'b0;
    end else if (source_issue || request_accept) begin
      request_valid_q <= source_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (source_issue) begin
      request_q <= '{vpn: source_vpn, prefetch: 1'b1};
    end
  end

  assign pfe_xlate_req_valid_o = request_valid_q;
  assign pfe_xlate_req_o       = request_q;

  // PENDING ORDER
  // Answers return in request order. A redirect or resteer makes the arbiter discard every
  // answer in flight, including one for a request accepted in the same cycle.
  assign pending_head          = pending_q[pending_head_q];
  assign response_pop          = xlate_pfe_resp_valid_i && !flush;
  assign response_ok           = (xlate_pfe_resp_i.result == XLATE_OK) || demand_cover;
  assign response_record       = response_pop && enable && response_ok && pending_head.record;
  assign response_drop         = response_pop && (enable || enable_q) && !response_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_count_q <= '0;
    end else if (flush) begin
      pending_head_q  <= '0;
      pending_tail_q  <= '0;
      pending_count_q <= '0;
    end else begin
      if (source_issue) begin
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      if (response_pop) begin
        pending_head_q <= pending_head_q + 1'b1;
      end
      if (source_issue != response_pop) begin
        pending_count_q <= source_issue ? pending_count_q + 1'b1 : pending_count_q - 1'b1;
      end
    end
  end

  // The enable going low empties the job queue while translations stay in flight, so their
  // answers must no longer reach a job slot that may be reused.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_live_q <= '0;
    end else if (probe_flush || rewind) begin
      pending_live_q <= '0;
    end else if (source_issue) begin
      pending_live_q[pending_tail_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (source_issue) begin
      pending_q[pending_tail_q] <= '{
          block_id: ftq_pfe_id_i,
          slot: scan_second_slot,
          vpn: source_vpn,
          record: !source_throttle,
          job: job_tail
      };
    end
  end

  // PAGE MEMO
  // Only a hit is remembered. A miss or fault empties the memo, so the next block on that
  // page asks again. A re-scan starts with the demand answer that caused it.
  // Requests issued before a return are still answered after it, so only the answer that
  // the memo waits for may write its PPN. A later answer for a remembered page could be a
  // miss with no PPN.
  assign memo_answer = response_pop && (memo_state_q == MEMO_PENDING) &&
      (pending_head.vpn == memo_vpn_q);
  assign memo_seed = rewind && rescan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memo_state_q <= MEMO_EMPTY;
    end else if (memo_seed) begin
      memo_state_q <= MEMO_HIT;
    end else if (restart) begin
      memo_state_q <= MEMO_EMPTY;
    end else if (source_issue) begin
      memo_state_q <= MEMO_PENDING;
    end else if (memo_answer) begin
      memo_state_q <= response_ok ? MEMO_HIT : MEMO_EMPTY;
    end
  end

  always_ff @(posedge clk_i) begin
    if (memo_seed) begin
      memo_vpn_q   <= demand_vpn_q;
      memo_below_q <= demand_vpn_q - VpnWidth'(1);
      memo_ppn_q   <= demand_ppn_q;
    end else begin
      if (source_issue) begin
        memo_vpn_q   <= source_vpn;
        memo_below_q <= source_below;
      end
      if (memo_answer) begin
        memo_ppn_q <= response_ppn;
      end
    end
  end

  // FTQ TRANSLATION WRITE
  // An answer takes the write port ahead of a memo hit, which waits a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= response_record || (source_hit && !source_throttle);
    end
  end

  always_ff @(posedge clk_i) begin
    if (response_record) begin
      write_q <= '{
          block_id: pending_head.block_id,
          slot: pending_head.slot,
          vpn: pending_head.vpn,
          xlate: '{valid: 1'b1, result: XLATE_OK, ppn: response_ppn}
      };
    end else if (source_hit && !source_throttle) begin
      write_q <= '{
          block_id: ftq_pfe_id_i,
          slot: scan_second_slot,
          vpn: scan_vpn,
          xlate: '{valid: 1'b1, result: XLATE_OK, ppn: memo_ppn_q}
      };
    end
  end

  // A write in the cycle of a redirect is held back, because its block may be dropped, and
  // none leaves while prefetch is switched off.
  assign pfe_ftq_xlate_valid_o = write_valid_q && enable && !flush;
  assign pfe_ftq_xlate_o = write_q;

  // POINTER RETURN
  // The last probes taken may still sit in the L1-I lookup pipeline or retry queue, where a
  // fetch lookup misses them, so only the oldest of the last TakenDepth counts. Fetch may
  // also read the block after its own, hence the margin of AheadBlocks.
  // Block IDs are compared as FTQ pointers, by their distance behind the prefetch pointer,
  // which no probe taken since the last restart can be ahead of.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else if (probe_flush || rewind) begin
      history_valid_q <= '0;
    end else if (taken_valid) begin
      history_valid_q <= {history_valid_q[TakenDepth-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (taken_valid) begin
      history_block_q <= {history_block_q[TakenDepth-2:0], taken_block[PointerWidth-1:0]};
    end
  end

  assign prefetch_pointer = ftq_pfe_id_i[PointerWidth-1:0];
  assign fetch_pointer = ftq_pfe_fetch_id_i[PointerWidth-1:0];
  assign oldest_distance = {1'b0, prefetch_pointer - history_block_q[TakenDepth-1]};
  assign fetch_distance = {1'b0, prefetch_pointer - fetch_pointer};
  assign ahead = history_valid_q[TakenDepth-1] &&
      (oldest_distance + (PointerWidth + 1)'(AheadBlocks) <= fetch_distance);
  assign rewind = enable && !flush && ((icache_pfe_demand_miss_i && ahead) || rescan_q ||
      (missed_return_q && !bpu_pfe_walk_active_i));

  // After a demand miss the lines of the fetch block that fetch has requested are passed
  // over, because a prefetched line that fetch has passed would stay unread in the prefetch
  // buffer. A block that fetch has not touched is listed whole.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else if (probe_flush) begin
      skip_q <= 1'b0;
    end else if (rewind) begin
      skip_q <= !rescan_q;
    end else if (pfe_ftq_advance_o) begin
      skip_q <= 1'b0;
    end
  end

  assign pfe_ftq_rewind_o = rewind;

  // PAGES DROPPED BY THE ITLB
  // A page is remembered once, and a demand hit on it restarts the scan in the next cycle.
  // A full list keeps its pages, because fetch reaches the oldest first and the return it
  // causes lists the later pages again. An answer whose job a return or the enable going low
  // has removed drops nothing, so it is not remembered and cannot fill the list.
  assign demand_hit = xlate_pfe_demand_valid_i && (xlate_pfe_resp_i.result == XLATE_OK);
  assign missed_drop = response_pop && enable && pending_live_q[pending_head_q] &&
      (xlate_pfe_resp_i.result == XLATE_MISS) && !demand_cover && !(|missed_head_match);
  assign missed_record = missed_drop && !(&missed_valid_q);
  assign missed_lose = missed_drop && (&missed_valid_q);

  // Fetch may reach a remembered page with a PPN recorded before the page left the ITLB and
  // never translate it. Such a page is released once the fetch pointer has moved past the
  // block that dropped it, so it cannot hold its place any longer. When the release empties
  // the list and a dropped page found it full, the scan returns to fetch, because no demand
  // hit on a remembered page is left to list that page again. That return waits for a walk
  // to end, so it does not drop the walk's queued throttled lines.
  always_comb begin
    missed_slot = '0;
    for (int unsigned page = 0; page < MissedPages; page++) begin
      missed_head_match[page] = missed_valid_q[page] && (missed_vpn_q[page] == pending_head.vpn);
      missed_demand_match[page] = missed_valid_q[page] &&
          (missed_vpn_q[page] == xlate_pfe_demand_vpn_i);
      missed_lead[page] = missed_block_q[page] - fetch_pointer;
      missed_passed[page] = missed_valid_q[page] && missed_lead[page][PointerWidth-1];
    end
    for (int page = MissedPages - 1; page >= 0; page--) begin
      if (!missed_valid_q[page]) begin
        missed_slot = MissedIndexWidth'(page);
      end
    end
  end

  assign missed_return = (|missed_passed) && ((missed_valid_q & ~missed_passed) == '0) &&
      (missed_lost_q || missed_lose);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missed_valid_q  <= '0;
      missed_lost_q   <= 1'b0;
      missed_return_q <= 1'b0;
      rescan_q        <= 1'b0;
    end else if (restart) begin
      missed_valid_q  <= '0;
      missed_lost_q   <= 1'b0;
      missed_return_q <= 1'b0;
      rescan_q        <= 1'b0;
    end else begin
      rescan_q <= demand_hit && (|missed_demand_match);
      if (missed_lose) begin
        missed_lost_q <= 1'b1;
      end
      if (missed_return) begin
        missed_return_q <= 1'b1;
      end
      for (int unsigned page = 0; page < MissedPages; page++) begin
        if (missed_record && (missed_slot == MissedIndexWidth'(page))) begin
          missed_valid_q[page] <= 1'b1;
        end else if (missed_passed[page]) begin
          missed_valid_q[page] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (missed_record) begin
      missed_vpn_q[missed_slot]   <= pending_head.vpn;
      missed_block_q[missed_slot] <= pending_head.block_id[PointerWidth-1:0];
    end
  end

  // The MMU may answer a prefetch request with a miss after a demand translation of the same
  // page has already returned, so the demand answer stands in for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_valid_q <= 1'b0;
    end else if (flush) begin
      demand_valid_q <= 1'b0;
    end else if (demand_hit) begin
      demand_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (demand_hit) begin
      demand_vpn_q <= xlate_pfe_demand_vpn_i;
      demand_ppn_q <= xlate_pfe_resp_i.ppn;
    end
  end

  assign demand_cover = demand_valid_q && (xlate_pfe_resp_i.result == XLATE_MISS) &&
      (pending_head.vpn == demand_vpn_q);
  assign response_ppn = demand_cover ? demand_ppn_q : xlate_pfe_resp_i.ppn;

  // PROBES
  sav_pfe_probe #(
      .JobDepth(JobDepth),
      .FtqDepth(FtqDepth)
  ) u_probe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (probe_flush),
      .restart_i        (rewind),
      .enable_i         (enable),
      .depth_i          (depth),
      .walk_active_i    (bpu_pfe_walk_active_i),
      .read_id_i        (icache_pfe_read_id_i),
      .job_push_i       (source_done),
      .job_translated_i (source_hit),
      .job_ppn_i        (memo_ppn_q),
      .job_first_i      (source_first),
      .job_last_i       (source_last),
      .job_throttled_i  (source_throttle),
      .job_step_i       (throttle_count_q + 1'b1),
      .job_block_i      (source_throttle ? throttle_block : ftq_pfe_id_i),
      .job_space_o      (job_space),
      .job_tail_o       (job_tail),
      .resolve_valid_i  (response_pop && pending_live_q[pending_head_q]),
      .resolve_index_i  (pending_head.job),
      .resolve_hit_i    (response_ok),
      .resolve_ppn_i    (response_ppn),
      .pb_full_i        (icache_pfe_pb_full_i),
      .probe_valid_o    (pfe_icache_probe_valid_o),
      .probe_o          (pfe_icache_probe_o),
      .probe_ready_i    (icache_pfe_probe_ready_i),
      .probe_throttled_o(probe_throttled),
      .taken_valid_o    (taken_valid),
      .taken_block_o    (taken_block),
      .abandoned_o      (abandoned),
      .issued_o         (issued)
  );

  // EVENTS
  // A failed answer still counts in the cycle in which the enable goes low, because its job is
  // dropped with the queue in that cycle, beside a probe withdrawn by the same change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q  <= 1'b0;
      dropped_q <= '0;
    end else begin
      enable_q  <= enable;
      dropped_q <= DropCountWidth'(response_drop) + DropCountWidth'(abandoned);
    end
  end

  always_comb begin
    pfe_csr_events_o                  = '0;
    pfe_csr_events_o.prefetch_issued  = issued;
    pfe_csr_events_o.prefetch_dropped = dropped_q;
  end

  // The probe kind is read only by the bound checker. Only the start and length of an entry
  // are read.
  logic unused_inputs;
  assign unused_inputs = ^{be_pfe_redirect_i, probe_throttled,
                           bpu_pfe_walk_start_i[LineOffsetWidth-1:0], ftq_pfe_id_i,
                           ftq_pfe_fetch_id_i, taken_block};

endmodule
