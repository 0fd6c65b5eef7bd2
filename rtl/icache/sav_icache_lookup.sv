// Shared lookup pipeline for snoops, fetch and walk requests, with the fetch line memo.
module sav_icache_lookup
  import sav_pkg::*;
#(
    parameter  int unsigned MshrCount  = DefaultMshrCount,
    localparam int unsigned IndexWidth = (MshrCount > 1) ? $clog2(MshrCount) : 1
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    be_icache_redirect_valid_i,
    // Only the cause of a redirect matters here.
    // verilator lint_off UNUSEDSIGNAL
    input  redirect_t                                               be_icache_redirect_i,
    // verilator lint_on UNUSEDSIGNAL
    // fetch
    input  logic                                                    fetch_icache_req_valid_i,
    input  icache_fetch_req_t                                       fetch_icache_req_i,
    output logic                                                    icache_fetch_req_ready_o,
    output logic                                                    icache_fetch_resp_valid_o,
    output icache_fetch_resp_t                                      icache_fetch_resp_o,
    input  logic                                                    fetch_icache_kill_i,
    // walk
    input  logic                                                    bpu_icache_walk_valid_i,
    input  icache_walk_req_t                                        bpu_icache_walk_i,
    output logic                                                    icache_bpu_walk_ready_o,
    output logic                                                    icache_bpu_walk_resp_valid_o,
    output icache_walk_resp_t                                       icache_bpu_walk_resp_o,
    // snoops
    input  logic                                                    snoop_lookup_valid_i,
    input  line_addr_t                                              snoop_lookup_line_i,
    input  logic                                                    snoop_lookup_invalidate_i,
    output logic                                                    lookup_snoop_result_valid_o,
    output logic                                                    lookup_snoop_held_o,
    // arrays
    output logic                                                    lookup_tag_read_o,
    output logic               [IcacheSetWidth-1:0]                 lookup_tag_read_set_o,
    output line_addr_t                                              lookup_compare_line_o,
    input  logic               [    IcacheWays-1:0]                 arrays_way_hit_i,
    output logic                                                    lookup_invalidate_o,
    output logic                                                    lookup_fence_o,
    output logic                                                    lookup_touch_o,
    output logic               [IcacheWayWidth-1:0]                 lookup_touch_way_o,
    output logic               [               1:0]                 lookup_data_read_o,
    output logic               [    IcacheWays-1:0]                 lookup_data_read_ways_o,
    input  chunk_data_t        [               1:0][IcacheWays-1:0] arrays_data_i,
    // MSHRs
    input  logic                                                    mshr_lookup_alloc_ready_i,
    input  logic               [    IndexWidth-1:0]                 mshr_lookup_alloc_index_i,
    output logic                                                    lookup_mshr_alloc_valid_o,
    output line_addr_t                                              lookup_mshr_alloc_line_o,
    output logic                                                    lookup_mshr_alloc_chunk_o,
    output logic                                                    lookup_mshr_alloc_demand_o,
    output logic                                                    lookup_mshr_alloc_walk_o,
    output logic                                                    lookup_mshr_join_valid_o,
    output logic                                                    lookup_mshr_join_demand_o,
    output logic                                                    lookup_mshr_join_walk_o,
    input  logic                                                    mshr_lookup_hit_i,
    input  logic               [    IndexWidth-1:0]                 mshr_lookup_hit_index_i,
    output logic                                                    lookup_mshr_poison_hit_o,
    output logic                                                    lookup_mshr_poison_all_o,
    input  logic               [     MshrCount-1:0]                 mshr_poison_i,
    input  logic               [     MshrCount-1:0]                 mshr_error_i,
    input  logic               [     MshrCount-1:0][           1:0] mshr_received_i,
    input  chunk_data_t        [     MshrCount-1:0][           1:0] mshr_buffer_i,
    // fill beats and retirement
    input  logic                                                    fill_beat_valid_i,
    input  logic               [    IndexWidth-1:0]                 fill_beat_index_i,
    input  logic                                                    fill_beat_chunk_i,
    input  chunk_data_t                                             fill_beat_data_i,
    input  logic                                                    fill_beat_error_i,
    input  logic                                                    fill_install_force_i,
    input  logic                                                    install_valid_i,
    input  line_addr_t                                              install_line_i,
    output logic                                                    lookup_install_keep_o,
    output logic                                                    lookup_fill_data_lookup_o,
    output logic               [     MshrCount-1:0]                 lookup_fill_pinned_o,
    // events
    output logic                                                    lookup_csr_demand_miss_o
);

  typedef enum logic [1:0] {
    KIND_SNOOP = 2'd0,
    KIND_FETCH = 2'd1,
    KIND_WALK  = 2'd2
  } kind_e;

  // Head of the parked fetch queue. The second entry always waits to replay.
  typedef enum logic [1:0] {
    HEAD_READY   = 2'd0,
    HEAD_ISSUED  = 2'd1,
    HEAD_WAIT    = 2'd2,
    HEAD_BLOCKED = 2'd3
  } head_state_e;

  typedef enum logic [2:0] {
    WALK_IDLE    = 3'd0,
    WALK_ISSUE   = 3'd1,
    WALK_LOOKUP  = 3'd2,
    WALK_ARRAY   = 3'd3,
    WALK_WAIT    = 3'd4,
    WALK_BLOCKED = 3'd5
  } walk_state_e;

  localparam int unsigned ParkDepth = 2;

  function automatic logic [IcacheWayWidth-1:0] way_encode(logic [IcacheWays-1:0] onehot);
    logic [IcacheWayWidth-1:0] result;
    result = '0;
    for (int unsigned way = 0; way < IcacheWays; way++) begin
      if (onehot[way]) begin
        result = result | IcacheWayWidth'(way);
      end
    end
    return result;
  endfunction

  // READY ENABLE
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // STATE DECLARATIONS
  logic                                  fence;
  logic                                  kill;
  logic             [               1:0] park_count_q;
  chunk_addr_t      [     ParkDepth-1:0] park_addr_q;
  head_state_e                           head_state_q;
  logic             [    IndexWidth-1:0] head_index_q;
  walk_state_e                           walk_state_q;
  icache_walk_req_t                      walk_req_q;
  logic             [    IndexWidth-1:0] walk_index_q;
  logic             [               1:0] walk_sent_q;
  logic             [IcacheWayWidth-1:0] walk_way_q;
  logic                                  memo_valid_q;
  line_addr_t                            memo_line_q;
  logic             [IcacheWayWidth-1:0] memo_way_q;

  assign fence = be_icache_redirect_valid_i && (be_icache_redirect_i.cause == CAUSE_FENCE_I);
  assign kill  = fetch_icache_kill_i;

  // FIRST STAGE ARBITRATION
  // Snoops always win. A pending install keeps data-reading lookups out for
  // one cycle, so the install finds the macros free.
  logic       head_replay;
  logic       fetch_accept;
  logic       walk_issue;
  logic       l0_valid;
  kind_e      l0_kind;
  line_addr_t l0_line;
  logic       l0_chunk;
  logic       l0_replay;
  logic       l0_memo;

  assign icache_fetch_req_ready_o = enable_q && (park_count_q == '0) && !snoop_lookup_valid_i &&
      !fill_install_force_i;
  assign fetch_accept = fetch_icache_req_valid_i && icache_fetch_req_ready_o;
  assign head_replay = (park_count_q != '0) && (head_state_q == HEAD_READY) &&
      !snoop_lookup_valid_i && !fill_install_force_i && !kill;
  assign walk_issue = (walk_state_q == WALK_ISSUE) && !snoop_lookup_valid_i &&
      !fill_install_force_i && !fetch_accept && !head_replay;

  always_comb begin
    l0_valid  = 1'b0;
    l0_kind   = KIND_SNOOP;
    l0_line   = snoop_lookup_line_i;
    l0_chunk  = 1'b0;
    l0_replay = 1'b0;
    l0_memo   = 1'b0;
    if (snoop_lookup_valid_i) begin
      l0_valid = 1'b1;
    end else if (head_replay) begin
      l0_valid  = 1'b1;
      l0_kind   = KIND_FETCH;
      l0_line   = park_addr_q[0][ChunkAddrWidth-1:1];
      l0_chunk  = park_addr_q[0][0];
      l0_replay = 1'b1;
    end else if (fetch_accept) begin
      l0_valid = !kill;
      l0_kind = KIND_FETCH;
      l0_line = fetch_icache_req_i.addr[ChunkAddrWidth-1:1];
      l0_chunk = fetch_icache_req_i.addr[0];
      // A same-cycle install into the memo set may replace the memo way.
      l0_memo  = memo_valid_q && (memo_line_q == l0_line) &&
          !(install_valid_i && (install_line_i[IcacheSetWidth-1:0] ==
                                memo_line_q[IcacheSetWidth-1:0]));
    end else if (walk_issue) begin
      l0_valid = 1'b1;
      l0_kind  = KIND_WALK;
      l0_line  = walk_req_q.line;
    end
  end

  assign lookup_tag_read_o         = l0_valid && !l0_memo;
  assign lookup_tag_read_set_o     = l0_line[IcacheSetWidth-1:0];
  assign lookup_fill_data_lookup_o = l0_valid && (l0_kind != KIND_SNOOP);

  // SECOND STAGE REGISTERS
  logic                            l1_valid_q;
  kind_e                           l1_kind_q;
  line_addr_t                      l1_line_q;
  logic                            l1_chunk_q;
  logic                            l1_replay_q;
  logic                            l1_memo_q;
  logic       [IcacheWayWidth-1:0] l1_memo_way_q;
  logic                            l1_invalidate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q      <= 1'b0;
      l1_kind_q       <= KIND_SNOOP;
      l1_line_q       <= '0;
      l1_chunk_q      <= 1'b0;
      l1_replay_q     <= 1'b0;
      l1_memo_q       <= 1'b0;
      l1_memo_way_q   <= '0;
      l1_invalidate_q <= 1'b0;
    end else begin
      l1_valid_q <= l0_valid;
      if (l0_valid) begin
        l1_kind_q       <= l0_kind;
        l1_line_q       <= l0_line;
        l1_chunk_q      <= l0_chunk;
        l1_replay_q     <= l0_replay;
        l1_memo_q       <= l0_memo;
        l1_memo_way_q   <= memo_way_q;
        l1_invalidate_q <= snoop_lookup_invalidate_i;
      end
    end
  end

  // SECOND STAGE COMPARE
  logic [    IcacheWays-1:0] way_hit;
  logic                      array_hit;
  logic [IcacheWayWidth-1:0] hit_way;
  logic                      entry_hit;
  logic                      entry_poison;
  logic                      entry_error;
  logic [               1:0] entry_received;
  logic                      entry_usable;
  logic                      can_alloc;

  assign lookup_compare_line_o = l1_line_q;
  assign way_hit = l1_memo_q ? IcacheWays'(1) << l1_memo_way_q : arrays_way_hit_i;
  assign array_hit = |way_hit;
  assign hit_way = way_encode(way_hit);
  assign entry_hit = mshr_lookup_hit_i;
  assign entry_poison = mshr_poison_i[mshr_lookup_hit_index_i];
  assign entry_error = mshr_error_i[mshr_lookup_hit_index_i];
  assign entry_received = mshr_received_i[mshr_lookup_hit_index_i];
  assign entry_usable = entry_hit && !entry_poison;
  assign can_alloc = mshr_lookup_alloc_ready_i;

  // SNOOP RESULT
  logic snoop_l1;
  logic snoop_kill_l1;

  assign snoop_l1                    = l1_valid_q && (l1_kind_q == KIND_SNOOP);
  assign snoop_kill_l1               = snoop_l1 && l1_invalidate_q;
  assign lookup_snoop_result_valid_o = snoop_l1;
  assign lookup_snoop_held_o         = array_hit || entry_usable;
  assign lookup_invalidate_o         = snoop_kill_l1;
  assign lookup_fence_o              = fence;
  assign lookup_mshr_poison_hit_o    = snoop_kill_l1;
  assign lookup_mshr_poison_all_o    = fence;
  assign lookup_install_keep_o       = !fence && !(snoop_kill_l1 && (l1_line_q == install_line_i));

  // FETCH OUTCOME
  logic fetch_l1;
  logic fetch_queue;
  logic fetch_array;
  logic fetch_buffer;
  logic fetch_wait;
  logic fetch_alloc;
  logic fetch_block;

  // A fetch behind a parked one parks too, to keep responses in order.
  assign fetch_l1 = l1_valid_q && (l1_kind_q == KIND_FETCH) && !kill;
  assign fetch_queue = fetch_l1 && !l1_replay_q && (park_count_q != '0);
  assign fetch_array = fetch_l1 && !fetch_queue && array_hit;
  assign fetch_buffer = fetch_l1 && !fetch_queue && !array_hit && entry_usable &&
      entry_received[l1_chunk_q];
  assign fetch_wait   = fetch_l1 && !fetch_queue && !array_hit && entry_usable &&
      !entry_received[l1_chunk_q];
  assign fetch_alloc = fetch_l1 && !fetch_queue && !array_hit && !entry_hit && can_alloc;
  assign fetch_block  = fetch_l1 && !fetch_queue && !array_hit &&
      ((entry_hit && entry_poison) || (!entry_hit && !can_alloc));

  assign lookup_csr_demand_miss_o = fetch_alloc;

  // WALK OUTCOME
  logic walk_l1;
  logic walk_array;
  logic walk_join;
  logic walk_alloc;
  logic walk_block;

  assign walk_l1 = l1_valid_q && (l1_kind_q == KIND_WALK);
  assign walk_array = walk_l1 && array_hit;
  assign walk_join = walk_l1 && !array_hit && entry_usable;
  assign walk_alloc = walk_l1 && !array_hit && !entry_hit && can_alloc;
  assign walk_block = walk_l1 && !array_hit &&
      ((entry_hit && entry_poison) || (!entry_hit && !can_alloc));

  // MSHR REQUESTS
  assign lookup_mshr_alloc_valid_o = fetch_alloc || walk_alloc;
  assign lookup_mshr_alloc_line_o = l1_line_q;
  assign lookup_mshr_alloc_chunk_o = fetch_alloc ? l1_chunk_q : 1'b0;
  assign lookup_mshr_alloc_demand_o = fetch_alloc;
  assign lookup_mshr_alloc_walk_o = walk_alloc;
  assign lookup_mshr_join_valid_o = fetch_buffer || fetch_wait || walk_join;
  assign lookup_mshr_join_demand_o = fetch_buffer || fetch_wait;
  assign lookup_mshr_join_walk_o = walk_join;

  // ARRAY READS AND PLRU
  assign lookup_data_read_o[0] = (fetch_array && !l1_chunk_q) || walk_array;
  assign lookup_data_read_o[1] = (fetch_array && l1_chunk_q) || walk_array;
  assign lookup_data_read_ways_o = way_hit;
  assign lookup_touch_o = fetch_array;
  assign lookup_touch_way_o = hit_way;

  // LINE MEMO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memo_valid_q <= 1'b0;
      memo_line_q  <= '0;
      memo_way_q   <= '0;
    end else begin
      if (be_icache_redirect_valid_i || kill ||
          (snoop_kill_l1 && (l1_line_q == memo_line_q)) ||
          (install_valid_i && (install_line_i[IcacheSetWidth-1:0] ==
                               memo_line_q[IcacheSetWidth-1:0]))) begin
        memo_valid_q <= 1'b0;
      end else if (fetch_array && !l1_memo_q) begin
        memo_valid_q <= 1'b1;
        memo_line_q  <= l1_line_q;
        memo_way_q   <= hit_way;
      end
    end
  end

  // PARKED FETCH QUEUE
  logic              head_waiting;
  logic              head_from_beat;
  logic              head_from_buffer;
  logic              head_serve;
  logic              head_l1;
  logic              park_pop;
  logic              park_push;
  logic        [1:0] count_after_pop;
  head_state_e       push_state;

  assign head_waiting = (park_count_q != '0) && (head_state_q == HEAD_WAIT);
  assign head_from_buffer = head_waiting && mshr_received_i[head_index_q][park_addr_q[0][0]];
  assign head_from_beat = head_waiting && fill_beat_valid_i &&
      (fill_beat_index_i == head_index_q) && (fill_beat_chunk_i == park_addr_q[0][0]);
  assign head_serve = (head_from_buffer || head_from_beat) && !kill;
  assign head_l1 = fetch_l1 && l1_replay_q;

  assign park_pop = head_serve || (head_l1 && (fetch_array || fetch_buffer));
  assign park_push = fetch_queue || (fetch_l1 && !l1_replay_q && (fetch_wait || fetch_alloc ||
                                                                  fetch_block));
  assign count_after_pop = park_count_q - 2'(park_pop);
  assign push_state = fetch_queue ? HEAD_READY : (fetch_block ? HEAD_BLOCKED : HEAD_WAIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_count_q <= '0;
      park_addr_q  <= '0;
      head_state_q <= HEAD_READY;
      head_index_q <= '0;
    end else if (kill) begin
      park_count_q <= '0;
      head_state_q <= HEAD_READY;
    end else begin
      park_count_q <= count_after_pop + 2'(park_push);
      if (park_pop) begin
        park_addr_q[0] <= park_addr_q[1];
        head_state_q   <= HEAD_READY;
      end
      if (park_push) begin
        park_addr_q[count_after_pop[0]] <= {l1_line_q, l1_chunk_q};
        if (count_after_pop == '0) begin
          head_state_q <= push_state;
          head_index_q <= fetch_alloc ? mshr_lookup_alloc_index_i : mshr_lookup_hit_index_i;
        end
      end
      if (head_replay) begin
        head_state_q <= HEAD_ISSUED;
      end else if (head_l1 && (fetch_wait || fetch_alloc)) begin
        head_state_q <= HEAD_WAIT;
        head_index_q <= fetch_alloc ? mshr_lookup_alloc_index_i : mshr_lookup_hit_index_i;
      end else if (head_l1 && fetch_block) begin
        head_state_q <= HEAD_BLOCKED;
      end else if ((head_state_q == HEAD_BLOCKED) && install_valid_i) begin
        head_state_q <= HEAD_READY;
      end
    end
  end

  // FETCH RESPONSE STAGE
  logic                             resp_valid_q;
  logic                             resp_array_q;
  logic                             resp_bank_q;
  logic        [IcacheWayWidth-1:0] resp_way_q;
  chunk_data_t                      resp_data_q;
  logic                             resp_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_array_q <= 1'b0;
      resp_bank_q  <= 1'b0;
      resp_way_q   <= '0;
      resp_error_q <= 1'b0;
    end else begin
      resp_valid_q <= fetch_array || fetch_buffer || head_serve;
      if (fetch_array) begin
        resp_array_q <= 1'b1;
        resp_bank_q  <= l1_chunk_q;
        resp_way_q   <= hit_way;
        resp_error_q <= 1'b0;
      end else if (fetch_buffer) begin
        resp_array_q <= 1'b0;
        resp_error_q <= entry_error;
      end else if (head_serve) begin
        resp_array_q <= 1'b0;
        resp_error_q <= mshr_error_i[head_index_q] || (head_from_beat && fill_beat_error_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_buffer) begin
      resp_data_q <= mshr_buffer_i[mshr_lookup_hit_index_i][l1_chunk_q];
    end else if (head_serve) begin
      resp_data_q <= head_from_beat ? fill_beat_data_i
                                    : mshr_buffer_i[head_index_q][park_addr_q[0][0]];
    end
  end

  assign icache_fetch_resp_valid_o = resp_valid_q && !kill;
  assign icache_fetch_resp_o.data = resp_array_q ? arrays_data_i[resp_bank_q][resp_way_q]
                                                 : resp_data_q;
  assign icache_fetch_resp_o.error = resp_error_q;

  // WALK STATE
  logic walk_from_beat;
  logic walk_send;
  logic walk_send_chunk;
  logic walk_buffer_ready;

  assign icache_bpu_walk_ready_o = enable_q && (walk_state_q == WALK_IDLE);

  // A beat arriving now goes out first, a chunk already buffered next.
  always_comb begin
    walk_from_beat    = (walk_state_q == WALK_WAIT) && fill_beat_valid_i &&
        (fill_beat_index_i == walk_index_q) && !walk_sent_q[fill_beat_chunk_i];
    walk_buffer_ready = 1'b0;
    walk_send_chunk = fill_beat_chunk_i;
    if (!walk_from_beat) begin
      if (!walk_sent_q[0] && mshr_received_i[walk_index_q][0]) begin
        walk_buffer_ready = 1'b1;
        walk_send_chunk   = 1'b0;
      end else if (!walk_sent_q[1] && mshr_received_i[walk_index_q][1]) begin
        walk_buffer_ready = 1'b1;
        walk_send_chunk   = 1'b1;
      end
    end
    walk_send = walk_from_beat || ((walk_state_q == WALK_WAIT) && walk_buffer_ready);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WALK_IDLE;
      walk_req_q   <= '0;
      walk_index_q <= '0;
      walk_sent_q  <= '0;
      walk_way_q   <= '0;
    end else begin
      unique case (walk_state_q)
        WALK_IDLE: begin
          if (bpu_icache_walk_valid_i && icache_bpu_walk_ready_o) begin
            walk_state_q <= WALK_ISSUE;
            walk_req_q   <= bpu_icache_walk_i;
          end
        end
        WALK_ISSUE: begin
          if (walk_issue) begin
            walk_state_q <= WALK_LOOKUP;
          end
        end
        WALK_LOOKUP: begin
          walk_sent_q <= '0;
          walk_way_q  <= hit_way;
          if (walk_array) begin
            walk_state_q <= WALK_ARRAY;
          end else if (walk_join || walk_alloc) begin
            walk_state_q <= WALK_WAIT;
            walk_index_q <= walk_alloc ? mshr_lookup_alloc_index_i : mshr_lookup_hit_index_i;
          end else if (walk_block) begin
            walk_state_q <= WALK_BLOCKED;
          end
        end
        WALK_ARRAY: begin
          walk_state_q <= WALK_IDLE;
        end
        WALK_WAIT: begin
          if (walk_send) begin
            walk_sent_q[walk_send_chunk] <= 1'b1;
            if (walk_sent_q[!walk_send_chunk]) begin
              walk_state_q <= WALK_IDLE;
            end
          end
        end
        WALK_BLOCKED: begin
          if (install_valid_i) begin
            walk_state_q <= WALK_ISSUE;
          end
        end
        default: walk_state_q <= WALK_IDLE;
      endcase
    end
  end

  // WALK RESPONSES
  // An array hit answers chunk 0 from the macro and chunk 1 one cycle later
  // from a register, because the bank 1 macro can be read again meanwhile.
  logic                         wresp_valid_q;
  logic                         wresp_chunk_q;
  logic                         wresp_error_q;
  chunk_data_t                  wresp_data_q;
  logic        [IndexWidth-1:0] walk_send_index;

  assign walk_send_index = walk_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wresp_valid_q <= 1'b0;
      wresp_chunk_q <= 1'b0;
      wresp_error_q <= 1'b0;
    end else begin
      wresp_valid_q <= (walk_state_q == WALK_ARRAY) || walk_send;
      if (walk_state_q == WALK_ARRAY) begin
        wresp_chunk_q <= 1'b1;
        wresp_error_q <= 1'b0;
      end else if (walk_send) begin
        wresp_chunk_q <= walk_send_chunk;
        wresp_error_q <= mshr_error_i[walk_send_index] || (walk_from_beat && fill_beat_error_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_state_q == WALK_ARRAY) begin
      wresp_data_q <= arrays_data_i[1][walk_way_q];
    end else if (walk_send) begin
      wresp_data_q <= walk_from_beat ? fill_beat_data_i
                                     : mshr_buffer_i[walk_send_index][walk_send_chunk];
    end
  end

  always_comb begin
    icache_bpu_walk_resp_valid_o   = (walk_state_q == WALK_ARRAY) || wresp_valid_q;
    icache_bpu_walk_resp_o.walk_id = walk_req_q.walk_id;
    if (walk_state_q == WALK_ARRAY) begin
      icache_bpu_walk_resp_o.data  = arrays_data_i[0][walk_way_q];
      icache_bpu_walk_resp_o.chunk = 1'b0;
      icache_bpu_walk_resp_o.error = 1'b0;
    end else begin
      icache_bpu_walk_resp_o.data  = wresp_data_q;
      icache_bpu_walk_resp_o.chunk = wresp_chunk_q;
      icache_bpu_walk_resp_o.error = wresp_error_q;
    end
  end

  // PINNED ENTRIES
  // An entry that still owes data to a parked fetch or a walk does not retire.
  always_comb begin
    lookup_fill_pinned_o = '0;
    if (head_waiting) begin
      lookup_fill_pinned_o[head_index_q] = 1'b1;
    end
    if (walk_state_q == WALK_WAIT) begin
      lookup_fill_pinned_o[walk_index_q] = 1'b1;
    end
  end

endmodule
