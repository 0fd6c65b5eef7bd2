// Coherent 64 KiB 4-way L1 instruction cache with its ACE read master.
module sav_icache
  import sav_pkg::*;
#(
    parameter int unsigned MshrCount = DefaultMshrCount,
    parameter int unsigned PbLines   = DefaultPbLines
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

  localparam int unsigned IndexWidth = (MshrCount > 1) ? $clog2(MshrCount) : 1;

  // PARAMETER CHECKS
  // ARID carries the MSHR index.
  if (MshrCount < 1 || MshrCount > (1 << AceIdWidth) || PbLines < 1) begin : g_bad_size
    $error("sav_icache: MshrCount or PbLines outside the supported range");
  end

  // Demand misses block with one entry in use at a time.
  localparam int unsigned MshrInUseMax = 1;

  // INTERNAL NETS
  logic                                             lookup_tag_read;
  logic        [IcacheSetWidth-1:0]                 lookup_tag_read_set;
  line_addr_t                                       lookup_compare_line;
  logic        [    IcacheWays-1:0]                 arrays_way_hit;
  logic                                             lookup_invalidate;
  logic                                             lookup_fence;
  logic                                             lookup_touch;
  logic        [IcacheWayWidth-1:0]                 lookup_touch_way;
  logic        [               1:0]                 lookup_data_read;
  logic        [    IcacheWays-1:0]                 lookup_data_read_ways;
  chunk_data_t [               1:0][IcacheWays-1:0] arrays_data;
  // Valid bits and install way are read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic        [    IcacheSets-1:0][IcacheWays-1:0] arrays_valid;
  logic        [IcacheWayWidth-1:0]                 install_way;
  // verilator lint_on UNUSEDSIGNAL
  logic                                             install_write;
  logic                                             lookup_install_keep;
  line_addr_t                                       install_line;
  logic                                             snoop_lookup_valid;
  line_addr_t                                       snoop_lookup_line;
  logic                                             snoop_lookup_invalidate;
  logic                                             lookup_snoop_result_valid;
  logic                                             lookup_snoop_held;
  logic                                             mshr_lookup_alloc_ready;
  logic        [    IndexWidth-1:0]                 mshr_lookup_alloc_index;
  logic                                             lookup_mshr_alloc_valid;
  line_addr_t                                       lookup_mshr_alloc_line;
  logic                                             lookup_mshr_alloc_chunk;
  logic                                             lookup_mshr_alloc_demand;
  logic                                             lookup_mshr_alloc_walk;
  logic                                             lookup_mshr_join_valid;
  logic                                             lookup_mshr_join_demand;
  logic                                             lookup_mshr_join_walk;
  logic                                             mshr_lookup_hit;
  logic        [    IndexWidth-1:0]                 mshr_lookup_hit_index;
  logic                                             lookup_mshr_poison_hit;
  logic                                             lookup_mshr_poison_all;
  logic        [     MshrCount-1:0]                 mshr_valid;
  line_addr_t  [     MshrCount-1:0]                 mshr_line;
  logic        [     MshrCount-1:0]                 mshr_chunk;
  logic        [     MshrCount-1:0]                 mshr_demand;
  // Walk and prefetch flags, unused while retirement has no prefetch buffer
  // verilator lint_off UNUSEDSIGNAL
  logic        [     MshrCount-1:0]                 mshr_walk;
  logic        [     MshrCount-1:0]                 mshr_prefetch;
  // verilator lint_on UNUSEDSIGNAL
  logic        [     MshrCount-1:0]                 mshr_poison;
  logic        [     MshrCount-1:0]                 mshr_error;
  logic        [     MshrCount-1:0][           1:0] mshr_received;
  chunk_data_t [     MshrCount-1:0][           1:0] mshr_buffer;
  logic                                             fill_beat_valid;
  logic        [    IndexWidth-1:0]                 fill_beat_index;
  logic                                             fill_beat_chunk;
  chunk_data_t                                      fill_beat_data;
  logic                                             fill_beat_error;
  logic                                             fill_pass_dirty;
  logic                                             lookup_fill_data_lookup;
  logic        [     MshrCount-1:0]                 lookup_fill_pinned;
  logic                                             fill_install_force;
  logic                                             fill_install_valid;
  logic        [    IndexWidth-1:0]                 fill_install_index;
  logic                                             lookup_demand_miss;
  logic                                             snoop_event;
  logic                                             snoop_invalidate_event;

  // LOOKUP PIPELINE
  sav_icache_lookup #(
      .MshrCount(MshrCount)
  ) u_lookup (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .be_icache_redirect_valid_i  (be_icache_redirect_valid_i),
      .be_icache_redirect_i        (be_icache_redirect_i),
      .fetch_icache_req_valid_i    (fetch_icache_req_valid_i),
      .fetch_icache_req_i          (fetch_icache_req_i),
      .icache_fetch_req_ready_o    (icache_fetch_req_ready_o),
      .icache_fetch_resp_valid_o   (icache_fetch_resp_valid_o),
      .icache_fetch_resp_o         (icache_fetch_resp_o),
      .fetch_icache_kill_i         (fetch_icache_kill_i),
      .bpu_icache_walk_valid_i     (bpu_icache_walk_valid_i),
      .bpu_icache_walk_i           (bpu_icache_walk_i),
      .icache_bpu_walk_ready_o     (icache_bpu_walk_ready_o),
      .icache_bpu_walk_resp_valid_o(icache_bpu_walk_resp_valid_o),
      .icache_bpu_walk_resp_o      (icache_bpu_walk_resp_o),
      .snoop_lookup_valid_i        (snoop_lookup_valid),
      .snoop_lookup_line_i         (snoop_lookup_line),
      .snoop_lookup_invalidate_i   (snoop_lookup_invalidate),
      .lookup_snoop_result_valid_o (lookup_snoop_result_valid),
      .lookup_snoop_held_o         (lookup_snoop_held),
      .lookup_tag_read_o           (lookup_tag_read),
      .lookup_tag_read_set_o       (lookup_tag_read_set),
      .lookup_compare_line_o       (lookup_compare_line),
      .arrays_way_hit_i            (arrays_way_hit),
      .lookup_invalidate_o         (lookup_invalidate),
      .lookup_fence_o              (lookup_fence),
      .lookup_touch_o              (lookup_touch),
      .lookup_touch_way_o          (lookup_touch_way),
      .lookup_data_read_o          (lookup_data_read),
      .lookup_data_read_ways_o     (lookup_data_read_ways),
      .arrays_data_i               (arrays_data),
      .mshr_lookup_alloc_ready_i   (mshr_lookup_alloc_ready),
      .mshr_lookup_alloc_index_i   (mshr_lookup_alloc_index),
      .lookup_mshr_alloc_valid_o   (lookup_mshr_alloc_valid),
      .lookup_mshr_alloc_line_o    (lookup_mshr_alloc_line),
      .lookup_mshr_alloc_chunk_o   (lookup_mshr_alloc_chunk),
      .lookup_mshr_alloc_demand_o  (lookup_mshr_alloc_demand),
      .lookup_mshr_alloc_walk_o    (lookup_mshr_alloc_walk),
      .lookup_mshr_join_valid_o    (lookup_mshr_join_valid),
      .lookup_mshr_join_demand_o   (lookup_mshr_join_demand),
      .lookup_mshr_join_walk_o     (lookup_mshr_join_walk),
      .mshr_lookup_hit_i           (mshr_lookup_hit),
      .mshr_lookup_hit_index_i     (mshr_lookup_hit_index),
      .lookup_mshr_poison_hit_o    (lookup_mshr_poison_hit),
      .lookup_mshr_poison_all_o    (lookup_mshr_poison_all),
      .mshr_poison_i               (mshr_poison),
      .mshr_error_i                (mshr_error),
      .mshr_received_i             (mshr_received),
      .mshr_buffer_i               (mshr_buffer),
      .fill_beat_valid_i           (fill_beat_valid),
      .fill_beat_index_i           (fill_beat_index),
      .fill_beat_chunk_i           (fill_beat_chunk),
      .fill_beat_data_i            (fill_beat_data),
      .fill_beat_error_i           (fill_beat_error),
      .fill_install_force_i        (fill_install_force),
      .install_valid_i             (fill_install_valid),
      .install_line_i              (install_line),
      .lookup_install_keep_o       (lookup_install_keep),
      .lookup_fill_data_lookup_o   (lookup_fill_data_lookup),
      .lookup_fill_pinned_o        (lookup_fill_pinned),
      .lookup_csr_demand_miss_o    (lookup_demand_miss)
  );

  // ARRAYS
  assign install_line = mshr_line[fill_install_index];
  assign install_write = fill_install_valid && mshr_demand[fill_install_index] &&
      !mshr_poison[fill_install_index] && !mshr_error[fill_install_index];

  sav_icache_arrays u_arrays (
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
      .lookup_data_read_i     (lookup_data_read),
      .lookup_data_read_ways_i(lookup_data_read_ways),
      .arrays_data_o          (arrays_data),
      .install_write_i        (install_write),
      .install_keep_i         (lookup_install_keep),
      .install_line_i         (install_line),
      .install_data_i         (mshr_buffer[fill_install_index]),
      .install_way_o          (install_way),
      .arrays_valid_o         (arrays_valid)
  );

  // MSHRS
  sav_icache_mshr #(
      .MshrCount(MshrCount),
      .InUseMax (MshrInUseMax)
  ) u_mshr (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .lookup_mshr_alloc_valid_i   (lookup_mshr_alloc_valid),
      .lookup_mshr_alloc_line_i    (lookup_mshr_alloc_line),
      .lookup_mshr_alloc_chunk_i   (lookup_mshr_alloc_chunk),
      .lookup_mshr_alloc_demand_i  (lookup_mshr_alloc_demand),
      .lookup_mshr_alloc_walk_i    (lookup_mshr_alloc_walk),
      .lookup_mshr_alloc_prefetch_i(1'b0),
      .mshr_lookup_alloc_ready_o   (mshr_lookup_alloc_ready),
      .mshr_lookup_alloc_index_o   (mshr_lookup_alloc_index),
      .lookup_mshr_join_valid_i    (lookup_mshr_join_valid),
      .lookup_mshr_join_index_i    (mshr_lookup_hit_index),
      .lookup_mshr_join_demand_i   (lookup_mshr_join_demand),
      .lookup_mshr_join_walk_i     (lookup_mshr_join_walk),
      .lookup_mshr_compare_line_i  (lookup_compare_line),
      .mshr_lookup_hit_o           (mshr_lookup_hit),
      .mshr_lookup_hit_index_o     (mshr_lookup_hit_index),
      .lookup_mshr_poison_hit_i    (lookup_mshr_poison_hit),
      .lookup_mshr_poison_all_i    (lookup_mshr_poison_all),
      .fill_mshr_beat_valid_i      (fill_beat_valid),
      .fill_mshr_beat_index_i      (fill_beat_index),
      .fill_mshr_beat_chunk_i      (fill_beat_chunk),
      .fill_mshr_beat_data_i       (fill_beat_data),
      .fill_mshr_beat_error_i      (fill_beat_error),
      .fill_mshr_free_valid_i      (fill_install_valid),
      .fill_mshr_free_index_i      (fill_install_index),
      .mshr_valid_o                (mshr_valid),
      .mshr_line_o                 (mshr_line),
      .mshr_chunk_o                (mshr_chunk),
      .mshr_demand_o               (mshr_demand),
      .mshr_walk_o                 (mshr_walk),
      .mshr_prefetch_o             (mshr_prefetch),
      .mshr_poison_o               (mshr_poison),
      .mshr_error_o                (mshr_error),
      .mshr_received_o             (mshr_received),
      .mshr_buffer_o               (mshr_buffer)
  );

  // FILL PATH
  sav_icache_fill #(
      .MshrCount(MshrCount)
  ) u_fill (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .lookup_fill_alloc_valid_i  (lookup_mshr_alloc_valid),
      .lookup_fill_alloc_index_i  (mshr_lookup_alloc_index),
      .lookup_fill_alloc_line_i   (lookup_mshr_alloc_line),
      .lookup_fill_alloc_chunk_i  (lookup_mshr_alloc_chunk),
      .mshr_fill_valid_i          (mshr_valid),
      .mshr_fill_line_i           (mshr_line),
      .mshr_fill_chunk_i          (mshr_chunk),
      .mshr_fill_received_i       (mshr_received),
      .lookup_fill_pinned_i       (lookup_fill_pinned),
      .icache_ace_ar_valid_o      (icache_ace_ar_valid_o),
      .icache_ace_ar_o            (icache_ace_ar_o),
      .ace_icache_ar_ready_i      (ace_icache_ar_ready_i),
      .ace_icache_r_valid_i       (ace_icache_r_valid_i),
      .ace_icache_r_i             (ace_icache_r_i),
      .icache_ace_r_ready_o       (icache_ace_r_ready_o),
      .icache_ace_rack_o          (icache_ace_rack_o),
      .fill_mshr_beat_valid_o     (fill_beat_valid),
      .fill_mshr_beat_index_o     (fill_beat_index),
      .fill_mshr_beat_chunk_o     (fill_beat_chunk),
      .fill_mshr_beat_data_o      (fill_beat_data),
      .fill_mshr_beat_error_o     (fill_beat_error),
      .fill_csr_pass_dirty_o      (fill_pass_dirty),
      .lookup_fill_data_lookup_i  (lookup_fill_data_lookup),
      .fill_lookup_install_force_o(fill_install_force),
      .fill_install_valid_o       (fill_install_valid),
      .fill_install_index_o       (fill_install_index)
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

  // PREFETCH PROBES
  // Probe payload, not looked up in this configuration
  // verilator lint_off UNUSEDSIGNAL
  logic probe_unused;
  // verilator lint_on UNUSEDSIGNAL
  logic probe_ready_q;

  assign probe_unused = pfe_icache_probe_valid_i ^ (^pfe_icache_probe_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_ready_q <= 1'b0;
    end else begin
      probe_ready_q <= 1'b1;
    end
  end

  assign icache_pfe_probe_ready_o = probe_ready_q;

  // EVENTS AND STATUS
  always_comb begin
    icache_csr_events_o                  = '0;
    icache_csr_events_o.demand_miss      = lookup_demand_miss;
    icache_csr_events_o.snoop            = snoop_event;
    icache_csr_events_o.snoop_invalidate = snoop_invalidate_event;
  end

  assign icache_csr_status_o.pass_dirty = fill_pass_dirty;

endmodule
