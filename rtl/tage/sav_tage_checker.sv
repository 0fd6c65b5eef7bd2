// Assertions on the sav_tage histories, restores, update pipeline and protocol.
// verilator lint_off SYNCASYNCNET
// The reset is sampled by disable iff as well as released to the flops.
module sav_tage_checker
  import sav_tage_pkg::*;
#(
    parameter int unsigned IdCount = DefaultIdCount,
    parameter int unsigned TaggedEntries = DefaultTaggedEntries,
    localparam int unsigned IdWidth = $clog2(IdCount),
    localparam int unsigned Slack = IdCount + SlackBeyondIds,
    localparam int unsigned IndexWidth = $clog2(TaggedEntries),
    localparam int unsigned TaggedRowIndexWidth = IndexWidth - TaggedColumnWidth
) (
    input logic                                                         clk_i,
    input logic                                                         rst_ni,
    // top ports
    input logic                                                         fe_tage_predict_valid_i,
    input logic   [               IdWidth-1:0]                          fe_tage_predict_id_i,
    input logic                                                         tage_fe_predict_ready_o,
    input logic                                                         tage_fe_result_valid_o,
    input logic   [               IdWidth-1:0]                          tage_fe_result_id_o,
    input logic                                                         fe_tage_result_hold_i,
    input logic                                                         fe_tage_restore_valid_i,
    input logic   [               IdWidth-1:0]                          fe_tage_restore_id_i,
    input logic                                                         tage_fe_init_done_o,
    input logic                                                         fe_tage_update_valid_i,
    input logic                                                         fe_tage_update_train_i,
    input logic   [            ErrorWidth-1:0]                          tage_fe_error_o,
    // histories
    input logic                                                         hist_push_i,
    input logic                                                         hist_flip_i,
    input logic                                                         hist_restore_i,
    input logic   [        PushCountWidth-1:0]                          hist_restore_depth_i,
    input logic                                                         hist_restore_push_i,
    input logic                                                         hist_restore_taken_i,
    input logic                                                         hist_restore_path_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first MaxHistory and PathLength bits are restored exactly.
    input logic   [      MaxHistory+Slack-1:0]                          history_q,
    input logic   [      PathLength+Slack-1:0]                          path_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic   [        PushCountWidth-1:0]                          count_q,
    input folds_t                                                       folds_q,
    // live set and accepted requests
    input logic   [               IdCount-1:0]                          live_i,
    input logic                                                         accept_i,
    input logic   [               IdWidth-1:0]                          accept_id_i,
    input logic                                                         predict_i,
    // update pipeline
    input logic                                                         valid_u1_i,
    input logic   [$clog2(UpdateQueueDepth):0]                          queue_count_q,
    input logic                                                         enqueue_u1_i,
    input logic                                                         dequeue_x0_i,
    input logic                                                         sweep_active_i,
    input logic                                                         base_read_x0_i,
    input logic                                                         tagged_read_x0_i,
    input logic                                                         sc_read_x0_i,
    // init sweep writes at the observation points
    input logic                                                         base_write_i,
    input logic   [     BaseRowIndexWidth-1:0]                          base_write_row_i,
    input logic   [          BaseRowWidth-1:0]                          base_wdata_i,
    input logic   [          TaggedTables-1:0]                          tagged_write_i,
    input logic   [          TaggedTables-1:0][TaggedRowIndexWidth-1:0] tagged_write_row_i,
    input logic   [          TaggedTables-1:0][     TaggedRowWidth-1:0] tagged_wdata_i,
    input logic                                                         bias_write_i,
    input logic   [       ScRowIndexWidth-1:0]                          bias_write_row_i,
    input logic   [            ScRowWidth-1:0]                          bias_wdata_i,
    input logic   [            GehlTables-1:0]                          gehl_write_i,
    input logic   [            GehlTables-1:0][    ScRowIndexWidth-1:0] gehl_write_row_i,
    input logic   [            GehlTables-1:0][         ScRowWidth-1:0] gehl_wdata_i
);

  typedef logic [MaxHistory-1:0] history_t;
  typedef logic [PathLength-1:0] path_t;
  typedef logic [PushCountWidth-1:0] count_t;
  typedef logic [IdWidth-1:0] id_t;
  typedef logic [$clog2(UpdateQueueDepth):0] queue_count_t;

  localparam int unsigned TaggedRows = TaggedEntries / TaggedRowEntries;
  localparam logic [TaggedRowWidth-1:0] TaggedRowInit = {TaggedRowEntries{TaggedEntryInit}};
  localparam logic [BaseRowWidth-1:0] BaseRowInit = {BaseRowEntries{BaseEntryInit}};

  // FOLD REFERENCE
  // Written chunk by chunk, W bits at a time, rather than bit by bit as in
  // the design.
  function automatic logic [MaxTagWidth-1:0] fold_of(history_t history, int unsigned length,
                                                     int unsigned width);
    logic [MaxTagWidth-1:0] folded;
    folded = '0;
    for (int unsigned start = 0; start < length; start += width) begin
      for (int unsigned offset = 0; offset < width; offset++) begin
        if (start + offset < length) begin
          folded[offset] ^= history[start+offset];
        end
      end
    end
    return folded;
  endfunction

  folds_t folds_expected;

  always_comb begin
    folds_expected = '0;
    for (int unsigned table_index = 0; table_index < TaggedTables; table_index++) begin
      folds_expected.index[table_index] = MaxIndexWidth
          '(fold_of(history_q[MaxHistory-1:0], HistoryLength[table_index], IndexWidth));
      folds_expected.tag_long[table_index] =
          fold_of(history_q[MaxHistory-1:0], HistoryLength[table_index], TagWidth[table_index]);
      folds_expected.tag_short[table_index] =
          fold_of(history_q[MaxHistory-1:0], HistoryLength[table_index], TagWidth[table_index] - 1);
    end
    for (int unsigned gehl = 0; gehl < GehlTables; gehl++) begin
      folds_expected.gehl[gehl] =
          ScIndexWidth'(fold_of(history_q[MaxHistory-1:0], GehlLength[gehl], ScIndexWidth));
    end
  end

  // Every fold, unused upper bits included
  assert_fold_invariant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) folds_q == folds_expected);

  // PREDICTION PIPELINE
  // P1 finds its P0 values in the history registers, because a P0 cycle
  // has no restore. A flip with no push since a prediction's P0 inverts its
  // newest bit as well, and the shadows follow.
  logic     p0;
  logic     p1_valid_q;
  id_t      p1_id_q;
  logic     p2_valid_q;
  id_t      p2_id_q;
  history_t p2_history_q;
  path_t    p2_path_q;
  count_t   p2_count_q;
  logic     p2_advance;
  logic     p2_flip;

  assign p0 = fe_tage_predict_valid_i && tage_fe_predict_ready_o && !fe_tage_restore_valid_i;
  assign p2_advance = !p2_valid_q || !fe_tage_result_hold_i || accept_i;
  assign p2_flip = hist_flip_i && (p2_count_q == count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0;
      if (hist_restore_i) begin
        p2_valid_q <= 1'b0;
      end else if (p2_advance) begin
        p2_valid_q <= p1_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p0) begin
      p1_id_q <= fe_tage_predict_id_i;
    end
    if (p2_advance && p1_valid_q) begin
      p2_id_q      <= p1_id_q;
      p2_history_q <= history_q[MaxHistory-1:0] ^ history_t'(hist_flip_i);
      p2_path_q    <= path_q[PathLength-1:0];
      p2_count_q   <= count_q;
    end else if (p2_flip) begin
      p2_history_q <= p2_history_q ^ history_t'(1'b1);
    end
  end

  assert_predict_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) predict_i |-> tage_fe_predict_ready_o);

  assert_predict_is_p0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) predict_i == p0);

  assert_result_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tage_fe_result_valid_o == p2_valid_q);

  assert_result_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tage_fe_result_valid_o |-> !$isunknown(
      tage_fe_result_id_o
  ) && (tage_fe_result_id_o == p2_id_q));

  assert_accept_from_p2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_i |-> p2_valid_q && (accept_id_i == p2_id_q));

  // PER-ID SHADOWS
  history_t [IdCount-1:0] shadow_history_q;
  path_t    [IdCount-1:0] shadow_path_q;
  count_t   [IdCount-1:0] shadow_count_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned id = 0; id < IdCount; id++) begin
      if (accept_i && (accept_id_i == id_t'(id))) begin
        shadow_history_q[id] <= p2_history_q ^ history_t'(p2_flip);
        shadow_path_q[id]    <= p2_path_q;
        shadow_count_q[id]   <= p2_count_q;
      end else if (hist_flip_i && live_i[id] && (shadow_count_q[id] == count_q)) begin
        shadow_history_q[id] <= shadow_history_q[id] ^ history_t'(1'b1);
      end
    end
  end

  // RESTORE
  // A restore may name the ID accepted in its own cycle.
  logic     restore_of_accept;
  history_t restore_history;
  path_t    restore_path;
  count_t   restore_count;
  logic     restore_q;
  history_t restore_history_q;
  path_t    restore_path_q;
  count_t   restore_count_q;

  assign restore_of_accept = accept_i && (accept_id_i == fe_tage_restore_id_i);
  assign restore_history = restore_of_accept ? p2_history_q ^ history_t'(p2_flip) :
      shadow_history_q[fe_tage_restore_id_i];
  assign restore_path = restore_of_accept ? p2_path_q : shadow_path_q[fe_tage_restore_id_i];
  assign restore_count = restore_of_accept ? p2_count_q : shadow_count_q[fe_tage_restore_id_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q <= 1'b0;
    end else begin
      restore_q <= hist_restore_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hist_restore_i) begin
      restore_history_q <= hist_restore_push_i ?
          {restore_history[MaxHistory-2:0], hist_restore_taken_i} : restore_history;
      restore_path_q <= hist_restore_push_i ?
          {restore_path[PathLength-2:0], hist_restore_path_i} : restore_path;
      restore_count_q <= restore_count + count_t'(hist_restore_push_i);
    end
  end

  // The per-ID depth must match the pushes made since the ID's own count.
  assert_restore_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_restore_i |-> hist_restore_depth_i == count_t'(count_q - restore_count));

  assert_restore_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_q |-> (history_q[MaxHistory-1:0] == restore_history_q) &&
      (path_q[PathLength-1:0] == restore_path_q) && (count_q == restore_count_q));

  // A live ID that has fallen more than Slack pushes behind has lost bits a
  // restore to it would need. The restore itself can be shallow again after
  // a restore to a younger ID, so the lapse is remembered until the next
  // accept into the ID. A deep restore that the design rejects is left to
  // the error bits.
  logic [IdCount-1:0] beyond_slack;
  logic [IdCount-1:0] lapsed_q;

  always_comb begin
    for (int unsigned id = 0; id < IdCount; id++) begin
      beyond_slack[id] = count_t'(count_q - shadow_count_q[id]) > count_t'(Slack);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lapsed_q <= '0;
    end else begin
      for (int unsigned id = 0; id < IdCount; id++) begin
        if (accept_i && (accept_id_i == id_t'(id))) begin
          lapsed_q[id] <= 1'b0;
        end else if (live_i[id] && beyond_slack[id]) begin
          lapsed_q[id] <= 1'b1;
        end
      end
    end
  end

  assert_restore_within_slack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hist_restore_i && !restore_of_accept |-> !lapsed_q[fe_tage_restore_id_i]);

  // LOOP ITERATION
  // The loop signals are reached by upward reference into the bound sav_tage,
  // because the bind connects only the history, ID and update signals.
  typedef logic [LoopEntryWidth-1:0] loop_index_t;
  typedef logic [LoopCountWidth:0] loop_iteration_t;

  typedef struct packed {
    logic        hit;
    loop_index_t entry;
    logic        direction;
    logic        exit;
  } loop_record_t;

  // verilator lint_off UNUSEDSIGNAL
  // Only the set bits of the PC, the hit, entry and direction of the loop
  // fields and the committed count of the table are used.
  tage_pc_t                          loop_pc_p1;
  loop_info_t                        loop_p2;
  loop_info_t                        loop_accept;
  loop_entry_t     [LoopEntries-1:0] loop_table;
  // verilator lint_on UNUSEDSIGNAL
  logic                              loop_p2_valid;
  logic                              loop_p2_taken;
  logic                              loop_restore;
  id_t                               loop_restore_id;
  logic                              loop_restore_keep;
  logic                              loop_restore_push;
  logic                              loop_restore_taken;
  logic                              loop_retire;
  id_t                               loop_retire_id;
  loop_iteration_t [   LoopWays-1:0] loop_iteration_p1;

  assign loop_pc_p1         = u_loop.p1_pc_i;
  assign loop_p2_valid      = u_loop.p2_valid_i;
  assign loop_p2            = u_loop.p2_loop_i;
  assign loop_p2_taken      = u_loop.p2_taken_i;
  assign loop_accept        = u_loop.accept_loop_i;
  assign loop_restore       = u_loop.restore_i;
  assign loop_restore_id    = u_loop.restore_id_i;
  assign loop_restore_keep  = u_loop.restore_keep_i;
  assign loop_restore_push  = u_loop.restore_push_i;
  assign loop_restore_taken = u_loop.restore_taken_i;
  assign loop_retire        = u_loop.retire_i;
  assign loop_retire_id     = u_loop.update_id_i;
  assign loop_table         = u_loop.table_q;
  assign loop_iteration_p1  = u_loop.way_iteration_p1;

  // Own live set and ID order
  logic [IdCount-1:0] loop_live_q;
  logic [IdCount-1:0] loop_live_next;
  id_t                loop_oldest_q;
  id_t                loop_restore_age;

  assign loop_restore_age = loop_restore_id - loop_oldest_q;

  always_comb begin
    loop_live_next = loop_live_q;
    for (int unsigned id = 0; id < IdCount; id++) begin
      if (accept_i && (accept_id_i == id_t'(id))) begin
        loop_live_next[id] = 1'b1;
      end
      if (loop_restore && ((id_t'(id_t'(id) - loop_oldest_q) > loop_restore_age) ||
                           ((id_t'(id) == loop_restore_id) && !loop_restore_keep))) begin
        loop_live_next[id] = 1'b0;
      end
      if (loop_retire && (loop_retire_id == id_t'(id))) begin
        loop_live_next[id] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_live_q   <= '0;
      loop_oldest_q <= '0;
    end else begin
      loop_live_q <= loop_live_next;
      if (loop_retire) begin
        loop_oldest_q <= loop_retire_id + id_t'(1);
      end
    end
  end

  // Per-ID loop records
  // The exit bit follows the path: the final direction at the accept, then
  // the pushed direction of a restore that keeps the ID. The restore comes
  // after an accept of its own cycle.
  loop_record_t [IdCount-1:0] loop_records_q;
  loop_record_t               loop_restore_record;

  assign loop_restore_record = (accept_i && (accept_id_i == loop_restore_id)) ?
      {loop_accept.hit, loop_accept.entry, loop_accept.direction, 1'b0} :
      loop_records_q[loop_restore_id];

  always_ff @(posedge clk_i) begin
    for (int unsigned id = 0; id < IdCount; id++) begin
      if (accept_i && (accept_id_i == id_t'(id))) begin
        loop_records_q[id] <= {
          loop_accept.hit,
          loop_accept.entry,
          loop_accept.direction,
          loop_accept.hit && (loop_p2_taken != loop_accept.direction)
        };
      end
      if (loop_restore && loop_restore_keep && loop_restore_push &&
          (loop_restore_id == id_t'(id))) begin
        loop_records_q[id].exit <= loop_restore_record.hit &&
            (loop_restore_taken != loop_restore_record.direction);
      end
    end
  end

  // Reference iteration of every way of the P1 set: the committed count,
  // walked from the oldest live ID to the youngest and then over P2. A hit
  // adds one and an exit restarts the count at 0.
  loop_iteration_t [LoopWays-1:0] loop_iteration_expected;

  always_comb begin
    for (int unsigned way = 0; way < LoopWays; way++) begin
      loop_index_t entry;
      id_t         id;

      entry = loop_index_t'({loop_pc_p1[LoopSetWidth:1], LoopWayWidth'(way)});
      loop_iteration_expected[way] = loop_iteration_t'(loop_table[entry].count);
      for (int unsigned age = 0; age < IdCount; age++) begin
        id = loop_oldest_q + id_t'(age);
        if (loop_live_q[id] && loop_records_q[id].hit && (loop_records_q[id].entry == entry)) begin
          loop_iteration_expected[way] = loop_records_q[id].exit ? '0 :
              loop_iteration_expected[way] + 1'b1;
        end
      end
      if (loop_p2_valid && loop_p2.hit && (loop_p2.entry == entry)) begin
        loop_iteration_expected[way] = (loop_p2_taken != loop_p2.direction) ? '0 :
            loop_iteration_expected[way] + 1'b1;
      end
    end
  end

  // A restore drops the younger IDs and their exits, so from the next cycle
  // the walk covers only what would have been live had they never been
  // predicted.
  assert_loop_restore_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_iteration_p1 == loop_iteration_expected);

  // A tag is valid in one way of a set at most, so the hit way needs no priority.
  assert_loop_one_way_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(u_loop.way_hit_p1));

  // UPDATES
  assert_retire_only_ends_in_u0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fe_tage_update_valid_i && !fe_tage_update_train_i |=> !valid_u1_i);

  // UPDATE QUEUE
  // Every update that trains enters the queue, so the queue must never hold
  // more than its depth. An update may enter a full queue only while the head
  // leaves in the same cycle.
  logic queue_full;

  assign queue_full = 32'(queue_count_q) == UpdateQueueDepth;

  assert_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count_q) <= UpdateQueueDepth);

  assert_queue_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue_u1_i && queue_full |-> dequeue_x0_i);

  assert_no_dequeue_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dequeue_x0_i |-> queue_count_q != '0);

  assert_every_training_enters :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue_u1_i |-> valid_u1_i);

  queue_count_t queue_count_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_expected_q <= '0;
    end else begin
      queue_count_expected_q <= queue_count_q + queue_count_t'(enqueue_u1_i) -
          queue_count_t'(dequeue_x0_i);
    end
  end

  assert_queue_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_q == queue_count_expected_q);

  // STOLEN CYCLES
  // After init-done, ready is low exactly in a cycle that starts with the
  // queue full and in one after the pipeline has waited StealWait cycles.
  // Every such cycle reads, and a full queue reads its head.
  logic                           pipeline_request;
  logic                           sweep_read;
  logic [$clog2(StealWait+2)-1:0] pipeline_wait_q;
  logic                           last_read_sweep_q;
  logic                           steal_expected;

  assign pipeline_request = (queue_count_q != '0) || sweep_active_i;
  assign sweep_read = tagged_read_x0_i && !dequeue_x0_i;
  assign steal_expected = queue_full || (32'(pipeline_wait_q) == StealWait);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipeline_wait_q   <= '0;
      last_read_sweep_q <= 1'b0;
    end else begin
      if (!pipeline_request || tagged_read_x0_i) begin
        pipeline_wait_q <= '0;
      end else begin
        pipeline_wait_q <= pipeline_wait_q + 1'b1;
      end
      if (tagged_read_x0_i) begin
        last_read_sweep_q <= sweep_read;
      end
    end
  end

  assert_pipeline_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pipeline_wait_q) <= StealWait);

  assert_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tage_fe_init_done_o |-> tage_fe_predict_ready_o == !steal_expected);

  assert_stolen_cycle_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tage_fe_init_done_o && !tage_fe_predict_ready_o |-> tagged_read_x0_i);

  assert_full_queue_reads_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_full |-> dequeue_x0_i);

  assert_sweep_takes_turns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_read && (queue_count_q != '0) |-> !last_read_sweep_q);

  assert_sweep_read_when_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_read |-> sweep_active_i);

  // READ PORTS
  // A P0 cycle owns the read ports, so no accepted prediction reads rows
  // chosen by the update pipeline.
  assert_no_p0_in_x0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      predict_i |-> !base_read_x0_i && !tagged_read_x0_i && !sc_read_x0_i);

  // INIT SWEEP
  // The sweep writes row k in the cycle after rising edge k + 1 with the reset
  // released. The first cycle after the release still holds the reset state,
  // so no write enable may be high in it.
  localparam int unsigned InitDoneEdge = InitRows + 1;

  logic [InitRowWidth:0] init_edges_q;
  logic                  init_sweep;
  logic [InitRowWidth:0] init_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_edges_q <= '0;
    end else if (32'(init_edges_q) != InitDoneEdge) begin
      init_edges_q <= init_edges_q + 1'b1;
    end
  end

  assign init_sweep = (init_edges_q != '0) && (32'(init_edges_q) != InitDoneEdge);
  assign init_row   = init_edges_q - 1'b1;

  assert_init_done_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tage_fe_init_done_o == (32'(init_edges_q) == InitDoneEdge));

  assert_no_ready_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tage_fe_init_done_o |-> !tage_fe_predict_ready_o);

  assert_no_write_in_reset_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_edges_q == '0 |-> !base_write_i && (tagged_write_i == '0) && !bias_write_i &&
      (gehl_write_i == '0));

  assert_init_base_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_sweep |-> base_write_i && (32'(base_write_row_i) == 32'(init_row)) &&
      (base_wdata_i == BaseRowInit));

  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_init_tagged
    assert_init_tagged_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_sweep |-> (tagged_write_i[table_index] == (32'(init_row) < TaggedRows)) &&
        (!tagged_write_i[table_index] ||
         ((32'(tagged_write_row_i[table_index]) == 32'(init_row)) &&
          (tagged_wdata_i[table_index] == TaggedRowInit))));
  end

  assert_init_bias_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_sweep |-> (bias_write_i == (32'(init_row) < ScRows)) &&
      (!bias_write_i || ((32'(bias_write_row_i) == 32'(init_row)) && (bias_wdata_i == '0))));

  for (genvar gehl = 0; gehl < GehlTables; gehl++) begin : g_init_gehl
    assert_init_gehl_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        init_sweep |-> (gehl_write_i[gehl] == (32'(init_row) < ScRows)) &&
        (!gehl_write_i[gehl] ||
         ((32'(gehl_write_row_i[gehl]) == 32'(init_row)) && (gehl_wdata_i[gehl] == '0))));
  end

  // ERRORS
  logic [ErrorWidth-1:0] error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q <= tage_fe_error_o;
    end
  end

  assert_error_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tage_fe_error_o & error_q) == error_q);

  assert_no_push_in_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fe_tage_restore_valid_i |-> !hist_push_i && !hist_flip_i);

endmodule
