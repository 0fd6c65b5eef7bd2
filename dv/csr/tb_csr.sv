// Register block testbench: map, access rules, counters, tear-free reads and resets.
module tb_csr;
  import sav_pkg::*;

  localparam int unsigned CounterCount = 17;
  localparam int unsigned CommittedBtbMisses = 16;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrControl = 12'h004;
  localparam logic [11:0] AddrThrottle = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00c;
  localparam logic [11:0] AddrCounterBase = 12'h100;
  localparam logic [31:0] IdValue = 32'h5341_0100;

  // DUT
  logic                           clk;
  logic                           rst_pin_n;
  logic                           rst_sync_n;
  logic                           psel;
  logic                           penable;
  apb_req_t                       request;
  logic        [ApbDataWidth-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  sav_events_t                    events;
  sav_status_t                    status;
  sav_config_t                    config_out;

  // The events are spread over the unit inputs, and the dropped count is split between the
  // two units that drop probes, so the block's merge is exercised.
  sav_events_t                    ftq_events;
  sav_events_t                    fetch_events;
  sav_events_t                    pfe_events;
  sav_events_t                    icache_events;

  always_comb begin
    ftq_events = '0;
    ftq_events.committed_btb_miss = events.committed_btb_miss;
    fetch_events = events;
    fetch_events.redirect = 1'b0;
    fetch_events.prefetch_dropped = '0;
    fetch_events.committed_btb_miss = 1'b0;
    pfe_events = '0;
    pfe_events.demand_miss = events.demand_miss;
    pfe_events.prefetch_dropped = events.prefetch_dropped >> 1;
    icache_events = '0;
    icache_events.snoop = events.snoop;
    icache_events.prefetch_dropped = events.prefetch_dropped - (events.prefetch_dropped >> 1);
  end

  sav_csr dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_pin_n),
      .csr_top_rst_no         (rst_sync_n),
      .apb_csr_psel_i         (psel),
      .apb_csr_penable_i      (penable),
      .apb_csr_req_i          (request),
      .csr_apb_prdata_o       (prdata),
      .csr_apb_pready_o       (pready),
      .csr_apb_pslverr_o      (pslverr),
      .be_csr_redirect_valid_i(events.redirect),
      .ftq_csr_events_i       (ftq_events),
      .fetch_csr_events_i     (fetch_events),
      .bpu_csr_events_i       ('0),
      .pfe_csr_events_i       (pfe_events),
      .icache_csr_events_i    (icache_events),
      .icache_csr_status_i    (status),
      .csr_top_config_o       (config_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "FAIL test-csr: watchdog after %0d cycles", cycle);
  end

  function automatic void expect_equal(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $display("ERROR %s: got %h expected %h", what, actual, expected);
    end
  endfunction

  // APB REQUESTER
  // Phases change at the falling edge, and PREADY, PRDATA and PSLVERR are sampled just before
  // the rising edge that completes the access.
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel          = 1'b1;
    penable       = 1'b0;
    request.addr  = addr;
    request.write = write;
    request.wdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    request = apb_req_t'({$urandom, $urandom});
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata, output logic error);
    apb_access(1'b0, addr, $urandom, rdata, error);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata, output logic error);
    logic [31:0] unused_data;
    apb_access(1'b1, addr, wdata, unused_data, error);
  endtask

  task automatic check_read(string what, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] data;
    logic        error;
    apb_read(addr, data, error);
    expect_equal({what, " data"}, data, expected);
    expect_equal({what, " error"}, error, 1'b0);
  endtask

  task automatic check_write(string what, logic [11:0] addr, logic [31:0] data,
                             logic error_expected);
    logic error;
    apb_write(addr, data, error);
    expect_equal({what, " write error"}, error, error_expected);
  endtask

  task automatic read_counter(int unsigned index, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    logic        error;
    apb_read(AddrCounterBase + 12'(8 * index), low, error);
    expect_equal("counter low error", error, 1'b0);
    apb_read(AddrCounterBase + 12'(8 * index + 4), high, error);
    expect_equal("counter high error", error, 1'b0);
    value = {high, low};
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // EVENT MODEL
  // The driver counts the events it sends only while counting is switched on.
  logic        [63:0] model_count   [CounterCount];
  logic               drive_random;
  logic        [ 5:0] fixed_bytes;
  logic        [ 1:0] fixed_dropped;
  sav_events_t        pulse_events;
  logic               count_enable;

  function automatic logic [CounterCount-1:0][5:0] event_increments(sav_events_t value);
    logic [CounterCount-1:0][5:0] increments;
    increments     = '0;
    increments[1]  = value.bytes_delivered;
    increments[2]  = 6'(value.demand_miss);
    increments[3]  = 6'(value.pb_hit);
    increments[4]  = 6'(value.mshr_merge);
    increments[5]  = 6'(value.prefetch_issued);
    increments[6]  = 6'(value.prefetch_dropped);
    increments[7]  = 6'(value.btb_lookup);
    increments[8]  = 6'(value.btb_miss);
    increments[9]  = 6'(value.walk);
    increments[10] = 6'(value.install);
    increments[11] = 6'(value.fifo_hit);
    increments[12] = 6'(value.snoop);
    increments[13] = 6'(value.snoop_invalidate);
    increments[14] = 6'(value.redirect);
    increments[15] = 6'(value.train_drop);
    increments[16] = 6'(value.committed_btb_miss);
    return increments;
  endfunction

  always @(negedge clk) begin
    if (drive_random) begin
      events = sav_events_t'($urandom);
      events.bytes_delivered = 6'($urandom_range(32));
    end else begin
      events = pulse_events;
      if (fixed_bytes != '0) events.bytes_delivered = fixed_bytes;
      if (fixed_dropped != '0) events.prefetch_dropped = fixed_dropped;
    end
  end

  always @(posedge clk) begin
    logic [CounterCount-1:0][5:0] increments;
    increments = event_increments(events);
    if (count_enable) begin
      for (int index = 1; index < CounterCount; index++) begin
        model_count[index] <= model_count[index] + 64'(increments[index]);
      end
    end
  end

  task automatic clear_counters();
    logic error;
    apb_write(AddrControl, 32'h0000_0003, error);
    expect_equal("clear error", error, 1'b0);
    for (int index = 0; index < CounterCount; index++) model_count[index] = '0;
  endtask

  // TEST STEPS
  task automatic pin_reset(int unsigned cycles);
    @(negedge clk);
    psel      = 1'b0;
    penable   = 1'b0;
    rst_pin_n = 1'b0;
    idle(cycles);
    rst_pin_n = 1'b1;
  endtask

  task automatic check_reset_values();
    logic [63:0] value;
    check_read("id", AddrId, IdValue);
    check_read("control", AddrControl, 32'h1);
    check_read("throttle", AddrThrottle, 32'h4);
    check_read("status", AddrStatus, 32'h0);
    expect_equal("config enable", config_out.prefetch_enable, 1'b1);
    expect_equal("config depth", config_out.throttle_depth, 4'd4);
    for (int index = 1; index < CounterCount; index++) begin
      read_counter(index, value);
      expect_equal($sformatf("counter %0d after reset", index), value, 64'h0);
    end
    read_counter(0, value);
    checks++;
    if (value == 0 || value > 200) begin
      errors++;
      $display("ERROR cycles after reset: %0d", value);
    end
  endtask

  task automatic test_access();
    logic [31:0] data;
    logic        error;
    // control
    check_write("control", AddrControl, 32'h0, 1'b0);
    expect_equal("config enable off", config_out.prefetch_enable, 1'b0);
    check_read("control off", AddrControl, 32'h0);
    check_write("control", AddrControl, 32'hffff_fffd, 1'b0);
    expect_equal("config enable on", config_out.prefetch_enable, 1'b1);
    check_read("control on", AddrControl, 32'h1);
    // throttle, with saturation judged on the whole word
    for (int depth = 0; depth <= 20; depth++) begin
      check_write("throttle", AddrThrottle, depth, 1'b0);
      check_read($sformatf("throttle %0d", depth), AddrThrottle, (depth > 8) ? 8 : depth);
      expect_equal("config depth", config_out.throttle_depth, (depth > 8) ? 8 : depth);
    end
    check_write("throttle", AddrThrottle, 32'h0000_0013, 1'b0);
    check_read("throttle 0x13", AddrThrottle, 32'h8);
    check_write("throttle", AddrThrottle, 32'hffff_fff3, 1'b0);
    check_read("throttle large", AddrThrottle, 32'h8);
    check_write("throttle", AddrThrottle, 32'h2, 1'b0);
    // sticky status, write 1 to clear
    @(negedge clk);
    status.pass_dirty = 1'b1;
    @(negedge clk);
    status.pass_dirty = 1'b0;
    check_read("status set", AddrStatus, 32'h1);
    check_write("status keep", AddrStatus, 32'h0, 1'b0);
    check_read("status kept", AddrStatus, 32'h1);
    check_write("status clear", AddrStatus, 32'h1, 1'b0);
    check_read("status cleared", AddrStatus, 32'h0);
    // an error in the cycle of the clearing write wins
    fork
      check_write("status clear", AddrStatus, 32'h1, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        status.pass_dirty = 1'b1;
        @(negedge clk);
        status.pass_dirty = 1'b0;
      end
    join
    check_read("status set during clear", AddrStatus, 32'h1);
    check_write("status clear", AddrStatus, 32'hffff_ffff, 1'b0);
    check_read("status cleared", AddrStatus, 32'h0);
    // identification is read-only
    check_write("id", AddrId, 32'h1234_5678, 1'b1);
    check_read("id after write", AddrId, IdValue);
    data  = 0;
    error = 0;
  endtask

  task automatic test_errors();
    logic [11:0] undefined [$];
    logic [31:0] data;
    logic        error;
    logic [63:0] old_value;
    logic [63:0] new_value;
    undefined = '{
        12'h010,
        12'h014,
        12'h0fc,
        12'h200,
        12'hffc,
        12'h001,
        12'h006,
        12'h00e,
        12'h101,
        12'h102,
        12'h107,
        12'h17f,
        12'h181,
        12'h186,
        12'h188,
        12'h18c,
        12'h1fc
    };
    for (int index = 0; index < 8; index++)
      undefined.push_back(12'h188 + 12'($urandom_range(3703)));
    foreach (undefined[index]) begin
      apb_read(undefined[index], data, error);
      expect_equal($sformatf("read %h error", undefined[index]), error, 1'b1);
      expect_equal($sformatf("read %h data", undefined[index]), data, 32'h0);
      apb_write(undefined[index], 32'hffff_ffff, error);
      expect_equal($sformatf("write %h error", undefined[index]), error, 1'b1);
    end
    check_read("control after bad writes", AddrControl, 32'h1);
    check_read("throttle after bad writes", AddrThrottle, 32'h2);
    // counters are read-only, and a refused write changes nothing
    for (int index = 1; index < CounterCount; index++) begin
      read_counter(index, old_value);
      check_write("counter low", AddrCounterBase + 12'(8 * index), 32'hffff_ffff, 1'b1);
      check_write("counter high", AddrCounterBase + 12'(8 * index + 4), 32'hffff_ffff, 1'b1);
      read_counter(index, new_value);
      expect_equal($sformatf("counter %0d after refused writes", index), new_value, old_value);
    end
  endtask

  task automatic test_counters();
    logic [63:0] value;
    logic [63:0] cycles_before;
    logic [63:0] cycles_after;
    int unsigned start_cycle;
    int unsigned traffic_cycles;

    // clear, then random events on every counter at once
    clear_counters();
    read_counter(0, cycles_before);
    start_cycle = cycle;
    for (int index = 1; index < CounterCount; index++) begin
      read_counter(index, value);
      expect_equal($sformatf("counter %0d after clear", index), value, 64'h0);
    end
    @(negedge clk);
    count_enable   = 1'b1;
    drive_random   = 1'b1;
    traffic_cycles = 300 + $urandom_range(200);
    idle(traffic_cycles);
    drive_random = 1'b0;
    @(negedge clk);
    count_enable = 1'b0;
    idle(3);
    for (int index = 1; index < CounterCount; index++) begin
      read_counter(index, value);
      expect_equal($sformatf("counter %0d", index), value, model_count[index]);
    end
    read_counter(0, cycles_after);
    checks++;
    if (cycles_after - cycles_before < 64'(cycle - start_cycle - 8) ||
        cycles_after - cycles_before > 64'(cycle - start_cycle + 8)) begin
      errors++;
      $display("ERROR cycles counter moved %0d in about %0d cycles", cycles_after - cycles_before,
               cycle - start_cycle);
    end

    // counting goes on during reads
    clear_counters();
    count_enable = 1'b1;
    drive_random = 1'b1;
    repeat (20) begin
      read_counter($urandom_range(CounterCount - 1), value);
    end
    drive_random = 1'b0;
    @(negedge clk);
    count_enable = 1'b0;
    idle(3);
    for (int index = 1; index < CounterCount; index++) begin
      read_counter(index, value);
      expect_equal($sformatf("counter %0d with reads", index), value, model_count[index]);
    end

    // three probes dropped in one cycle count three
    clear_counters();
    @(negedge clk);
    count_enable   = 1'b1;
    fixed_dropped  = 2'd3;
    traffic_cycles = 20 + $urandom_range(20);
    idle(traffic_cycles);
    fixed_dropped = '0;
    @(negedge clk);
    count_enable = 1'b0;
    idle(3);
    read_counter(6, value);
    expect_equal("dropped prefetches at three per cycle", value, model_count[6]);
    checks++;
    if (value < 64'(3 * (traffic_cycles - 1)) || value > 64'(3 * (traffic_cycles + 2))) begin
      errors++;
      $display("ERROR %0d dropped prefetches counted in %0d cycles of three", value,
               traffic_cycles);
    end

    // the clear wins against events in flight
    drive_random = 1'b1;
    clear_counters();
    drive_random = 1'b0;
    idle(3);
    for (int index = 1; index < CounterCount; index++) begin
      read_counter(index, value);
      checks++;
      if (value > 64) begin
        errors++;
        $display("ERROR counter %0d holds %0d after a clear during traffic", index, value);
      end
    end
  endtask

  // CLEAR IN THE CYCLE OF AN EVENT
  // One event pattern is driven in a chosen set of the cycles around a CNT_CLEAR write: the
  // setup cycle, the access cycle in which the clear completes, and the cycle after it. Events
  // from the clearing cycle on are counted, and earlier ones are lost with the old count.
  task automatic clear_around_events(string what, logic [2:0] cycles, sav_events_t pattern);
    logic        [CounterCount-1:0][5:0] increments;
    logic        [            63:0]      value;
    logic                                error;
    int unsigned                         counted;
    increments = event_increments(pattern);
    counted = 32'(cycles[1]) + 32'(cycles[2]);
    @(posedge clk);
    #1;
    fork
      apb_write(AddrControl, 32'h0000_0003, error);
      begin
        pulse_events = cycles[0] ? pattern : '0;
        @(posedge clk);
        #1;
        pulse_events = cycles[1] ? pattern : '0;
        @(posedge clk);
        #1;
        pulse_events = cycles[2] ? pattern : '0;
        @(posedge clk);
        #1;
        pulse_events = '0;
      end
    join
    expect_equal({what, " clear error"}, error, 1'b0);
    idle(3);
    for (int index = 1; index < CounterCount; index++) begin
      read_counter(index, value);
      expect_equal($sformatf("%s counter %0d", what, index), value,
                   64'(counted * increments[index]));
    end
  endtask

  task automatic test_clear_with_events();
    sav_events_t pattern;
    pattern = '1;
    pattern.bytes_delivered = 6'd32;
    pattern.prefetch_dropped = 2'd3;
    clear_around_events("event before the clear", 3'b001, pattern);
    clear_around_events("event with the clear", 3'b010, pattern);
    clear_around_events("event after the clear", 3'b100, pattern);
    clear_around_events("events around the clear", 3'b111, pattern);
    pattern = '0;
    pattern.demand_miss = 1'b1;
    pattern.bytes_delivered = 6'd6;
    clear_around_events("demand miss before and with the clear", 3'b011, pattern);
    pattern = '0;
    pattern.committed_btb_miss = 1'b1;
    clear_around_events("committed BTB miss before the clear", 3'b001, pattern);
    clear_around_events("committed BTB miss with and after the clear", 3'b110, pattern);
  endtask

  // Counters are preset near a low-half wrap through the hierarchy, because counting 2^32
  // events takes too long in simulation.
  task automatic test_tear_free();
    logic [63:0] value;
    logic [63:0] previous;
    logic [31:0] low;
    logic [31:0] high;
    logic        error;
    @(negedge clk);
    dut.gen_counter[0].u_counter.count_q = 64'h0000_0006_ffff_ff80;
    dut.gen_counter[1].u_counter.count_q = 64'h0000_0041_ffff_f000;
    drive_random = 1'b0;
    fixed_bytes = 6'd32;
    for (int counter = 0; counter < 2; counter++) begin
      read_counter(counter, previous);
      repeat (60) begin
        read_counter(counter, value);
        checks++;
        if (value <= previous || value - previous > 64'd400) begin
          errors++;
          $display("ERROR counter %0d read %h after %h", counter, value, previous);
        end
        previous = value;
      end
      checks++;
      if (previous[63:32] == (counter == 0 ? 32'h6 : 32'h41)) begin
        errors++;
        $display("ERROR counter %0d never wrapped its low half", counter);
      end
    end
    // presets just below a wrap, so the wrap often falls between the low and high reads
    for (int counter = 0; counter < 2; counter++) begin
      repeat (40) begin
        logic [63:0] preset;
        preset = {
          32'($urandom_range(1000)), 32'hffff_ffff - 32'($urandom_range(counter ? 160 : 5))
        };
        @(negedge clk);
        if (counter == 0) dut.gen_counter[0].u_counter.count_q = preset;
        else dut.gen_counter[1].u_counter.count_q = preset;
        read_counter(counter, value);
        checks++;
        if (value < preset || value - preset > 64'd200) begin
          errors++;
          $display("ERROR counter %0d preset %h read %h", counter, preset, value);
        end
      end
    end
    fixed_bytes = '0;
    // a high read returns the shadow of the last low read, not the live value
    dut.gen_counter[0].u_counter.count_q = 64'h0000_0009_ffff_ff00;
    read_counter(0, value);
    idle(300);
    apb_read(AddrCounterBase + 12'h4, high, error);
    expect_equal("shadow high after a wrap", high, 32'h9);
    read_counter(0, value);
    expect_equal("live high after a wrap", value[63:32], 32'ha);
    // another low read in between replaces the shared shadow
    @(negedge clk);
    dut.gen_counter[2].u_counter.count_q = 64'h0000_0123_0000_0010;
    dut.gen_counter[3].u_counter.count_q = 64'h0000_0456_0000_0020;
    apb_read(AddrCounterBase + 12'h10, high, error);
    apb_read(AddrCounterBase + 12'h18, high, error);
    apb_read(AddrCounterBase + 12'h14, high, error);
    expect_equal("shadow after a low read of another counter", high, 32'h456);
    // the last counter sits at 0x180 and 0x184
    @(negedge clk);
    dut.gen_counter[CommittedBtbMisses].u_counter.count_q = 64'h0000_0789_0000_0030;
    apb_read(12'h180, low, error);
    expect_equal("committed BTB misses low", low, 32'h30);
    expect_equal("committed BTB misses low error", error, 1'b0);
    apb_read(12'h184, high, error);
    expect_equal("committed BTB misses high", high, 32'h789);
    expect_equal("committed BTB misses high error", error, 1'b0);
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] data;
    logic        error;
    check_write("control", AddrControl, 32'h0, 1'b0);
    check_write("throttle", AddrThrottle, 32'h7, 1'b0);
    drive_random = 1'b1;
    @(negedge clk);
    status.pass_dirty = 1'b1;
    @(negedge clk);
    status.pass_dirty = 1'b0;
    // a transfer cut by the reset pin in its access phase
    @(negedge clk);
    psel          = 1'b1;
    penable       = 1'b0;
    request.addr  = AddrThrottle;
    request.write = 1'b1;
    request.wdata = 32'h1;
    @(negedge clk);
    penable   = 1'b1;
    rst_pin_n = 1'b0;
    #1;
    expect_equal("PREADY in reset", pready, 1'b0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    drive_random = 1'b0;
    idle(3);
    expect_equal("config enable in reset", config_out.prefetch_enable, 1'b1);
    expect_equal("config depth in reset", config_out.throttle_depth, 4'd4);
    rst_pin_n = 1'b1;
    data = 0;
    error = 0;
  endtask

  // The pin is released just after edge E0. The synchronizer releases after E2 and PREADY
  // rises at E3, so the first access phase that can complete is the cycle after E3.
  task automatic test_first_access(logic setup_in_reset);
    logic        [31:0] data;
    logic               error;
    int unsigned        release_cycle;
    int unsigned        done_cycle;
    @(negedge clk);
    rst_pin_n = 1'b0;
    idle(3);
    @(posedge clk);
    #1;
    rst_pin_n = 1'b1;
    release_cycle = cycle;
    if (setup_in_reset) begin
      // setup before the synchronizer releases, access waits for PREADY
      @(negedge clk);
      psel          = 1'b1;
      penable       = 1'b0;
      request.addr  = AddrId;
      request.write = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      #1;
      while (!pready) begin
        @(negedge clk);
        #1;
      end
      data  = prdata;
      error = pslverr;
      @(posedge clk);
      #1;
      done_cycle = cycle;
      psel    = 1'b0;
      penable = 1'b0;
      expect_equal("first access data", data, IdValue);
      expect_equal("first access error", error, 1'b0);
    end else begin
      // setup in the cycle after E2, access in the cycle after E3
      @(posedge clk);  // E1
      @(posedge clk);  // E2
      apb_read(AddrControl, data, error);
      done_cycle = cycle;
      expect_equal("first access data", data, 32'h1);
      expect_equal("first access error", error, 1'b0);
    end
    // cycle counts the rising edges, done_cycle is the completing edge E4
    expect_equal("first access completing edge", done_cycle - release_cycle, 4);
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    drive_random = 1'b0;
    fixed_bytes = '0;
    fixed_dropped = '0;
    pulse_events = '0;
    count_enable = 1'b0;
    for (int index = 0; index < CounterCount; index++) model_count[index] = '0;
    psel = 1'b0;
    penable = 1'b0;
    request = '0;
    events = '0;
    status = '0;
    // The reset pin starts high and falls, so the asynchronous reset sees an edge whatever
    // the random initial state.
    rst_pin_n = 1'b1;
    #1;
    rst_pin_n = 1'b0;
    idle(5);
    rst_pin_n = 1'b1;
    idle(4);

    check_reset_values();
    test_access();
    test_errors();
    test_counters();
    test_clear_with_events();
    test_tear_free();
    test_reset_in_traffic();
    check_reset_values();
    test_first_access(1'b1);
    test_first_access(1'b0);
    check_reset_values();

    if (errors != 0) $fatal(1, "FAIL test-csr: %0d errors in %0d checks", errors, checks);
    $display("PASS test-csr: %0d checks", checks);
    $finish;
  end

endmodule
