// Protocol and invariant assertions for the instruction cache.
module sav_icache_checker
  import sav_pkg::*;
#(
    parameter  int unsigned MshrCount  = DefaultMshrCount,
    parameter  int unsigned PbLines    = DefaultPbLines,
    parameter  int unsigned SetWidth   = IcacheSetWidth,
    parameter  int unsigned FtqDepth   = DefaultFtqDepth,
    localparam int unsigned Sets       = 1 << SetWidth,
    localparam int unsigned TagWidth   = LineAddrWidth - SetWidth,
    localparam int unsigned IndexWidth = (MshrCount > 1) ? $clog2(MshrCount) : 1,
    localparam int unsigned SlotWidth  = (PbLines > 1) ? $clog2(PbLines) : 1,
    localparam int unsigned CountWidth = $clog2(MshrCount + 1)
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    // ACE
    input logic                                                   icache_ace_ar_valid_o,
    input ace_ar_t                                                icache_ace_ar_o,
    input logic                                                   ace_icache_ar_ready_i,
    input logic                                                   ace_icache_r_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input ace_r_t                                                 ace_icache_r_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                   icache_ace_r_ready_o,
    input logic                                                   ace_icache_ac_valid_i,
    input ace_ac_t                                                ace_icache_ac_i,
    input logic                                                   icache_ace_ac_ready_o,
    input logic                                                   icache_ace_cr_valid_o,
    input ace_cr_t                                                icache_ace_cr_o,
    input logic                                                   ace_icache_cr_ready_i,
    // lookup pipeline
    input line_addr_t                                             lookup_compare_line,
    input logic              [               1:0]                 lookup_data_read,
    input logic                                                   lookup_mshr_join_valid,
    input logic                                                   lookup_pb_promote,
    input logic              [     SlotWidth-1:0]                 lookup_pb_slot,
    input logic                                                   lookup_walk_result,
    input logic              [               1:0]                 lookup_walk_have,
    input logic                                                   lookup_mshr_alloc_valid,
    input line_addr_t                                             lookup_mshr_alloc_line,
    input logic                                                   lookup_snoop_result_valid,
    input line_addr_t                                             snoop_lookup_line,
    input logic                                                   snoop_lookup_invalidate,
    // arrays and MSHRs
    input logic              [          Sets-1:0][IcacheWays-1:0] arrays_valid,
    input logic                                                   install_write,
    input line_addr_t                                             install_line,
    input logic              [IcacheWayWidth-1:0]                 install_way,
    input logic              [     MshrCount-1:0]                 mshr_valid,
    input line_addr_t        [     MshrCount-1:0]                 mshr_line,
    input logic              [     MshrCount-1:0][           1:0] mshr_received,
    input logic              [     MshrCount-1:0]                 mshr_chunk,
    input logic              [       PbLines-1:0]                 pb_valid,
    input line_addr_t        [       PbLines-1:0]                 pb_line,
    input logic              [       PbLines-1:0]                 pb_promote,
    input logic                                                   fill_move_valid,
    input logic                                                   fill_move_pb,
    input logic              [    IndexWidth-1:0]                 fill_move_index,
    // retirement order and AR queue of the fill path
    input logic                                                   lookup_fill_busy,
    input logic                                                   fill_lookup_force,
    input logic              [     MshrCount-1:0][IndexWidth-1:0] fill_order,
    input logic              [    IndexWidth-1:0]                 fill_order_head,
    input logic              [    IndexWidth-1:0]                 fill_order_tail,
    input logic              [    CountWidth-1:0]                 fill_order_count,
    input logic                                                   fill_pick_valid,
    input logic                                                   fill_pick_pb,
    input logic              [    IndexWidth-1:0]                 fill_pick_index,
    input logic              [     SlotWidth-1:0]                 fill_pick_slot,
    input logic              [     MshrCount-1:0]                 fill_ar_pending,
    // prefetch probes and PB capacity
    input logic                                                   be_icache_redirect_valid_i,
    input logic                                                   fetch_icache_kill_i,
    input logic                                                   icache_pfe_probe_ready_o,
    input logic                                                   icache_pfe_pb_full_o,
    input logic                                                   icache_pfe_demand_miss_o,
    input logic                                                   lookup_demand_miss,
    input logic              [               1:0]                 lookup_probes,
    input logic              [       PbLines-1:0]                 pb_unread,
    // blocks that listed unread lines, and the fetch pointer
    input block_id_t                                              ftq_icache_fetch_id_i,
    input block_id_t                                              lookup_read_id,
    input logic                                                   lookup_fetchq_push,
    input block_id_t         [       PbLines-1:0]                 pb_block,
    input logic              [     MshrCount-1:0]                 mshr_fresh,
    input block_id_t         [     MshrCount-1:0]                 mshr_block,
    input logic              [               1:0]                 retry_fresh,
    input block_id_t         [               1:0]                 retry_block,
    // probe second stage and retry queue
    input logic              [     MshrCount-1:0]                 mshr_poison,
    input logic                                                   probe_valid,
    input line_addr_t                                             probe_line,
    input logic              [               1:0]                 retry_valid,
    input line_addr_t        [               1:0]                 retry_line,
    // probe age
    input logic                                                   probe_waiting,
    input logic                                                   probe_lost,
    input logic                                                   probe_issue,
    // fetch request register
    input logic                                                   fetch_icache_req_valid_i,
    input icache_fetch_req_t                                      fetch_icache_req_i,
    input logic                                                   icache_fetch_req_ready_o,
    input logic              [               1:0]                 request_valid,
    input chunk_addr_t       [               1:0]                 request_addr,
    input logic                                                   request_pop
);

  localparam int unsigned SnoopBound = 12;
  localparam int unsigned SnoopSpacing = 4;
  localparam int unsigned RetireBound = 40;
  localparam int unsigned ProbeLosses = 8;
  localparam int unsigned CounterWidth = 8;

  typedef logic [TagWidth-1:0] tag_t;

  // HANDSHAKE HELPERS
  logic    ar_stall_q;
  ace_ar_t ar_held_q;
  logic    cr_stall_q;
  ace_cr_t cr_held_q;
  logic    ac_stall_q;
  ace_ac_t ac_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stall_q <= 1'b0;
      ar_held_q  <= '0;
      cr_stall_q <= 1'b0;
      cr_held_q  <= '0;
      ac_stall_q <= 1'b0;
      ac_held_q  <= '0;
    end else begin
      ar_stall_q <= icache_ace_ar_valid_o && !ace_icache_ar_ready_i;
      ar_held_q  <= icache_ace_ar_o;
      cr_stall_q <= icache_ace_cr_valid_o && !ace_icache_cr_ready_i;
      cr_held_q  <= icache_ace_cr_o;
      ac_stall_q <= ace_icache_ac_valid_i && !icache_ace_ac_ready_o;
      ac_held_q  <= ace_icache_ac_i;
    end
  end

  // SNOOP HELPERS
  logic                    snoop_open_q;
  logic [CounterWidth-1:0] snoop_age_q;
  logic [CounterWidth-1:0] ac_gap_q;
  logic                    ac_fire;
  logic                    cr_fire;

  assign ac_fire = ace_icache_ac_valid_i && icache_ace_ac_ready_o;
  assign cr_fire = icache_ace_cr_valid_o && ace_icache_cr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_open_q <= 1'b0;
      snoop_age_q  <= '0;
      ac_gap_q     <= CounterWidth'(SnoopSpacing);
    end else begin
      if (ac_fire) begin
        snoop_open_q <= 1'b1;
        snoop_age_q  <= '0;
      end else if (icache_ace_cr_valid_o) begin
        snoop_open_q <= 1'b0;
      end else if (snoop_open_q && (snoop_age_q != '1)) begin
        snoop_age_q <= snoop_age_q + 1'b1;
      end
      if (ac_fire) begin
        ac_gap_q <= 8'd1;
      end else if (ac_gap_q != '1) begin
        ac_gap_q <= ac_gap_q + 1'b1;
      end
    end
  end

  // INVALIDATED LINE HELPER
  // The line of the last answered invalidating snoop stays armed until a
  // new miss allocates it again, and a lookup issued while armed must not
  // hit it. An allocation after the snoop lookup sends its AR after the AC
  // handshake, so it is fresh and the line does not arm.
  logic       armed_q;
  logic       armed_issue_q;
  line_addr_t armed_line_q;
  logic       fresh_q;
  logic       lookup_hit;
  logic       fresh_alloc;

  assign lookup_hit  = (|lookup_data_read) || lookup_mshr_join_valid || lookup_pb_promote ||
      (lookup_walk_result && (lookup_walk_have == 2'b11));
  assign fresh_alloc = lookup_mshr_alloc_valid && (lookup_mshr_alloc_line == snoop_lookup_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      armed_issue_q <= 1'b0;
      armed_line_q  <= '0;
      fresh_q       <= 1'b0;
    end else begin
      armed_issue_q <= armed_q;
      if (lookup_snoop_result_valid) begin
        fresh_q <= 1'b0;
      end else if (fresh_alloc) begin
        fresh_q <= 1'b1;
      end
      if (cr_fire && snoop_lookup_invalidate) begin
        armed_q      <= !fresh_q && !fresh_alloc;
        armed_line_q <= snoop_lookup_line;
      end else if (lookup_mshr_alloc_valid && (lookup_mshr_alloc_line == armed_line_q)) begin
        armed_q <= 1'b0;
      end
    end
  end

  // SHADOW TAGS AND RETIREMENT HELPERS
  tag_t [     Sets-1:0][  IcacheWays-1:0] shadow_tag_q;
  logic [MshrCount-1:0][CounterWidth-1:0] retire_age_q;
  logic                                   holder_ok;
  logic                                   retire_ok;

  always_ff @(posedge clk_i) begin
    if (install_write) begin
      shadow_tag_q[install_line[SetWidth-1:0]][install_way] <=
          install_line[LineAddrWidth-1:SetWidth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_age_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MshrCount; entry++) begin
        if (!mshr_valid[entry] || !(&mshr_received[entry])) begin
          retire_age_q[entry] <= '0;
        end else if (retire_age_q[entry] != '1) begin
          retire_age_q[entry] <= retire_age_q[entry] + 1'b1;
        end
      end
    end
  end

  function automatic logic in_array(line_addr_t line);
    logic found;
    found = 1'b0;
    for (int unsigned way = 0; way < IcacheWays; way++) begin
      if (arrays_valid[line[SetWidth-1:0]][way] &&
          (shadow_tag_q[line[SetWidth-1:0]][way] == line[LineAddrWidth-1:SetWidth])) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  always_comb begin
    holder_ok = 1'b1;
    retire_ok = 1'b1;
    for (int unsigned slot = 0; slot < PbLines; slot++) begin
      if (pb_valid[slot]) begin
        if (in_array(pb_line[slot])) begin
          holder_ok = 1'b0;
        end
        for (int unsigned entry = 0; entry < MshrCount; entry++) begin
          if (mshr_valid[entry] && (mshr_line[entry] == pb_line[slot])) begin
            holder_ok = 1'b0;
          end
        end
        for (int unsigned other = slot + 1; other < PbLines; other++) begin
          if (pb_valid[other] && (pb_line[other] == pb_line[slot])) begin
            holder_ok = 1'b0;
          end
        end
      end
    end
    for (int unsigned entry = 0; entry < MshrCount; entry++) begin
      if (mshr_valid[entry]) begin
        if (in_array(mshr_line[entry])) begin
          holder_ok = 1'b0;
        end
        for (int unsigned other = entry + 1; other < MshrCount; other++) begin
          if (mshr_valid[other] && (mshr_line[other] == mshr_line[entry])) begin
            holder_ok = 1'b0;
          end
        end
      end
      if (retire_age_q[entry] > CounterWidth'(RetireBound)) begin
        retire_ok = 1'b0;
      end
    end
  end

  // READ HELPERS
  // A read is open from its AR handshake to its RLAST handshake. The MSHR of
  // an open read holds exactly the beats seen, the first being the requested
  // chunk, and has no AR left to send.
  logic [MshrCount-1:0] read_open_q;
  logic [MshrCount-1:0] read_second_q;
  logic                 read_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q   <= '0;
      read_second_q <= '0;
    end else begin
      if (icache_ace_ar_valid_o && ace_icache_ar_ready_i) begin
        read_open_q[IndexWidth'(icache_ace_ar_o.id)]   <= 1'b1;
        read_second_q[IndexWidth'(icache_ace_ar_o.id)] <= 1'b0;
      end
      if (ace_icache_r_valid_i && icache_ace_r_ready_o) begin
        read_second_q[IndexWidth'(ace_icache_r_i.id)] <= 1'b1;
        if (read_second_q[IndexWidth'(ace_icache_r_i.id)]) begin
          read_open_q[IndexWidth'(ace_icache_r_i.id)] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    read_ok = 1'b1;
    for (int unsigned entry = 0; entry < MshrCount; entry++) begin
      if (read_open_q[entry]) begin
        if (!mshr_valid[entry] || fill_ar_pending[entry] ||
            (icache_ace_ar_valid_o && (32'(icache_ace_ar_o.id) == entry))) begin
          read_ok = 1'b0;
        end
        if (mshr_received[entry] != (read_second_q[entry] ? (2'b01 << mshr_chunk[entry]) : 2'b00))
        begin
          read_ok = 1'b0;
        end
      end
    end
  end

  // RETIREMENT ORDER HELPERS
  // Every complete MSHR is the picked move or sits in the retirement order,
  // exactly once. A pick moves within two cycles, and in the cycle after a
  // forced one, so an entry at order position p moves within 2p + 4 cycles.
  // These invariants make the retirement bound inductive.
  localparam int unsigned WaitBound = 2 * MshrCount + 2;

  logic                    force_q;
  logic [   MshrCount-1:0] complete;
  logic [  CountWidth-1:0] complete_count;
  logic                    pick_mshr;
  logic                    pick_live;
  logic [CounterWidth-1:0] pick_wait;
  logic                    order_ok;
  logic                    wait_ok;
  logic                    ar_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q <= 1'b0;
    end else begin
      force_q <= fill_lookup_force;
    end
  end

  assign pick_mshr = fill_pick_valid && !fill_pick_pb;
  assign pick_live = fill_pick_valid && (fill_pick_pb ?
      (pb_valid[fill_pick_slot] && pb_promote[fill_pick_slot]) : mshr_valid[fill_pick_index]);
  assign pick_wait = (pick_live && !force_q) ? CounterWidth'(2) : CounterWidth'(1);

  function automatic logic [IndexWidth-1:0] order_slot(int unsigned position);
    int unsigned slot;
    slot = 32'(fill_order_head) + position;
    return IndexWidth'((slot >= MshrCount) ? slot - MshrCount : slot);
  endfunction

  always_comb begin
    logic [IndexWidth-1:0] entry;
    complete_count = '0;
    for (int unsigned index = 0; index < MshrCount; index++) begin
      complete[index] = mshr_valid[index] && (&mshr_received[index]);
      complete_count  = complete_count + CountWidth'(complete[index]);
    end

    // Count, head and tail agree, and the complete entries are the queued ones plus the pick.
    order_ok = (32'(fill_order_count) <= MshrCount) && (32'(fill_order_head) < MshrCount) &&
        (fill_order_tail == order_slot(32'(fill_order_count))) &&
        (32'(complete_count) == 32'(fill_order_count) + 32'(pick_mshr));
    if (pick_mshr && (!complete[fill_pick_index] ||
        (32'(retire_age_q[fill_pick_index]) + 32'(pick_wait) > WaitBound))) begin
      order_ok = 1'b0;
    end

    // Each queued entry is complete, not the pick, queued once and young enough.
    for (int unsigned position = 0; position < MshrCount; position++) begin
      entry = fill_order[order_slot(position)];
      if (position < 32'(fill_order_count)) begin
        if (!complete[entry] || (pick_mshr && (fill_pick_index == entry)) ||
            (32'(retire_age_q[entry]) + 32'(pick_wait) + 2 * (position + 1) > WaitBound)) begin
          order_ok = 1'b0;
        end
        for (int unsigned later = position + 1; later < MshrCount; later++) begin
          if ((later < 32'(fill_order_count)) && (fill_order[order_slot(later)] == entry)) begin
            order_ok = 1'b0;
          end
        end
      end
    end

    wait_ok = 1'b1;
    for (int unsigned index = 0; index < MshrCount; index++) begin
      if (mshr_valid[index] ? (!complete[index] && (retire_age_q[index] != '0)) :
          (retire_age_q[index] > CounterWidth'(WaitBound))) begin
        wait_ok = 1'b0;
      end
    end
  end

  // An AR, sent or queued, belongs to a valid entry that has no beat yet.
  always_comb begin
    ar_ok = 1'b1;
    if (icache_ace_ar_valid_o) begin
      if (32'(icache_ace_ar_o.id) >= MshrCount) begin
        ar_ok = 1'b0;
      end else if (!mshr_valid[IndexWidth'(icache_ace_ar_o.id)] ||
          (mshr_received[IndexWidth'(icache_ace_ar_o.id)] != '0) ||
          fill_ar_pending[IndexWidth'(icache_ace_ar_o.id)]) begin
        ar_ok = 1'b0;
      end
    end
    for (int unsigned entry = 0; entry < MshrCount; entry++) begin
      if (fill_ar_pending[entry] && (!mshr_valid[entry] || (mshr_received[entry] != '0))) begin
        ar_ok = 1'b0;
      end
    end
  end

  // PB HELPER
  // A PB slot is written only by an insert, so a slot whose line changes
  // while it held an unread prefetch lost that line to a later one.
  logic       [PbLines-1:0] unread_held_q;
  line_addr_t [PbLines-1:0] pb_line_q;
  logic                     pb_all_unread_q;
  logic                     unread_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_held_q   <= '0;
      pb_line_q       <= '0;
      pb_all_unread_q <= 1'b0;
    end else begin
      unread_held_q   <= pb_valid & pb_unread;
      pb_line_q       <= pb_line;
      pb_all_unread_q <= &(pb_valid & pb_unread);
    end
  end

  always_comb begin
    unread_kept = 1'b1;
    for (int unsigned slot = 0; slot < PbLines; slot++) begin
      if (unread_held_q[slot] && (pb_line[slot] != pb_line_q[slot])) begin
        unread_kept = 1'b0;
      end
    end
  end

  // BLOCK MARK HELPER
  // Every holder checks its block against the read pointer in every cycle, so no mark
  // survives the cycle after the read pointer has left its block.
  block_id_t                 read_id_q;
  logic      [  PbLines-1:0] pb_left;
  logic      [MshrCount-1:0] mshr_left;
  logic      [          1:0] retry_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_id_q <= '0;
    end else begin
      read_id_q <= lookup_read_id;
    end
  end

  // READ POINTER HELPER
  // Blocks of the fetch requests taken and not yet looked up, oldest first. A request
  // belongs to the block at the fetch pointer when it is taken, and a kill drops them all.
  localparam int unsigned RequestsInFlight = 3;  // request register and second stage

  block_id_t [RequestsInFlight:0] taken_block_q;
  logic      [               2:0] taken_count_q;
  logic                           request_taken;
  logic                           request_passed;

  assign request_taken = fetch_icache_req_valid_i && icache_fetch_req_ready_o &&
      !fetch_icache_kill_i;
  assign request_passed = (taken_count_q != '0) && fetch_left_block(
      taken_block_q[0], lookup_read_id, FtqDepth
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_count_q <= '0;
      taken_block_q <= '0;
    end else if (fetch_icache_kill_i) begin
      taken_count_q <= '0;
    end else begin
      if (lookup_fetchq_push) begin
        for (int unsigned entry = 0; entry < RequestsInFlight; entry++) begin
          taken_block_q[entry] <= taken_block_q[entry+1];
        end
      end
      if (request_taken) begin
        taken_block_q[2'(taken_count_q-3'(lookup_fetchq_push))] <= ftq_icache_fetch_id_i;
      end
      taken_count_q <= taken_count_q + 3'(request_taken) - 3'(lookup_fetchq_push);
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < PbLines; slot++) begin
      pb_left[slot] = pb_valid[slot] && pb_unread[slot] &&
          fetch_left_block(pb_block[slot], read_id_q, FtqDepth);
    end
    for (int unsigned entry = 0; entry < MshrCount; entry++) begin
      mshr_left[entry] = mshr_valid[entry] && mshr_fresh[entry] &&
          fetch_left_block(mshr_block[entry], read_id_q, FtqDepth);
    end
    for (int unsigned entry = 0; entry < 2; entry++) begin
      retry_left[entry] = retry_valid[entry] && retry_fresh[entry] &&
          fetch_left_block(retry_block[entry], read_id_q, FtqDepth);
    end
  end

  // PROMOTION HELPER
  // A line that fetch has read from the PB is in no other holder until its
  // promotion moves it, so its slot must not take another line before that.
  logic [PbLines-1:0] promote_held_q;
  logic               promote_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promote_held_q <= '0;
    end else begin
      promote_held_q <= pb_valid & (pb_promote |
          ({PbLines{lookup_pb_promote}} & (PbLines'(1) << lookup_pb_slot)));
    end
  end

  always_comb begin
    promote_kept = 1'b1;
    for (int unsigned slot = 0; slot < PbLines; slot++) begin
      if (promote_held_q[slot] && (pb_line[slot] != pb_line_q[slot])) begin
        promote_kept = 1'b0;
      end
    end
  end

  // POISONED PROBE HELPER
  logic       poisoned_probe;
  logic       poisoned_wait_q;
  line_addr_t poisoned_line_q;

  always_comb begin
    poisoned_probe = 1'b0;
    for (int unsigned entry = 0; entry < MshrCount; entry++) begin
      if (probe_valid && mshr_valid[entry] && mshr_poison[entry] &&
          (mshr_line[entry] == probe_line)) begin
        poisoned_probe = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_wait_q <= 1'b0;
      poisoned_line_q <= '0;
    end else begin
      poisoned_wait_q <= poisoned_probe && !be_icache_redirect_valid_i;
      poisoned_line_q <= probe_line;
    end
  end

  // PROBE AGE HELPER
  // Tag reads that a waiting probe has lost in a row to fetch, replays and walks.
  logic [CounterWidth-1:0] probe_losses_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_losses_q <= '0;
    end else if (!probe_waiting || probe_issue || be_icache_redirect_valid_i ||
                 fetch_icache_kill_i) begin
      probe_losses_q <= '0;
    end else if (probe_lost && !(&probe_losses_q)) begin
      probe_losses_q <= probe_losses_q + 1'b1;
    end
  end

  // IMMEDIATE FORM
  // A formal run may leave properties out with FORMAL_SKIP_* defines, so
  // that each proof carries one property.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifndef FORMAL_SKIP_HOLDER
      assert (holder_ok)
      else $error("icache: a line is held twice");
`endif
`ifndef FORMAL_SKIP_SNOOP
      assert (!snoop_open_q || icache_ace_cr_valid_o || (snoop_age_q < CounterWidth'(SnoopBound)))
      else $error("icache: CRVALID later than 12 cycles after the AC handshake");
      assert (!ac_fire || (ac_gap_q >= CounterWidth'(SnoopSpacing)))
      else $error("icache: two AC handshakes within 4 cycles");
`endif
`ifndef FORMAL_SKIP_INVALIDATED
      assert (!(armed_issue_q && armed_q && lookup_hit && (lookup_compare_line == armed_line_q)))
      else $error("icache: hit on a line after its invalidating snoop was answered");
`endif
`ifndef FORMAL_SKIP_RETIRE
      assert (retire_ok)
      else $error("icache: MSHR not retired within 40 cycles of its last beat");
      assert (order_ok)
      else $error("icache: retirement order or wait out of step with the complete MSHRs");
      assert (wait_ok)
      else $error("icache: retirement age of an incomplete or free MSHR out of range");
      assert (ar_ok)
      else $error("icache: AR for an entry that is free or has beats");
      assert (read_ok)
      else $error("icache: MSHR beats differ from the beats of its open read");
      assert (!force_q || !lookup_fill_busy)
      else $error("icache: lookup busy in the cycle after a forced move");
`endif
    end
  end

  // CONCURRENT FORM
  // Formal reads only the immediate form above, so this part is left out
  // when FORMAL is defined.
`ifndef FORMAL
  // AR and CR are driven here, AC and R by the interconnect.
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); ar_valid_stable :
  assert property (ar_stall_q |-> icache_ace_ar_valid_o && (icache_ace_ar_o == ar_held_q));
  cr_valid_stable :
  assert property (cr_stall_q |-> icache_ace_cr_valid_o && (icache_ace_cr_o == cr_held_q));
  ac_valid_stable :
  assert property (ac_stall_q |-> ace_icache_ac_valid_i && (ace_icache_ac_i == ac_held_q));
  r_ready_high :
  assert property (ace_icache_r_valid_i |-> icache_ace_r_ready_o);
  r_id_in_flight :
  assert property (ace_icache_r_valid_i |->
      (32'(ace_icache_r_i.id) < MshrCount) && mshr_valid[IndexWidth'(ace_icache_r_i.id)] &&
      !(&mshr_received[IndexWidth'(ace_icache_r_i.id)]));
  ar_id_in_range :
  assert property (icache_ace_ar_valid_o |-> 32'(icache_ace_ar_o.id) < MshrCount);
  move_entry_valid :
  assert property (fill_move_valid && !fill_move_pb |-> mshr_valid[fill_move_index] &&
      (&mshr_received[fill_move_index]));
  install_owns_macros :
  assert property (install_write |-> lookup_data_read == '0);

  one_holder :
  assert property (holder_ok);
  snoop_bound :
  assert property (ac_fire |-> ##[1:SnoopBound] icache_ace_cr_valid_o);
  snoop_spacing :
  assert property (ac_fire |=> !ac_fire [* SnoopSpacing - 1]);
  no_hit_after_invalidation :
  assert property (armed_issue_q && armed_q && lookup_hit |-> lookup_compare_line != armed_line_q);
  retire_bound :
  assert property (retire_ok);
  retire_order :
  assert property (order_ok);
  retire_wait :
  assert property (wait_ok);
  ar_entry_waiting :
  assert property (ar_ok);
  beats_match_read :
  assert property (read_ok);
  force_frees_lookup :
  assert property (fill_lookup_force |=> !lookup_fill_busy);

  // The fetch request register takes a request only with an entry free, keeps
  // its requests in order until the lookup issues them, and is empty after a
  // kill. Ready is a flop, so it cannot follow the request.
  logic        request_take;
  logic        request_kept_q;
  chunk_addr_t request_taken_q;
  logic        request_stay_q;
  chunk_addr_t request_next_q;

  logic        request_stay;

  assign request_take = fetch_icache_req_valid_i && icache_fetch_req_ready_o;
  assign request_stay = request_valid[0] && !fetch_icache_kill_i && (!request_pop || request_valid[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_kept_q  <= 1'b0;
      request_taken_q <= '0;
      request_stay_q  <= 1'b0;
      request_next_q  <= '0;
    end else begin
      request_kept_q  <= request_take && !fetch_icache_kill_i;
      request_taken_q <= fetch_icache_req_i.addr;
      request_stay_q  <= request_stay;
      request_next_q  <= request_pop ? request_addr[1] : request_addr[0];
    end
  end

  request_ready_room :
  assert property (icache_fetch_req_ready_o |-> !request_valid[1]);
  request_in_order :
  assert property (request_valid[1] |-> request_valid[0]);
  request_pop_valid :
  assert property (request_pop |-> request_valid[0]);
  request_kill_empties :
  assert property (fetch_icache_kill_i |=> request_valid == '0);
  request_taken_kept :
  assert property (request_kept_q |-> request_valid[1] ? (request_addr[1] == request_taken_q) :
      (request_valid[0] && (request_addr[0] == request_taken_q)));
  request_head_kept :
  assert property (request_stay_q |-> request_valid[0] && (request_addr[0] == request_next_q));

  // An accepted probe always finds room in the retry queue, neither an unread
  // prefetched line nor one waiting for promotion is replaced, and the
  // prefetch engine hears of each demand miss one cycle after it.
  probes_in_flight :
  assert property (lookup_probes <= 2'd2);
  probe_ready_room :
  assert property (icache_pfe_probe_ready_o |-> lookup_probes <= 2'd1);
  unread_line_kept :
  assert property (unread_kept);
  promoted_line_kept :
  assert property (promote_kept);
  pb_full_flag :
  assert property (icache_pfe_pb_full_o == pb_all_unread_q);
  demand_miss_pulse :
  assert property (icache_pfe_demand_miss_o == $past(
      lookup_demand_miss && !be_icache_redirect_valid_i
  ));

  // Lines prefetched before a redirect or resteer do not hold the PB-full
  // pause after it, and a waiting probe goes ahead of fetch, replays and walks
  // after losing the tag read to them 8 times.
  pb_full_after_path_change :
  assert property (be_icache_redirect_valid_i || fetch_icache_kill_i |-> ##2 !icache_pfe_pb_full_o);

  // A prefetched line holds no PB slot, MSHR mark or retry mark against the PB-full pause
  // once the read pointer has left the block that it names, even if it left while the line
  // was in flight. The read pointer never passes a fetch request that has not been looked up.
  read_pointer_behind_requests :
  assert property (!request_passed);
  requests_in_flight_bound :
  assert property (taken_count_q <= 3'(RequestsInFlight));
  pb_unread_after_block_left :
  assert property (pb_left == '0);
  mshr_fresh_after_block_left :
  assert property (mshr_left == '0);
  retry_fresh_after_block_left :
  assert property (retry_left == '0);
  probe_losses_bound :
  assert property (probe_losses_q <= CounterWidth'(ProbeLosses));

  // A probe whose line is in a poisoned MSHR waits in the retry queue, unless
  // a redirect empties the queue in that cycle.
  poisoned_probe_waits :
  assert property (poisoned_wait_q |-> (retry_valid[0] && (retry_line[0] == poisoned_line_q)) ||
      (retry_valid[1] && (retry_line[1] == poisoned_line_q)));
`endif

endmodule
