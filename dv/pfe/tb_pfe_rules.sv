// Directed prefetch engine tests: pointer return, probe back-pressure, ITLB re-scan and block marks.
module tb_pfe_rules;
  import sav_pkg::*;

  localparam int unsigned FtqDepth = 32;
  localparam int unsigned IdCount = 2 * FtqDepth;
  localparam int unsigned MmuLatency = 3;
  localparam int unsigned WaitLimit = 400;
  localparam logic [35:0] PpnMask = 36'h3_c3c3_c3c3;
  localparam vpn_t PageA = vpn_t'(36'h0_0001_2340);
  localparam vpn_t PageB = PageA + vpn_t'(1);
  localparam vpn_t PageC = PageA + vpn_t'(7);
  localparam vpn_t PageD = PageA + vpn_t'(9);
  localparam vpn_t PageE = PageA + vpn_t'(3);
  localparam vpn_t PageF = PageA + vpn_t'(4);
  localparam vpn_t PageG = PageA + vpn_t'(5);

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
  block_id_t         fetch_id;
  block_id_t         read_id;  // L1-I read pointer, the fetch pointer unless held back
  logic              read_held;
  block_id_t         read_held_id;
  fetch_progress_t   progress;
  logic              pfe_advance;
  logic              pfe_rewind;
  logic              pfe_write_valid;
  ftq_xlate_write_t  pfe_write;
  logic              pfe_req_valid;
  xlate_req_t        pfe_req;
  logic              pfe_req_ready;
  logic              pfe_resp_valid;
  xlate_resp_t       client_resp;
  logic              demand_valid;
  vpn_t              demand_vpn;
  logic              walk_active;
  vaddr_t            walk_start;
  logic              probe_valid;
  icache_probe_req_t probe;
  logic              probe_ready;
  logic              pb_full;
  logic              demand_miss;
  sav_events_t       events;
  logic              fetch_req_valid;
  xlate_req_t        fetch_req;
  logic              fetch_req_ready;
  logic              fetch_resp_valid;
  logic              walk_req_ready;
  logic              walk_resp_valid;
  logic              mmu_req_valid;
  xlate_req_t        mmu_req;
  logic              mmu_resp_valid;
  xlate_resp_t       mmu_resp;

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
      .fetch_pfe_progress_i     (progress),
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
      .icache_pfe_demand_miss_i (demand_miss),
      .icache_pfe_read_id_i     (read_id),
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
      .mmu_arb_req_ready_i      (1'b1),
      .mmu_arb_resp_valid_i     (mmu_resp_valid),
      .mmu_arb_resp_i           (mmu_resp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODEL STATE
  typedef struct {
    vpn_t        vpn;
    logic        prefetch;
    int unsigned due;
  } mmu_answer_t;

  typedef struct {
    line_addr_t  line;
    int unsigned cycle;
  } taken_t;

  vaddr_t      entry_start                                        [IdCount];
  int unsigned entry_bytes                                        [IdCount];
  block_id_t   prefetch_id;
  block_id_t   tail_id;
  mmu_answer_t mmu_queue                                          [      $];
  logic        itlb                                               [  vpn_t];
  logic        itlb_fill;  // a demand translation enters the ITLB
  int unsigned mmu_latency;
  taken_t      taken                                              [      $];
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned drops;
  int unsigned drop_peak;  // most drops counted in one cycle
  int unsigned issued;
  int unsigned rewinds;
  int unsigned rewind_cycle;
  int unsigned queued_at_return;  // MMU queue at the last return
  int unsigned pfe_requests;
  int unsigned pfe_misses;
  int unsigned demand_answer_cycle;
  vpn_t        pfe_request_vpns                                   [      $];

  function automatic ppn_t page_ppn(vpn_t vpn);
    return ppn_t'(vpn ^ PpnMask);
  endfunction

  function automatic line_addr_t line_of(vpn_t vpn, int unsigned index);
    return {page_ppn(vpn), 6'(index)};
  endfunction

  // Fetch has requested the chunks of its block before this one.
  function automatic fetch_progress_t next_chunk_at(vpn_t vpn, int unsigned line,
                                                    int unsigned chunk);
    return '{started: 1'b1, shared: 1'b0, next_chunk: {vpn, 6'(line), 1'(chunk)}};
  endfunction

  function automatic block_id_t id_add(block_id_t id, int unsigned amount);
    return block_id_t'((32'(id) + amount) % IdCount);
  endfunction

  function automatic void error(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(logic condition, string text);
    checks++;
    if (!condition) error(text);
  endfunction

  // FTQ, MMU AND PROBE MODELS
  // Outputs are sampled before the edge and the models move with the DUT.
  always_comb begin
    ftq_valid = (prefetch_id != tail_id);
    ftq_id = prefetch_id;
    ftq_entry = '0;
    ftq_entry.start = entry_start[prefetch_id];
    ftq_entry.length = block_length_t'(entry_bytes[prefetch_id] / 2);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      // FTQ prefetch pointer, fetch held by the test
      if (redirect_valid || resteer_valid) begin
        prefetch_id <= fetch_id;
      end else if (pfe_rewind) begin
        prefetch_id <= fetch_id;
      end else if (pfe_advance) begin
        prefetch_id <= id_add(prefetch_id, 1);
      end
      if (pfe_rewind) begin
        rewinds <= rewinds + 1;
        rewind_cycle <= cycle;
        queued_at_return <= mmu_queue.size();
      end
      // MMU: the result is fixed when the request is taken
      if (mmu_resp_valid) void'(mmu_queue.pop_front());
      if (mmu_req_valid) begin
        mmu_queue.push_back('{vpn: mmu_req.vpn, prefetch: mmu_req.prefetch,
                            due: cycle + mmu_latency});
        if (!mmu_req.prefetch && itlb_fill) itlb[mmu_req.vpn] = 1'b1;
      end
      if (pfe_req_valid && pfe_req_ready) begin
        pfe_requests <= pfe_requests + 1;
        pfe_request_vpns.push_back(pfe_req.vpn);
      end
      if (pfe_resp_valid && client_resp.result != XLATE_OK) pfe_misses <= pfe_misses + 1;
      if (demand_valid) demand_answer_cycle <= cycle;
      // probes and events
      if (probe_valid && probe_ready) taken.push_back('{line: probe.line, cycle: cycle});
      drops <= drops + int'(events.prefetch_dropped);
      if (int'(events.prefetch_dropped) > drop_peak) drop_peak <= int'(events.prefetch_dropped);
      if (events.prefetch_issued) issued <= issued + 1;
    end
  end

  // The answer is driven at the falling edge, because the queue changes at the rising one.
  always @(negedge clk) begin
    mmu_resp_valid = (mmu_queue.size() != 0) && (mmu_queue[0].due <= cycle);
    mmu_resp = '0;
    if (mmu_resp_valid) begin
      mmu_resp.ppn = page_ppn(mmu_queue[0].vpn);
      mmu_resp.result = (mmu_queue[0].prefetch && !itlb.exists(mmu_queue[0].vpn)) ? XLATE_MISS :
          XLATE_OK;
    end
  end

  // STIMULUS HELPERS
  task automatic push_block(vpn_t vpn, int unsigned offset, int unsigned bytes);
    if (bytes < 2 || bytes > 2 * ((1 << BlockLengthWidth) - 1))
      $fatal(1, "block of %0d bytes", bytes);
    entry_start[tail_id] = {vpn, 12'(offset)};
    entry_bytes[tail_id] = bytes;
    tail_id = id_add(tail_id, 1);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_demand_miss(output logic returned);
    @(negedge clk);
    demand_miss = 1'b1;
    #1;
    returned = pfe_rewind;
    @(negedge clk);
    demand_miss = 1'b0;
  endtask

  // Takes probes one at a time: ready for one cycle once a probe is offered.
  task automatic take_one(output line_addr_t line);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    #1;
    while (!probe_valid && waited < WaitLimit) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (!probe_valid) begin
      error("no probe offered");
      line = '0;
      return;
    end
    line = probe.line;
    probe_ready = 1'b1;
    @(negedge clk);
    probe_ready = 1'b0;
  endtask

  task automatic expect_lines(string name, line_addr_t expected[$]);
    line_addr_t line;
    foreach (expected[i]) begin
      take_one(line);
      check(line == expected[i], $sformatf(
            "%s: probe %0d is line %h, expected %h", name, i, line, expected[i]));
    end
  endtask

  // Compares the probes taken after index first with the lines expected.
  task automatic expect_new_lines(string name, int unsigned first, line_addr_t expected[$]);
    check(taken.size() == first + expected.size(), $sformatf(
          "%s: %0d probes, expected %0d", name, taken.size() - first, expected.size()));
    foreach (expected[i]) begin
      if (first + i < taken.size())
        check(taken[first+i].line == expected[i], $sformatf(
              "%s: probe %0d is %h, expected %h", name, i, taken[first+i].line, expected[i]));
    end
  endtask

  // Waits until nothing more is offered and the queue is scanned.
  task automatic settle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = (probe_valid || pfe_req_valid || mmu_queue.size() != 0 || ftq_valid) ? 0 : quiet + 1;
    end
  endtask

  task automatic wait_return(string name, int unsigned expected_returns);
    idle(mmu_latency + 4);
    check(rewinds == expected_returns, $sformatf(
          "%s: %0d returns, expected %0d", name, rewinds, expected_returns));
  endtask

  task automatic demand_translate(vpn_t vpn);
    @(negedge clk);
    fetch_req_valid = 1'b1;
    fetch_req = '{vpn: vpn, prefetch: 1'b0};
    #1;
    while (!fetch_req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    fetch_req_valid = 1'b0;
  endtask

  task automatic flush_all(logic use_resteer);
    @(negedge clk);
    if (use_resteer) resteer_valid = 1'b1;
    else redirect_valid = 1'b1;
    tail_id = fetch_id;
    @(negedge clk);
    redirect_valid = 1'b0;
    resteer_valid  = 1'b0;
  endtask

  assign read_id = read_held ? read_held_id : fetch_id;

  task automatic reset_dut();
    rst_n = 1'b0;
    read_held = 1'b0;
    read_held_id = '0;
    redirect_valid = 1'b0;
    redirect = '0;
    resteer_valid = 1'b0;
    config_in = '{prefetch_enable: 1'b1, throttle_depth: ThrottleWidth'(4)};
    fetch_id = '0;
    progress = '0;
    prefetch_id = '0;
    tail_id = '0;
    probe_ready = 1'b0;
    pb_full = 1'b0;
    demand_miss = 1'b0;
    fetch_req_valid = 1'b0;
    fetch_req = '0;
    walk_active = 1'b0;
    walk_start = '0;
    mmu_queue.delete();
    itlb.delete();
    itlb_fill   = 1'b1;
    mmu_latency = MmuLatency;
    taken.delete();
    pfe_request_vpns.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // POINTER RETURN
  // Block 0 lists line 8 of page A, blocks 1 to 5 lines 0 to 4, and block 6 line 0 again (a
  // loop). A return passes over the fetch block, so with fetch at block 0 the first line
  // listed after it equals the last line listed before it. The engine is ahead when the
  // fourth-last probe taken is of a block at least two past fetch.
  task automatic take_and_pulse(string name, line_addr_t expected, logic expect_return);
    line_addr_t line;
    logic       returned;
    take_one(line);
    check(line == expected, $sformatf("%s: probe of line %h, expected %h", name, line, expected));
    pulse_demand_miss(returned);
    check(returned == expect_return, $sformatf(
          "%s: return %0d after a demand miss, expected %0d", name, returned, expect_return));
  endtask

  task automatic test_pointer_return();
    logic        returned;
    line_addr_t  line;
    line_addr_t  held;
    int unsigned requests_before;
    $display("pointer return");
    reset_dut();
    itlb[PageA] = 1'b1;
    push_block(PageA, 64 * 8, 64);
    for (int unsigned index = 0; index < 5; index++) push_block(PageA, 64 * index, 64);
    push_block(PageA, 0, 64);
    progress = next_chunk_at(PageA, 8, 1);

    // before four probes, and while the fourth-last is within a block of fetch: no return
    take_and_pulse("block 0", line_of(PageA, 8), 1'b0);
    take_and_pulse("block 1", line_of(PageA, 0), 1'b0);
    take_and_pulse("block 2", line_of(PageA, 1), 1'b0);
    take_and_pulse("block 3", line_of(PageA, 2), 1'b0);
    take_and_pulse("block 4", line_of(PageA, 3), 1'b0);
    requests_before = pfe_requests;
    take_and_pulse("block 5", line_of(PageA, 4), 1'b1);

    // The probe of block 6, loaded when line 5 was taken, stays offered across the return,
    // unchanged and not counted as dropped.
    #1;
    check(probe_valid, "probe of block 6 withdrawn by the return");
    held = probe.line;
    check(held == line_of(PageA, 0), "probe held across the return is not line 0 of block 6");
    repeat (10) begin
      @(negedge clk);
      #1;
      check(probe_valid && probe.line == held, "probe held at a return withdrawn or changed");
    end
    check(drops == 0, $sformatf("%0d drops counted at a return", drops));

    // no probe of the new scan taken: not ahead, however many demand misses come
    repeat (3) begin
      pulse_demand_miss(returned);
      check(!returned, "demand miss before any probe after a return: returned again");
    end

    // The held probe, taken after the return, is not a probe of the new scan, which passes
    // over block 0 and restarts from block 1 with the page translated again and its line
    // probed although it equals the last line listed.
    take_and_pulse("held probe", held, 1'b0);
    take_and_pulse("block 1 again", line_of(PageA, 0), 1'b0);
    check(pfe_requests == requests_before + 1, $sformatf(
          "after return: %0d translations of page A, expected one", pfe_requests - requests_before
          ));
    take_and_pulse("block 2 again", line_of(PageA, 1), 1'b0);
    take_and_pulse("block 3 again", line_of(PageA, 2), 1'b0);
    take_and_pulse("block 4 again", line_of(PageA, 3), 1'b0);

    // fetch moves to block 1 and requests its first chunk, so the fourth-last probe (block 2)
    // is within a block of it
    fetch_id = id_add(fetch_id, 1);
    progress = next_chunk_at(PageA, 0, 1);
    take_and_pulse("block 5 with fetch at block 1", line_of(PageA, 4), 1'b0);
    take_and_pulse("block 6 with fetch at block 1", line_of(PageA, 0), 1'b1);

    // after a redirect, demand misses in cold code never return the pointer, and the redirect
    // withdraws the probe of the new scan still offered
    wait (probe_valid);
    idle(2);
    #1;
    check(drops == 0, $sformatf("%0d drops counted before the redirect", drops));
    check(probe_valid && probe.line == line_of(PageA, 1),
          "line 1 of block 2 not offered before the redirect");
    flush_all(1'b0);
    push_block(PageA, 1024, 256);
    repeat (4) begin
      pulse_demand_miss(returned);
      check(!returned, "demand miss after a redirect with no probe: returned");
    end
    probe_ready = 1'b1;
    settle();
    probe_ready = 1'b0;
    check(drops == 1, $sformatf("%0d drops counted for the redirect, expected 1", drops));
    check(rewinds == 2, $sformatf("pointer return: %0d returns, expected 2", rewinds));
  endtask

  // RETURN OVER THE FETCH BLOCK
  // Block 0 lists line 10, block 1 lines 11 and 12, and blocks 2 to 9 lines 13 to 20. Fetch
  // has finished block 0, and a return passes over only the lines of block 1 that fetch has
  // requested: none, the first line, then both. The probe of line 18 is held across each
  // return, and the engine is brought ahead again between them.
  task automatic return_over(string name, fetch_progress_t fetch_at, line_addr_t expected[$]);
    logic returned;
    progress = fetch_at;
    pulse_demand_miss(returned);
    check(returned, $sformatf("%s: no return after a demand miss ahead of fetch", name));
    expected.push_front(line_of(PageA, 18));
    expect_lines(name, expected);
  endtask

  task automatic test_return_over_fetch_block();
    $display("return over the fetch block");
    reset_dut();
    itlb[PageA] = 1'b1;
    push_block(PageA, 64 * 10, 64);
    push_block(PageA, 64 * 11, 128);
    for (int unsigned index = 13; index <= 20; index++) push_block(PageA, 64 * index, 64);
    for (int unsigned index = 10; index <= 17; index++)
      expect_lines("ahead", '{line_of(PageA, index)});
    fetch_id = id_add(fetch_id, 1);
    return_over("block 1 untouched", '0, '{line_of(PageA, 11), line_of(PageA, 12)});
    for (int unsigned index = 13; index <= 17; index++)
      expect_lines("ahead again", '{line_of(PageA, index)});
    return_over("first line of block 1 requested", next_chunk_at(PageA, 12, 0),
                '{line_of(PageA, 12), line_of(PageA, 13)});
    for (int unsigned index = 14; index <= 17; index++)
      expect_lines("ahead again", '{line_of(PageA, index)});
    return_over("both lines of block 1 requested", next_chunk_at(PageA, 12, 1),
                '{line_of(PageA, 13), line_of(PageA, 14)});
    check(rewinds == 3, $sformatf("return over the fetch block: %0d returns, expected 3", rewinds));
  endtask

  // RETURN AND FLUSH
  // The engine is brought ahead as in the pointer return case, and the demand miss that
  // would return it comes in the cycle of a redirect or resteer, which wins.
  task automatic test_return_and_flush(logic use_resteer);
    logic       returned;
    line_addr_t line;
    $display("pointer return with a %s", use_resteer ? "resteer" : "redirect");
    reset_dut();
    itlb[PageA] = 1'b1;
    push_block(PageA, 64 * 8, 64);
    for (int unsigned index = 0; index < 5; index++) push_block(PageA, 64 * index, 64);
    push_block(PageA, 0, 64);
    take_and_pulse("block 0", line_of(PageA, 8), 1'b0);
    for (int unsigned index = 0; index < 4; index++) begin
      take_and_pulse($sformatf("block %0d", index + 1), line_of(PageA, index), 1'b0);
    end
    take_one(line);
    check(line == line_of(PageA, 4), "block 5: probe of another line");

    @(negedge clk);
    demand_miss = 1'b1;
    if (use_resteer) resteer_valid = 1'b1;
    else redirect_valid = 1'b1;
    tail_id = fetch_id;
    #1;
    returned = pfe_rewind;
    @(negedge clk);
    demand_miss    = 1'b0;
    redirect_valid = 1'b0;
    resteer_valid  = 1'b0;
    check(!returned, "pointer return in the cycle of a flush");

    // the scan restarts at the flush and lists the new block
    push_block(PageA, 64 * 20, 64);
    expect_lines("block after the flush", '{line_of(PageA, 20)});
    check(rewinds == 0, $sformatf("%0d returns with a flush in the cycle", rewinds));
  endtask

  // BACK-PRESSURE
  task automatic test_back_pressure();
    line_addr_t  line;
    int unsigned drops_before;
    int unsigned misses_before;
    int unsigned waited;
    $display("back-pressure");
    reset_dut();
    itlb[PageA] = 1'b1;
    push_block(PageA, 0, 256);
    push_block(PageA, 256, 256);

    // ready low: the probe is held unchanged and nothing is dropped
    wait (probe_valid);
    line = probe.line;
    repeat (60) begin
      @(negedge clk);
      check(probe_valid && probe.line == line, "probe under back-pressure withdrawn or changed");
    end
    check(drops == 0 && issued == 0, $sformatf(
          "back-pressure: %0d drops and %0d issued counted", drops, issued));

    // PB full: the held probe stays, and no new probe follows it
    pb_full = 1'b1;
    @(negedge clk);
    check(probe_valid && probe.line == line, "probe withdrawn when the PB filled");
    probe_ready = 1'b1;
    @(negedge clk);
    probe_ready = 1'b0;
    repeat (30) begin
      @(negedge clk);
      check(!probe_valid, "new probe offered while the PB is full");
    end
    pb_full = 1'b0;
    expect_lines("after PB full", '{line_of(PageA, 1), line_of(PageA, 2)});
    idle(2);
    check(issued == 3, $sformatf("back-pressure: %0d issued, expected 3", issued));

    // a held probe leaves on a redirect, a resteer and the enable going low, counted each time
    for (int unsigned cause = 0; cause < 3; cause++) begin
      drops_before = drops;
      push_block(PageA, 2048, 256);
      wait (probe_valid);
      idle(3);
      if (cause == 2) begin
        @(negedge clk);
        config_in.prefetch_enable = 1'b0;
        idle(3);
        config_in.prefetch_enable = 1'b1;
        tail_id = prefetch_id;
        fetch_id = prefetch_id;
      end else begin
        flush_all(cause == 1);
      end
      idle(3);
      check(drops == drops_before + 1, $sformatf(
            "withdrawn probe (cause %0d): %0d drops counted", cause, drops - drops_before));
    end

    // a translation miss drops the page's lines, counted once per translation
    drops_before  = drops;
    misses_before = pfe_misses;
    push_block(PageC, 0, 128);
    push_block(PageC, 128, 128);
    probe_ready = 1'b1;
    settle();
    check(pfe_misses > misses_before, "page C: no translation miss");
    check(
        drops - drops_before == pfe_misses - misses_before, $sformatf(
        "page C: %0d drops counted for %0d misses", drops - drops_before, pfe_misses - misses_before
        ));
    foreach (taken[i]) begin
      check(taken[i].line[LineAddrWidth-1:6] != page_ppn(PageC),
            "line of a page that missed the ITLB probed");
    end
    probe_ready = 1'b0;

    // A translation miss answered in the cycle in which the enable goes low and withdraws a
    // held probe: both count, as two drops in one cycle.
    drops_before = drops;
    drop_peak = 0;
    push_block(PageA, 3072, 64);
    wait (probe_valid);
    idle(2);
    push_block(PageC, 1024, 64);
    waited = 0;
    do begin
      @(negedge clk);
      #1;
      waited++;
    end while (!(mmu_resp_valid && mmu_queue[0].vpn == PageC) && waited < WaitLimit);
    check(mmu_resp_valid && probe_valid, "no page C answer while a probe is held");
    config_in.prefetch_enable = 1'b0;
    idle(3);
    config_in.prefetch_enable = 1'b1;
    tail_id = prefetch_id;
    fetch_id = prefetch_id;
    idle(3);
    check(drops == drops_before + 2, $sformatf(
          "withdrawn probe and translation miss in one cycle: %0d drops, expected 2",
          drops - drops_before
          ));
    check(drop_peak == 2, $sformatf(
          "withdrawn probe and translation miss in one cycle: at most %0d counted in a cycle",
          drop_peak
          ));
  endtask

  // ITLB RE-SCAN
  // Blocks 0 to 3 list the last four lines of page A, blocks 4 to 9 the first six lines of
  // page B, which misses the ITLB until fetch translates it.
  task automatic test_rescan();
    line_addr_t expected[$];
    int unsigned drops_before;
    int unsigned first;
    int unsigned requests_before;
    $display("ITLB re-scan");
    reset_dut();
    itlb[PageA] = 1'b1;
    for (int unsigned index = 60; index < 64; index++) push_block(PageA, 64 * index, 64);
    for (int unsigned index = 0; index < 6; index++) push_block(PageB, 64 * index, 64);
    probe_ready = 1'b1;
    settle();
    check(taken.size() == 4, $sformatf("page B missed: %0d probes, expected 4", taken.size()));
    check(drops == 6, $sformatf("page B missed: %0d drops, expected 6", drops));

    // fetch enters page B at block 4 and translates it
    fetch_id = id_add(fetch_id, 4);
    first = taken.size();
    requests_before = pfe_requests;
    demand_translate(PageB);
    do begin
      @(negedge clk);
      #1;
    end while (!demand_valid);
    @(negedge clk);
    #1;
    check(pfe_rewind, "no return in the cycle after the demand translation of page B");
    settle();
    for (int unsigned index = 0; index < 6; index++) expected.push_back(line_of(PageB, index));
    check(taken.size() == first + 6, $sformatf(
          "page B re-scan: %0d probes, expected 6", taken.size() - first));
    foreach (expected[i]) begin
      if (first + i < taken.size())
        check(taken[first+i].line == expected[i], $sformatf(
              "page B re-scan: probe %0d is %h, expected %h", i, taken[first+i].line, expected[i]));
    end
    check(rewinds == 1, $sformatf("page B: %0d returns, expected 1", rewinds));
    check(pfe_requests == requests_before, $sformatf(
          "page B re-scan: %0d prefetch translations, expected none after the demand answer",
          pfe_requests - requests_before
          ));

    // the page is no longer remembered, so a second demand translation does not return
    demand_translate(PageB);
    idle(MmuLatency + 4);
    check(rewinds == 1, "second demand translation of page B returned");

    // an MMU that fills its ITLB late: the demand answer for page D stands in for the miss
    itlb_fill = 1'b0;
    demand_translate(PageD);
    idle(MmuLatency + 4);
    drops_before = drops;
    first = taken.size();
    push_block(PageD, 0, 128);
    settle();
    check(drops == drops_before, "page D: prefetch dropped although fetch had translated it");
    check(taken.size() == first + 2 && taken[first].line == line_of(PageD, 0
          ) && taken[first+1].line == line_of(PageD, 1),
          "page D: lines not probed with the demand translation");

    // a redirect forgets the pages that missed
    push_block(PageC, 0, 64);
    settle();
    flush_all(1'b0);
    itlb_fill = 1'b1;
    demand_translate(PageC);
    idle(MmuLatency + 4);
    check(rewinds == 1, "demand translation of a page dropped before a redirect returned");
    probe_ready = 1'b0;
  endtask

  // ITLB RE-SCAN OVER THREE PAGES
  // Block 0 lists the last line of page A, blocks 1 and 2 the first lines of page B, block 3
  // a line of page C and blocks 4 and 5 lines of page D. Pages B, C and D miss the ITLB, as
  // at the end of a loop whose last block ends on a page of its own before the loop head's
  // page. Fetch reaches page B first, so its demand translation must return.
  task automatic test_rescan_three_pages();
    int unsigned first;
    $display("ITLB re-scan over three dropped pages");
    reset_dut();
    itlb[PageA] = 1'b1;
    push_block(PageA, 64 * 63, 64);
    push_block(PageB, 0, 64);
    push_block(PageB, 64, 64);
    push_block(PageC, 0, 64);
    push_block(PageD, 0, 64);
    push_block(PageD, 64, 64);
    probe_ready = 1'b1;
    settle();
    check(taken.size() == 1, $sformatf("three pages missed: %0d probes, expected 1", taken.size()));
    check(drops == 5, $sformatf("three pages missed: %0d drops, expected 5", drops));

    // the return lists page B and drops pages C and D again
    fetch_id = id_add(fetch_id, 1);
    first = taken.size();
    demand_translate(PageB);
    wait_return("page B, first of three", 1);
    settle();
    expect_new_lines("page B re-scan", first, '{line_of(PageB, 0), line_of(PageB, 1)});

    fetch_id = id_add(fetch_id, 2);
    first = taken.size();
    demand_translate(PageC);
    wait_return("page C, after the return of page B", 2);
    settle();
    expect_new_lines("page C re-scan", first, '{line_of(PageC, 0)});

    fetch_id = id_add(fetch_id, 1);
    first = taken.size();
    demand_translate(PageD);
    wait_return("page D, after the return of page C", 3);
    settle();
    expect_new_lines("page D re-scan", first, '{line_of(PageD, 0), line_of(PageD, 1)});
    probe_ready = 1'b0;
  endtask

  // ITLB RE-SCAN WITH ANSWERS AFTER THE RETURN
  // Block 0 lists a line of page A, block 1 a line of page B, which misses, and block 2 a line
  // of page E, which hits and then leaves the ITLB. Blocks 3 and 4, on pages F and G, are
  // pushed after fetch has asked for page B, so with a slow MMU their misses are answered
  // after the return. The return lists pages E, F and G again, and page E, the first that it
  // drops, must be remembered.
  task automatic test_rescan_late_answers();
    int unsigned first;
    $display("ITLB re-scan with answers after the return");
    reset_dut();
    mmu_latency = 12;
    itlb[PageA] = 1'b1;
    itlb[PageE] = 1'b1;
    push_block(PageA, 64 * 63, 64);
    push_block(PageB, 0, 64);
    push_block(PageE, 0, 64);
    probe_ready = 1'b1;
    settle();
    check(taken.size() == 2, $sformatf("page B missed: %0d probes, expected 2", taken.size()));
    itlb.delete(PageE);

    fetch_id = id_add(fetch_id, 1);
    first = taken.size();
    fork
      demand_translate(PageB);
      begin
        idle(2);
        push_block(PageF, 0, 64);
        push_block(PageG, 0, 64);
      end
    join
    wait_return("page B with late answers", 1);
    check(queued_at_return == 2, $sformatf(
          "%0d translations unanswered at the return, expected those of pages F and G",
          queued_at_return
          ));
    settle();
    expect_new_lines("page B re-scan", first, '{line_of(PageB, 0)});

    fetch_id = id_add(fetch_id, 1);
    first = taken.size();
    demand_translate(PageE);
    wait_return("page E after late answers", 2);
    settle();
    expect_new_lines("page E re-scan", first, '{line_of(PageE, 0)});
    probe_ready = 1'b0;
  endtask

  // ITLB RE-SCAN WITH PAGES THAT FETCH NEVER TRANSLATES
  // Blocks 0 to 5 list lines 0 to 5 of page A and blocks 6 and 7 lines 0 and 1 of page E, all
  // translated and recorded. Both pages then leave the ITLB, and a demand miss returns the
  // scan to fetch at block 0, so blocks 1 to 7 miss and both pages are remembered. Fetch holds
  // page A in its page register and takes page E from the FTQ records, so it never
  // translates either. With lost_page set, blocks 8 and 9 on page G are listed before the
  // return and miss while the list is full, and the release of page E must return the scan.
  // Otherwise blocks 8 and 9 on page F are pushed after fetch has passed blocks 1 and 6. In
  // both cases the dropped page must be re-scanned when fetch translates it.
  task automatic test_rescan_untranslated(logic lost_page);
    logic        returned;
    vpn_t        dropped;
    int unsigned first;
    if (lost_page) $display("ITLB re-scan with pages that fetch never translates, one page lost");
    else $display("ITLB re-scan with pages that fetch never translates");
    reset_dut();
    dropped = lost_page ? PageG : PageF;
    itlb[PageA] = 1'b1;
    itlb[PageE] = 1'b1;
    for (int unsigned index = 0; index < 6; index++) push_block(PageA, 64 * index, 64);
    push_block(PageE, 0, 64);
    push_block(PageE, 64, 64);
    if (lost_page) begin
      push_block(PageG, 0, 64);
      push_block(PageG, 64, 64);
    end
    progress = next_chunk_at(PageA, 0, 1);
    probe_ready = 1'b1;
    settle();
    check(taken.size() == 8, $sformatf("pages A and E: %0d probes, expected 8", taken.size()));

    // both pages leave the ITLB, and the return lists blocks 1 to 7 again
    itlb.delete(PageA);
    itlb.delete(PageE);
    first = taken.size();
    pulse_demand_miss(returned);
    check(returned, "no return after a demand miss ahead of fetch");
    settle();
    check(taken.size() == first, $sformatf(
          "pages A and E out of the ITLB: %0d probes after the return", taken.size() - first));

    // fetch passes blocks 1 to 7 one at a time, with no demand translation
    for (int unsigned block = 1; block <= 8; block++) begin
      @(negedge clk);
      fetch_id = id_add(fetch_id, 1);
      progress = '0;
      idle(3);
    end
    settle();
    check(rewinds == (lost_page ? 2 : 1), $sformatf(
          "fetch past the remembered pages: %0d returns, expected %0d", rewinds, lost_page ? 2 : 1
          ));

    if (!lost_page) begin
      push_block(PageF, 0, 64);
      push_block(PageF, 64, 64);
      settle();
    end
    first = taken.size();
    check(first == 8, $sformatf(
          "page %s dropped: %0d probes, expected 8", lost_page ? "G" : "F", first));
    demand_translate(dropped);
    wait_return("demand translation of the page dropped last", lost_page ? 3 : 2);
    settle();
    expect_new_lines("re-scan of the page dropped last", first,
                     '{line_of(dropped, 0), line_of(dropped, 1)});
    probe_ready = 1'b0;
  endtask

  // REVIEW GAP CASES
  // Requests that meet in one cycle, with the outcomes the specification gives.
  task automatic ahead_on_page_a();
    itlb[PageA] = 1'b1;
    for (int unsigned index = 0; index < 6; index++) push_block(PageA, 64 * index, 64);
    for (int unsigned index = 0; index < 6; index++)
      expect_lines("ahead", '{line_of(PageA, index)});
  endtask

  task automatic test_meet();
    line_addr_t  line;
    int unsigned rewinds_before;
    int unsigned drops_before;
    int unsigned issued_before;
    $display("requests that meet");

    // a demand miss while ahead, in the cycle of a redirect or resteer: no return, and the
    // block at the new prefetch pointer is listed
    for (int unsigned cause = 0; cause < 2; cause++) begin
      reset_dut();
      ahead_on_page_a();
      rewinds_before = rewinds;
      @(negedge clk);
      demand_miss = 1'b1;
      if (cause == 0) redirect_valid = 1'b1;
      else resteer_valid = 1'b1;
      tail_id = fetch_id;
      #1;
      check(!pfe_rewind, $sformatf("return in the cycle of a flush (cause %0d)", cause));
      @(negedge clk);
      demand_miss = 1'b0;
      redirect_valid = 1'b0;
      resteer_valid = 1'b0;
      push_block(PageA, 64 * 20, 64);
      expect_lines($sformatf("first block after a flush with a demand miss (cause %0d)", cause),
                   '{line_of(PageA, 20)});
      check(rewinds == rewinds_before, $sformatf(
            "%0d returns for a demand miss in a flush cycle (cause %0d)",
            rewinds - rewinds_before,
            cause
            ));
    end

    // The return of a re-scan and the return of a demand miss in one cycle: one return, and
    // the block at fetch is listed.
    reset_dut();
    ahead_on_page_a();
    push_block(PageB, 0, 64);
    push_block(PageA, 64 * 6, 64);
    expect_lines("after the page that missed", '{line_of(PageA, 6)});
    idle(8);
    rewinds_before = rewinds;
    demand_translate(PageB);
    do begin
      @(negedge clk);
      #1;
    end while (!demand_valid);
    @(negedge clk);
    demand_miss = 1'b1;
    #1;
    check(pfe_rewind, "no return when a re-scan and a demand miss meet");
    @(negedge clk);
    demand_miss = 1'b0;
    idle(4);
    check(rewinds == rewinds_before + 1, $sformatf(
          "%0d returns when a re-scan and a demand miss meet, expected 1", rewinds - rewinds_before
          ));
    expect_lines("after a re-scan and a demand miss", '{line_of(PageA, 0), line_of(PageA, 1)});

    // a probe taken in the cycle of a redirect or resteer counts as issued and not as dropped
    for (int unsigned cause = 0; cause < 2; cause++) begin
      reset_dut();
      itlb[PageA] = 1'b1;
      push_block(PageA, 64 * 30, 128);
      wait (probe_valid);
      drops_before  = drops;
      issued_before = issued;
      @(negedge clk);
      probe_ready = 1'b1;
      if (cause == 0) redirect_valid = 1'b1;
      else resteer_valid = 1'b1;
      tail_id = fetch_id;
      @(negedge clk);
      probe_ready = 1'b0;
      redirect_valid = 1'b0;
      resteer_valid = 1'b0;
      idle(4);
      check(issued == issued_before + 1, $sformatf(
            "probe taken in a flush cycle (cause %0d): %0d issued, expected 1",
            cause,
            issued - issued_before
            ));
      check(drops == drops_before, $sformatf(
            "probe taken in a flush cycle (cause %0d): %0d dropped, expected 0",
            cause,
            drops - drops_before
            ));
    end

    // a translation miss counts one, however many lines the block has on the page
    reset_dut();
    drops_before = drops;
    push_block(PageC, 0, 256);
    probe_ready = 1'b1;
    settle();
    probe_ready = 1'b0;
    check(drops == drops_before + 1, $sformatf(
          "four-line block on a page that missed: %0d drops, expected 1", drops - drops_before));
  endtask

  // BLOCK MARKS
  // A probe names the block that listed its line and is fresh while the L1-I's read pointer
  // has not left that block. Fetch leaves blocks while a probe is offered and while a job waits
  // in the queue, and both are then offered as stale. A probe stays fresh while the fetch
  // pointer has moved on but the read pointer is held at its block. Throttled probes name the
  // block after the FTQ tail, the block that the walk pushes.
  task automatic take_marked(string name, line_addr_t line, block_id_t block, logic fresh);
    line_addr_t taken_line;
    @(negedge clk);
    #1;
    for (int unsigned waited = 0; !probe_valid && waited < WaitLimit; waited++) begin
      @(negedge clk);
      #1;
    end
    check(
        probe_valid && (probe.line == line) && (probe.block_id == block) && (probe.fresh == fresh),
        $sformatf(
        "%s: probe %0d of line %h, block %0d, fresh %0d, expected line %h, block %0d, fresh %0d",
        name,
        probe_valid,
        probe.line,
        probe.block_id,
        probe.fresh,
        line,
        block,
        fresh
        ));
    take_one(taken_line);
  endtask

  task automatic test_block_marks();
    $display("block marks");
    reset_dut();
    itlb[PageA] = 1'b1;
    push_block(PageA, 64 * 2, 64);
    push_block(PageA, 64 * 5, 64);
    push_block(PageA, 64 * 9, 64);
    idle(mmu_latency + 8);
    check(probe_valid && probe.fresh && (probe.block_id == 0),
          "probe of the fetch block not offered as fresh");
    @(negedge clk);
    fetch_id = id_add(fetch_id, 1);
    idle(2);
    take_marked("offered while fetch left", line_of(PageA, 2), 0, 1'b0);
    idle(2);
    check(probe_valid && probe.fresh && (probe.block_id == 1),
          "probe of a block ahead of fetch not offered as fresh");
    @(negedge clk);
    fetch_id = id_add(fetch_id, 2);
    idle(2);
    take_marked("offered while fetch left", line_of(PageA, 5), 1, 1'b0);
    take_marked("queued while fetch left", line_of(PageA, 9), 2, 1'b0);
    push_block(PageA, 64 * 12, 64);
    @(negedge clk);
    read_held_id = fetch_id;
    read_held = 1'b1;
    fetch_id = id_add(fetch_id, 1);
    take_marked("fetch pointer past its block, read pointer held", line_of(PageA, 12), 3, 1'b1);
    @(negedge clk);
    read_held = 1'b0;
    settle();
    @(negedge clk);
    config_in.throttle_depth = ThrottleWidth'(2);
    walk_start = {PageA, 12'(64 * 20 + 6)};
    walk_active = 1'b1;
    take_marked("throttled", line_of(PageA, 21), id_add(tail_id, 1), 1'b1);
    take_marked("throttled", line_of(PageA, 22), id_add(tail_id, 1), 1'b1);
    @(negedge clk);
    walk_active = 1'b0;
    settle();
    check(!probe_valid, "probe offered after the throttled lines");
  endtask

  // MAIN
  initial begin
    errors = 0;
    checks = 0;
    drops = 0;
    drop_peak = 0;
    issued = 0;
    rewinds = 0;
    pfe_requests = 0;
    pfe_misses = 0;
    test_pointer_return();
    rewinds = 0;
    test_return_over_fetch_block();
    rewinds = 0;
    test_return_and_flush(1'b0);
    rewinds = 0;
    test_return_and_flush(1'b1);
    drops   = 0;
    issued  = 0;
    rewinds = 0;
    test_back_pressure();
    drops   = 0;
    issued  = 0;
    rewinds = 0;
    test_rescan();
    drops   = 0;
    issued  = 0;
    rewinds = 0;
    test_rescan_three_pages();
    drops   = 0;
    issued  = 0;
    rewinds = 0;
    test_rescan_late_answers();
    drops   = 0;
    issued  = 0;
    rewinds = 0;
    test_rescan_untranslated(1'b0);
    drops   = 0;
    issued  = 0;
    rewinds = 0;
    test_rescan_untranslated(1'b1);
    drops   = 0;
    issued  = 0;
    rewinds = 0;
    test_meet();
    test_block_marks();
    if (errors == 0) $display("PASS test-pfe-rules: %0d checks", checks);
    else $display("FAIL test-pfe-rules: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #2_000_000;
    $display("FAIL test-pfe-rules: watchdog");
    $finish;
  end

endmodule
