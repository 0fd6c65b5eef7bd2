module sav_icache_tb
  import sav_pkg::*;
  import sav_tb_pkg::*;
#(
    parameter int unsigned MshrCount = DefaultMshrCount,
    parameter int unsigned PbLines   = DefaultPbLines,
    parameter int unsigned FtqDepth  = DefaultFtqDepth
);

  localparam int unsigned RetireSlack = 48;  // MSHR retirement bound plus margin
  localparam int unsigned ResponseTimeout = 3000;
  // A fetch request waits one cycle in the cache's request register before its lookup, and
  // its answer leaves the response register three cycles after the lookup. The lookup
  // itself can wait in the register while a snoop, a forced line move and a waiting probe
  // each take the main slot for a cycle.
  localparam int unsigned RequestStage = 1;
  localparam int unsigned HitLatency = 4;
  localparam int unsigned RequestWait = 3;
  localparam paddr_t MainBase[2] = '{48'h0000_8000_0000, 48'h0000_8010_0000};
  localparam paddr_t ConflictBase = 48'h0000_9000_2000;
  localparam paddr_t PrefetchBase = 48'h0000_8020_0000;  // lines only the probe cases use
  localparam int unsigned ConflictTags = 6;
  localparam int unsigned RegionBytes = 48'h2000;  // 128 sets of one 64-byte line

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  cycle_t cycle = 0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic               redirect_valid;
  redirect_t          redirect;
  logic               fetch_valid;
  icache_fetch_req_t  fetch_req;
  logic               fetch_ready;
  logic               fetch_resp_valid;
  icache_fetch_resp_t fetch_resp;
  logic               fetch_kill;
  logic               walk_valid;
  icache_walk_req_t   walk_req;
  logic               walk_ready;
  logic               walk_resp_valid;
  icache_walk_resp_t  walk_resp;
  logic               probe_valid;
  icache_probe_req_t  probe_req;
  logic               probe_ready;
  block_id_t          fetch_id;
  logic               pb_full;
  logic               demand_miss;
  logic               ar_valid;
  ace_ar_t            ar;
  logic               ar_ready;
  logic               r_valid;
  ace_r_t             r;
  logic               r_ready;
  logic               rack;
  logic               ac_valid;
  ace_ac_t            ac;
  logic               ac_ready;
  logic               cr_valid;
  ace_cr_t            cr;
  logic               cr_ready;
  sav_events_t        events;
  sav_status_t        status;
  logic               cd_ready;
  logic               aw_ready;
  logic               w_ready;
  logic               b_valid;
  ace_b_t             ace_b;

  sav_icache #(
      .MshrCount(MshrCount),
      .PbLines  (PbLines),
      .FtqDepth (FtqDepth)
  ) u_icache (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .be_icache_redirect_valid_i  (redirect_valid),
      .be_icache_redirect_i        (redirect),
      .fetch_icache_req_valid_i    (fetch_valid),
      .fetch_icache_req_i          (fetch_req),
      .icache_fetch_req_ready_o    (fetch_ready),
      .icache_fetch_resp_valid_o   (fetch_resp_valid),
      .icache_fetch_resp_o         (fetch_resp),
      .fetch_icache_kill_i         (fetch_kill),
      .ftq_icache_fetch_id_i       (fetch_id),
      .bpu_icache_walk_valid_i     (walk_valid),
      .bpu_icache_walk_i           (walk_req),
      .icache_bpu_walk_ready_o     (walk_ready),
      .icache_bpu_walk_resp_valid_o(walk_resp_valid),
      .icache_bpu_walk_resp_o      (walk_resp),
      .pfe_icache_probe_valid_i    (probe_valid),
      .pfe_icache_probe_i          (probe_req),
      .icache_pfe_probe_ready_o    (probe_ready),
      .icache_pfe_pb_full_o        (pb_full),
      .icache_pfe_demand_miss_o    (demand_miss),
      .icache_pfe_read_id_o        (),
      .icache_ace_ar_valid_o       (ar_valid),
      .icache_ace_ar_o             (ar),
      .ace_icache_ar_ready_i       (ar_ready),
      .ace_icache_r_valid_i        (r_valid),
      .ace_icache_r_i              (r),
      .icache_ace_r_ready_o        (r_ready),
      .icache_ace_rack_o           (rack),
      .ace_icache_ac_valid_i       (ac_valid),
      .ace_icache_ac_i             (ac),
      .icache_ace_ac_ready_o       (ac_ready),
      .icache_ace_cr_valid_o       (cr_valid),
      .icache_ace_cr_o             (cr),
      .ace_icache_cr_ready_i       (cr_ready),
      .icache_csr_events_o         (events),
      .icache_csr_status_o         (status)
  );

  sav_tb_ace_llc #(
      .MshrCount(MshrCount)
  ) u_llc (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ifu_ace_ar_valid_o(ar_valid),
      .ifu_ace_ar_o      (ar),
      .ace_ifu_ar_ready_i(ar_ready),
      .ace_ifu_r_valid_i (r_valid),
      .ace_ifu_r_i       (r),
      .ifu_ace_r_ready_o (r_ready),
      .ifu_ace_rack_o    (rack),
      .ace_ifu_ac_valid_i(ac_valid),
      .ace_ifu_ac_i      (ac),
      .ifu_ace_ac_ready_o(ac_ready),
      .ifu_ace_cr_valid_o(cr_valid),
      .ifu_ace_cr_o      (cr),
      .ace_ifu_cr_ready_i(cr_ready),
      .ifu_ace_cd_valid_o(1'b0),
      .ifu_ace_cd_o      ('0),
      .ace_ifu_cd_ready_i(cd_ready),
      .ifu_ace_aw_valid_o(1'b0),
      .ifu_ace_aw_o      ('0),
      .ace_ifu_aw_ready_i(aw_ready),
      .ifu_ace_w_valid_o (1'b0),
      .ifu_ace_w_o       ('0),
      .ace_ifu_w_ready_i (w_ready),
      .ace_ifu_b_valid_i (b_valid),
      .ace_ifu_b_i       (ace_b),
      .ifu_ace_b_ready_o (1'b1),
      .ifu_ace_wack_o    (1'b0)
  );

  // KNOBS
  string       test_name = "random";
  int unsigned run_cycles = 20000;
  int unsigned fetch_permille = 700;
  int unsigned jump_permille = 60;
  int unsigned conflict_permille = 0;  // fetches to sets with more lines than ways
  int unsigned hot_permille = 700;  // jumps into a small working set
  int unsigned kill_permille = 2;
  int unsigned redirect_permille = 2;
  int unsigned fence_permille = 1;
  int unsigned unsnooped_permille = 0;
  int unsigned walk_permille = 20;
  int unsigned probe_permille = 50;
  int unsigned walk_fetch_budget = 64;  // chunks fetch may still request while a walk runs
  int unsigned fetch_during_walk = 0;
  bit          random_on = 0;
  int unsigned max_errors = 20;

  // SCOREBOARD STATE
  typedef struct {
    paddr_t pa;
    cycle_t accept;
    bit     expect_hit;
    bit     must_miss;
    bit     older_pending;
  } fetch_t;

  typedef struct {
    bit     queued;    // its AR waited behind another, so its allocation cycle is unknown
    cycle_t ar_valid;
    cycle_t ar;
    cycle_t last;
    bit     error;
  } burst_t;

  typedef struct {
    icache_walk_req_t req;
    cycle_t           accept;
    bit [1:0]         seen;
    bit               must_miss;
  } walk_t;

  int unsigned errors = 0;
  paddr_t hot[$];  // working set of chunk addresses
  paddr_t fetch_todo[$];
  fetch_t outstanding[$];
  burst_t last_burst[line_addr_t];
  cycle_t error_burst_last[line_addr_t];
  cycle_t error_burst_ar[line_addr_t];
  cycle_t joined_burst[line_addr_t];  // AR cycle of the newest burst a fetch used
  cycle_t previous_burst_last[line_addr_t];  // RLAST of the burst before the newest
  cycle_t snoop_inval_ac[line_addr_t][$];  // AC handshakes of answered invalidating snoops
  cycle_t snoop_inval_cr[line_addr_t][$];  // and their CR handshakes
  int unsigned data_failures = 0;
  bit ar_waiting = 0;
  bit pass_dirty_seen = 0;
  cycle_t lookup_accept[line_addr_t];  // newest fetch, walk or probe accepted
  cycle_t last_response = 0;
  bit kill_request = 0;
  bit redirect_request = 0;
  bit fence_request = 0;
  walk_t walk_pending[$];
  paddr_t walk_todo[$];
  paddr_t probe_todo[$];
  block_id_t probe_block_of[paddr_t];  // listing block of a probe, the fetch block if absent
  bit probe_stale[paddr_t];  // probes whose block fetch has left before they are offered
  bit walk_ready_seen = 0;
  bit probe_ready_seen = 0;
  logic [WalkIdWidth-1:0] next_walk_id = '0;
  paddr_t stream_pa;
  int unsigned stream_left = 0;

  typedef struct {
    paddr_t     addr;
    logic [3:0] snoop;
    cycle_t     ac_cycle;
    bit         resident_at_ac;
    bit         absent_at_ac;
  } ac_seen_t;
  ac_seen_t ac_log[$];
  ac_seen_t absent_shared[$];  // IsShared answers for absent lines, waiting for an AR

  // STATISTICS
  int unsigned fetch_accepted = 0;
  int unsigned fetch_answered = 0;
  int unsigned fetch_dropped = 0;
  int unsigned fetch_errors = 0;
  int unsigned hits_checked = 0;
  int unsigned hits_on_time = 0;  // resident hits answered HitLatency cycles after the request
  int unsigned misses_checked = 0;
  int unsigned walks_done = 0;
  int unsigned probes_sent = 0;
  int unsigned kills = 0;
  int unsigned fences = 0;
  int unsigned redirects = 0;
  int unsigned shared_checked = 0;
  int unsigned event_snoops = 0;
  int unsigned event_snoop_invalidates = 0;
  int unsigned ac_handshakes = 0;
  int unsigned ac_invalidating = 0;
  int unsigned cover_inval_before_beats = 0;
  int unsigned cover_inval_between_beats = 0;
  int unsigned cover_join_between_beats = 0;
  int unsigned cover_kill_during_miss = 0;
  int unsigned cover_fence_during_miss = 0;
  int unsigned cover_snoop_on_fill = 0;
  int unsigned demand_miss_pulses = 0;
  int unsigned event_pb_hits = 0;
  int unsigned probes_held = 0;  // cycles a presented probe waited for ready
  int unsigned probes_held_full = 0;  // of which the PB capacity flag was high
  int unsigned probe_offered_now = 0;  // cycles the presented probe has been offered
  int unsigned probe_offered_max = 0;  // most cycles a probe was offered, up to its handshake
  int unsigned cover_retry_full = 0;
  int unsigned cover_probe_held_snoop = 0;
  int unsigned ar_per_line[line_addr_t];
  bit release_probes = 0;  // a redirect frees a probe held behind unread PB lines
  int unsigned prefetch_drops = 0;  // L1-I drop events, summed
  int unsigned probes_in_redirect = 0;  // probes taken in the cycle of a redirect
  cycle_t ar_taken_at[line_addr_t];  // newest AR handshake of the line
  ace_id_t ar_id_of[line_addr_t];
  logic demand_miss_expected = 1'b0;

  function automatic void fail(string msg);
    errors++;
    $display("%0d sav_icache_tb ERROR: %s", cycle, msg);
    if (errors > max_errors) begin
      $display("FAIL test-icache %s: more than %0d errors", test_name, max_errors);
      $fatal(1);
    end
  endfunction

  // ADDRESS POOLS
  // The main regions put two lines in each of sets 0 to 127, which tree PLRU never evicts,
  // so a filled line stays resident there until it is invalidated. The conflict region
  // puts six lines in each of sets 128 to 255.
  function automatic bit in_main(paddr_t pa);
    return pa[13] == 1'b0;
  endfunction

  function automatic paddr_t random_chunk(bit conflict);
    paddr_t offset = paddr_t'($urandom % RegionBytes) & ~paddr_t'(ChunkBytes - 1);
    if (conflict) return ConflictBase + paddr_t'(($urandom % ConflictTags) * 'h4000) + offset;
    if (hot.size() > 0 && ($urandom % 1000) < hot_permille) return hot[$urandom%hot.size()];
    return MainBase[$urandom%2] + offset;
  endfunction

  function automatic paddr_t next_chunk(paddr_t pa);
    paddr_t next = pa + ChunkBytes;
    // stay inside the region
    if (next[12:0] == 0) next = next - RegionBytes;
    return next;
  endfunction

  // LINE STATE
  function automatic bit mshr_possible(line_addr_t line, cycle_t at, bit ignore_ar = 0);
    if (u_llc.in_flight_line.exists(line)) return 1;
    if (!ignore_ar && ar_valid && line_of(ar.addr) == line) return 1;
    if (last_burst.exists(line) && last_burst[line].last + RetireSlack > at) return 1;
    return 0;
  endfunction

  function automatic bit invalidated_after(line_addr_t line, cycle_t first, cycle_t limit);
    bit     found;
    cycle_t inval = u_llc.tlm.last_invalidation_before(line, limit, found);
    return found && inval >= first;
  endfunction

  // The line was filled by a burst that a fetch used, nothing invalidated it after its MSHR
  // was allocated, and it has had time to retire into the array.
  function automatic bit known_resident(line_addr_t line, cycle_t at, bit ignore_ar = 0);
    burst_t burst;
    if (!in_main({line, 6'd0})) return 0;
    if (!last_burst.exists(line) || mshr_possible(line, at, ignore_ar)) return 0;
    burst = last_burst[line];
    if (burst.error) return 0;
    if (!joined_burst.exists(line) || joined_burst[line] != burst.ar) return 0;
    if (burst.queued) return 0;
    if (invalidated_after(line, cycles_before(burst.ar_valid, 2), at + 1)) return 0;
    return 1;
  endfunction

  // No holder can have the line: nothing in flight, and the newest burst either failed or
  // was invalidated well after its MSHR was allocated.
  // A fence poisons every MSHR at once, while a snoop may miss an MSHR allocated between
  // its compare and its CR handshake.
  function automatic bit must_miss(line_addr_t line, cycle_t at);
    cycle_t start;
    if (mshr_possible(line, at)) return 0;
    if (!last_burst.exists(line)) return 1;
    if (last_burst[line].error) return 1;
    start = last_burst[line].ar_valid;
    if (snoop_inval_ac.exists(line)) begin
      foreach (snoop_inval_ac[line][i]) begin
        if (snoop_inval_ac[line][i] >= start && snoop_inval_cr[line][i] < at) return 1;
      end
    end
    foreach (u_llc.tlm.fences[i]) begin
      if (u_llc.tlm.fences[i] > start + 2 && u_llc.tlm.fences[i] < at) return 1;
    end
    return 0;
  endfunction

  function automatic bit error_justified(line_addr_t line, cycle_t accept, cycle_t now);
    foreach (u_llc.txns[i]) begin
      if (line_of(u_llc.txns[i].addr) == line && u_llc.txns[i].error && u_llc.txns[i].sent > 0)
        return 1;
    end
    if (!error_burst_last.exists(line)) return 0;
    return error_burst_last[line] + RetireSlack >= accept && error_burst_ar[line] <= now;
  endfunction

  // FETCH PORT
  task automatic fetch_accept(paddr_t pa);
    fetch_t f;
    line_addr_t line = line_of(pa);
    f.pa = pa;
    f.accept = cycle;
    f.expect_hit = known_resident(line, cycle + RequestStage);
    f.must_miss = must_miss(line, cycle + RequestStage);
    f.older_pending = outstanding.size() > 0;
    if (burst_state(line) == 2) cover_join_between_beats++;
    outstanding.push_back(f);
    note_lookup(line);
    fetch_accepted++;
  endtask

  task automatic fetch_response();
    fetch_t     f;
    line_addr_t line;
    int         chunk;
    if (outstanding.size() == 0) begin
      fail("fetch response with no request outstanding (or for a killed request)");
      return;
    end
    f = outstanding.pop_front();
    line = line_of(f.pa);
    chunk = int'(f.pa[ChunkOffsetWidth]);
    if (cycle < f.accept + HitLatency)
      fail($sformatf(
           "%h accepted at %0d answered %0d cycles later", f.pa, f.accept, cycle - f.accept));
    if (fetch_resp.error) begin
      fetch_errors++;
      if (!error_justified(line, f.accept, cycle))
        fail($sformatf("error for %h accepted at %0d, but no burst failed", f.pa, f.accept));
    end else begin
      if (!u_llc.tlm.check_delivered(f.pa, chunk, fetch_resp.data, f.accept + RequestStage)) begin
        data_failures++;
        fail({"fetch data: ", u_llc.tlm.last_message});
      end
      note_joined(line, f.accept);
    end
    // an invalidating snoop in flight around the lookup makes hit or miss legal
    if (f.expect_hit && invalidation_in_flight(line, f.accept, f.accept + HitLatency + RequestWait))
      f.expect_hit = 0;
    if (f.expect_hit) begin
      hits_checked++;
      if ((!f.older_pending || last_response <= f.accept + HitLatency - 1) &&
          cycle > f.accept + HitLatency + RequestWait)
        fail($sformatf("resident %h taken at %0d answered at %0d", f.pa, f.accept, cycle));
      if (cycle == f.accept + HitLatency) hits_on_time++;
    end
    if (f.must_miss) begin
      misses_checked++;
      if (!new_ar_since(line, f.accept))
        fail($sformatf("%h accepted at %0d hit, but the line had to miss", f.pa, f.accept));
    end
    last_response = cycle;
    fetch_answered++;
  endtask

  // Remember the burst that a fetch took its data from, so that its line is known to go to
  // the array. A fetch counts only if it was taken no earlier than the lookup that allocated
  // the MSHR and could not have joined the burst before.
  function automatic void note_joined(line_addr_t line, cycle_t accept);
    int     i = burst_index(line);
    cycle_t ar;
    cycle_t ar_valid;
    cycle_t last;
    bit     older;
    cycle_t older_last;
    if (i >= 0) begin
      ar = u_llc.txns[i].ar_cycle;
      ar_valid = u_llc.txns[i].ar_valid_cycle;
      last = cycle;
      older = last_burst.exists(line);
      older_last = older ? last_burst[line].last : 0;
    end else if (last_burst.exists(line)) begin
      ar = last_burst[line].ar;
      ar_valid = last_burst[line].ar_valid;
      last = last_burst[line].last;
      older = previous_burst_last.exists(line);
      older_last = older ? previous_burst_last[line] : 0;
    end else begin
      return;
    end
    if (accept + RequestStage + 2 < ar_valid || accept > last) return;
    if (older && older_last + RetireSlack >= accept) return;
    joined_burst[line] = ar;
  endfunction

  function automatic bit new_ar_since(line_addr_t line, cycle_t accept);
    return u_llc.line_last_ar.exists(line) && u_llc.line_last_ar[line] >= accept;
  endfunction

  function automatic int burst_index(line_addr_t line);
    foreach (u_llc.txns[i]) if (line_of(u_llc.txns[i].addr) == line) return i;
    return -1;
  endfunction

  function automatic cycle_t cycles_before(cycle_t at, cycle_t distance);
    return (at > distance) ? at - distance : 0;
  endfunction

  // An invalidating snoop to the line was between its AC and CR handshakes at some point of
  // [first, last], so a lookup then may hit or miss.
  function automatic bit invalidation_in_flight(line_addr_t line, cycle_t first, cycle_t last);
    foreach (ac_log[i]) begin
      if (line_of(ac_log[i].addr) != line || !acsnoop_invalidating(ac_log[i].snoop)) continue;
      if (ac_log[i].ac_cycle <= last) return 1;
    end
    if (!snoop_inval_ac.exists(line)) return 0;
    foreach (snoop_inval_ac[line][i]) begin
      if (snoop_inval_ac[line][i] <= last && snoop_inval_cr[line][i] >= first) return 1;
    end
    return 0;
  endfunction

  function automatic void note_lookup(line_addr_t line);
    lookup_accept[line] = cycle;
  endfunction

  // 0 no burst in flight for the line, 1 no beat yet, 2 between the beats
  function automatic int burst_state(line_addr_t line);
    int i = burst_index(line);
    if (i < 0) return 0;
    return (u_llc.txns[i].sent == 0) ? 1 : 2;
  endfunction

  task automatic kill_outstanding();
    if (u_llc.txns.size() > 0 && outstanding.size() > 0) cover_kill_during_miss++;
    fetch_dropped += outstanding.size();
    outstanding.delete();
  endtask

  // WALK PORT
  task automatic walk_response();
    icache_walk_req_t request;
    cycle_t           accept;
    paddr_t           line_pa;
    paddr_t           chunk_pa;
    int               chunk;
    if (walk_pending.size() == 0) begin
      fail("walk response with no walk outstanding");
      return;
    end
    request = walk_pending[0].req;
    accept = walk_pending[0].accept;
    line_pa = {request.line, 6'd0};
    chunk = int'(walk_resp.chunk);
    chunk_pa = line_pa | paddr_t'(chunk * ChunkBytes);
    if (walk_resp.walk_id != request.walk_id)
      fail($sformatf("walk response id %0d, expected %0d", walk_resp.walk_id, request.walk_id));
    if (walk_pending[0].seen[chunk]) fail($sformatf("walk chunk %h returned twice", chunk_pa));
    walk_pending[0].seen[chunk] = 1'b1;
    if (walk_resp.error) begin
      if (!error_justified(request.line, accept, cycle))
        fail($sformatf("walk error for %h, but no burst failed", line_pa));
    end else if (!u_llc.tlm.check_delivered(chunk_pa, chunk, walk_resp.data, accept)) begin
      data_failures++;
      fail({"walk data: ", u_llc.tlm.last_message});
    end
    if (walk_pending[0].seen == 2'b11) begin
      if (walk_pending[0].must_miss && !new_ar_since(request.line, accept))
        fail($sformatf("walk of %h hit, but the line had to miss", line_pa));
      void'(walk_pending.pop_front());
      walks_done++;
    end
  endtask

  // SNOOP CHECKS
  // A read-type snoop must say IsShared for a known resident line, and must not for a line
  // that no holder can have and that no lookup touched around the snoop.
  task automatic snoop_cr(ace_cr_t resp);
    ac_seen_t   s = ac_log.pop_front();
    line_addr_t line = line_of(s.addr);
    bit         touched = lookup_accept.exists(line) && lookup_accept[line] + 4 >= s.ac_cycle;
    if (acsnoop_invalidating(s.snoop)) begin
      snoop_inval_ac[line].push_back(s.ac_cycle);
      snoop_inval_cr[line].push_back(cycle);
    end
    if (!acsnoop_may_share(s.snoop)) return;
    if (s.resident_at_ac && known_resident(line, cycle) && !resp.resp[CrrespIsShared]) begin
      fail($sformatf("ACSNOOP %b to resident line %h answered without IsShared", s.snoop, s.addr));
    end
    // An MSHR allocated by a lookup may hold the line before its AR leaves, so an AR must
    // follow soon.
    if (s.absent_at_ac && must_miss(line, cycle) && !touched && resp.resp[CrrespIsShared])
      absent_shared.push_back(s);
    if (clean_fill_spans(line, s.ac_cycle) && !resp.resp[CrrespIsShared]) begin
      cover_snoop_on_fill++;
      fail($sformatf(
           "ACSNOOP %b to line %h, held by an MSHR, answered without IsShared", s.snoop, s.addr));
    end else if (clean_fill_spans(line, s.ac_cycle)) begin
      cover_snoop_on_fill++;
    end
    shared_checked++;
  endtask

  // A burst without error for the line started before the AC handshake and is still in
  // flight, and nothing invalidated the line since its MSHR was allocated, so an MSHR that is
  // not poisoned holds the line for the whole snoop. An MSHR issues its AR in the cycle after
  // allocation, so the allocation cycle is known unless the AR waited behind another.
  function automatic bit clean_fill_spans(line_addr_t line, cycle_t ac_cycle);
    int     i = burst_index(line);
    cycle_t start;
    if (i < 0 || u_llc.txns[i].error || u_llc.txns[i].ar_queued) return 0;
    if (u_llc.txns[i].ar_cycle >= ac_cycle) return 0;
    start = cycles_before(u_llc.txns[i].ar_valid_cycle, 2);
    if (invalidated_after(line, start, cycle + 1)) return 0;
    if (invalidation_in_flight(line, start, cycle)) return 0;
    foreach (u_llc.tlm.fences[f]) if (u_llc.tlm.fences[f] >= start) return 0;
    return 1;
  endfunction

  // CLOCKED DRIVER AND MONITOR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_valid <= 1'b0;
      redirect       <= '0;
      fetch_valid    <= 1'b0;
      fetch_req      <= '0;
      fetch_kill     <= 1'b0;
      walk_valid     <= 1'b0;
      walk_req       <= '0;
      probe_valid    <= 1'b0;
      probe_req      <= '0;
      fetch_id       <= '0;
      demand_miss_expected = 1'b0;
      ac_log.delete();
    end else begin
      bit kill_now;
      kill_now = fetch_kill;

      if ($isunknown({fetch_ready, fetch_resp_valid, walk_ready, walk_resp_valid, probe_ready}))
        fail("unknown control output on a request or response port");

      // bursts finished in the last cycle
      while (u_llc.fill_log.size() > 0) begin
        llc_fill_t fl;
        burst_t    bu;
        fl = u_llc.fill_log.pop_front();
        bu.queued = fl.ar_queued;
        bu.ar_valid = fl.ar_valid_cycle;
        bu.ar = fl.ar_cycle;
        bu.last = fl.last_cycle;
        bu.error = fl.error;
        if (last_burst.exists(line_of(fl.addr)))
          previous_burst_last[line_of(fl.addr)] = last_burst[line_of(fl.addr)].last;
        last_burst[line_of(fl.addr)] = bu;
        if (fl.error) begin
          error_burst_last[line_of(fl.addr)] = fl.last_cycle;
          error_burst_ar[line_of(fl.addr)]   = fl.ar_cycle;
        end
      end

      // responses first, then kills of this cycle, then new acceptances
      // Fetch drops a response of its own kill cycle, like the chunk it was for.
      if (fetch_resp_valid && !kill_now) fetch_response();
      if (fetch_valid && fetch_ready) fetch_accept({fetch_req.addr, 5'd0});
      if (kill_now) kill_outstanding();
      if (walk_resp_valid) walk_response();
      if (walk_ready) walk_ready_seen = 1;
      if (probe_ready) probe_ready_seen = 1;
      if (walk_valid && walk_ready) begin
        walk_t w;
        w.req = walk_req;
        w.accept = cycle;
        w.seen = 2'b00;
        w.must_miss = must_miss(walk_req.line, cycle);
        walk_pending.push_back(w);
        note_lookup(walk_req.line);
      end
      if (probe_valid && probe_ready) begin
        note_lookup(probe_req.line);
        probes_sent++;
        if (redirect_valid) probes_in_redirect++;
        if (probe_offered_now + 1 > probe_offered_max) probe_offered_max = probe_offered_now + 1;
        probe_offered_now = 0;
      end else if (probe_valid) begin
        probe_offered_now++;
      end else begin
        probe_offered_now = 0;
      end
      prefetch_drops += int'(events.prefetch_dropped);
      if (probe_valid && !probe_ready) begin
        probes_held++;
        if (pb_full) probes_held_full++;
        if (u_icache.u_lookup.snoop_lookup_valid_i) cover_probe_held_snoop++;
      end
      if (release_probes && pb_full && (probe_valid || probe_todo.size() > 0) && !redirect_valid)
        redirect_request = 1;
      if (u_icache.u_lookup.retry_valid_q == 2'b11) cover_retry_full++;
      if (ar_valid && ar_ready) begin
        if (!ar_per_line.exists(line_of(ar.addr))) ar_per_line[line_of(ar.addr)] = 0;
        ar_per_line[line_of(ar.addr)]++;
        ar_taken_at[line_of(ar.addr)] = cycle;
        ar_id_of[line_of(ar.addr)] = ar.id;
      end

      // The prefetch engine hears of a demand miss one cycle after its lookup allocated the
      // MSHR, unless a redirect came in that cycle.
      if (demand_miss) demand_miss_pulses++;
      if (demand_miss !== demand_miss_expected)
        fail($sformatf("demand-miss pulse %b, expected %b", demand_miss, demand_miss_expected));
      demand_miss_expected = events.demand_miss && !redirect_valid;

      // A new AR for a line that is known resident means a lookup missed a held line.
      if (ar_valid && !ar_waiting) begin
        line_addr_t line;
        bit         resident;
        bit         racing;
        line = line_of(ar.addr);
        resident = known_resident(line, cycle, 1);
        racing = invalidation_in_flight(line, cycles_before(cycle, 16), cycle);
        if (resident && !racing) fail($sformatf("AR for %h, which is resident", ar.addr));
      end
      ar_waiting = ar_valid && !ar_ready;
      if (ar_valid) begin
        for (int i = absent_shared.size() - 1; i >= 0; i--) begin
          if (line_of(absent_shared[i].addr) == line_of(ar.addr)) absent_shared.delete(i);
        end
      end
      if (absent_shared.size() > 0 && cycle > absent_shared[0].ac_cycle + 256) begin
        ac_seen_t oldest;
        oldest = absent_shared[0];
        fail($sformatf("IsShared at %0d for absent %h, no AR since", oldest.ac_cycle, oldest.addr));
        void'(absent_shared.pop_front());
      end

      // snoops
      if (ac_valid && ac_ready) begin
        ac_seen_t   s;
        line_addr_t ac_line;
        int         ac_state;
        ac_line = line_of(ac.addr);
        ac_state = burst_state(ac_line);
        s.addr = ac.addr;
        s.snoop = ac.snoop;
        s.ac_cycle = cycle;
        s.resident_at_ac = known_resident(ac_line, cycle);
        s.absent_at_ac = must_miss(ac_line, cycle);
        ac_log.push_back(s);
        ac_handshakes++;
        if (acsnoop_invalidating(ac.snoop)) begin
          ac_invalidating++;
          case (ac_state)
            1: cover_inval_before_beats++;
            2: cover_inval_between_beats++;
            default: ;
          endcase
        end
      end
      if (cr_valid && cr_ready && ac_log.size() > 0) snoop_cr(cr);
      if (events.snoop) event_snoops++;
      if (events.pb_hit) event_pb_hits++;
      if (events.snoop_invalidate) event_snoop_invalidates++;

      // timeouts
      if (outstanding.size() > 0 && cycle > outstanding[0].accept + ResponseTimeout)
        fail($sformatf("%h taken at %0d never answered", outstanding[0].pa, outstanding[0].accept));
      if (walk_pending.size() > 0 && cycle > walk_pending[0].accept + ResponseTimeout) begin
        fail($sformatf("walk of line %h never answered", {walk_pending[0].req.line, 6'd0}));
        void'(walk_pending.pop_front());
      end

      // random stimulus
      if (random_on) random_stimulus();

      // fetch request
      fetch_kill <= 1'b0;
      redirect_valid <= 1'b0;
      if (kill_request || redirect_request || fence_request) begin
        redirect_t rd;
        rd = '0;
        rd.cause = fence_request ? CAUSE_FENCE_I : CAUSE_MISPREDICT;
        rd.target = vaddr_t'({$urandom, $urandom});
        rd.keep = 1'b1;
        fetch_kill <= 1'b1;
        kills++;
        if (redirect_request || fence_request) begin
          redirect_valid <= 1'b1;
          redirect <= rd;
          redirects++;
        end
        if (fence_request) begin
          if (u_llc.txns.size() > 0) cover_fence_during_miss++;
          // valid in the next cycle, so lookups taken after that one must miss
          u_llc.tlm.note_fence_i(cycle + 1);
          u_llc.note_fence_i(cycle + 2);
          fences++;
        end
        kill_request = 0;
        redirect_request = 0;
        fence_request = 0;
        fetch_todo.delete();
        stream_left = 0;
        // a request offered in the kill cycle is dropped if it is taken
        if (random_on && ($urandom % 2)) begin
          icache_fetch_req_t q;
          q.addr = chunk_addr_t'(random_chunk(0) >> ChunkOffsetWidth);
          fetch_valid <= 1'b1;
          fetch_req   <= q;
        end else begin
          fetch_valid <= 1'b0;
        end
      end else if (!(fetch_valid && !fetch_ready)) begin
        if (fetch_todo.size() > 0) begin
          icache_fetch_req_t q;
          q.addr = chunk_addr_t'(fetch_todo.pop_front() >> ChunkOffsetWidth);
          fetch_valid <= 1'b1;
          fetch_req   <= q;
        end else begin
          fetch_valid <= 1'b0;
        end
      end

      // walk request, one walk at a time
      if (!(walk_valid && !walk_ready)) begin
        if (walk_todo.size() > 0 && walk_pending.size() == 0) begin
          icache_walk_req_t q;
          q.line = line_of(walk_todo.pop_front());
          q.walk_id = next_walk_id;
          next_walk_id = next_walk_id + 1;
          walk_valid <= 1'b1;
          walk_req   <= q;
        end else begin
          walk_valid <= 1'b0;
        end
      end

      // probe request, a new one only while the PB has room
      if (!(probe_valid && !probe_ready)) begin
        if (probe_todo.size() > 0 && !pb_full) begin
          paddr_t pa;
          pa = probe_todo.pop_front();
          probe_valid <= 1'b1;
          probe_req <= '{
              line: line_of(pa),
              block_id: probe_block_of.exists(pa) ? probe_block_of[pa] : fetch_id,
              fresh: !probe_stale.exists(pa)
          };
        end else begin
          probe_valid <= 1'b0;
        end
      end
    end
  end

  // TRACE
  bit trace = 0;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (fetch_valid && fetch_ready) $display("%0d fetch req %h", cycle, {fetch_req.addr, 5'd0});
      if (fetch_resp_valid) $display("%0d fetch resp err %0d", cycle, fetch_resp.error);
      if (fetch_kill) $display("%0d kill", cycle);
      if (redirect_valid) $display("%0d redirect cause %0d", cycle, redirect.cause);
      if (walk_valid && walk_ready)
        $display("%0d walk req %h id %0d", cycle, {walk_req.line, 6'd0}, walk_req.walk_id);
      if (walk_resp_valid)
        $display("%0d walk resp %0d id %0d", cycle, walk_resp.chunk, walk_resp.walk_id);
      if (probe_valid && probe_ready) $display("%0d probe %h", cycle, {probe_req.line, 6'd0});
      if (ar_valid && ar_ready) $display("%0d AR id %0d %h", cycle, ar.id, ar.addr);
      if (r_valid) $display("%0d R id %0d last %0d resp %b", cycle, r.id, r.last, r.resp);
      if (ac_valid && ac_ready) $display("%0d AC %b %h", cycle, ac.snoop, ac.addr);
      if (cr_valid && cr_ready) $display("%0d CR %b", cycle, cr.resp);
    end
  end

  // Sampled on clock edges only, because the reset edge races the flops it clears.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (fetch_ready === 1'b1 || walk_ready === 1'b1 || probe_ready === 1'b1)
        fail("a request port is ready in reset");
      if (fetch_resp_valid === 1'b1 || walk_resp_valid === 1'b1)
        fail("a response is valid in reset");
    end else if (status.pass_dirty) begin
      pass_dirty_seen = 1;
    end
  end

  // RANDOM STIMULUS
  // Fetch follows sequential runs of chunks with jumps, like a fetch unit. While a walk runs
  // the BPU predicts nothing, so fetch only drains what the FTQ holds.
  function automatic void random_stimulus();
    bit walking = walk_todo.size() > 0 || walk_valid || walk_pending.size() > 0;
    if (!walking) fetch_during_walk = 0;
    if (fetch_todo.size() < 2 && ($urandom % 1000) < fetch_permille &&
        fetch_during_walk < walk_fetch_budget) begin
      if (walking) fetch_during_walk++;
      if (stream_left == 0 || ($urandom % 1000) < jump_permille) begin
        stream_pa   = random_chunk(($urandom % 1000) < conflict_permille);
        stream_left = 1 + $urandom % 12;
      end
      fetch_todo.push_back(stream_pa);
      stream_pa = next_chunk(stream_pa);
      stream_left--;
    end
    if (($urandom % 1000) < kill_permille) kill_request = 1;
    if (($urandom % 1000) < redirect_permille) redirect_request = 1;
    if (($urandom % 1000) < fence_permille) fence_request = 1;
    if (walk_ready_seen && walk_todo.size() == 0 && walk_pending.size() == 0 &&
        ($urandom % 1000) < walk_permille)
      walk_todo.push_back(random_chunk(($urandom % 1000) < conflict_permille));
    if (probe_ready_seen && probe_todo.size() == 0 && ($urandom % 1000) < probe_permille)
      probe_todo.push_back(random_chunk(($urandom % 1000) < conflict_permille));
  endfunction

  initial begin
    for (int i = 0; i < 32; i++) hot.push_back(random_chunk(0));
    foreach (MainBase[i]) begin
      for (int s = 0; s < RegionBytes / LineBytes; s++)
      u_llc.snoop_pool.push_back(MainBase[i] + paddr_t'(s * LineBytes));
    end
    for (int t = 0; t < ConflictTags; t++) begin
      for (int s = 0; s < RegionBytes / LineBytes; s++)
      u_llc.snoop_pool.push_back(ConflictBase + paddr_t'(t * 'h4000 + s * LineBytes));
    end
  end

  // DIRECTED HELPERS
  task automatic tick(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic fetch_wait();
    int unsigned guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while ((fetch_todo.size() > 0 || fetch_valid || outstanding.size() > 0) &&
               guard < ResponseTimeout);
  endtask

  task automatic fetch_lines(paddr_t chunks[$]);
    foreach (chunks[i]) fetch_todo.push_back(chunks[i]);
    fetch_wait();
  endtask

  task automatic wait_idle();
    int unsigned guard = 0;
    release_probes = 1;
    do begin
      @(posedge clk);
      guard++;
    end while ((fetch_todo.size() > 0 || fetch_valid || outstanding.size() > 0 ||
                walk_todo.size() > 0 || walk_valid || walk_pending.size() > 0 ||
                probe_todo.size() > 0 || probe_valid || u_llc.txns.size() > 0 ||
                u_llc.ac_queue.size() > 0 || u_llc.cr_queue.size() > 0) && guard < 10000);
    if (guard >= 10000)
      fail($sformatf(
           "traffic did not drain: fetch %0d/%0d/%0d walk %0d/%0d/%0d probe %0d/%0d full %0d llc %0d",
           fetch_todo.size(),
           fetch_valid,
           outstanding.size(),
           walk_todo.size(),
           walk_valid,
           walk_pending.size(),
           probe_todo.size(),
           probe_valid,
           pb_full,
           u_llc.txns.size()
           ));
    tick(RetireSlack + 4);
    release_probes = 0;
  endtask

  task automatic wait_ar(paddr_t pa, cycle_t after);
    for (int guard = 0; guard < 1000; guard++) begin
      if (new_ar_since(line_of(pa), after)) return;
      @(posedge clk);
    end
    fail($sformatf("no AR for %h", pa));
  endtask

  task automatic expect_count(string what, int unsigned got, int unsigned expected);
    if (got != expected) fail($sformatf("%s: %0d, expected %0d", what, got, expected));
  endtask

  task automatic expect_some(string what, int unsigned got);
    if (got == 0) fail($sformatf("%s: none", what));
  endtask

  function automatic paddr_t main_line(int region, int set);
    return MainBase[region] + paddr_t'(set * LineBytes);
  endfunction

  function automatic line_data_t random_line();
    line_data_t d;
    for (int w = 0; w < LineWidth / 32; w++) d[w*32+:32] = $urandom;
    return d;
  endfunction

  // DIRECTED CASES
  // Both chunks of a cold line back to back make one AR, and later both hit.
  task automatic case_back_to_back();
    paddr_t      x = main_line(0, 5);
    int unsigned ars = u_llc.ar_count;
    int unsigned hits = hits_checked;
    fetch_lines('{x, x + 32});
    wait_idle();
    expect_count("ARs for both chunks of a cold line", u_llc.ar_count - ars, 1);
    fetch_lines('{x, x + 32, x + 32, x});
    expect_count("hit checks on a resident line", hits_checked - hits, 4);
    expect_count("ARs for a resident line", u_llc.ar_count - ars, 1);
  endtask

  // Two lines of one set, beat 0 of every burst first, both orders of the wrap.
  task automatic case_one_set();
    paddr_t      first = main_line(0, 9);
    paddr_t      second = main_line(1, 9);
    int unsigned hits;
    u_llc.order_mode = ORDER_BEAT0_FIRST;
    fetch_lines('{first, first + 32, second + 32, second});
    wait_idle();
    hits = hits_checked;
    fetch_lines('{first + 32, second, first, second + 32});
    expect_count("hit checks on two lines of one set", hits_checked - hits, 4);
    u_llc.order_mode = ORDER_INTERLEAVED;
  endtask

  // Another master writes a line at every point of its fill: before the AR, between the
  // beats and after. The next lookups must see the new data and miss.
  task automatic case_write_during_fill();
    u_llc.latency_mode   = LAT_FIXED;
    u_llc.fixed_latency  = 24;
    u_llc.fixed_beat_gap = 8;
    for (int d = 0; d < 34; d += 3) begin
      paddr_t x = main_line(0, 20 + d);
      cycle_t start = cycle;
      int unsigned misses = misses_checked;
      fetch_todo.push_back(x + ((d % 2 == 1) ? 32 : 0));
      wait_ar(x, start);
      tick(d);
      u_llc.write_bytes(x + paddr_t'(d % 64), random_line(), 64 - (d % 64));
      fetch_wait();
      wait_idle();
      fetch_lines('{x, x + 32});
      expect_some($sformatf("must-miss checks after a write %0d cycles into a fill", d),
                  misses_checked - misses);
    end
    u_llc.latency_mode   = LAT_RANDOM;
    u_llc.fixed_beat_gap = 1;
  endtask

  // Each snoop type against a resident line.
  task automatic case_snoop_types();
    paddr_t h = main_line(1, 40);
    logic [3:0] kinds[$] = '{
        AcsnoopReadOnce,
        AcsnoopReadShared,
        AcsnoopReadClean,
        AcsnoopReadNotSharedDirty,
        AcsnoopReadUnique,
        AcsnoopCleanShared,
        AcsnoopCleanInvalid,
        AcsnoopMakeInvalid,
        AcsnoopDvmComplete,
        AcsnoopDvmMessage,
        4'b0100,
        4'b1011
    };
    foreach (kinds[k]) begin
      ace_cr_t resp;
      fetch_lines('{h, h + 32});
      wait_idle();
      u_llc.snoop(h, kinds[k], resp);
      if (acsnoop_may_share(kinds[k])) begin
        if (resp.resp != 5'b01000)
          fail($sformatf(
               "ACSNOOP %b to a resident line: CRRESP %b, expected IsShared", kinds[k], resp.resp));
      end else if (resp.resp != 5'b00000) begin
        fail($sformatf("ACSNOOP %b: CRRESP %b, expected zero", kinds[k], resp.resp));
      end
      if (acsnoop_invalidating(kinds[k])) begin
        u_llc.snoop(h, AcsnoopReadShared, resp);
        if (resp.resp != 5'b00000)
          fail($sformatf(
               "ReadShared after ACSNOOP %b: CRRESP %b, expected zero", kinds[k], resp.resp));
      end
    end
  endtask

  // fence.i with a miss outstanding, and fence.i after a write that no snoop announced.
  task automatic case_fence();
    paddr_t      f = main_line(0, 70);
    paddr_t      u = main_line(1, 71);
    cycle_t      start = cycle;
    int unsigned misses = misses_checked;
    fetch_todo.push_back(f);
    wait_ar(f, start);
    tick(3);
    fence_request = 1;
    wait_idle();
    fetch_lines('{f});
    expect_some("must-miss checks after fence.i during a fill", misses_checked - misses);

    fetch_lines('{u, u + 32});
    wait_idle();
    u_llc.write_bytes_unsnooped(u, random_line(), 64);
    fetch_lines('{u});
    fence_request = 1;
    tick(4);
    misses = misses_checked;
    fetch_lines('{u, u + 32});
    expect_some("must-miss checks after fence.i", misses_checked - misses);
  endtask

  // A kill drops a miss; the line is fetched again while the first burst is in flight.
  task automatic case_kill();
    paddr_t k = main_line(0, 80);
    cycle_t start = cycle;
    fetch_todo.push_back(k);
    wait_ar(k, start);
    kill_request = 1;
    tick(3);
    fetch_lines('{k, k + 32});
    wait_idle();
    start = cycle;
    fetch_todo.push_back(k + 32);
    tick(1);
    kill_request = 1;
    tick(20);
    fetch_lines('{k + 32});
  endtask

  // Error responses: the fetch sees an access fault, the line is not installed.
  task automatic case_errors();
    llc_rerr_e kinds[3] = '{RERR_SLVERR, RERR_DECERR, RERR_PASS_DIRTY};
    foreach (kinds[k]) begin
      paddr_t      e = main_line(1, 90 + k);
      int unsigned errs = fetch_errors;
      int unsigned misses;
      u_llc.set_line_error(e, kinds[k]);
      u_llc.error_beats = 3;
      fetch_lines('{e + 32});
      expect_count($sformatf("error responses for error kind %0d on both beats", kinds[k]),
                   fetch_errors - errs, 1);
      wait_idle();
      u_llc.set_line_error(e, RERR_NONE);
      u_llc.error_beats = 0;
      misses = misses_checked;
      fetch_lines('{e, e + 32});
      expect_some($sformatf("must-miss checks after error kind %0d", kinds[k]),
                  misses_checked - misses);
      if (kinds[k] == RERR_PASS_DIRTY && !pass_dirty_seen)
        fail("PassDirty did not raise the status output");
    end
  endtask

  // A walk, and fetches that join its fill between the beats.
  task automatic case_walk();
    paddr_t w = main_line(0, 100);
    cycle_t start = cycle;
    if (!walk_ready_seen) begin
      $display("sav_icache_tb: walk port never ready, walk cases not run");
      return;
    end
    u_llc.latency_mode   = LAT_FIXED;
    u_llc.fixed_latency  = 30;
    u_llc.fixed_beat_gap = 10;
    walk_todo.push_back(w);
    wait_ar(w, start);
    tick(22);
    fetch_lines('{w + 32, w});
    wait_idle();
    walk_todo.push_back(w);
    wait_idle();

    // a fetch miss joined by a second fetch between the beats
    start = cycle;
    fetch_todo.push_back(w + 64);
    wait_ar(w + 64, start);
    tick(22);
    fetch_lines('{w + 96});
    wait_idle();
    u_llc.latency_mode   = LAT_RANDOM;
    u_llc.fixed_beat_gap = 1;
  endtask

  // A walk and a fetch of one cold line in the same cycle, and a probe followed by fetches
  // of its line. Each line gets one AR.
  task automatic case_same_line();
    paddr_t      w = main_line(1, 104);
    paddr_t      p = main_line(1, 105);
    int unsigned ars = u_llc.ar_count;
    if (walk_ready_seen) begin
      walk_todo.push_back(w);
      fetch_todo.push_back(w + 32);
      wait_idle();
      expect_count("ARs for a walk and a fetch of one line", u_llc.ar_count - ars, 1);
    end
    if (probe_ready_seen) begin
      ars = u_llc.ar_count;
      probe_todo.push_back(p);
      tick(2);
      fetch_lines('{p, p + 32});
      wait_idle();
      expect_count("ARs for a probe and fetches of one line", u_llc.ar_count - ars, 1);
    end
  endtask

  // Snoops offered every cycle to lines that are not held, while fetch streams over
  // resident lines.
  task automatic case_flood();
    paddr_t      lines    [$];
    int unsigned answered;
    cycle_t      start;
    for (int s = 0; s < 16; s++) lines.push_back(main_line(0, 110 + s));
    foreach (lines[i]) fetch_lines('{lines[i], lines[i] + 32});
    wait_idle();
    u_llc.snoop_pool.delete();
    for (int t = 0; t < 64; t++) u_llc.snoop_pool.push_back(48'h0000_a000_0000 + t * LineBytes);
    u_llc.snoop_bias_permille = 0;
    u_llc.snoop_permille = 1000;
    answered = fetch_answered;
    start = cycle;
    for (int rep = 0; rep < 40; rep++) begin
      foreach (lines[i]) begin
        fetch_todo.push_back(lines[i]);
        fetch_todo.push_back(lines[i] + 32);
      end
      fetch_wait();
    end
    u_llc.snoop_permille = 0;
    $display("sav_icache_tb: snoop flood: %0d chunks in %0d cycles, %0d snoops",
             fetch_answered - answered, cycle - start, ac_handshakes);
    if ((fetch_answered - answered) * 4 < (cycle - start))
      fail("fewer than one chunk every 4 cycles under a snoop flood");
    wait_idle();
  endtask

  // Probes presented back to back while demand misses take the MSHR port and a snoop takes
  // the tag port every 4 cycles. Held probes wait for ready, and every probe taken brings
  // its line exactly once.
  task automatic case_probe_backpressure();
    paddr_t      probe_lines                 [$];
    paddr_t      fetch_lines_cold            [$];
    int unsigned held = probes_held;
    int unsigned sent = probes_sent;
    int unsigned pulses = demand_miss_pulses;
    int unsigned taken;
    if (!probe_ready_seen) return;
    for (int i = 0; i < PbLines - 1; i++)
      probe_lines.push_back(PrefetchBase + paddr_t'(i * LineBytes));
    for (int i = 0; i < 12; i++)
      fetch_lines_cold.push_back(PrefetchBase + paddr_t'((32 + i) * LineBytes));
    u_llc.snoop_pool.delete();
    for (int t = 0; t < 64; t++) u_llc.snoop_pool.push_back(48'h0000_a000_0000 + t * LineBytes);
    u_llc.snoop_bias_permille = 0;
    u_llc.snoop_permille = 1000;
    u_llc.latency_mode = LAT_FIXED;
    u_llc.fixed_latency = 30;
    foreach (probe_lines[i]) probe_todo.push_back(probe_lines[i]);
    foreach (fetch_lines_cold[i]) begin
      fetch_todo.push_back(fetch_lines_cold[i]);
      fetch_todo.push_back(fetch_lines_cold[i] + 32);
    end
    fetch_wait();
    for (int guard = 0; guard < 400 && (probe_todo.size() > 0 || probe_valid); guard++) tick(1);
    u_llc.snoop_permille = 0;
    tick(RetireSlack + 40);
    taken = probes_sent - sent;
    expect_count("probes taken under back-pressure", taken, probe_lines.size());
    foreach (probe_lines[i]) begin
      if (!ar_per_line.exists(line_of(probe_lines[i])) || ar_per_line[line_of(probe_lines[i])] != 1)
        fail($sformatf(
             "probe of %h taken but its line was read %0d times",
             probe_lines[i],
             ar_per_line.exists(
                 line_of(probe_lines[i])
             ) ? ar_per_line[line_of(
                 probe_lines[i]
             )] : 0
             ));
    end
    expect_some("cycles a probe was held by ready", probes_held - held);
    expect_count("demand-miss pulses for cold fetched lines", demand_miss_pulses - pulses,
                 fetch_lines_cold.size());
    // Fetch reads the prefetched lines from the PB, so no demand miss and no new read.
    pulses = demand_miss_pulses;
    foreach (probe_lines[i]) fetch_lines('{probe_lines[i], probe_lines[i] + 32});
    expect_count("demand-miss pulses for prefetched lines", demand_miss_pulses - pulses, 0);
    foreach (probe_lines[i])
      expect_count("reads of a prefetched line", ar_per_line[line_of(probe_lines[i])], 1);
    u_llc.latency_mode = LAT_RANDOM;
    wait_idle();
  endtask

  // Probes of cold lines with fetch idle, more than the PB holds. The capacity flag counts
  // unread lines in the PB only, so it is low while the misses are in flight and high once
  // every slot holds one. Lines that find the PB full of unread lines go to the array, so
  // fetch then reads every line without a new read: PbLines of them from the PB. Every line
  // counts once as a PB hit, those in the array on their first fetch hit.
  task automatic case_pb_capacity();
    paddr_t      lines                          [$];
    int unsigned sent = probes_sent;
    int unsigned beats = u_llc.beat_count;
    int unsigned pb_hits_before = event_pb_hits;
    int unsigned pulses;
    int unsigned taken;
    bit          full_in_flight = 0;
    if (!probe_ready_seen) return;
    for (int i = 0; i < PbLines + 4; i++)
      lines.push_back(PrefetchBase + paddr_t'((64 + i) * LineBytes));
    u_llc.latency_mode  = LAT_FIXED;
    u_llc.fixed_latency = 48;
    foreach (lines[i]) probe_todo.push_back(lines[i]);
    for (int c = 0; c < 40; c++) begin
      tick(1);
      if (pb_full && u_llc.beat_count == beats) full_in_flight = 1;
    end
    if (full_in_flight) fail("PB capacity flag raised by misses still in flight");
    for (int guard = 0; guard < 2000 && !(pb_full || probe_todo.size() == 0); guard++) tick(1);
    probe_todo.delete();
    for (int guard = 0; guard < 2000 && probe_valid; guard++) tick(1);
    tick(RetireSlack + 60);
    taken = probes_sent - sent;
    if (taken < PbLines) fail($sformatf("%0d probes taken, PB of %0d lines", taken, PbLines));
    if (!pb_full) fail("PB capacity flag low with every PB slot holding an unread line");
    pulses = demand_miss_pulses;
    for (int i = 0; i < taken; i++) fetch_lines('{lines[i], lines[i] + 32});
    expect_count("PB hits on prefetched lines", event_pb_hits - pb_hits_before, taken);
    expect_count("demand-miss pulses for prefetched lines", demand_miss_pulses - pulses, 0);
    for (int i = 0; i < taken; i++)
      expect_count("reads of a prefetched line", ar_per_line[line_of(lines[i])], 1);
    wait_idle();
    if (pb_full) fail("PB capacity flag high after fetch read the prefetched lines");
    u_llc.latency_mode = LAT_RANDOM;
  endtask

  // Fetch reads a line from a PB full of unread prefetches while a walk miss retires toward
  // the PB and snoops take the tag port. The walk line may take only a slot that fetch has
  // read and that has moved on, so a probe of the fetched line hits and reads nothing.
  task automatic case_promote_race();
    int unsigned next_line = 128;
    int unsigned pb_hits_before = event_pb_hits;
    int unsigned fetched = 0;
    paddr_t      unread                         [$];
    if (!probe_ready_seen || !walk_ready_seen) return;
    u_llc.latency_mode  = LAT_FIXED;
    u_llc.fixed_latency = 30;
    u_llc.snoop_pool.delete();
    for (int t = 0; t < 64; t++) u_llc.snoop_pool.push_back(48'h0000_a000_0000 + t * LineBytes);
    u_llc.snoop_bias_permille = 0;
    u_llc.snoop_permille = 1000;
    for (int delay = 20; delay <= 36; delay++) begin
      paddr_t victim;
      paddr_t walk_line;
      cycle_t start;

      // refill the PB with unread prefetches
      for (int guard = 0; guard < 4 * PbLines && !pb_full; guard++) begin
        paddr_t fresh = PrefetchBase + paddr_t'(next_line * LineBytes);
        next_line++;
        probe_todo.push_back(fresh);
        unread.push_back(fresh);
        tick(u_llc.fixed_latency + RetireSlack);
      end
      if (!pb_full) begin
        fail("PB not full of unread prefetches before a promotion race");
        break;
      end
      while (unread.size() > PbLines) void'(unread.pop_front());

      // walk miss, and a fetch hit on the oldest unread line around its last beat
      victim = unread.pop_front();
      walk_line = PrefetchBase + paddr_t'(next_line * LineBytes);
      next_line++;
      start = cycle;
      walk_todo.push_back(walk_line);
      wait_ar(walk_line, start);
      tick(delay);
      fetch_lines('{victim});
      fetched++;
      for (int guard = 0; guard < 1000; guard++) begin
        if (walk_todo.size() == 0 && walk_pending.size() == 0) break;
        tick(1);
      end
      tick(RetireSlack);

      // the fetched line must hit
      probe_todo.push_back(victim);
      for (int guard = 0; guard < 1000; guard++) begin
        if (probe_todo.size() == 0 && !probe_valid) break;
        tick(1);
      end
      tick(u_llc.fixed_latency + RetireSlack);
      if (!ar_per_line.exists(line_of(victim)) || ar_per_line[line_of(victim)] != 1)
        fail($sformatf(
             "line %h read from the PB at walk delay %0d was read again by a probe", victim, delay
             ));
    end
    u_llc.snoop_permille = 0;
    expect_count("PB hits on prefetched lines in promotion races", event_pb_hits - pb_hits_before,
                 fetched);
    u_llc.latency_mode = LAT_RANDOM;
    wait_idle();
  endtask


  // REVIEW GAP CASES
  // Expected outcomes follow the specification's probe, retry queue and MSHR turnaround rules.
  localparam paddr_t GapBase = 48'h0000_8040_0000;
  int unsigned gap_next = 0;

  function automatic paddr_t gap_line();
    gap_next++;
    return GapBase + paddr_t'((gap_next - 1) * LineBytes);
  endfunction

  function automatic int unsigned reads_of(paddr_t pa);
    return ar_per_line.exists(line_of(pa)) ? ar_per_line[line_of(pa)] : 0;
  endfunction

  // A redirect clears the unread marks, so the PB takes new prefetches.
  task automatic gap_start();
    wait_idle();
    redirect_request = 1;
    tick(4);
  endtask

  // With every MSHR free, MshrCount + 1 probes back to back: the last one is taken while an
  // MSHR still looks free and finds none in its second stage, so it joins the retry queue.
  task automatic fill_and_retry(output paddr_t waiting);
    bit queued = 0;
    for (int i = 0; i < MshrCount; i++) probe_todo.push_back(gap_line());
    waiting = gap_line();
    probe_todo.push_back(waiting);
    for (int guard = 0; guard < 4 * MshrCount + 20 && !queued; guard++) begin
      tick(1);
      queued = u_icache.u_lookup.retry_valid_q[0];
    end
    if (!queued) fail("retry queue not reached with every MSHR taken");
  endtask

  // A retried probe ends as a hit when fetch has read its line meanwhile, a redirect drops
  // it and counts one, and a resteer and an invalidating snoop of its line leave it waiting.
  task automatic case_retry_scope();
    ace_cr_t resp;
    u_llc.latency_mode   = LAT_FIXED;
    u_llc.fixed_latency  = 120;
    u_llc.fixed_beat_gap = 1;
    for (int ending = 0; ending < 3; ending++) begin
      paddr_t      waiting;
      int unsigned drops;
      gap_start();
      drops = prefetch_drops;
      fill_and_retry(waiting);
      case (ending)
        0: fetch_todo.push_back(waiting);
        1: redirect_request = 1;
        default: begin
          kill_request = 1;
          u_llc.snoop(waiting, AcsnoopMakeInvalid, resp);
        end
      endcase
      wait_idle();
      expect_count($sformatf("retry ending %0d: reads of the waiting line", ending), reads_of(
                   waiting), (ending == 1) ? 0 : 1);
      expect_count($sformatf("retry ending %0d: prefetches dropped", ending),
                   prefetch_drops - drops, (ending == 1) ? 1 : 0);
    end
    u_llc.latency_mode = LAT_RANDOM;
  endtask

  // A probe taken in the cycle of a redirect or fence.i is kept: its line is read and
  // nothing is dropped.
  task automatic case_redirect_probe();
    for (int fence = 0; fence < 2; fence++) begin
      paddr_t      x = gap_line();
      int unsigned drops;
      int unsigned taken;
      gap_start();
      drops = prefetch_drops;
      taken = probes_in_redirect;
      probe_todo.push_back(x);
      if (fence != 0) fence_request = 1;
      else redirect_request = 1;
      wait_idle();
      expect_count($sformatf("probes taken in the redirect cycle (fence %0d)", fence),
                   probes_in_redirect - taken, 1);
      expect_count($sformatf("reads of a probe taken in the redirect cycle (fence %0d)", fence),
                   reads_of(x), 1);
      expect_count($sformatf("prefetches dropped in the redirect cycle (fence %0d)", fence),
                   prefetch_drops - drops, 0);
    end
  endtask

  // MSHR turnaround: with the LLC at 48 cycles and nothing else running, a probe waiting for
  // an MSHR has its AR handshake L + 5 cycles after the AR handshake of the read whose MSHR
  // it takes, with the same ARID.
  task automatic case_turnaround();
    localparam int unsigned Latency = 48;
    paddr_t lines[$];
    u_llc.latency_mode   = LAT_FIXED;
    u_llc.fixed_latency  = Latency;
    u_llc.fixed_beat_gap = 1;
    gap_start();
    for (int i = 0; i < MshrCount + 2; i++) lines.push_back(gap_line());
    foreach (lines[i]) probe_todo.push_back(lines[i]);
    wait_idle();
    for (int k = 0; k < 2; k++) begin
      paddr_t first = lines[k];
      paddr_t later = lines[MshrCount+k];
      if (reads_of(first) != 1 || reads_of(later) != 1) begin
        fail($sformatf(
             "turnaround %0d: lines read %0d and %0d times", k, reads_of(first), reads_of(later)));
        continue;
      end
      expect_count($sformatf("turnaround %0d: ARID of the waiting probe's read", k),
                   ar_id_of[line_of(later)], ar_id_of[line_of(first)]);
      expect_count($sformatf("turnaround %0d: cycles between the AR handshakes", k),
                   ar_taken_at[line_of(later)] - ar_taken_at[line_of(first)], Latency + 5);
    end
    u_llc.latency_mode = LAT_RANDOM;
  endtask

  // A probe of a line whose MSHR got an error response ends at that MSHR: no new read and
  // nothing dropped.
  task automatic case_probe_errored();
    paddr_t      x = gap_line();
    int unsigned drops;
    ace_id_t     id;
    bit          beat_seen = 0;
    cycle_t      last_seen = 0;
    int unsigned sent;
    u_llc.latency_mode = LAT_FIXED;
    u_llc.fixed_latency = 48;
    u_llc.fixed_beat_gap = 20;
    u_llc.error_beats = 1;
    u_llc.set_line_error(x, RERR_SLVERR);
    gap_start();
    drops = prefetch_drops;
    probe_todo.push_back(x);
    wait_ar(x, cycle);
    tick(1);
    id   = ar_id_of[line_of(x)];
    sent = probes_sent;
    for (int guard = 0; guard < 200 && !beat_seen; guard++) begin
      tick(1);
      beat_seen = r_valid && (r.id == id) && !r.last;
    end
    if (!beat_seen) fail("no first beat for the errored line");
    probe_todo.push_back(x);
    for (int guard = 0; guard < 200 && last_seen == 0; guard++) begin
      tick(1);
      if (r_valid && (r.id == id) && r.last) last_seen = cycle;
      if (r_valid && (r.id == id) && r.last && probes_sent == sent)
        fail("second probe of the errored line not taken before its last beat");
    end
    wait_idle();
    expect_count("reads of a line probed while its MSHR held an error", reads_of(x), 1);
    expect_count("prefetches dropped for a probe of an errored MSHR", prefetch_drops - drops, 0);
    u_llc.set_line_error(x, RERR_NONE);
    u_llc.error_beats = 0;
    u_llc.fixed_beat_gap = 1;
    u_llc.latency_mode = LAT_RANDOM;
  endtask

  // A probe of a line whose prefetch MSHR an invalidating snoop has poisoned waits for the
  // MSHR to retire and then reads the line again, so fetch finds the new data in the PB.
  task automatic case_probe_poisoned();
    paddr_t      x = gap_line();
    int unsigned drops;
    int unsigned pulses;
    ace_id_t     id;
    cycle_t      first_last = 0;
    int unsigned sent;
    u_llc.latency_mode   = LAT_FIXED;
    u_llc.fixed_latency  = 48;
    u_llc.fixed_beat_gap = 20;
    gap_start();
    drops = prefetch_drops;
    probe_todo.push_back(x);
    wait_ar(x, cycle);
    tick(1);
    id   = ar_id_of[line_of(x)];
    sent = probes_sent;
    tick(3);
    u_llc.write_bytes(x, random_line(), 64);
    probe_todo.push_back(x);
    for (int guard = 0; guard < 200 && first_last == 0; guard++) begin
      tick(1);
      if (r_valid && (r.id == id) && r.last) begin
        first_last = cycle;
        if (probes_sent == sent)
          fail("second probe not taken while the poisoned MSHR was in flight");
      end
    end
    if (first_last == 0) fail("no last beat for the poisoned read");
    wait_idle();
    expect_count("reads of a line probed while its MSHR was poisoned", reads_of(x), 2);
    if (reads_of(x) == 2 && ar_taken_at[line_of(x)] <= first_last + 1)
      fail("second read of the poisoned line before the first RACK");
    expect_count("prefetches dropped for a probe of a poisoned MSHR", prefetch_drops - drops, 0);
    pulses = demand_miss_pulses;
    fetch_lines('{x, x + 32});
    expect_count("demand misses on the line the probe read again", demand_miss_pulses - pulses, 0);
    u_llc.fixed_beat_gap = 1;
    u_llc.latency_mode   = LAT_RANDOM;
  endtask


  // Both retry entries filled: two probes of lines in poisoned MSHRs are taken back to back,
  // a fetch tag read keeps the first from retrying while the second joins, and a cold fetch
  // takes the last free MSHR, so both wait in order. They then leave in order and read their
  // lines again after the poisoned reads, or a redirect drops both and counts two.
  task automatic case_retry_full();
    ace_cr_t resp;
    for (int ending = 0; ending < 2; ending++) begin
      paddr_t            x = gap_line();
      paddr_t            y = gap_line();
      paddr_t            cold = gap_line();
      paddr_t            resident = gap_line();
      paddr_t            filler;
      line_addr_t        x_line = line_of(x);
      line_addr_t        y_line = line_of(y);
      line_addr_t  [1:0] held;
      int unsigned       drops;
      int unsigned       expected_reads;
      cycle_t            first_ar;
      bit                full = 0;
      gap_start();
      fetch_lines('{resident, gap_line()});
      u_llc.latency_mode = LAT_FIXED;
      u_llc.fixed_latency = 150;
      u_llc.fixed_beat_gap = 20;
      drops = prefetch_drops;
      first_ar = cycle;
      probe_todo.push_back(x);
      probe_todo.push_back(y);
      wait_ar(y, first_ar);
      u_llc.snoop(x, AcsnoopMakeInvalid, resp);
      u_llc.snoop(y, AcsnoopMakeInvalid, resp);
      for (int i = 0; i < MshrCount - 3; i++) begin
        filler = gap_line();
        probe_todo.push_back(filler);
      end
      if (MshrCount > 3) wait_ar(filler, first_ar);
      tick(2);
      probe_todo.push_back(x);
      probe_todo.push_back(y);
      // The fetch requests wait a cycle in the request register before their lookups.
      tick(2 - RequestStage);
      fetch_todo.push_back(cold);
      fetch_todo.push_back(resident);
      for (int c = 0; c < 8; c++) begin
        tick(1);
        if (u_icache.u_lookup.retry_valid_q == 2'b11) full = 1;
      end
      if (!full) fail($sformatf("retry ending %0d: both retry entries never held", ending));
      held = u_icache.u_lookup.retry_line_q;
      if (u_icache.u_lookup.retry_valid_q != 2'b11 || held[0] != x_line || held[1] != y_line)
        fail($sformatf("retry ending %0d: the queue does not hold both probes in order", ending));
      if (ending == 1) redirect_request = 1;
      expected_reads = (ending == 1) ? 1 : 2;
      wait_idle();
      expect_count("full retry: reads of the first line", reads_of(x), expected_reads);
      expect_count("full retry: reads of the second line", reads_of(y), expected_reads);
      if (ending == 0 && ar_taken_at[x_line] >= ar_taken_at[y_line])
        fail("full retry queue: the second entry left before the first");
      expect_count("full retry: prefetches dropped", prefetch_drops - drops, 2 * ending);
    end
    u_llc.fixed_beat_gap = 1;
    u_llc.latency_mode   = LAT_RANDOM;
  endtask

  // REVIEW FAULT CASES
  // Prefetch MSHRs in flight at a redirect retire as lines that no longer hold the PB-full
  // flag. The flag stays low from the second cycle after the redirect until PbLines lines of
  // the new path are in the PB, the new lines take the slots of the old ones, and fetch then
  // reads every new line without a read. Lines that found no PB room count as PB hits once.
  task automatic case_old_path();
    paddr_t      old_lines      [$];
    paddr_t      new_lines      [$];
    cycle_t      redirect_at;
    cycle_t      resumed_at = 0;
    int unsigned sent;
    int unsigned pb_hits_before;
    int unsigned pulses;
    bit          early_full = 0;
    if (!probe_ready_seen) return;
    u_llc.latency_mode   = LAT_FIXED;
    u_llc.fixed_latency  = 100;
    u_llc.fixed_beat_gap = 1;
    gap_start();
    for (int i = 0; i < MshrCount; i++) old_lines.push_back(gap_line());
    for (int i = 0; i < PbLines + 4; i++) new_lines.push_back(gap_line());
    foreach (old_lines[i]) probe_todo.push_back(old_lines[i]);
    wait_ar(old_lines[$], cycle);
    redirect_request = 1;
    tick(1);
    redirect_at = cycle;
    sent = probes_sent;
    foreach (new_lines[i]) probe_todo.push_back(new_lines[i]);
    tick(2);
    for (int guard = 0; guard < 3000 && (probe_todo.size() > 0 || probe_valid); guard++) begin
      int unsigned new_done = 0;
      foreach (new_lines[i]) begin
        line_addr_t line = line_of(new_lines[i]);
        if (last_burst.exists(line) && last_burst[line].ar > redirect_at) new_done++;
      end
      if (pb_full && new_done < PbLines) early_full = 1;
      if (resumed_at == 0 && probes_sent != sent) resumed_at = cycle;
      tick(1);
    end
    if (early_full) fail("PB-full flag high after a redirect before the new path filled the PB");
    expect_count("probes of the new path taken", probes_sent - sent, new_lines.size());
    $display("sav_icache_tb: old path: first new probe %0d cycles after the redirect",
             resumed_at - redirect_at);
    wait_idle();
    // the first PbLines new lines wait unread in the PB, and no old line is left there
    for (int slot = 0; slot < PbLines; slot++) begin
      bit found = 0;
      for (int i = 0; i < PbLines; i++)
      if (u_icache.u_pb.line_q[slot] == line_of(new_lines[i])) found = 1;
      if (!u_icache.u_pb.valid_q[slot] || !u_icache.u_pb.unread_q[slot] || !found)
        fail($sformatf("PB slot %0d does not hold an unread line of the new path", slot));
    end
    if (!pb_full) fail("PB-full flag low with the PB full of unread new-path lines");
    pb_hits_before = event_pb_hits;
    pulses = demand_miss_pulses;
    foreach (new_lines[i]) fetch_lines('{new_lines[i], new_lines[i] + 32});
    expect_count("demand misses on new-path lines", demand_miss_pulses - pulses, 0);
    foreach (new_lines[i]) expect_count("reads of a new-path line", reads_of(new_lines[i]), 1);
    expect_count("PB hits on new-path lines, with those installed for lack of room",
                 event_pb_hits - pb_hits_before, new_lines.size());
    foreach (old_lines[i]) fetch_lines('{old_lines[i]});
    foreach (old_lines[i]) expect_count("reads of an old-path line", reads_of(old_lines[i]), 2);
    u_llc.latency_mode = LAT_RANDOM;
    wait_idle();
  endtask

  // A loop over both chunks of two resident lines reads the tags in every cycle, because the
  // line memo follows two cycles behind. Probes of the exit path offered meanwhile, fewer than
  // the MSHRs and with no snoop, are each taken by their ninth cycle of being offered, while
  // the loop goes on.
  localparam int unsigned ProbeOfferBound = 9;

  task automatic case_loop_probes();
    paddr_t      a = gap_line();
    paddr_t      b = gap_line();
    paddr_t      exits          [$];
    int unsigned sent;
    int unsigned held;
    int unsigned fetched;
    cycle_t      start;
    if (!probe_ready_seen) return;
    gap_start();
    fetch_lines('{a, a + 32, b, b + 32});
    for (int i = 0; i < ((MshrCount > 6) ? 6 : MshrCount - 1); i++) exits.push_back(gap_line());
    for (int rep = 0; rep < 150; rep++) begin
      fetch_todo.push_back(a);
      fetch_todo.push_back(a + 32);
      fetch_todo.push_back(b);
      fetch_todo.push_back(b + 32);
    end
    tick(16);
    sent = probes_sent;
    held = probes_held;
    fetched = fetch_accepted;
    start = cycle;
    probe_offered_max = 0;
    foreach (exits[i]) probe_todo.push_back(exits[i]);
    for (int guard = 0; guard < 2000 && fetch_todo.size() > 0; guard++) begin
      if (probe_todo.size() == 0 && !probe_valid) break;
      tick(1);
    end
    if (fetch_todo.size() == 0) fail("the loop ended before the exit probes were taken");
    expect_count("exit probes taken while the loop ran", probes_sent - sent, exits.size());
    expect_some("cycles an exit probe waited behind the loop", probes_held - held);
    if (probe_offered_max > ProbeOfferBound)
      fail($sformatf("an exit probe was offered for %0d cycles", probe_offered_max));
    $display("sav_icache_tb: loop: %0d exit probes in %0d cycles, longest offer %0d, %0d fetches",
             exits.size(), cycle - start, probe_offered_max, fetch_accepted - fetched);
    fetch_wait();
    wait_idle();
    foreach (exits[i]) expect_count("reads of an exit line", reads_of(exits[i]), 1);
  endtask

  // LINES THAT FETCH WILL NOT READ
  // A prefetched line is unread only while fetch has not left the block that listed it. The
  // fetch pointer moves one block per cycle here, with no redirect, resteer or fetch read, so
  // the read pointer follows it one cycle later.
  localparam int unsigned PointerSpan = 2 * FtqDepth;

  function automatic block_id_t block_ahead(int unsigned distance);
    return block_id_t'((int'(fetch_id) + distance) % PointerSpan);
  endfunction

  task automatic fetch_leave(int unsigned blocks);
    repeat (blocks) begin
      fetch_id <= block_ahead(1);
      tick(1);
    end
  endtask

  // Probes of the given lines, listed by one block, all taken and looked up.
  task automatic probe_block_lines(paddr_t lines[$], block_id_t block, bit stale);
    int unsigned sent = probes_sent;
    foreach (lines[i]) begin
      probe_block_of[lines[i]] = block;
      if (stale) probe_stale[lines[i]] = 1;
      probe_todo.push_back(lines[i]);
    end
    for (int guard = 0; guard < 3000 && probes_sent - sent < lines.size(); guard++) tick(1);
    expect_count("probes taken", probes_sent - sent, lines.size());
  endtask

  task automatic wait_lines_in();
    for (int guard = 0; guard < 3000 && u_llc.txns.size() > 0; guard++) tick(1);
    tick(RetireSlack);
  endtask

  function automatic int unsigned pb_unread_lines();
    int unsigned count = 0;
    for (int slot = 0; slot < PbLines; slot++)
    if (u_icache.u_pb.valid_q[slot] && u_icache.u_pb.unread_q[slot]) count++;
    return count;
  endfunction

  task automatic case_left_block();
    paddr_t      flight       [$];
    paddr_t      resident     [$];
    paddr_t      stale        [$];
    int unsigned kills_before;
    int unsigned flag_delay;
    gap_start();
    if (!probe_ready_seen) fail("probe port never ready");
    kills_before = kills;
    u_llc.latency_mode = LAT_FIXED;
    u_llc.fixed_latency = 100;
    u_llc.fixed_beat_gap = 1;
    for (int i = 0; i < PbLines; i++) flight.push_back(gap_line());
    for (int i = 0; i < PbLines; i++) resident.push_back(gap_line());
    for (int i = 0; i < PbLines; i++) stale.push_back(gap_line());

    // Fetch leaves the block while its lines are in flight, so they enter the PB unmarked.
    fetch_id <= block_ahead(3);
    tick(1);
    probe_block_lines(flight, block_ahead(1), 0);
    fetch_leave(2);
    wait_lines_in();
    expect_count("unread PB lines of a block that fetch left in flight", pb_unread_lines(), 0);
    if (pb_full) fail("PB-full flag high with lines of a block that fetch has left");

    // Lines of a block ahead of fetch take the PB and hold it, and they leave every mark
    // within two cycles of fetch leaving their block, also across the wrap of the block IDs.
    probe_block_lines(resident, block_ahead(2), 0);
    wait_lines_in();
    expect_count("unread PB lines of a block ahead of fetch", pb_unread_lines(), PbLines);
    if (!pb_full) fail("PB-full flag low with every slot unread for a block ahead of fetch");
    fetch_leave(2);
    if (!pb_full) fail("PB-full flag low while fetch is still in the listing block");
    flag_delay = 0;
    fetch_leave(1);
    while (pb_full && flag_delay < 8) begin
      tick(1);
      flag_delay++;
    end
    if (pb_full) fail("PB-full flag high after fetch left the listing block");
    expect_count("unread PB lines after fetch left their block", pb_unread_lines(), 0);
    $display("sav_icache_tb: left block: PB-full flag low %0d cycles after fetch left", flag_delay);
    fetch_leave(PointerSpan + 3);
    expect_count("unread PB lines after the block IDs wrapped", pb_unread_lines(), 0);

    // A probe of a block ahead of fetch that finds a line unmarked marks it again, with no
    // read, and the PB is full once more.
    probe_block_lines(resident, block_ahead(1), 0);
    tick(4);
    foreach (resident[i]) expect_count("reads of a renewed line", reads_of(resident[i]), 1);
    expect_count("renewed PB lines", pb_unread_lines(), PbLines);
    if (!pb_full) fail("PB-full flag low with every slot renewed for a block ahead of fetch");
    fetch_leave(2);
    tick(3);
    if (pb_full) fail("PB-full flag high after fetch left the renewing block");

    // A probe that the prefetch engine offers as stale brings its line in unmarked.
    probe_block_lines(stale, block_ahead(1), 1);
    wait_lines_in();
    expect_count("unread PB lines from stale probes", pb_unread_lines(), 0);
    expect_count("redirects and resteers", kills - kills_before, 0);
    u_llc.latency_mode = LAT_RANDOM;
    fetch_lines(resident);
    wait_idle();
  endtask

  task automatic run_review();
    case_old_path();
    case_loop_probes();
  endtask

  task automatic run_gaps();
    case_retry_scope();
    case_redirect_probe();
    case_turnaround();
    case_probe_errored();
    case_retry_full();
  endtask

  task automatic run_directed();
    case_back_to_back();
    case_one_set();
    case_write_during_fill();
    case_snoop_types();
    case_fence();
    case_kill();
    case_errors();
    case_walk();
    case_same_line();
    case_flood();
    case_probe_backpressure();
    case_pb_capacity();
    case_promote_race();
  endtask

  // RESET
  // Reset is asserted and released between clock edges, and a fetch is offered in the first
  // cycle after the release.
  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    kill_outstanding();
    walk_pending.delete();
    absent_shared.delete();
    walk_todo.delete();
    probe_todo.delete();
    fetch_todo.delete();
    stream_left = 0;
    u_llc.tlm.note_fence_i(cycle);
    repeat (2 + $urandom % 4) @(negedge clk);
    rst_n = 1'b1;
    fetch_valid = 1'b1;
    fetch_req = '{addr: chunk_addr_t'(random_chunk(0) >> ChunkOffsetWidth)};
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("walk_fetch_budget=%d", walk_fetch_budget));
    case (test_name)
      "beat0": begin
        u_llc.order_mode = ORDER_BEAT0_FIRST;
        u_llc.snoop_permille = 20;
        u_llc.write_permille = 5;
      end
      "fixed48": begin
        u_llc.latency_mode = LAT_FIXED;
        u_llc.order_mode = ORDER_IN_ORDER;
        kill_permille = 1;
        redirect_permille = 1;
        fence_permille = 0;
      end
      "errors": begin
        u_llc.error_permille = 100;
        u_llc.snoop_permille = 20;
        u_llc.write_permille = 10;
        conflict_permille = 300;
      end
      "reset": begin
        u_llc.snoop_permille = 30;
        u_llc.write_permille = 10;
        u_llc.error_permille = 10;
      end
      "stress": begin
        u_llc.snoop_permille = 200;
        u_llc.write_permille = 50;
        u_llc.error_permille = 20;
        u_llc.ar_ready_permille = 300;
        u_llc.cr_ready_permille = 400;
        u_llc.min_latency = 1;
        u_llc.max_latency = 6;
        u_llc.beat_gap_max = 3;
        kill_permille = 15;
        redirect_permille = 5;
        fence_permille = 8;
        walk_permille = 60;
        probe_permille = 200;
        unsnooped_permille = 5;
        hot_permille = 950;
      end
      "random": begin
        u_llc.snoop_permille = 30;
        u_llc.write_permille = 10;
        u_llc.error_permille = 5;
        u_llc.ar_ready_permille = 700;
        u_llc.cr_ready_permille = 800;
        u_llc.beat_gap_max = 12;
        unsnooped_permille = 1;
        conflict_permille = 200;
      end
      default: ;
    endcase

    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    tick(4);

    if (test_name == "directed") begin
      run_directed();
    end else if (test_name == "gaps") begin
      run_gaps();
    end else if (test_name == "poisoned") begin
      case_probe_poisoned();
    end else if (test_name == "review") begin
      run_review();
    end else if (test_name == "left") begin
      case_left_block();
    end else begin
      int unsigned resets;
      resets = 0;
      random_on = 1;
      for (int unsigned c = 0; c < run_cycles; c++) begin
        @(posedge clk);
        if (unsnooped_permille > 0 && ($urandom % 1000) < unsnooped_permille)
          u_llc.write_bytes_unsnooped(random_chunk(0), random_line(), 1 + $urandom % 64);
        if (test_name == "reset" && c % 2500 == 2499) begin
          pulse_reset();
          resets++;
        end
      end
      random_on = 0;
      u_llc.snoop_permille = 0;
      u_llc.write_permille = 0;
      wait_idle();
      if (test_name == "reset") $display("sav_icache_tb: %0d resets in traffic", resets);
    end

    wait_idle();
    if (test_name != "reset") begin
      expect_count("snoop events", event_snoops, ac_handshakes);
      expect_count("snoop invalidation events", event_snoop_invalidates, ac_invalidating);
    end
    u_llc.report();
    $display("sav_icache_tb: %0d fetches, %0d answered, %0d dropped by kill, %0d errors",
             fetch_accepted, fetch_answered, fetch_dropped, fetch_errors);
    $display("sav_icache_tb: %0d hit-latency checks, %0d must-miss checks, %0d IsShared checks",
             hits_checked, misses_checked, shared_checked);
    $display("sav_icache_tb: %0d resident hits answered %0d cycles after the request",
             hits_on_time, HitLatency);
    if (test_name == "directed" && hits_on_time == 0) fail("no resident hit was answered on time");
    $display("sav_icache_tb: %0d walks, %0d probes, %0d kills, %0d redirects, %0d fences",
             walks_done, probes_sent, kills, redirects, fences);
    $display("sav_icache_tb: invalidating snoops before the beats %0d, between them %0d",
             cover_inval_before_beats, cover_inval_between_beats);
    $display("sav_icache_tb: fetches joining between the beats %0d", cover_join_between_beats);
    $display("sav_icache_tb: kills during a miss %0d, fences during a miss %0d",
             cover_kill_during_miss, cover_fence_during_miss);
    $display("sav_icache_tb: read snoops over a fill %0d", cover_snoop_on_fill);
    $display("sav_icache_tb: probes held %0d cycles (%0d behind a full PB, %0d behind a snoop)",
             probes_held, probes_held_full, cover_probe_held_snoop);
    $display("sav_icache_tb: retry queue full %0d cycles, %0d demand-miss pulses",
             cover_retry_full, demand_miss_pulses);
    if (!walk_ready_seen) $display("sav_icache_tb: walk port never ready");
    if (!probe_ready_seen) $display("sav_icache_tb: probe port never ready");
    if (fetch_answered == 0) fail("no fetch was answered");
    errors += u_llc.errors + u_llc.tlm.failures - data_failures;
    if (errors == 0) $display("PASS test-icache %s", test_name);
    else $display("FAIL test-icache %s: %0d errors", test_name, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

  // WATCHDOG
  initial begin
    int unsigned limit;
    limit = 400000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $display("FAIL test-icache %s: watchdog after %0d cycles", test_name, limit);
    $fatal(1);
  end

endmodule
