// Passive record of the counted outcome of each fetch lookup of the L1-I.
module sav_tgt_lookup_monitor
  import sav_pkg::*;
  import sav_tgt_btb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       fetch_push_i,
    input logic       fetch_update_i,
    input line_addr_t fetch_line_i,
    input logic       demand_miss_i,
    input logic       pb_hit_i,
    input logic       mshr_merge_i
);

  // The event pulses leave the lookup with the fetch result that they count, so each is
  // charged to the line of the fetch queue write in the same cycle.
  always @(posedge clk_i) begin
    if (rst_ni && (demand_miss_i || pb_hit_i || mshr_merge_i)) begin
      if (!(fetch_push_i || fetch_update_i)) lookup_events_unmatched++;
      else if (demand_miss_i) lookup_outcomes[fetch_line_i] = LOOKUP_DEMAND_MISS;
      else if (pb_hit_i) lookup_outcomes[fetch_line_i] = LOOKUP_PB_HIT;
      else lookup_outcomes[fetch_line_i] = LOOKUP_MERGE;
    end
  end

endmodule
