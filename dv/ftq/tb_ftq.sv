// Self-checking FTQ testbench against a reference queue model.
module tb_ftq;
  import sav_pkg::*;

  parameter int unsigned FtqDepth = 32;
  parameter int unsigned RandomCycles = 20000;

  localparam int unsigned PointerWidth = $clog2(FtqDepth) + 1;
  localparam int unsigned PointerRange = 2 * FtqDepth;
  localparam int unsigned WatchdogCycles = RandomCycles + 400 * FtqDepth * FtqDepth;

  // DUT PORTS
  logic                   clk;
  logic                   rst_n;
  logic                   redirect_valid;
  redirect_t              redirect;
  logic                   commit_valid;
  commit_t                commit;
  logic                   resteer_valid;
  resteer_t               resteer;
  logic                   push_valid;
  ftq_entry_t             push_entry;
  logic                   bpu_ready;
  block_id_t              tail_id;
  ftq_training_t          commit_entry;
  ftq_repair_t            repair_entry;
  logic                   fetch_valid;
  block_id_t              fetch_id;
  ftq_block_t             fetch_entry;
  ftq_xlate_t       [1:0] fetch_xlate;
  logic                   fetch_advance;
  logic                   pfe_valid;
  block_id_t              pfe_id;
  ftq_extent_t            pfe_entry;
  logic                   pfe_advance;
  logic                   pfe_rewind;
  logic                   xlate_valid;
  ftq_xlate_write_t       xlate_write;
  sav_events_t            events;

  sav_ftq #(
      .FtqDepth(FtqDepth)
  ) u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .be_ftq_redirect_valid_i  (redirect_valid),
      .be_ftq_redirect_i        (redirect),
      .be_ftq_commit_valid_i    (commit_valid),
      .be_ftq_commit_i          (commit),
      .fetch_ftq_resteer_valid_i(resteer_valid),
      .fetch_ftq_resteer_i      (resteer),
      .bpu_ftq_push_valid_i     (push_valid),
      .bpu_ftq_push_entry_i     (push_entry),
      .ftq_bpu_ready_o          (bpu_ready),
      .ftq_bpu_tail_id_o        (tail_id),
      .ftq_bpu_commit_entry_o   (commit_entry),
      .ftq_bpu_repair_entry_o   (repair_entry),
      .ftq_fetch_valid_o        (fetch_valid),
      .ftq_fetch_id_o           (fetch_id),
      .ftq_fetch_entry_o        (fetch_entry),
      .ftq_fetch_xlate_o        (fetch_xlate),
      .fetch_ftq_advance_i      (fetch_advance),
      .ftq_pfe_valid_o          (pfe_valid),
      .ftq_pfe_id_o             (pfe_id),
      .ftq_pfe_entry_o          (pfe_entry),
      .pfe_ftq_advance_i        (pfe_advance),
      .pfe_ftq_rewind_i         (pfe_rewind),
      .pfe_ftq_xlate_valid_i    (xlate_valid),
      .pfe_ftq_xlate_i          (xlate_write),
      .ftq_csr_events_o         (events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE MODEL
  // Pointers are kept modulo twice the depth, exactly like block IDs.
  int unsigned m_tail;
  int unsigned m_fetch;
  int unsigned m_prefetch;
  int unsigned m_commit;
  ftq_entry_t  m_entry              [  FtqDepth];
  ftq_xlate_t  m_xlate              [  FtqDepth] [2];
  logic        m_committed_miss;
  int unsigned errors;
  int unsigned cycles;
  int unsigned checks;

  // coverage of the directed goals
  int unsigned cover_keep_at        [FtqDepth+1];
  int unsigned cover_drop_at        [FtqDepth+1];
  int unsigned cover_full_redirect;
  int unsigned cover_rewind_back;
  int unsigned cover_rewind_stay;
  int unsigned cover_rewind_passed;
  int unsigned cover_miss_committed;
  int unsigned cover_hit_committed;
  int unsigned cover_miss_update;

  function automatic int unsigned wrap(int unsigned value);
    return value % PointerRange;
  endfunction

  function automatic int unsigned distance(int unsigned pointer);
    return (pointer + PointerRange - m_commit) % PointerRange;
  endfunction

  function automatic int unsigned index(int unsigned pointer);
    return pointer % FtqDepth;
  endfunction

  function automatic logic model_full();
    return distance(m_tail) == FtqDepth;
  endfunction

  function automatic void model_reset();
    m_tail           = 0;
    m_fetch          = 0;
    m_prefetch       = 0;
    m_commit         = 0;
    m_committed_miss = 1'b0;
    for (int i = 0; i < FtqDepth; i++) begin
      m_xlate[i][0] = '0;
      m_xlate[i][1] = '0;
    end
  endfunction

  // Applies the inputs of one cycle, in the priority order of the queue.
  function automatic void model_step();
    int unsigned r;
    int unsigned f;
    int unsigned pf;
    logic        flush;
    flush = redirect_valid || resteer_valid;
    // The block at commit retires on its last update, and its flag shows one cycle later.
    m_committed_miss = 1'b0;
    if (commit_valid && commit.last) begin
      m_committed_miss = m_entry[index(m_commit)].btb_miss;
      if (m_committed_miss) cover_miss_committed++;
      else cover_hit_committed++;
    end else if (commit_valid && m_entry[index(m_commit)].btb_miss) begin
      cover_miss_update++;
    end
    if (xlate_valid && !flush) begin
      int unsigned b;
      vpn_t        page;
      b = int'(xlate_write.block_id);
      page = m_entry[index(b)].start[VaddrWidth-1:PageOffsetWidth] + vpn_t'(xlate_write.slot);
      if (distance(b) < distance(m_tail) && page == xlate_write.vpn) begin
        m_xlate[index(b)][xlate_write.slot] = xlate_write.xlate;
      end
    end
    if (redirect_valid) begin
      r = int'(redirect.block_id);
      if (redirect.keep) begin
        m_entry[index(r)].next_pc = redirect.target;
        m_entry[index(r)].taken = redirect.taken;
        r = wrap(r + 1);
      end
      m_tail     = r;
      m_fetch    = r;
      m_prefetch = r;
    end else if (resteer_valid) begin
      r = int'(resteer.block_id);
      if (resteer.keep) begin
        m_entry[index(r)].length = block_length_t'((resteer.pc - m_entry[index(r)].start) >> 1);
        m_entry[index(r)].next_pc = resteer.pc;
        m_entry[index(r)].taken = 1'b0;
        m_entry[index(r)].branch_type = BR_NONE;
        r = wrap(r + 1);
      end
      m_tail     = r;
      m_fetch    = r;
      m_prefetch = r;
    end else begin
      if (push_valid && !model_full()) begin
        m_entry[index(m_tail)] = push_entry;
        m_xlate[index(m_tail)][0] = '0;
        m_xlate[index(m_tail)][1] = '0;
        m_tail = wrap(m_tail + 1);
      end
      f  = wrap(m_fetch + (fetch_advance ? 1 : 0));
      pf = wrap(m_prefetch + (pfe_advance ? 1 : 0));
      // a rewind brings a prefetch pointer ahead of fetch back and holds any other
      if (pfe_rewind) pf = (distance(m_prefetch) > distance(f)) ? f : m_prefetch;
      m_fetch = f;
      m_prefetch = (distance(f) > distance(pf)) ? f : pf;
    end
    if (commit_valid && commit.last) begin
      m_commit = wrap(m_commit + 1);
    end
  endfunction

  // CHECKS
  function automatic void report(string what, string actual, string expected);
    errors++;
    if (errors < 20)
      $display("ERROR cycle %0d %s: got %s expected %s", cycles, what, actual, expected);
  endfunction

  function automatic void check_equal(string what, longint unsigned actual,
                                      longint unsigned expected);
    checks++;
    if (actual != expected) report(what, $sformatf("%h", actual), $sformatf("%h", expected));
  endfunction

  // Field views of a model entry, one for each read port
  function automatic ftq_block_t block_view(ftq_entry_t entry);
    ftq_block_t view;
    view.start   = entry.start;
    view.length  = entry.length;
    view.next_pc = entry.next_pc;
    view.taken   = entry.taken;
    return view;
  endfunction

  function automatic ftq_extent_t extent_view(ftq_entry_t entry);
    ftq_extent_t view;
    view.start  = entry.start;
    view.length = entry.length;
    return view;
  endfunction

  function automatic ftq_repair_t repair_view(ftq_entry_t entry);
    ftq_repair_t view;
    view.start   = entry.start;
    view.btb_hit = entry.btb_hit;
    view.btb_way = entry.btb_way;
    view.ghist   = entry.ghist;
    view.ras     = entry.ras;
    return view;
  endfunction

  function automatic ftq_training_t training_view(ftq_entry_t entry);
    ftq_training_t view;
    view.start       = entry.start;
    view.length      = entry.length;
    view.next_pc     = entry.next_pc;
    view.taken       = entry.taken;
    view.branch_type = entry.branch_type;
    view.btb_hit     = entry.btb_hit;
    view.btb_way     = entry.btb_way;
    view.ghist       = entry.ghist;
    view.gshare_row  = entry.gshare_row;
    return view;
  endfunction

  function automatic void check_bits(string what, logic [$bits(ftq_training_t)-1:0] actual,
                                     logic [$bits(ftq_training_t)-1:0] expected);
    checks++;
    if (actual !== expected) report(what, $sformatf("%h", actual), $sformatf("%h", expected));
  endfunction

  function automatic void check_xlate(string what, ftq_xlate_t actual, ftq_xlate_t expected);
    checks++;
    if (actual !== expected) report(what, $sformatf("%h", actual), $sformatf("%h", expected));
  endfunction

  task automatic check_outputs();
    logic        m_fetch_valid;
    int unsigned r;
    sav_events_t m_events;
    m_fetch_valid = m_fetch != m_tail;
    m_events = '0;
    m_events.committed_btb_miss = m_committed_miss;
    check_equal("events", 64'(events), 64'(m_events));
    check_equal("ready", 64'(bpu_ready), 64'(!model_full()));
    check_equal("tail id", 64'(tail_id), 64'(m_tail));
    check_equal("fetch valid", 64'(fetch_valid), 64'(m_fetch_valid));
    check_equal("fetch id", 64'(fetch_id), 64'(m_fetch));
    check_equal("pfe valid", 64'(pfe_valid), 64'(m_prefetch != m_tail));
    check_equal("pfe id", 64'(pfe_id), 64'(m_prefetch));
    if (m_fetch_valid) begin
      check_bits("fetch entry", fetch_entry, block_view(m_entry[index(m_fetch)]));
      check_xlate("fetch xlate 0", fetch_xlate[0], m_xlate[index(m_fetch)][0]);
      check_xlate("fetch xlate 1", fetch_xlate[1], m_xlate[index(m_fetch)][1]);
    end
    if (m_prefetch != m_tail) begin
      check_bits("pfe entry", pfe_entry, extent_view(m_entry[index(m_prefetch)]));
    end
    r = int'(commit.block_id);
    if (commit_valid) begin
      check_bits("commit entry", commit_entry, training_view(m_entry[index(r)]));
    end
    // a redirect takes the repair port from a resteer
    if (redirect_valid) begin
      r = int'(redirect.block_id);
      if (distance(r) < distance(m_tail)) begin
        check_bits("redirect entry", repair_entry, repair_view(m_entry[index(r)]));
      end
    end else if (resteer_valid) begin
      r = int'(resteer.block_id);
      if (distance(r) < distance(m_tail)) begin
        check_bits("resteer entry", repair_entry, repair_view(m_entry[index(r)]));
      end
    end
  endtask

  // STIMULUS
  task automatic clear_inputs();
    redirect_valid = 1'b0;
    redirect       = '0;
    commit_valid   = 1'b0;
    commit         = '0;
    resteer_valid  = 1'b0;
    resteer        = '0;
    push_valid     = 1'b0;
    push_entry     = '0;
    fetch_advance  = 1'b0;
    pfe_advance    = 1'b0;
    pfe_rewind     = 1'b0;
    xlate_valid    = 1'b0;
    xlate_write    = '0;
  endtask

  function automatic ftq_entry_t random_entry();
    ftq_entry_t entry;
    for (int word = 0; word < ($bits(ftq_entry_t) + 31) / 32; word++) begin
      entry[word*32+:32] = $urandom;
    end
    entry.start[0] = 1'b0;
    entry.length = block_length_t'($urandom_range(1, 129));
    entry.branch_type = br_type_e'($urandom_range(0, 7));
    return entry;
  endfunction

  // Returns a pointer in [commit, commit + span].
  function automatic int unsigned pick(int unsigned span);
    return wrap(m_commit + $urandom_range(0, span));
  endfunction

  task automatic set_redirect(int unsigned block, logic keep);
    redirect_valid     = 1'b1;
    redirect           = '0;
    redirect.cause     = redirect_cause_e'($urandom_range(0, 2));
    redirect.target    = {$urandom, $urandom};
    redirect.target[0] = 1'b0;
    redirect.block_id  = block_id_t'(block);
    redirect.keep      = keep;
    redirect.taken     = 1'($urandom);
    if (keep) cover_keep_at[distance(block)]++;
    else cover_drop_at[distance(block)]++;
  endtask

  task automatic set_resteer(int unsigned block, logic keep);
    ftq_entry_t entry;
    entry            = m_entry[index(block)];
    resteer_valid    = 1'b1;
    resteer.block_id = block_id_t'(block);
    resteer.keep     = keep;
    if (keep && entry.length > 1) begin
      resteer.pc = entry.start + vaddr_t'(2 * $urandom_range(1, int'(entry.length) - 1));
    end else begin
      resteer.keep = 1'b0;
      resteer.pc   = entry.start;
    end
  endtask

  // Random legal traffic with the given percentages.
  task automatic random_inputs(int unsigned push_pct, int unsigned advance_pct,
                               int unsigned commit_pct, int unsigned redirect_pct,
                               int unsigned resteer_pct);
    clear_inputs();
    if ($urandom_range(0, 99) < push_pct) begin
      push_valid = 1'b1;
      push_entry = random_entry();
    end
    if (m_fetch != m_tail && $urandom_range(0, 99) < advance_pct) fetch_advance = 1'b1;
    if (m_prefetch != m_tail && $urandom_range(0, 99) < advance_pct) pfe_advance = 1'b1;
    if ($urandom_range(0, 99) < 5) pfe_rewind = 1'b1;
    if (m_commit != m_fetch && $urandom_range(0, 99) < commit_pct) begin
      commit_valid        = 1'b1;
      commit              = '0;
      commit.block_id     = block_id_t'(m_commit);
      commit.last         = 1'($urandom);
      commit.branch_valid = 1'($urandom);
      commit.branch_pc    = {$urandom, $urandom};
      commit.target       = {$urandom, $urandom};
    end
    if ($urandom_range(0, 999) < redirect_pct * 10) begin
      int unsigned block;
      logic        keep;
      block = pick(distance(m_fetch));
      keep  = 1'($urandom) && (block != m_tail);
      if (!keep && block == m_commit && commit_valid) commit.last = 1'b0;
      set_redirect(block, keep);
    end
    if ($urandom_range(0, 999) < resteer_pct * 10 && m_fetch != m_commit) begin
      set_resteer(pick(distance(m_fetch) - 1), 1'($urandom));
      // the cut block's final update can only follow the resteer
      if (resteer.block_id == block_id_t'(m_commit)) commit.last = 1'b0;
    end
    if ($urandom_range(0, 3) != 0) begin
      int unsigned block;
      xlate_valid = 1'b1;
      block = pick(FtqDepth);
      xlate_write.block_id = block_id_t'(block);
      xlate_write.slot = 1'($urandom);
      xlate_write.vpn = m_entry[index(block)].start[VaddrWidth-1:PageOffsetWidth] +
          vpn_t'(xlate_write.slot);
      if ($urandom_range(0, 3) == 0) xlate_write.vpn[3:0] = 4'($urandom);
      xlate_write.xlate.valid = 1'($urandom_range(0, 7) != 0);
      xlate_write.xlate.result = xlate_result_e'($urandom_range(0, 3));
      xlate_write.xlate.ppn = {$urandom, $urandom};
    end
  endtask

  // One clock: check against the model before the edge, then step it.
  task automatic cycle();
    #1;
    check_outputs();
    if ($test$plusargs("trace")) begin
      $display(
          "%0t c%0d t%0d f%0d p%0d | push %0d adv %0d/%0d commit %0d/%0d@%0d red %0d k%0d @%0d rst %0d k%0d @%0d",
          $time, m_commit, m_tail, m_fetch, m_prefetch, push_valid, fetch_advance, pfe_advance,
          commit_valid, commit.last, commit.block_id, redirect_valid, redirect.keep,
          redirect.block_id, resteer_valid, resteer.keep, resteer.block_id);
    end
    @(posedge clk);
    cycles++;
    model_step();
    @(negedge clk);
  endtask

  task automatic do_reset(int unsigned length);
    rst_n = 1'b0;
    clear_inputs();
    model_reset();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Fills to the given occupancy with fetch `ahead` blocks past commit.
  task automatic fill(int unsigned count, int unsigned ahead);
    while (distance(
        m_tail
    ) < count) begin
      clear_inputs();
      push_valid = 1'b1;
      push_entry = random_entry();
      cycle();
    end
    while (distance(
        m_fetch
    ) < ahead) begin
      clear_inputs();
      fetch_advance = 1'b1;
      pfe_advance   = $urandom_range(0, 1);
      cycle();
    end
  endtask

  task automatic drain();
    while (m_commit != m_tail) begin
      clear_inputs();
      if (m_fetch != m_tail) fetch_advance = 1'b1;
      if (m_commit != m_fetch) begin
        commit_valid = 1'b1;
        commit.block_id = block_id_t'(m_commit);
        commit.last = 1'b1;
      end
      cycle();
    end
  endtask

  // DIRECTED SEQUENCES
  task automatic directed_redirect_every_position();
    for (int unsigned keep = 0; keep < 2; keep++) begin
      for (int unsigned position = 0; position <= FtqDepth; position++) begin
        for (int unsigned offset = 0; offset < 3; offset++) begin
          // move the commit pointer so positions wrap differently
          fill(offset + 1, offset + 1);
          drain();
          fill(FtqDepth, FtqDepth);
          clear_inputs();
          if (keep == 1 && position == FtqDepth) begin
            set_redirect(wrap(m_commit + position), 1'b0);
          end else begin
            set_redirect(wrap(m_commit + position), 1'(keep));
          end
          cycle();
          clear_inputs();
          cycle();
          drain();
        end
      end
    end
  endtask

  task automatic directed_full_push_commit();
    for (int unsigned position = 0; position < FtqDepth; position++) begin
      fill(FtqDepth, FtqDepth);
      clear_inputs();
      // full: the BPU holds its push valid until ready
      push_valid = 1'b1;
      push_entry = random_entry();
      commit_valid = 1'b1;
      commit.block_id = block_id_t'(m_commit);
      commit.last = 1'b1;
      set_redirect(wrap(m_commit + position), 1'b1);
      xlate_valid = 1'b1;
      xlate_write.block_id = block_id_t'(wrap(m_commit + position));
      xlate_write.vpn = m_entry[index(m_commit+position)].start[VaddrWidth-1:PageOffsetWidth];
      xlate_write.xlate.valid = 1'b1;
      cover_full_redirect++;
      cycle();
      // one below full: push, commit and redirect together
      clear_inputs();
      push_valid = 1'b1;
      push_entry = random_entry();
      if (m_commit != m_fetch) begin
        commit_valid = 1'b1;
        commit.block_id = block_id_t'(m_commit);
        commit.last = 1'b1;
      end
      set_redirect(pick(distance(m_fetch)), 1'b0);
      if (redirect.block_id == block_id_t'(m_commit)) commit.last = 1'b0;
      cycle();
      drain();
    end
  endtask

  task automatic directed_resteer_every_position();
    for (int unsigned keep = 0; keep < 2; keep++) begin
      for (int unsigned position = 0; position < FtqDepth; position++) begin
        fill(FtqDepth, FtqDepth);
        clear_inputs();
        set_resteer(wrap(m_commit + position), 1'(keep));
        push_valid = 1'b0;
        cycle();
        // resteer and redirect together, the redirect wins
        fill(FtqDepth - 1, FtqDepth - 1);
        clear_inputs();
        set_resteer(wrap(m_commit + position / 2), 1'(keep));
        set_redirect(wrap(m_commit + position), 1'(wrap(m_commit + position) != m_tail));
        push_valid = 1'b1;
        push_entry = random_entry();
        cycle();
        drain();
      end
    end
  endtask

  // Rewinds at every lead of prefetch over fetch, with fetch and prefetch
  // advancing or not in the same cycle.
  task automatic directed_rewind();
    for (int unsigned lead = 0; lead <= FtqDepth - 2; lead++) begin
      for (int unsigned step = 0; step < 4; step++) begin
        drain();
        fill(FtqDepth, 2);
        repeat (lead) begin
          clear_inputs();
          pfe_advance = m_prefetch != m_tail;
          cycle();
        end
        clear_inputs();
        pfe_rewind    = 1'b1;
        fetch_advance = step[0];
        pfe_advance   = step[1] && (m_prefetch != m_tail);
        if (distance(m_prefetch) > distance(m_fetch) + step[0]) cover_rewind_back++;
        else if (distance(m_prefetch) == distance(m_fetch) + step[0]) cover_rewind_stay++;
        else cover_rewind_passed++;
        cycle();
        clear_inputs();
        cycle();
      end
    end
    drain();
  endtask

  // The flag of the youngest block stays through a kept resteer and a kept redirect, and
  // each block retires with one update before its last.
  task automatic directed_miss_flags();
    drain();
    while (distance(
        m_tail
    ) < FtqDepth) begin
      clear_inputs();
      push_valid = 1'b1;
      push_entry = random_entry();
      push_entry.length = 8'd8;
      push_entry.btb_miss = (distance(m_tail) % 3 != 1) || (distance(m_tail) == FtqDepth - 1);
      cycle();
    end
    fill(FtqDepth, FtqDepth);
    clear_inputs();
    set_resteer(wrap(m_commit + FtqDepth - 1), 1'b1);
    cycle();
    clear_inputs();
    set_redirect(wrap(m_commit + FtqDepth - 1), 1'b1);
    cycle();
    while (m_commit != m_tail) begin
      for (int unsigned update = 0; update < 2; update++) begin
        clear_inputs();
        commit_valid    = 1'b1;
        commit.block_id = block_id_t'(m_commit);
        commit.last     = 1'(update);
        cycle();
      end
    end
    clear_inputs();
    cycle();
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycles = 0;
    checks = 0;
    cover_full_redirect = 0;
    cover_rewind_back = 0;
    cover_rewind_stay = 0;
    cover_rewind_passed = 0;
    cover_miss_committed = 0;
    cover_hit_committed = 0;
    cover_miss_update = 0;
    for (int i = 0; i <= FtqDepth; i++) begin
      cover_keep_at[i] = 0;
      cover_drop_at[i] = 0;
    end
    rst_n = 1'b0;
    clear_inputs();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    directed_redirect_every_position();
    directed_full_push_commit();
    directed_resteer_every_position();
    directed_rewind();
    directed_miss_flags();

    // random traffic with resets in mid-traffic
    for (int unsigned i = 0; i < RandomCycles; i++) begin
      if (i % 4000 == 2500) begin
        do_reset($urandom_range(1, 3));
      end
      case ((i / 1000) % 4)
        0: random_inputs(70, 40, 30, 2, 1);
        1: random_inputs(90, 20, 10, 1, 1);
        2: random_inputs(40, 80, 60, 3, 2);
        default: random_inputs(60, 60, 40, 10, 5);
      endcase
      cycle();
    end

    for (int i = 0; i <= FtqDepth; i++) begin
      if (cover_drop_at[i] == 0 || (i < FtqDepth && cover_keep_at[i] == 0)) begin
        $display("ERROR redirect position %0d not covered (keep %0d drop %0d)", i,
                 cover_keep_at[i], cover_drop_at[i]);
        errors++;
      end
    end
    if (cover_rewind_back == 0 || cover_rewind_stay == 0 || cover_rewind_passed == 0) begin
      $display("ERROR rewind cases not covered (back %0d stay %0d passed %0d)", cover_rewind_back,
               cover_rewind_stay, cover_rewind_passed);
      errors++;
    end
    if (cover_miss_committed == 0 || cover_hit_committed == 0 || cover_miss_update == 0) begin
      $display("ERROR commit cases not covered (flagged %0d unflagged %0d flagged not last %0d)",
               cover_miss_committed, cover_hit_committed, cover_miss_update);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS test-ftq depth %0d: %0d cycles, %0d checks", FtqDepth, cycles, checks);
    end else begin
      $display("FAIL test-ftq depth %0d: %0d errors", FtqDepth, errors);
      $fatal(1);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles * 2) @(posedge clk);
    $display("FAIL test-ftq depth %0d: watchdog after %0d cycles", FtqDepth, WatchdogCycles * 2);
    $fatal(1);
  end

endmodule
