module sav_icache_cover
  import sav_pkg::*;
#(
    parameter  int unsigned MshrCount  = DefaultMshrCount,
    parameter  int unsigned PbLines    = DefaultPbLines,
    parameter  int unsigned FtqDepth   = DefaultFtqDepth,
    localparam int unsigned IndexWidth = (MshrCount > 1) ? $clog2(MshrCount) : 1,
    localparam int unsigned SlotWidth  = (PbLines > 1) ? $clog2(PbLines) : 1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    // ports
    input logic                             be_icache_redirect_valid_i,
    input redirect_t                        be_icache_redirect_i,
    input logic                             fetch_icache_kill_i,
    input block_id_t                        ftq_icache_fetch_id_i,
    input logic                             fetch_icache_req_valid_i,
    input logic                             icache_fetch_req_ready_o,
    input logic                             icache_fetch_resp_valid_o,
    input logic                             pfe_icache_probe_valid_i,
    input logic                             icache_pfe_probe_ready_o,
    input logic                             icache_pfe_pb_full_o,
    input logic                             icache_pfe_demand_miss_o,
    input logic                             ace_icache_ac_valid_i,
    input ace_ac_t                          ace_icache_ac_i,
    input logic                             icache_ace_ac_ready_o,
    input logic                             icache_ace_cr_valid_o,
    input ace_cr_t                          icache_ace_cr_o,
    input logic                             ace_icache_cr_ready_i,
    input logic                             ace_icache_r_valid_i,
    input ace_r_t                           ace_icache_r_i,
    // lookup, second stage
    input logic                             snoop_kill,
    input logic                             snoop_held,
    input logic                             array_hit,
    input logic                             pb_hit,
    input logic                             mshr_hit,
    input logic                             mshr_usable,
    input logic       [IndexWidth-1:0]      mshr_index,
    input logic                             fetch_lookup,
    input logic                             walk_lookup,
    input line_addr_t                       lookup_line,
    input logic                             probe_retry,
    input logic                             retry_issue,
    input logic                             memo_set_install,
    input logic                             snoop_first_stage,
    input logic       [           1:0]      retry_valid,
    input logic                             probe_first,
    input logic                             prefetched_array_hit,
    input logic       [ SlotWidth-1:0]      fetch_pb_slot,
    // probe compares, second stage
    input logic                             lookup_renew,
    input logic                             probe_mshr_hit,
    input logic       [IndexWidth-1:0]      probe_mshr_index,
    input logic                             probe_pb_hit,
    input logic       [ SlotWidth-1:0]      probe_pb_slot,
    input logic       [           1:0]      lookup_probes,
    input logic                             fetch_beat_now,
    // MSHRs, fill and prefetch buffer
    input logic                             lookup_mshr_join_valid,
    input logic       [IndexWidth-1:0]      lookup_mshr_join_index,
    input logic                             lookup_mshr_join_demand,
    input logic                             lookup_mshr_join_walk,
    input logic                             lookup_mshr_alloc_valid,
    input logic                             lookup_mshr_alloc_walk,
    input logic                             lookup_pb_promote,
    input logic                             lookup_fence,
    input logic                             lookup_move_keep,
    input logic       [ MshrCount-1:0]      mshr_valid,
    input logic       [ MshrCount-1:0]      mshr_prefetch,
    input logic       [ MshrCount-1:0]      mshr_fresh,
    input logic       [ MshrCount-1:0]      mshr_demand,
    input logic       [ MshrCount-1:0]      mshr_poison,
    input logic       [ MshrCount-1:0][1:0] mshr_received,
    input logic       [   PbLines-1:0]      pb_valid,
    input logic       [   PbLines-1:0]      pb_unread,
    input block_id_t  [   PbLines-1:0]      pb_block,
    input logic       [   PbLines-1:0]      pb_prefetched,
    input logic       [   PbLines-1:0]      pb_promote,
    input logic                             pb_no_room,
    input logic                             fill_move_valid,
    input logic                             pb_insert,
    input logic                             pb_insert_unread,
    input logic                             fill_move_pb,
    input logic       [IndexWidth-1:0]      fill_move_index,
    input logic                             fill_lookup_force,
    input logic                             install_write,
    input line_addr_t                       move_line
);

  logic cr_fire;
  logic ac_fire;
  logic [MshrCount-1:0] mshr_in_flight;
  logic [MshrCount-1:0] old_path_q;  // prefetch MSHRs that were in flight at a redirect
  logic [4:0] probe_wait_q;  // cycles a probe has been held off, saturating
  logic [MshrCount-1:0] retiring;

  assign retiring = (fill_move_valid && !fill_move_pb) ? (MshrCount'(1) << fill_move_index) : '0;

  assign cr_fire  = icache_ace_cr_valid_o && ace_icache_cr_ready_i;
  assign ac_fire  = ace_icache_ac_valid_i && icache_ace_ac_ready_o;
  for (genvar entry = 0; entry < MshrCount; entry++) begin : g_flight
    assign mshr_in_flight[entry] = mshr_valid[entry] && (mshr_received[entry] != 2'b11);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_path_q   <= '0;
      probe_wait_q <= '0;
    end else begin
      old_path_q <= (old_path_q & mshr_valid & ~retiring) |
          ({MshrCount{be_icache_redirect_valid_i}} & mshr_valid & mshr_prefetch);
      if (!(pfe_icache_probe_valid_i && !icache_pfe_probe_ready_o)) begin
        probe_wait_q <= '0;
      end else if (!(&probe_wait_q)) begin
        probe_wait_q <= probe_wait_q + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // SNOOPS
  snoop_kill_array :
  cover property (snoop_kill && array_hit);
  snoop_kill_pb :
  cover property (snoop_kill && pb_hit);
  snoop_kill_mshr :
  cover property (snoop_kill && mshr_hit);
  snoop_kill_moving :
  cover property (snoop_kill && fill_move_valid && (move_line == lookup_line));
  // The three holders busy in the cycle of an invalidating snoop that hits one of them: a line
  // in flight, a line in the PB, and a chunk going to fetch.
  snoop_kill_triple :
  cover property (snoop_kill && snoop_held && (|mshr_in_flight) && (|pb_valid) &&
                  icache_fetch_resp_valid_o);
  r_error_beat :
  cover property (ace_icache_r_valid_i && ace_icache_r_i.resp[1]);
  snoop_during_fill_beat :
  cover property (snoop_kill && ace_icache_r_valid_i);
  crresp_zero :
  cover property (cr_fire && (icache_ace_cr_o.resp == 5'b00000));
  crresp_is_shared :
  cover property (cr_fire && (icache_ace_cr_o.resp == 5'b01000));
  acsnoop_invalidating :
  cover property (ac_fire && ace_icache_ac_i.snoop inside {AcsnoopReadUnique, AcsnoopCleanInvalid,
                                                         AcsnoopMakeInvalid});
  acsnoop_reading :
  cover property (ac_fire && ace_icache_ac_i.snoop inside {AcsnoopReadOnce, AcsnoopReadClean,
                  AcsnoopReadNotSharedDirty, AcsnoopReadShared, AcsnoopCleanShared});
  acsnoop_other :
  cover property (ac_fire && ace_icache_ac_i.snoop inside {AcsnoopDvmComplete, AcsnoopDvmMessage});
  ac_held_off :
  cover property (ace_icache_ac_valid_i && !icache_ace_ac_ready_o);

  // MERGES AND MSHRS
  join_demand :
  cover property (lookup_mshr_join_valid && lookup_mshr_join_demand);
  join_walk :
  cover property (lookup_mshr_join_valid && lookup_mshr_join_walk);
  join_prefetch_between_beats :
  cover property (lookup_mshr_join_valid && lookup_mshr_join_demand &&
                  mshr_prefetch[lookup_mshr_join_index] &&
                  ($countones(
      mshr_received[lookup_mshr_join_index]
  ) == 1));
  join_walk_between_beats :
  cover property (lookup_mshr_join_valid && lookup_mshr_join_walk && ($countones(
      mshr_received[lookup_mshr_join_index]
  ) == 1));
  join_on_last_beat :
  cover property (fetch_lookup && mshr_usable && fetch_beat_now);
  join_poisoned_waits :
  cover property (fetch_lookup && mshr_hit && !mshr_usable);
  all_mshrs_busy :
  cover property (&mshr_valid);
  poisoned_retire :
  cover property (fill_move_valid && !fill_move_pb && mshr_poison[fill_move_index]);
  walk_miss :
  cover property (lookup_mshr_alloc_valid && lookup_mshr_alloc_walk);
  fetch_held_off :
  cover property (fetch_icache_req_valid_i && !icache_fetch_req_ready_o);

  // FENCE.I
  fence_misses_in_flight :
  cover property (lookup_fence && (|mshr_in_flight));
  fence_prefetch_in_flight :
  cover property (lookup_fence && (|(mshr_in_flight & mshr_prefetch)));
  fence_during_move :
  cover property (lookup_fence && fill_move_valid);
  snoop_cancels_install :
  cover property (fill_move_valid && !fill_move_pb && !lookup_move_keep && !lookup_fence);
  snoop_cancels_promotion :
  cover property (fill_move_valid && fill_move_pb && !lookup_move_keep && !lookup_fence);
  install_waits_for_hit :
  cover property (fill_lookup_force);

  // PREFETCH BUFFER AND PROBES
  pb_hit_promote :
  cover property (lookup_pb_promote);
  pb_all_unread_install :
  cover property (install_write && !fill_move_pb && !mshr_demand[fill_move_index] && pb_no_room);
  pb_full_flag :
  cover property (icache_pfe_pb_full_o);
  probe_held_off :
  cover property (pfe_icache_probe_valid_i && !icache_pfe_probe_ready_o);
  probe_retry_queued :
  cover property (probe_retry);
  probe_retry_two :
  cover property (lookup_probes == 2'd2);
  retry_issue_on_redirect :
  cover property (retry_issue && be_icache_redirect_valid_i);
  probe_held_sixteen_cycles :
  cover property (probe_wait_q == 5'd16);
  old_path_prefetch_to_pb :
  cover property (pb_insert && old_path_q[fill_move_index]);
  memo_cleared_by_install :
  cover property (memo_set_install);
  redirect_drops_probes :
  cover property (be_icache_redirect_valid_i && (lookup_probes != 2'd0));
  // Old-path prefetches enter the PB as evictable, a probe of the new path marks an old line
  // again, a resteer marks waiting retries as old, and a prefetched line installed for lack
  // of PB room counts on its first fetch hit.
  old_path_line_evictable :
  cover property (pb_insert && mshr_prefetch[fill_move_index] && !pb_insert_unread);
  renew_old_mshr :
  cover property (lookup_renew && probe_mshr_hit && mshr_prefetch[probe_mshr_index] &&
                  !mshr_fresh[probe_mshr_index]);
  renew_old_pb_line :
  cover property (lookup_renew && probe_pb_hit && pb_prefetched[probe_pb_slot] &&
                  !pb_unread[probe_pb_slot] && !pb_promote[probe_pb_slot]);
  resteer_keeps_old_retry :
  cover property (fetch_icache_kill_i && !be_icache_redirect_valid_i && retry_valid[0]);
  prefetched_line_array_hit :
  cover property (prefetched_array_hit);
  // Fetch reads an unread PB line after the fetch pointer has left its block, because the
  // request waited in the request register.
  late_unread_read :
  cover property (lookup_pb_promote && pb_unread[fetch_pb_slot] && fetch_left_block(
      pb_block[fetch_pb_slot], ftq_icache_fetch_id_i, FtqDepth
  ));

  // An aged probe holds fetch back for a cycle, also behind a snoop, and both retry entries
  // drain or are dropped by a redirect.
  probe_goes_first :
  cover property (probe_first && fetch_icache_req_valid_i);
  probe_first_behind_snoop :
  cover property (probe_first && snoop_first_stage);
  retry_full_drains :
  cover property ((retry_valid == 2'b11) && retry_issue);
  retry_full_redirect :
  cover property ((retry_valid == 2'b11) && be_icache_redirect_valid_i);
  demand_miss_pulse :
  cover property (icache_pfe_demand_miss_o);
  demand_miss_redirect :
  cover property (fetch_lookup && !pb_hit && !mshr_hit && !array_hit && lookup_mshr_alloc_valid &&
                  be_icache_redirect_valid_i);

  logic unused;
  assign unused = ^{be_icache_redirect_i, walk_lookup};

endmodule
