// Walk requests: one line looked up, both chunks collected and sent to the predecoder.
module sav_icache_walk
  import sav_pkg::*;
#(
    parameter  int unsigned MshrCount  = DefaultMshrCount,
    localparam int unsigned IndexWidth = (MshrCount > 1) ? $clog2(MshrCount) : 1
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // request and responses
    input  logic                                                   bpu_icache_walk_valid_i,
    input  icache_walk_req_t                                       bpu_icache_walk_i,
    output logic                                                   icache_bpu_walk_ready_o,
    output logic                                                   icache_bpu_walk_resp_valid_o,
    output icache_walk_resp_t                                      icache_bpu_walk_resp_o,
    // issue into the lookup pipeline
    output logic                                                   walk_lookup_issue_valid_o,
    output line_addr_t                                             walk_lookup_line_o,
    input  logic                                                   lookup_walk_issue_i,
    output logic                                                   walk_lookup_blocked_o,
    // outcome in the second lookup stage
    input  logic                                                   lookup_walk_result_i,
    input  logic                                                   lookup_walk_array_i,
    input  logic                                                   lookup_walk_blocked_i,
    input  logic                                                   lookup_walk_wake_i,
    input  logic              [IcacheWayWidth-1:0]                 lookup_walk_way_i,
    input  logic              [    IndexWidth-1:0]                 lookup_walk_index_i,
    input  logic              [               1:0]                 lookup_walk_have_i,
    input  chunk_data_t       [               1:0]                 lookup_walk_data_i,
    input  logic              [               1:0]                 lookup_walk_error_i,
    // data sources
    input  chunk_data_t       [               1:0][IcacheWays-1:0] arrays_data_i,
    input  logic                                                   fill_beat_valid_i,
    input  logic              [    IndexWidth-1:0]                 fill_beat_index_i,
    input  logic                                                   fill_beat_chunk_i,
    input  chunk_data_t                                            fill_beat_data_i,
    input  logic                                                   fill_beat_error_i,
    input  logic              [     MshrCount-1:0]                 mshr_error_i,
    input  logic                                                   fill_move_valid_i
);

  typedef enum logic [2:0] {
    WALK_IDLE    = 3'd0,
    WALK_ISSUE   = 3'd1,
    WALK_LOOKUP  = 3'd2,
    WALK_ARRAY   = 3'd3,
    WALK_COLLECT = 3'd4,
    WALK_BLOCKED = 3'd5
  } walk_state_e;

  // READY ENABLE
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // STATE
  walk_state_e                           state_q;
  icache_walk_req_t                      req_q;
  logic                                  wake_q;
  logic             [    IndexWidth-1:0] index_q;
  logic             [IcacheWayWidth-1:0] way_q;
  logic             [               1:0] have_q;
  logic             [               1:0] sent_q;
  logic             [               1:0] error_q;
  chunk_data_t      [               1:0] data_q;

  assign icache_bpu_walk_ready_o = enable_q && (state_q == WALK_IDLE);
  assign walk_lookup_issue_valid_o = (state_q == WALK_ISSUE) ||
      ((state_q == WALK_BLOCKED) && wake_q);
  assign walk_lookup_line_o = req_q.line;
  assign walk_lookup_blocked_o = state_q == WALK_BLOCKED;

  // SEND
  logic send;
  logic send_chunk;

  assign send_chunk = !(have_q[0] && !sent_q[0]);
  assign send = (state_q == WALK_COLLECT) && |(have_q & ~sent_q);

  assign icache_bpu_walk_resp_valid_o   = send;
  assign icache_bpu_walk_resp_o.data    = data_q[send_chunk];
  assign icache_bpu_walk_resp_o.chunk   = send_chunk;
  assign icache_bpu_walk_resp_o.error   = error_q[send_chunk];
  assign icache_bpu_walk_resp_o.walk_id = req_q.walk_id;

  // STATE UPDATE
  logic [1:0] sent_next;

  assign sent_next = sent_q | ({1'b0, send} << send_chunk);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
      req_q   <= '0;
      wake_q  <= 1'b0;
      index_q <= '0;
      way_q   <= '0;
      have_q  <= '0;
      sent_q  <= '0;
      error_q <= '0;
    end else begin
      unique case (state_q)
        WALK_IDLE: begin
          if (bpu_icache_walk_valid_i && icache_bpu_walk_ready_o) begin
            state_q <= WALK_ISSUE;
            req_q   <= bpu_icache_walk_i;
          end
        end
        WALK_ISSUE, WALK_BLOCKED: begin
          if (lookup_walk_issue_i) begin
            state_q <= WALK_LOOKUP;
          end else if (fill_move_valid_i) begin
            wake_q <= 1'b1;
          end
        end
        WALK_LOOKUP: begin
          if (lookup_walk_result_i) begin
            have_q  <= lookup_walk_have_i;
            error_q <= lookup_walk_error_i;
            sent_q  <= '0;
            index_q <= lookup_walk_index_i;
            way_q   <= lookup_walk_way_i;
            wake_q  <= lookup_walk_wake_i;
            if (lookup_walk_blocked_i) begin
              state_q <= WALK_BLOCKED;
            end else if (lookup_walk_array_i) begin
              state_q <= WALK_ARRAY;
            end else begin
              state_q <= WALK_COLLECT;
            end
          end
        end
        WALK_ARRAY: begin
          have_q  <= 2'b11;
          error_q <= '0;
          state_q <= WALK_COLLECT;
        end
        WALK_COLLECT: begin
          sent_q <= sent_next;
          for (int unsigned chunk = 0; chunk < 2; chunk++) begin
            if (!have_q[chunk] && fill_beat_valid_i && (fill_beat_index_i == index_q) &&
                (fill_beat_chunk_i == 1'(chunk))) begin
              have_q[chunk]  <= 1'b1;
              error_q[chunk] <= mshr_error_i[index_q] || fill_beat_error_i;
            end
          end
          if (&sent_next) begin
            state_q <= WALK_IDLE;
          end
        end
        default: state_q <= WALK_IDLE;
      endcase
    end
  end

  // LINE DATA
  for (genvar chunk = 0; chunk < 2; chunk++) begin : g_chunk
    always_ff @(posedge clk_i) begin
      if ((state_q == WALK_LOOKUP) && lookup_walk_result_i) begin
        data_q[chunk] <= lookup_walk_data_i[chunk];
      end else if (state_q == WALK_ARRAY) begin
        data_q[chunk] <= arrays_data_i[chunk][way_q];
      end else if ((state_q == WALK_COLLECT) && !have_q[chunk] && fill_beat_valid_i &&
                   (fill_beat_index_i == index_q) && (fill_beat_chunk_i == 1'(chunk))) begin
        data_q[chunk] <= fill_beat_data_i;
      end
    end
  end

endmodule
