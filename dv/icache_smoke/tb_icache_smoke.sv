// Directed smoke test of the instruction cache with a small ACE memory model.
module tb_icache_smoke #(
    parameter int unsigned MshrCount = sav_pkg::DefaultMshrCount,
    parameter int unsigned PbLines   = sav_pkg::DefaultPbLines
);
  import sav_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned SnoopBound = 12;
  localparam int unsigned RandomOps = 4000;
  localparam int unsigned RandomLines = 24;
  // A request waits a cycle in the request register, and every answer leaves the response
  // register a cycle after the data reached the response queue.
  localparam int unsigned HitLatency = 4;
  localparam int unsigned BeatToResponse = 2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic rst_sync_n;
  int unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL test-icache-smoke: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  sav_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_sync_no(rst_sync_n)
  );

  // DUT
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
  logic               demand_miss;
  logic               pb_full;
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

  sav_icache #(
      .MshrCount(MshrCount),
      .PbLines  (PbLines)
  ) u_dut (
      .clk_i                       (clk),
      .rst_ni                      (rst_sync_n),
      .be_icache_redirect_valid_i  (redirect_valid),
      .be_icache_redirect_i        (redirect),
      .fetch_icache_req_valid_i    (fetch_valid),
      .fetch_icache_req_i          (fetch_req),
      .icache_fetch_req_ready_o    (fetch_ready),
      .icache_fetch_resp_valid_o   (fetch_resp_valid),
      .icache_fetch_resp_o         (fetch_resp),
      .fetch_icache_kill_i         (fetch_kill),
      .ftq_icache_fetch_id_i       ('0),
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

  // MEMORY MODEL
  // Every 32-bit word of a chunk holds {line[23:0], version[6:0], chunk},
  // so a response names the line, chunk and version it came from.
  int unsigned version              [line_addr_t];
  bit          error_line           [line_addr_t];
  bit          pass_dirty_line      [line_addr_t];
  int unsigned ar_count             [line_addr_t];
  int unsigned errors = 0;
  int unsigned fill_latency_max = 8;
  int unsigned fill_latency_min = 0;

  function automatic int unsigned version_of(line_addr_t line);
    return version.exists(line) ? version[line] : 0;
  endfunction

  // Memory changes when an invalidating snoop is issued, and a lookup
  // accepted after its CR handshake must see at least that version.
  int unsigned committed[line_addr_t];

  function automatic int unsigned committed_of(line_addr_t line);
    return committed.exists(line) ? committed[line] : 0;
  endfunction

  function automatic chunk_data_t chunk_value(line_addr_t line, logic chunk, int unsigned ver);
    logic [31:0] word;
    word = {line[23:0], 7'(ver), chunk};
    return {8{word}};
  endfunction

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endtask

  typedef struct {
    ace_id_t     id;
    line_addr_t  line;
    logic        first;
    int unsigned ver;
    int unsigned due;
    int unsigned beat;
  } fill_t;

  fill_t fills[$];

  always @(posedge clk) begin
    if (ar_valid && ar_ready && rst_sync_n === 1'b1) begin
      fill_t fill;
      fill.id    = ar.id;
      fill.line  = ar.addr[PaddrWidth-1:LineOffsetWidth];
      fill.first = ar.addr[ChunkOffsetWidth];
      fill.ver   = version_of(fill.line);
      fill.due   = cycle + 2 + fill_latency_min + $urandom_range(0, fill_latency_max);
      fill.beat  = 0;
      if (ar.len != 8'd1 || ar.size != 3'd5 || ar.burst != BurstWrap ||
          ar.snoop != ArsnoopReadClean || ar.prot != ArprotInstruction ||
          ar.addr[ChunkOffsetWidth-1:0] != '0) begin
        fail("AR payload");
      end
      foreach (fills[i]) begin
        if (fills[i].line == fill.line) fail($sformatf("second AR for line %h", fill.line));
      end
      ar_count[fill.line] = ar_count.exists(fill.line) ? ar_count[fill.line] + 1 : 1;
      fills.push_back(fill);
    end
  end

  // One beat per cycle from the oldest due fill. With beat0_first set, beat 1
  // of any fill waits until no fill has beat 0 left, and beat_gap spaces the
  // two beats of one fill.
  bit          beat0_first = 1'b0;
  int unsigned beat_gap = 0;

  always @(posedge clk) begin
    int pick;
    bit first_pending;
    #1;
    r_valid = 1'b0;
    r       = '0;
    if (!rst_n) fills.delete();
    pick = -1;
    first_pending = 1'b0;
    foreach (fills[i]) if (fills[i].beat == 0) first_pending = 1'b1;
    foreach (fills[i]) begin
      if (pick < 0 && fills[i].due <= cycle &&
          (!beat0_first || fills[i].beat == 0 || !first_pending)) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      logic chunk;
      chunk            = fills[pick].beat == 0 ? fills[pick].first : !fills[pick].first;
      r_valid          = 1'b1;
      r.id             = fills[pick].id;
      r.data           = chunk_value(fills[pick].line, chunk, fills[pick].ver);
      r.resp           = '0;
      r.resp[1]        = error_line.exists(fills[pick].line);
      r.resp[2]        = pass_dirty_line.exists(fills[pick].line);
      r.last           = fills[pick].beat == 1;
      fills[pick].beat = fills[pick].beat + 1;
      fills[pick].due  = cycle + beat_gap;
      if (fills[pick].beat == 2) fills.delete(pick);
    end
  end

  // RACK follows each RLAST handshake by one cycle.
  logic rlast_seen;

  always @(posedge clk) begin
    rlast_seen <= r_valid && r_ready && r.last;
    if (rack != rlast_seen && rst_sync_n) fail("RACK timing");
  end

  // FETCH SCOREBOARD
  typedef struct {
    chunk_addr_t addr;
    int unsigned ver;
    int unsigned accepted;
  } pending_t;

  pending_t    pending[$];
  int unsigned responses = 0;
  int unsigned error_responses = 0;
  int unsigned last_latency = 0;
  int unsigned last_response_cycle = 0;
  int unsigned first_beat_cycle = 0;

  always @(posedge clk) begin
    if (r_valid && r_ready && !r.last) first_beat_cycle <= cycle;
  end

  always @(posedge clk) begin
    if (fetch_kill || !rst_sync_n) begin
      pending.delete();
    end else begin
      if (fetch_resp_valid) begin
        if (pending.size() == 0) begin
          fail("fetch response with nothing outstanding");
        end else begin
          pending_t    head;
          line_addr_t  line;
          logic [31:0] word;
          int unsigned ver;
          head = pending.pop_front();
          line = head.addr[ChunkAddrWidth-1:1];
          word = fetch_resp.data[31:0];
          ver = int'(word[7:1]);
          last_latency = cycle - head.accepted;
          last_response_cycle = cycle;
          responses++;
          if (fetch_resp.error) begin
            error_responses++;
            if (!error_line.exists(line) && !pass_dirty_line.exists(line)) begin
              fail($sformatf("unexpected error for %h", head.addr));
            end
          end else if (fetch_resp.data != chunk_value(
                  line, head.addr[0], ver
              ) || ver < head.ver || ver > version_of(
                  line
              )) begin
            fail($sformatf(
                 "fetch %h data %h version %0d, accepted at version %0d now %0d",
                 head.addr,
                 word,
                 ver,
                 head.ver,
                 version_of(
                     line
                 )
                 ));
          end
        end
      end
      if (fetch_valid && fetch_ready) begin
        pending_t entry;
        entry.addr     = fetch_req.addr;
        entry.ver      = committed_of(fetch_req.addr[ChunkAddrWidth-1:1]);
        entry.accepted = cycle;
        pending.push_back(entry);
      end
    end
  end

  // SNOOP MONITOR
  int unsigned ac_cycle;
  logic        ac_open = 1'b0;
  line_addr_t  ac_line;
  logic        ac_invalidating;

  always @(posedge clk) begin
    if (ac_open && (cycle - ac_cycle > SnoopBound) && !cr_valid) begin
      fail("CR later than 12 cycles");
      ac_open <= 1'b0;
    end
    if (cr_valid && cr_ready && rst_sync_n) begin
      if (!ac_open) fail("CR without snoop");
      ac_open <= 1'b0;
      if (ac_invalidating) begin
        committed[ac_line] = version_of(ac_line);
        if (cr.resp != '0) fail("CRRESP of an invalidating snoop");
      end
    end
    if (ac_valid && ac_ready && ac.snoop inside {AcsnoopReadUnique, AcsnoopCleanInvalid,
                                                 AcsnoopMakeInvalid}) begin
      version[ac.addr[PaddrWidth-1:LineOffsetWidth]] =
          version_of(ac.addr[PaddrWidth-1:LineOffsetWidth]) + 1;
    end
    if (ac_valid && ac_ready) begin
      ac_open <= 1'b1;
      ac_cycle <= cycle;
      ac_line <= ac.addr[PaddrWidth-1:LineOffsetWidth];
      ac_invalidating <= ac.snoop inside {AcsnoopReadUnique, AcsnoopCleanInvalid,
                                          AcsnoopMakeInvalid};
    end
  end

  // EVENT AND RETIREMENT COUNTERS
  int unsigned poisoned_retires = 0;
  int unsigned snoop_events = 0;
  int unsigned ac_handshakes = 0;
  int unsigned demand_misses = 0;
  int unsigned pass_dirty_pulses = 0;

  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (u_dut.fill_move_valid && !u_dut.fill_move_pb &&
          u_dut.mshr_poison[u_dut.fill_move_index]) begin
        poisoned_retires++;
      end
      if (events.snoop) snoop_events++;
      if (ac_valid && ac_ready) ac_handshakes++;
      if (events.demand_miss) demand_misses++;
      if (status.pass_dirty) pass_dirty_pulses++;
    end
  end

  // PREFETCH BUFFER COVERAGE AND COUNTERS
  int unsigned pb_hits = 0;
  int unsigned merges = 0;
  int unsigned fetch_tag_reads = 0;
  int unsigned probe_tag_reads = 0;
  int unsigned array_installs = 0;
  int unsigned cover_snoop_move = 0;
  int unsigned cover_snoop_promote = 0;
  int unsigned cover_snoop_pb = 0;
  int unsigned cover_snoop_beat = 0;
  int unsigned cover_late_join = 0;
  int unsigned cover_pb_evict = 0;

  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (events.pb_hit) pb_hits++;
      if (events.mshr_merge) merges++;
      if (u_dut.u_lookup.l0_tag_read && u_dut.u_lookup.l0_kind == sav_icache_pkg::KIND_FETCH) begin
        fetch_tag_reads++;
      end
      if (u_dut.u_lookup.probe_issue) probe_tag_reads++;
      if (u_dut.install_write) array_installs++;
      if (u_dut.u_lookup.snoop_kill_l1) begin
        if (u_dut.fill_move_valid && u_dut.move_line == u_dut.u_lookup.l1_line_q) begin
          if (u_dut.fill_move_pb) cover_snoop_promote++;
          else cover_snoop_move++;
        end
        if (u_dut.pb_lookup_hit[0]) cover_snoop_pb++;
        if (u_dut.mshr_lookup_hit[0] && u_dut.fill_beat_valid &&
            u_dut.fill_beat_index == u_dut.mshr_lookup_hit_index[0]) begin
          cover_snoop_beat++;
        end
      end
      if (u_dut.lookup_mshr_join_valid && (|u_dut.mshr_received[u_dut.lookup_mshr_join_index]) &&
          !(&u_dut.mshr_received[u_dut.lookup_mshr_join_index])) begin
        cover_late_join++;
      end
      if (u_dut.fill_pb_insert && (&u_dut.pb_valid)) cover_pb_evict++;
    end
  end

  // INTERNAL COVERAGE
  int unsigned cover_fetch_joins_walk = 0;
  int unsigned cover_walk_joins_fetch = 0;
  int unsigned cover_blocked_on_poison = 0;
  int unsigned cover_install_killed = 0;
  int unsigned cover_tag_bypass = 0;
  int unsigned cover_queue_deep = 0;

  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (u_dut.lookup_mshr_join_valid && u_dut.lookup_mshr_join_demand &&
          u_dut.mshr_walk[u_dut.mshr_lookup_hit_index[0]]) begin
        cover_fetch_joins_walk++;
      end
      if (u_dut.lookup_mshr_join_valid && u_dut.lookup_mshr_join_walk &&
          u_dut.mshr_demand[u_dut.mshr_lookup_hit_index[0]]) begin
        cover_walk_joins_fetch++;
      end
      if (u_dut.u_lookup.fetch_block && u_dut.mshr_lookup_hit[0]) cover_blocked_on_poison++;
      if (u_dut.install_write && !u_dut.lookup_move_keep) cover_install_killed++;
      if (u_dut.u_arrays.bypass_valid_q) cover_tag_bypass++;
      if (u_dut.u_fetchq.count_q >= 3) cover_queue_deep++;
    end
  end

  // RESET RELEASE MONITOR
  int unsigned release_cycle = 0;
  int unsigned first_accept_after_release = 0;
  int unsigned first_ac_after_release = 0;

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      first_accept_after_release <= 0;
      first_ac_after_release <= 0;
    end else begin
      if (fetch_valid && fetch_ready && first_accept_after_release == 0) begin
        first_accept_after_release <= cycle;
      end
      if (ac_valid && ac_ready && first_ac_after_release == 0) first_ac_after_release <= cycle;
    end
  end

  function automatic int unsigned ac_handshakes_after(int unsigned from);
    return (first_ac_after_release != 0 && first_ac_after_release <= from + 2) ? 1 : 0;
  endfunction

  // DRIVER TASKS
  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  task automatic fetch_issue(chunk_addr_t addr);
    fetch_valid    = 1'b1;
    fetch_req.addr = addr;
    do step(); while (!(fetch_valid && fetch_ready_sampled));
    fetch_valid = 1'b0;
  endtask

  logic fetch_ready_sampled;
  always @(posedge clk) fetch_ready_sampled <= fetch_ready;

  task automatic drain();
    int unsigned guard = 0;
    while (pending.size() != 0 || fills.size() != 0) begin
      step();
      guard++;
      if (guard > 2000) begin
        fail("drain timed out");
        break;
      end
    end
    step(6);
  endtask

  function automatic chunk_addr_t chunk_of(line_addr_t line, logic chunk);
    return {line, chunk};
  endfunction

  function automatic int unsigned ars(line_addr_t line);
    return ar_count.exists(line) ? ar_count[line] : 0;
  endfunction

  task automatic expect_ars(line_addr_t line, int unsigned count, string what);
    if (ars(line) != count)
      fail($sformatf("%s: line %h had %0d ARs, expected %0d", what, line, ars(line), count));
  endtask

  task automatic snoop(line_addr_t line, logic [3:0] op, output ace_cr_t resp);
    ac_valid = 1'b1;
    ac.addr  = {line, 6'h0};
    ac.snoop = op;
    ac.prot  = '0;
    do step(); while (!ac_ready_sampled);
    ac_valid = 1'b0;
    while (!cr_valid) step();
    resp = cr;
    do step(); while (!cr_fire_sampled);
  endtask

  logic cr_fire_sampled;
  always @(posedge clk) cr_fire_sampled <= cr_valid && cr_ready;

  // Random AR and CR backpressure once enabled.
  bit backpressure = 1'b0;

  always @(posedge clk) begin
    #1;
    if (backpressure) begin
      ar_ready = $urandom_range(0, 2) != 0;
      cr_ready = $urandom_range(0, 3) != 0;
    end else begin
      ar_ready = 1'b1;
      cr_ready = 1'b1;
    end
  end

  logic ac_ready_sampled;
  always @(posedge clk) ac_ready_sampled <= ac_valid && ac_ready;

  task automatic walk(line_addr_t line, logic [WalkIdWidth-1:0] id);
    int unsigned got = 0;
    logic [1:0] seen = '0;
    int unsigned floor;
    floor = committed_of(line);
    walk_valid   = 1'b1;
    walk_req.line    = line;
    walk_req.walk_id = id;
    do step(); while (!walk_accept_sampled);
    walk_valid = 1'b0;
    while (got < 2) begin
      if (walk_resp_valid) begin
        if (walk_resp.walk_id != id) fail("walk id");
        if (seen[walk_resp.chunk]) fail("walk chunk twice");
        seen[walk_resp.chunk] = 1'b1;
        if (!walk_resp.error && (walk_resp.data != chunk_value(
                line, walk_resp.chunk, walk_resp.data[7:1]
            ) || 32'(walk_resp.data[7:1]) < floor || 32'(walk_resp.data[7:1]) > version_of(
                line
            ))) begin
          fail($sformatf("walk data for %h chunk %0d", line, walk_resp.chunk));
        end
        got++;
      end
      step();
    end
  endtask

  logic walk_accept_sampled;
  always @(posedge clk) walk_accept_sampled <= walk_valid && walk_ready;

  task automatic probe(line_addr_t line);
    probe_valid    = 1'b1;
    probe_req.line = line;
    probe_req.fresh = 1'b1;
    do step(); while (!probe_accept_sampled);
    probe_valid = 1'b0;
  endtask

  logic probe_accept_sampled;
  always @(posedge clk) probe_accept_sampled <= probe_valid && probe_ready;

  // Probes PbLines lines from base, which must leave the PB full of unread lines.
  task automatic fill_pb(line_addr_t base);
    settle();
    for (int unsigned i = 0; i < PbLines; i++) probe(base + 42'(i));
    settle();
    if (!pb_full) fail("PB not full after PbLines prefetched lines");
  endtask

  // Waits until no fill is outstanding and every MSHR has left.
  task automatic settle();
    int unsigned guard = 0;
    step(3);
    while (fills.size() != 0 || (|u_dut.mshr_valid) || (|u_dut.pb_promote)) begin
      step();
      guard++;
      if (guard > 5000) begin
        fail("settle timed out");
        break;
      end
    end
    step(4);
  endtask

  task automatic fence_i();
    redirect_valid = 1'b1;
    redirect.cause = CAUSE_FENCE_I;
    step();
    redirect_valid = 1'b0;
  endtask

  task automatic fetch_line(line_addr_t line);
    fetch_issue(chunk_of(line, 1'b0));
    fetch_issue(chunk_of(line, 1'b1));
  endtask

  // TEST SEQUENCE
  line_addr_t  line_a = 42'h1000;
  line_addr_t  line_b = 42'h2041;
  line_addr_t  line_c = 42'h3082;
  line_addr_t  line_e = 42'h40c3;
  line_addr_t  line_p = 42'h5104;
  line_addr_t  line_w = 42'h6145;
  ace_cr_t     cr_resp;
  bit          random_done = 1'b0;
  int unsigned walks_done = 0;

  initial begin
    rst_n = 1'b1;
    #1;
    rst_n                   = 1'b0;
    redirect_valid          = 1'b0;
    redirect                = '0;
    fetch_valid             = 1'b0;
    fetch_req               = '0;
    fetch_kill              = 1'b0;
    walk_valid              = 1'b0;
    walk_req                = '0;
    probe_valid             = 1'b0;
    probe_req               = '0;
    ar_ready                = 1'b1;
    ac_valid                = 1'b0;
    ac                      = '0;
    cr_ready                = 1'b1;
    r_valid                 = 1'b0;
    r                       = '0;
    error_line[line_e]      = 1'b1;
    pass_dirty_line[line_p] = 1'b1;
    step(4);
    if (ac_ready || r_ready || fetch_ready) fail("ready while in reset");
    rst_n = 1'b1;
    step(2);
    if (ac_ready) fail("ACREADY high before the synchronized reset release");
    step(2);
    if (!ac_ready) fail("ACREADY not high after reset");

    // miss then hit, both chunks
    fetch_issue(chunk_of(line_a, 1'b1));
    drain();
    expect_ars(line_a, 1, "first miss");
    if (last_response_cycle != first_beat_cycle + BeatToResponse) begin
      fail($sformatf(
           "miss answered at %0d, requested beat at %0d", last_response_cycle, first_beat_cycle));
    end
    fetch_issue(chunk_of(line_a, 1'b0));
    drain();
    fetch_issue(chunk_of(line_a, 1'b1));
    drain();
    if (last_latency != HitLatency) fail($sformatf("hit latency %0d", last_latency));
    expect_ars(line_a, 1, "hits");

    // back-to-back chunks of a cold line, then a second line in the same set
    fetch_issue(chunk_of(line_b, 1'b0));
    fetch_issue(chunk_of(line_b, 1'b1));
    fetch_issue(chunk_of(line_b, 1'b0));
    drain();
    expect_ars(line_b, 1, "back-to-back");
    if (responses != 6) fail($sformatf("responses %0d after back-to-back", responses));

    // fence.i
    @(negedge clk);
    redirect_valid = 1'b1;
    redirect.cause = CAUSE_FENCE_I;
    step();
    redirect_valid = 1'b0;
    fetch_issue(chunk_of(line_a, 1'b0));
    drain();
    expect_ars(line_a, 2, "after fence.i");

    // shared snoops report a held line only
    snoop(line_a, AcsnoopReadShared, cr_resp);
    if (!cr_resp.resp[CrrespIsShared]) fail("IsShared missing for a held line");
    snoop(line_c, AcsnoopReadShared, cr_resp);
    if (cr_resp.resp != '0) fail("IsShared for a line not held");

    // invalidating snoop of a held line, then a miss with new data
    snoop(line_a, AcsnoopMakeInvalid, cr_resp);
    fetch_issue(chunk_of(line_a, 1'b0));
    drain();
    expect_ars(line_a, 3, "after invalidating snoop");

    // snoop racing a fill: the waiting fetch gets the data once
    fill_latency_max = 0;
    fill_latency_min = 12;
    fork
      fetch_issue(chunk_of(line_c, 1'b0));
      begin
        step(1);
        snoop(line_c, AcsnoopCleanInvalid, cr_resp);
      end
    join
    drain();
    fill_latency_max = 8;
    fill_latency_min = 0;
    expect_ars(line_c, 1, "race fill");
    fetch_issue(chunk_of(line_c, 1'b0));
    drain();
    expect_ars(line_c, 2, "line raced by a snoop is not installed");
    if (poisoned_retires != 1) fail($sformatf("poisoned retirements %0d", poisoned_retires));

    // error and PassDirty responses
    fetch_issue(chunk_of(line_e, 1'b0));
    drain();
    fetch_issue(chunk_of(line_e, 1'b1));
    drain();
    expect_ars(line_e, 2, "errored line is not installed");
    fetch_issue(chunk_of(line_p, 1'b0));
    drain();
    if (error_responses != 3) fail($sformatf("error responses %0d", error_responses));
    if (pass_dirty_pulses != 2) fail($sformatf("PassDirty status pulses %0d", pass_dirty_pulses));

    // kill drops a waiting miss, the line still installs
    fetch_issue(chunk_of(line_b ^ 42'h100, 1'b0));
    fetch_kill = 1'b1;
    step();
    fetch_kill = 1'b0;
    drain();
    fetch_issue(chunk_of(line_b ^ 42'h100, 1'b1));
    drain();
    expect_ars(line_b ^ 42'h100, 1, "killed miss installs");

    // the memo line is evicted by later installs into its set
    for (int unsigned i = 0; i < 4; i++) begin
      fetch_issue(chunk_of(42'h9011 + 42'(i) * 42'h100, 1'b0));
    end
    drain();
    fetch_issue(chunk_of(42'h9011, 1'b0));
    drain();
    for (int unsigned i = 4; i < 8; i++) begin
      fetch_issue(chunk_of(42'h9011 + 42'(i) * 42'h100, 1'b0));
      drain();
    end
    fetch_issue(chunk_of(42'h9011, 1'b1));
    drain();

    // invalidating snoops swept across the fill and install of a line
    fill_latency_max = 0;
    fill_latency_min = 4;
    for (int unsigned offset = 0; offset < 24; offset++) begin
      line_addr_t line;
      line = 42'ha022 + 42'(offset) * 42'h100;
      fork
        fetch_issue(chunk_of(line, 1'b0));
        begin
          step(offset);
          snoop(line, AcsnoopReadUnique, cr_resp);
        end
      join
      drain();
      fetch_issue(chunk_of(line, 1'b0));
      drain();
    end
    fill_latency_max = 8;
    fill_latency_min = 0;

    // walks: array hit and cold line
    walk(line_a, 3'd5);
    expect_ars(line_a, 3, "walk hit");
    walk(line_w, 3'd2);
    expect_ars(line_w, 1, "walk miss");

    // snoops offered every cycle while fetch streams over held lines
    begin
      int unsigned responses_before;
      int unsigned flood_snoops;
      responses_before = responses;
      flood_snoops = ac_handshakes;
      fork
        begin
          ac_valid = 1'b1;
          ac.snoop = AcsnoopReadClean;
          for (int unsigned i = 0; i < 100; i++) begin
            ac.addr = {42'h7000 + 42'(i), 6'h0};
            do step(); while (!ac_ready_sampled);
          end
          ac_valid = 1'b0;
        end
        begin
          for (int unsigned i = 0; i < 100; i++) begin
            fetch_issue(chunk_of(line_a, 1'(i)));
          end
        end
      join
      drain();
      if (responses - responses_before != 100) fail("fetch starved by snoops");
      if (ac_handshakes - flood_snoops != 100) fail("snoops lost");
    end

    // probes fill the PB until it reports full, and a fetch hit promotes the line
    begin
      line_addr_t  base;
      int unsigned hits_before;
      base = 42'hb000;
      fill_pb(base);
      hits_before = pb_hits;
      fetch_issue(chunk_of(base, 1'b1));
      drain();
      if (pb_full) fail("PB still full after fetch read one of its lines");
      if (pb_hits != hits_before + 1) fail("PB hit not counted");
      settle();
      fetch_issue(chunk_of(base, 1'b0));
      drain();
      if (last_latency != HitLatency)
        fail($sformatf("promoted line hit latency %0d", last_latency));
      walk(base + 42'd1, 3'd1);
      fetch_issue(chunk_of(base + 42'd1, 1'b0));
      drain();
      if (pb_hits != hits_before + 2) fail("walk hit removed the line from the PB");
      for (int unsigned i = 0; i < PbLines; i++) expect_ars(base + 42'(i), 1, "prefetched line");
    end

    // a resteer clears the unread marks of a full PB, and the next prefetch takes a slot
    begin
      line_addr_t  base;
      int unsigned evictions_before;
      base = 42'hb800;
      fill_pb(base);
      evictions_before = cover_pb_evict;
      fetch_kill = 1'b1;
      step();
      fetch_kill = 1'b0;
      step(2);
      if (pb_full) fail("PB still full after a resteer");
      probe(base + 42'(PbLines));
      settle();
      if (cover_pb_evict != evictions_before + 1) fail("prefetch after a resteer took no PB slot");
      expect_ars(base + 42'(PbLines), 1, "prefetch after a resteer");
    end

    // fetch and walk join a prefetch MSHR between its two beats
    begin
      line_addr_t  line;
      int unsigned merges_before;
      int unsigned hits_before;
      fill_latency_min = 2;
      fill_latency_max = 0;
      beat_gap = 24;
      line = 42'hc000;
      merges_before = merges;
      probe(line);
      step(8);
      fork
        begin
          fetch_issue(chunk_of(line, 1'b0));
          fetch_issue(chunk_of(line, 1'b1));
        end
        walk(line, 3'd4);
      join
      drain();
      settle();
      if (merges != merges_before + 1) fail("demand merge into a prefetch MSHR not counted");
      fetch_issue(chunk_of(line, 1'b1));
      drain();
      if (last_latency != HitLatency) fail("merged line not installed in the array");
      expect_ars(line, 1, "merge between beats");
      // a walk alone joins, and the line goes to the PB
      line = 42'hc001;
      hits_before = pb_hits;
      probe(line);
      step(8);
      walk(line, 3'd6);
      settle();
      fetch_issue(chunk_of(line, 1'b1));
      drain();
      if (pb_hits != hits_before + 1) fail("walk-only fill did not reach the PB");
      expect_ars(line, 1, "walk merge between beats");
      beat_gap = 0;
      fill_latency_min = 0;
      fill_latency_max = 8;
    end

    // beat 0 of every ID before any beat 1, with two demand fills to one set
    begin
      line_addr_t base;
      base = 42'hd010;
      beat0_first = 1'b1;
      fill_latency_min = 4;
      fetch_issue(chunk_of(base, 1'b1));
      fetch_issue(chunk_of(base + 42'h100, 1'b0));
      for (int unsigned i = 1; i < MshrCount - 1; i++) probe(base + 42'h1000 + 42'(i));
      drain();
      settle();
      beat0_first = 1'b0;
      fill_latency_min = 0;
      fetch_line(base);
      fetch_line(base + 42'h100);
      drain();
      expect_ars(base, 1, "same-set fill");
      expect_ars(base + 42'h100, 1, "same-set fill");
      for (int unsigned i = 1; i < MshrCount - 1; i++) fetch_line(base + 42'h1000 + 42'(i));
      drain();
    end

    // invalidating snoops swept across a prefetch fill, its merge, move and promotion
    fill_latency_max = 0;
    fill_latency_min = 4;
    for (int unsigned offset = 0; offset < 20; offset++) begin
      line_addr_t line;
      line = 42'he033 + 42'(offset) * 42'h100;
      fork
        probe(line);
        begin
          step(2);
          fetch_issue(chunk_of(line, 1'b1));
        end
        begin
          step(offset);
          snoop(line, AcsnoopCleanInvalid, cr_resp);
        end
      join
      drain();
      settle();
      fetch_line(line);
      drain();
      line = line + 42'h40;
      probe(line);
      settle();
      fork
        begin
          step(offset % 5);
          fetch_issue(chunk_of(line, 1'b0));
        end
        begin
          step(offset / 5);
          snoop(line, AcsnoopMakeInvalid, cr_resp);
        end
      join
      drain();
      settle();
      fetch_line(line);
      drain();
    end
    fill_latency_max = 8;
    fill_latency_min = 0;

    // fence.i with prefetches outstanding
    begin
      line_addr_t base;
      base = 42'hf044;
      fill_latency_min = 10;
      for (int unsigned i = 0; i < 3; i++) probe(base + 42'(i));
      step(2);
      fence_i();
      settle();
      fill_latency_min = 0;
      for (int unsigned i = 0; i < 3; i++) fetch_line(base + 42'(i));
      drain();
      for (int unsigned i = 0; i < 3; i++) expect_ars(base + 42'(i), 2, "prefetch before fence.i");
    end

    // streaming over prefetched lines reads no tags for fetch
    begin
      line_addr_t  base;
      int unsigned tag_reads_before;
      int unsigned probe_reads_before;
      int unsigned installs_before;
      int unsigned start;
      base = 42'h12000;
      fill_latency_min = 6;
      fill_latency_max = 0;
      settle();
      tag_reads_before = fetch_tag_reads;
      probe_reads_before = probe_tag_reads;
      installs_before = array_installs;
      start = cycle;
      probe(base);
      probe(base + 42'd1);
      for (int unsigned i = 0; i < 32; i++) begin
        fork
          if (i + 2 < 32) probe(base + 42'(i) + 42'd2);
          fetch_line(base + 42'(i));
        join
      end
      drain();
      $display("streaming: 32 lines in %0d cycles, %0d fetch tag reads, %0d probe tag reads",
               cycle - start, fetch_tag_reads - tag_reads_before,
               probe_tag_reads - probe_reads_before);
      settle();
      if (fetch_tag_reads != tag_reads_before) fail("fetch read the tags of a streamed line");
      if (probe_tag_reads - probe_reads_before != 32) fail("streamed line probed more than once");
      if (array_installs - installs_before != 32) fail("streamed line not installed exactly once");
      fill_latency_min = 0;
      fill_latency_max = 8;
    end

    // snoops offered every cycle while fetch streams over prefetched lines
    begin
      int unsigned responses_before;
      line_addr_t  base;
      base = 42'h13000;
      responses_before = responses;
      fork
        begin
          ac_valid = 1'b1;
          for (int unsigned i = 0; i < 60; i++) begin
            ac.snoop = (i % 3 == 0) ? AcsnoopMakeInvalid : AcsnoopReadShared;
            ac.addr  = {base + 42'(i % 40), 6'h0};
            do step(); while (!ac_ready_sampled);
          end
          ac_valid = 1'b0;
        end
        for (int unsigned i = 0; i < 40; i++) begin
          fork
            if (i + 2 < 40) probe(base + 42'(i) + 42'd2);
            fetch_line(base + 42'(i));
          join
        end
      join
      drain();
      if (responses - responses_before != 80) fail("fetch starved by snoops while streaming");
    end

    // random traffic
    backpressure = 1'b1;
    fork
      while (!random_done) begin
        walk(42'h8000 + 42'($urandom_range(0, RandomLines - 1)) * 42'h40 + 42'($urandom_range(0, 1
             )), 3'($urandom_range(0, 7)));
        walks_done++;
        step($urandom_range(0, 20));
      end
    join_none
    for (int unsigned op = 0; op < RandomOps; op++) begin
      line_addr_t line;
      line = 42'h8000 + 42'($urandom_range(0, RandomLines - 1)) * 42'h40 +
          42'($urandom_range(0, 1));
      unique case ($urandom_range(
          0, 9
      ))
        0: begin
          fork
            snoop(line, ($urandom_range(0, 1) != 0) ? AcsnoopMakeInvalid : AcsnoopReadClean,
                  cr_resp);
            fetch_issue(chunk_of(line, 1'($urandom_range(0, 1))));
          join
        end
        1: begin
          fork
            begin
              fetch_issue(chunk_of(line, 1'b0));
              fetch_issue(chunk_of(line, 1'b1));
            end
            begin
              step($urandom_range(0, 3));
              fetch_kill = 1'b1;
              step();
              fetch_kill = 1'b0;
            end
          join
        end
        2: begin
          fetch_kill = 1'b1;
          step();
          fetch_kill = 1'b0;
        end
        3: begin
          redirect_valid = 1'b1;
          redirect.cause = ($urandom_range(0, 3) == 0) ? CAUSE_FENCE_I : CAUSE_MISPREDICT;
          step();
          redirect_valid = 1'b0;
        end
        default: begin
          fetch_issue(chunk_of(line, 1'b0));
          fetch_issue(chunk_of(line, 1'b1));
        end
      endcase
    end
    random_done = 1'b1;
    drain();
    step(50);

    // reset in mid-traffic, then a fetch and a snoop in the first cycle allowed
    backpressure = 1'b0;
    fill_latency_min = 10;
    fetch_issue(chunk_of(line_a ^ 42'h300, 1'b0));
    step(3);
    rst_n = 1'b0;
    step(3);
    if (ar_valid || cr_valid || fetch_resp_valid || walk_resp_valid) fail("output valid in reset");
    rst_n = 1'b1;
    fork
      fetch_issue(chunk_of(line_a, 1'b0));
      snoop(line_a ^ 42'h400, AcsnoopReadShared, cr_resp);
      begin
        while (!rst_sync_n) step();
        release_cycle = cycle;
      end
    join
    if (cr_resp.resp != '0) fail("line held after reset");
    if (ac_handshakes_after(release_cycle) != 1) fail("snoop not accepted");
    if (first_accept_after_release > release_cycle + 2) begin
      fail($sformatf(
           "first fetch accepted %0d cycles after release",
           first_accept_after_release - release_cycle
           ));
    end
    drain();
    fill_latency_min = 0;
    expect_ars(line_a, 4, "miss after reset");

    $display("coverage: fetch joins walk %0d, walk joins fetch %0d, blocked on poison %0d",
             cover_fetch_joins_walk, cover_walk_joins_fetch, cover_blocked_on_poison);
    $display("coverage: install killed %0d, tag bypass %0d, fetch queue at 3 or more %0d",
             cover_install_killed, cover_tag_bypass, cover_queue_deep);
    if (cover_walk_joins_fetch == 0 || cover_fetch_joins_walk == 0 || cover_tag_bypass == 0 ||
        cover_queue_deep == 0 || cover_blocked_on_poison == 0) begin
      fail("internal coverage point not reached");
    end
    $display("coverage: snoop meets move %0d, promotion %0d, PB line %0d, beat %0d",
             cover_snoop_move, cover_snoop_promote, cover_snoop_pb, cover_snoop_beat);
    $display("coverage: late joins %0d, PB evictions %0d, PB hits %0d, merges %0d",
             cover_late_join, cover_pb_evict, pb_hits, merges);
    if (cover_snoop_move == 0 || cover_snoop_promote == 0 || cover_snoop_pb == 0 ||
        cover_snoop_beat == 0 || cover_late_join == 0 || cover_pb_evict == 0) begin
      fail("prefetch buffer coverage point not reached");
    end
    if (walks_done < 100) fail($sformatf("only %0d walks", walks_done));
    if (responses < 1000) fail($sformatf("only %0d fetch responses", responses));
    if (snoop_events != ac_handshakes) fail("snoop event count");
    if (demand_misses == 0) fail("no demand miss event");
    if (errors == 0) begin
      $display("PASS test-icache-smoke: %0d fetch responses, %0d cycles", responses, cycle);
    end else begin
      $display("FAIL test-icache-smoke: %0d errors", errors);
    end
    $finish;
  end

endmodule
