// Shared lookup pipeline: a main slot for snoops, fetch and walks beside a probe slot.
module sav_icache_lookup
  import sav_pkg::*;
  import sav_icache_pkg::*;
#(
    parameter  int unsigned MshrCount    = DefaultMshrCount,
    parameter  int unsigned PbLines      = DefaultPbLines,
    parameter  int unsigned FetchDepth   = 8,
    parameter  int unsigned FtqDepth     = DefaultFtqDepth,
    parameter  int unsigned SetWidth     = IcacheSetWidth,
    localparam int unsigned Sets         = 1 << SetWidth,
    localparam int unsigned IndexWidth   = (MshrCount > 1) ? $clog2(MshrCount) : 1,
    localparam int unsigned SlotWidth    = (PbLines > 1) ? $clog2(PbLines) : 1,
    localparam int unsigned EntryWidth   = $clog2(FetchDepth),
    localparam int unsigned ComparePorts = 2
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   be_icache_redirect_valid_i,
    // Only the cause of a redirect matters here.
    // verilator lint_off UNUSEDSIGNAL
    input  redirect_t                                              be_icache_redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                   fetch_icache_kill_i,
    input  block_id_t                                              ftq_icache_fetch_id_i,
    // fetch requests
    input  logic                                                   fetch_icache_req_valid_i,
    input  icache_fetch_req_t                                      fetch_icache_req_i,
    output logic                                                   icache_fetch_req_ready_o,
    // prefetch probes
    input  logic                                                   pfe_icache_probe_valid_i,
    input  icache_probe_req_t                                      pfe_icache_probe_i,
    output logic                                                   icache_pfe_probe_ready_o,
    // snoops
    input  logic                                                   snoop_lookup_valid_i,
    input  line_addr_t                                             snoop_lookup_line_i,
    input  logic                                                   snoop_lookup_invalidate_i,
    output logic                                                   lookup_snoop_result_valid_o,
    output logic                                                   lookup_snoop_held_o,
    // fetch response queue
    input  logic              [      EntryWidth:0]                 fetchq_lookup_count_i,
    input  logic              [    EntryWidth-1:0]                 fetchq_lookup_tail_i,
    input  logic                                                   fetchq_lookup_replay_valid_i,
    input  logic              [    EntryWidth-1:0]                 fetchq_lookup_replay_entry_i,
    input  chunk_addr_t                                            fetchq_lookup_replay_addr_i,
    output logic                                                   lookup_fetchq_replay_issue_o,
    input  logic                                                   fetchq_lookup_blocked_i,
    output logic                                                   lookup_fetchq_push_o,
    output logic                                                   lookup_fetchq_update_o,
    output logic              [    EntryWidth-1:0]                 lookup_fetchq_entry_o,
    output fetchq_state_e                                          lookup_fetchq_state_o,
    output logic              [    IndexWidth-1:0]                 lookup_fetchq_index_o,
    output line_addr_t                                             lookup_fetchq_line_o,
    output logic                                                   lookup_fetchq_chunk_o,
    output logic              [IcacheWayWidth-1:0]                 lookup_fetchq_way_o,
    output chunk_data_t                                            lookup_fetchq_data_o,
    output logic                                                   lookup_fetchq_error_o,
    output logic                                                   lookup_fetchq_wake_o,
    // walks
    input  logic                                                   walk_lookup_issue_valid_i,
    input  line_addr_t                                             walk_lookup_line_i,
    output logic                                                   lookup_walk_issue_o,
    input  logic                                                   walk_lookup_blocked_i,
    output logic                                                   lookup_walk_result_o,
    output logic                                                   lookup_walk_array_o,
    output logic                                                   lookup_walk_blocked_o,
    output logic                                                   lookup_walk_wake_o,
    output logic              [IcacheWayWidth-1:0]                 lookup_walk_way_o,
    output logic              [    IndexWidth-1:0]                 lookup_walk_index_o,
    output logic              [               1:0]                 lookup_walk_have_o,
    output chunk_data_t       [               1:0]                 lookup_walk_data_o,
    output logic              [               1:0]                 lookup_walk_error_o,
    // arrays
    output logic                                                   lookup_tag_read_o,
    output logic              [      SetWidth-1:0]                 lookup_tag_read_set_o,
    output line_addr_t                                             lookup_compare_line_o,
    input  logic              [    IcacheWays-1:0]                 arrays_way_hit_i,
    input  logic              [    IcacheWays-1:0]                 arrays_set_prefetched_i,
    input  logic              [          Sets-1:0][IcacheWays-1:0] arrays_valid_i,
    output logic                                                   lookup_invalidate_o,
    output logic                                                   lookup_fence_o,
    output logic                                                   lookup_touch_o,
    output logic              [IcacheWayWidth-1:0]                 lookup_touch_way_o,
    output logic              [      SetWidth-1:0]                 lookup_data_set_o,
    output logic              [               1:0]                 lookup_data_read_o,
    output logic              [    IcacheWays-1:0]                 lookup_data_read_ways_o,
    // MSHR and PB compares of the second stage, port 0 main and 1 probe
    output line_addr_t        [  ComparePorts-1:0]                 lookup_compare_lines_o,
    input  logic              [  ComparePorts-1:0]                 mshr_lookup_hit_i,
    // The probe's PB slot goes unused.
    // verilator lint_off UNUSEDSIGNAL
    input  logic              [  ComparePorts-1:0][IndexWidth-1:0] mshr_lookup_hit_index_i,
    input  logic              [  ComparePorts-1:0]                 pb_lookup_hit_i,
    input  logic              [  ComparePorts-1:0][ SlotWidth-1:0] pb_lookup_hit_slot_i,
    // verilator lint_on UNUSEDSIGNAL
    // MSHRs
    input  logic                                                   mshr_lookup_alloc_ready_i,
    input  logic              [    IndexWidth-1:0]                 mshr_lookup_alloc_index_i,
    output logic                                                   lookup_mshr_alloc_valid_o,
    output line_addr_t                                             lookup_mshr_alloc_line_o,
    output logic                                                   lookup_mshr_alloc_chunk_o,
    output logic                                                   lookup_mshr_alloc_demand_o,
    output logic                                                   lookup_mshr_alloc_walk_o,
    output logic                                                   lookup_mshr_alloc_prefetch_o,
    output logic                                                   lookup_mshr_alloc_fresh_o,
    output logic                                                   lookup_mshr_join_valid_o,
    output logic              [    IndexWidth-1:0]                 lookup_mshr_join_index_o,
    output logic                                                   lookup_mshr_join_demand_o,
    output logic                                                   lookup_mshr_join_walk_o,
    output logic                                                   lookup_mshr_poison_hit_o,
    output logic                                                   lookup_mshr_poison_all_o,
    output logic                                                   lookup_flush_o,
    output logic                                                   lookup_renew_o,
    output block_id_t                                              lookup_probe_block_o,
    output block_id_t                                              lookup_read_id_o,
    input  logic              [     MshrCount-1:0]                 mshr_valid_i,
    input  line_addr_t        [     MshrCount-1:0]                 mshr_line_i,
    input  logic              [     MshrCount-1:0]                 mshr_demand_i,
    input  logic              [     MshrCount-1:0]                 mshr_prefetch_i,
    input  logic              [     MshrCount-1:0]                 mshr_poison_i,
    input  logic              [     MshrCount-1:0]                 mshr_error_i,
    input  logic              [     MshrCount-1:0][           1:0] mshr_received_i,
    output logic              [    IndexWidth-1:0]                 lookup_mshr_read_index_o,
    input  chunk_data_t       [               1:0]                 mshr_lookup_read_data_i,
    // PB
    input  logic              [       PbLines-1:0]                 pb_valid_i,
    input  line_addr_t        [       PbLines-1:0]                 pb_line_i,
    output logic              [       PbLines-1:0]                 lookup_pb_match_next_o,
    output logic              [     SlotWidth-1:0]                 lookup_pb_read_slot_o,
    input  chunk_data_t       [               1:0]                 pb_lookup_read_data_i,
    input  logic              [       PbLines-1:0]                 pb_promote_i,
    input  logic              [       PbLines-1:0]                 pb_prefetched_i,
    output logic                                                   lookup_pb_promote_o,
    output logic                                                   lookup_pb_join_o,
    output logic                                                   lookup_pb_invalidate_o,
    output logic                                                   lookup_pb_clear_o,
    // fill beats and line moves
    input  logic                                                   fill_beat_valid_i,
    input  logic              [    IndexWidth-1:0]                 fill_beat_index_i,
    input  logic                                                   fill_beat_chunk_i,
    input  chunk_data_t                                            fill_beat_data_i,
    input  logic                                                   fill_beat_error_i,
    input  logic                                                   move_valid_i,
    input  logic                                                   move_array_i,
    input  line_addr_t                                             move_line_i,
    input  logic                                                   fill_pick_valid_i,
    input  logic                                                   fill_pick_pb_i,
    input  logic              [    IndexWidth-1:0]                 fill_pick_index_i,
    input  logic              [     SlotWidth-1:0]                 fill_pick_slot_i,
    output logic                                                   lookup_move_keep_o,
    output logic                                                   lookup_fill_busy_o,
    output logic                                                   lookup_fill_busy_next_o,
    input  logic                                                   fill_lookup_force_i,
    // events
    output logic                                                   lookup_csr_demand_miss_o,
    output logic                                                   lookup_csr_pb_hit_o,
    output logic                                                   lookup_csr_mshr_merge_o,
    output logic              [DropCountWidth-1:0]                 lookup_csr_prefetch_drop_o,
    // prefetch engine
    output logic              [               1:0]                 lookup_probes_o,
    output logic                                                   icache_pfe_demand_miss_o
);

  function automatic logic [IcacheWayWidth-1:0] way_encode(logic [IcacheWays-1:0] onehot);
    logic [IcacheWayWidth-1:0] result;
    result = '0;
    for (int unsigned way = 0; way < IcacheWays; way++) begin
      if (onehot[way]) begin
        result = result | IcacheWayWidth'(way);
      end
    end
    return result;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SetWidth-1:0] set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // READY ENABLE
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // STATE DECLARATIONS
  logic                            fence;
  logic                            kill;
  logic                            path_change;
  logic                            memo_valid_q;
  line_addr_t                      memo_line_q;
  logic       [IcacheWayWidth-1:0] memo_way_q;
  logic       [               1:0] retry_valid_q;  // entry 1 only behind entry 0
  line_addr_t [               1:0] retry_line_q;
  logic       [               1:0] retry_fresh_q;  // present path, block not left by fetch
  block_id_t  [               1:0] retry_block_q;
  logic       [               1:0] retry_fresh;
  logic                            prefetch_room;
  logic                            probe_first;

  assign fence       = be_icache_redirect_valid_i && (be_icache_redirect_i.cause == CAUSE_FENCE_I);
  assign kill        = fetch_icache_kill_i;
  assign path_change = be_icache_redirect_valid_i || kill;

  // PROBE AGE
  // A waiting probe that has lost the tag read to fetch, replays or walks
  // ProbeWaitLimit times goes ahead of them, so a loop over lines in the
  // array cannot hold prefetch back. Snoops keep their priority.
  localparam int unsigned ProbeWaitWidth = 4;
  localparam logic [ProbeWaitWidth-1:0] ProbeWaitLimit = 4'd8;

  logic [ProbeWaitWidth-1:0] probe_wait_q;

  assign prefetch_room = mshr_lookup_alloc_ready_i && !fetchq_lookup_blocked_i &&
      !walk_lookup_blocked_i;
  assign probe_first = (probe_wait_q == ProbeWaitLimit) && prefetch_room;

  // FETCH REQUEST REGISTER
  // Two entries, so that ready leaves a flop and fetch can send in every
  // cycle while the head waits for the main slot. A kill empties it,
  // including a request taken in that cycle. Fetch raises its kill in every
  // redirect cycle, so a redirect empties it as well.
  logic        [1:0] request_valid_q;  // entry 1 only behind entry 0
  chunk_addr_t [1:0] request_addr_q;
  block_id_t   [1:0] request_block_q;
  logic              request_ready_q;
  logic              request_push;
  logic              request_pop;
  logic        [1:0] request_left;
  chunk_addr_t       request_left_addr;
  block_id_t         request_left_block;
  logic        [1:0] request_next;

  assign icache_fetch_req_ready_o = request_ready_q;
  assign request_push = fetch_icache_req_valid_i && request_ready_q && !kill;

  assign request_left[0] = request_pop ? request_valid_q[1] : request_valid_q[0];
  assign request_left[1] = request_valid_q[1] && !request_pop;
  assign request_left_addr = request_pop ? request_addr_q[1] : request_addr_q[0];
  assign request_left_block = request_pop ? request_block_q[1] : request_block_q[0];
  assign request_next[0] = !kill && (request_left[0] || request_push);
  assign request_next[1] = !kill && (request_left[1] || (request_left[0] && request_push));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= '0;
      request_addr_q  <= '0;
      request_block_q <= '0;
      request_ready_q <= 1'b0;
    end else begin
      request_valid_q    <= request_next;
      request_ready_q    <= !request_next[1];
      request_addr_q[0]  <= request_left[0] ? request_left_addr : fetch_icache_req_i.addr;
      request_block_q[0] <= request_left[0] ? request_left_block : ftq_icache_fetch_id_i;
      if (request_left[0] && request_push) begin
        request_addr_q[1]  <= fetch_icache_req_i.addr;
        request_block_q[1] <= ftq_icache_fetch_id_i;
      end
    end
  end

  // READ POINTER
  // Fetch requests only the block at the fetch pointer, so a request takes the pointer as its
  // block. The fetch pointer moves past a block when its last request is sent, which may then
  // wait here, so the unread marks end against the block of the oldest request in the
  // register or the second stage instead. A replay is left out, because its first lookup
  // found no holder of the line and no prefetch can allocate while it waits. A jump past a
  // run of blocks that share one chunk is cut to FtqDepth - 2 blocks per cycle, so that every
  // holder sees its block passed. After a redirect or resteer, which clears the marks, the
  // pointer takes the fetch pointer.
  localparam block_id_t ReadStepMax = block_id_t'(FtqDepth - 2);
  localparam block_id_t BlockIdMask = block_id_t'(2 * FtqDepth - 1);

  block_id_t read_id_q;
  block_id_t read_target;
  block_id_t read_step;
  logic      path_change_q;

  assign read_target = request_valid_q[0] ? request_block_q[0] : ftq_icache_fetch_id_i;
  assign read_step   = block_distance(read_target, read_id_q, FtqDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_id_q     <= '0;
      path_change_q <= 1'b0;
    end else begin
      path_change_q <= path_change;
      if (path_change) begin
        read_id_q <= ftq_icache_fetch_id_i;
      end else if (path_change_q || (read_step <= ReadStepMax)) begin
        read_id_q <= read_target;
      end else begin
        read_id_q <= (read_id_q + ReadStepMax) & BlockIdMask;
      end
    end
  end

  assign lookup_read_id_o = read_id_q;

  // MAIN SLOT ARBITRATION
  // Snoops always issue. A forced move keeps fetch and walks out for one
  // cycle, so the move finds the data macros free. A fetch issues only with
  // room in the response queue for it and the one in the second stage.
  logic         replay_issue;
  logic         fetch_pending_l1;
  logic         fetch_room;
  logic         fetch_issue;
  logic         walk_issue;
  logic         l0_valid;
  lookup_kind_e l0_kind;
  line_addr_t   l0_line;
  logic         l0_chunk;
  logic         l0_replay;
  logic         l0_memo;
  logic         l0_held;
  logic         l0_tag_read;

  assign fetch_room = ((EntryWidth + 1)'(fetch_pending_l1) + fetchq_lookup_count_i) <
      (EntryWidth + 1)'(FetchDepth);
  assign replay_issue = fetchq_lookup_replay_valid_i && !snoop_lookup_valid_i &&
      !fill_lookup_force_i && !probe_first;
  assign fetch_issue = request_valid_q[0] && fetch_room && !snoop_lookup_valid_i &&
      !fetchq_lookup_replay_valid_i && !fill_lookup_force_i && !probe_first;
  assign request_pop = fetch_issue;
  assign walk_issue = walk_lookup_issue_valid_i && !snoop_lookup_valid_i && !replay_issue &&
      !fetch_issue && !fill_lookup_force_i && !probe_first && enable_q;

  assign lookup_fetchq_replay_issue_o = replay_issue;
  assign lookup_walk_issue_o = walk_issue;

  always_comb begin
    l0_valid  = 1'b0;
    l0_kind   = KIND_SNOOP;
    l0_line   = snoop_lookup_line_i;
    l0_chunk  = 1'b0;
    l0_replay = 1'b0;
    if (snoop_lookup_valid_i) begin
      l0_valid = 1'b1;
    end else if (replay_issue) begin
      l0_valid  = 1'b1;
      l0_kind   = KIND_FETCH;
      l0_line   = fetchq_lookup_replay_addr_i[ChunkAddrWidth-1:1];
      l0_chunk  = fetchq_lookup_replay_addr_i[0];
      l0_replay = 1'b1;
    end else if (fetch_issue) begin
      l0_valid = 1'b1;
      l0_kind  = KIND_FETCH;
      l0_line  = request_addr_q[0][ChunkAddrWidth-1:1];
      l0_chunk = request_addr_q[0][0];
    end else if (walk_issue) begin
      l0_valid = 1'b1;
      l0_kind  = KIND_WALK;
      l0_line  = walk_lookup_line_i;
    end
  end

  // TAG READ SKIP
  // A fetch or walk of a line found in the PB or an MSHR, or of the memo
  // line, leaves the tag port to the probe slot. The check compares the
  // holders' own registers here, so the skip follows no compare of another
  // part. The line that the fill path has picked to move may leave its
  // holder in this cycle, so a lookup of it reads the tags, and the memo is
  // not used while that line or the one moved in the last cycle goes to the
  // memo set.
  line_addr_t pick_line;
  logic       pick_here;
  logic       moved_q;
  line_addr_t moved_line_q;
  logic       move_into_memo_set;

  assign pick_line = fill_pick_pb_i ? pb_line_i[fill_pick_slot_i] : mshr_line_i[fill_pick_index_i];
  assign pick_here = fill_pick_valid_i && (pick_line == l0_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q      <= 1'b0;
      moved_line_q <= '0;
    end else begin
      moved_q      <= move_valid_i && move_array_i;
      moved_line_q <= move_line_i;
    end
  end

  assign move_into_memo_set = moved_q && (set_of(moved_line_q) == set_of(memo_line_q));
  assign l0_memo = (l0_kind == KIND_FETCH) && memo_valid_q && (memo_line_q == l0_line) &&
      !move_into_memo_set && !(fill_pick_valid_i && (set_of(
      pick_line
  ) == set_of(
      memo_line_q
  )));

  logic [PbLines-1:0] pb_match;

  always_comb begin
    l0_held = 1'b0;
    for (int unsigned slot = 0; slot < PbLines; slot++) begin
      pb_match[slot] = pb_valid_i[slot] && (pb_line_i[slot] == l0_line);
      if (pb_match[slot]) begin
        l0_held = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < MshrCount; entry++) begin
      if (mshr_valid_i[entry] && (mshr_line_i[entry] == l0_line)) begin
        l0_held = 1'b1;
      end
    end
    l0_held = l0_held && !pick_here;
  end

  // The PB keeps the slots that the second stage will compare equal.
  assign lookup_pb_match_next_o = l0_valid ? pb_match : '0;

  assign l0_tag_read = l0_valid && !((l0_kind != KIND_SNOOP) && (l0_memo || l0_held));

  // PROBE SLOT
  // Demand and walk requests waiting for an MSHR keep probes out. A new probe
  // is taken only while the retry queue is empty, so with one probe in the
  // second stage at most two probes are ever in flight, and the two retry
  // entries always have room for a probe that cannot allocate.
  logic       probe_issue;
  logic       retry_issue;
  line_addr_t probe_line;
  block_id_t  probe_block;
  logic       probe_left;
  logic       probe_fresh;
  logic       probe_waiting;
  logic       probe_lost;

  assign icache_pfe_probe_ready_o = enable_q && (retry_valid_q == '0) && !l0_tag_read &&
      prefetch_room;
  assign retry_issue = retry_valid_q[0] && !l0_tag_read && prefetch_room;
  assign probe_issue = retry_issue || (pfe_icache_probe_valid_i && icache_pfe_probe_ready_o);
  assign probe_line = retry_valid_q[0] ? retry_line_q[0] : pfe_icache_probe_i.line;
  assign probe_block = retry_valid_q[0] ? retry_block_q[0] : pfe_icache_probe_i.block_id;
  assign probe_left = fetch_left_block(probe_block, read_id_q, FtqDepth);
  assign probe_fresh = (retry_valid_q[0] ? retry_fresh_q[0] : pfe_icache_probe_i.fresh) &&
      !probe_left;

  assign probe_waiting = retry_valid_q[0] || pfe_icache_probe_valid_i;
  assign probe_lost = probe_waiting && prefetch_room && l0_tag_read && !snoop_lookup_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_wait_q <= '0;
    end else if (!probe_waiting || probe_issue || path_change) begin
      probe_wait_q <= '0;
    end else if (probe_lost && (probe_wait_q != ProbeWaitLimit)) begin
      probe_wait_q <= probe_wait_q + 1'b1;
    end
  end

  assign lookup_tag_read_o = l0_tag_read || probe_issue;
  assign lookup_tag_read_set_o = l0_tag_read ? set_of(l0_line) : set_of(probe_line);

  // SECOND STAGE REGISTERS
  logic                              l1_valid_q;
  lookup_kind_e                      l1_kind_q;
  line_addr_t                        l1_line_q;
  logic                              l1_chunk_q;
  logic                              l1_replay_q;
  logic         [    EntryWidth-1:0] l1_entry_q;
  logic                              l1_tag_q;
  logic                              l1_memo_q;
  logic         [IcacheWayWidth-1:0] l1_memo_way_q;
  logic                              l1_invalidate_q;
  logic                              p1_valid_q;
  logic                              p1_fresh_q;
  line_addr_t                        p1_line_q;
  block_id_t                         p1_block_q;
  logic                              p1_fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q      <= 1'b0;
      l1_kind_q       <= KIND_SNOOP;
      l1_line_q       <= '0;
      l1_chunk_q      <= 1'b0;
      l1_replay_q     <= 1'b0;
      l1_entry_q      <= '0;
      l1_tag_q        <= 1'b0;
      l1_memo_q       <= 1'b0;
      l1_memo_way_q   <= '0;
      l1_invalidate_q <= 1'b0;
      p1_valid_q      <= 1'b0;
      p1_fresh_q      <= 1'b0;
      p1_line_q       <= '0;
      p1_block_q      <= '0;
    end else begin
      l1_valid_q <= l0_valid && !(kill && (l0_kind == KIND_FETCH));
      l1_tag_q   <= l0_tag_read;
      p1_valid_q <= probe_issue;
      p1_fresh_q <= probe_issue && probe_fresh && !path_change;
      if (l0_valid) begin
        l1_kind_q       <= l0_kind;
        l1_line_q       <= l0_line;
        l1_chunk_q      <= l0_chunk;
        l1_replay_q     <= l0_replay;
        l1_entry_q      <= fetchq_lookup_replay_entry_i;
        l1_memo_q       <= l0_memo && !l0_held;
        l1_memo_way_q   <= memo_way_q;
        l1_invalidate_q <= snoop_lookup_invalidate_i;
      end
      if (probe_issue) begin
        p1_line_q  <= probe_line;
        p1_block_q <= probe_block;
      end
    end
  end

  assign fetch_pending_l1 = l1_valid_q && (l1_kind_q == KIND_FETCH) && !l1_replay_q;
  assign p1_fresh = p1_fresh_q && !fetch_left_block(p1_block_q, read_id_q, FtqDepth);
  assign lookup_compare_line_o = l1_tag_q ? l1_line_q : p1_line_q;
  assign lookup_compare_lines_o = {p1_line_q, l1_line_q};

  // A move waits for a cycle in which no array hit can read the macros. The
  // fill path also takes the next cycle's value to decide its force a cycle
  // ahead.
  logic busy_next;
  logic busy_q;

  assign busy_next = l0_valid && !(kill && (l0_kind == KIND_FETCH)) && (l0_kind != KIND_SNOOP) &&
      (l0_tag_read || (l0_memo && !l0_held));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_next;
    end
  end

  assign lookup_fill_busy_o      = busy_q;
  assign lookup_fill_busy_next_o = busy_next;

  // SECOND STAGE COMPARE
  logic        [    IcacheWays-1:0] way_hit;
  logic                             array_hit;
  logic        [IcacheWayWidth-1:0] hit_way;
  logic                             pb_hit;
  logic        [     SlotWidth-1:0] pb_slot;
  logic                             mshr_hit;
  logic        [    IndexWidth-1:0] mshr_index;
  logic                             mshr_usable;
  logic        [               1:0] beat_now;
  logic        [               1:0] chunk_ready;
  chunk_data_t [               1:0] chunk_data;
  logic        [               1:0] chunk_error;

  always_comb begin
    if (l1_tag_q) begin
      way_hit = arrays_way_hit_i;
    end else if (l1_memo_q) begin
      way_hit = (IcacheWays'(1) << l1_memo_way_q) & arrays_valid_i[set_of(l1_line_q)];
    end else begin
      way_hit = '0;
    end
  end

  assign array_hit                = |way_hit;
  assign hit_way                  = way_encode(way_hit);
  assign pb_hit                   = pb_lookup_hit_i[0];
  assign pb_slot                  = pb_lookup_hit_slot_i[0];
  assign mshr_hit                 = mshr_lookup_hit_i[0];
  assign mshr_index               = mshr_lookup_hit_index_i[0];
  assign mshr_usable              = mshr_hit && !mshr_poison_i[mshr_index];

  assign lookup_mshr_read_index_o = mshr_index;
  assign lookup_pb_read_slot_o    = pb_slot;

  // Beats already in the line buffer, or arriving now, go to a late requester.
  always_comb begin
    for (int unsigned chunk = 0; chunk < 2; chunk++) begin
      beat_now[chunk] = fill_beat_valid_i && (fill_beat_index_i == mshr_index) &&
          (fill_beat_chunk_i == 1'(chunk));
      chunk_ready[chunk] = mshr_received_i[mshr_index][chunk] || beat_now[chunk];
      chunk_data[chunk] = mshr_received_i[mshr_index][chunk] ?
          mshr_lookup_read_data_i[chunk] : fill_beat_data_i;
      chunk_error[chunk] = mshr_error_i[mshr_index] || (beat_now[chunk] && fill_beat_error_i);
    end
  end

  // SNOOP RESULT
  logic snoop_l1;
  logic snoop_kill_l1;

  assign snoop_l1                    = l1_valid_q && (l1_kind_q == KIND_SNOOP);
  assign snoop_kill_l1               = snoop_l1 && l1_invalidate_q;
  assign lookup_snoop_result_valid_o = snoop_l1;
  assign lookup_snoop_held_o         = array_hit || pb_hit || mshr_usable;
  assign lookup_invalidate_o         = snoop_kill_l1;
  assign lookup_pb_invalidate_o      = snoop_kill_l1;
  assign lookup_mshr_poison_hit_o    = snoop_kill_l1;
  assign lookup_fence_o              = fence;
  assign lookup_pb_clear_o           = fence;
  assign lookup_mshr_poison_all_o    = fence;
  assign lookup_move_keep_o          = !fence && !(snoop_kill_l1 && (l1_line_q == move_line_i));

  // FETCH OUTCOME
  logic fetch_l1;
  logic fetch_pb;
  logic fetch_join;
  logic fetch_array;
  logic fetch_alloc;
  logic fetch_block;

  assign fetch_l1 = l1_valid_q && (l1_kind_q == KIND_FETCH) && !kill;
  assign fetch_pb = fetch_l1 && pb_hit;
  assign fetch_join = fetch_l1 && !pb_hit && mshr_usable;
  assign fetch_array = fetch_l1 && !pb_hit && !mshr_hit && array_hit;
  assign fetch_alloc = fetch_l1 && !pb_hit && !mshr_hit && !array_hit && mshr_lookup_alloc_ready_i;
  assign fetch_block = fetch_l1 && !pb_hit && (mshr_hit ? !mshr_usable : (!array_hit &&
                                                                           !mshr_lookup_alloc_ready_i));

  assign lookup_fetchq_push_o = fetch_l1 && !l1_replay_q;
  assign lookup_fetchq_update_o = fetch_l1 && l1_replay_q;
  assign lookup_fetchq_entry_o = l1_replay_q ? l1_entry_q : fetchq_lookup_tail_i;
  assign lookup_fetchq_line_o = l1_line_q;
  assign lookup_fetchq_chunk_o = l1_chunk_q;
  assign lookup_fetchq_way_o = hit_way;
  assign lookup_fetchq_wake_o = move_valid_i;

  always_comb begin
    lookup_fetchq_state_o = FQ_READY;
    lookup_fetchq_index_o = mshr_index;
    lookup_fetchq_data_o  = pb_lookup_read_data_i[l1_chunk_q];
    lookup_fetchq_error_o = 1'b0;
    if (fetch_join) begin
      lookup_fetchq_state_o = chunk_ready[l1_chunk_q] ? FQ_READY : FQ_WAIT;
      lookup_fetchq_data_o  = chunk_data[l1_chunk_q];
      lookup_fetchq_error_o = chunk_error[l1_chunk_q];
    end else if (fetch_array) begin
      lookup_fetchq_state_o = FQ_ARRAY;
    end else if (fetch_alloc) begin
      lookup_fetchq_state_o = FQ_WAIT;
      lookup_fetchq_index_o = mshr_lookup_alloc_index_i;
    end else if (fetch_block) begin
      lookup_fetchq_state_o = FQ_BLOCKED;
    end
  end

  // WALK OUTCOME
  logic walk_l1;
  logic walk_pb;
  logic walk_join;
  logic walk_array;
  logic walk_alloc;
  logic walk_block;

  assign walk_l1 = l1_valid_q && (l1_kind_q == KIND_WALK);
  assign walk_pb = walk_l1 && pb_hit;
  assign walk_join = walk_l1 && !pb_hit && mshr_usable;
  assign walk_array = walk_l1 && !pb_hit && !mshr_hit && array_hit;
  assign walk_alloc = walk_l1 && !pb_hit && !mshr_hit && !array_hit && mshr_lookup_alloc_ready_i;
  assign walk_block = walk_l1 && !pb_hit && (mshr_hit ? !mshr_usable : (!array_hit &&
                                                                         !mshr_lookup_alloc_ready_i));

  assign lookup_walk_result_o = walk_l1;
  assign lookup_walk_array_o = walk_array;
  assign lookup_walk_blocked_o = walk_block;
  assign lookup_walk_wake_o = move_valid_i;
  assign lookup_walk_way_o = hit_way;
  assign lookup_walk_index_o = walk_alloc ? mshr_lookup_alloc_index_i : mshr_index;

  always_comb begin
    lookup_walk_have_o  = '0;
    lookup_walk_data_o  = pb_lookup_read_data_i;
    lookup_walk_error_o = '0;
    if (walk_pb) begin
      lookup_walk_have_o = 2'b11;
    end else if (walk_join) begin
      lookup_walk_have_o  = chunk_ready;
      lookup_walk_data_o  = chunk_data;
      lookup_walk_error_o = chunk_error;
    end
  end

  // PROBE OUTCOME
  // A probe of a line held anywhere, or looked up by a live main-slot request
  // in the same stage, is complete. One that loses the MSHR port joins the
  // retry queue, which only a redirect empties.
  logic main_alloc;
  logic main_same_line;
  logic probe_miss;
  logic probe_poisoned;
  logic probe_alloc;
  logic probe_retry;

  assign main_alloc = fetch_alloc || walk_alloc;
  assign main_same_line = (fetch_l1 || walk_l1) && (l1_line_q == p1_line_q);
  assign probe_miss = p1_valid_q && !pb_lookup_hit_i[1] && !mshr_lookup_hit_i[1] &&
      !(|arrays_way_hit_i) && !main_same_line;
  assign probe_alloc = probe_miss && mshr_lookup_alloc_ready_i && !main_alloc &&
      !fetchq_lookup_blocked_i && !walk_lookup_blocked_i;

  // A poisoned MSHR never installs its line, so its probe waits in the retry
  // queue until the MSHR retires. A snoop that poisons it in this cycle is
  // ordered after the probe.
  assign probe_poisoned = p1_valid_q && mshr_lookup_hit_i[1] &&
      mshr_poison_i[mshr_lookup_hit_index_i[1]];
  assign probe_retry = (probe_miss && !probe_alloc) || probe_poisoned;

  // RETRY QUEUE
  // A resteer keeps the entries but marks them as probes of the old path.
  logic       [1:0] retry_left;
  line_addr_t       retry_left_line;
  block_id_t        retry_left_block;
  logic             retry_left_fresh;

  always_comb begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      retry_fresh[entry] = retry_fresh_q[entry] &&
          !fetch_left_block(retry_block_q[entry], read_id_q, FtqDepth);
    end
  end

  assign retry_left[0]    = retry_issue ? retry_valid_q[1] : retry_valid_q[0];
  assign retry_left[1]    = retry_valid_q[1] && !retry_issue;
  assign retry_left_line  = retry_issue ? retry_line_q[1] : retry_line_q[0];
  assign retry_left_block = retry_issue ? retry_block_q[1] : retry_block_q[0];
  assign retry_left_fresh = retry_issue ? retry_fresh[1] : retry_fresh[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_valid_q <= '0;
      retry_line_q  <= '0;
      retry_block_q <= '0;
      retry_fresh_q <= '0;
    end else if (be_icache_redirect_valid_i) begin
      retry_valid_q <= '0;
    end else begin
      retry_valid_q[0] <= retry_left[0] || probe_retry;
      retry_valid_q[1] <= retry_left[1] || (retry_left[0] && probe_retry);
      retry_line_q[0]  <= retry_left[0] ? retry_left_line : p1_line_q;
      retry_block_q[0] <= retry_left[0] ? retry_left_block : p1_block_q;
      retry_fresh_q[0] <= !kill && (retry_left[0] ? retry_left_fresh : p1_fresh);
      if (retry_left[0] && probe_retry) begin
        retry_line_q[1]  <= p1_line_q;
        retry_block_q[1] <= p1_block_q;
        retry_fresh_q[1] <= !kill && p1_fresh;
      end else begin
        retry_fresh_q[1] <= !kill && retry_fresh[1];
      end
    end
  end

  assign lookup_probes_o = 2'(p1_valid_q) + 2'(retry_valid_q[0]) + 2'(retry_valid_q[1]);

  // MSHR REQUESTS
  assign lookup_mshr_alloc_valid_o = main_alloc || probe_alloc;
  assign lookup_mshr_alloc_line_o = main_alloc ? l1_line_q : p1_line_q;
  assign lookup_mshr_alloc_chunk_o = fetch_alloc && l1_chunk_q;
  assign lookup_mshr_alloc_demand_o = fetch_alloc;
  assign lookup_mshr_alloc_walk_o = walk_alloc;
  assign lookup_mshr_alloc_prefetch_o = !main_alloc;
  assign lookup_mshr_alloc_fresh_o = !main_alloc && p1_fresh && !path_change;
  assign lookup_mshr_join_valid_o = fetch_join || walk_join;
  assign lookup_mshr_join_index_o = mshr_index;
  assign lookup_mshr_join_demand_o = fetch_join;
  assign lookup_mshr_join_walk_o = walk_join;
  assign lookup_pb_promote_o = fetch_pb;
  // A fetch that joins an MSHR in the cycle the MSHR moves to the PB promotes the line
  // there, so that a line that fetch read is never left in the PB to be replaced.
  assign lookup_pb_join_o = fetch_join;

  // PATH MARKS
  // Prefetched lines of the path before a redirect or resteer stop holding
  // the PB-full pause, and so do lines of a block that fetch has left. A
  // probe of the present path that finds the line marks it again with its
  // own block.
  assign lookup_flush_o = path_change;
  assign lookup_renew_o = p1_valid_q && p1_fresh && !path_change;
  assign lookup_probe_block_o = p1_block_q;

  // ARRAY READS AND PLRU
  assign lookup_data_read_o[0] = (fetch_array && !l1_chunk_q) || walk_array;
  assign lookup_data_read_o[1] = (fetch_array && l1_chunk_q) || walk_array;
  assign lookup_data_read_ways_o = way_hit;
  assign lookup_data_set_o = set_of(l1_line_q);
  assign lookup_touch_o = fetch_array;
  assign lookup_touch_way_o = hit_way;

  // LINE MEMO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memo_valid_q <= 1'b0;
      memo_line_q  <= '0;
      memo_way_q   <= '0;
    end else begin
      if (be_icache_redirect_valid_i || kill || move_into_memo_set ||
          (snoop_kill_l1 && (l1_line_q == memo_line_q))) begin
        memo_valid_q <= 1'b0;
      end else if (fetch_array && l1_tag_q) begin
        memo_valid_q <= 1'b1;
        memo_line_q  <= l1_line_q;
        memo_way_q   <= hit_way;
      end
    end
  end

  // EVENTS
  // A redirect drops what waits for a retry, including a probe that would
  // join the queue in that cycle. A retry issued in that cycle goes on.
  assign lookup_csr_demand_miss_o = fetch_alloc;
  assign lookup_csr_prefetch_drop_o = be_icache_redirect_valid_i ? DropCountWidth'(retry_left[0]) +
      DropCountWidth'(retry_left[1]) + DropCountWidth'(probe_retry) : '0;

  // The arrays send the prefetched marks of the whole set, and the hit way
  // picks its mark here, so the hit does not go back to the arrays.
  logic array_hit_prefetched;

  assign array_hit_prefetched = |(arrays_set_prefetched_i & way_hit);

  // Only lines that a prefetch brought count, so walk fills do not inflate coverage. A
  // prefetched line that went to the array for lack of PB room counts on its first fetch hit.
  assign lookup_csr_pb_hit_o = (fetch_pb && !pb_promote_i[pb_slot] && pb_prefetched_i[pb_slot]) ||
      (fetch_array && array_hit_prefetched);
  assign lookup_csr_mshr_merge_o  = fetch_join && mshr_prefetch_i[mshr_index] &&
      !mshr_demand_i[mshr_index];

  // DEMAND MISS TO THE PREFETCH ENGINE
  logic demand_miss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_miss_q <= 1'b0;
    end else begin
      demand_miss_q <= fetch_alloc && !be_icache_redirect_valid_i;
    end
  end

  assign icache_pfe_demand_miss_o = demand_miss_q;

endmodule
