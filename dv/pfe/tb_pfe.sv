// Prefetch engine testbench: FTQ, translation, walk and probe models with the real arbiter.
module tb_pfe;
  import sav_pkg::*;

  localparam int unsigned FtqDepth = 32;
  localparam int unsigned IdCount = 2 * FtqDepth;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned PagesInRegion = 24;
  localparam int unsigned WalkRegionOffset = 64;  // walk pages, apart from the FTQ pages
  localparam int unsigned WalkPages = 4;
  localparam int unsigned WalkLines = 64 * WalkPages - 16;
  localparam int unsigned EligibleCycles = 100;  // walk time after its last depth change
  localparam int unsigned LossyCycles = 64;  // longest wait for a record after an advance
  localparam logic [35:0] PpnMask = 36'h5_a5a5_a5a5;

  // DUT AND ARBITER
  logic              clk;
  logic              rst_n;
  logic              redirect_valid;
  redirect_t         redirect;
  logic              resteer_valid;
  sav_config_t       config_in;
  logic              ftq_valid;
  block_id_t         ftq_id;
  ftq_extent_t       ftq_entry;
  logic              pfe_advance;
  logic              pfe_rewind;
  logic              pfe_write_valid;
  ftq_xlate_write_t  pfe_write;
  logic              walk_active;
  vaddr_t            walk_start;
  logic              pfe_req_valid;
  xlate_req_t        pfe_req;
  logic              pfe_req_ready;
  logic              pfe_resp_valid;
  xlate_resp_t       client_resp;
  logic              probe_valid;
  icache_probe_req_t probe;
  logic              probe_ready;
  logic              pb_full;
  sav_events_t       events;
  logic              fetch_req_valid;
  xlate_req_t        fetch_req;
  logic              fetch_req_ready;
  logic              fetch_resp_valid;
  logic              walk_req_ready;
  logic              walk_resp_valid;
  logic              mmu_req_valid;
  xlate_req_t        mmu_req;
  logic              mmu_req_ready;
  logic              mmu_resp_valid;
  xlate_resp_t       mmu_resp;
  logic              demand_valid;
  vpn_t              demand_vpn;

  sav_pfe #(
      .FtqDepth(FtqDepth)
  ) dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .be_pfe_redirect_valid_i  (redirect_valid),
      .be_pfe_redirect_i        (redirect),
      .fetch_pfe_resteer_valid_i(resteer_valid),
      .csr_pfe_config_i         (config_in),
      .ftq_pfe_valid_i          (ftq_valid),
      .ftq_pfe_id_i             (ftq_id),
      .ftq_pfe_entry_i          (ftq_entry),
      .ftq_pfe_fetch_id_i       (fetch_id),
      .ftq_pfe_tail_id_i        (tail_id),
      .fetch_pfe_progress_i     ('0),
      .pfe_ftq_advance_o        (pfe_advance),
      .pfe_ftq_rewind_o         (pfe_rewind),
      .pfe_ftq_xlate_valid_o    (pfe_write_valid),
      .pfe_ftq_xlate_o          (pfe_write),
      .bpu_pfe_walk_active_i    (walk_active),
      .bpu_pfe_walk_start_i     (walk_start),
      .pfe_xlate_req_valid_o    (pfe_req_valid),
      .pfe_xlate_req_o          (pfe_req),
      .xlate_pfe_req_ready_i    (pfe_req_ready),
      .xlate_pfe_resp_valid_i   (pfe_resp_valid),
      .xlate_pfe_resp_i         (client_resp),
      .xlate_pfe_demand_valid_i (demand_valid),
      .xlate_pfe_demand_vpn_i   (demand_vpn),
      .pfe_icache_probe_valid_o (probe_valid),
      .pfe_icache_probe_o       (probe),
      .icache_pfe_probe_ready_i (probe_ready),
      .icache_pfe_pb_full_i     (pb_full),
      .icache_pfe_demand_miss_i (1'b0),
      .icache_pfe_read_id_i     (fetch_id),
      .pfe_csr_events_o         (events)
  );

  sav_xlate_arb u_arb (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .be_arb_redirect_valid_i  (redirect_valid),
      .fetch_arb_resteer_valid_i(resteer_valid),
      .fetch_arb_req_valid_i    (fetch_req_valid),
      .fetch_arb_req_i          (fetch_req),
      .arb_fetch_req_ready_o    (fetch_req_ready),
      .arb_fetch_resp_valid_o   (fetch_resp_valid),
      .bpu_arb_req_valid_i      (1'b0),
      .bpu_arb_req_i            ('0),
      .arb_bpu_req_ready_o      (walk_req_ready),
      .arb_bpu_resp_valid_o     (walk_resp_valid),
      .pfe_arb_req_valid_i      (pfe_req_valid),
      .pfe_arb_req_i            (pfe_req),
      .arb_pfe_req_ready_o      (pfe_req_ready),
      .arb_pfe_resp_valid_o     (pfe_resp_valid),
      .arb_client_resp_o        (client_resp),
      .arb_pfe_demand_valid_o   (demand_valid),
      .arb_pfe_demand_vpn_o     (demand_vpn),
      .arb_mmu_req_valid_o      (mmu_req_valid),
      .arb_mmu_req_o            (mmu_req),
      .mmu_arb_req_ready_i      (mmu_req_ready),
      .mmu_arb_resp_valid_i     (mmu_resp_valid),
      .mmu_arb_resp_i           (mmu_resp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // KNOBS
  // Each phase sets how often things happen, in percent per cycle (redirects, resteers and
  // walk starts in permille).
  int unsigned push_rate;
  int unsigned fetch_rate;
  int unsigned commit_rate;
  int unsigned redirect_rate;
  int unsigned resteer_rate;
  int unsigned fetch_xlate_rate;
  int unsigned mmu_ready_rate;
  int unsigned mmu_latency_max;
  logic all_pages_hit;
  logic enable;
  int unsigned probe_ready_rate;
  int unsigned pb_full_rate;
  int unsigned walk_rate;
  int unsigned walk_cycles_min;
  int unsigned walk_cycles_max;
  int unsigned depth_setting;
  logic depth_random;
  logic walk_on_blocks;  // walks start where the next block starts

  // FTQ MODEL
  vaddr_t entry_start[IdCount];
  block_length_t entry_length[IdCount];
  logic entry_advanced[IdCount];
  logic [1:0] entry_written[IdCount];
  logic entry_lossy[IdCount];  // a flush or switch-off dropped its record in flight
  int unsigned entry_advance_cycle[IdCount];
  block_id_t commit_id;
  block_id_t fetch_id;
  block_id_t prefetch_id;
  block_id_t tail_id;
  vaddr_t next_start;
  vpn_t region_vpn;

  // TRANSLATION MODEL
  typedef struct {
    xlate_resp_t response;
    vpn_t        vpn;
    int unsigned due;
  } mmu_answer_t;
  mmu_answer_t mmu_queue[$];

  // PROBE MODEL
  // Lines expected from FTQ blocks, in scan order. The block at the prefetch pointer has a
  // group that becomes final when the engine advances past it. When fetch passes the pointer
  // instead, the lines of its first page stay only if the engine took that page, which shows
  // at the ports one cycle later as a new translation request for the page or a record of it.
  typedef struct {
    line_addr_t  line;
    int unsigned group;
    logic        slot;
  } ftq_line_t;

  // Lines expected from walks: every line after the walk start, in order.
  typedef struct {
    line_addr_t  line;
    int unsigned walk;
    int unsigned step;
  } walk_line_t;

  ftq_line_t ftq_lines[$];
  walk_line_t walk_lines[$];
  int unsigned group_count;
  logic current_valid;
  int unsigned current_group;
  block_id_t current_block;
  logic current_taken;
  int unsigned seen_group;  // group of the block the engine saw in the previous cycle
  block_id_t seen_block;
  int unsigned seen_prev_group;
  block_id_t seen_prev_block;
  int unsigned undecided_group;
  logic undecided_taken;
  logic request_valid_prev;
  logic request_accept_prev;
  logic last_valid;
  line_addr_t last_line;
  logic first_probe_pending;
  line_addr_t power_up_line;  // repeat register contents before the first reset
  logic held_valid;  // block probe offered across a return
  line_addr_t held_line;

  // RETURN MODEL
  // Fetch translates random pages and never misses, so a return can only follow the release
  // of the last remembered page after a third page missed: no walk runs, three pages of the
  // region missed since the last restart and fetch has moved since then.
  vpn_t missed_pages[$];
  logic fetch_moved;

  // WALK MODEL
  logic walk_active_prev;
  logic walk_abort;
  logic walk_request;
  vaddr_t walk_request_start;
  int unsigned walk_request_cycles;
  int unsigned walk_left;
  int unsigned walk_gap;
  int unsigned walk_count;
  int unsigned walk_tracked;  // number of the walk the model follows, 0 for none
  int unsigned walk_begin_cycle[int unsigned];
  int unsigned walk_end_cycle[int unsigned];
  int unsigned walk_max_depth[int unsigned];
  logic walk_aborted[int unsigned];
  int unsigned last_depth_change;
  int unsigned last_depth_fall;
  int unsigned depth_prev;
  int unsigned depth_last_cycle;
  int unsigned offer_depth;
  int unsigned pb_full_cycles;

  // STATISTICS
  int unsigned cycle;
  int unsigned errors;
  int unsigned writes;
  int unsigned advances;
  int unsigned requests;
  int unsigned hits_delivered;
  int unsigned drops_expected;
  bit enable_last;  // enable in the cycle before
  int unsigned drops_counted;
  int unsigned flushes;
  int unsigned late_writes;
  int unsigned returns;
  int unsigned lead_sum;
  int unsigned lead_cycles;
  int unsigned queued_sum;
  int unsigned two_in_flight_cycles;  // read from the DUT for the report only
  int unsigned probes;
  int unsigned walk_probes;
  int unsigned repeats_skipped;
  int unsigned passed_dropped;
  int unsigned issued_counted;
  int unsigned walks_checked;
  logic force_flush;
  logic trace;
  logic trace_walks;
  int unsigned trace_from;
  logic probe_waiting_prev;
  logic probe_kept_prev;  // offered, not taken and not flushed
  logic pb_full_prev;

  function automatic block_id_t id_add(block_id_t id, int unsigned amount);
    return block_id_t'((32'(id) + amount) % IdCount);
  endfunction

  function automatic int unsigned id_distance(block_id_t from, block_id_t to);
    return (32'(to) + IdCount - 32'(from)) % IdCount;
  endfunction

  function automatic xlate_result_e page_result(vpn_t vpn);
    logic [7:0] hash;
    hash = vpn[7:0] ^ {vpn[3:0], vpn[7:4]} ^ 8'h5a;
    if (all_pages_hit) return XLATE_OK;
    unique case (hash[2:0])
      3'd0: return XLATE_MISS;
      3'd1: return XLATE_PAGE_FAULT;
      3'd2: return XLATE_ACCESS_FAULT;
      default: return XLATE_OK;
    endcase
  endfunction

  // one to one, so a line PA names its page
  function automatic ppn_t page_ppn(vpn_t vpn);
    return ppn_t'(vpn ^ PpnMask);
  endfunction

  function automatic line_addr_t line_pa(vaddr_t va);
    return {page_ppn(va[VaddrWidth-1:PageOffsetWidth]), va[PageOffsetWidth-1:LineOffsetWidth]};
  endfunction

  function automatic logic entry_crosses(block_id_t id);
    return (32'(entry_start[id][PageOffsetWidth-1:0]) + 2 * 32'(entry_length[id])) > 4096;
  endfunction

  function automatic int unsigned clamp_depth(int unsigned depth);
    return (depth > ThrottleMax) ? ThrottleMax : depth;
  endfunction

  function automatic void error(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void push_entry();
    entry_start[tail_id] = next_start;
    entry_length[tail_id] = block_length_t'($urandom_range(136, 1));
    entry_advanced[tail_id] = 1'b0;
    entry_written[tail_id] = 2'b00;
    entry_lossy[tail_id] = 1'b0;
    // fall through mostly, jump within the region sometimes
    if ($urandom_range(99) < 75) begin
      next_start = next_start + vaddr_t'(2 * 32'(entry_length[tail_id]));
    end else begin
      next_start = {
        region_vpn + vpn_t'($urandom_range(PagesInRegion - 1)),
        PageOffsetWidth'($urandom_range(4095) & 12'hffe)
      };
    end
    if (next_start[VaddrWidth-1:PageOffsetWidth] >= region_vpn + vpn_t'(PagesInRegion)) begin
      next_start = {region_vpn, PageOffsetWidth'(0)};
    end
    tail_id = id_add(tail_id, 1);
  endfunction

  // FTQ LINE GROUPS
  // A block covers the bytes from its start to start + 2 * length - 1. Lines on a page that
  // does not translate are never probed.
  function automatic void open_group(block_id_t id);
    vaddr_t first_line;
    vaddr_t last_line_va;
    vpn_t   start_vpn;
    first_line = entry_start[id] >> LineOffsetWidth;
    last_line_va = (entry_start[id] + vaddr_t'(2 * 32'(entry_length[id])) - 1) >> LineOffsetWidth;
    start_vpn = entry_start[id][VaddrWidth-1:PageOffsetWidth];
    group_count++;
    current_group = group_count;
    current_block = id;
    current_taken = 1'b0;
    if (trace)
      $display(
          "trace group %0d block %0d start %h length %0d",
          group_count,
          id,
          entry_start[id],
          entry_length[id]
      );
    current_valid = 1'b1;
    for (vaddr_t line = first_line; line <= last_line_va; line++) begin
      vaddr_t va;
      vpn_t   vpn;
      va  = line << LineOffsetWidth;
      vpn = va[VaddrWidth-1:PageOffsetWidth];
      if (page_result(vpn) == XLATE_OK) begin
        ftq_lines.push_back('{line: line_pa(va), group: current_group, slot: (vpn != start_vpn)
                            });
      end
    end
  endfunction

  function automatic void drop_lines(int unsigned group, logic second_page_only);
    ftq_line_t kept[$];
    foreach (ftq_lines[i]) begin
      if (ftq_lines[i].group != group || (second_page_only && !ftq_lines[i].slot)) begin
        kept.push_back(ftq_lines[i]);
      end
    end
    ftq_lines = kept;
  endfunction

  function automatic void close_group_passed();
    drop_lines(current_group, 1'b1);
    undecided_group = current_taken ? 0 : current_group;
    undecided_taken = 1'b0;
    current_valid   = 1'b0;
  endfunction

  // The engine took the first page of the block it saw in the previous cycle.
  function automatic void first_page_taken();
    if (seen_prev_group == 0) return;
    if (current_valid && seen_prev_group == current_group) current_taken = 1'b1;
    if (seen_prev_group == undecided_group) undecided_taken = 1'b1;
  endfunction

  function automatic void clear_probe_model();
    ftq_lines.delete();
    walk_lines.delete();
    held_valid = 1'b0;
    current_valid = 1'b0;
    undecided_group = 0;
    seen_group = 0;
    last_valid = 1'b0;
    if (walk_tracked != 0) walk_aborted[walk_tracked] = 1'b1;
    walk_tracked = 0;
  endfunction

  // A return lists again from the fetch block and forgets the last line listed. Walk lines are
  // kept, because no return is made during a walk, and a block probe still offered stays.
  function automatic void return_probe_model(logic held, line_addr_t line);
    ftq_lines.delete();
    current_valid = 1'b0;
    undecided_group = 0;
    seen_group = 0;
    last_valid = 1'b0;
    held_valid = held;
    held_line = line;
  endfunction

  // WALK LINES
  function automatic void open_walk(vaddr_t start);
    walk_count++;
    walk_tracked = walk_count;
    walk_begin_cycle[walk_count] = cycle;
    walk_end_cycle[walk_count] = 0;
    walk_max_depth[walk_count] = clamp_depth(depth_setting);
    walk_aborted[walk_count] = 1'b0;
    if (trace_walks)
      $display(
          "walk %0d begins at cycle %0d, start %h, depth %0d",
          walk_count,
          cycle,
          start,
          depth_setting
      );
    for (int unsigned step = 1; step <= ThrottleMax; step++) begin
      vaddr_t va;
      va = ((start >> LineOffsetWidth) + vaddr_t'(step)) << LineOffsetWidth;
      if (page_result(va[VaddrWidth-1:PageOffsetWidth]) == XLATE_OK) begin
        walk_lines.push_back('{line: line_pa(va), walk: walk_count, step: step});
      end
    end
  endfunction

  // PROBE MATCHING
  function automatic void match_ftq(line_addr_t line);
    forever begin
      if (ftq_lines.size() == 0) begin
        error($sformatf("probe of line %h that no block lists", line));
        return;
      end
      if (last_valid && ftq_lines[0].line == last_line) begin
        repeats_skipped++;
        void'(ftq_lines.pop_front());
        continue;
      end
      if (ftq_lines[0].line == line) begin
        void'(ftq_lines.pop_front());
        return;
      end
      error($sformatf(
            "probe of line %h, expected line %h of group %0d",
            line,
            ftq_lines[0].line,
            ftq_lines[0].group
            ));
      void'(ftq_lines.pop_front());
      return;
    end
  endfunction

  // A walk line may be passed over only when it belongs to an older walk, or when the depth
  // fell since its walk began.
  function automatic void match_walk(line_addr_t line);
    int found;
    found = -1;
    foreach (walk_lines[i]) begin
      if (found < 0 && walk_lines[i].line == line) found = i;
    end
    if (found < 0) begin
      error($sformatf("walk probe of line %h that no walk lists", line));
      return;
    end
    for (int i = 0; i < found; i++) begin
      int unsigned walk;
      walk = walk_lines[i].walk;
      if (walk == walk_lines[found].walk && !(last_depth_fall >= walk_begin_cycle[walk])) begin
        error($sformatf(
              "walk %0d line %0d (%h) passed over before line %0d",
              walk,
              walk_lines[i].step,
              walk_lines[i].line,
              walk_lines[found].step
              ));
      end
    end
    // the depth is read when the probe is loaded, the cycle before it is first offered
    if (walk_lines[found].step > offer_depth) begin
      error($sformatf(
            "walk %0d line %0d offered at depth %0d",
            walk_lines[found].walk,
            walk_lines[found].step,
            offer_depth
            ));
    end
    if (walk_lines[found].step > walk_max_depth[walk_lines[found].walk]) begin
      error($sformatf(
            "walk %0d line %0d probed with depth at most %0d",
            walk_lines[found].walk,
            walk_lines[found].step,
            walk_max_depth[walk_lines[found].walk]
            ));
    end
    repeat (found + 1) void'(walk_lines.pop_front());
  endfunction

  function automatic logic walk_region_line(line_addr_t line);
    int unsigned page;
    page = 32'((line[LineAddrWidth-1:LineAddrWidth-VpnWidth] ^ PpnMask) - region_vpn);
    return page >= WalkRegionOffset && page <= WalkRegionOffset + WalkPages;
  endfunction

  function automatic logic listed_for_walk(line_addr_t line, int unsigned walk);
    foreach (walk_lines[i]) begin
      if (walk_lines[i].walk == walk && walk_lines[i].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void observe_probe(line_addr_t line);
    vpn_t        vpn;
    int unsigned page;
    vpn  = line[LineAddrWidth-1:LineAddrWidth-VpnWidth] ^ PpnMask;
    page = 32'(vpn - region_vpn);
    probes++;
    if (first_probe_pending) begin
      first_probe_pending = 1'b0;
      if (line != power_up_line) begin
        error($sformatf(
              "first probe after reset is line %h, expected line %h of the first block",
              line,
              power_up_line
              ));
      end
    end
    if (walk_on_blocks) begin
      if (page > PagesInRegion) error($sformatf("probe of line %h outside the block pages", line));
    end else if (page <= PagesInRegion && held_valid && line == held_line) begin
      held_valid = 1'b0;
    end else if (page <= PagesInRegion) begin
      match_ftq(line);
      last_valid = 1'b1;
      last_line  = line;
    end else if (page >= WalkRegionOffset && page <= WalkRegionOffset + WalkPages) begin
      walk_probes++;
      match_walk(line);
    end else begin
      error($sformatf("probe of line %h outside every region", line));
    end
  endfunction

  // CYCLE
  // Inputs are driven at the falling edge, outputs are sampled after they settle, and the
  // models then take the step that the DUT takes at the next rising edge.
  always @(negedge clk) begin
    logic        flush;
    logic        mmu_handshake;
    logic        resp_now;
    logic        jumped;
    block_id_t   target_id;
    int unsigned live;
    int unsigned depth_now;

    trace = (trace_from != 0) && (cycle >= trace_from) && (cycle < trace_from + 300);
    if (rst_n) begin
      // drive
      if (depth_random) depth_setting = $urandom_range(15);
      config_in.prefetch_enable = enable;
      config_in.throttle_depth = ThrottleWidth'(depth_setting);
      depth_now = clamp_depth(depth_setting);
      if (depth_now != depth_prev) last_depth_change = cycle;
      if (depth_now < depth_prev) last_depth_fall = cycle;
      depth_prev = depth_now;
      ftq_valid = (prefetch_id != tail_id);
      ftq_id = prefetch_id;
      ftq_entry.start = entry_start[prefetch_id];
      ftq_entry.length = entry_length[prefetch_id];
      if (enable && ftq_valid && !current_valid) open_group(prefetch_id);
      seen_prev_group = seen_group;
      seen_prev_block = seen_block;
      seen_group = current_valid ? current_group : 0;
      seen_block = current_block;
      redirect_valid = force_flush || ($urandom_range(999) < redirect_rate);
      force_flush = 1'b0;
      redirect = redirect_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      resteer_valid = !redirect_valid && ($urandom_range(999) < resteer_rate);
      fetch_req_valid = ($urandom_range(99) < fetch_xlate_rate);
      fetch_req = '{vpn: vpn_t'({$urandom, $urandom}), prefetch: 1'b0};
      mmu_req_ready = ($urandom_range(99) < mmu_ready_rate);
      resp_now = (mmu_queue.size() != 0) && (mmu_queue[0].due <= cycle);
      mmu_resp_valid = resp_now;
      mmu_resp = resp_now ? mmu_queue[0].response : xlate_resp_t'({$urandom, $urandom});
      probe_ready = ($urandom_range(99) < probe_ready_rate);
      pb_full = ($urandom_range(99) < pb_full_rate);
      if (pb_full) pb_full_cycles++;

      // walk driver, which drops the walk after a flush as the BPU does
      if (walk_active) begin
        if (walk_left == 0 || walk_abort) begin
          walk_active = 1'b0;
          if (walk_tracked != 0) walk_end_cycle[walk_tracked] = cycle;
        end else begin
          walk_left--;
        end
      end else if (walk_request) begin
        walk_request = 1'b0;
        walk_active = 1'b1;
        walk_start = walk_request_start;
        walk_left = walk_request_cycles;
      end else if (walk_gap != 0) begin
        walk_gap--;
      end else if ($urandom_range(999) < walk_rate) begin
        int unsigned base;
        base = ((walk_count + 1) * 23) % WalkLines;
        walk_active = 1'b1;
        walk_start = {
          region_vpn + vpn_t'(WalkRegionOffset + base / 64),
          6'(base % 64),
          LineOffsetWidth'($urandom_range(63) & 32'h3e)
        };
        if (walk_on_blocks) walk_start = next_start;
        walk_left = $urandom_range(walk_cycles_max, walk_cycles_min);
        walk_gap  = $urandom_range(60, 10);
      end
      walk_abort = 1'b0;
      #1;

      // sample
      flush = redirect_valid || resteer_valid;
      mmu_handshake = mmu_req_valid && mmu_req_ready;
      if (pfe_req_valid && pfe_req_ready) requests++;
      // A failed answer counts also in the cycle in which the enable goes low.
      if (pfe_resp_valid && !flush && (enable || enable_last) && client_resp.result != XLATE_OK)
        drops_expected++;
      if (pfe_resp_valid && !flush && enable && client_resp.result == XLATE_OK &&
          32'(mmu_queue[0].vpn - region_vpn) <= PagesInRegion)
        hits_delivered++;
      enable_last = enable;
      // an offered probe withdrawn by a flush or by the enable going low
      if ((flush && probe_valid && !probe_ready) || (!enable && probe_kept_prev)) begin
        drops_expected++;
      end
      drops_counted += int'(events.prefetch_dropped);
      if (pfe_resp_valid && !flush && enable && client_resp.result == XLATE_MISS &&
          !(mmu_queue[0].vpn inside {missed_pages}))
        missed_pages.push_back(mmu_queue[0].vpn);
      if (pfe_rewind && (flush || walk_active || missed_pages.size() < 3 || !fetch_moved))
        error($sformatf(
              "return with %0d pages missed, fetch moved %0d, walk %0d",
              missed_pages.size(),
              fetch_moved,
              walk_active
              ));
      if (events.prefetch_issued) issued_counted++;

      // probes
      if (probe_valid && !enable) error("probe offered with prefetch off");
      if (probe_valid && pb_full_prev && !probe_waiting_prev) error("new probe while PB full");
      if (trace) begin
        $display(
            "trace %0d: ftq %0d valid %0d adv %0d walk %0d en %0d flush %0d probe %0d/%0d %h req %0d/%0d %h resp %0d %0d",
            cycle, ftq_id, ftq_valid, pfe_advance, walk_active, enable, flush, probe_valid,
            probe_ready, probe.line, pfe_req_valid, pfe_req_ready, pfe_req.vpn, pfe_resp_valid,
            client_resp.result);
      end
      if (probe_valid && !probe_waiting_prev) offer_depth = depth_last_cycle;
      // A walk line is loaded only while its own walk runs, so it is first offered in the
      // cycle after an active one and belongs to the latest walk.
      if (probe_valid && !probe_waiting_prev && !walk_on_blocks && walk_region_line(
              probe.line
          ) && (!walk_active_prev || !listed_for_walk(
              probe.line, walk_count
          ))) begin
        error($sformatf(
              "walk line %h first offered outside its walk (walk %0d, active before %0d)",
              probe.line,
              walk_count,
              walk_active_prev
              ));
      end
      if (probe_valid && probe_ready) observe_probe(probe.line);
      depth_last_cycle = depth_now;

      // first page of a passed block
      if (seen_prev_group != 0 &&
          ((pfe_req_valid && (!request_valid_prev || request_accept_prev) &&
            pfe_req.vpn == entry_start[seen_prev_block][VaddrWidth-1:PageOffsetWidth]) ||
           (pfe_write_valid && !pfe_write.slot && pfe_write.block_id == seen_prev_block))) begin
        first_page_taken();
      end
      if (undecided_group != 0) begin
        if (!undecided_taken) begin
          drop_lines(undecided_group, 1'b0);
          passed_dropped++;
        end
        undecided_group = 0;
      end
      request_valid_prev = pfe_req_valid;
      request_accept_prev = pfe_req_valid && pfe_req_ready;
      probe_waiting_prev = probe_valid && !probe_ready;
      probe_kept_prev = probe_waiting_prev && !flush;
      pb_full_prev = pb_full;

      // walk tracking
      if (walk_active && !walk_active_prev && enable && !flush && !walk_on_blocks) begin
        open_walk(walk_start);
      end
      if (walk_active && walk_tracked != 0 && walk_max_depth[walk_tracked] < depth_now) begin
        walk_max_depth[walk_tracked] = depth_now;
      end
      walk_active_prev = walk_active;

      // translation model
      if (resp_now) void'(mmu_queue.pop_front());
      if (mmu_handshake) begin
        mmu_answer_t answer;
        int unsigned due;
        answer.response.result = mmu_req.prefetch ? page_result(mmu_req.vpn) : XLATE_OK;
        answer.response.ppn = page_ppn(mmu_req.vpn);
        answer.vpn = mmu_req.vpn;
        due = cycle + 1 + $urandom_range(mmu_latency_max);
        if (mmu_queue.size() != 0 && mmu_queue[$].due >= due) due = mmu_queue[$].due + 1;
        answer.due = due;
        mmu_queue.push_back(answer);
      end

      // translation records
      if (trace && pfe_write_valid)
        $display(
            "trace record block %0d slot %0d vpn %h",
            pfe_write.block_id,
            pfe_write.slot,
            pfe_write.vpn
        );
      if (pfe_write_valid) begin
        writes++;
        live = id_distance(commit_id, tail_id);
        // A slow answer can land after its block has committed, and the FTQ ignores it.
        if (id_distance(commit_id, pfe_write.block_id) >= live) begin
          late_writes++;
        end else begin
          vpn_t expected_vpn;
          expected_vpn = entry_start[pfe_write.block_id][VaddrWidth-1:PageOffsetWidth] +
                         vpn_t'(pfe_write.slot);
          if (pfe_write.slot && !entry_crosses(pfe_write.block_id))
            error($sformatf("slot 1 record for block %0d that stays in one page", pfe_write.block_id
                  ));
          if (pfe_write.vpn !== expected_vpn)
            error($sformatf(
                  "record vpn %h for block %0d slot %0d, expected %h",
                  pfe_write.vpn,
                  pfe_write.block_id,
                  pfe_write.slot,
                  expected_vpn
                  ));
          if (page_result(pfe_write.vpn) != XLATE_OK)
            error($sformatf("record for vpn %h that does not translate", pfe_write.vpn));
          if (pfe_write.xlate.ppn !== page_ppn(
                  pfe_write.vpn
              ) || !pfe_write.xlate.valid || pfe_write.xlate.result != XLATE_OK)
            error($sformatf("record for vpn %h holds %p", pfe_write.vpn, pfe_write.xlate));
          entry_written[pfe_write.block_id][pfe_write.slot] = 1'b1;
        end
      end

      // FTQ step
      if (flush) begin
        flushes++;
        // the named block is dropped or kept, and everything younger goes
        target_id = id_add(commit_id, $urandom_range(id_distance(commit_id, fetch_id)));
        if (redirect_valid && redirect.keep && target_id != fetch_id)
          target_id = id_add(target_id, 1);
        tail_id = target_id;
        fetch_id = target_id;
        prefetch_id = target_id;
        next_start = {
          region_vpn + vpn_t'($urandom_range(PagesInRegion - 1)),
          PageOffsetWidth'($urandom_range(4095) & 12'hffe)
        };
        if (pfe_advance) error("advance in a flush cycle");
        walk_abort = walk_active;
      end else begin
        if (pfe_advance) begin
          advances++;
          if (!ftq_valid) error("advance with no entry");
          if (walk_active) error("advance during a walk");
          entry_advanced[prefetch_id] = 1'b1;
          entry_advance_cycle[prefetch_id] = cycle;
          prefetch_id = id_add(prefetch_id, 1);
          current_valid = 1'b0;
        end
        if (fetch_id != tail_id && $urandom_range(99) < fetch_rate) begin
          fetch_id = id_add(fetch_id, 1);
          fetch_moved = 1'b1;
        end
        jumped = id_distance(commit_id, prefetch_id) < id_distance(commit_id, fetch_id);
        if (pfe_rewind) begin
          returns++;
          prefetch_id = fetch_id;
          return_probe_model(probe_valid && !probe_ready, probe.line);
        end else if (jumped) begin
          prefetch_id = fetch_id;
          if (current_valid) close_group_passed();
        end
        if (commit_id != fetch_id && $urandom_range(99) < commit_rate)
          commit_id = id_add(commit_id, 1);
        // The BPU pushes nothing during a walk but the walk's own block, at its end.
        if (id_distance(
                commit_id, tail_id
            ) < FtqDepth && !walk_active && $urandom_range(
                99
            ) < push_rate)
          push_entry();
      end
      if (flush || pfe_rewind) begin
        missed_pages.delete();
        fetch_moved = 1'b0;
      end
      if (flush || !enable) begin
        clear_probe_model();
        for (block_id_t id = commit_id; id != tail_id; id = id_add(id, 1)) begin
          if (entry_advanced[id] && cycle - entry_advance_cycle[id] < LossyCycles) begin
            entry_lossy[id] = 1'b1;
          end
        end
      end
      if (!enable && (pfe_advance || pfe_write_valid)) error("FTQ update with prefetch off");
      if (dut.pending_count_q == 2) two_in_flight_cycles++;
      lead_sum += id_distance(fetch_id, prefetch_id);
      queued_sum += id_distance(fetch_id, tail_id);
      lead_cycles++;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "FAIL test-pfe: watchdog after %0d cycles", cycle);
  end

  // PHASES
  task automatic set_knobs(int unsigned push, int unsigned fetch, int unsigned commit,
                           int unsigned redirect_permille, int unsigned resteer_permille,
                           int unsigned fetch_xlate, int unsigned mmu_ready, int unsigned latency,
                           logic hit_all);
    push_rate        = push;
    fetch_rate       = fetch;
    commit_rate      = commit;
    redirect_rate    = redirect_permille;
    resteer_rate     = resteer_permille;
    fetch_xlate_rate = fetch_xlate;
    mmu_ready_rate   = mmu_ready;
    mmu_latency_max  = latency;
    all_pages_hit    = hit_all;
  endtask

  task automatic set_probe_knobs(int unsigned ready, int unsigned full, int unsigned walk_permille,
                                 int unsigned walk_min, int unsigned walk_max, int unsigned depth);
    probe_ready_rate = ready;
    pb_full_rate     = full;
    walk_rate        = walk_permille;
    walk_cycles_min  = walk_min;
    walk_cycles_max  = walk_max;
    depth_setting    = depth;
  endtask

  // A walk that no flush or enable change cut short, with no depth fall and long enough after
  // its last depth change, must have probed every translated line up to its depth.
  function automatic logic walk_complete_expected(int unsigned walk);
    int unsigned settled;
    settled = (last_depth_change > walk_begin_cycle[walk]) ? last_depth_change :
        walk_begin_cycle[walk];
    return !walk_aborted[walk] && walk_end_cycle[walk] != 0 &&
        last_depth_fall < walk_begin_cycle[walk] && walk_end_cycle[walk] >= settled + EligibleCycles;
  endfunction

  // With no flush and fetch held, every block the engine passed must end up with a record
  // for each of its pages that translates, and every listed line must have been probed.
  task automatic settle_and_check(string phase);
    int unsigned checked;
    int unsigned walks;
    set_knobs(0, 0, 0, 0, 0, 0, 100, 4, all_pages_hit);
    depth_random = 1'b0;
    set_probe_knobs(100, 0, 0, walk_cycles_min, walk_cycles_max, depth_setting);
    // the scan pauses while a walk runs, so the wait starts when the last walk has ended
    do @(negedge clk); while (walk_active);
    repeat (300) @(negedge clk);
    checked = 0;
    for (block_id_t id = commit_id; id != tail_id; id = id_add(id, 1)) begin
      if (entry_advanced[id]) begin
        logic [1:0] expected;
        vpn_t       start_vpn;
        start_vpn   = entry_start[id][VaddrWidth-1:PageOffsetWidth];
        expected[0] = (page_result(start_vpn) == XLATE_OK);
        expected[1] = entry_crosses(id) && (page_result(start_vpn + 1) == XLATE_OK);
        // Translations in flight at a flush or switch-off are dropped, so such a block may
        // lack a record, but never holds one for a page that does not translate.
        if (entry_lossy[id] ? ((entry_written[id] & ~expected) != 0) : (entry_written[id] != expected)) begin
          error($sformatf(
                "%s: block %0d start %h length %0d records %b expected %b",
                phase,
                id,
                entry_start[id],
                entry_length[id],
                entry_written[id],
                expected
                ));
        end
        checked++;
      end
    end
    if (id_distance(commit_id, tail_id) != 0 && id_distance(prefetch_id, tail_id) != 0) begin
      error($sformatf(
            "%s: engine stopped %0d blocks short of the tail",
            phase,
            id_distance(
                prefetch_id, tail_id
            )
            ));
    end
    // lines still listed, apart from repeats, were never probed
    if (walk_on_blocks) ftq_lines.delete();
    while (ftq_lines.size() != 0) begin
      if (last_valid && ftq_lines[0].line == last_line) begin
        void'(ftq_lines.pop_front());
      end else begin
        error($sformatf(
              "%s: line %h of group %0d never probed", phase, ftq_lines[0].line, ftq_lines[0].group
              ));
        void'(ftq_lines.pop_front());
      end
    end
    walks = 0;
    foreach (walk_lines[i]) begin
      int unsigned walk;
      walk = walk_lines[i].walk;
      if (walk_complete_expected(walk) && walk_lines[i].step <= walk_max_depth[walk]) begin
        error($sformatf(
              "%s: walk %0d line %0d (%h) never probed, depth %0d",
              phase,
              walk,
              walk_lines[i].step,
              walk_lines[i].line,
              walk_max_depth[walk]
              ));
      end
    end
    for (int unsigned walk = walks_checked + 1; walk <= walk_count; walk++) begin
      if (walk_complete_expected(walk)) walks++;
    end
    walks_checked = walk_count;
    $display("%s: %0d blocks checked, %0d probes (%0d from walks), %0d complete walks checked",
             phase, checked, probes, walk_probes, walks);
    if (drops_counted != drops_expected) begin
      error($sformatf(
            "%s: %0d dropped events counted, %0d expected", phase, drops_counted, drops_expected));
    end
    if (issued_counted != probes) begin
      error($sformatf("%s: %0d issued events counted, %0d probes", phase, issued_counted, probes));
    end
    // drain the queue, and flush as after an sfence.vma because the page table may change
    commit_id = tail_id;
    fetch_id = tail_id;
    prefetch_id = tail_id;
    force_flush = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // One walk of a set length, with the depth changed a set number of cycles into it.
  task automatic directed_walk(vaddr_t start, int unsigned cycles, int unsigned depth_before,
                               int unsigned change_after, int unsigned depth_after);
    int unsigned begin_walks;
    depth_setting = depth_before;
    wait (!walk_active);
    repeat (2) @(negedge clk);
    begin_walks = walk_count;
    walk_request_start = start;
    walk_request_cycles = cycles;
    walk_request = 1'b1;
    repeat (change_after + 2) @(negedge clk);
    depth_setting = depth_after;
    repeat (cycles + 20) @(negedge clk);
    if (walk_count != begin_walks + 1) error("directed walk did not start");
  endtask

  // Three short walks back to back with the PB full through the first two and the start of
  // the third, so the throttled lines of the first two are still queued when their walks end.
  // Those lines are dropped, and only the third walk's own lines are probed.
  task automatic held_walks();
    int unsigned first_walk;
    int unsigned first_probes;
    set_knobs(0, 0, 0, 0, 0, 0, 100, 4, 1'b1);
    set_probe_knobs(100, 100, 0, 20, 150, 4);
    wait (!walk_active);
    repeat (20) @(negedge clk);
    first_walk   = walk_count;
    first_probes = walk_probes;
    for (int unsigned walk = 0; walk < 3; walk++) begin
      walk_request_start = {region_vpn + vpn_t'(WalkRegionOffset + walk), 6'd20, 6'd2};
      walk_request_cycles = 60;
      walk_request = 1'b1;
      if (walk == 2) begin
        repeat (10) @(negedge clk);
        pb_full_rate = 0;
      end
      do @(negedge clk); while (walk_request || walk_active);
    end
    if (walk_count != first_walk + 3) error("held walks did not all start");
    if (walk_probes - first_probes != 4) begin
      error($sformatf(
            "held walks: %0d walk probes, expected the 4 lines of the last walk",
            walk_probes - first_probes
            ));
    end
  endtask

  // A walk that starts while a block crossing a page is half scanned, and lasts until the
  // prefetch pointer has gone once around the block IDs, so the block then at the pointer
  // has the ID of the half-scanned one.
  task automatic wrapped_walk(output logic effective);
    block_id_t   held_id;
    int unsigned moved;
    int unsigned waited;
    effective = 1'b0;
    set_knobs(100, 15, 15, 0, 0, 0, 25, 6, 1'b0);
    waited = 0;
    do begin
      @(negedge clk);
      #2;
      waited++;
    end while (!(current_valid && current_taken && entry_crosses(
        current_block
    ) && !walk_active) && waited < 3000);
    if (waited >= 3000) return;
    held_id = current_block;
    walk_request_start = {region_vpn + vpn_t'(WalkRegionOffset), 12'h7c0};
    walk_request_cycles = 2000;
    walk_request = 1'b1;
    @(negedge clk);
    #2;
    effective = walk_active && (prefetch_id == held_id) && !entry_advanced[held_id];
    set_knobs(100, 100, 100, 0, 0, 0, 25, 6, 1'b0);
    moved = 0;
    while (moved < IdCount || prefetch_id != held_id) begin
      block_id_t previous_id;
      previous_id = prefetch_id;
      @(negedge clk);
      #2;
      moved += id_distance(previous_id, prefetch_id);
      if (moved > 4 * IdCount) break;
    end
    set_knobs(0, 0, 0, 0, 0, 0, 25, 6, 1'b0);
    walk_left = 0;
    repeat (40) @(negedge clk);
  endtask

  task automatic reset_models();
    mmu_queue.delete();
    clear_probe_model();
    missed_pages.delete();
    fetch_moved = 1'b0;
    commit_id = '0;
    fetch_id = '0;
    prefetch_id = '0;
    tail_id = '0;
    walk_active = 1'b0;
    walk_active_prev = 1'b0;
    walk_request = 1'b0;
    walk_abort = 1'b0;
    walk_left = 0;
    walk_gap = 0;
    mmu_req_ready = 1'b0;
    mmu_resp_valid = 1'b0;
    redirect_valid = 1'b0;
    resteer_valid = 1'b0;
    ftq_valid = 1'b0;
    probe_ready = 1'b0;
    pb_full = 1'b0;
    probe_waiting_prev = 1'b0;
    probe_kept_prev = 1'b0;
    pb_full_prev = 1'b0;
    request_valid_prev = 1'b0;
    request_accept_prev = 1'b0;
    seen_prev_group = 0;
  endtask

  initial begin
    int unsigned start_cycle;
    int unsigned start_advances;
    int unsigned start_requests;
    int unsigned start_probes;
    int unsigned walk_depths[4] = '{0, 1, 8, 12};
    int unsigned wrapped_cases;
    errors = 0;
    cycle = 0;
    trace = 1'b0;
    trace_walks = $test$plusargs("trace_walks");
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    writes = 0;
    advances = 0;
    requests = 0;
    hits_delivered = 0;
    drops_expected = 0;
    drops_counted = 0;
    flushes = 0;
    late_writes = 0;
    returns = 0;
    lead_sum = 0;
    queued_sum = 0;
    lead_cycles = 0;
    force_flush = 1'b0;
    two_in_flight_cycles = 0;
    probes = 0;
    walk_probes = 0;
    repeats_skipped = 0;
    passed_dropped = 0;
    issued_counted = 0;
    walks_checked = 0;
    group_count = 0;
    walk_count = 0;
    walk_tracked = 0;
    last_depth_change = 0;
    last_depth_fall = 0;
    depth_prev = 0;
    depth_last_cycle = 0;
    offer_depth = 0;
    pb_full_cycles = 0;
    depth_random = 1'b0;
    walk_on_blocks = 1'b0;
    enable = 1'b1;
    set_knobs(0, 0, 0, 0, 0, 0, 100, 4, 1'b1);
    set_probe_knobs(100, 0, 0, 20, 150, 4);
    for (int id = 0; id < IdCount; id++) begin
      entry_start[id] = '0;
      entry_length[id] = '0;
      entry_advanced[id] = 1'b0;
      entry_written[id] = '0;
      entry_lossy[id] = 1'b0;
      entry_advance_cycle[id] = 0;
    end
    redirect = '0;
    // CSR reset values, so the engine is on from the first cycle after reset
    config_in = '0;
    config_in.prefetch_enable = 1'b1;
    config_in.throttle_depth = ThrottleWidth'(depth_setting);
    ftq_id = '0;
    ftq_entry = '0;
    fetch_req_valid = 1'b0;
    fetch_req = '0;
    mmu_resp = '0;
    walk_start = '0;
    reset_models();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    // The first block starts on the line that the repeat register powered up with. Nothing
    // has been probed since reset, so that line is not a repeat and must be probed.
    power_up_line = dut.u_probe.last_line_q;
    region_vpn = (vpn_t'(power_up_line[LineAddrWidth-1:LineAddrWidth-PpnWidth]) ^ PpnMask) -
        vpn_t'(4);
    next_start = {
      region_vpn + vpn_t'(4),
      power_up_line[PageOffsetWidth-LineOffsetWidth-1:0],
      LineOffsetWidth'(0)
    };
    first_probe_pending = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // 1: every page translates, fast MMU, fetch slower than the engine
    set_knobs(60, 30, 30, 0, 0, 0, 100, 3, 1'b1);
    set_probe_knobs(100, 0, 0, 20, 150, 4);
    start_cycle = cycle;
    start_advances = advances;
    start_requests = requests;
    start_probes = probes;
    lead_sum = 0;
    queued_sum = 0;
    lead_cycles = 0;
    repeat (3000) @(negedge clk);
    $display(
        "steady: %0d blocks scanned in %0d cycles with %0d translations and %0d probes, prefetch pointer on average %0d.%02d of %0d.%02d queued blocks ahead of fetch",
        advances - start_advances, cycle - start_cycle, requests - start_requests,
        probes - start_probes, lead_sum / lead_cycles, (100 * lead_sum / lead_cycles) % 100,
        queued_sum / lead_cycles, (100 * queued_sum / lead_cycles) % 100);
    settle_and_check("steady");

    // 2: misses and faults, slow MMU with backpressure and fetch contention
    set_knobs(70, 40, 40, 0, 0, 30, 60, 12, 1'b0);
    set_probe_knobs(60, 0, 0, 20, 150, 4);
    repeat (4000) @(negedge clk);
    settle_and_check("misses");

    // 3: redirects and resteers in mid-traffic
    set_knobs(70, 50, 40, 20, 10, 20, 70, 10, 1'b0);
    set_probe_knobs(70, 0, 0, 20, 150, 4);
    repeat (8000) @(negedge clk);
    settle_and_check("redirects");

    // 4: fetch faster than the engine pulls the prefetch pointer up
    set_knobs(90, 95, 90, 5, 0, 10, 50, 16, 1'b0);
    set_probe_knobs(30, 0, 0, 20, 150, 4);
    repeat (4000) @(negedge clk);
    settle_and_check("fetch ahead");

    // 5: prefetch switched off in mid-traffic, then on again
    set_knobs(70, 50, 40, 0, 0, 10, 70, 10, 1'b0);
    set_probe_knobs(80, 0, 8, 20, 150, 4);
    repeat (500) @(negedge clk);
    enable = 1'b0;
    start_requests = requests;
    start_probes = probes;
    repeat (2000) @(negedge clk);
    if (requests - start_requests > 1) begin
      error($sformatf("%0d translations requested with prefetch off", requests - start_requests));
    end
    if (probes != start_probes) error("probes issued with prefetch off");
    enable = 1'b1;
    repeat (2000) @(negedge clk);
    for (int unsigned toggle = 0; toggle < 40; toggle++) begin
      repeat ($urandom_range(60, 1)) @(negedge clk);
      enable = !enable;
    end
    enable = 1'b1;
    repeat (500) @(negedge clk);
    settle_and_check("switch");

    // 6: walks at throttle depths 0, 1, 8 and 12 (taken as 8), scan traffic around them
    set_knobs(50, 40, 40, 0, 0, 10, 80, 8, 1'b0);
    foreach (walk_depths[i]) begin
      set_probe_knobs(80, 0, 30, 140, 220, walk_depths[i]);
      repeat (3000) @(negedge clk);
      settle_and_check($sformatf("walks at depth %0d", depth_setting));
    end

    // 7: depth raised and lowered while a walk runs, and a walk across a page end
    set_knobs(40, 40, 40, 0, 0, 0, 90, 6, 1'b1);
    set_probe_knobs(90, 0, 0, 20, 150, 1);
    directed_walk({region_vpn + vpn_t'(WalkRegionOffset), 6'd10, 6'd4}, 200, 1, 30, 8);
    directed_walk({region_vpn + vpn_t'(WalkRegionOffset + 1), 6'd60, 6'd0}, 200, 1, 20, 8);
    directed_walk({region_vpn + vpn_t'(WalkRegionOffset + 2), 6'd30, 6'd2}, 200, 8, 3, 2);
    directed_walk({region_vpn + vpn_t'(WalkRegionOffset + 3), 6'd63, 6'd62}, 200, 0, 40, 5);
    settle_and_check("depth change");

    // 7a: throttled lines still queued when their walk ends, over two walks
    held_walks();
    settle_and_check("held walks");

    // 7b: a walk long enough for the prefetch pointer to come back to the ID of a block that
    // was half scanned when the walk began
    set_probe_knobs(90, 0, 0, 20, 150, 2);
    wrapped_cases = 0;
    for (int unsigned attempt = 0; attempt < 12; attempt++) begin
      logic effective;
      wrapped_walk(effective);
      if (effective) wrapped_cases++;
    end
    if (wrapped_cases == 0) error("no walk began on a half-scanned block");
    settle_and_check($sformatf("wrapped walks (%0d on a half-scanned block)", wrapped_cases));

    // 7c: walks that start on the block pages, so the throttled sequence and the scan share
    // page translations. Line order is not checked here, translation records are.
    set_knobs(60, 40, 40, 0, 0, 10, 80, 8, 1'b0);
    set_probe_knobs(80, 0, 30, 10, 60, 6);
    walk_on_blocks = 1'b1;
    clear_probe_model();
    repeat (6000) @(negedge clk);
    settle_and_check("walks on block pages");
    walk_on_blocks = 1'b0;

    // 8: walks with redirects, resteers and depth changes every cycle
    set_knobs(70, 50, 40, 15, 8, 20, 70, 10, 1'b0);
    set_probe_knobs(70, 0, 40, 10, 120, 4);
    depth_random = 1'b1;
    repeat (8000) @(negedge clk);
    settle_and_check("walk flushes");

    // 9: prefetch buffer full at random, slow probe port
    set_knobs(70, 40, 40, 5, 3, 10, 70, 10, 1'b0);
    set_probe_knobs(50, 40, 20, 20, 150, 6);
    repeat (6000) @(negedge clk);
    if (pb_full_cycles == 0) error("PB full never raised");
    settle_and_check("pb full");

    // 10: reset in mid-traffic, then traffic from the first cycle after it
    set_knobs(70, 50, 40, 10, 5, 10, 70, 10, 1'b0);
    set_probe_knobs(70, 10, 30, 20, 150, 5);
    repeat (1000) @(negedge clk);
    rst_n = 1'b0;
    reset_models();
    repeat (3) @(negedge clk);
    drops_expected = 0;
    drops_counted = 0;
    issued_counted = 0;
    probes = 0;
    rst_n = 1'b1;
    repeat (3000) @(negedge clk);
    settle_and_check("after reset");

    repeat (20) @(negedge clk);
    if (writes < hits_delivered) begin
      error($sformatf("%0d records for %0d delivered hits", writes, hits_delivered));
    end
    if (errors != 0) $fatal(1, "FAIL test-pfe: %0d errors", errors);
    $display(
        "PASS test-pfe: %0d blocks scanned, %0d translations (two in flight in %0d cycles), %0d records (%0d late), %0d flushes, %0d returns, %0d walks, %0d walk probes, %0d repeats skipped, %0d passed blocks not probed",
        advances, requests, two_in_flight_cycles, writes, late_writes, flushes, returns,
        walk_count, walk_probes, repeats_skipped, passed_dropped);
    $finish;
  end

endmodule
