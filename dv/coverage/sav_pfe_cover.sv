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
    input logic        probe_throttled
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

endmodule
