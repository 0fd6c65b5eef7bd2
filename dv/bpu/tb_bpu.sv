// Unit testbench of sav_bpu with FTQ and back-end models and a prediction reference model.
module tb_bpu;
  import sav_pkg::*;

  parameter int unsigned BtbEntries = 4096;
  parameter int unsigned FtqDepth = 16;
  parameter bit UseTage = 1'b0;
  parameter int unsigned TageTaggedEntries = 1024;

  localparam int unsigned Sets = BtbEntries / BtbWays;
  localparam int unsigned TageInitRows = 128;
  // The TAGE build has no gshare table to sweep.
  localparam int unsigned InitRows = UseTage ? TageInitRows : GshareRows;
  localparam int unsigned InitCycles = ((Sets > InitRows) ? Sets : InitRows) + 1;
  localparam int unsigned Latency = 3;  // push to back-end evaluation
  localparam int unsigned WatchdogCycles = 200000;

  // DUT
  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             redirect_valid = 1'b0;
  redirect_t        redirect = '0;
  logic             commit_valid = 1'b0;
  commit_t          commit = '0;
  logic             resteer_valid = 1'b0;
  resteer_t         resteer = '0;
  logic             push_valid;
  ftq_entry_t       push_entry;
  logic             ftq_ready = 1'b0;
  block_id_t        tail_id = '0;
  ftq_training_t    commit_entry = '0;
  ftq_repair_t      repair_entry = '0;
  logic             xlate_valid;
  xlate_req_t       xlate_req;
  logic             walk_valid;
  icache_walk_req_t walk_req;
  logic             walk_active;
  vaddr_t           walk_start;
  logic             init_done;
  sav_events_t      events;
  logic             xlate_ready = 1'b0;
  logic             xlate_resp_valid = 1'b0;
  xlate_resp_t      xlate_resp = '0;

  always #5 clk = !clk;

  sav_bpu #(
      .BtbEntries       (BtbEntries),
      .FtqDepth         (FtqDepth),
      .UseTage          (UseTage),
      .TageTaggedEntries(TageTaggedEntries)
  ) dut (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .be_bpu_redirect_valid_i     (redirect_valid),
      .be_bpu_redirect_i           (redirect),
      .be_bpu_commit_valid_i       (commit_valid),
      .be_bpu_commit_i             (commit),
      .fetch_bpu_resteer_valid_i   (resteer_valid),
      .fetch_bpu_resteer_i         (resteer),
      .bpu_ftq_push_valid_o        (push_valid),
      .bpu_ftq_push_entry_o        (push_entry),
      .ftq_bpu_ready_i             (ftq_ready),
      .ftq_bpu_tail_id_i           (tail_id),
      .ftq_bpu_commit_entry_i      (commit_entry),
      .ftq_bpu_repair_entry_i      (repair_entry),
      .bpu_xlate_req_valid_o       (xlate_valid),
      .bpu_xlate_req_o             (xlate_req),
      .xlate_bpu_req_ready_i       (xlate_ready),
      .xlate_bpu_resp_valid_i      (xlate_resp_valid),
      .xlate_bpu_resp_i            (xlate_resp),
      .bpu_icache_walk_valid_o     (walk_valid),
      .bpu_icache_walk_o           (walk_req),
      .icache_bpu_walk_ready_i     (1'b0),
      .icache_bpu_walk_resp_valid_i(1'b0),
      .icache_bpu_walk_resp_i      ('0),
      .bpu_pfe_walk_active_o       (walk_active),
      .bpu_pfe_walk_start_o        (walk_start),
      .bpu_top_init_done_o         (init_done),
      .bpu_csr_events_o            (events)
  );

  // P2 of sav_tage in the TAGE build, which B2 uses for a conditional
  logic        tage_result_valid;
  logic        tage_result_taken;
  int unsigned tage_direction_checks = 0;

  if (UseTage) begin : g_tage_result
    assign tage_result_valid = dut.g_tage.u_tage.tage_fe_result_valid_o;
    assign tage_result_taken = dut.g_tage.u_tage.tage_fe_result_taken_o;
  end else begin : g_gshare_result
    assign tage_result_valid = 1'b0;
    assign tage_result_taken = 1'b0;
  end

  bit          commits_redirected = 1'b0;
  int unsigned return_checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned seed;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // PROGRAM
  // Instructions are 4 bytes at 4-byte boundaries. A compressed branch is
  // followed by a 2-byte pad, so boundaries stay aligned.
  typedef enum int {
    COND_ALWAYS,
    COND_NEVER,
    COND_LOOP,
    COND_RANDOM
  } cond_kind_e;

  typedef struct {
    int unsigned size;
    bit          branch;
    br_type_e    branch_type;
    vaddr_t      target;
    vaddr_t      target2;
    cond_kind_e  kind;
    int unsigned trip;
    int unsigned count;
  } inst_t;

  inst_t program_map[vaddr_t];
  vaddr_t entry_point;
  vaddr_t function_start[$];
  vaddr_t function_end[$];

  task automatic add_branch(vaddr_t pc, br_type_e t, vaddr_t target, bit compressed,
                            cond_kind_e kind = COND_ALWAYS, int unsigned trip = 1,
                            vaddr_t target2 = '0);
    inst_t inst;
    inst.size = compressed ? 2 : 4;
    inst.branch = 1'b1;
    inst.branch_type = t;
    inst.target = target;
    inst.target2 = (target2 == '0) ? target : target2;
    inst.kind = kind;
    inst.trip = trip;
    inst.count = 0;
    program_map[pc] = inst;
    if (compressed) begin
      inst_t pad;
      pad = '{
          size: 2,
          branch: 0,
          branch_type: BR_NONE,
          target: '0,
          target2: '0,
          kind: COND_NEVER,
          trip: 0,
          count: 0
      };
      program_map[pc+2] = pad;
    end
  endtask

  function automatic inst_t inst_at(vaddr_t pc);
    inst_t plain;
    if (program_map.exists(pc)) return program_map[pc];
    plain = '{
        size: 4,
        branch: 0,
        branch_type: BR_NONE,
        target: '0,
        target2: '0,
        kind: COND_NEVER,
        trip: 0,
        count: 0
    };
    return plain;
  endfunction

  // A tight loop: one block ending in an always-taken conditional.
  task automatic program_tight_loop(vaddr_t base);
    program_map.delete();
    entry_point = base;
    add_branch(base + 12, BR_COND, base, 0, COND_ALWAYS);
  endtask

  // Straight code, then a jump back.
  task automatic program_sequential(vaddr_t base, int unsigned bytes);
    program_map.delete();
    entry_point = base;
    add_branch(base + bytes - 4, BR_JUMP, base, 0);
  endtask

  // Blocks ending in conditionals that are never taken.
  task automatic program_not_taken(vaddr_t base, int unsigned blocks);
    program_map.delete();
    entry_point = base;
    for (int unsigned i = 0; i < blocks; i++) begin
      add_branch(base + 16 * i + 12, BR_COND, base + 16 * i + 200 * 4, 0, COND_NEVER);
    end
    add_branch(base + 16 * blocks, BR_JUMP, base, 0);
  endtask

  // Functions with loops, skips, jumps, indirect jumps, calls and returns.
  // Calls only go to later functions, and function 0 loops forever.
  // Forward targets stay inside their function, so the path never falls
  // into the next function without a call.
  function automatic vaddr_t forward(vaddr_t pc, int unsigned slots_ahead, vaddr_t last);
    return (pc + vaddr_t'(4 * slots_ahead) > last) ? last : pc + vaddr_t'(4 * slots_ahead);
  endfunction

  task automatic program_random(int unsigned functions);
    vaddr_t base = 48'h0000_0001_8000;
    program_map.delete();
    function_start.delete();
    function_end.delete();
    for (int unsigned f = 0; f < functions; f++) begin
      int unsigned slots = $urandom_range(24, 90);
      function_start.push_back(base);
      function_end.push_back(base + 4 * slots);
      base += 4 * slots + 4 * $urandom_range(1, 40);
      if ($urandom_range(0, 3) == 0) base += 4096 * $urandom_range(1, 5);
    end
    entry_point = function_start[0];
    for (int unsigned f = 0; f < functions; f++) begin
      vaddr_t fs = function_start[f];
      vaddr_t last = function_end[f] - 4;
      int unsigned slots = int'(function_end[f] - fs) / 4;
      int unsigned s = 3;
      while (s < slots - 2) begin
        vaddr_t pc = fs + 4 * s;
        int unsigned pick = $urandom_range(0, 99);
        bit compressed = $urandom_range(0, 3) == 0;
        cond_kind_e kind = ($urandom_range(0, 1) != 0) ? COND_RANDOM : COND_NEVER;
        if (pick < 20 && s > 4) begin
          add_branch(pc, BR_COND, pc - 4 * $urandom_range(2, (s > 12) ? 10 : s - 1), compressed,
                     COND_LOOP, $urandom_range(2, 6));
        end else if (pick < 40) begin
          add_branch(pc, BR_COND, forward(pc, $urandom_range(1, 6), last), compressed, kind);
        end else if (pick < 48) begin
          add_branch(pc, BR_JUMP, forward(pc, $urandom_range(1, 5), last), compressed);
        end else if (pick < 52) begin
          add_branch(pc, BR_IND, forward(pc, $urandom_range(1, 3), last), 0, COND_ALWAYS, 1,
                     forward(pc, $urandom_range(4, 6), last));
        end else if (pick < 64 && f + 1 < functions) begin
          int unsigned callee = $urandom_range(f + 1, functions - 1);
          add_branch(pc, ($urandom_range(0, 4) == 0) ? BR_IND_CALL : BR_CALL,
                     function_start[callee], compressed);
        end
        s += $urandom_range(2, 7);
      end
      // Function 0 starts with an indirect jump and a call on every pass.
      if (f == 0) begin
        add_branch(last, BR_JUMP, fs, 0);
        add_branch(fs, BR_IND, fs + 4, 0, COND_ALWAYS, 1, fs + 8);
        if (functions > 1) add_branch(fs + 8, BR_CALL, function_start[1], 0);
      end else begin
        // Only function 0, which never returns, calls function 1, so function 1 can end in a
        // coroutine jalr whose push is left on the stack.
        add_branch(last, (f == 1) ? BR_RET_CALL : BR_RET, '0, $urandom_range(0, 1));
      end
    end
  endtask

  // BACK END: ARCHITECTURAL STATE
  vaddr_t arch_pc;
  vaddr_t call_stack[$];

  function automatic bit is_call(br_type_e t);
    return (t == BR_CALL) || (t == BR_IND_CALL) || (t == BR_RET_CALL);
  endfunction

  function automatic bit is_return(br_type_e t);
    return (t == BR_RET) || (t == BR_RET_CALL);
  endfunction

  // Executes one instruction and returns whether it is taken.
  task automatic execute(vaddr_t pc, output bit taken, output vaddr_t next);
    inst_t inst = inst_at(pc);
    taken = 1'b0;
    next  = pc + vaddr_t'(inst.size);
    if (!inst.branch) return;
    case (inst.branch_type)
      BR_COND: begin
        case (inst.kind)
          COND_ALWAYS: taken = 1'b1;
          COND_NEVER: taken = 1'b0;
          COND_LOOP: begin
            program_map[pc].count++;
            taken = (program_map[pc].count % inst.trip) != 0;
          end
          default: taken = $urandom_range(0, 3) != 0;
        endcase
        if (taken) next = inst.target;
      end
      BR_RET, BR_RET_CALL: begin
        taken = 1'b1;
        next  = call_stack.pop_back();
      end
      BR_IND, BR_IND_CALL: begin
        taken = 1'b1;
        next  = ($urandom_range(0, 4) == 0) ? inst.target2 : inst.target;
      end
      default: begin
        taken = 1'b1;
        next  = inst.target;
      end
    endcase
    if (is_call(inst.branch_type)) call_stack.push_back(pc + vaddr_t'(inst.size));
  endtask

  // FTQ MODEL
  ftq_entry_t        ftq                   [32];
  int unsigned       ftq_age               [32];
  logic        [6:0] head_ptr = '0;
  logic        [6:0] tail_ptr = '0;
  bit                head_evaluated = 1'b0;
  bit                throttle = 1'b0;
  int unsigned       throttle_percent = 0;

  // The fields the FTQ returns on its repair and commit ports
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

  function automatic int unsigned ftq_count();
    return int'((tail_ptr - head_ptr) & 7'(2 * FtqDepth - 1));
  endfunction

  function automatic int unsigned slot(logic [6:0] ptr);
    return int'(ptr) % FtqDepth;
  endfunction

  function automatic block_id_t block_id(logic [6:0] ptr);
    return block_id_t'(int'(ptr) % (2 * FtqDepth));
  endfunction

  function automatic logic [6:0] ptr_add(logic [6:0] ptr, int unsigned n);
    return 7'((int'(ptr) + n) % (2 * FtqDepth));
  endfunction

  // BACK END: COMMITS AND REDIRECTS
  commit_t     commit_queue            [$];
  bit          redirect_pending = 1'b0;
  int unsigned redirect_countdown;
  redirect_t   redirect_next;
  commit_t     redirect_commits        [$];
  int unsigned redirect_delay = 12;
  int unsigned redirects = 0;
  int unsigned blocks_committed = 0;
  int unsigned cond_commits = 0;

  // Runs the head block on the architectural path. A block that ends where
  // predicted, with the predicted next PC, commits; any other gets a kept
  // redirect at its first deviation.
  task automatic evaluate_head();
    ftq_entry_t e = ftq[slot(head_ptr)];
    vaddr_t     block_end = e.start + vaddr_t'(2 * e.length);
    vaddr_t     pc = e.start;
    commit_t    updates                                      [$];
    commit_t    u;
    bit         taken;
    vaddr_t     next;
    inst_t      inst;
    bit         wrong = 1'b0;
    if (e.start != arch_pc) fail($sformatf("block %h is not on the path at %h", e.start, arch_pc));
    forever begin
      inst = inst_at(pc);
      if (pc + vaddr_t'(inst.size) > block_end) begin
        fail($sformatf("block %h ends inside the instruction at %h", e.start, pc));
        break;
      end
      execute(pc, taken, next);
      if (inst.branch) begin
        u = '0;
        u.block_id = block_id(head_ptr);
        u.branch_valid = 1'b1;
        u.branch_pc = pc;
        u.branch_type = inst.branch_type;
        u.branch_compressed = inst.size == 2;
        u.taken = taken;
        u.target = is_return(inst.branch_type) ?
            next : (inst.branch_type == BR_COND) ? inst.target : next;
        updates.push_back(u);
        if (inst.branch_type == BR_COND) cond_commits++;
      end
      if (taken || (next == block_end)) begin
        wrong = (next != e.next_pc) || (taken != e.taken) ||
            (!taken && (next != block_end)) || (taken && (next != e.next_pc));
        if (taken && (pc + vaddr_t'(inst.size) != block_end)) wrong = 1'b1;
        break;
      end
      pc = next;
    end
    arch_pc = next;
    if (updates.size() == 0 || !updates[$].branch_valid ||
        (updates[$].branch_pc + (updates[$].branch_compressed ? 2 : 4) != pc + inst.size)) begin
      u = '0;
      u.block_id = block_id(head_ptr);
      updates.push_back(u);
    end
    updates[$].last = 1'b1;
    if (wrong) begin
      redirect_next = '0;
      redirect_next.cause = CAUSE_MISPREDICT;
      redirect_next.target = next;
      redirect_next.block_id = block_id(head_ptr);
      redirect_next.keep = 1'b1;
      redirect_next.branch_pc = pc;
      redirect_next.branch_type = inst.branch ? inst.branch_type : BR_NONE;
      redirect_next.branch_compressed = inst.size == 2;
      redirect_next.taken = taken;
      redirect_pending = 1'b1;
      redirect_countdown = redirect_delay;
      redirect_commits = updates;
    end else begin
      commit_queue = updates;
      commits_redirected = 1'b0;
    end
  endtask

  // REFERENCE MODEL OF PREDICTION STATE
  // History gets one bit per conditional, RAS checkpoints hold the top index
  // and top value, and a restart replays the named block's actual branch.
  bit                              expect_valid = 1'b0;
  vaddr_t                          expect_start;
  bit                              expect_miss = 1'b0;
  logic        [   GhistWidth-1:0] model_ghist = '0;
  vaddr_t                          model_ras                  [RasDepth];
  logic        [RasIndexWidth-1:0] model_top = '0;
  int unsigned                     pushes = 0;
  int unsigned                     taken_pushes = 0;
  int unsigned                     hit_pushes = 0;
  bit                              any_push = 1'b0;
  bit                              miss_after_redirect = 1'b0;
  bit                              miss_armed = 1'b0;
  int unsigned                     invalidate_checks = 0;

  // gshare rows as the training rule writes them: the row saved in the FTQ
  // entry, or the last row written when it is the same row, with one
  // counter moved. A prediction may read any version written in the last
  // few cycles, because the write lands a cycle or two after the commit.
  typedef struct {
    int unsigned               cycle;
    logic [GshareRowWidth-1:0] data;
  } row_version_t;

  row_version_t gshare_versions[GshareRows][$];
  logic [GshareRowWidth-1:0] last_row_data;
  int unsigned last_row = GshareRows;
  bit branch_seen = 1'b0;

  task automatic gshare_reset();
    row_version_t v;
    v.cycle = 0;
    v.data  = {GshareRowCounters{2'b01}};
    foreach (gshare_versions[r]) begin
      gshare_versions[r].delete();
      gshare_versions[r].push_back(v);
    end
    last_row = GshareRows;
    branch_seen = 1'b0;
  endtask

  // Indirect targets: once the last two commits of a jump agree and have
  // had time to train, the BTB must predict that target.
  // Keyed by block start and branch PC, because every block start has its
  // own entry.
  typedef logic [2*VaddrWidth-1:0] indirect_key_t;

  vaddr_t      indirect_target             [indirect_key_t];
  bit          indirect_stable             [indirect_key_t];
  int unsigned indirect_cycle              [indirect_key_t];
  int unsigned last_drop_cycle = 0;
  int unsigned indirect_checks = 0;

  // The entry is written only when the terminating branch differs from the
  // prediction kept in the FTQ, or its block was redirected, so the model
  // follows those writes rather than every commit.
  bit          indirect_branch_seen = 1'b0;

  task automatic indirect_train(commit_t c, ftq_entry_t e, bit redirected);
    indirect_key_t key = {e.start, c.branch_pc};
    bit terminating = c.branch_valid && !indirect_branch_seen;
    indirect_branch_seen = !c.last && (indirect_branch_seen || c.branch_valid);
    if (!terminating || (c.branch_type != BR_IND && c.branch_type != BR_IND_CALL)) return;
    if (redirected || !e.btb_hit || !e.taken || e.next_pc != c.target) begin
      indirect_target[key] = c.target;
      indirect_cycle[key]  = cycle;
      indirect_stable[key] = 1'b1;
    end
  endtask

  function automatic bit indirect_trained(indirect_key_t key);
    return indirect_stable.exists(key) && (indirect_cycle[key] + 30 < cycle) &&
        (last_drop_cycle + 30 < cycle);
  endfunction

  task automatic gshare_train(commit_t c, ftq_entry_t e);
    logic [13:0] index;
    int unsigned row;
    int unsigned column;
    logic [GshareRowWidth-1:0] data;
    logic [1:0] counter;
    row_version_t v;
    bit terminating = c.branch_valid && !branch_seen;
    branch_seen = !c.last && (branch_seen || c.branch_valid);
    if (!terminating || c.branch_type != BR_COND) return;
    index = e.start[14:1] ^ e.ghist;
    row = int'(index[13:5]);
    column = int'(index[4:0]);
    data = (row == last_row) ? last_row_data : e.gshare_row;
    counter = data[2*column+:2];
    if (c.taken && counter != 2'b11) counter++;
    if (!c.taken && counter != 2'b00) counter--;
    data[2*column+:2] = counter;
    last_row = row;
    last_row_data = data;
    v.cycle = cycle;
    v.data = data;
    gshare_versions[row].push_back(v);
    while (gshare_versions[row].size() > 1 && gshare_versions[row][1].cycle + 40 < cycle)
      void'(gshare_versions[row].pop_front());
  endtask

  function automatic bit gshare_row_known(vaddr_t start, logic [GhistWidth-1:0] ghist,
                                          logic [GshareRowWidth-1:0] data);
    logic [13:0] index = start[14:1] ^ ghist;
    int unsigned row = int'(index[13:5]);
    foreach (gshare_versions[row][i]) begin
      if (gshare_versions[row][i].data == data &&
          (i + 1 == gshare_versions[row].size() ||
           gshare_versions[row][i+1].cycle + 40 >= cycle))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic model_reset();
    gshare_reset();
    foreach (model_ras[i]) model_ras[i] = '0;
    model_top = '0;
    model_ghist = '0;
    expect_valid = 1'b0;
    expect_miss = 1'b0;
    any_push = 1'b0;
  endtask

  task automatic model_restore(ftq_entry_t e);
    if (!any_push) begin
      model_ghist = '0;
      return;
    end
    model_ghist = e.ghist;
    model_top = e.ras.top;
    model_ras[model_top] = e.ras.value;
  endtask

  // BTB keys use the hashes of the BTB specification. A start that shares
  // its key with another trained start may get that start's entry.
  typedef logic [sav_bpu_pkg::BtbMaxSetWidth+sav_bpu_pkg::BtbTagWidth-1:0] btb_key_t;

  vaddr_t      trained_start  [btb_key_t][$];
  int unsigned alias_hits = 0;

  function automatic btb_key_t key_of(vaddr_t start);
    return {sav_bpu_pkg::btb_index(start, $clog2(Sets)), sav_bpu_pkg::btb_tag(start, $clog2(Sets))};
  endfunction

  task automatic note_trained(vaddr_t start);
    btb_key_t key = key_of(start);
    foreach (trained_start[key][i]) if (trained_start[key][i] == start) return;
    trained_start[key].push_back(start);
  endtask

  function automatic bit aliased(vaddr_t start);
    btb_key_t key = key_of(start);
    if (!trained_start.exists(key)) return 1'b0;
    foreach (trained_start[key][i]) if (trained_start[key][i] != start) return 1'b1;
    return 1'b0;
  endfunction

  // A hit must end at a branch of its type with the program's target, the
  // trained indirect target or the RAS top, unless its key is shared.
  task automatic check_hit(ftq_entry_t e, vaddr_t block_end);
    inst_t         inst;
    vaddr_t        branch_pc;
    indirect_key_t key;
    bit            wrong = 1'b0;
    string         what;
    branch_pc = (program_map.exists(block_end - 2) && inst_at(block_end - 2).size == 2) ?
        block_end - 2 : block_end - 4;
    inst = inst_at(branch_pc);
    key = {e.start, branch_pc};
    if (!inst.branch || inst.branch_type != e.branch_type) begin
      wrong = 1'b1;
      what  = $sformatf("ends at %h, not a %s", block_end, e.branch_type.name());
    end else if (!e.taken) begin
      wrong = e.branch_type != BR_COND || e.next_pc != block_end;
      what  = $sformatf("not-taken %s next %h", e.branch_type.name(), e.next_pc);
    end else if (is_return(e.branch_type)) begin
      return_checks++;
      wrong = e.next_pc != model_ras[model_top];
      what  = $sformatf("return predicted %h, RAS top %h", e.next_pc, model_ras[model_top]);
    end else if ((e.branch_type == BR_IND || e.branch_type == BR_IND_CALL) && indirect_trained(
            key
        )) begin
      indirect_checks++;
      wrong = e.next_pc != indirect_target[key];
      what  = $sformatf("indirect predicted %h, trained %h", e.next_pc, indirect_target[key]);
    end else begin
      wrong = e.next_pc != inst.target && e.next_pc != inst.target2;
      what  = $sformatf("predicted target %h, program %h", e.next_pc, inst.target);
    end
    if (wrong && aliased(e.start)) alias_hits++;
    else if (wrong) fail($sformatf("hit block %h: %s", e.start, what));
    if (e.branch_type == BR_COND && UseTage) begin
      tage_direction_checks++;
      if (!tage_result_valid || e.taken != tage_result_taken)
        fail($sformatf("direction at %h disagrees with the sav_tage result", e.start));
    end else if (e.branch_type == BR_COND) begin
      logic [13:0] index = e.start[14:1] ^ e.ghist;
      if (e.taken != e.gshare_row[2*index[4:0]+1])
        fail($sformatf("direction at %h disagrees with its counter", e.start));
    end
  endtask

  task automatic check_push(ftq_entry_t e);
    vaddr_t block_end = e.start + vaddr_t'(2 * e.length);
    pushes++;
    any_push = 1'b1;
    if (e.taken) taken_pushes++;
    if (!expect_valid) fail("push with no expected start");
    else if (e.start != expect_start)
      fail($sformatf("push start %h, expected %h", e.start, expect_start));
    if (expect_miss && !e.btb_miss) fail($sformatf("ignored hit at %h was used", e.start));
    if (miss_armed) begin
      invalidate_checks++;
      if (!e.btb_miss) fail($sformatf("resteered entry %h still hits", e.start));
      miss_armed = 1'b0;
      miss_after_redirect = 1'b0;
    end
    expect_miss = 1'b0;
    // the TAGE build keeps no gshare history or row in the FTQ
    if (!UseTage && e.ghist != model_ghist)
      fail($sformatf("push %h history %h, expected %h", e.start, e.ghist, model_ghist));
    if (e.ras.top != model_top || e.ras.value != model_ras[model_top])
      fail($sformatf(
           "push %h RAS checkpoint %0d/%h, expected %0d/%h",
           e.start,
           e.ras.top,
           e.ras.value,
           model_top,
           model_ras[model_top]
           ));
    if (!UseTage && !gshare_row_known(e.start, e.ghist, e.gshare_row))
      fail($sformatf("push %h gshare row %h was never written", e.start, e.gshare_row));
    if (e.btb_miss) begin
      if (e.length != block_length_t'(32 - e.start[5:1]) || e.taken || e.next_pc != block_end ||
          e.branch_type != BR_NONE)
        fail($sformatf("miss block %h length %0d next %h", e.start, e.length, e.next_pc));
    end else begin
      hit_pushes++;
      check_hit(e, block_end);
    end
    if (e.branch_type == BR_COND) model_ghist = {model_ghist[GhistWidth-2:0], e.taken};
    if (e.btb_hit || !e.btb_miss) begin
      if (is_return(e.branch_type)) model_top--;
      if (is_call(e.branch_type)) begin
        model_top++;
        model_ras[model_top] = block_end;
      end
    end
    expect_start = e.next_pc;
  endtask

  // CYCLE
  bit          run_back_end = 1'b1;
  bit          resteer_request = 1'b0;
  bit          resteer_keep;
  int unsigned resteers = 0;
  int unsigned full_cycles = 0;
  int unsigned straddle_resteers = 0;
  int unsigned window_cycles = 0;
  int unsigned window_pushes = 0;
  int unsigned window_taken = 0;
  int unsigned window_redirects = 0;
  bit          window_open = 1'b0;

  task automatic apply_redirect_to_models();
    ftq_entry_t r = ftq[slot(head_ptr)];
    model_restore(r);
    if (redirect.branch_type == BR_COND)
      model_ghist = {model_ghist[GhistWidth-2:0], redirect.taken};
    if (is_return(redirect.branch_type)) model_top--;
    if (is_call(redirect.branch_type)) begin
      model_top++;
      model_ras[model_top] = redirect.branch_pc + (redirect.branch_compressed ? 2 : 4);
    end
    expect_valid = 1'b1;
    expect_start = redirect.target;
    expect_miss = 1'b0;
    miss_armed = miss_after_redirect;
    ftq[slot(head_ptr)].next_pc = redirect.target;
    ftq[slot(head_ptr)].taken = redirect.taken;
    tail_ptr = ptr_add(head_ptr, 1);
  endtask

  // Picks a block after the head that hit, and resteers it as fetch would.
  // Sends a fetch resteer for block p, applies it to the FTQ model and
  // sets what the next push must look like.
  task automatic issue_resteer(logic [6:0] p, bit keep, vaddr_t pc);
    ftq_entry_t e = ftq[slot(p)];
    resteer_valid = 1'b1;
    resteer.block_id = block_id(p);
    resteer.keep = keep;
    resteer.pc = pc;
    repair_entry = repair_view(e);
    model_restore(e);
    expect_valid = 1'b1;
    expect_start = pc;
    if (keep) begin
      ftq[slot(p)].length = block_length_t'((pc - e.start) / 2);
      ftq[slot(p)].next_pc = pc;
      ftq[slot(p)].taken = 1'b0;
      ftq[slot(p)].branch_type = BR_NONE;
      tail_ptr = ptr_add(p, 1);
    end else begin
      tail_ptr = p;
      expect_miss = e.btb_hit;
    end
    resteers++;
  endtask

  // Picks a block that hit and resteers it, cut after its first
  // instruction or dropped.
  task automatic try_resteer();
    int unsigned count = ftq_count();
    for (int unsigned i = 0; i < count; i++) begin
      logic [6:0] p = ptr_add(head_ptr, i);
      ftq_entry_t e = ftq[slot(p)];
      if (e.btb_hit && e.length > 4) begin
        issue_resteer(p, resteer_keep, resteer_keep ? e.start + vaddr_t'(inst_at(e.start
                      ).size) : e.start);
        resteer_request = 1'b0;
        return;
      end
    end
  endtask

  // Fetch cuts a block whose predicted end falls inside an instruction, as
  // a shared BTB key can cause. Returns the cut instruction, or zero.
  function automatic vaddr_t straddle(ftq_entry_t e);
    vaddr_t block_end = e.start + vaddr_t'(2 * e.length);
    vaddr_t pc = e.start;
    while (pc < block_end) begin
      if (pc + vaddr_t'(inst_at(pc).size) > block_end) return pc;
      pc += vaddr_t'(inst_at(pc).size);
    end
    return '0;
  endfunction

  // Answers come in request order after 1 to 3 cycles, and those asked
  // before a redirect or resteer are dropped, as the top arbiter does.
  int unsigned xlate_due          [$];
  int unsigned walks = 0;
  bit          xlate_fixed = 1'b0;

  task automatic xlate_model();
    xlate_ready = xlate_fixed || ($urandom_range(0, 3) != 0);
    xlate_resp_valid = 1'b0;
    xlate_resp = '0;
    if (xlate_due.size() > 0 && xlate_due[0] <= cycle) begin
      void'(xlate_due.pop_front());
      xlate_resp_valid  = 1'b1;
      xlate_resp.result = XLATE_PAGE_FAULT;
    end
    if (xlate_valid && xlate_ready)
      xlate_due.push_back(cycle + (xlate_fixed ? 1 : $urandom_range(1, 3)));
    if (redirect_valid || resteer_valid) xlate_due.delete();
  endtask

  task automatic step();
    logic [6:0] tail_before;
    @(negedge clk);
    cycle++;
    tail_before = tail_ptr;
    redirect_valid = 1'b0;
    commit_valid = 1'b0;
    resteer_valid = 1'b0;
    for (int unsigned i = 0; i < 32; i++) ftq_age[i]++;
    // back end
    if (run_back_end && init_done) begin
      if (redirect_pending) begin
        if (redirect_countdown == 0) begin
          redirect_valid = 1'b1;
          redirect = redirect_next;
          repair_entry = repair_view(ftq[slot(head_ptr)]);
          apply_redirect_to_models();
          redirect_pending = 1'b0;
          commit_queue = redirect_commits;
          commits_redirected = 1'b1;
          redirects++;
          if (window_open) window_redirects++;
          if (window_open)
            $display(
                "redirect cycle %0d pc %h type %s taken %0d target %h",
                cycle,
                redirect_next.branch_pc,
                redirect_next.branch_type.name(),
                redirect_next.taken,
                redirect_next.target
            );
          // a resteer in the same cycle loses
          if ($urandom_range(0, 3) == 0) begin
            resteer_valid = 1'b1;
            resteer = '0;
            resteer.block_id = block_id(head_ptr);
            resteer.pc = redirect_next.target + 64;
          end
        end else begin
          redirect_countdown--;
        end
      end else begin
        if (commit_queue.size() == 0 && ftq_count() > 0 && !head_evaluated && ftq_age[slot(
                head_ptr
            )] >= Latency) begin
          vaddr_t cut = straddle(ftq[slot(head_ptr)]);
          if (cut != '0) begin
            issue_resteer(head_ptr, cut != ftq[slot(head_ptr)].start, cut);
            straddle_resteers++;
          end else begin
            evaluate_head();
            head_evaluated = 1'b1;
          end
        end
        if (commit_queue.size() > 0) begin
          commit_valid = 1'b1;
          commit = commit_queue.pop_front();
          commit_entry = training_view(ftq[slot(head_ptr)]);
          gshare_train(commit, ftq[slot(head_ptr)]);
          indirect_train(commit, ftq[slot(head_ptr)], commits_redirected);
          if (commit.branch_valid) note_trained(ftq[slot(head_ptr)].start);
          if (commit.last) begin
            head_ptr = ptr_add(head_ptr, 1);
            head_evaluated = 1'b0;
            blocks_committed++;
          end
        end else if (resteer_request && !redirect_pending && !head_evaluated) begin
          try_resteer();
        end
      end
    end
    // translation: every walk faults on its first page, so misses are
    // pushed as blocks to the end of their line and nothing is installed
    xlate_model();
    // FTQ ready
    throttle  = $urandom_range(0, 99) < throttle_percent;
    ftq_ready = (ftq_count() < FtqDepth) && !throttle;
    // The FTQ moves its tail at the edge that ends a redirect or resteer cycle.
    tail_id   = block_id(tail_before);
    #1;
    if (push_valid) begin
      if (ftq_count() >= FtqDepth) fail("push into a full FTQ");
      check_push(push_entry);
      ftq[slot(tail_ptr)] = push_entry;
      ftq_age[slot(tail_ptr)] = 0;
      tail_ptr = ptr_add(tail_ptr, 1);
    end
    if (events.train_drop) last_drop_cycle = cycle;
    // events and the idle walk ports
    if (events.btb_lookup !== push_valid || events.btb_miss !== (push_valid && push_entry.btb_miss))
      fail("lookup or miss event does not match the push");
    if (events.fifo_hit || events.install) fail("FIFO hit or install after faulting walks");
    if (events.walk) walks++;
    if (walk_valid) fail("line probe after a faulting translation");
    if (push_valid && walk_active && !push_entry.btb_miss) fail("hit pushed during a walk");
    if (!ftq_ready) full_cycles++;
    if (window_open) begin
      window_cycles++;
      if (push_valid) window_pushes++;
      if (push_valid && window_pushes < 12 && $test$plusargs("trace"))
        $display(
            "push %0d %h len %0d miss %0d hit %0d taken %0d",
            cycle,
            push_entry.start,
            push_entry.length,
            push_entry.btb_miss,
            push_entry.btb_hit,
            push_entry.taken
        );
      if (push_valid && push_entry.taken) window_taken++;
    end
  endtask

  // Reset, sweep, and the boot redirect in the first cycle after init-done.
  task automatic boot();
    int unsigned count = 0;
    rst_n = 1'b0;
    redirect_valid = 1'b0;
    commit_valid = 1'b0;
    resteer_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    trained_start.delete();
    indirect_target.delete();
    indirect_cycle.delete();
    indirect_stable.delete();
    indirect_branch_seen = 1'b0;
    head_ptr = '0;
    tail_ptr = '0;
    tail_id = '0;
    head_evaluated = 1'b0;
    commit_queue.delete();
    redirect_pending = 1'b0;
    call_stack.delete();
    while (!init_done) begin
      @(posedge clk);
      #1;
      count++;
      if (push_valid) fail("push before init-done");
      if (count > InitCycles + 5) break;
    end
    if (count != InitCycles)
      fail($sformatf("init-done after %0d cycles, expected %0d", count, InitCycles));
    @(negedge clk);
    cycle++;
    redirect_valid = 1'b1;
    redirect = '0;
    redirect.cause = CAUSE_EXCEPTION;
    redirect.target = entry_point;
    redirect.block_id = '0;
    redirect.keep = 1'b0;
    repair_entry = repair_view(ftq[0]);
    arch_pc = entry_point;
    expect_valid = 1'b1;
    expect_start = entry_point;
    ftq_ready = 1'b1;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Blocks per cycle over a window in which every prediction is right.
  task automatic measure(string name, int unsigned warmup, int unsigned cycles,
                         real expected_cycles_per_block);
    real rate;
    run(warmup);
    window_cycles = 0;
    window_pushes = 0;
    window_taken = 0;
    window_redirects = 0;
    window_open = 1'b1;
    run(cycles);
    window_open = 1'b0;
    rate = real'(window_cycles) / real'(window_pushes);
    $display("%s: %0d blocks in %0d cycles (%0.3f cycles per block), %0d taken, %0d redirects",
             name, window_pushes, window_cycles, rate, window_taken, window_redirects);
    if (window_redirects != 0)
      fail($sformatf("%s: %0d redirects in the window", name, window_redirects));
    if (rate > expected_cycles_per_block + 0.02)
      fail($sformatf(
           "%s: %0.3f cycles per block, expected %0.2f", name, rate, expected_cycles_per_block));
  endtask

  initial begin
    // The stimulus seed is the simulator seed.
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        while (cycle < WatchdogCycles) begin
          @(posedge clk);
        end
        $display("FAIL tb_bpu BtbEntries=%0d: watchdog", BtbEntries);
        $finish;
      end
    join_none

    // tight taken loop: one block every second cycle while training runs
    program_tight_loop(48'h0000_0040_1000);
    boot();
    measure("tight loop", 600, 400, 2.0);

    // a dropped resteer invalidates the entry: the loop block misses after
    // the redirect that follows, before training puts it back
    resteer_keep = 1'b0;
    resteer_request = 1'b1;
    while (resteer_request) step();
    miss_after_redirect = 1'b1;
    run(200);
    if (invalidate_checks != 1) fail("no lookup after the resteer invalidation");

    // sequential misses: every miss walks, and a translation answered in
    // the next cycle with a fault gives one block every 5 cycles (start,
    // request, answer, result and push, then B1 and B2 of the next block)
    program_sequential(48'h0000_0040_2000, 4096);
    boot();
    xlate_fixed = 1'b1;
    measure("sequential", 800, 600, 5.0 + 4.0 / 64.0);
    xlate_fixed = 1'b0;

    // fall-through hits ending in not-taken conditionals: the block that
    // starts after the last branch of each line holds no branch, so training
    // never writes it, and with faulting walks it misses on every pass
    // (four hits and one faulting walk per line, 9 cycles per 5 blocks)
    program_not_taken(48'h0000_0040_3004, 60);
    boot();
    xlate_fixed = 1'b1;
    measure("not-taken hits", 3000, 600, 1.8 + 1.0 / 60.0);
    xlate_fixed = 1'b0;

    // random program, FTQ backpressure, resteers, reset in mid-traffic
    program_random(10);
    boot();
    throttle_percent = 20;
    for (int unsigned i = 0; i < 40; i++) begin
      run(200);
      resteer_request = 1'b1;
      resteer_keep = i % 2;
    end
    throttle_percent = 0;
    run(137);
    program_random(12);
    boot();
    throttle_percent = 50;
    run(6000);
    throttle_percent = 0;
    redirect_delay   = 1;
    run(4000);

    $display("indirect target checks: %0d, return checks: %0d, FTQ not ready: %0d cycles",
             indirect_checks, return_checks, full_cycles);
    $display("shared-key hits: %0d, straddle resteers: %0d", alias_hits, straddle_resteers);
    if (UseTage) $display("sav_tage direction checks: %0d", tage_direction_checks);
    if (errors == 0 && blocks_committed > 1000 && hit_pushes > 1000 && resteers > 10 &&
        indirect_checks > 20 && return_checks > 50 && (!UseTage || tage_direction_checks > 100)) begin
      $display(
          "PASS tb_bpu BtbEntries=%0d seed=%0d: %0d pushes, %0d hits, %0d taken, %0d blocks committed, %0d redirects, %0d resteers",
          BtbEntries, seed, pushes, hit_pushes, taken_pushes, blocks_committed, redirects,
          resteers);
    end else begin
      $display(
          "FAIL tb_bpu BtbEntries=%0d seed=%0d: %0d errors, %0d pushes, %0d hits, %0d blocks committed, %0d resteers",
          BtbEntries, seed, errors, pushes, hit_pushes, blocks_committed, resteers);
    end
    $finish;
  end

endmodule
