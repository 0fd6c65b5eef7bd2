// Checks sav_tage's prediction-time history against the committed conditional outcomes.
module sav_tb_tage_history
  import sav_pkg::*;
#(
    parameter  int unsigned IdCount = 32,
    localparam int unsigned IdWidth = $clog2(IdCount)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    // sav_tage ports
    input logic                     predict_valid_i,
    input logic       [IdWidth-1:0] predict_id_i,
    input logic                     predict_ready_i,
    input logic                     result_valid_i,
    input logic       [IdWidth-1:0] result_id_i,
    input logic                     accept_i,
    input logic                     push_valid_i,
    input logic                     push_taken_i,
    input logic                     flip_i,
    input logic                     restore_valid_i,
    input logic       [IdWidth-1:0] restore_id_i,
    input logic                     restore_keep_i,
    input logic                     restore_push_i,
    input logic                     restore_taken_i,
    input logic                     update_valid_i,
    input logic       [IdWidth-1:0] update_id_i,
    // FTQ pushes, for block starts and predicted branch types
    input logic                     ftq_push_valid_i,
    input logic                     ftq_ready_i,
    input ftq_entry_t               ftq_push_entry_i,
    input block_id_t                ftq_tail_id_i,
    // commit port of sav_top
    input logic                     commit_valid_i,
    input commit_t                  commit_i
);

  localparam int unsigned CompareBits = 300;
  localparam int unsigned Slack = IdCount + 8;
  localparam int unsigned HistoryBits = CompareBits + Slack;
  localparam int unsigned CountWidth = 8;

  typedef logic [HistoryBits-1:0] history_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [IdWidth-1:0] id_t;

  // RECONSTRUCTED PREDICTOR STATE
  history_t history;
  count_t   count;
  history_t predict_history[IdCount];  // latest taken predict of each ID
  count_t   predict_count  [IdCount];
  bit       predicted      [IdCount];
  history_t accept_history [IdCount];
  count_t   accept_count   [IdCount];
  bit       accepted       [IdCount];
  bit       live           [IdCount];
  bit       restored       [IdCount];  // named by a restore since its accept
  id_t      oldest;

  // FTQ ENTRIES BY SLOT
  vaddr_t   entry_start    [IdCount];
  bit       entry_cond     [IdCount];  // predicted to end in a conditional
  bit       entry_taken    [IdCount];
  vaddr_t   entry_end      [IdCount];
  bit       entry_valid    [IdCount];

  // COMMITTED PATH
  // Only a not-taken conditional can sit inside a block, so the block's bit belongs to its
  // last committed conditional, and earlier ones are hidden from the predictor.
  typedef struct {
    bit          valid;
    block_id_t   block;
    count_t      count;
    int unsigned conds;
    int unsigned taken_conds;
    bit          first_taken;
    bit          last_taken;
    bit          ends_in_cond;  // no other control transfer after the last conditional
    bit          known_cond;    // predicted to end at one of its conditionals
    bit          alias_cond;    // a BTB conditional predicted not taken, never restored
  } block_t;

  logic        [CompareBits-1:0] committed;
  int unsigned                   committed_bits;
  block_t                        current;
  block_t                        pending;

  int unsigned                   blocks_compared = 0;
  int unsigned                   bits_appended = 0;
  int unsigned                   hidden_not_taken = 0;
  int unsigned                   first_not_last = 0;
  int unsigned                   alias_not_taken = 0;
  bit                            active = 1'b0;

  function automatic int unsigned distance(id_t id, id_t from);
    return (int'(id) + IdCount - int'(from)) % IdCount;
  endfunction

  function automatic id_t id_of(block_id_t block);
    return id_t'(int'(block) % IdCount);
  endfunction

  function automatic string block_text(block_id_t block);
    id_t id = id_of(block);
    if (entry_valid[id]) return $sformatf("block %0d (start %h)", block, entry_start[id]);
    return $sformatf("block %0d (start unknown)", block);
  endfunction

  task automatic fail(string message);
    $display("FAIL tage history: %s", message);
    $fatal(1, "tage history");
  endtask

  task automatic reset_state();
    history = '0;
    count   = '0;
    oldest  = '0;
    foreach (live[i]) begin
      predicted[i] = 1'b0;
      accepted[i] = 1'b0;
      live[i] = 1'b0;
      restored[i] = 1'b0;
      entry_valid[i] = 1'b0;
    end
    committed = '0;
    committed_bits = 0;
    current = '{default: 0};
    pending = '{default: 0};
  endtask

  // HISTORY PORTS
  // A restore takes the place of the predict, push and flip of its cycle, and the accept of
  // its cycle is taken before it.
  task automatic track_predictor();
    bit  accept_taken;
    id_t first_live;
    bit  any_live;

    // oldest live ID before this cycle's accept and restore
    any_live   = 1'b0;
    first_live = oldest;
    for (int unsigned step = 0; step < IdCount; step++) begin
      id_t id = id_t'((int'(oldest) + step) % IdCount);
      if (live[id] && !any_live) begin
        any_live   = 1'b1;
        first_live = id;
      end
    end

    accept_taken = accept_i && result_valid_i;
    if (accept_i && !result_valid_i) fail("accept with no result in P2");
    if (accept_taken && live[result_id_i]) fail($sformatf("accept of live ID %0d", result_id_i));
    if (accept_taken && update_valid_i && update_id_i == result_id_i)
      fail($sformatf("accept of ID %0d in its update cycle", result_id_i));
    if (accept_taken && !predicted[result_id_i])
      fail($sformatf("accept of ID %0d, which was never predicted", result_id_i));
    if (accept_taken) begin
      accept_history[result_id_i] = predict_history[result_id_i];
      accept_count[result_id_i] = predict_count[result_id_i];
      accepted[result_id_i] = 1'b1;
      live[result_id_i] = 1'b1;
      restored[result_id_i] = 1'b0;
    end

    if (restore_valid_i) begin
      int unsigned back;
      if (!live[restore_id_i])
        fail($sformatf("restore of ID %0d, which is not live", restore_id_i));
      back = int'(count_t'(count - accept_count[restore_id_i]));
      if (back > Slack)
        fail($sformatf(
             "restore of ID %0d shifts back %0d bits, more than %0d", restore_id_i, back, Slack));
      history = history >> back;
      count   = accept_count[restore_id_i];
      foreach (live[i]) begin
        if (distance(id_t'(i), oldest) > distance(restore_id_i, oldest)) live[i] = 1'b0;
      end
      if (restore_keep_i) restored[restore_id_i] = 1'b1;
      else live[restore_id_i] = 1'b0;
      if (restore_push_i) begin
        history = {history[HistoryBits-2:0], restore_taken_i};
        count++;
      end
    end else begin
      if (flip_i) history[0] = !history[0];
      if (push_valid_i) begin
        history = {history[HistoryBits-2:0], push_taken_i};
        count++;
      end
      if (predict_valid_i && predict_ready_i) begin
        predict_history[predict_id_i] = history;
        predict_count[predict_id_i] = count;
        predicted[predict_id_i] = 1'b1;
      end
    end

    if (update_valid_i) begin
      if (!any_live || update_id_i != first_live)
        fail($sformatf("update of ID %0d, which is not the oldest live ID", update_id_i));
      live[update_id_i] = 1'b0;
      oldest = id_t'((int'(update_id_i) + 1) % IdCount);
    end
  endtask

  task automatic track_ftq();
    vaddr_t end_pc;
    id_t    slot;
    if (!(ftq_push_valid_i && ftq_ready_i)) return;
    slot = id_of(ftq_tail_id_i);
    end_pc = ftq_push_entry_i.start + vaddr_t'(2 * int'(ftq_push_entry_i.length));
    entry_start[slot] = ftq_push_entry_i.start;
    entry_end[slot] = end_pc;
    entry_cond[slot] = ftq_push_entry_i.branch_type == BR_COND;
    entry_taken[slot] = ftq_push_entry_i.taken;
    entry_valid[slot] = 1'b1;
  endtask

  // COMMITTED HISTORY
  // A block's bit is settled at the last commit update of the next block, where the push
  // counts of both accepts are final. At a block's own last update the next block may not
  // be accepted yet, and no restore can reach a committed block afterwards.
  task automatic settle_pending(count_t next_count);
    int unsigned bits;
    string       block;
    bits  = int'(count_t'(next_count - pending.count));
    block = block_text(pending.block);
    if (bits > 1) fail($sformatf("%s put %0d bits in", block, bits));
    // A BTB entry that another start aliases can show a conditional that the block does
    // not hold. Its not-taken bit stays in the history, because the fall-through is the
    // correct path and no flush takes it back. The bit is kept on both sides and counted.
    if (bits == 1 && !pending.ends_in_cond && pending.conds == 0 && pending.alias_cond) begin
      committed = {committed[CompareBits-2:0], 1'b0};
      if (committed_bits < CompareBits) committed_bits++;
      alias_not_taken++;
      return;
    end
    if (bits == 1 && !pending.ends_in_cond)
      fail($sformatf("%s put a bit in but ends in no committed conditional", block));
    if (bits == 0 && pending.taken_conds != 0)
      fail($sformatf("%s put no bit in for its taken conditional", block));
    if (bits == 0 && pending.known_cond)
      fail($sformatf("%s put no bit in for the conditional predicted at its end", block));

    if (bits == 1) begin
      committed = {committed[CompareBits-2:0], pending.last_taken};
      if (committed_bits < CompareBits) committed_bits++;
      bits_appended++;
      hidden_not_taken += pending.conds - 1;
      if (pending.conds > 1 && pending.first_taken != pending.last_taken) first_not_last++;
    end else begin
      hidden_not_taken += pending.conds;
    end
  endtask

  task automatic compare(block_id_t block_id);
    id_t                    id = id_of(block_id);
    logic [CompareBits-1:0] mask;
    logic [CompareBits-1:0] difference;
    mask = (committed_bits >= CompareBits) ? '1 : (CompareBits'(1) << committed_bits) - 1;
    difference = (accept_history[id][CompareBits-1:0] ^ committed) & mask;
    if (difference != '0) begin
      int unsigned lowest = 0;
      string       block = block_text(block_id);
      while (!difference[lowest]) lowest++;
      fail($sformatf(
           "%s, bit %0d of %0d: predicted %0d, committed %0d",
           block,
           lowest,
           committed_bits,
           accept_history[id][lowest],
           committed[lowest]
           ));
    end
    blocks_compared++;
  endtask

  task automatic track_commit();
    id_t    id;
    vaddr_t branch_end;
    if (!commit_valid_i) return;

    id = id_of(commit_i.block_id);
    branch_end = commit_i.branch_pc + (commit_i.branch_compressed ? 2 : 4);
    if (commit_i.branch_valid && commit_i.branch_type == BR_COND) begin
      if (current.conds == 0) current.first_taken = commit_i.taken;
      current.conds++;
      if (commit_i.taken) current.taken_conds++;
      current.last_taken = commit_i.taken;
      if (entry_valid[id] && entry_cond[id] && !restored[id] && entry_end[id] == branch_end)
        current.known_cond = 1'b1;
    end
    if (commit_i.branch_valid) current.ends_in_cond = commit_i.branch_type == BR_COND;
    if (!commit_i.last) return;

    if (!accepted[id])
      fail($sformatf("block %0d committed with no accepted prediction", commit_i.block_id));
    if (pending.valid) settle_pending(accept_count[id]);
    compare(commit_i.block_id);

    pending = current;
    pending.alias_cond = entry_valid[id] && entry_cond[id] && !entry_taken[id] && !restored[id];
    pending.valid = 1'b1;
    pending.block = commit_i.block_id;
    pending.count = accept_count[id];
    current = '{default: 0};
  endtask

  // The model runs on the port values before each edge, in the order of the rules above.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      active = 1'b1;
    end else if (active) begin
      track_predictor();
      track_ftq();
      track_commit();
    end
  end

  final begin
    $display(
        "INFO tage history: %0d blocks compared, %0d conditional bits, %0d hidden not-taken conditionals",
        blocks_compared, bits_appended, hidden_not_taken);
    $display("INFO tage history: %0d blocks with a hidden not-taken conditional before a taken one",
             first_not_last);
    $display("INFO tage history: %0d not-taken conditionals of aliased BTB entries",
             alias_not_taken);
    if (active && blocks_compared == 0) begin
      $display("FAIL tage history: no block was compared");
      $fatal(1, "tage history");
    end
  end

endmodule
