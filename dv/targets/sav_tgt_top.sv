// Target measurements around the top-level testbench, watching its ports from outside.
module sav_tgt_top
  import sav_pkg::*;
  import sav_tb_pkg::*;
  import sav_tb_top_pkg::*;
  import sav_tgt_btb_pkg::*;
#(
    parameter int unsigned BtbEntries        = DefaultBtbEntries,
    parameter int unsigned FtqDepth          = DefaultFtqDepth,
    parameter int unsigned MshrCount         = DefaultMshrCount,
    parameter int unsigned PbLines           = DefaultPbLines,
    parameter bit          UseTage           = 1'b0,
    parameter int unsigned TageTaggedEntries = 1024
);

  localparam int unsigned ModeRun = 1;  // MODE_RUN of the back-end model
  localparam int unsigned CounterCount = 16;
  localparam logic [ApbAddrWidth-1:0] CounterBase = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h004;

  sav_tgt_tb #(
      .BtbEntries(BtbEntries),
      .FtqDepth  (FtqDepth),
      .MshrCount (MshrCount),
      .PbLines   (PbLines),
      .UseTage   (UseTage),
      .TageTaggedEntries(TageTaggedEntries)
  ) u_tb ();

  // KNOBS
  string           target = "";
  string           test_name = "";
  int unsigned     window_cycles = 20000;
  real             bytes_floor = 28.0;
  real             share_floor = 0.0;
  int unsigned     tail_instructions = 0;
  int unsigned     counter_tail = 0;  // counters checked this many instructions before the end
  int unsigned     stall_cycles = 60;
  longint unsigned stall_after_bytes = 0;
  int unsigned     recovery_bound = 100;
  int unsigned     recovery_window = 64;
  int unsigned     max_reads_per_line = 0;
  longint unsigned count_reads_until_bytes = 0;  // reads per line counted up to this point
  int unsigned     flood = 1000;  // snoop offers per thousand cycles
  vaddr_t          loop_head = '0;
  vaddr_t          rewrite_pc = '0;
  int unsigned     warmup_laps = 4;
  real             rate_share = 0.97;  // floor of the block-rate run, as a share of the ideal

  // STATE
  bit              reported = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned correct_bytes = 0;
  longint unsigned head_visits = 0;

  function automatic int unsigned tb_errors();
    return u_tb.top_errors + u_tb.u_backend.errors + u_tb.u_llc.errors +
        u_tb.u_llc.tlm.failures + u_tb.u_mmu.errors;
  endfunction

  function automatic bit is_direct(logic [31:0] bits);
    if (bits[1:0] == 2'b11) return bits[6:0] inside {7'b1101111, 7'b1100011};
    return bits[1:0] == 2'b01 && bits[15:13] inside {3'b101, 3'b110, 3'b111};
  endfunction

  // CORRECT-PATH INSTRUCTIONS OF EACH TAKEN PACKET
  // Sampled at the falling edge, before the back-end model walks the packet at the rising
  // edge, with the same rules: a packet taken in a redirect cycle is flushed, and the walk
  // stops at the first instruction off the reference stream or after a fence.i.
  typedef struct {
    int unsigned index;           // position in the reference stream
    vaddr_t      pc;
    logic [31:0] bits;
    int unsigned length;
    int unsigned parcel;
    bit          last_in_packet;
    vaddr_t      next_pc;
    bit          next_known;
  } path_inst_t;

  path_inst_t  path      [$];
  bit          handshake;
  dec_packet_t packet;

  function automatic void walk_correct_path();
    int unsigned index = u_tb.u_backend.stream_index;
    int unsigned parcel = 0;
    int unsigned valid_parcels = $countones(packet.parcel_valid);
    path.delete();
    if (u_tb.u_backend.redirect_valid_o || int'(u_tb.u_backend.mode) != ModeRun) return;
    if (packet.page_fault || packet.access_fault) return;
    while (parcel < valid_parcels && index < u_tb.u_backend.stream.size()) begin
      path_inst_t inst;
      inst.pc = vaddr_t'(packet.pc + 2 * parcel);
      inst.length = inst_length(packet.parcels[parcel]);
      inst.bits = {16'd0, packet.parcels[parcel]};
      if (inst.length == 4) inst.bits[31:16] = packet.parcels[parcel+1];
      if (inst.pc != u_tb.u_backend.stream[index].pc || inst.bits != u_tb.u_backend.stream[index].bits)
        break;
      inst.index = index;
      inst.parcel = parcel;
      inst.last_in_packet = (parcel + inst.length / 2 == valid_parcels);
      inst.next_known = index + 1 < u_tb.u_backend.stream.size();
      inst.next_pc = inst.next_known ? u_tb.u_backend.stream[index+1].pc : '0;
      path.push_back(inst);
      index++;
      parcel += inst.length / 2;
      if (is_fence_i(inst.bits)) break;
    end
  endfunction

  always @(negedge u_tb.clk) begin
    handshake = u_tb.rst_n && u_tb.dec_valid === 1'b1 && u_tb.u_backend.ready_q === 1'b1;
    packet = u_tb.dec_packet;
    path.delete();
    if (handshake && cond_pending) begin
      if (vaddr_t'(packet.pc) == cond_pending_next && packet.block_id == block_next(
              cond_pending_block, FtqDepth
          ))
        cond_block_ends++;
      cond_pending = 1'b0;
    end
    if (handshake) walk_correct_path();
    foreach (path[i]) begin
      correct_bytes += path[i].length;
      if (loop_head != '0 && path[i].pc == loop_head) head_visits++;
      note_first_execution(path[i]);
      note_rewrite(path[i]);
      note_line_use(path[i]);
      note_access(path[i]);
      note_chunk_delivery(path[i]);
    end
  end

  // ACE ACCOUNTING
  int unsigned     ars_outstanding = 0;
  int unsigned     window_ars = 0;
  int unsigned     reads_per_line           [line_addr_t];
  int unsigned     lines_over_limit = 0;
  int unsigned     worst_line_reads = 0;
  longint unsigned ac_handshakes = 0;
  longint unsigned ac_offered = 0;
  longint unsigned last_ac = 0;
  longint unsigned min_ac_spacing = '1;
  longint unsigned ac_pending               [          $];
  int unsigned     max_cr_latency = 0;
  int unsigned     cr_late = 0;
  bit              window_open = 1'b0;
  // ACREADY must be high in every window cycle with ACVALID that is 4 or more cycles after the
  // last AC handshake and later than the CR handshake of that snoop.
  longint unsigned window_snoop_cycles = 0;
  longint unsigned window_ac_offered = 0;
  longint unsigned window_ac_handshakes = 0;
  longint unsigned acready_missed = 0;

  always @(posedge u_tb.clk) begin
    cycle <= cycle + 1;
    if (u_tb.rst_n) begin
      if (u_tb.ar_valid === 1'b1 && u_tb.ar_ready === 1'b1) begin
        automatic line_addr_t line = line_of(u_tb.ar.addr);
        ars_outstanding++;
        window_ars++;
        if (count_reads_until_bytes == 0 || correct_bytes < count_reads_until_bytes)
          reads_per_line[line] = reads_per_line.exists(line) ? reads_per_line[line] + 1 : 1;
        else reads_per_line[line] = reads_per_line.exists(line) ? reads_per_line[line] : 0;
        if (reads_per_line[line] > worst_line_reads) worst_line_reads = reads_per_line[line];
        if (max_reads_per_line != 0 && reads_per_line[line] == max_reads_per_line + 1) begin
          lines_over_limit++;
          if (lines_over_limit <= 8)
            $display(
                "%0d line %h read for the %0d time (head visits %0d, correct bytes %0d)",
                cycle,
                {
                  line, 6'd0
                },
                reads_per_line[line],
                head_visits,
                correct_bytes
            );
        end
      end
      if (u_tb.r_valid === 1'b1 && u_tb.r_ready === 1'b1 && u_tb.r.last && ars_outstanding > 0)
        ars_outstanding--;
      if (u_tb.ac_valid === 1'b1) ac_offered++;
      if (window_open) window_snoop_cycles++;
      if (window_open && u_tb.ac_valid === 1'b1) begin
        window_ac_offered++;
        if (u_tb.ac_ready === 1'b1) window_ac_handshakes++;
        else if (ac_pending.size() == 0 && (ac_handshakes == 0 || cycle - last_ac >= 4))
          acready_missed++;
      end
      if (u_tb.cr_valid === 1'b1 && u_tb.cr_ready === 1'b1 && ac_pending.size() > 0) begin
        automatic longint unsigned latency = cycle - ac_pending.pop_front();
        if (latency > max_cr_latency) max_cr_latency = int'(latency);
        if (latency > 12) cr_late++;
      end
      if (u_tb.ac_valid === 1'b1 && u_tb.ac_ready === 1'b1) begin
        if (ac_handshakes > 0 && cycle - last_ac < min_ac_spacing) min_ac_spacing = cycle - last_ac;
        ac_handshakes++;
        last_ac = cycle;
        ac_pending.push_back(cycle);
      end
    end
  end

  // SEQUENTIAL DELIVERY
  // The window opens when the loop head is delivered on the correct path for the second time,
  // so the BTB has seen one whole pass.
  longint unsigned window_start_bytes = 0;
  longint unsigned window_start_cycle = 0;
  longint unsigned window_fetch_requests = 0;
  longint unsigned window_fetch_lines = 0;
  chunk_addr_t     previous_request;

  always @(posedge u_tb.clk) begin
    if (window_open && u_tb.u_dut.fetch_icache_req_valid === 1'b1 &&
        u_tb.u_dut.icache_fetch_req_ready === 1'b1) begin
      window_fetch_requests++;
      if (u_tb.u_dut.fetch_icache_req.addr[ChunkAddrWidth-1:1] != previous_request[ChunkAddrWidth-1:1])
        window_fetch_lines++;
      previous_request = u_tb.u_dut.fetch_icache_req.addr;
    end
  end

  logic [63:0] window_counters[CounterCount];
  longint unsigned outstanding_sum = 0;

  always @(posedge u_tb.clk) if (window_open) outstanding_sum += ars_outstanding;

  function automatic string counter_deltas();
    string text = "";
    string names[CounterCount] = '{
        "cycles",
        "bytes",
        "demand_misses",
        "pb_hits",
        "mshr_merges",
        "prefetches_issued",
        "prefetches_dropped",
        "btb_lookups",
        "btb_misses",
        "walks",
        "walk_installs",
        "fifo_hits",
        "snoops",
        "snoop_invalidations",
        "redirects",
        "dropped_training"
    };
    for (int k = 2; k < CounterCount; k++)
    text = {text, $sformatf(" %s=%0d", names[k], counters[k] - window_counters[k])};
    return text;
  endfunction

  // With snoop_checks set, the line also gives the snoop figures and gates on them.
  task automatic run_sequential(input bit snoop_checks);
    real   rate;
    bit    ok;
    string snoop_text = "";
    wait (head_visits >= 2 || u_tb.u_backend.done || u_tb.u_backend.hung);
    if (head_visits < 2) begin
      report_line(1'b0, "the loop head was never delivered twice");
      return;
    end
    read_counters();
    window_counters = counters;
    @(posedge u_tb.clk);
    window_open = 1'b1;
    window_start_bytes = correct_bytes;
    window_start_cycle = cycle;
    window_ars = 0;
    repeat (window_cycles) begin
      @(posedge u_tb.clk);
      if (u_tb.u_backend.done) break;
    end
    window_open = 1'b0;
    if (cycle - window_start_cycle < window_cycles) begin
      report_line(1'b0, $sformatf(
                  "program ended %0d cycles into the window", cycle - window_start_cycle));
      return;
    end
    rate = real'(correct_bytes - window_start_bytes) / real'(window_cycles);
    read_counters();
    ok = rate >= bytes_floor;
    if (snoop_checks) begin
      ok = ok && max_cr_latency <= 12 && cr_late == 0 && min_ac_spacing >= 4 &&
          (ac_handshakes > 0 || flood == 0) && acready_missed == 0;
      // With a snoop offered in every cycle and CRREADY high, one is taken every 4 cycles.
      if (flood >= 1000)
        ok = ok && window_ac_offered == window_snoop_cycles &&
            window_ac_handshakes * 4 >= window_snoop_cycles - 3;
      snoop_text = $sformatf(
          " ac_offered_cycles=%0d ac_handshakes=%0d min_ac_spacing=%0d max_cr_latency=%0d cr_over_12=%0d window_cycles_seen=%0d window_ac_offered=%0d window_ac_handshakes=%0d acready_missed=%0d",
          ac_offered,
          ac_handshakes,
          min_ac_spacing,
          max_cr_latency,
          cr_late,
          window_snoop_cycles,
          window_ac_offered,
          window_ac_handshakes,
          acready_missed
      );
    end
    report_line(ok, $sformatf(
                "bytes_per_cycle=%.3f floor=%.1f%s window_cycles=%0d window_ars=%0d mean_ars_outstanding=%.2f fetch_port_requests=%0d fetch_port_line_changes=%0d fetch_tag_reads=not_observable_black_box counters_over_window:%s",
                rate,
                bytes_floor,
                snoop_text,
                window_cycles,
                window_ars,
                real'(outstanding_sum) / real'(window_cycles),
                window_fetch_requests,
                window_fetch_lines,
                counter_deltas()
                ));
  endtask

  // LINE ALLOCATION BY REQUESTER
  // Each read burst is credited to the requester (fetch, walk or prefetch probe) whose
  // lookup of the line came first among those of the last AllocationWindow cycles since the
  // line's previous read. The first correct-path use of the line after the read is then
  // charged to that requester. This stands in for the review's coverage definition, which
  // no event counter gives.
  localparam int unsigned AllocationWindow = 32;

  typedef enum int {
    KIND_FETCH,
    KIND_WALK,
    KIND_PREFETCH,
    KIND_UNKNOWN
  } kind_e;

  typedef struct {
    kind_e           kind;
    longint unsigned cycle;
  } lookup_note_t;

  lookup_note_t recent_lookups     [line_addr_t] [     $];
  kind_e        read_kind          [line_addr_t];
  bit           read_used          [line_addr_t];
  int unsigned  uses               [line_addr_t] [kind_e];
  string        line_use_file = "";

  function automatic void note_lookup(line_addr_t line, kind_e kind);
    recent_lookups[line].push_back('{kind: kind, cycle: cycle});
  endfunction

  always @(posedge u_tb.clk) begin
    if (u_tb.rst_n) begin
      if (u_tb.u_dut.fetch_icache_req_valid === 1'b1 && u_tb.u_dut.icache_fetch_req_ready === 1'b1)
        note_lookup(u_tb.u_dut.fetch_icache_req.addr[ChunkAddrWidth-1:1], KIND_FETCH);
      if (u_tb.u_dut.bpu_icache_walk_valid === 1'b1 && u_tb.u_dut.icache_bpu_walk_ready === 1'b1)
        note_lookup(u_tb.u_dut.bpu_icache_walk.line, KIND_WALK);
      if (u_tb.u_dut.pfe_icache_probe_valid === 1'b1 && u_tb.u_dut.icache_pfe_probe_ready === 1'b1)
        note_lookup(u_tb.u_dut.pfe_icache_probe.line, KIND_PREFETCH);
      if (u_tb.ar_valid === 1'b1 && u_tb.ar_ready === 1'b1) begin
        automatic line_addr_t line = line_of(u_tb.ar.addr);
        automatic kind_e kind = KIND_UNKNOWN;
        if (recent_lookups.exists(line)) begin
          foreach (recent_lookups[line][i]) begin
            if (kind == KIND_UNKNOWN && recent_lookups[line][i].cycle + AllocationWindow >= cycle)
              kind = recent_lookups[line][i].kind;
          end
          recent_lookups.delete(line);
        end
        read_kind[line] = kind;
        read_used[line] = 1'b0;
      end
    end
  end

  function automatic void note_line_use(path_inst_t inst);
    line_addr_t line = line_of(u_tb.va_to_pa(inst.pc));
    if (!read_kind.exists(line) || read_used[line]) return;
    read_used[line] = 1'b1;
    if (!uses.exists(line) || !uses[line].exists(read_kind[line])) uses[line][read_kind[line]] = 0;
    uses[line][read_kind[line]]++;
  endfunction

  function automatic string use_totals();
    int unsigned totals[kind_e];
    totals[KIND_FETCH] = 0;
    totals[KIND_WALK] = 0;
    totals[KIND_PREFETCH] = 0;
    totals[KIND_UNKNOWN] = 0;
    foreach (uses[line, kind]) totals[kind] += uses[line][kind];
    return $sformatf(
        "line_uses_fetch=%0d line_uses_walk=%0d line_uses_prefetch=%0d line_uses_unknown=%0d",
        totals[KIND_FETCH],
        totals[KIND_WALK],
        totals[KIND_PREFETCH],
        totals[KIND_UNKNOWN]
    );
  endfunction

  function automatic void write_line_uses();
    int fd;
    if (line_use_file == "") return;
    fd = $fopen(line_use_file, "w");
    foreach (uses[line, kind]) $fdisplay(fd, "%h %s %0d", line, kind.name(), uses[line][kind]);
    $fclose(fd);
  endfunction

  // CORRECT-PATH ACCESSES
  // An access is a run of correct-path instructions in one line, named by the stream index of
  // its first instruction, so both runs of a coverage pair name the same accesses. It takes
  // the latest counted outcome of a fetch lookup of its line from the end of the line's
  // previous access to its own end, from the lookup monitor. Accesses that start while
  // access_window is set go to access_file.
  typedef struct {
    int unsigned index;
    line_addr_t  line;
  } access_t;

  bit              access_window = 1'b0;
  bit              access_open = 1'b0;
  bit              access_recorded;
  access_t         access;
  access_t         window_accesses      [$];
  lookup_outcome_e window_outcomes      [$];
  string           access_file = "";

  function automatic void close_access();
    lookup_outcome_e outcome = LOOKUP_NONE;
    if (!access_open) return;
    if (lookup_outcomes.exists(access.line)) begin
      outcome = lookup_outcomes[access.line];
      lookup_outcomes.delete(access.line);
    end
    if (access_recorded) begin
      window_accesses.push_back(access);
      window_outcomes.push_back(outcome);
    end
    access_open = 1'b0;
  endfunction

  function automatic void note_access(path_inst_t inst);
    line_addr_t line = line_of(u_tb.va_to_pa(inst.pc));
    if (access_open && line == access.line) return;
    close_access();
    access = '{index: inst.index, line: line};
    access_open = 1'b1;
    access_recorded = access_window;
  endfunction

  function automatic string access_totals();
    int unsigned totals[lookup_outcome_e];
    totals[LOOKUP_NONE] = 0;
    totals[LOOKUP_DEMAND_MISS] = 0;
    totals[LOOKUP_PB_HIT] = 0;
    totals[LOOKUP_MERGE] = 0;
    foreach (window_outcomes[i]) totals[window_outcomes[i]]++;
    return $sformatf(
        "accesses=%0d access_demand_misses=%0d access_pb_hits=%0d access_merges=%0d lookup_events_unmatched=%0d",
        window_accesses.size(),
        totals[LOOKUP_DEMAND_MISS],
        totals[LOOKUP_PB_HIT],
        totals[LOOKUP_MERGE],
        lookup_events_unmatched
    );
  endfunction

  function automatic void write_accesses();
    int fd;
    if (access_file == "") return;
    fd = $fopen(access_file, "w");
    foreach (window_accesses[i])
    $fdisplay(
        fd,
        "%0d %h %s",
        window_accesses[i].index,
        window_accesses[i].line,
        window_outcomes[i].name()
    );
    $fclose(fd);
  endfunction

  // PORT TALLIES FOR THE COUNTER CHECKS
  // Events seen at the ports, kept for the last TallyLag edges so that a counter read over
  // APB is compared with the tallies between the event lag and the read itself.
  localparam int unsigned TallyLag = 2;
  localparam int unsigned TallyCount = 10;
  localparam int unsigned TallyBytes = 0;
  localparam int unsigned TallyRedirects = 1;
  localparam int unsigned TallySnoops = 2;
  localparam int unsigned TallyInvalidations = 3;
  localparam int unsigned TallyArs = 4;
  localparam int unsigned TallyCommits = 5;
  localparam int unsigned TallyPrefetchXlateMisses = 6;  // prefetch answers other than OK
  localparam int unsigned TallyRedirectEvents = 7;  // printed only, from sav_top
  localparam int unsigned TallyResteers = 8;  // fetch resteers, from sav_top
  localparam int unsigned TallyPrefetchOffWrites = 9;  // CTRL writes with PREFETCH_EN low

  typedef longint unsigned tally_t[TallyCount];

  tally_t tally = '{default: 0};
  tally_t tally_history         [TallyLag+1] = '{default: '{default: 0}};
  bit     xlate_prefetch        [         $];  // kinds of the accepted translation requests

  always @(posedge u_tb.clk) begin
    if (u_tb.rst_n) begin
      if (u_tb.dec_valid === 1'b1 && u_tb.dec_ready === 1'b1)
        tally[TallyBytes] += 2 * $countones(u_tb.dec_packet.parcel_valid);
      if (u_tb.redirect_valid === 1'b1) tally[TallyRedirects]++;
      if (u_tb.ac_valid === 1'b1 && u_tb.ac_ready === 1'b1) begin
        tally[TallySnoops]++;
        if (u_tb.ac.snoop inside {AcsnoopReadUnique, AcsnoopCleanInvalid, AcsnoopMakeInvalid})
          tally[TallyInvalidations]++;
      end
      if (u_tb.ar_valid === 1'b1 && u_tb.ar_ready === 1'b1) tally[TallyArs]++;
      if (u_tb.commit_valid === 1'b1) tally[TallyCommits]++;
      if (u_tb.u_dut.u_csr.merged_events.redirect === 1'b1) tally[TallyRedirectEvents]++;
      if (u_tb.u_dut.fetch_resteer_valid === 1'b1 && u_tb.redirect_valid !== 1'b1)
        tally[TallyResteers]++;
      if (u_tb.psel === 1'b1 && u_tb.penable === 1'b1 && u_tb.pready === 1'b1 &&
          u_tb.apb_req.write === 1'b1 && u_tb.apb_req.addr == RegCtrl && u_tb.apb_req.wdata[0] == 1'b0)
        tally[TallyPrefetchOffWrites]++;

      // a request may be answered in the cycle it is accepted
      if (u_tb.mmu_req_valid === 1'b1 && u_tb.mmu_req_ready === 1'b1)
        xlate_prefetch.push_back(u_tb.mmu_req.prefetch);
      if (u_tb.mmu_resp_valid === 1'b1 && xlate_prefetch.size() > 0) begin
        if (xlate_prefetch.pop_front() && u_tb.mmu_resp.result != XLATE_OK)
          tally[TallyPrefetchXlateMisses]++;
      end
    end
    for (int lag = TallyLag; lag > 0; lag--) tally_history[lag] = tally_history[lag-1];
    tally_history[0] = tally;
  end

  // Each LO read notes its cycle and the tallies around it.
  longint unsigned        read_cycle[CounterCount];
  tally_t                 read_low  [CounterCount];
  tally_t                 read_high [CounterCount];

  // EVENT COUNTERS OVER APB
  logic            [63:0] counters  [CounterCount];

  task automatic read_counters();
    logic [31:0] low;
    logic [31:0] high;
    // An idle cycle before each transfer keeps PSEL low between them.
    // demand misses, PB hits and merges first, so that they are read closest together
    for (int step = 0; step < CounterCount; step++) begin
      automatic int k = (step + 2) % CounterCount;
      @(posedge u_tb.clk);
      u_tb.apb_read(CounterBase + 12'(8 * k), low);
      read_cycle[k] = cycle;
      read_low[k]   = tally_history[TallyLag];
      read_high[k]  = tally;
      @(posedge u_tb.clk);
      u_tb.apb_read(CounterBase + 12'(8 * k + 4), high);
      counters[k] = {high, low};
    end
  endtask

  // COUNTER CROSS-CHECKS
  // Every read is checked against the counts since reset or since the last CNT_CLEAR:
  // - bytes delivered, redirects, snoops and snoop invalidations equal the bytes decode
  //   took, the redirect cycles, the AC handshakes and the invalidating AC handshakes
  // - cycles between two reads equal the testbench cycles between the two LO reads, within
  //   the one-cycle counting lag
  // - every other event is a single-bit pulse, so each event counter is at most cycles, and
  //   bytes delivered at most 32 per cycle
  // - cycles since a clear are the testbench cycles from the write's access phase to the LO
  //   read, less one for the counting lag and one more when the read data is taken from the
  //   setup phase, which the specification leaves open
  // - demand misses <= ARs + MshrCount, since a fetch miss allocates a demand MSHR whose AR
  //   is on ACE or still waits to go out
  // - demand misses + prefetches issued <= ARs + MSHR merges + MshrCount is printed as waived
  //   when it fails: the prefetch counter counts probes sent to the cache, including those
  //   that find the line held, and the specification does not say which prefetches count
  // - PB hits <= ARs + PbLines + MshrCount, since only the first hit on a line brought by a
  //   read counts, and after a clear the lines read before it can still wait in the PB or in
  //   an MSHR
  // - prefetches dropped <= prefetch translations answered with other than OK
  //   + 3 x redirects + resteers + CTRL writes with PREFETCH_EN low: the engine withdraws at
  //   most one offered probe on each redirect, resteer or switch-off, and a redirect also
  //   drops the L1-I's probes that wait for a retry, at most two
  // - BTB misses and FIFO hits <= BTB lookups
  // - dropped training writes <= commit updates
  // When the two sides of a rule were read at different times, the events of the cycles in
  // between are allowed, one per cycle.
  string counter_names[CounterCount] = '{
      "cycles",
      "bytes",
      "demand_misses",
      "pb_hits",
      "mshr_merges",
      "prefetches_issued",
      "prefetches_dropped",
      "btb_lookups",
      "btb_misses",
      "walks",
      "walk_installs",
      "fifo_hits",
      "snoops",
      "snoop_invalidations",
      "redirects",
      "dropped_training"
  };
  longint unsigned clear_cycle = 0;
  tally_t clear_low = '{default: 0};
  tally_t clear_high = '{default: 0};
  bit cleared = 1'b0;
  bit checked_before = 1'b0;
  logic [63:0] checked_counters[CounterCount];
  longint unsigned checked_cycle[CounterCount];
  bit counters_ok = 1'b1;
  int unsigned counter_checks = 0;
  int unsigned counter_reads = 0;

  // side read later minus side read earlier, zero when the first was read later
  function automatic longint skew(int unsigned later, int unsigned earlier);
    return (read_cycle[later] > read_cycle[earlier]) ? longint'(read_cycle[later] - read_cycle[earlier]) : 0;
  endfunction

  function automatic void expect_rule(bit holds, string rule, ref string failed);
    counter_checks++;
    if (!holds) failed = (failed == "") ? rule : {failed, ",", rule};
  endfunction

  function automatic void expect_tally(int unsigned k, int unsigned t, ref string failed);
    longint low = longint'(read_low[k][t]) - longint'(clear_high[t]);
    longint high = longint'(read_high[k][t]) - longint'(clear_low[t]);
    expect_rule(longint'(counters[k]) >= low && longint'(counters[k]) <= high, $sformatf(
                "%s=%0d_not_in_[%0d,%0d]", counter_names[k], counters[k], low, high), failed);
  endfunction

  function automatic bit check_counters(string when);
    string  failed = "";
    string  waived = "";
    string  values = "";
    longint cycle_error = 0;

    expect_tally(1, TallyBytes, failed);
    expect_tally(12, TallySnoops, failed);
    expect_tally(13, TallyInvalidations, failed);
    expect_tally(14, TallyRedirects, failed);

    // cycles since the previous read, or since the clear when none was read after it
    if (checked_before) begin
      cycle_error = longint'(counters[0] - checked_counters[0]) -
          longint'(read_cycle[0] - checked_cycle[0]);
      expect_rule(cycle_error >= -1 && cycle_error <= 1, $sformatf(
                  "cycles_between_reads_off_by_%0d", cycle_error), failed);
    end else if (cleared) begin
      cycle_error = longint'(counters[0]) - longint'(read_cycle[0] - clear_cycle);
      expect_rule(cycle_error >= -2 && cycle_error <= 0, $sformatf(
                  "cycles_since_clear_off_by_%0d", cycle_error), failed);
    end

    for (int unsigned k = 2; k < CounterCount; k++)
    expect_rule(longint'(counters[k]) <= longint'(counters[0]) + skew(k, 0), $sformatf(
                "%s_over_cycles", counter_names[k]), failed);
    expect_rule(longint'(counters[1]) <= 32 * (longint'(counters[0]) + skew(1, 0)),
                "bytes_over_32_per_cycle", failed);
    expect_rule(
        longint'(counters[2]) <= longint'(read_high[2][TallyArs]) -
                    longint'(clear_low[TallyArs]) + longint'(MshrCount),
        "demand_misses_over_ars", failed);
    if (longint'(counters[2] + counters[5]) > longint'(read_high[5][TallyArs]) -
            longint'(clear_low[TallyArs]) + longint'(counters[4]) + skew(
            5, 4
        ) + longint'(MshrCount))
      waived = "misses_and_prefetches_over_ars_and_merges";
    expect_rule(
        longint'(counters[3]) <= longint'(read_high[3][TallyArs]) - longint'(clear_low[TallyArs]) +
            longint'(PbLines) + longint'(MshrCount),
        "pb_hits_over_ars", failed);
    expect_rule(
        longint'(counters[6]) <= longint'(read_high[6][TallyPrefetchXlateMisses]) -
                    longint'(clear_low[TallyPrefetchXlateMisses]) +
                    3 * (longint'(read_high[6][TallyRedirects]) - longint'(clear_low[TallyRedirects])) +
                    longint'(read_high[6][TallyResteers]) - longint'(clear_low[TallyResteers]) +
                    longint'(read_high[6][TallyPrefetchOffWrites]) -
                    longint'(clear_low[TallyPrefetchOffWrites]),
        "prefetches_dropped_over_translation_misses_redirects_resteers_and_switch_offs", failed);
    expect_rule(longint'(counters[8]) <= longint'(counters[7]) + skew(8, 7),
                "btb_misses_over_lookups", failed);
    expect_rule(longint'(counters[11]) <= longint'(counters[7]) + skew(11, 7),
                "fifo_hits_over_lookups", failed);
    expect_rule(
        longint'(counters[15]) <= longint'(read_high[15][TallyCommits]) -
                    longint'(clear_low[TallyCommits]),
        "dropped_training_over_commits", failed);

    foreach (counters[k]) values = {values, $sformatf(" %s=%0d", counter_names[k], counters[k])};
    $display(
        "INFO %s counter_check %s%s port_bytes=%0d port_redirects=%0d port_snoops=%0d port_snoop_invalidations=%0d port_ars=%0d port_commits=%0d port_prefetch_translation_misses=%0d resteers=%0d prefetch_off_writes=%0d redirect_events_into_csr=%0d cycle_error=%0d checks=%0d failed=%s waived=%s",
        test_name, when, values, read_high[1][TallyBytes] - clear_low[TallyBytes],
        read_high[14][TallyRedirects] - clear_low[TallyRedirects],
        read_high[12][TallySnoops] - clear_low[TallySnoops],
        read_high[13][TallyInvalidations] - clear_low[TallyInvalidations],
        read_high[5][TallyArs] - clear_low[TallyArs],
        read_high[15][TallyCommits] - clear_low[TallyCommits],
        read_high[6][TallyPrefetchXlateMisses] - clear_low[TallyPrefetchXlateMisses],
        read_high[6][TallyResteers] - clear_low[TallyResteers],
        read_high[6][TallyPrefetchOffWrites] - clear_low[TallyPrefetchOffWrites],
        read_high[14][TallyRedirectEvents] - clear_low[TallyRedirectEvents], cycle_error,
        counter_checks, (failed == "") ? "none" : failed, (waived == "") ? "none" : waived);
    counter_checks = 0;
    counter_reads++;
    checked_before = 1'b1;
    checked_counters = counters;
    checked_cycle = read_cycle;
    if (failed != "") counters_ok = 1'b0;
    return failed == "";
  endfunction

  // Reads and checks the counters, with a fail when the program ended during the read.
  task automatic read_and_check_counters(string when);
    bit ended = u_tb.u_backend.done || u_tb.u_backend.hung;
    read_counters();
    void'(check_counters(when));
    if (!ended && (u_tb.u_backend.done || u_tb.u_backend.hung)) begin
      $display("INFO %s counter_check %s the program ended during the read", test_name, when);
      counters_ok = 1'b0;
    end
  endtask

  // The init-done flop may start high from random initial state, so this waits for the one
  // after the reset release, when the testbench's own APB accesses have ended.
  task automatic wait_released_init_done();
    wait (u_tb.post_reset_watch === 1'b1 && u_tb.init_done === 1'b1);
    repeat (2) @(posedge u_tb.clk);
  endtask

  // The make target fails on this line, so the run's own line and figures stay as they were.
  function automatic void report_counter_verdict();
    $display("INFO %s counter_verdict %s reads=%0d", test_name,
             (counters_ok && counter_reads > 0) ? "PASS" : "FAIL", counter_reads);
  endfunction

  task automatic wait_for_tail(int unsigned instructions);
    wait ((u_tb.u_backend.stream.size() > 0 && u_tb.u_backend.stream_index + instructions >=
           u_tb.u_backend.stream.size()) || u_tb.u_backend.done || u_tb.u_backend.hung);
  endtask

  // The counters are read when the second pass starts, once the BTB is warm, and the figures
  // are the differences. CNT_CLEAR is not used because the testbench checks the bytes
  // counter against every byte delivered since reset.
  logic [63:0] start_counters[CounterCount];

  task automatic run_counters();
    foreach (start_counters[k]) start_counters[k] = '0;
    if (loop_head != '0) begin
      wait (head_visits >= 2 || u_tb.u_backend.done || u_tb.u_backend.hung);
      if (head_visits < 2) begin
        report_line(1'b0, "the loop head was never delivered twice");
        return;
      end
      uses.delete();
      access_window = 1'b1;
      read_and_check_counters("window_start");
      start_counters = counters;
    end
    wait ((u_tb.u_backend.stream.size() > 0 && u_tb.u_backend.stream_index + tail_instructions >=
           u_tb.u_backend.stream.size()) || u_tb.u_backend.done || u_tb.u_backend.hung);
    if (u_tb.u_backend.done || u_tb.u_backend.hung) begin
      report_line(1'b0, "the program ended before the counters were read");
      return;
    end
    access_window = 1'b0;
    read_and_check_counters("end");
    foreach (counters[k]) counters[k] -= start_counters[k];
    $display(
        "COUNTERS %s prefetch_en=%0d demand_misses=%0d pb_hits=%0d mshr_merges=%0d prefetches_issued=%0d prefetches_dropped=%0d walks=%0d cycles=%0d bytes=%0d",
        test_name, !u_tb.prefetch_off, counters[2], counters[3], counters[4], counters[5],
        counters[6], counters[9], counters[0], counters[1]);
    wait (u_tb.u_backend.done || u_tb.u_backend.hung);
    write_line_uses();
    close_access();
    write_accesses();
    report_counter_verdict();
    report_line(u_tb.u_backend.done && lookup_events_unmatched == 0, {
                "counters read at the tail loop ", use_totals(), " ", access_totals()});
  endtask

  // COLD BTB
  // A first-seen taken direct branch counts when a correct entry for it was live in the BTB
  // or the FIFO before fetch first requested the chunk holding it, on any path. The entries and requests
  // come from the monitors bound to the BTB and to the top level. The older figure, which
  // counts a branch only when the packet that delivers it carries pred_taken with the right
  // target, is printed beside it for information.
  typedef struct {
    vaddr_t          pc;
    br_type_e        branch_type;
    vaddr_t          target;
    longint unsigned delivered;
    bit              predicted;    // its packet ended with it, pred_taken and the right target
  } first_branch_t;

  first_branch_t first_branches[$];
  bit executed[vaddr_t];
  int unsigned first_taken = 0;
  int unsigned prefilled = 0;
  int unsigned objdump_mismatches = 0;
  int unsigned wrong_targets = 0;
  int unsigned first_taken_cond = 0;
  int unsigned prefilled_cond = 0;
  int unsigned cond_block_ends = 0;  // predicted not taken, but a block ends at the branch
  bit cond_pending = 1'b0;
  vaddr_t cond_pending_next;
  block_id_t cond_pending_block;
  int unsigned early_block_ends = 0;
  int unsigned class_mismatches = 0;
  longint unsigned walk_wait_cycles = 0;
  longint unsigned empty_cycles = 0;
  longint unsigned busy_cycles = 0;

  function automatic void note_first_execution(path_inst_t inst);
    bit taken;
    // a predicted-taken block on the correct path must end at a control transfer
    if (inst.last_in_packet && packet.pred_taken && classify(inst.bits) == BR_NONE)
      early_block_ends++;
    if (executed.exists(inst.pc)) return;
    executed[inst.pc] = 1'b1;
    if (!is_direct(inst.bits) || !inst.next_known) return;
    taken = inst.next_pc != inst.pc + inst.length;
    if (!taken) return;
    first_taken++;
    first_branches.push_back('{pc: inst.pc, branch_type: classify(inst.bits),
                             target: inst.next_pc, delivered: cycle,
                             predicted:
                             inst.last_in_packet
                             &&
                             packet.pred_taken
                             &&
                             packet.pred_target
                             ==
                             sign_extend
                             (
                                 inst.next_pc
                             )
                             });
    if (!u_tb.u_backend.objdump.exists(
            inst.pc
        ) || u_tb.u_backend.objdump[inst.pc].target != inst.next_pc ||
            u_tb.u_backend.objdump[inst.pc].branch_type != classify(
            inst.bits
        ))
      objdump_mismatches++;
    if (packet.branch_class[inst.parcel] != classify(inst.bits)) class_mismatches++;
    if (classify(inst.bits) == BR_COND) begin
      first_taken_cond++;
      if (!packet.pred_taken || !inst.last_in_packet) begin
        if (packet.split_valid && packet.split_index == inst.parcel + inst.length / 2) begin
          cond_block_ends++;
        end else if (inst.last_in_packet) begin
          cond_pending = 1'b1;
          cond_pending_next = vaddr_t'(inst.pc + inst.length);
          cond_pending_block = (packet.split_valid && inst.parcel >= packet.split_index) ?
              block_next(packet.block_id, FtqDepth) : packet.block_id;
        end
      end
    end
    if (inst.last_in_packet && packet.pred_taken) begin
      if (packet.pred_target == sign_extend(inst.next_pc)) begin
        prefilled++;
        if (classify(inst.bits) == BR_COND) prefilled_cond++;
      end else begin
        wrong_targets++;
      end
    end
  endfunction

  // Cycles lost behind walks, seen from outside: decode ready, no packet and no read on ACE.
  always @(posedge u_tb.clk) begin
    if (u_tb.rst_n && int'(u_tb.u_backend.mode) == ModeRun && !u_tb.u_backend.done) begin
      busy_cycles++;
      if (u_tb.u_backend.ready_q && u_tb.dec_valid !== 1'b1) begin
        empty_cycles++;
        if (ars_outstanding == 0 && u_tb.ar_valid !== 1'b1) walk_wait_cycles++;
      end
    end
  end

  // ENTRY CHECK
  // A correct entry starts at S with no other branch in [S, pc), S on the executed path,
  // S + 2 * offset == pc, and the type and target objdump gives for pc.
  localparam int unsigned MaxOffset = 2 ** BranchOffsetWidth - 1;

  bit on_path[vaddr_t];
  int unsigned entry_checked = 0;
  int unsigned entry_correct = 0;
  int unsigned never_requested = 0;
  int unsigned correct_by_source[entry_source_e];
  int unsigned live_wrong = 0;  // an entry live for a valid start, but with other fields
  int unsigned correct_at_delivering = 0;  // live before the last request ahead of delivery
  int unsigned requested_earlier = 0;  // first request of the chunk not the delivering one
  // Branches that miss at the first request but not at the delivering one, split by whether
  // the chunk had already delivered an older correct-path block or only wrong-path fetches.
  int unsigned late_shared_chunk = 0;
  int unsigned late_wrong_path = 0;
  int unsigned predicted_without_entry = 0;  // predicted taken right, no entry live at delivery
  int unsigned entries_off_objdump = 0;

  // Every entry written should describe a branch objdump lists, with its type and target.
  // A walk decodes whole lines, so bytes past the end of the code can give entries that
  // objdump does not list. These are printed and counted, not failed.
  function automatic bit entry_agrees(vaddr_t start, entry_life_t life);
    vaddr_t branch_pc = start + vaddr_t'(2 * life.offset);
    if (!u_tb.u_backend.objdump.exists(branch_pc)) return 1'b0;
    if (u_tb.u_backend.objdump[branch_pc].branch_type != life.branch_type) return 1'b0;
    if (life.branch_type inside {BR_RET, BR_RET_CALL, BR_IND, BR_IND_CALL}) return 1'b1;
    return life.has_target && u_tb.u_backend.objdump[branch_pc].target == life.target;
  endfunction

  function automatic void check_all_entries();
    foreach (btb_lives[start, i]) report_entry(start, btb_lives[start][i]);
    foreach (fifo_lives[start, i]) report_entry(start, fifo_lives[start][i]);
  endfunction

  function automatic void report_entry(vaddr_t start, entry_life_t life);
    if (entry_agrees(start, life)) return;
    entries_off_objdump++;
    if (entries_off_objdump <= 4)
      $display(
          "INFO %s entry off objdump: start %h offset %0d type %s target %h %s cycles %0d to %0d",
          test_name,
          start,
          life.offset,
          life.branch_type.name(),
          life.target,
          life.source.name(),
          life.from_cycle,
          life.until_cycle
      );
  endfunction
  longint unsigned chunk_delivered[chunk_addr_t];  // first correct-path delivery

  function automatic void note_chunk_delivery(path_inst_t inst);
    paddr_t pa = u_tb.va_to_pa(inst.pc);
    chunk_addr_t chunk = pa[PaddrWidth-1:ChunkOffsetWidth];
    if (!chunk_delivered.exists(chunk)) chunk_delivered[chunk] = cycle;
  endfunction

  function automatic entry_source_e correct_source(vaddr_t start, first_branch_t branch,
                                                   longint unsigned request_cycle);
    foreach (btb_lives[start][i]) begin
      if (btb_lives[start][i].from_cycle < request_cycle &&
          btb_lives[start][i].until_cycle >= request_cycle)
        return btb_lives[start][i].source;
    end
    return SOURCE_FIFO;
  endfunction

  function automatic bit any_live(vaddr_t start, longint unsigned request_cycle);
    foreach (btb_lives[start][i])
    if (btb_lives[start][i].from_cycle < request_cycle &&
        btb_lives[start][i].until_cycle >= request_cycle)
      return 1'b1;
    foreach (fifo_lives[start][i])
    if (fifo_lives[start][i].from_cycle < request_cycle &&
        fifo_lives[start][i].until_cycle >= request_cycle)
      return 1'b1;
    return 1'b0;
  endfunction

  // BTB SET PRESSURE
  // Evictions are not seen at the BTB ports. A matched BTB entry is counted as possibly
  // evicted when at least BtbWays other starts of its set were written while it was live.
  localparam int unsigned SetWidth = $clog2(BtbEntries / BtbWays);

  vaddr_t          set_starts           [sav_bpu_pkg::btb_set_t][$];
  longint unsigned set_cycles           [sav_bpu_pkg::btb_set_t][$];
  int unsigned     possibly_evicted = 0;

  function automatic void index_sets();
    foreach (btb_lives[start]) begin
      automatic sav_bpu_pkg::btb_set_t set = sav_bpu_pkg::btb_index(start, SetWidth);
      foreach (btb_lives[start][i]) begin
        set_starts[set].push_back(start);
        set_cycles[set].push_back(btb_lives[start][i].from_cycle);
      end
    end
  endfunction

  function automatic int unsigned set_writes(vaddr_t start, longint unsigned from_cycle,
                                             longint unsigned request_cycle);
    sav_bpu_pkg::btb_set_t set = sav_bpu_pkg::btb_index(start, SetWidth);
    bit others[vaddr_t];
    if (!set_starts.exists(set)) return 0;
    foreach (set_starts[set][i])
    if (set_starts[set][i] != start && set_cycles[set][i] > from_cycle &&
        set_cycles[set][i] < request_cycle)
      others[set_starts[set][i]] = 1'b1;
    return others.num();
  endfunction

  // Returns 1 when a correct entry was live at the request, 2 when only a wrong one was.
  function automatic int entry_at(first_branch_t branch, longint unsigned request_cycle, bit tally);
    bit wrong = 1'b0;
    longint unsigned from_cycle;
    for (int unsigned k = 0; k <= MaxOffset; k++) begin
      automatic vaddr_t start = branch.pc - vaddr_t'(2 * k);
      if (k > 0 && u_tb.u_backend.objdump.exists(start)) break;
      if (!on_path.exists(start)) continue;
      if (live_match(
              btb_lives,
              start,
              branch.pc,
              branch.branch_type,
              branch.target,
              request_cycle,
              from_cycle
          )) begin
        if (tally) begin
          correct_by_source[correct_source(start, branch, request_cycle)]++;
          if (set_writes(start, from_cycle, request_cycle) >= BtbWays) possibly_evicted++;
        end
        return 1;
      end
      if (live_match(
              fifo_lives,
              start,
              branch.pc,
              branch.branch_type,
              branch.target,
              request_cycle,
              from_cycle
          )) begin
        if (tally) correct_by_source[SOURCE_FIFO]++;
        return 1;
      end
      if (any_live(start, request_cycle)) wrong = 1'b1;
    end
    return wrong ? 2 : 0;
  endfunction

  int branch_file = 0;  // one line per branch with +cold_btb_file=<name>

  function automatic void check_entries();
    string name;
    if ($value$plusargs("cold_btb_file=%s", name)) branch_file = $fopen(name, "w");
    foreach (u_tb.u_backend.stream[i]) on_path[u_tb.u_backend.stream[i].pc] = 1'b1;
    index_sets();
    check_all_entries();
    correct_by_source[SOURCE_WALK] = 0;
    correct_by_source[SOURCE_TRAIN] = 0;
    correct_by_source[SOURCE_FIFO] = 0;
    correct_by_source[SOURCE_PROMOTE] = 0;
    foreach (first_branches[b]) begin
      automatic first_branch_t branch = first_branches[b];
      automatic paddr_t pa = u_tb.va_to_pa(branch.pc);
      automatic chunk_addr_t chunk = pa[PaddrWidth-1:ChunkOffsetWidth];
      automatic longint unsigned delivering = 0;
      automatic int first_result;
      entry_checked++;
      if (!first_request.exists(chunk)) begin
        never_requested++;
        continue;
      end
      if (u_tb.u_backend.objdump.exists(branch.pc)) begin
        branch.branch_type = u_tb.u_backend.objdump[branch.pc].branch_type;
        branch.target = u_tb.u_backend.objdump[branch.pc].target;
      end
      first_result = entry_at(branch, first_request[chunk], 1'b1);
      if (first_result == 1) entry_correct++;
      else if (first_result == 2) live_wrong++;

      // the last request of the chunk before delivery, for information
      foreach (chunk_requests[chunk][i])
      if (chunk_requests[chunk][i] < branch.delivered) delivering = chunk_requests[chunk][i];
      if (delivering != first_request[chunk]) requested_earlier++;
      if (branch.predicted && entry_at(branch, branch.delivered, 1'b0) != 1)
        predicted_without_entry++;
      if (entry_at(branch, delivering, 1'b0) == 1) begin
        correct_at_delivering++;
        if (first_result != 1) begin
          if (chunk_delivered.exists(chunk) && chunk_delivered[chunk] < branch.delivered)
            late_shared_chunk++;
          else late_wrong_path++;
        end
      end
      if (branch_file != 0)
        $fdisplay(
            branch_file,
            "%h %0d %0d %0d %0d %0d %0d",
            branch.pc,
            branch.branch_type,
            first_request[chunk],
            delivering,
            branch.delivered,
            first_result,
            entry_at(
                branch, delivering, 1'b0
            )
        );
    end
    if (branch_file != 0) $fclose(branch_file);
  endfunction

  task automatic run_cold_btb();
    real share;
    real prefill;
    bit  ok;
    if (counter_tail != 0) begin
      wait_released_init_done();
      read_and_check_counters("start");
      wait_for_tail(counter_tail);
      if (u_tb.u_backend.done || u_tb.u_backend.hung) begin
        $display("INFO %s counter_check the program ended before the end read", test_name);
        counters_ok = 1'b0;
      end else begin
        read_and_check_counters("end");
      end
    end
    wait (u_tb.u_backend.done || u_tb.u_backend.hung);
    check_entries();
    share = (first_taken == 0) ? 0.0 : real'(prefilled) / real'(first_taken);
    // Fetch reaches a branch with the request that delivers it. A chunk first requested on a
    // wrong path is also reported, as first_request_prefill.
    prefill = (entry_checked == 0) ? 0.0 :
        100.0 * real'(correct_at_delivering) / real'(entry_checked);
    $display(
        "INFO %s packet_figure prefilled_share=%.3f first_seen_taken=%0d prefilled=%0d conditional_first_seen_taken=%0d conditional_prefilled=%0d conditional_block_end_at_branch_not_taken=%0d share_counting_those=%.3f walk_wait_cycles_black_box=%0d empty_cycles=%0d run_mode_cycles=%0d",
        test_name, share, first_taken, prefilled, first_taken_cond, prefilled_cond, cond_block_ends,
        (first_taken == 0) ? 0.0 : real'(prefilled + cond_block_ends) / real'(first_taken),
        walk_wait_cycles, empty_cycles, busy_cycles);
    $display(
        "INFO %s entries btb_writes=%0d btb_invalidations=%0d fifo_pushes=%0d fifo_overwrites=%0d promotions=%0d correct_from_walk_install=%0d correct_from_training=%0d correct_from_fifo=%0d correct_from_promotion=%0d btb_matches_possibly_evicted=%0d live_but_wrong=%0d walk_active_cycles=%0d chunk_requested_before_delivering_request=%0d correct_before_delivering_request=%0d share_before_delivering_request=%.3f late_after_older_block_of_chunk=%0d late_after_wrong_path_request=%0d predicted_without_live_entry=%0d entries_disagreeing_with_objdump=%0d",
        test_name, btb_writes, btb_invalidations, fifo_pushes, fifo_overwrites, promotions,
        correct_by_source[SOURCE_WALK], correct_by_source[SOURCE_TRAIN],
        correct_by_source[SOURCE_FIFO], correct_by_source[SOURCE_PROMOTE], possibly_evicted,
        live_wrong, walk_cycles, requested_earlier, correct_at_delivering,
        (entry_checked == 0) ? 0.0 : real'(correct_at_delivering) / real'(entry_checked),
        late_shared_chunk, late_wrong_path, predicted_without_entry, entries_off_objdump);
    ok = entry_checked != 0 && prefill >= 100.0 * share_floor && never_requested == 0 &&
        entry_checked == first_taken && objdump_mismatches == 0 && class_mismatches == 0 &&
        wrong_targets == 0 && early_block_ends == 0;
    if (counter_tail != 0) report_counter_verdict();
    report_line(ok, $sformatf(
                "cold_btb_prefill=%.1f%% floor=%.0f%% first_seen_taken_direct=%0d correct_entry_before_delivering_request=%0d first_request_prefill=%.1f%% fetch_cycles_lost_behind_walks=%0d never_requested=%0d wrong_targets=%0d early_block_ends=%0d objdump_mismatches=%0d class_mismatches=%0d",
                prefill,
                100.0 * share_floor,
                entry_checked,
                correct_at_delivering,
                (entry_checked == 0) ? 0.0 : 100.0 * real'(entry_correct) / real'(entry_checked),
                walk_lost_cycles,
                never_requested,
                wrong_targets,
                early_block_ends,
                objdump_mismatches,
                class_mismatches
                ));
  endtask

  // SNOOP FLOOD
  // Every cycle offers a snoop to a line of a page that no program uses.
  localparam paddr_t FloodBase = paddr_t'(48'h0000_7000_0000);

  task automatic run_flood();
    for (int i = 0; i < 512; i++) u_tb.u_llc.snoop_pool.push_back(FloodBase + paddr_t'(64 * i));
    u_tb.u_llc.snoop_bias_permille = 0;
    u_tb.u_llc.snoop_permille = flood;
    run_sequential(1'b1);
    u_tb.u_llc.snoop_permille = 0;
  endtask

  // DECODE STALL
  task automatic run_stall();
    longint unsigned before_bytes;
    longint unsigned stall_end;
    longint unsigned recovered_at = 0;
    longint unsigned history          [$];
    real             before_rate;
    bit              recovered = 1'b0;
    bit              ok;
    wait (head_visits >= 2 || u_tb.u_backend.done || u_tb.u_backend.hung);
    wait (correct_bytes >= stall_after_bytes || u_tb.u_backend.done || u_tb.u_backend.hung);
    if (u_tb.u_backend.done || u_tb.u_backend.hung) begin
      report_line(1'b0, "the program ended before the stall");
      return;
    end
    // rate over the 1,000 cycles before the stall
    before_bytes = correct_bytes;
    repeat (1000) @(posedge u_tb.clk);
    before_rate = real'(correct_bytes - before_bytes) / 1000.0;
    u_tb.u_backend.ready_permille = 0;
    repeat (stall_cycles) @(posedge u_tb.clk);
    u_tb.u_backend.ready_permille = 1000;
    stall_end = cycle;
    // first window of recovery_window cycles at 90% of that rate
    history.push_back(correct_bytes);
    while (!recovered && cycle < stall_end + 50 * recovery_bound && !u_tb.u_backend.done) begin
      @(posedge u_tb.clk);
      history.push_back(correct_bytes);
      if (history.size() > recovery_window) begin
        if (real'(history[$] - history[$-recovery_window]) >=
            0.9 * before_rate * real'(recovery_window)) begin
          recovered = 1'b1;
          recovered_at = cycle - recovery_window - stall_end;
        end
      end
    end
    wait (u_tb.u_backend.done || u_tb.u_backend.hung);
    ok = recovered && recovered_at <= recovery_bound && lines_over_limit == 0 &&
        u_tb.u_backend.done;
    report_line(ok, $sformatf(
                "rate_before=%.3f recovered=%0d recovery_cycles=%0d bound=%0d window=%0d lines_read_over_%0d=%0d worst_line_reads=%0d",
                before_rate,
                recovered,
                recovered ? recovered_at : -1,
                recovery_bound,
                recovery_window,
                max_reads_per_line,
                lines_over_limit,
                worst_line_reads
                ));
  endtask

  // READS PER LINE AROUND A STALL
  // The window runs from reads_before cycles before the stall to reads_after cycles after its
  // end, or up to reads_until_bytes correct-path bytes when that is set, inside the second
  // pass, and a line may be read once in it. A stall of 0 cycles only marks the point. The
  // stall point is drawn from the seed within stall_spread bytes, because the outcome depends
  // on which lines are in flight when the stall starts.
  int unsigned     reads_before = 2500;
  int unsigned     reads_after = 1500;
  longint unsigned reads_until_bytes = 0;
  int unsigned     stall_spread = 0;
  bit              require_no_walks = 1'b0;

  // Each AR is credited to the first lookup of its line in the AllocationWindow cycles before
  // it, or else to the line's latest lookup.
  typedef struct {
    longint unsigned cycle;
    kind_e           kind;
  } line_read_t;

  line_read_t      line_reads     [line_addr_t] [$];
  lookup_note_t    line_lookups   [line_addr_t] [$];
  longint unsigned walk_cycles    [          $];
  longint unsigned redirect_cycles[          $];

  function automatic void note_line_lookup(line_addr_t line, kind_e kind);
    line_lookups[line].push_back('{kind: kind, cycle: cycle});
    while (line_lookups[line].size() > 1 && line_lookups[line][0].cycle + AllocationWindow < cycle)
    begin
      void'(line_lookups[line].pop_front());
    end
  endfunction

  function automatic kind_e read_requester(line_addr_t line);
    if (!line_lookups.exists(line)) return KIND_UNKNOWN;
    foreach (line_lookups[line][i]) begin
      if (line_lookups[line][i].cycle + AllocationWindow >= cycle)
        return line_lookups[line][i].kind;
    end
    return line_lookups[line][$].kind;
  endfunction

  function automatic string kind_name(kind_e kind);
    case (kind)
      KIND_FETCH: return "fetch";
      KIND_WALK: return "walk";
      KIND_PREFETCH: return "prefetch";
      default: return "unknown";
    endcase
  endfunction

  always @(posedge u_tb.clk) begin
    if (u_tb.rst_n) begin
      if (u_tb.ar_valid === 1'b1 && u_tb.ar_ready === 1'b1) begin
        automatic line_addr_t line = line_of(u_tb.ar.addr);
        line_reads[line].push_back('{cycle: cycle, kind: read_requester(line)});
        line_lookups.delete(line);
      end
      if (u_tb.u_dut.fetch_icache_req_valid === 1'b1 && u_tb.u_dut.icache_fetch_req_ready === 1'b1)
        note_line_lookup(u_tb.u_dut.fetch_icache_req.addr[ChunkAddrWidth-1:1], KIND_FETCH);
      if (u_tb.u_dut.bpu_icache_walk_valid === 1'b1 && u_tb.u_dut.icache_bpu_walk_ready === 1'b1)
      begin
        note_line_lookup(u_tb.u_dut.bpu_icache_walk.line, KIND_WALK);
        walk_cycles.push_back(cycle);
      end
      if (u_tb.u_dut.pfe_icache_probe_valid === 1'b1 && u_tb.u_dut.icache_pfe_probe_ready === 1'b1)
        note_line_lookup(u_tb.u_dut.pfe_icache_probe.line, KIND_PREFETCH);
      if (u_tb.u_backend.redirect_valid_o === 1'b1) redirect_cycles.push_back(cycle);
    end
  end

  typedef struct {
    longint unsigned again;   // cycle of the second AR in the window
    line_addr_t      line;
    string           cycles;
  } reread_t;

  task automatic run_reads();
    longint unsigned stall_bytes = stall_after_bytes;
    longint unsigned lap_start;
    longint unsigned stall_start;
    longint unsigned stall_end;
    longint unsigned first;
    longint unsigned last;
    int unsigned lines_read = 0;
    int unsigned window_reads = 0;
    int unsigned walks = 0;
    int unsigned redirects = 0;
    int unsigned first_reads[KIND_UNKNOWN+1] = '{default: 0};  // lines read again, by first AR
    line_read_t reads[$];
    reread_t rereads[$];
    string problem = "";

    wait (head_visits >= 2 || u_tb.u_backend.done || u_tb.u_backend.hung);
    lap_start = cycle;
    if (stall_spread != 0) stall_bytes += $urandom % stall_spread;
    wait (correct_bytes >= stall_bytes || u_tb.u_backend.done || u_tb.u_backend.hung);
    stall_start = cycle;
    if (stall_cycles != 0) begin
      u_tb.u_backend.ready_permille = 0;
      repeat (stall_cycles) @(posedge u_tb.clk);
      u_tb.u_backend.ready_permille = 1000;
    end
    stall_end = cycle;
    while ((reads_until_bytes != 0 ? correct_bytes < reads_until_bytes :
            cycle <= stall_end + reads_after) && !u_tb.u_backend.done && !u_tb.u_backend.hung)
      @(posedge u_tb.clk);

    first = (stall_start > reads_before) ? stall_start - reads_before : 0;
    last  = cycle;
    if (head_visits < 2) problem = "the loop head was never delivered twice";
    else if (first < lap_start) problem = "the window opens before the second pass";
    else if (u_tb.u_backend.done || u_tb.u_backend.hung)
      problem = "the program ended in the window";
    else if (head_visits > 2) problem = "the window reaches the third pass";
    if (problem != "") begin
      report_line(1'b0, problem);
      return;
    end

    // ARs of each line in the window
    foreach (line_reads[line]) begin
      reads.delete();
      foreach (line_reads[line][i]) begin
        if (line_reads[line][i].cycle >= first && line_reads[line][i].cycle <= last)
          reads.push_back(line_reads[line][i]);
      end
      if (reads.size() == 0) continue;
      lines_read++;
      window_reads += reads.size();
      if (reads.size() > 1) begin
        automatic string text = "";
        foreach (reads[i]) begin
          if (i != 0) text = {text, ", "};
          text = {text, $sformatf("%0d (%s)", reads[i].cycle, kind_name(reads[i].kind))};
        end
        rereads.push_back('{again: reads[1].cycle, line: line, cycles: text});
        first_reads[reads[0].kind]++;
      end
    end
    foreach (walk_cycles[i]) begin
      if (walk_cycles[i] >= first && walk_cycles[i] <= last) walks++;
    end
    foreach (redirect_cycles[i]) begin
      if (redirect_cycles[i] >= first && redirect_cycles[i] <= last) redirects++;
    end

    // first lines read again, in the order of their second AR
    rereads.sort with (item.again);
    foreach (rereads[i]) begin
      if (i == 8) break;
      $display("INFO %s line %h read again in the window, ARs at cycles (requester) %s", test_name,
               {rereads[i].line, 6'd0}, rereads[i].cycles);
    end

    report_line(rereads.size() == 0 && lines_read > 0 && (!require_no_walks || walks == 0),
                $sformatf(
                "window=%0d-%0d pass_start=%0d stall_bytes=%0d stall=%0d-%0d lines_read=%0d ars=%0d lines_read_again=%0d first_ar_by_fetch=%0d first_ar_by_walk=%0d first_ar_by_prefetch=%0d walks=%0d redirects=%0d",
                first,
                last,
                lap_start,
                stall_bytes,
                stall_start,
                stall_end,
                lines_read,
                window_reads,
                rereads.size(),
                first_reads[KIND_FETCH],
                first_reads[KIND_WALK],
                first_reads[KIND_PREFETCH],
                walks,
                redirects
                ));
  endtask

  // CODE REWRITE
  // The jump must have been predicted taken from the BTB before the rewrite, or the stale
  // entry never meets the new instruction.
  int unsigned rewrite_deliveries = 0;
  int unsigned jump_predictions = 0;
  int unsigned jump_deliveries = 0;

  function automatic void note_rewrite(path_inst_t inst);
    if (rewrite_pc == '0 || inst.pc != rewrite_pc) return;
    if (inst.length == 4) begin
      rewrite_deliveries++;
    end else begin
      jump_deliveries++;
      if (inst.last_in_packet && packet.pred_taken && packet.pred_target == sign_extend(
              inst.next_pc
          ))
        jump_predictions++;
    end
  endfunction

  task automatic run_rewrite();
    wait (u_tb.u_backend.done || u_tb.u_backend.hung);
    report_line(u_tb.u_backend.done && rewrite_deliveries > 0 && jump_predictions > 0, $sformatf(
                "jump_deliveries=%0d jump_predicted_taken=%0d rewritten_deliveries=%0d fences=%0d",
                jump_deliveries,
                jump_predictions,
                rewrite_deliveries,
                u_tb.u_backend.fences
                ));
  endtask

  // REGISTER TRAFFIC WHILE A PROGRAM RUNS
  // PREFETCH_EN is written off and on twice, THROTTLE to 0, 1, 8 and 15, and the counters
  // are cleared once, in a random order with random gaps. Each write is read back. Decode is
  // held off around the clear so that the bytes counter and the testbench byte count restart
  // together, because the testbench compares them at the end of the run.
  localparam logic [ApbAddrWidth-1:0] RegThrottle = 12'h008;
  localparam int unsigned ThrottleMax = 8;

  typedef enum int {
    WRITE_PREFETCH_OFF,
    WRITE_PREFETCH_ON,
    WRITE_THROTTLE,
    WRITE_CLEAR
  } csr_write_e;

  typedef struct {
    csr_write_e  kind;
    logic [31:0] value;
  } csr_write_t;

  int unsigned        csr_gap_min = 300;
  int unsigned        csr_gap_max = 5000;
  int unsigned        csr_writes = 0;
  int unsigned        readback_errors = 0;
  bit                 prefetch_enable = 1'b1;
  logic        [31:0] throttle = 32'd4;

  task automatic read_back();
    logic [31:0] data;
    @(posedge u_tb.clk);
    u_tb.apb_read(RegCtrl, data);
    if (data != {31'd0, prefetch_enable}) begin
      readback_errors++;
      $display("%0d CTRL reads %h, expected %h", cycle, data, {31'd0, prefetch_enable});
    end
    @(posedge u_tb.clk);
    u_tb.apb_read(RegThrottle, data);
    if (data != throttle) begin
      readback_errors++;
      $display("%0d THROTTLE reads %h, expected %h", cycle, data, throttle);
    end
  endtask

  task automatic clear_counters();
    int unsigned ready_permille = u_tb.u_backend.ready_permille;
    u_tb.u_backend.ready_permille = 0;
    repeat (3) @(posedge u_tb.clk);
    u_tb.apb_write(RegCtrl, {30'd0, 1'b1, prefetch_enable});
    clear_cycle = cycle;
    clear_low = tally_history[TallyLag];
    clear_high = tally;
    cleared = 1'b1;
    checked_before = 1'b0;
    u_tb.u_backend.bytes_since_reset = 0;
    u_tb.u_backend.ready_permille = ready_permille;
  endtask

  task automatic run_csr_traffic();
    csr_write_t         writes          [           $];
    logic        [63:0] after_clear     [CounterCount];
    bit                 keeps_counting;
    int unsigned        prefetch_writes;
    if ($value$plusargs("csr_gap_min=%d", csr_gap_min)) begin
    end
    if ($value$plusargs("csr_gap_max=%d", csr_gap_max)) begin
    end
    repeat (2) begin
      writes.push_back('{kind: WRITE_PREFETCH_OFF, value: 32'd0});
      writes.push_back('{kind: WRITE_PREFETCH_ON, value: 32'd1});
    end
    writes.push_back('{kind: WRITE_THROTTLE, value: 32'd0});
    writes.push_back('{kind: WRITE_THROTTLE, value: 32'd1});
    writes.push_back('{kind: WRITE_THROTTLE, value: 32'd8});
    writes.push_back('{kind: WRITE_THROTTLE, value: 32'd15});
    writes.push_back('{kind: WRITE_CLEAR, value: 32'd0});
    writes.shuffle();

    // PREFETCH_EN slots alternate, so that every write changes it
    prefetch_writes = 0;
    foreach (writes[i]) begin
      if (writes[i].kind inside {WRITE_PREFETCH_OFF, WRITE_PREFETCH_ON}) begin
        writes[i].kind  = prefetch_writes[0] ? WRITE_PREFETCH_ON : WRITE_PREFETCH_OFF;
        writes[i].value = {31'd0, prefetch_writes[0]};
        prefetch_writes++;
      end
    end
    wait_released_init_done();

    read_and_check_counters("start");
    foreach (writes[i]) begin
      repeat (csr_gap_min + $urandom % (csr_gap_max - csr_gap_min + 1)) @(posedge u_tb.clk);
      if (u_tb.u_backend.done || u_tb.u_backend.hung) break;
      case (writes[i].kind)
        WRITE_PREFETCH_OFF, WRITE_PREFETCH_ON: begin
          prefetch_enable = writes[i].value[0];
          u_tb.apb_write(RegCtrl, writes[i].value);
        end
        WRITE_THROTTLE: begin
          throttle = (writes[i].value > ThrottleMax) ? ThrottleMax : writes[i].value;
          u_tb.apb_write(RegThrottle, writes[i].value);
        end
        default: begin
          read_and_check_counters("before_clear");
          clear_counters();
          read_and_check_counters("after_clear");
          after_clear = counters;
        end
      endcase
      $display("%0d %s %0d written", cycle, writes[i].kind.name(), writes[i].value);
      read_back();
      csr_writes++;
    end

    wait_for_tail(counter_tail);
    if (u_tb.u_backend.done || u_tb.u_backend.hung) begin
      $display("INFO %s counter_check the program ended before the end read", test_name);
      counters_ok = 1'b0;
    end else begin
      read_and_check_counters("end");
    end

    // every counter that moved after the clear moved on, and the run delivered past it
    keeps_counting = cleared && counters[0] > after_clear[0] && counters[1] > after_clear[1] &&
        counters[7] > after_clear[7];
    foreach (counters[k]) if (counters[k] < after_clear[k]) keeps_counting = 1'b0;
    wait (u_tb.u_backend.done || u_tb.u_backend.hung);
    report_line(
        u_tb.u_backend.done && csr_writes == writes.size() && readback_errors == 0 &&
                    counters_ok && keeps_counting,
        $sformatf(
        "csr_writes=%0d of %0d readback_errors=%0d counters_ok=%0d keeps_counting_after_clear=%0d",
        csr_writes,
        writes.size(),
        readback_errors,
        counters_ok,
        keeps_counting
        ));
  endtask

  // BLOCK RATE
  // A packet whose block ID differs from the last block seen at decode begins a block, and a
  // split begins its successor.
  longint unsigned decode_blocks = 0;
  block_id_t       decode_last_block;
  bit              decode_block_known = 1'b0;

  always @(posedge u_tb.clk) begin
    if (!u_tb.rst_n) begin
      decode_block_known = 1'b0;
    end else if (u_tb.dec_valid === 1'b1 && u_tb.dec_ready === 1'b1 && $countones(
            u_tb.dec_packet.parcel_valid
        ) != 0) begin
      if (!decode_block_known || u_tb.dec_packet.block_id != decode_last_block) decode_blocks++;
      decode_last_block  = u_tb.dec_packet.block_id;
      decode_block_known = 1'b1;
      if (u_tb.dec_packet.split_valid) begin
        decode_blocks++;
        decode_last_block = block_next(u_tb.dec_packet.block_id, FtqDepth);
      end
    end
  end

  typedef struct {
    int unsigned blocks;
    int unsigned taken;
    int unsigned bytes;
    int unsigned packets;
    int unsigned cycles;
  } lap_t;

  // One lap of the reference stream, from the second visit of the loop head to the third,
  // under the specification's limits. The BPU predicts one block per cycle and loses one
  // cycle after each predicted-taken branch. A packet holds whole instructions, at most
  // 32 bytes and two blocks, and nothing after a taken branch. Packets are packed greedily,
  // which gives the fewest for these rules.
  function automatic lap_t ideal_lap();
    lap_t        lap = '{default: 0};
    int          first = -1;
    int          last = -1;
    int unsigned visits = 0;
    int          index;
    foreach (u_tb.u_backend.stream[i]) begin
      if (u_tb.u_backend.stream[i].pc == loop_head) begin
        visits++;
        if (visits == 2) first = i;
        if (visits == 3) begin
          last = i;
          break;
        end
      end
    end
    if (last < 0) return lap;

    index = first;
    while (index < last) begin
      int unsigned packet_bytes = 0;
      int unsigned block_ends = 0;
      lap.packets++;
      while (index < last) begin
        automatic stream_entry_t inst = u_tb.u_backend.stream[index];
        automatic bit taken = u_tb.u_backend.stream[index+1].pc != inst.pc + inst.length;
        if (packet_bytes + inst.length > ChunkBytes) break;
        packet_bytes += inst.length;
        lap.bytes += inst.length;
        index++;
        if (classify(inst.bits) != BR_NONE) begin
          lap.blocks++;
          block_ends++;
          if (taken) lap.taken++;
          if (taken || block_ends == 2) break;
        end
      end
    end
    lap.cycles = lap.blocks + lap.taken;
    if (lap.packets > lap.cycles) lap.cycles = lap.packets;
    return lap;
  endfunction

  // Counters of the block-rate window: each LO read notes the port tallies around it.
  localparam int unsigned RateCounters = 5;
  localparam int unsigned RateCounterIndex[RateCounters] = '{0, 1, 7, 8, 14};

  task automatic read_rate_counters(output logic [63:0] values[RateCounters],
                                    output longint unsigned bytes_low,
                                    output longint unsigned bytes_high);
    logic [31:0] low;
    logic [31:0] high;
    foreach (RateCounterIndex[i]) begin
      @(posedge u_tb.clk);
      u_tb.apb_read(CounterBase + 12'(8 * RateCounterIndex[i]), low);
      if (RateCounterIndex[i] == 1) begin
        bytes_low  = tally_history[TallyLag][TallyBytes];
        bytes_high = tally[TallyBytes];
      end
      @(posedge u_tb.clk);
      u_tb.apb_read(CounterBase + 12'(8 * RateCounterIndex[i] + 4), high);
      values[i] = {high, low};
    end
  endtask

  task automatic run_block_rate();
    lap_t                   lap = ideal_lap();
    logic            [63:0] start_values        [RateCounters];
    logic            [63:0] end_values          [RateCounters];
    longint unsigned        start_bytes_low;
    longint unsigned        start_bytes_high;
    longint unsigned        end_bytes_low;
    longint unsigned        end_bytes_high;
    longint unsigned        start_blocks;
    longint unsigned        start_bytes;
    longint unsigned        start_cycle;
    longint unsigned        counter_cycles;
    longint unsigned        counter_bytes;
    real                    ideal_blocks;
    real                    ideal_bytes;
    real                    blocks_rate;
    real                    bytes_rate;
    bit                     counter_agrees;
    bit                     ok;
    longint unsigned        ftq_entry_sum = 0;
    longint unsigned        ftq_full_cycles = 0;
    int unsigned            ftq_span;
    int unsigned            ftq_entries;
    real                    ftq_mean;

    if (lap.cycles == 0) begin
      report_line(1'b0, "the reference stream holds fewer than three visits of the loop head");
      return;
    end
    ideal_blocks = real'(lap.blocks) / real'(lap.cycles);
    ideal_bytes  = real'(lap.bytes) / real'(lap.cycles);

    wait (head_visits > warmup_laps || u_tb.u_backend.done || u_tb.u_backend.hung);
    if (head_visits <= warmup_laps) begin
      report_line(1'b0, $sformatf("the loop ran fewer than %0d laps", warmup_laps + 1));
      return;
    end
    read_rate_counters(start_values, start_bytes_low, start_bytes_high);
    @(posedge u_tb.clk);
    start_blocks = decode_blocks;
    start_bytes = correct_bytes;
    start_cycle = cycle;
    // FTQ entries in use, from the push of a block to its last commit update
    ftq_span = 1 << $bits(u_tb.u_dut.u_ftq.tail_q);
    repeat (window_cycles) begin
      @(posedge u_tb.clk);
      ftq_entries = (int'(u_tb.u_dut.u_ftq.tail_q) + ftq_span - int'(u_tb.u_dut.u_ftq.commit_q)) %
          ftq_span;
      ftq_entry_sum += ftq_entries;
      if (ftq_entries == ftq_span / 2) ftq_full_cycles++;
      if (u_tb.u_backend.done) break;
    end
    if (cycle - start_cycle < window_cycles) begin
      report_line(1'b0, $sformatf("program ended %0d cycles into the window", cycle - start_cycle));
      return;
    end
    blocks_rate = real'(decode_blocks - start_blocks) / real'(window_cycles);
    bytes_rate  = real'(correct_bytes - start_bytes) / real'(window_cycles);
    ftq_mean    = real'(ftq_entry_sum) / real'(window_cycles);
    read_rate_counters(end_values, end_bytes_low, end_bytes_high);

    // bytes counter against the bytes decode took between its two LO reads
    counter_cycles = end_values[0] - start_values[0];
    counter_bytes = end_values[1] - start_values[1];
    counter_agrees = counter_bytes >= end_bytes_low - start_bytes_high &&
        counter_bytes <= end_bytes_high - start_bytes_low;

    ok = blocks_rate >= rate_share * ideal_blocks && bytes_rate >= rate_share * ideal_bytes &&
        counter_agrees;
    report_line(ok, $sformatf(
                "blocks_per_cycle=%.3f ideal=%.3f floor=%.3f bytes_per_cycle=%.2f ideal=%.2f floor=%.2f counter_bytes_per_cycle=%.2f counter_agrees=%0d btb_lookups_per_cycle=%.3f btb_misses=%0d redirects=%0d window_cycles=%0d lap_blocks=%0d lap_taken=%0d lap_bytes=%0d lap_packets=%0d lap_cycles=%0d ftq_entries=%.2f ftq_full_share=%.3f ftq_hold_cycles=%.2f",
                blocks_rate,
                ideal_blocks,
                rate_share * ideal_blocks,
                bytes_rate,
                ideal_bytes,
                rate_share * ideal_bytes,
                real'(counter_bytes) / real'(counter_cycles),
                counter_agrees,
                real'(end_values[2] - start_values[2]) / real'(counter_cycles),
                end_values[3] - start_values[3],
                end_values[4] - start_values[4],
                window_cycles,
                lap.blocks,
                lap.taken,
                lap.bytes,
                lap.packets,
                lap.cycles,
                ftq_mean,
                real'(ftq_full_cycles) / real'(window_cycles),
                ftq_mean / blocks_rate
                ));
  endtask

  // PREFETCH ALONG A JUMP CHAIN
  // Counters 2 (demand misses) and 5 (prefetches issued) are read at the edges of
  // chain_windows windows of chain_window cycles, the first starting chain_start cycles after
  // the reset release. The run fails only when it cannot measure. The gate compares the
  // prefetch-on run with the prefetch-off run (chain_figure.py).
  int unsigned     chain_start = 2000;
  int unsigned     chain_window = 1000;
  int unsigned     chain_windows = 12;
  longint unsigned release_cycle = 0;

  task automatic read_counter(input int unsigned k, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    @(posedge u_tb.clk);
    u_tb.apb_read(CounterBase + 12'(8 * k), low);
    @(posedge u_tb.clk);
    u_tb.apb_read(CounterBase + 12'(8 * k + 4), high);
    value = {high, low};
  endtask

  task automatic run_chain();
    logic        [63:0] issued           [$];
    logic        [63:0] misses           [$];
    logic        [63:0] value;
    logic        [31:0] ctrl;
    logic        [31:0] depth;
    string              issued_text = "";
    string              misses_text = "";
    int unsigned        rising = 0;
    bit                 ended = 1'b0;
    if ($value$plusargs("chain_start=%d", chain_start)) begin
    end
    if ($value$plusargs("chain_window=%d", chain_window)) begin
    end
    if ($value$plusargs("chain_windows=%d", chain_windows)) begin
    end
    wait_released_init_done();
    @(posedge u_tb.clk);
    u_tb.apb_read(RegCtrl, ctrl);
    @(posedge u_tb.clk);
    u_tb.apb_read(RegThrottle, depth);
    for (int unsigned w = 0; w <= chain_windows; w++) begin
      while (cycle < release_cycle + chain_start + w * chain_window) @(posedge u_tb.clk);
      if (u_tb.u_backend.done || u_tb.u_backend.hung) begin
        ended = 1'b1;
        break;
      end
      read_counter(5, value);
      issued.push_back(value);
      read_counter(2, value);
      misses.push_back(value);
    end
    if (ended) begin
      report_line(1'b0, $sformatf(
                  "the program ended %0d cycles after the reset release", cycle - release_cycle));
      return;
    end
    for (int unsigned w = 0; w < chain_windows; w++) begin
      if (issued[w+1] > issued[w]) rising++;
      issued_text = {issued_text, (w == 0) ? "" : ",", $sformatf("%0d", issued[w+1] - issued[w])};
      misses_text = {misses_text, (w == 0) ? "" : ",", $sformatf("%0d", misses[w+1] - misses[w])};
    end
    $display(
        "CHAIN %s prefetch_en=%0d throttle_depth=%0d window=%0d-%0d issued=%0d demand_misses=%0d windows=%0d windows_with_prefetches=%0d issued_per_window=%s misses_per_window=%s",
        test_name, ctrl[0], depth, chain_start, chain_start + chain_windows * chain_window,
        issued[chain_windows] - issued[0], misses[chain_windows] - misses[0], chain_windows,
        rising, issued_text, misses_text);
    report_line(1'b1, $sformatf(
                "measured over cycles %0d to %0d after the reset release",
                chain_start,
                chain_start + chain_windows * chain_window
                ));
  endtask

  // REPORT
  function automatic void report_line(bit ok, string figures);
    int unsigned errors = tb_errors();
    if (reported) return;
    reported = 1'b1;
    $display("%s %s %s tb_errors=%0d", (ok && errors == 0) ? "PASS" : "FAIL", test_name, figures,
             errors);
  endfunction

  final begin
    if (!reported) $display("FAIL %s no measurement was reported", test_name);
  end

  initial begin
    logic [63:0] address;
    if (!$value$plusargs("target=%s", target)) target = "";
    if (!$value$plusargs("test=%s", test_name)) test_name = target;
    if ($value$plusargs("window_cycles=%d", window_cycles)) begin
    end
    if ($value$plusargs("bytes_floor=%f", bytes_floor)) begin
    end
    if ($value$plusargs("share_floor=%f", share_floor)) begin
    end
    if ($value$plusargs("tail_instructions=%d", tail_instructions)) begin
    end
    if ($value$plusargs("counter_tail=%d", counter_tail)) begin
    end
    if ($value$plusargs("stall_cycles=%d", stall_cycles)) begin
    end
    if ($value$plusargs("stall_after_bytes=%d", stall_after_bytes)) begin
    end
    if ($value$plusargs("recovery_bound=%d", recovery_bound)) begin
    end
    if ($value$plusargs("max_reads_per_line=%d", max_reads_per_line)) begin
    end
    if ($value$plusargs("flood_permille=%d", flood)) begin
    end
    if ($value$plusargs("count_reads_until_bytes=%d", count_reads_until_bytes)) begin
    end
    if ($value$plusargs("reads_before=%d", reads_before)) begin
    end
    if ($value$plusargs("reads_after=%d", reads_after)) begin
    end
    if ($value$plusargs("stall_spread=%d", stall_spread)) begin
    end
    if ($value$plusargs("reads_until_bytes=%d", reads_until_bytes)) begin
    end
    if ($test$plusargs("require_no_walks")) require_no_walks = 1'b1;
    if ($value$plusargs("loop_head=%h", address)) loop_head = vaddr_t'(address);
    if ($value$plusargs("rewrite_pc=%h", address)) rewrite_pc = vaddr_t'(address);
    if ($value$plusargs("line_use_file=%s", line_use_file)) begin
    end
    if ($value$plusargs("warmup_laps=%d", warmup_laps)) begin
    end
    if ($value$plusargs("rate_share=%f", rate_share)) begin
    end
    if ($value$plusargs("access_file=%s", access_file)) begin
    end

    // Init-done may start high from random initial state, so the reset release comes first.
    wait (u_tb.post_reset_watch === 1'b1);
    release_cycle = cycle;
    wait (u_tb.init_done === 1'b1);
    case (target)
      "sequential": begin
        run_sequential(1'b0);
        $finish;
      end
      "counters": run_counters();
      "cold_btb": run_cold_btb();
      "flood": begin
        run_flood();
        $finish;
      end
      "stall": run_stall();
      "reads": begin
        run_reads();
        $finish;
      end
      "block_rate": begin
        run_block_rate();
        $finish;
      end
      "rewrite": run_rewrite();
      "csr_traffic": run_csr_traffic();
      "chain": begin
        run_chain();
        $finish;
      end
      default: report_line(1'b0, $sformatf("unknown +target=%s", target));
    endcase
  end

endmodule
