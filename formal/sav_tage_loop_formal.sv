// Formal environment of the sav_tage loop counts, with a second copy that never sees the wrong path.
module sav_tage_loop_formal
  import sav_tage_pkg::*;
#(
    parameter  int unsigned IdCount = 4,
    localparam int unsigned IdWidth = $clog2(IdCount)
) (
    input logic                     clk_i,
    input tage_pc_t                 p1_pc_i,
    input logic                     p2_valid_i,
    input loop_info_t               p2_loop_i,
    input logic                     p2_taken_i,
    input logic                     accept_i,
    input logic       [IdWidth-1:0] accept_id_i,
    input logic                     accept_wrong_i,
    input loop_info_t               accept_loop_i,
    input logic                     accept_tage_sc_taken_i,
    input logic                     restore_i,
    input logic       [IdWidth-1:0] restore_id_i,
    input logic                     restore_keep_i,
    input logic                     restore_push_i,
    input logic                     restore_taken_i,
    input logic                     update_i,
    input logic       [IdWidth-1:0] update_id_i,
    input logic                     update_train_i,
    input logic                     update_taken_i
);

  localparam int unsigned IterationWidth = LoopCountWidth + 1;

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [IterationWidth-1:0] iteration_t;

  // RESET
  // Reset is held in the first cycle and released for the rest of the trace.
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // LIVE SETS
  // The full copy sees every accept. The correct-path copy sees only those
  // not marked wrong, which are the ones no restore will drop.
  logic [IdCount-1:0] live_full_q;
  logic [IdCount-1:0] live_right_q;
  id_t                oldest_q;
  id_t  [IdCount-1:0] age;
  id_t                accept_age;
  id_t                restore_age;
  id_t                update_age;
  logic [IdCount-1:0] accepted;
  logic [IdCount-1:0] accepted_right;
  logic [IdCount-1:0] dropped;
  logic [IdCount-1:0] retired;
  logic               wrong_live;
  logic               restore_right;

  assign accept_age = accept_id_i - oldest_q;
  assign restore_age = restore_id_i - oldest_q;
  assign update_age = update_id_i - oldest_q;
  assign wrong_live = |(live_full_q & ~live_right_q);

  // The correct-path copy sees only the restores to its own IDs. A restore
  // to a wrong-path ID drops nothing that it holds.
  assign restore_right = restore_i &&
      (live_right_q[restore_id_i] || (accept_i && !accept_wrong_i && (accept_id_i == restore_id_i)));

  always_comb begin
    for (int unsigned id = 0; id < IdCount; id++) begin
      age[id] = id_t'(id) - oldest_q;
      accepted[id] = accept_i && (accept_id_i == id_t'(id));
      accepted_right[id] = accepted[id] && !accept_wrong_i;
      dropped[id] = restore_i &&
          ((age[id] > restore_age) || ((id_t'(id) == restore_id_i) && !restore_keep_i));
      retired[id] = update_i && (update_id_i == id_t'(id));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_full_q  <= '0;
      live_right_q <= '0;
      oldest_q     <= '0;
    end else begin
      live_full_q  <= (live_full_q | accepted) & ~dropped & ~retired;
      live_right_q <= (live_right_q | accepted_right) & ~dropped & ~retired;
      if (update_i) begin
        oldest_q <= update_id_i + id_t'(1);
      end
    end
  end

  // PROTOCOL
  // IDs are accepted in order and younger than every live ID, and once a
  // wrong-path ID is live every later accept is on the wrong path too. A
  // restore names a live ID, the accepted one included. Updates retire the
  // oldest live ID, which is on the correct path.
  always_comb begin
    if (rst_ni) begin
      if (accept_i) begin
        assume (!live_full_q[accept_id_i]);
        assume (!wrong_live || accept_wrong_i);
        for (int unsigned id = 0; id < IdCount; id++) begin
          assume (!live_full_q[id] || (age[id] < accept_age));
        end
      end
      if (restore_i) begin
        assume (live_full_q[restore_id_i] || accepted[restore_id_i]);
      end
      if (update_i) begin
        assume (live_right_q[update_id_i]);
        for (int unsigned id = 0; id < IdCount; id++) begin
          assume (!live_full_q[id] || (age[id] >= update_age));
        end
      end
    end
  end

  // COPIES
  loop_info_t full_loop;
  loop_info_t right_loop;

  sav_tage_loop #(
      .IdCount(IdCount)
  ) u_full (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .p1_pc_i               (p1_pc_i),
      .live_i                (live_full_q),
      .p2_valid_i            (p2_valid_i),
      .p2_loop_i             (p2_loop_i),
      .p2_taken_i            (p2_taken_i),
      .p1_loop_o             (full_loop),
      .accept_i              (accept_i),
      .accept_id_i           (accept_id_i),
      .accept_loop_i         (accept_loop_i),
      .accept_tage_sc_taken_i(accept_tage_sc_taken_i),
      .restore_i             (restore_i),
      .restore_id_i          (restore_id_i),
      .restore_keep_i        (restore_keep_i),
      .restore_push_i        (restore_push_i),
      .restore_taken_i       (restore_taken_i),
      .retire_i              (update_i),
      .update_i              (update_i && update_train_i),
      .update_id_i           (update_id_i),
      .update_taken_i        (update_taken_i)
  );

  sav_tage_loop #(
      .IdCount(IdCount)
  ) u_right (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .p1_pc_i               (p1_pc_i),
      .live_i                (live_right_q),
      .p2_valid_i            (p2_valid_i),
      .p2_loop_i             (p2_loop_i),
      .p2_taken_i            (p2_taken_i),
      .p1_loop_o             (right_loop),
      .accept_i              (accept_i && !accept_wrong_i),
      .accept_id_i           (accept_id_i),
      .accept_loop_i         (accept_loop_i),
      .accept_tage_sc_taken_i(accept_tage_sc_taken_i),
      .restore_i             (restore_right),
      .restore_id_i          (restore_id_i),
      .restore_keep_i        (restore_keep_i),
      .restore_push_i        (restore_push_i),
      .restore_taken_i       (restore_taken_i),
      .retire_i              (update_i),
      .update_i              (update_i && update_train_i),
      .update_id_i           (update_id_i),
      .update_taken_i        (update_taken_i)
  );

  iteration_t  [   LoopWays-1:0] full_iteration;
  iteration_t  [   LoopWays-1:0] right_iteration;
  loop_entry_t [LoopEntries-1:0] full_table;
  loop_entry_t [LoopEntries-1:0] right_table;
  loop_info_t  [    IdCount-1:0] full_records;
  loop_info_t  [    IdCount-1:0] right_records;
  logic        [    IdCount-1:0] full_tage_sc_taken;
  logic        [    IdCount-1:0] right_tage_sc_taken;
  logic        [    IdCount-1:0] full_wrapped;
  logic        [    IdCount-1:0] right_wrapped;
  logic        [    IdCount-1:0] full_exits;
  logic        [    IdCount-1:0] right_exits;

  assign full_iteration      = u_full.way_iteration_p1;
  assign right_iteration     = u_right.way_iteration_p1;
  assign full_table          = u_full.table_q;
  assign right_table         = u_right.table_q;
  assign full_records        = u_full.id_loop_q;
  assign right_records       = u_right.id_loop_q;
  assign full_tage_sc_taken  = u_full.id_tage_sc_taken_q;
  assign right_tage_sc_taken = u_right.id_tage_sc_taken_q;
  assign full_wrapped        = u_full.id_wrapped_q;
  assign right_wrapped       = u_right.id_wrapped_q;
  assign full_exits          = u_full.id_exit_q;
  assign right_exits         = u_right.id_exit_q;

  // PROPERTIES
  // Once no wrong-path ID is live, which holds in the cycle after the restore
  // that drops the last of them, both copies give the same counts for every
  // way of every set.
  logic settled;

  assign settled = live_full_q == live_right_q;

  always_comb begin
    if (rst_ni) begin
      assert (!settled || ((full_iteration == right_iteration) && (full_loop == right_loop)));

      // helper invariants
      assert ((live_right_q & ~live_full_q) == '0);
      assert (full_table == right_table);
      assert (full_wrapped == right_wrapped);
      for (int unsigned id = 0; id < IdCount; id++) begin
        assert (full_wrapped[id] == (id_t'(id) < oldest_q));
        assert (!live_right_q[id] || ((full_records[id] == right_records[id]) &&
                                      (full_tage_sc_taken[id] == right_tage_sc_taken[id]) &&
                                      (full_exits[id] == right_exits[id])));
      end
    end
  end

  // REACHABILITY
  // A restore drops a wrong-path predicted exit of an entry that keeps
  // correct-path hits, and the next lookup of that entry hits it.
  logic dropped_exit;
  logic dropped_exit_q;
  logic right_hit_live;

  always_comb begin
    dropped_exit   = 1'b0;
    right_hit_live = 1'b0;
    for (int unsigned id = 0; id < IdCount; id++) begin
      dropped_exit = dropped_exit || (dropped[id] && live_full_q[id] && !live_right_q[id] &&
                                      full_records[id].hit && full_exits[id]);
      right_hit_live = right_hit_live || (live_right_q[id] && right_records[id].hit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_exit_q <= 1'b0;
    end else begin
      dropped_exit_q <= dropped_exit && right_hit_live;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (dropped_exit_q && settled);
      cover (dropped_exit_q && settled && full_loop.hit &&
             (full_iteration[full_loop.entry[LoopWayWidth-1:0]] != '0));
      cover (restore_right && restore_keep_i && restore_push_i && full_records[restore_id_i].hit &&
             (restore_taken_i != full_records[restore_id_i].direction) && !full_exits[restore_id_i]);
    end
  end

endmodule
