// Live IDs, per-ID push depths and the protocol checks of accept, restore and update.
module sav_tage_ids
  import sav_tage_pkg::*;
#(
    parameter  int unsigned IdCount = DefaultIdCount,
    localparam int unsigned IdWidth = $clog2(IdCount)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // accept of the prediction in P2
    input  logic                      accept_i,
    input  logic                      p2_valid_i,
    input  logic [       IdWidth-1:0] p2_id_i,
    input  logic [PushCountWidth-1:0] p2_count_i,
    output logic                      accept_o,
    // push of this cycle, already gated off by a restore
    input  logic                      push_i,
    input  logic [PushCountWidth-1:0] count_q_i,
    // restore
    input  logic                      restore_i,
    input  logic [       IdWidth-1:0] restore_id_i,
    input  logic                      restore_keep_i,
    input  logic                      restore_push_i,
    output logic                      restore_o,
    output logic [PushCountWidth-1:0] restore_depth_o,
    // update in U0
    input  logic                      update_i,
    input  logic [       IdWidth-1:0] update_id_i,
    output logic                      update_o,
    output logic [       IdCount-1:0] live_o,
    output logic [    ErrorWidth-1:0] error_o
);

  localparam int unsigned Slack = IdCount + SlackBeyondIds;

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [PushCountWidth-1:0] count_t;

  logic   [   IdCount-1:0] live_q;
  id_t                     oldest_q;  // follows the last updated ID
  count_t [   IdCount-1:0] depth_q;  // pushes since the ID's P0 cycle, modulo 256
  logic   [ErrorWidth-1:0] error_q;

  // ID AGES
  // Ages count from the ID after the last update, so the live IDs are in
  // order whatever gaps a restore left.
  id_t    [   IdCount-1:0] age;
  id_t                     restore_age_p0;
  id_t                     update_age_u0;
  logic   [   IdCount-1:0] younger_than_restore_p0;
  logic   [   IdCount-1:0] older_than_update_u0;

  assign restore_age_p0 = restore_id_i - oldest_q;
  assign update_age_u0  = update_id_i - oldest_q;

  always_comb begin
    for (int unsigned id = 0; id < IdCount; id++) begin
      age[id] = id_t'(id) - oldest_q;
      younger_than_restore_p0[id] = age[id] > restore_age_p0;
      older_than_update_u0[id] = age[id] < update_age_u0;
    end
  end

  // CHECKS
  // The accept of a cycle comes before its restore, so a restore may name the
  // ID accepted in the same cycle. That ID's depth is formed from flops here,
  // and a restore of any other ID only selects its depth register.
  logic   restore_of_accept_p0;
  count_t accept_depth_p2;
  count_t restore_depth_p0;

  assign accept_o = accept_i && p2_valid_i && !live_q[p2_id_i];
  assign accept_depth_p2 = count_q_i - p2_count_i;
  assign restore_of_accept_p0 = accept_o && (p2_id_i == restore_id_i);
  assign restore_depth_p0 = restore_of_accept_p0 ? accept_depth_p2 : depth_q[restore_id_i];
  assign restore_o = restore_i && (live_q[restore_id_i] || restore_of_accept_p0) &&
      (restore_depth_p0 <= PushCountWidth'(Slack));
  assign restore_depth_o = restore_depth_p0;
  assign update_o = update_i && live_q[update_id_i] && !(|(live_q & older_than_update_u0));

  // LIVE SET
  // The accept comes first, so a restore drops an accepted ID that is
  // younger than the restored one.
  logic [IdCount-1:0] live_next;

  always_comb begin
    live_next = live_q;
    if (accept_o) begin
      live_next[p2_id_i] = 1'b1;
    end
    if (restore_o) begin
      for (int unsigned id = 0; id < IdCount; id++) begin
        if (younger_than_restore_p0[id] || ((id_t'(id) == restore_id_i) && !restore_keep_i)) begin
          live_next[id] = 1'b0;
        end
      end
    end
    if (update_o) begin
      live_next[update_id_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      oldest_q <= '0;
    end else begin
      live_q <= live_next;
      if (update_o) begin
        oldest_q <= update_id_i + id_t'(1);
      end
    end
  end

  assign live_o = live_q;

  // PUSH DEPTHS
  // Every depth moves by the same step: one for a push, and for a restore to
  // r the restore's push less r's depth, which leaves r at its push and each
  // older ID as far behind r as before. Depths of IDs that are not live are
  // kept moving but never read.
  count_t               depth_step_p0;
  count_t [IdCount-1:0] depth_next;
  logic                 depth_enable;

  assign depth_step_p0 = restore_o ? count_t'(restore_push_i) - restore_depth_p0 : count_t'(push_i);
  assign depth_enable = push_i || restore_o || accept_o;

  always_comb begin
    for (int unsigned id = 0; id < IdCount; id++) begin
      depth_next[id] = ((accept_o && (p2_id_i == id_t'(id))) ? accept_depth_p2 : depth_q[id]) +
          depth_step_p0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
    end else if (depth_enable) begin
      depth_q <= depth_next;
    end
  end

  // ERRORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      if (update_i && !update_o) begin
        error_q[ErrorUpdate] <= 1'b1;
      end
      if (restore_i && !restore_o) begin
        error_q[ErrorRestore] <= 1'b1;
      end
      if (accept_i && !accept_o) begin
        error_q[ErrorAccept] <= 1'b1;
      end
    end
  end

  assign error_o = error_q;

endmodule
