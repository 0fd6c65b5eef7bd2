// Coherent 64 KiB 4-way L1 instruction cache with its ACE read master.
module sav_icache
  import sav_pkg::*;
  import sav_icache_pkg::*;
#(
    parameter int unsigned MshrCount  = DefaultMshrCount,
    parameter int unsigned PbLines    = DefaultPbLines,
    parameter int unsigned FtqDepth   = DefaultFtqDepth,
    // Fewer sets are for formal proofs only; the tag then grows to keep 48-bit addresses.
    parameter int unsigned SetWidth   = IcacheSetWidth,
    // Fetch keeps at most eight chunks in flight; formal proofs use fewer.
    parameter int unsigned FetchDepth = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               be_icache_redirect_valid_i,
    input  redirect_t          be_icache_redirect_i,
    // fetch
    input  logic               fetch_icache_req_valid_i,
    input  icache_fetch_req_t  fetch_icache_req_i,
    output logic               icache_fetch_req_ready_o,
    output logic               icache_fetch_resp_valid_o,
    output icache_fetch_resp_t icache_fetch_resp_o,
    input  logic               fetch_icache_kill_i,
    input  block_id_t          ftq_icache_fetch_id_i,
    // walk
    input  logic               bpu_icache_walk_valid_i,
    input  icache_walk_req_t   bpu_icache_walk_i,
    output logic               icache_bpu_walk_ready_o,
    output logic               icache_bpu_walk_resp_valid_o,
    output icache_walk_resp_t  icache_bpu_walk_resp_o,
    // prefetch probes
    input  logic               pfe_icache_probe_valid_i,
    input  icache_probe_req_t  pfe_icache_probe_i,
    output logic               icache_pfe_probe_ready_o,
    output logic               icache_pfe_pb_full_o,
    output logic               icache_pfe_demand_miss_o,
    output block_id_t          icache_pfe_read_id_o,
    // ACE read and snoop channels
    output logic               icache_ace_ar_valid_o,
    output ace_ar_t            icache_ace_ar_o,
    input  logic               ace_icache_ar_ready_i,
    input  logic               ace_icache_r_valid_i,
    input  ace_r_t             ace_icache_r_i,
    output logic               icache_ace_r_ready_o,
    output logic               icache_ace_rack_o,
    input  logic               ace_icache_ac_valid_i,
    input  ace_ac_t            ace_icache_ac_i,
    output logic               icache_ace_ac_ready_o,
    output logic               icache_ace_cr_valid_o,
    output ace_cr_t            icache_ace_cr_o,
    input  logic               ace_icache_cr_ready_i,
    output sav_events_t        icache_csr_events_o,
    output sav_status_t        icache_csr_status_o
);

  localparam int unsigned Sets = 1 << SetWidth;
  localparam int unsigned IndexWidth = (MshrCount > 1) ? $clog2(MshrCount) : 1;
  localparam int unsigned SlotWidth = (PbLines > 1) ? $clog2(PbLines) : 1;
  localparam int unsigned EntryWidth = $clog2(FetchDepth);
  localparam int unsigned ComparePorts = 2;

  // PARAMETER CHECKS
  // ARID carries the MSHR index.
  if (MshrCount < 2 || MshrCount > (1 << AceIdWidth) || PbLines < 2 || SetWidth < 2 ||
      SetWidth > IcacheSetWidth || FetchDepth < 2 || (FetchDepth & (FetchDepth - 1)) != 0 ||
      FtqDepth < 4 || FtqDepth >= (1 << BlockIdWidth) || (FtqDepth & (FtqDepth - 1)) != 0) begin : g_bad_size
    $error("sav_icache: a size parameter is outside its supported range");
  end

  // INTERNAL NETS
  logic                                               lookup_tag_read;
  logic          [      SetWidth-1:0]                 lookup_tag_read_set;
  line_addr_t                                         lookup_compare_line;
  logic          [    IcacheWays-1:0]                 arrays_way_hit;
  logic          [    IcacheWays-1:0]                 arrays_set_prefetched;
  logic                                               lookup_invalidate;
  logic                                               lookup_fence;
  logic                                               lookup_touch;
  logic          [IcacheWayWidth-1:0]                 lookup_touch_way;
  logic          [      SetWidth-1:0]                 lookup_data_set;
  logic          [               1:0]                 lookup_data_read;
  logic          [    IcacheWays-1:0]                 lookup_data_read_ways;
  chunk_data_t   [               1:0][IcacheWays-1:0] arrays_data;
  logic          [          Sets-1:0][IcacheWays-1:0] arrays_valid;
  // The install way is read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic          [IcacheWayWidth-1:0]                 install_way;
  // verilator lint_on UNUSEDSIGNAL
  logic                                               install_write;
  logic                                               install_prefetched;
  line_addr_t    [  ComparePorts-1:0]                 lookup_compare_lines;
  logic          [  ComparePorts-1:0]                 mshr_lookup_hit;
  logic          [  ComparePorts-1:0][IndexWidth-1:0] mshr_lookup_hit_index;
  logic          [  ComparePorts-1:0]                 pb_lookup_hit;
  logic          [  ComparePorts-1:0][ SlotWidth-1:0] pb_lookup_hit_slot;
  logic                                               snoop_lookup_valid;
  line_addr_t                                         snoop_lookup_line;
  logic                                               snoop_lookup_invalidate;
  logic                                               lookup_snoop_result_valid;
  logic                                               lookup_snoop_held;
  logic                                               mshr_lookup_alloc_ready;
  logic          [    IndexWidth-1:0]                 mshr_lookup_alloc_index;
  logic                                               lookup_mshr_alloc_valid;
  line_addr_t                                         lookup_mshr_alloc_line;
  logic                                               lookup_mshr_alloc_chunk;
  logic                                               lookup_mshr_alloc_demand;
  logic                                               lookup_mshr_alloc_walk;
  logic                                               lookup_mshr_alloc_prefetch;
  logic                                               lookup_mshr_alloc_fresh;
  logic                                               lookup_mshr_join_valid;
  logic          [    IndexWidth-1:0]                 lookup_mshr_join_index;
  logic                                               lookup_mshr_join_demand;
  logic                                               lookup_mshr_join_walk;
  logic                                               lookup_mshr_poison_hit;
  logic                                               lookup_mshr_poison_all;
  logic                                               lookup_flush;
  logic                                               lookup_renew;
  block_id_t                                          lookup_probe_block;
  block_id_t                                          lookup_read_id;
  logic          [     MshrCount-1:0]                 mshr_valid;
  line_addr_t    [     MshrCount-1:0]                 mshr_line;
  logic          [     MshrCount-1:0]                 mshr_chunk;
  logic          [     MshrCount-1:0]                 mshr_demand;
  // The walk flag is read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic          [     MshrCount-1:0]                 mshr_walk;
  // verilator lint_on UNUSEDSIGNAL
  logic          [     MshrCount-1:0]                 mshr_array;
  logic          [     MshrCount-1:0]                 mshr_prefetch;
  logic          [     MshrCount-1:0]                 mshr_fresh;
  block_id_t     [     MshrCount-1:0]                 mshr_block;
  logic          [     MshrCount-1:0]                 mshr_poison;
  logic          [     MshrCount-1:0]                 mshr_error;
  logic          [     MshrCount-1:0][           1:0] mshr_received;
  logic          [    IndexWidth-1:0]                 lookup_mshr_read_index;
  chunk_data_t   [               1:0]                 mshr_lookup_read_data;
  chunk_data_t   [               1:0]                 mshr_fill_read_data;
  logic          [       PbLines-1:0]                 pb_valid;
  line_addr_t    [       PbLines-1:0]                 pb_line;
  logic          [       PbLines-1:0]                 lookup_pb_match_next;
  logic          [     SlotWidth-1:0]                 lookup_pb_read_slot;
  chunk_data_t   [               1:0]                 pb_lookup_read_data;
  chunk_data_t   [               1:0]                 pb_fill_read_data;
  logic          [       PbLines-1:0]                 pb_promote;
  logic          [       PbLines-1:0]                 pb_prefetched;
  logic                                               lookup_pb_promote;
  logic                                               lookup_pb_join;
  logic                                               lookup_pb_invalidate;
  logic                                               lookup_pb_clear;
  logic                                               fill_beat_valid;
  logic          [    IndexWidth-1:0]                 fill_beat_index;
  logic                                               fill_beat_chunk;
  chunk_data_t                                        fill_beat_data;
  logic                                               fill_beat_error;
  logic                                               fill_pass_dirty;
  logic                                               lookup_fill_busy;
  logic                                               fill_lookup_force;
  logic                                               lookup_fill_busy_next;
  logic                                               fill_pick_valid;
  logic                                               fill_pick_pb;
  logic          [    IndexWidth-1:0]                 fill_pick_index;
  logic          [     SlotWidth-1:0]                 fill_pick_slot;
  logic                                               fill_move_valid;
  logic                                               fill_move_pb;
  logic          [    IndexWidth-1:0]                 fill_move_index;
  logic          [     SlotWidth-1:0]                 fill_move_slot;
  logic                                               move_array;
  line_addr_t                                         move_line;
  chunk_data_t   [               1:0]                 move_data;
  logic                                               fill_pb_insert;
  logic                                               fill_pb_insert_prefetch;
  logic                                               fill_pb_insert_unread;
  block_id_t                                          fill_pb_insert_block;
  logic                                               fill_pb_remove;
  logic                                               fill_mshr_free_valid;
  logic                                               lookup_move_keep;
  logic          [      EntryWidth:0]                 fetchq_lookup_count;
  logic          [    EntryWidth-1:0]                 fetchq_lookup_tail;
  logic                                               fetchq_lookup_replay_valid;
  logic          [    EntryWidth-1:0]                 fetchq_lookup_replay_entry;
  chunk_addr_t                                        fetchq_lookup_replay_addr;
  logic                                               lookup_fetchq_replay_issue;
  logic                                               fetchq_lookup_blocked;
  logic                                               lookup_fetchq_push;
  logic                                               lookup_fetchq_update;
  logic          [    EntryWidth-1:0]                 lookup_fetchq_entry;
  fetchq_state_e                                      lookup_fetchq_state;
  logic          [    IndexWidth-1:0]                 lookup_fetchq_index;
  line_addr_t                                         lookup_fetchq_line;
  logic                                               lookup_fetchq_chunk;
  logic          [IcacheWayWidth-1:0]                 lookup_fetchq_way;
  chunk_data_t                                        lookup_fetchq_data;
  logic                                               lookup_fetchq_error;
  logic                                               lookup_fetchq_wake;
  logic                                               walk_lookup_issue_valid;
  line_addr_t                                         walk_lookup_line;
  logic                                               lookup_walk_issue;
  logic                                               walk_lookup_blocked;
  logic                                               lookup_walk_result;
  logic                                               lookup_walk_array;
  logic                                               lookup_walk_blocked;
  logic                                               lookup_walk_wake;
  logic          [IcacheWayWidth-1:0]                 lookup_walk_way;
  logic          [    IndexWidth-1:0]                 lookup_walk_index;
  logic          [               1:0]                 lookup_walk_have;
  chunk_data_t   [               1:0]                 lookup_walk_data;
  logic          [               1:0]                 lookup_walk_error;
  logic                                               lookup_demand_miss;
  logic                                               lookup_pb_hit;
  logic                                               lookup_mshr_merge;
  logic          [DropCountWidth-1:0]                 lookup_prefetch_drop;
  // The probe count is read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic          [               1:0]                 lookup_probes;
  // verilator lint_on UNUSEDSIGNAL
  logic                                               pb_no_room;
  // The unread marks are read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic          [       PbLines-1:0]                 pb_unread;
  block_id_t     [       PbLines-1:0]                 pb_block;
  // verilator lint_on UNUSEDSIGNAL
  logic                                               snoop_event;
  logic                                               snoop_invalidate_event;

  // LOOKUP PIPELINE
  sav_icache_lookup #(
      .MshrCount (MshrCount),
      .PbLines   (PbLines),
      .FetchDepth(FetchDepth),
      .FtqDepth  (FtqDepth),
      .SetWidth  (SetWidth)
  ) u_lookup (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .be_icache_redirect_valid_i  (be_icache_redirect_valid_i),
      .be_icache_redirect_i        (be_icache_redirect_i),
      .fetch_icache_kill_i         (fetch_icache_kill_i),
      .ftq_icache_fetch_id_i       (ftq_icache_fetch_id_i),
      .fetch_icache_req_valid_i    (fetch_icache_req_valid_i),
      .fetch_icache_req_i          (fetch_icache_req_i),
      .icache_fetch_req_ready_o    (icache_fetch_req_ready_o),
      .pfe_icache_probe_valid_i    (pfe_icache_probe_valid_i),
      .pfe_icache_probe_i          (pfe_icache_probe_i),
      .icache_pfe_probe_ready_o    (icache_pfe_probe_ready_o),
      .snoop_lookup_valid_i        (snoop_lookup_valid),
      .snoop_lookup_line_i         (snoop_lookup_line),
      .snoop_lookup_invalidate_i   (snoop_lookup_invalidate),
      .lookup_snoop_result_valid_o (lookup_snoop_result_valid),
      .lookup_snoop_held_o         (lookup_snoop_held),
      .fetchq_lookup_count_i       (fetchq_lookup_count),
      .fetchq_lookup_tail_i        (fetchq_lookup_tail),
      .fetchq_lookup_replay_valid_i(fetchq_lookup_replay_valid),
      .fetchq_lookup_replay_entry_i(fetchq_lookup_replay_entry),
      .fetchq_lookup_replay_addr_i (fetchq_lookup_replay_addr),
      .lookup_fetchq_replay_issue_o(lookup_fetchq_replay_issue),
      .fetchq_lookup_blocked_i     (fetchq_lookup_blocked),
      .lookup_fetchq_push_o        (lookup_fetchq_push),
      .lookup_fetchq_update_o      (lookup_fetchq_update),
      .lookup_fetchq_entry_o       (lookup_fetchq_entry),
      .lookup_fetchq_state_o       (lookup_fetchq_state),
      .lookup_fetchq_index_o       (lookup_fetchq_index),
      .lookup_fetchq_line_o        (lookup_fetchq_line),
      .lookup_fetchq_chunk_o       (lookup_fetchq_chunk),
      .lookup_fetchq_way_o         (lookup_fetchq_way),
      .lookup_fetchq_data_o        (lookup_fetchq_data),
      .lookup_fetchq_error_o       (lookup_fetchq_error),
      .lookup_fetchq_wake_o        (lookup_fetchq_wake),
      .walk_lookup_issue_valid_i   (walk_lookup_issue_valid),
      .walk_lookup_line_i          (walk_lookup_line),
      .lookup_walk_issue_o         (lookup_walk_issue),
      .walk_lookup_blocked_i       (walk_lookup_blocked),
      .lookup_walk_result_o        (lookup_walk_result),
      .lookup_walk_array_o         (lookup_walk_array),
      .lookup_walk_blocked_o       (lookup_walk_blocked),
      .lookup_walk_wake_o          (lookup_walk_wake),
      .lookup_walk_way_o           (lookup_walk_way),
      .lookup_walk_index_o         (lookup_walk_index),
      .lookup_walk_have_o          (lookup_walk_have),
      .lookup_walk_data_o          (lookup_walk_data),
      .lookup_walk_error_o         (lookup_walk_error),
      .lookup_tag_read_o           (lookup_tag_read),
      .lookup_tag_read_set_o       (lookup_tag_read_set),
      .lookup_compare_line_o       (lookup_compare_line),
      .arrays_way_hit_i            (arrays_way_hit),
      .arrays_set_prefetched_i     (arrays_set_prefetched),
      .arrays_valid_i              (arrays_valid),
      .lookup_invalidate_o         (lookup_invalidate),
      .lookup_fence_o              (lookup_fence),
      .lookup_touch_o              (lookup_touch),
      .lookup_touch_way_o          (lookup_touch_way),
      .lookup_data_set_o           (lookup_data_set),
      .lookup_data_read_o          (lookup_data_read),
      .lookup_data_read_ways_o     (lookup_data_read_ways),
      .lookup_compare_lines_o      (lookup_compare_lines),
      .mshr_lookup_hit_i           (mshr_lookup_hit),
      .mshr_lookup_hit_index_i     (mshr_lookup_hit_index),
      .pb_lookup_hit_i             (pb_lookup_hit),
      .pb_lookup_hit_slot_i        (pb_lookup_hit_slot),
      .mshr_lookup_alloc_ready_i   (mshr_lookup_alloc_ready),
      .mshr_lookup_alloc_index_i   (mshr_lookup_alloc_index),
      .lookup_mshr_alloc_valid_o   (lookup_mshr_alloc_valid),
      .lookup_mshr_alloc_line_o    (lookup_mshr_alloc_line),
      .lookup_mshr_alloc_chunk_o   (lookup_mshr_alloc_chunk),
      .lookup_mshr_alloc_demand_o  (lookup_mshr_alloc_demand),
      .lookup_mshr_alloc_walk_o    (lookup_mshr_alloc_walk),
      .lookup_mshr_alloc_prefetch_o(lookup_mshr_alloc_prefetch),
      .lookup_mshr_alloc_fresh_o   (lookup_mshr_alloc_fresh),
      .lookup_mshr_join_valid_o    (lookup_mshr_join_valid),
      .lookup_mshr_join_index_o    (lookup_mshr_join_index),
      .lookup_mshr_join_demand_o   (lookup_mshr_join_demand),
      .lookup_mshr_join_walk_o     (lookup_mshr_join_walk),
      .lookup_mshr_poison_hit_o    (lookup_mshr_poison_hit),
      .lookup_mshr_poison_all_o    (lookup_mshr_poison_all),
      .lookup_flush_o              (lookup_flush),
      .lookup_renew_o              (lookup_renew),
      .lookup_probe_block_o        (lookup_probe_block),
      .lookup_read_id_o            (lookup_read_id),
      .mshr_valid_i                (mshr_valid),
      .mshr_line_i                 (mshr_line),
      .mshr_demand_i               (mshr_demand),
      .mshr_prefetch_i             (mshr_prefetch),
      .mshr_poison_i               (mshr_poison),
      .mshr_error_i                (mshr_error),
      .mshr_received_i             (mshr_received),
      .lookup_mshr_read_index_o    (lookup_mshr_read_index),
      .mshr_lookup_read_data_i     (mshr_lookup_read_data),
      .pb_valid_i                  (pb_valid),
      .pb_line_i                   (pb_line),
      .lookup_pb_match_next_o      (lookup_pb_match_next),
      .lookup_pb_read_slot_o       (lookup_pb_read_slot),
      .pb_lookup_read_data_i       (pb_lookup_read_data),
      .pb_promote_i                (pb_promote),
      .pb_prefetched_i             (pb_prefetched),
      .lookup_pb_promote_o         (lookup_pb_promote),
      .lookup_pb_join_o            (lookup_pb_join),
      .lookup_pb_invalidate_o      (lookup_pb_invalidate),
      .lookup_pb_clear_o           (lookup_pb_clear),
      .fill_beat_valid_i           (fill_beat_valid),
      .fill_beat_index_i           (fill_beat_index),
      .fill_beat_chunk_i           (fill_beat_chunk),
      .fill_beat_data_i            (fill_beat_data),
      .fill_beat_error_i           (fill_beat_error),
      .move_valid_i                (fill_move_valid),
      .move_array_i                (move_array),
      .move_line_i                 (move_line),
      .fill_pick_valid_i           (fill_pick_valid),
      .fill_pick_pb_i              (fill_pick_pb),
      .fill_pick_index_i           (fill_pick_index),
      .fill_pick_slot_i            (fill_pick_slot),
      .lookup_move_keep_o          (lookup_move_keep),
      .lookup_fill_busy_o          (lookup_fill_busy),
      .lookup_fill_busy_next_o     (lookup_fill_busy_next),
      .fill_lookup_force_i         (fill_lookup_force),
      .lookup_csr_demand_miss_o    (lookup_demand_miss),
      .lookup_csr_pb_hit_o         (lookup_pb_hit),
      .lookup_csr_mshr_merge_o     (lookup_mshr_merge),
      .lookup_csr_prefetch_drop_o  (lookup_prefetch_drop),
      .lookup_probes_o             (lookup_probes),
      .icache_pfe_demand_miss_o    (icache_pfe_demand_miss_o)
  );

  // FETCH RESPONSE QUEUE
  sav_icache_fetchq #(
      .MshrCount(MshrCount),
      .Depth    (FetchDepth)
  ) u_fetchq (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .fetch_icache_kill_i         (fetch_icache_kill_i),
      .fetchq_lookup_count_o       (fetchq_lookup_count),
      .lookup_fetchq_push_i        (lookup_fetchq_push),
      .lookup_fetchq_update_i      (lookup_fetchq_update),
      .lookup_fetchq_entry_i       (lookup_fetchq_entry),
      .lookup_fetchq_state_i       (lookup_fetchq_state),
      .lookup_fetchq_index_i       (lookup_fetchq_index),
      .lookup_fetchq_line_i        (lookup_fetchq_line),
      .lookup_fetchq_chunk_i       (lookup_fetchq_chunk),
      .lookup_fetchq_way_i         (lookup_fetchq_way),
      .lookup_fetchq_data_i        (lookup_fetchq_data),
      .lookup_fetchq_error_i       (lookup_fetchq_error),
      .lookup_fetchq_wake_i        (lookup_fetchq_wake),
      .fetchq_lookup_tail_o        (fetchq_lookup_tail),
      .fetchq_lookup_replay_valid_o(fetchq_lookup_replay_valid),
      .fetchq_lookup_replay_entry_o(fetchq_lookup_replay_entry),
      .fetchq_lookup_replay_addr_o (fetchq_lookup_replay_addr),
      .lookup_fetchq_replay_issue_i(lookup_fetchq_replay_issue),
      .fetchq_lookup_blocked_o     (fetchq_lookup_blocked),
      .arrays_data_i               (arrays_data),
      .fill_beat_valid_i           (fill_beat_valid),
      .fill_beat_index_i           (fill_beat_index),
      .fill_beat_chunk_i           (fill_beat_chunk),
      .fill_beat_data_i            (fill_beat_data),
      .fill_beat_error_i           (fill_beat_error),
      .mshr_error_i                (mshr_error),
      .fill_move_valid_i           (fill_move_valid),
      .icache_fetch_resp_valid_o   (icache_fetch_resp_valid_o),
      .icache_fetch_resp_o         (icache_fetch_resp_o)
  );

  // WALKS
  sav_icache_walk #(
      .MshrCount(MshrCount)
  ) u_walk (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .bpu_icache_walk_valid_i     (bpu_icache_walk_valid_i),
      .bpu_icache_walk_i           (bpu_icache_walk_i),
      .icache_bpu_walk_ready_o     (icache_bpu_walk_ready_o),
      .icache_bpu_walk_resp_valid_o(icache_bpu_walk_resp_valid_o),
      .icache_bpu_walk_resp_o      (icache_bpu_walk_resp_o),
      .walk_lookup_issue_valid_o   (walk_lookup_issue_valid),
      .walk_lookup_line_o          (walk_lookup_line),
      .lookup_walk_issue_i         (lookup_walk_issue),
      .walk_lookup_blocked_o       (walk_lookup_blocked),
      .lookup_walk_result_i        (lookup_walk_result),
      .lookup_walk_array_i         (lookup_walk_array),
      .lookup_walk_blocked_i       (lookup_walk_blocked),
      .lookup_walk_wake_i          (lookup_walk_wake),
      .lookup_walk_way_i           (lookup_walk_way),
      .lookup_walk_index_i         (lookup_walk_index),
      .lookup_walk_have_i          (lookup_walk_have),
      .lookup_walk_data_i          (lookup_walk_data),
      .lookup_walk_error_i         (lookup_walk_error),
      .arrays_data_i               (arrays_data),
      .fill_beat_valid_i           (fill_beat_valid),
      .fill_beat_index_i           (fill_beat_index),
      .fill_beat_chunk_i           (fill_beat_chunk),
      .fill_beat_data_i            (fill_beat_data),
      .fill_beat_error_i           (fill_beat_error),
      .mshr_error_i                (mshr_error),
      .fill_move_valid_i           (fill_move_valid)
  );

  // LINE MOVES
  sav_icache_move #(
      .MshrCount(MshrCount),
      .PbLines  (PbLines)
  ) u_move (
      .fill_move_valid_i        (fill_move_valid),
      .fill_move_pb_i           (fill_move_pb),
      .fill_move_index_i        (fill_move_index),
      .fill_move_slot_i         (fill_move_slot),
      .mshr_line_i              (mshr_line),
      .mshr_demand_i            (mshr_demand),
      .mshr_array_i             (mshr_array),
      .mshr_prefetch_i          (mshr_prefetch),
      .mshr_fresh_i             (mshr_fresh),
      .mshr_block_i             (mshr_block),
      .mshr_poison_i            (mshr_poison),
      .mshr_error_i             (mshr_error),
      .mshr_fill_read_data_i    (mshr_fill_read_data),
      .pb_line_i                (pb_line),
      .pb_fill_read_data_i      (pb_fill_read_data),
      .pb_no_room_i             (pb_no_room),
      .move_array_o             (move_array),
      .move_line_o              (move_line),
      .move_data_o              (move_data),
      .install_write_o          (install_write),
      .install_prefetched_o     (install_prefetched),
      .fill_pb_insert_o         (fill_pb_insert),
      .fill_pb_insert_prefetch_o(fill_pb_insert_prefetch),
      .fill_pb_insert_unread_o  (fill_pb_insert_unread),
      .fill_pb_insert_block_o   (fill_pb_insert_block),
      .fill_pb_remove_o         (fill_pb_remove),
      .fill_mshr_free_valid_o   (fill_mshr_free_valid)
  );

  // ARRAYS
  sav_icache_arrays #(
      .SetWidth(SetWidth)
  ) u_arrays (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lookup_tag_read_i      (lookup_tag_read),
      .lookup_tag_read_set_i  (lookup_tag_read_set),
      .lookup_compare_line_i  (lookup_compare_line),
      .arrays_way_hit_o       (arrays_way_hit),
      .lookup_invalidate_i    (lookup_invalidate),
      .lookup_fence_i         (lookup_fence),
      .lookup_touch_i         (lookup_touch),
      .lookup_touch_way_i     (lookup_touch_way),
      .lookup_data_set_i      (lookup_data_set),
      .lookup_data_read_i     (lookup_data_read),
      .lookup_data_read_ways_i(lookup_data_read_ways),
      .arrays_data_o          (arrays_data),
      .arrays_set_prefetched_o(arrays_set_prefetched),
      .install_write_i        (install_write),
      .install_keep_i         (lookup_move_keep),
      .install_prefetched_i   (install_prefetched),
      .install_line_i         (move_line),
      .install_data_i         (move_data),
      .install_way_o          (install_way),
      .arrays_valid_o         (arrays_valid)
  );

  // PREFETCH BUFFER
  sav_icache_pb #(
      .PbLines     (PbLines),
      .ComparePorts(ComparePorts),
      .FtqDepth    (FtqDepth)
  ) u_pb (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .lookup_pb_read_id_i      (lookup_read_id),
      .lookup_pb_compare_line_i (lookup_compare_lines),
      .pb_lookup_hit_o          (pb_lookup_hit),
      .pb_lookup_hit_slot_o     (pb_lookup_hit_slot),
      .lookup_pb_match_next_i   (lookup_pb_match_next),
      .lookup_pb_promote_i      (lookup_pb_promote),
      .lookup_pb_join_i         (lookup_pb_join),
      .lookup_pb_invalidate_i   (lookup_pb_invalidate),
      .lookup_pb_clear_i        (lookup_pb_clear),
      .lookup_pb_unmark_i       (lookup_flush),
      .lookup_pb_renew_i        (lookup_renew),
      .lookup_pb_probe_block_i  (lookup_probe_block),
      .fill_pb_insert_i         (fill_pb_insert),
      .fill_pb_insert_keep_i    (lookup_move_keep),
      .fill_pb_insert_prefetch_i(fill_pb_insert_prefetch),
      .fill_pb_insert_unread_i  (fill_pb_insert_unread),
      .fill_pb_insert_block_i   (fill_pb_insert_block),
      .fill_pb_insert_line_i    (move_line),
      .fill_pb_insert_data_i    (move_data),
      .fill_pb_remove_i         (fill_pb_remove),
      .fill_pb_remove_slot_i    (fill_move_slot),
      .lookup_pb_read_slot_i    (lookup_pb_read_slot),
      .pb_lookup_read_data_o    (pb_lookup_read_data),
      .fill_pb_read_slot_i      (fill_move_slot),
      .pb_fill_read_data_o      (pb_fill_read_data),
      .pb_valid_o               (pb_valid),
      .pb_line_o                (pb_line),
      .pb_promote_o             (pb_promote),
      .pb_prefetched_o          (pb_prefetched),
      .pb_unread_o              (pb_unread),
      .pb_block_o               (pb_block),
      .pb_no_room_o             (pb_no_room),
      .icache_pfe_pb_full_o     (icache_pfe_pb_full_o)
  );

  // MSHRS
  sav_icache_mshr #(
      .MshrCount   (MshrCount),
      .ComparePorts(ComparePorts),
      .FtqDepth    (FtqDepth)
  ) u_mshr (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .lookup_mshr_read_id_i       (lookup_read_id),
      .lookup_mshr_alloc_valid_i   (lookup_mshr_alloc_valid),
      .lookup_mshr_alloc_line_i    (lookup_mshr_alloc_line),
      .lookup_mshr_alloc_chunk_i   (lookup_mshr_alloc_chunk),
      .lookup_mshr_alloc_demand_i  (lookup_mshr_alloc_demand),
      .lookup_mshr_alloc_walk_i    (lookup_mshr_alloc_walk),
      .lookup_mshr_alloc_prefetch_i(lookup_mshr_alloc_prefetch),
      .lookup_mshr_alloc_fresh_i   (lookup_mshr_alloc_fresh),
      .mshr_lookup_alloc_ready_o   (mshr_lookup_alloc_ready),
      .mshr_lookup_alloc_index_o   (mshr_lookup_alloc_index),
      .lookup_mshr_join_valid_i    (lookup_mshr_join_valid),
      .lookup_mshr_join_index_i    (lookup_mshr_join_index),
      .lookup_mshr_join_demand_i   (lookup_mshr_join_demand),
      .lookup_mshr_join_walk_i     (lookup_mshr_join_walk),
      .lookup_mshr_compare_line_i  (lookup_compare_lines),
      .mshr_lookup_hit_o           (mshr_lookup_hit),
      .mshr_lookup_hit_index_o     (mshr_lookup_hit_index),
      .lookup_mshr_poison_hit_i    (lookup_mshr_poison_hit),
      .lookup_mshr_poison_all_i    (lookup_mshr_poison_all),
      .lookup_mshr_flush_i         (lookup_flush),
      .lookup_mshr_renew_i         (lookup_renew),
      .lookup_mshr_probe_block_i   (lookup_probe_block),
      .fill_mshr_beat_valid_i      (fill_beat_valid),
      .fill_mshr_beat_index_i      (fill_beat_index),
      .fill_mshr_beat_chunk_i      (fill_beat_chunk),
      .fill_mshr_beat_data_i       (fill_beat_data),
      .fill_mshr_beat_error_i      (fill_beat_error),
      .fill_mshr_free_valid_i      (fill_mshr_free_valid),
      .fill_mshr_free_index_i      (fill_move_index),
      .lookup_mshr_read_index_i    (lookup_mshr_read_index),
      .mshr_lookup_read_data_o     (mshr_lookup_read_data),
      .fill_mshr_read_index_i      (fill_move_index),
      .mshr_fill_read_data_o       (mshr_fill_read_data),
      .mshr_valid_o                (mshr_valid),
      .mshr_line_o                 (mshr_line),
      .mshr_chunk_o                (mshr_chunk),
      .mshr_demand_o               (mshr_demand),
      .mshr_walk_o                 (mshr_walk),
      .mshr_array_o                (mshr_array),
      .mshr_prefetch_o             (mshr_prefetch),
      .mshr_fresh_o                (mshr_fresh),
      .mshr_block_o                (mshr_block),
      .mshr_poison_o               (mshr_poison),
      .mshr_error_o                (mshr_error),
      .mshr_received_o             (mshr_received)
  );

  // FILL PATH
  sav_icache_fill #(
      .MshrCount(MshrCount),
      .PbLines  (PbLines)
  ) u_fill (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .lookup_fill_alloc_valid_i(lookup_mshr_alloc_valid),
      .lookup_fill_alloc_index_i(mshr_lookup_alloc_index),
      .lookup_fill_alloc_line_i (lookup_mshr_alloc_line),
      .lookup_fill_alloc_chunk_i(lookup_mshr_alloc_chunk),
      .mshr_fill_valid_i        (mshr_valid),
      .mshr_fill_line_i         (mshr_line),
      .mshr_fill_chunk_i        (mshr_chunk),
      .mshr_fill_received_i     (mshr_received),
      .pb_fill_valid_i          (pb_valid),
      .pb_fill_promote_i        (pb_promote),
      .icache_ace_ar_valid_o    (icache_ace_ar_valid_o),
      .icache_ace_ar_o          (icache_ace_ar_o),
      .ace_icache_ar_ready_i    (ace_icache_ar_ready_i),
      .ace_icache_r_valid_i     (ace_icache_r_valid_i),
      .ace_icache_r_i           (ace_icache_r_i),
      .icache_ace_r_ready_o     (icache_ace_r_ready_o),
      .icache_ace_rack_o        (icache_ace_rack_o),
      .fill_mshr_beat_valid_o   (fill_beat_valid),
      .fill_mshr_beat_index_o   (fill_beat_index),
      .fill_mshr_beat_chunk_o   (fill_beat_chunk),
      .fill_mshr_beat_data_o    (fill_beat_data),
      .fill_mshr_beat_error_o   (fill_beat_error),
      .fill_csr_pass_dirty_o    (fill_pass_dirty),
      .lookup_fill_busy_i       (lookup_fill_busy),
      .lookup_fill_busy_next_i  (lookup_fill_busy_next),
      .move_fill_array_i        (move_array),
      .fill_lookup_force_o      (fill_lookup_force),
      .fill_lookup_pick_valid_o (fill_pick_valid),
      .fill_lookup_pick_pb_o    (fill_pick_pb),
      .fill_lookup_pick_index_o (fill_pick_index),
      .fill_lookup_pick_slot_o  (fill_pick_slot),
      .fill_move_valid_o        (fill_move_valid),
      .fill_move_pb_o           (fill_move_pb),
      .fill_move_index_o        (fill_move_index),
      .fill_move_slot_o         (fill_move_slot)
  );

  // SNOOPS
  sav_icache_snoop u_snoop (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .ace_icache_ac_valid_i      (ace_icache_ac_valid_i),
      .ace_icache_ac_i            (ace_icache_ac_i),
      .icache_ace_ac_ready_o      (icache_ace_ac_ready_o),
      .icache_ace_cr_valid_o      (icache_ace_cr_valid_o),
      .icache_ace_cr_o            (icache_ace_cr_o),
      .ace_icache_cr_ready_i      (ace_icache_cr_ready_i),
      .snoop_lookup_valid_o       (snoop_lookup_valid),
      .snoop_lookup_line_o        (snoop_lookup_line),
      .snoop_lookup_invalidate_o  (snoop_lookup_invalidate),
      .lookup_snoop_result_valid_i(lookup_snoop_result_valid),
      .lookup_snoop_held_i        (lookup_snoop_held),
      .snoop_csr_snoop_o          (snoop_event),
      .snoop_csr_invalidate_o     (snoop_invalidate_event)
  );

  // EVENTS AND STATUS
  always_comb begin
    icache_csr_events_o                  = '0;
    icache_csr_events_o.demand_miss      = lookup_demand_miss;
    icache_csr_events_o.pb_hit           = lookup_pb_hit;
    icache_csr_events_o.mshr_merge       = lookup_mshr_merge;
    icache_csr_events_o.prefetch_dropped = lookup_prefetch_drop;
    icache_csr_events_o.snoop            = snoop_event;
    icache_csr_events_o.snoop_invalidate = snoop_invalidate_event;
  end

  assign icache_csr_status_o.pass_dirty = fill_pass_dirty;
  assign icache_pfe_read_id_o           = lookup_read_id;

endmodule
