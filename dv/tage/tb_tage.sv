// Unit testbench of sav_tage against a reference model of its specification.
module tb_tage;
  import sav_tage_pkg::*;

  parameter int unsigned IdCount = 32;
  parameter int unsigned TaggedEntries = 1024;
  parameter int unsigned AgingPeriodLog2 = 10;

  localparam int unsigned IdWidth = $clog2(IdCount);
  localparam int unsigned Tables = 14;
  localparam int unsigned PoolSize = 64;
  localparam int unsigned GshareEntries = 16384;

  // MODEL
  `include "sav_tage_model_dpi.svh"

  // DUT
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      predict_valid = 1'b0;
  logic     [   IdWidth-1:0] predict_id = '0;
  tage_pc_t                  predict_pc = '0;
  logic                      result_hold = 1'b0;
  logic                      result_accept = 1'b0;
  logic                      push_valid = 1'b0;
  logic                      push_taken = 1'b0;
  logic                      push_path = 1'b0;
  logic                      flip = 1'b0;
  logic                      restore_valid = 1'b0;
  logic     [   IdWidth-1:0] restore_id = '0;
  logic                      restore_keep = 1'b0;
  logic                      restore_push = 1'b0;
  logic                      restore_taken = 1'b0;
  logic                      restore_path = 1'b0;
  logic                      update_valid = 1'b0;
  logic     [   IdWidth-1:0] update_id = '0;
  logic                      update_taken = 1'b0;
  logic                      update_train = 1'b1;
  logic                      ready;
  logic                      result_valid;
  logic     [   IdWidth-1:0] result_id;
  logic                      result_taken;
  logic                      result_confident;
  logic                      init_done;
  logic                      alloc;
  logic     [ErrorWidth-1:0] error;

  always #5 clk = !clk;

  // The PC enters through either predict port, picked by two of its own bits,
  // and the other port carries a PC whose row indices all differ from it.
  localparam tage_pc_t OtherPc = 48'h9E37_79B9_7F4A;

  logic predict_late;

  assign predict_late = predict_pc[3] ^ predict_pc[6];

  sav_tage #(
      .IdCount        (IdCount),
      .TaggedEntries  (TaggedEntries),
      .AgingPeriodLog2(AgingPeriodLog2)
  ) dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .fe_tage_predict_valid_i   (predict_valid),
      .fe_tage_predict_id_i      (predict_id),
      .fe_tage_predict_pc_i      (predict_late ? predict_pc ^ OtherPc : predict_pc),
      .fe_tage_predict_late_i    (predict_late),
      .fe_tage_predict_late_pc_i (predict_late ? predict_pc : predict_pc ^ OtherPc),
      .tage_fe_predict_ready_o   (ready),
      .tage_fe_result_valid_o    (result_valid),
      .tage_fe_result_id_o       (result_id),
      .tage_fe_result_taken_o    (result_taken),
      .tage_fe_result_confident_o(result_confident),
      .fe_tage_result_hold_i     (result_hold),
      .fe_tage_result_accept_i   (result_accept),
      .fe_tage_push_valid_i      (push_valid),
      .fe_tage_push_taken_i      (push_taken),
      .fe_tage_push_path_i       (push_path),
      .fe_tage_flip_i            (flip),
      .fe_tage_restore_valid_i   (restore_valid),
      .fe_tage_restore_id_i      (restore_id),
      .fe_tage_restore_keep_i    (restore_keep),
      .fe_tage_restore_push_i    (restore_push),
      .fe_tage_restore_taken_i   (restore_taken),
      .fe_tage_restore_path_i    (restore_path),
      .fe_tage_update_valid_i    (update_valid),
      .fe_tage_update_id_i       (update_id),
      .fe_tage_update_taken_i    (update_taken),
      .fe_tage_update_train_i    (update_train),
      .tage_fe_init_done_o       (init_done),
      .tage_fe_alloc_o           (alloc),
      .tage_fe_error_o           (error)
  );

  // TABLE PORTS (base, T1 to T8, bias, G1 to G4)
  bit [Tables-1:0]        ram_read;
  bit [Tables-1:0][  7:0] ram_read_addr;
  bit [Tables-1:0]        ram_write;
  bit [Tables-1:0][  7:0] ram_write_addr;
  bit [Tables-1:0][127:0] ram_wdata;

  assign ram_read[0]       = dut.u_tables.u_base.u_ram.read_i;
  assign ram_read_addr[0]  = 8'(dut.u_tables.u_base.u_ram.read_addr_i);
  assign ram_write[0]      = dut.u_tables.u_base.u_ram.write_i;
  assign ram_write_addr[0] = 8'(dut.u_tables.u_base.u_ram.write_addr_i);
  assign ram_wdata[0]      = 128'(dut.u_tables.u_base.u_ram.wdata_i);

  for (genvar i = 0; i < 8; i++) begin : g_tagged_ports
    assign ram_read[1+i]       = dut.u_tables.g_tagged[i].u_table.u_ram.read_i;
    assign ram_read_addr[1+i]  = 8'(dut.u_tables.g_tagged[i].u_table.u_ram.read_addr_i);
    assign ram_write[1+i]      = dut.u_tables.g_tagged[i].u_table.u_ram.write_i;
    assign ram_write_addr[1+i] = 8'(dut.u_tables.g_tagged[i].u_table.u_ram.write_addr_i);
    assign ram_wdata[1+i]      = 128'(dut.u_tables.g_tagged[i].u_table.u_ram.wdata_i);
  end

  assign ram_read[9]       = dut.u_tables.u_bias.u_ram.read_i;
  assign ram_read_addr[9]  = 8'(dut.u_tables.u_bias.u_ram.read_addr_i);
  assign ram_write[9]      = dut.u_tables.u_bias.u_ram.write_i;
  assign ram_write_addr[9] = 8'(dut.u_tables.u_bias.u_ram.write_addr_i);
  assign ram_wdata[9]      = 128'(dut.u_tables.u_bias.u_ram.wdata_i);

  for (genvar g = 0; g < 4; g++) begin : g_gehl_ports
    assign ram_read[10+g]       = dut.u_tables.g_gehl[g].u_table.u_ram.read_i;
    assign ram_read_addr[10+g]  = 8'(dut.u_tables.g_gehl[g].u_table.u_ram.read_addr_i);
    assign ram_write[10+g]      = dut.u_tables.g_gehl[g].u_table.u_ram.write_i;
    assign ram_write_addr[10+g] = 8'(dut.u_tables.g_gehl[g].u_table.u_ram.write_addr_i);
    assign ram_wdata[10+g]      = 128'(dut.u_tables.g_gehl[g].u_table.u_ram.wdata_i);
  end

  // TESTBENCH STATE
  string                         test_name;
  int unsigned                   seed = 1;
  int unsigned                   cycle = 0;
  int unsigned                   max_cycles = 2000000;
  int unsigned                   errors = 0;
  bit          [Tables-1:0][7:0] predict_rows;  // rows read by the last prediction taken
  bit                            predict_taken_seen;
  bit                            update_read_seen;  // a base row read with no predict taken
  int unsigned                   ready_low_cycles = 0;
  int unsigned                   predicts_taken = 0;

  function automatic void fail(string text);
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // CYCLE
  // Requests are set after the rising edge and sampled, with every output and table port,
  // at the falling edge. They return to idle after each cycle.
  task automatic clear_requests();
    predict_valid = 1'b0;
    result_hold = 1'b0;
    result_accept = 1'b0;
    push_valid = 1'b0;
    push_taken = 1'b0;
    push_path = 1'b0;
    flip = 1'b0;
    restore_valid = 1'b0;
    restore_keep = 1'b0;
    restore_push = 1'b0;
    restore_taken = 1'b0;
    restore_path = 1'b0;
    update_valid = 1'b0;
    update_taken = 1'b0;
    update_train = 1'b1;
  endtask

  task automatic tick();
    @(negedge clk);
    predict_taken_seen = predict_valid && ready && !restore_valid;
    if (predict_taken_seen) begin
      predict_rows = ram_read_addr;
      predicts_taken++;
    end
    update_read_seen = init_done && !predict_taken_seen && ram_read[0];
    if (init_done && !ready) ready_low_cycles++;
    tage_model_cycle(int'(rst_n), int'(predict_valid), int'(predict_id), longint'(predict_pc),
                     int'(result_hold), int'(result_accept), int'(push_valid), int'(push_taken),
                     int'(push_path), int'(flip), int'(restore_valid), int'(restore_id),
                     int'(restore_keep), int'(restore_push), int'(restore_taken),
                     int'(restore_path), int'(update_valid), int'(update_id), int'(update_taken),
                     int'(update_train), int'(ready), int'(result_valid), int'(result_id),
                     int'(result_taken), int'(result_confident), int'(init_done), int'(alloc),
                     int'(error), ram_read, ram_read_addr, ram_write, ram_write_addr, ram_wdata);
    cycle++;
    if (cycle > max_cycles) begin
      $display("FAIL %s: watchdog at %0d cycles", test_name, cycle);
      $finish;
    end
    @(posedge clk);
    #1;
    clear_requests();
  endtask

  task automatic ticks(int unsigned count);
    repeat (count) tick();
  endtask

  // RESET AND INIT
  int unsigned release_cycle = 0;

  task automatic reset_dut(int unsigned length);
    rst_n = 1'b0;
    ticks(length);
    rst_n = 1'b1;
    release_cycle = cycle;
  endtask

  task automatic wait_init();
    while (!init_done) tick();
  endtask

  task automatic wait_ready();
    while (!ready) tick();
  endtask

  // Ends once the update queue, the table pipeline and any aging sweep are empty.
  task automatic drain();
    while (tage_model_busy() != 0) tick();
    tick();
  endtask

  // USER BOOKKEEPING
  function automatic int unsigned tail_id();
    return (tage_model_oldest() + tage_model_live_count()) % IdCount;
  endfunction

  function automatic int unsigned depth_of_oldest();
    return (tage_model_live_count() > 0) ? tage_model_depth(tage_model_live_id(0)) : 0;
  endfunction

  // BRANCH POOL
  // Random traffic draws branches from a pool whose outcomes follow one rule per branch.
  tage_pc_t    pool_pc   [ PoolSize];
  int unsigned pool_trip [ PoolSize];
  int unsigned pool_count[ PoolSize];
  int unsigned pool_slot [tage_pc_t];

  function automatic void make_pool();
    pool_slot.delete();
    for (int unsigned n = 0; n < PoolSize; n++) begin
      // one branch in every 1 KiB, so no two coincide
      tage_pc_t pc = 48'h0000_8000_0000 + tage_pc_t'(n * 1024 + 2 * $urandom_range(0, 511));
      pool_pc[n] = pc;
      pool_slot[pc] = n;
      pool_trip[n] = $urandom_range(3, 12);
      pool_count[n] = 0;
    end
  endfunction

  function automatic bit pool_outcome(tage_pc_t pc);
    int unsigned n;
    if (!pool_slot.exists(pc)) return 1'($urandom_range(0, 1));
    n = pool_slot[pc];
    pool_count[n]++;
    case (n % 6)
      0: return 1'b1;
      1: return 1'b0;
      2: return $urandom_range(0, 99) < 90;
      3: return (pool_count[n] % pool_trip[n]) != 0;
      4: return 1'($urandom_range(0, 1));
      default: return pool_count[n][0];
    endcase
  endfunction

  // DIRECTED STEPS
  // Predicts pc with the tail ID, optionally with a push in the same cycle, and accepts it.
  task automatic predict_accept(input tage_pc_t pc, input bit with_push, input bit taken,
                                output int unsigned id, output bit predicted);
    wait_ready();
    id = tail_id();
    predict_valid = 1'b1;
    predict_id = IdWidth'(id);
    predict_pc = pc;
    push_valid = with_push;
    push_taken = taken;
    push_path = pc[2];
    tick();
    tick();
    if (!result_valid || result_id != IdWidth'(id)) fail($sformatf("no result for ID %0d", id));
    predicted = result_taken;
    result_accept = 1'b1;
    tick();
  endtask

  task automatic predict_only(input tage_pc_t pc, output bit [Tables-1:0][7:0] rows);
    wait_ready();
    predict_valid = 1'b1;
    predict_id = IdWidth'(tail_id());
    predict_pc = pc;
    tick();
    rows = predict_rows;
    ticks(2);
  endtask

  task automatic push_bits(int unsigned count);
    repeat (count) begin
      push_valid = 1'b1;
      push_taken = 1'($urandom_range(0, 1));
      push_path  = 1'($urandom_range(0, 1));
      tick();
    end
  endtask

  task automatic update_oldest(input bit taken);
    update_valid = 1'b1;
    update_id = IdWidth'(tage_model_live_id(0));
    update_taken = taken;
    tick();
  endtask

  task automatic restore_to(input int unsigned id, input bit keep, input bit with_push,
                            input bit taken, input bit path = 1'b0);
    restore_valid = 1'b1;
    restore_id = IdWidth'(id);
    restore_keep = keep;
    restore_push = with_push;
    restore_taken = taken;
    restore_path = path;
    tick();
  endtask

  task automatic update_all();
    while (tage_model_live_count() > 0) begin
      tage_pc_t pc = tage_pc_t'(tage_model_record_pc(tage_model_live_id(0)));
      update_oldest(pool_outcome(pc));
    end
  endtask

  task automatic expect_error(input logic [ErrorWidth-1:0] expected, input string what);
    tick();
    if (error !== expected)
      fail($sformatf("%s: error bits %b, expected %b", what, error, expected));
  endtask

  // RANDOM TRAFFIC
  int unsigned predict_permille = 700;
  int unsigned accept_permille = 900;
  int unsigned hold_permille = 150;
  int unsigned push_permille = 500;
  int unsigned flip_permille = 60;
  int unsigned restore_permille = 30;
  int unsigned update_permille = 450;
  int unsigned train_permille = 1000;
  int unsigned p1_id = 0;
  bit          p1_valid = 1'b0;
  int unsigned hold_run = 0;

  function automatic bit chance(int unsigned permille);
    return $urandom_range(0, 999) < permille;
  endfunction

  task automatic random_cycle();
    int unsigned live = tage_model_live_count();
    int unsigned tail = tail_id();
    int unsigned slack = tage_model_slack();
    bit          accept_now;
    bit          restore_now;
    bit          taken_now;

    // P2: accept the tail, hold for a while, or drop. Every live ID and every prediction
    // that may become one stays within the slack of pushes.
    int unsigned deepest = depth_of_oldest();
    if (tage_model_pending_depth() > deepest) deepest = tage_model_pending_depth();
    accept_now = result_valid && result_id == IdWidth'(tail) && live < IdCount &&
        deepest + 1 < slack && chance(accept_permille);
    if (hold_run > 0) begin
      hold_run--;
      accept_now = 1'b0;
    end else if (result_valid && !accept_now && chance(hold_permille)) begin
      hold_run = $urandom_range(0, 6);
    end
    result_hold   = hold_run > 0 || (result_valid && !accept_now && chance(hold_permille));
    result_accept = accept_now;

    // restore a live ID, with the other requests sometimes in the same cycle
    restore_now   = (live > 0 || accept_now) && chance(restore_permille);
    if (restore_now) begin
      int unsigned id = tail;
      if (!accept_now || (live > 0 && !chance(200)))
        id = tage_model_live_id($urandom_range(0, live - 1));
      if ((accept_now && id == tail) || tage_model_depth(id) <= slack) begin
        restore_valid = 1'b1;
        restore_id = IdWidth'(id);
        restore_keep = 1'($urandom_range(0, 1));
        restore_push = chance(700);
        restore_taken = 1'($urandom_range(0, 1));
        restore_path = 1'($urandom_range(0, 1));
      end else begin
        restore_now = 1'b0;
      end
    end

    // predict with the ID after the ones in flight
    if (chance(predict_permille)) begin
      int unsigned id = (tail + int'(accept_now)) % IdCount;
      if (p1_valid && p1_id == id) id = (id + 1) % IdCount;
      predict_valid = 1'b1;
      predict_id = IdWidth'(id);
      predict_pc = chance(950) ? pool_pc[$urandom_range(0, PoolSize-1)] :
          tage_pc_t'({$urandom(), $urandom()}) & ~tage_pc_t'(1);
    end

    // pushes stay within the slack of the oldest live ID
    if (chance(push_permille) && deepest + 1 < slack) begin
      push_valid = 1'b1;
      push_taken = 1'($urandom_range(0, 1));
      push_path  = 1'($urandom_range(0, 1));
    end
    flip = chance(flip_permille);

    // update the oldest live ID, or only retire it with a random direction
    if (live > 0 && chance(update_permille)) begin
      int unsigned id = tage_model_live_id(0);
      update_valid = 1'b1;
      update_id = IdWidth'(id);
      update_train = chance(train_permille);
      update_taken = update_train ? pool_outcome(tage_pc_t'(tage_model_record_pc(id))) :
          1'($urandom_range(0, 1));
    end

    taken_now = predict_valid && ready && !restore_valid;
    tick();
    p1_valid = taken_now;
    p1_id = int'(predict_id);
  endtask

  // UPDATE BURSTS
  // With bursts on, plain random stretches alternate with a fill, in which every cycle
  // predicts and nothing is updated until nearly every ID is live, and a burst, in which
  // every cycle predicts and updates the oldest live ID, so that updates come in every cycle
  // for up to IdCount cycles.
  typedef enum {
    BurstPlain,
    BurstFill,
    BurstUpdate
  } burst_phase_e;

  bit           bursts = 1'b0;
  burst_phase_e burst_phase = BurstPlain;
  int unsigned  burst_left = 0;
  int unsigned  plain_update_permille;
  int unsigned  plain_restore_permille;
  int unsigned  plain_train_permille;

  task automatic burst_step();
    int unsigned live = tage_model_live_count();
    if (burst_left > 0) burst_left--;
    case (burst_phase)
      BurstPlain:
      if (burst_left == 0) begin
        burst_phase = BurstFill;
        burst_left  = 300;
      end
      BurstFill:
      if (burst_left == 0 || live + 1 >= IdCount) begin
        burst_phase = BurstUpdate;
        burst_left  = $urandom_range(IdCount / 2, 3 * IdCount);
      end
      default:
      if (burst_left == 0 || live == 0) begin
        burst_phase = BurstPlain;
        burst_left  = $urandom_range(50, 400);
      end
    endcase
    predict_permille = 1000;
    accept_permille  = 1000;
    update_permille  = plain_update_permille;
    restore_permille = plain_restore_permille;
    train_permille   = plain_train_permille;
    if (burst_phase == BurstPlain) begin
      predict_permille = 700;
      accept_permille  = 900;
    end else if (burst_phase == BurstFill) begin
      update_permille  = 0;
      restore_permille = 3;
    end else begin
      update_permille  = 1000;
      restore_permille = 3;
      train_permille   = 950;
    end
  endtask

  task automatic random_traffic(int unsigned cycles, int unsigned resets);
    int unsigned reset_at[$];
    plain_update_permille  = update_permille;
    plain_restore_permille = restore_permille;
    plain_train_permille   = train_permille;
    for (int unsigned n = 0; n < resets; n++)
      reset_at.push_back($urandom_range(cycles / 4, cycles));
    for (int unsigned n = 0; n < cycles; n++) begin
      foreach (reset_at[r]) begin
        if (reset_at[r] == n) begin
          reset_dut($urandom_range(1, 4));
          p1_valid = 1'b0;
          hold_run = 0;
        end
      end
      if (bursts) burst_step();
      random_cycle();
    end
    update_all();
    drain();
  endtask

  // Every update that the skip rule keeps must read its rows once, unless a reset clears it
  // from the queue.
  function automatic void check_no_update_lost();
    longint queued = tage_model_stat("updates_queued");
    longint read = tage_model_stat("update_operations");
    longint cleared = tage_model_stat("updates_cleared_by_reset");
    if (queued != read + cleared)
      fail($sformatf(
           "%0d updates queued, %0d read their rows and %0d were cleared by a reset",
           queued,
           read,
           cleared
           ));
  endfunction

  // Predict rate of a stretch of cycles, and the stolen cycles of the run
  function automatic string steal_text(int unsigned cycles, int unsigned predicts);
    return $sformatf(
        "predict rate %0.3f (%0d predicts taken in %0d cycles), %0d stolen cycles (%s, %s), %s",
        real'(predicts) / real'(cycles),
        predicts,
        cycles,
        ready_low_cycles,
        stat_text(
            "stolen_full_queue"
        ),
        stat_text(
            "stolen_after_wait"
        ),
        stats_text(
            "updates_trained updates_skipped updates_queued queue_depth_max"
        )
    );
  endfunction

  // GSHARE (the project's BPU table, one history bit per conditional)
  bit [ 1:0] gshare_counter [GshareEntries];
  bit [13:0] gshare_history;

  function automatic void gshare_reset();
    foreach (gshare_counter[n]) gshare_counter[n] = 2'b01;
    gshare_history = '0;
  endfunction

  function automatic bit gshare_step(tage_pc_t pc, bit taken);
    bit [13:0] index = pc[14:1] ^ gshare_history;
    bit        predicted = gshare_counter[index][1];
    if (taken && gshare_counter[index] != 2'b11) gshare_counter[index]++;
    if (!taken && gshare_counter[index] != 2'b00) gshare_counter[index]--;
    gshare_history = {gshare_history[12:0], taken};
    return predicted;
  endfunction

  // TRACES
  tage_pc_t trace_pc           [$];
  bit       trace_taken        [$];
  longint   trace_instructions;

  task automatic load_trace(string path);
    int     file;
    int     fields;
    longint pc;
    int     taken;
    trace_pc.delete();
    trace_taken.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL %s: cannot open trace %s", test_name, path);
      $finish;
    end
    fields = $fscanf(file, "instructions %d\n", trace_instructions);
    if (fields != 1) trace_instructions = 0;
    while ($fscanf(
        file, "%h %d\n", pc, taken
    ) == 2) begin
      trace_pc.push_back(tage_pc_t'(pc));
      trace_taken.push_back(taken != 0);
    end
    $fclose(file);
  endtask

  // Drives a trace as a front end would: branch i+1 is predicted in the P2 cycle of branch i
  // with the push of its predicted direction, a misprediction restores the next cycle with the
  // resolved direction, and each branch is updated a fixed latency after its accept.
  int unsigned tage_misses;
  int unsigned gshare_misses;

  task automatic run_trace(int unsigned latency);
    int unsigned count = trace_pc.size();
    int          branch_id               [] = new[count];
    int unsigned next_branch = 0;
    int unsigned next_id = tail_id();
    int          p0_branch;
    int          p1_branch = -1;
    int          p2_branch = -1;
    int          restore_branch = -1;
    int          restore_now;
    bit          restore_due = 1'b0;
    int unsigned commit_id               [$              ];
    bit          commit_taken            [$              ];
    int unsigned commit_due              [$              ];
    int unsigned committed = 0;

    tage_misses   = 0;
    gshare_misses = 0;
    gshare_reset();
    while (committed < count) begin
      p0_branch = -1;

      // P2: accept, push the predicted direction, and note a misprediction
      if (p2_branch >= 0) begin
        bit actual = trace_taken[p2_branch];
        if (!result_valid || result_id != IdWidth'(branch_id[p2_branch]))
          fail($sformatf("no result for branch %0d", p2_branch));
        result_accept = 1'b1;
        push_valid = 1'b1;
        push_taken = result_taken;
        push_path = trace_pc[p2_branch][2];
        if (result_taken != actual) begin
          tage_misses++;
          restore_branch = p2_branch;
        end
        if (gshare_step(trace_pc[p2_branch], actual) != actual) gshare_misses++;
        commit_id.push_back(branch_id[p2_branch]);
        commit_taken.push_back(actual);
        commit_due.push_back(cycle + latency);
      end

      // restore a misprediction found in the cycle before, or predict the next branch once the
      // branch ahead has its direction
      restore_now = restore_branch >= 0 && restore_due;
      if (restore_now) begin
        restore_valid = 1'b1;
        restore_id = IdWidth'(branch_id[restore_branch]);
        restore_keep = 1'b1;
        restore_push = 1'b1;
        restore_taken = trace_taken[restore_branch];
        restore_path = trace_pc[restore_branch][2];
        next_branch = restore_branch + 1;
        next_id = (branch_id[restore_branch] + 1) % IdCount;
        restore_branch = -1;
      end else if (ready && p1_branch < 0 && next_branch < count &&
                   tage_model_live_count() + 3 < IdCount) begin
        predict_valid = 1'b1;
        predict_id = IdWidth'(next_id);
        predict_pc = trace_pc[next_branch];
        branch_id[next_branch] = next_id;
        p0_branch = next_branch;
        next_branch++;
        next_id = (next_id + 1) % IdCount;
      end
      restore_due = restore_branch >= 0;

      // commit in order
      if (commit_due.size() > 0 && commit_due[0] <= cycle) begin
        update_valid = 1'b1;
        update_id = IdWidth'(commit_id.pop_front());
        update_taken = commit_taken.pop_front();
        void'(commit_due.pop_front());
        committed++;
      end

      tick();
      p2_branch = restore_now ? -1 : p1_branch;
      p1_branch = restore_now ? -1 : p0_branch;
    end
    drain();
  endtask

  // WRONG PATHS
  // Each correct-path branch is predicted on drained tables and updated three branches later,
  // so a run with wrong paths must predict the correct path exactly as a run without them.
  bit path_taken    [$];
  bit path_confident[$];

  task automatic run_steps(bit bursts, output int unsigned mismatches);
    int unsigned count = trace_pc.size();
    int unsigned id_of                   [] = new[count];
    bit          push_pending = 1'b0;
    bit          push_direction = 1'b0;
    tage_pc_t    push_pc = '0;
    bit          predicted;
    mismatches = 0;
    for (int unsigned i = 0; i < count; i++) begin
      drain();
      wait_ready();
      id_of[i] = tail_id();
      predict_valid = 1'b1;
      predict_id = IdWidth'(id_of[i]);
      predict_pc = trace_pc[i];
      push_valid = push_pending;
      push_taken = push_direction;
      push_path = push_pc[2];
      push_pending = 1'b0;
      tick();
      tick();
      if (!result_valid || result_id != IdWidth'(id_of[i]))
        fail($sformatf("no result for branch %0d", i));
      predicted = result_taken;
      if (!bursts) begin
        path_taken.push_back(result_taken);
        path_confident.push_back(result_confident);
      end else if (i < path_taken.size() &&
                   (path_taken[i] != result_taken || path_confident[i] != result_confident)) begin
        if (mismatches < 10)
          $display(
              "ERROR branch %0d: taken %0d confident %0d, run without wrong paths %0d %0d",
              i,
              result_taken,
              result_confident,
              path_taken[i],
              path_confident[i]
          );
        mismatches++;
      end
      result_accept = 1'b1;
      tick();
      if (bursts && (predicted != trace_taken[i] || chance(100))) begin
        wrong_path(id_of[i], predicted, trace_pc[i]);
        restore_to(id_of[i], 1'b1, 1'b1, trace_taken[i], trace_pc[i][2]);
      end else if (predicted != trace_taken[i]) begin
        restore_to(id_of[i], 1'b1, 1'b1, trace_taken[i], trace_pc[i][2]);
      end else begin
        push_pending = 1'b1;
        push_direction = predicted;
        push_pc = trace_pc[i];
      end
      if (i >= 3) begin
        update_valid = 1'b1;
        update_id = IdWidth'(id_of[i-3]);
        update_taken = trace_taken[i-3];
        tick();
      end
    end
    for (int unsigned i = (count > 3) ? count - 3 : 0; i < count; i++) begin
      update_valid = 1'b1;
      update_id = IdWidth'(id_of[i]);
      update_taken = trace_taken[i];
      tick();
    end
    drain();
  endtask

  // Random predictions with pushes after branch root, up to the deepest restore or a full ID
  // space, with flips and lone pushes.
  task automatic wrong_path(int unsigned root, bit predicted, tage_pc_t root_pc);
    int unsigned slack = tage_model_slack();
    int unsigned blocks = $urandom_range(0, IdCount);
    bit          deepest = chance(300);
    push_valid = 1'b1;
    push_taken = predicted;
    push_path  = root_pc[2];
    tick();
    for (int unsigned n = 0; n < blocks || deepest; n++) begin
      int unsigned depth = tage_model_depth(root);
      if (depth >= slack) break;
      if (tage_model_live_count() + 3 < IdCount && chance(600)) begin
        int unsigned id = tail_id();
        wait_ready();
        predict_valid = 1'b1;
        predict_id = IdWidth'(id);
        predict_pc = pool_pc[$urandom_range(0, PoolSize-1)];
        push_valid = 1'b1;
        push_taken = 1'($urandom_range(0, 1));
        push_path = 1'($urandom_range(0, 1));
        flip = chance(100);
        tick();
        tick();
        result_accept = result_valid && result_id == IdWidth'(id);
        tick();
      end else begin
        push_valid = 1'b1;
        push_taken = 1'($urandom_range(0, 1));
        push_path = 1'($urandom_range(0, 1));
        flip = chance(100);
        tick();
      end
    end
  endtask

  // RESULT LINE
  task automatic finish(string figures);
    int unsigned failures = tage_model_failures() + errors;
    tage_model_report();
    if (failures == 0)
      $display(
          "PASS %s IdCount=%0d TaggedEntries=%0d seed=%0d: %s",
          test_name,
          IdCount,
          TaggedEntries,
          seed,
          figures
      );
    else
      $display(
          "FAIL %s IdCount=%0d TaggedEntries=%0d seed=%0d: %0d failures, %s",
          test_name,
          IdCount,
          TaggedEntries,
          seed,
          failures,
          figures
      );
    $finish;
  endtask

  function automatic string stat_text(string name);
    return $sformatf("%s %0d", name, tage_model_stat(name));
  endfunction

  // Model statistics named in a list separated by spaces, as "name value" pairs
  function automatic string stats_text(string names);
    string text = "";
    int    start = 0;
    for (int n = 0; n <= names.len(); n++) begin
      if (n == names.len() || names[n] == " ") begin
        if (n > start)
          text = {text, (text.len() > 0) ? ", " : "", stat_text(names.substr(start, n - 1))};
        start = n + 1;
      end
    end
    return text;
  endfunction

  function automatic void require_stat(string name, longint minimum = 1);
    if (tage_model_stat(name) < minimum)
      fail($sformatf("case not reached: %s %0d, needs %0d", name, tage_model_stat(name), minimum));
  endfunction

  // HISTORY HELPERS
  // A predict is made visible by its update: a taken outcome against the initial not-taken
  // base entry allocates a tagged entry at the index and tag the prediction used, and the
  // model checks that write.
  task automatic predict_and_train(input tage_pc_t pc);
    int unsigned id;
    bit          predicted;
    predict_accept(pc, 1'b0, 1'b0, id, predicted);
    update_all_taken();
  endtask

  task automatic update_all_taken();
    while (tage_model_live_count() > 0) update_oldest(1'b1);
  endtask

  task automatic push_pattern(input bit bits[$]);
    foreach (bits[n]) begin
      push_valid = 1'b1;
      push_taken = bits[n];
      push_path  = 1'b0;
      tick();
    end
  endtask

  task automatic restart();
    reset_dut(2);
    wait_init();
  endtask

  // RANDOM TRAFFIC
  string random_goals[] = '{
      "accepted_alternate_used",
      "accepted_sc_override",
      "accepted_loop_used",
      "accepted_loop_override",
      "loop_invalidated",
      "allocations",
      "updates_skipped",
      "updates_retired",
      "updates_retired_loop_hit",
      "forward_from_x1",
      "forward_from_x2",
      "aging_sweeps",
      "forward_between_update_and_aging",
      "aging_turn_taken",
      "predict_read_of_written_row",
      "restore_depth_0",
      "restore_depth_1",
      "restore_dropped_accepted_id",
      "restore_of_id_in_u0",
      "restore_beats_predict_push_flip",
      "restore_of_accepted_id",
      "p1_dropped_at_held_p2",
      "flip_with_push",
      "flip_with_predict",
      "push_with_predict",
      "theta_raised",
      "theta_lowered"
  };

  task automatic case_random(int unsigned cycles, int unsigned resets);
    string figures;
    void'($value$plusargs("bursts=%d", bursts));
    wait_init();
    train_permille = 750;
    random_traffic(cycles, resets);
    foreach (random_goals[n]) require_stat(random_goals[n]);
    if (bursts) begin
      require_stat("stolen_full_queue");
      require_stat("enqueue_into_full_queue");
    end
    check_no_update_lost();
    figures = stats_text(
        {
          "predictions accepts updates updates_retired updates_skipped updates_queued ",
          "update_operations restores flips allocations aging_sweeps accepted_loop_used ",
          "accepted_sc_override stolen_full_queue stolen_after_wait enqueue_into_full_queue ",
          "queue_depth_max"
        }
    );
    if (bursts) figures = {"with update bursts, ", figures};
    finish($sformatf("%0d cycles, %s", cycle, figures));
  endtask

  // TR1: a predict with a push in its cycle records the count after that push, and the
  // first predict after a restore sees the restored histories.
  task automatic case_tr1();
    tage_pc_t                      pc = pool_pc[5];
    int unsigned                   id_a;
    int unsigned                   id_other;
    bit                            predicted;
    bit          [Tables-1:0][7:0] rows_a;
    bit          [Tables-1:0][7:0] rows_a_push;
    bit          [Tables-1:0][7:0] rows_after;
    wait_init();
    push_bits(20);

    // A with a push in its P0 cycle, then the same pc with a push of 0 next
    predict_accept(pc, 1'b1, 1'b1, id_a, predicted);
    rows_a = predict_rows;
    predict_valid = 1'b1;
    predict_id = IdWidth'(tail_id());
    predict_pc = pc;
    push_valid = 1'b1;
    push_taken = 1'b0;
    tick();
    rows_a_push = predict_rows;
    ticks(2);

    // more history and another live ID, then restore to A with and without a push
    push_bits(9);
    predict_accept(pool_pc[6], 1'b1, 1'b1, id_other, predicted);
    push_bits(4);
    restore_to(id_a, 1'b1, 1'b1, 1'b0);
    if (!ready) fail("ready low in the cycle after a restore");
    predict_valid = 1'b1;
    predict_id = IdWidth'(tail_id());
    predict_pc = pc;
    tick();
    rows_after = predict_rows;
    if (!predict_taken_seen) fail("predict after restore not taken");
    if (rows_after != rows_a_push)
      fail("predict after restore with push read other rows than A's history with the push");
    ticks(2);
    push_bits(6);
    restore_to(id_a, 1'b1, 1'b0, 1'b0);
    predict_valid = 1'b1;
    predict_id = IdWidth'(tail_id());
    predict_pc = pc;
    tick();
    if (predict_rows != rows_a) fail("predict after restore read other rows than A");
    ticks(2);

    // A's record carries its indices and tags, which its update writes
    update_all_taken();
    drain();
    require_stat("push_with_predict");
    require_stat("restores", 2);
    require_stat("allocations");
    finish(stats_text("push_with_predict restores"));
  endtask

  // TR2: a predict and an update every cycle
  task automatic case_tr2();
    string       figures;
    int unsigned start_cycle;
    int unsigned start_predicts;
    int unsigned predicts;
    int unsigned cycles;
    wait_init();
    predict_permille = 1000;
    accept_permille = 1000;
    hold_permille = 0;
    push_permille = 300;
    flip_permille = 0;
    restore_permille = 0;
    update_permille = 1000;
    start_cycle = cycle;
    start_predicts = predicts_taken;
    for (int unsigned n = 0; n < 10000; n++) begin
      predict_valid = 1'b1;
      random_cycle();
    end
    predicts = predicts_taken - start_predicts;
    cycles   = cycle - start_cycle;
    update_all();
    drain();
    check_no_update_lost();
    require_stat("stolen_full_queue");
    figures = stats_text("updates update_operations update_wait_max");
    finish($sformatf("%s, %s", steal_text(cycles, predicts), figures));
  endtask

  // TR3: P2 held while updates of other rows read and write their rows
  task automatic case_tr3();
    int unsigned id;
    int unsigned held_id;
    bit          predicted;
    bit          held_taken;
    bit          held_confident;
    longint      operations;
    wait_init();

    // give the branches entries so their updates are not skipped
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned n = 0; n < 6; n++) begin
        predict_accept(pool_pc[n], 1'b1, 1'($urandom_range(0, 1)), id, predicted);
      end
      update_all();
    end
    drain();
    for (int unsigned n = 0; n < 4; n++) predict_accept(pool_pc[8+n], 1'b1, 1'b0, id, predicted);

    // X to P2, then hold it for twelve cycles with four updates and some dropped predicts
    wait_ready();
    held_id = tail_id();
    predict_valid = 1'b1;
    predict_id = IdWidth'(held_id);
    predict_pc = pool_pc[20];
    tick();
    tick();
    held_taken = result_taken;
    held_confident = result_confident;
    operations = tage_model_stat("update_operations");
    for (int unsigned n = 0; n < 12; n++) begin
      if (!result_valid || result_id != IdWidth'(held_id) || result_taken != held_taken ||
          result_confident != held_confident)
        fail("held P2 changed");
      result_hold = 1'b1;
      if (n < 4) begin
        update_valid = 1'b1;
        update_id = IdWidth'(tage_model_live_id(0));
        update_taken = !pool_outcome(tage_pc_t'(tage_model_record_pc(tage_model_live_id(0))));
      end
      if (n == 6 || n == 7) begin
        predict_valid = 1'b1;
        predict_id = IdWidth'((held_id + 1) % IdCount);
        predict_pc = pool_pc[21];
      end
      tick();
    end
    if (!result_valid || result_id != IdWidth'(held_id)) fail("held P2 lost");
    result_accept = 1'b1;
    tick();
    operations = tage_model_stat("update_operations") - operations;
    if (result_valid) fail("a predict dropped at the held P2 appeared");
    if (operations < 4) fail($sformatf("only %0d update reads while P2 was held", operations));
    update_all();
    drain();
    require_stat("p2_held_cycles", 12);
    require_stat("p1_dropped_at_held_p2");
    finish($sformatf(
           "%0d update reads in the hold, %s", operations, stat_text("p1_dropped_at_held_p2")));
  endtask

  // TR4: the ID of a queued update is accepted again in the update's U1
  task automatic case_tr4();
    int unsigned id;
    int unsigned oldest;
    bit          predicted;
    wait_init();
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned n = 0; n < IdCount; n++)
      predict_accept(pool_pc[n%PoolSize], 1'b1, 1'b1, id, predicted);
      if (tage_model_live_count() != IdCount)
        fail($sformatf("%0d live IDs, expected a full ID space", tage_model_live_count()));
      oldest = tage_model_live_id(0);

      // P0 of the new holder, then the update of the old one, then the accept in its U1
      wait_ready();
      predict_valid = 1'b1;
      predict_id = IdWidth'(oldest);
      predict_pc = pool_pc[40+round];
      tick();
      update_valid = 1'b1;
      update_id = IdWidth'(oldest);
      update_taken = 1'b1;
      predict_valid = 1'b1;
      predict_id = IdWidth'((oldest + 1) % IdCount);
      predict_pc = pool_pc[50];
      tick();
      if (!result_valid || result_id != IdWidth'(oldest))
        fail("no result for the new holder in U1");
      result_accept = 1'b1;
      predict_valid = 1'b1;
      predict_id = IdWidth'((oldest + 1) % IdCount);
      predict_pc = pool_pc[51];
      tick();

      // keep predicting, so the queued update waits for its read
      for (int unsigned n = 0; n < 12; n++) begin
        predict_valid = 1'b1;
        predict_id = IdWidth'((oldest + 1) % IdCount);
        predict_pc = pool_pc[52];
        tick();
      end
      if (error != '0) fail($sformatf("error bits %b after an accept in U1", error));
      update_all_taken();
      drain();
    end
    require_stat("accept_into_id_in_u1", 3);
    finish(stats_text("accept_into_id_in_u1 update_operations update_wait_max"));
  endtask

  // FLIP
  // The flipped bit is pushed three deep before the predict, so that it reaches an index bit
  // that selects the row. Each history is built after its own reset.
  task automatic history_rows(input bit bits[$], input bit flip_last, input bit tail[$],
                              output bit [Tables-1:0][7:0] rows);
    restart();
    push_pattern(bits);
    if (flip_last) begin
      flip = 1'b1;
      tick();
    end
    push_pattern(tail);
    predict_only(pool_pc[30], rows);
  endtask

  task automatic case_flip();
    bit                            bits          [$];
    bit                            inverted      [$];
    bit                            tail          [$];
    bit                            with_flip     [$];
    bit          [Tables-1:0][7:0] rows_flip;
    bit          [Tables-1:0][7:0] rows_inverted;
    bit          [Tables-1:0][7:0] rows_plain;
    int unsigned                   id;
    bit                            predicted;
    for (int unsigned n = 0; n < 40; n++) bits.push_back(1'($urandom_range(0, 1)));
    inverted = bits;
    inverted[inverted.size()-1] = !inverted[inverted.size()-1];
    tail = '{1'b1, 1'b0, 1'b1};

    // a lone flip
    history_rows(bits, 1'b1, tail, rows_flip);
    history_rows(inverted, 1'b0, tail, rows_inverted);
    history_rows(bits, 1'b0, tail, rows_plain);
    if (rows_flip != rows_inverted) fail("a flip did not invert the newest bit");
    if (rows_flip == rows_plain) fail("rows do not show the flipped bit");

    // flip and push in one cycle: the push lands above the flipped bit
    restart();
    push_pattern(bits);
    flip = 1'b1;
    push_valid = 1'b1;
    push_taken = 1'b1;
    push_path = 1'b1;
    tick();
    tail = '{1'b0, 1'b1};
    push_pattern(tail);
    predict_only(pool_pc[30], rows_flip);
    with_flip = inverted;
    with_flip.push_back(1'b1);
    history_rows(with_flip, 1'b0, tail, rows_inverted);
    if (rows_flip != rows_inverted) fail("flip and push in one cycle did not flip first");

    // flip with a predict in its cycle, and flips after an ID that a restore undoes
    restart();
    push_pattern(bits);
    wait_ready();
    predict_valid = 1'b1;
    predict_id = IdWidth'(tail_id());
    predict_pc = pool_pc[31];
    flip = 1'b1;
    tick();
    ticks(1);
    result_accept = 1'b1;
    tick();
    update_all_taken();
    predict_accept(pool_pc[32], 1'b1, 1'b0, id, predicted);
    rows_plain = predict_rows;
    tail = '{1'b1, 1'b1};
    push_pattern(tail);
    flip = 1'b1;
    tick();
    restore_to(id, 1'b1, 1'b0, 1'b0);
    predict_only(pool_pc[32], rows_flip);
    if (rows_flip != rows_plain) fail("a restore did not undo a later flip");
    update_all_taken();
    drain();
    require_stat("flip_with_predict");
    require_stat("flip_with_push");
    require_stat("allocations");
    finish(stat_text("flips"));
  endtask

  // MEETING RULES
  task automatic case_meet_predict_push();
    int unsigned id;
    bit          predicted;
    wait_init();
    push_bits(30);
    predict_accept(pool_pc[3], 1'b1, 1'b1, id, predicted);
    update_all_taken();
    push_bits(2);
    predict_accept(pool_pc[3], 1'b1, 1'b0, id, predicted);
    push_bits(1);
    restore_to(id, 1'b1, 1'b1, 1'b1);
    predict_and_train(pool_pc[3]);
    drain();
    require_stat("push_with_predict", 2);
    require_stat("allocations", 2);
    finish(stat_text("allocations"));
  endtask

  task automatic case_meet_restore_wins();
    int unsigned                   id;
    bit                            predicted;
    bit          [Tables-1:0][7:0] rows_a;
    bit          [Tables-1:0][7:0] rows_after;
    wait_init();
    push_bits(25);
    predict_accept(pool_pc[7], 1'b1, 1'b1, id, predicted);
    rows_a = predict_rows;
    push_bits(3);

    // restore with a predict, a push and a flip in its cycle
    restore_valid = 1'b1;
    restore_id = IdWidth'(id);
    restore_keep = 1'b1;
    predict_valid = 1'b1;
    predict_id = IdWidth'((id + 1) % IdCount);
    predict_pc = pool_pc[8];
    push_valid = 1'b1;
    push_taken = 1'b1;
    flip = 1'b1;
    tick();
    ticks(2);
    if (result_valid) fail("a predict in a restore cycle was taken");
    predict_only(pool_pc[7], rows_after);
    if (rows_after != rows_a) fail("a push or flip in a restore cycle changed the history");
    update_all_taken();
    predict_and_train(pool_pc[7]);
    drain();

    // a rejected restore wins as well
    predict_only(pool_pc[7], rows_a);
    restore_valid = 1'b1;
    restore_id = IdWidth'(tail_id());
    restore_keep = 1'b1;
    predict_valid = 1'b1;
    predict_id = IdWidth'(tail_id());
    predict_pc = pool_pc[8];
    push_valid = 1'b1;
    push_taken = 1'b1;
    flip = 1'b1;
    tick();
    ticks(2);
    if (result_valid) fail("a predict in the cycle of a rejected restore was taken");
    if (error !== 3'b010)
      fail($sformatf("error bits %b after a restore of an ID that is not live", error));
    predict_only(pool_pc[7], rows_after);
    if (rows_after != rows_a)
      fail("a push or flip in the cycle of a rejected restore changed the history");
    require_stat("restore_beats_predict_push_flip");
    finish(stat_text("restore_beats_predict_push_flip"));
  endtask

  task automatic case_meet_restore_accept();
    int unsigned id_a;
    int unsigned id_b;
    bit          predicted;
    wait_init();
    predict_accept(pool_pc[1], 1'b1, 1'b1, id_a, predicted);
    wait_ready();
    id_b = tail_id();
    predict_valid = 1'b1;
    predict_id = IdWidth'(id_b);
    predict_pc = pool_pc[2];
    tick();
    tick();
    if (!result_valid || result_id != IdWidth'(id_b)) fail("no result for B");
    result_accept = 1'b1;
    restore_valid = 1'b1;
    restore_id = IdWidth'(id_a);
    restore_keep = 1'b1;
    tick();
    if (tage_model_live_count() != 1 || tail_id() != id_b)
      fail($sformatf("%0d live IDs after the restore, expected A alone", tage_model_live_count()));
    predict_accept(pool_pc[2], 1'b0, 1'b0, id_b, predicted);
    tick();
    if (error != '0) fail($sformatf("error bits %b", error));

    // a restore may name the ID accepted in its cycle
    push_bits(2);
    wait_ready();
    id_b = tail_id();
    predict_valid = 1'b1;
    predict_id = IdWidth'(id_b);
    predict_pc = pool_pc[3];
    push_valid = 1'b1;
    push_taken = 1'b1;
    tick();
    push_valid = 1'b1;
    tick();
    if (!result_valid || result_id != IdWidth'(id_b)) fail("no result for the ID to restore");
    result_accept = 1'b1;
    restore_valid = 1'b1;
    restore_id = IdWidth'(id_b);
    restore_keep = 1'b1;
    restore_push = 1'b1;
    tick();
    if (error != '0)
      fail($sformatf("error bits %b after a restore to the ID accepted in its cycle", error));
    if (tage_model_live_count() != 3 || tage_model_live_id(2) != int'(id_b))
      fail("the ID accepted in the cycle of its restore is not the youngest live ID");
    update_all_taken();
    drain();
    require_stat("restore_dropped_accepted_id");
    require_stat("restore_of_accepted_id");
    finish(stats_text("restore_dropped_accepted_id restore_of_accepted_id"));
  endtask

  task automatic case_meet_restore_update();
    int unsigned id_a;
    int unsigned id_b;
    bit          predicted;
    wait_init();
    push_bits(10);
    predict_accept(pool_pc[1], 1'b1, 1'b1, id_a, predicted);
    predict_accept(pool_pc[2], 1'b1, 1'b1, id_b, predicted);
    push_bits(3);
    update_valid = 1'b1;
    update_id = IdWidth'(id_a);
    update_taken = 1'b1;
    restore_valid = 1'b1;
    restore_id = IdWidth'(id_a);
    restore_keep = 1'b0;
    restore_push = 1'b1;
    restore_taken = 1'b1;
    tick();
    tick();
    if (tage_model_live_count() != 0) fail("IDs live after the restore that dropped A in its U0");
    if (error != '0) fail($sformatf("error bits %b", error));
    predict_and_train(pool_pc[1]);
    drain();
    require_stat("restore_of_id_in_u0");
    require_stat("update_operations");
    finish(stat_text("restore_of_id_in_u0"));
  endtask

  // The queued update waits while a predict is taken every cycle, then steals one cycle.
  task automatic case_meet_x0_predict();
    int unsigned id;
    bit          predicted;
    int unsigned low_at = 0;
    int unsigned update_at;
    wait_init();
    predict_accept(pool_pc[1], 1'b1, 1'b1, id, predicted);
    update_valid = 1'b1;
    update_id = IdWidth'(id);
    update_taken = !predicted;
    predict_valid = 1'b1;
    predict_id = IdWidth'(tail_id());
    predict_pc = pool_pc[2];
    update_at = cycle;
    tick();
    for (int unsigned n = 0; n < 16; n++) begin
      if (!ready && low_at == 0) low_at = cycle;
      predict_valid = 1'b1;
      predict_id = IdWidth'(tail_id());
      predict_pc = pool_pc[2];
      tick();
    end
    if (low_at == 0) fail("ready never went low for the waiting update");
    if (tage_model_stat("update_wait_max") < 8 || tage_model_stat("update_wait_max") > 9)
      fail($sformatf(
           "the update waited %0d cycles for its read, expected 8",
           tage_model_stat(
               "update_wait_max"
           )
           ));
    drain();
    finish($sformatf(
           "ready low %0d cycles after U0, %s", low_at - update_at, stat_text("update_wait_max")));
  endtask

  // A predict reads a row in the cycle in which an update writes it.
  task automatic case_meet_write_read();
    int unsigned id;
    bit          predicted;
    int unsigned seen = 0;
    wait_init();
    for (int unsigned round = 0; round < 6; round++) begin
      predict_accept(pool_pc[3], 1'b0, 1'b0, id, predicted);
      update_valid = 1'b1;
      update_id = IdWidth'(id);
      update_taken = !predicted;
      // wait for the update's read, then predict in its write cycle
      do tick(); while (!update_read_seen);
      tick();
      predict_valid = 1'b1;
      predict_id = IdWidth'(tail_id());
      predict_pc = pool_pc[3];
      tick();
      ticks(1);
      result_accept = 1'b1;
      tick();
      update_all_taken();
      drain();
    end
    require_stat("predict_read_of_written_row");
    finish(stat_text("predict_read_of_written_row"));
  endtask

  // Two updates on one row, one and two cycles apart.
  task automatic case_meet_two_updates();
    int unsigned id_a;
    int unsigned id_b;
    bit          predicted;
    wait_init();
    for (int unsigned gap = 1; gap <= 2; gap++) begin
      for (int unsigned round = 0; round < 3; round++) begin
        tage_pc_t pc = pool_pc[10+3*gap+round];
        predict_accept(pc, 1'b0, 1'b0, id_a, predicted);
        predict_accept(pc, 1'b0, 1'b0, id_b, predicted);
        update_valid = 1'b1;
        update_id = IdWidth'(id_a);
        update_taken = 1'b1;
        tick();
        if (gap == 2) tick();
        update_valid = 1'b1;
        update_id = IdWidth'(id_b);
        update_taken = 1'b1;
        tick();
        drain();
        predict_accept(pc, 1'b0, 1'b0, id_a, predicted);
        update_all_taken();
        drain();
      end
    end
    require_stat("forward_from_x1");
    require_stat("forward_from_x2");
    finish(stats_text("forward_from_x1 forward_from_x2"));
  endtask

  // An update and an aging operation on one row, during sweeps of a short aging period.
  task automatic case_meet_update_aging();
    wait_init();
    predict_permille = 500;
    update_permille  = 900;
    restore_permille = 10;
    for (int unsigned n = 0; n < 400000; n++) begin
      random_cycle();
      if (tage_model_stat(
              "forward_between_update_and_aging"
          ) > 0 && tage_model_stat(
              "aging_sweeps"
          ) > 0)
        break;
    end
    update_all();
    drain();
    require_stat("forward_between_update_and_aging");
    finish(stats_text("aging_sweeps aging_operations forward_between_update_and_aging"));
  endtask

  task automatic case_meet_accept_u0();
    int unsigned id;
    int unsigned oldest;
    bit          predicted;
    wait_init();
    predict_accept(pool_pc[1], 1'b1, 1'b1, id, predicted);
    oldest = id;
    predict_accept(pool_pc[2], 1'b1, 1'b1, id, predicted);
    wait_ready();
    predict_valid = 1'b1;
    predict_id = IdWidth'(oldest);
    predict_pc = pool_pc[3];
    tick();
    tick();
    update_valid = 1'b1;
    update_id = IdWidth'(oldest);
    update_taken = 1'b1;
    result_accept = 1'b1;
    expect_error(3'b100, "accept into the ID in U0");
    if (tage_model_live_count() != 1) fail("the accept in U0 changed the live IDs");
    update_all_taken();
    drain();
    if (error !== 3'b100) fail("error bit not sticky");
    require_stat("accept_into_id_in_u0");
    finish(stat_text("accept_into_id_in_u0"));
  endtask

  task automatic case_meet_p1_held();
    int unsigned id;
    wait_init();
    wait_ready();
    id = tail_id();
    predict_valid = 1'b1;
    predict_id = IdWidth'(id);
    predict_pc = pool_pc[1];
    tick();
    predict_valid = 1'b1;
    predict_id = IdWidth'((id + 1) % IdCount);
    predict_pc = pool_pc[2];
    tick();
    for (int unsigned n = 0; n < 3; n++) begin
      result_hold = 1'b1;
      tick();
    end
    result_accept = 1'b1;
    tick();
    if (result_valid) fail("the predict behind a held P2 was kept");
    update_all_taken();
    drain();
    require_stat("p1_dropped_at_held_p2");
    finish(stat_text("p1_dropped_at_held_p2"));
  endtask

  // Aliases of one branch share every tagged index under one history but not the tags. Each
  // allocates an entry and makes it useful, until an alias finds no table to allocate in.
  task automatic case_allocation_none();
    localparam int unsigned IndexWidth = $clog2(TaggedEntries);
    int unsigned id;
    bit          predicted;
    wait_init();
    push_bits(20);
    for (int unsigned m = 1; m < 40 && tage_model_stat("allocation_none") == 0; m++) begin
      tage_pc_t pc = pool_pc[12] ^ (tage_pc_t'(m | (m << IndexWidth)) << 1);
      repeat (2) begin
        predict_accept(pc, 1'b0, 1'b0, id, predicted);
        update_oldest(1'b1);
        drain();
      end
    end
    drain();
    require_stat("allocation_none");
    finish(stats_text("allocations allocation_none"));
  endtask

  // RESET AND INIT
  task automatic case_first_predict();
    int unsigned done_at = 0;
    for (int unsigned round = 0; round < 2; round++) begin
      if (round > 0) begin
        reset_dut($urandom_range(1, 4));
        if (error != '0) fail("error bits survived a reset");
      end
      for (int unsigned n = 0; !init_done; n++) begin
        predict_valid = 1'b1;
        predict_id = '0;
        predict_pc = pool_pc[9];
        if (n == 20) begin
          update_valid = 1'b1;
          update_id = '0;
        end
        if (n == 40) begin
          restore_valid = 1'b1;
          restore_id = '0;
          restore_keep = 1'b1;
          predict_valid = 1'b0;
        end
        tick();
      end
      done_at = cycle - release_cycle;
      if (error != 3'b011)
        fail($sformatf("error bits %b after an update and a restore in the init sweep", error));
      if (!ready) fail("ready low in the first cycle of init done");
      predict_valid = 1'b1;
      predict_id = '0;
      predict_pc = pool_pc[9];
      tick();
      if (!predict_taken_seen) fail("predict in the first cycle of init done not taken");
      tick();
      if (!result_valid || result_id != '0) fail("no result for the first predict");
      result_accept = 1'b1;
      tick();
      update_all_taken();
      drain();
    end
    finish($sformatf("init done in cycle %0d after the reset release", done_at));
  endtask

  // ERRORS
  task automatic case_error_update();
    int unsigned id;
    bit          predicted;
    wait_init();
    update_valid = 1'b1;
    update_id = '0;
    expect_error(3'b001, "update with no live ID");
    restart();
    predict_accept(pool_pc[1], 1'b1, 1'b1, id, predicted);
    predict_accept(pool_pc[2], 1'b1, 1'b1, id, predicted);
    update_valid = 1'b1;
    update_id = IdWidth'(id);
    update_taken = 1'b1;
    expect_error(3'b001, "update of the younger live ID");
    if (tage_model_live_count() != 2) fail("the erroneous update changed the live IDs");
    update_all_taken();
    predict_and_train(pool_pc[3]);
    drain();
    if (error !== 3'b001) fail("error bit 0 not sticky");
    finish(stat_text("update_errors"));
  endtask

  task automatic case_error_restore();
    int unsigned                   id;
    bit                            predicted;
    bit          [Tables-1:0][7:0] rows_before;
    bit          [Tables-1:0][7:0] rows_after;
    wait_init();
    restore_to(3, 1'b1, 1'b0, 1'b0);
    expect_error(3'b010, "restore of an ID that is not live");
    restart();
    predict_accept(pool_pc[1], 1'b1, 1'b1, id, predicted);
    push_bits(tage_model_slack() + 1);
    predict_only(pool_pc[4], rows_before);
    restore_to(id, 1'b1, 1'b1, 1'b1);
    expect_error(3'b010, "restore deeper than the slack");
    predict_only(pool_pc[4], rows_after);
    if (rows_after != rows_before) fail("the erroneous restore changed the history");
    if (tage_model_live_count() != 1) fail("the erroneous restore changed the live IDs");
    update_all_taken();
    predict_and_train(pool_pc[4]);
    drain();
    if (error !== 3'b010) fail("error bit 1 not sticky");
    finish(stat_text("restore_errors"));
  endtask

  task automatic case_error_accept();
    int unsigned id;
    bit          predicted;
    wait_init();
    result_accept = 1'b1;
    expect_error(3'b100, "accept with no result in P2");
    restart();
    predict_accept(pool_pc[1], 1'b1, 1'b1, id, predicted);
    wait_ready();
    predict_valid = 1'b1;
    predict_id = IdWidth'(id);
    predict_pc = pool_pc[2];
    tick();
    tick();
    result_accept = 1'b1;
    expect_error(3'b100, "accept of a live ID");
    if (tage_model_live_count() != 1) fail("the erroneous accept changed the live IDs");
    update_all_taken();
    predict_and_train(pool_pc[5]);
    drain();
    if (error !== 3'b100) fail("error bit 2 not sticky");
    finish(stat_text("accept_errors"));
  endtask

  // WRONG PATHS
  task automatic case_wrong_path(int unsigned branches);
    int unsigned mismatches;
    string       figures;
    trace_pc.delete();
    trace_taken.delete();
    for (int unsigned n = 0; n < branches; n++) begin
      tage_pc_t pc = pool_pc[(n*7+n/13)%24];
      trace_pc.push_back(pc);
      trace_taken.push_back(pool_outcome(pc));
    end
    wait_init();
    run_steps(1'b0, mismatches);
    restart();
    run_steps(1'b1, mismatches);
    if (mismatches != 0)
      fail($sformatf(
           "%0d correct-path predictions differ from the run without wrong paths", mismatches));
    require_stat("restore_depth_deepest");
    figures = stats_text("restores restore_dropped_ids restore_depth_deepest");
    finish($sformatf("%0d branches, %s", branches, figures));
  endtask

  // TRACES
  // Pads a table cell, on the left for a positive width and on the right for a negative one.
  function automatic string column(string text, int width);
    string padded = text;
    int    size = (width < 0) ? -width : width;
    while (padded.len() < size) padded = (width < 0) ? {padded, " "} : {" ", padded};
    return padded;
  endfunction

  task automatic case_trace();
    string       path;
    string       label;
    int unsigned latency = 6;
    int unsigned require_better = 0;
    int unsigned require_loop = 0;
    int unsigned loop_share_floor = 0;
    int unsigned loop_used;
    string       figures;
    void'($value$plusargs("trace=%s", path));
    void'($value$plusargs("label=%s", label));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("require_better=%d", require_better));
    void'($value$plusargs("require_loop=%d", require_loop));
    void'($value$plusargs("loop_share_floor=%d", loop_share_floor));
    load_trace(path);
    wait_init();
    run_trace(latency);
    figures = $sformatf(
        "%s: %0d branches, %0d instructions, sav_tage %0d mispredictions, gshare %0d",
        label,
        trace_pc.size(),
        trace_instructions,
        tage_misses,
        gshare_misses
    );
    $display("MPKI %s %s %s %s %s %s %s %s", column(label, -14), column(
             $sformatf("%0d", trace_pc.size()), 8), column($sformatf("%0d", trace_instructions), 8
             ), column($sformatf("%.1f", 1000.0 * tage_misses / trace_pc.size()), 9), column(
             $sformatf("%.1f", 1000.0 * gshare_misses / trace_pc.size()), 9), column(
             trace_instructions > 0 ? $sformatf("%.2f", 1000.0 * tage_misses / trace_instructions)
             : "-", 9), column(trace_instructions > 0 ? $sformatf
                               ("%.2f", 1000.0 * gshare_misses / trace_instructions) : "-", 9),
             column($sformatf("%0d", tage_model_stat("accepted_loop_used")), 8));
    if (require_better != 0 && tage_misses >= gshare_misses)
      fail($sformatf("sav_tage mispredicts %0d times, gshare %0d", tage_misses, gshare_misses));
    if (require_loop != 0) require_stat("accepted_loop_override");

    // loop share, per mille of the branches
    loop_used = tage_model_stat("accepted_loop_used");
    if (1000 * loop_used < loop_share_floor * trace_pc.size())
      fail($sformatf(
           "the loop part was used for %0d of %0d branches, below %0d per mille",
           loop_used,
           trace_pc.size(),
           loop_share_floor
           ));
    finish(figures);
  endtask

  // DISPATCH
  task automatic run_case(int unsigned cycles, int unsigned resets);
    case (test_name)
      "random": case_random(cycles, resets);
      "tr1": case_tr1();
      "tr2": case_tr2();
      "tr3": case_tr3();
      "tr4": case_tr4();
      "flip": case_flip();
      "meet_predict_push": case_meet_predict_push();
      "meet_restore_wins": case_meet_restore_wins();
      "meet_restore_accept": case_meet_restore_accept();
      "meet_restore_update": case_meet_restore_update();
      "meet_x0_predict": case_meet_x0_predict();
      "meet_write_read": case_meet_write_read();
      "meet_two_updates": case_meet_two_updates();
      "meet_update_aging": case_meet_update_aging();
      "meet_accept_u0": case_meet_accept_u0();
      "meet_p1_held": case_meet_p1_held();
      "allocation_none": case_allocation_none();
      "first_predict": case_first_predict();
      "error_update": case_error_update();
      "error_restore": case_error_restore();
      "error_accept": case_error_accept();
      "wrong_path": case_wrong_path(cycles);
      "trace": case_trace();
      default: begin
        $display("FAIL %s: no such test", test_name);
        $finish;
      end
    endcase
  endtask


  // MAIN
  initial begin
    int unsigned cycles = 20000;
    int unsigned resets = 0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    tage_model_new(IdCount, TaggedEntries, AgingPeriodLog2, int'($test$plusargs("verbose")));
    make_pool();
    gshare_reset();
    clear_requests();
    @(posedge clk);
    #1;
    reset_dut(3);
    run_case(cycles, resets);
  end

endmodule
