module sav_pfe_cover
  import sav_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input sav_config_t csr_pfe_config_i,
    input logic        bpu_pfe_walk_active_i,
    input logic        ftq_pfe_valid_i,
    input logic        pfe_icache_probe_valid_o,
    input logic        icache_pfe_probe_ready_i,
    input logic        icache_pfe_pb_full_i,
    input logic        xlate_pfe_resp_valid_i,
    input xlate_resp_t xlate_pfe_resp_i,
    input logic        probe_throttled,
    input logic        flush,
    input logic        enable,
    input logic        icache_pfe_demand_miss_i,
    input logic        ahead,
    input logic        rewind,
    input logic        rescan_q,
    input logic        missed_release,
    input logic        missed_return_q,
    input logic        response_pop,
    input logic        response_ok,
    input logic        demand_cover,
    input logic        abandoned,
    input logic        skip_q,
    input logic        trim,
    input logic        scan_slot_done,
    input logic        scan_pass
);

  logic walk_active_q;
  logic walk_start;
  logic probe_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
    end else begin
      walk_active_q <= bpu_pfe_walk_active_i;
    end
  end

  assign walk_start = bpu_pfe_walk_active_i && !walk_active_q;
  assign probe_fire = pfe_icache_probe_valid_o && icache_pfe_probe_ready_i;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // THROTTLE
  walk_depth_0 :
  cover property (walk_start && csr_pfe_config_i.prefetch_enable &&
                  (csr_pfe_config_i.throttle_depth == 4'd0));
  walk_depth_1 :
  cover property (walk_start && csr_pfe_config_i.prefetch_enable &&
                  (csr_pfe_config_i.throttle_depth == 4'd1));
  walk_depth_8 :
  cover property (walk_start && csr_pfe_config_i.prefetch_enable &&
                  (csr_pfe_config_i.throttle_depth == 4'd8));
  walk_depth_8_probe :
  cover property (probe_fire && bpu_pfe_walk_active_i && (csr_pfe_config_i.throttle_depth == 4'd8));
  throttled :
  cover property (probe_throttled && bpu_pfe_walk_active_i);

  // PROBES
  probe_sent :
  cover property (probe_fire);
  probe_back_pressure :
  cover property (pfe_icache_probe_valid_o && !icache_pfe_probe_ready_i);
  pb_full_holds_probes :
  cover property (icache_pfe_pb_full_i && ftq_pfe_valid_i);
  itlb_miss_drop :
  cover property (xlate_pfe_resp_valid_i && (xlate_pfe_resp_i.result == XLATE_MISS));
  prefetch_off :
  cover property (!csr_pfe_config_i.prefetch_enable && ftq_pfe_valid_i);
  miss_answered_by_demand :
  cover property (response_pop && demand_cover);
  // A translation miss answered in the cycle in which a held probe is withdrawn. Answers in
  // a flush cycle are discarded, so only a withdrawal by the enable going low meets one.
  drop_and_withdraw :
  cover property (abandoned && response_pop && !response_ok);

  // POINTER RETURN AND RE-SCAN
  return_on_demand_miss :
  cover property (rewind && !rescan_q);
  rescan_after_itlb_drop :
  cover property (rewind && rescan_q);
  dropped_page_released_by_fetch :
  cover property (missed_release && !flush && !rewind);
  return_after_list_release :
  cover property (rewind && missed_return_q && !rescan_q);
  demand_miss_not_ahead :
  cover property (icache_pfe_demand_miss_i && enable && !flush && !ahead);
  return_lost_to_flush :
  cover property (icache_pfe_demand_miss_i && enable && flush && ahead);
  // After a return, a block that fetch has not touched is listed whole, one that fetch has
  // started is listed from its first line not requested, and one whose lines fetch has all
  // requested is passed over.
  return_lists_untouched_block :
  cover property (skip_q && !trim && scan_slot_done);
  return_lists_rest_of_block :
  cover property (trim && scan_slot_done);
  return_passes_requested_lines :
  cover property (scan_pass);

endmodule
