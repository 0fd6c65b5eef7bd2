module sav_csr_cover
  import sav_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input sav_events_t events_q,
    input logic        counter_clear,
    input logic        apb_csr_psel_i,
    input logic        apb_csr_penable_i,
    input logic        csr_apb_pready_o,
    input logic        csr_apb_pslverr_o,
    input sav_status_t icache_csr_status_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // COUNTER INCREMENTS
  // The cycle counter has no event and counts every cycle.
  count_bytes :
  cover property (events_q.bytes_delivered != '0);
  count_bytes_full_chunk :
  cover property (events_q.bytes_delivered == 6'd32);
  count_demand_miss :
  cover property (events_q.demand_miss);
  count_pb_hit :
  cover property (events_q.pb_hit);
  count_mshr_merge :
  cover property (events_q.mshr_merge);
  count_prefetch_issued :
  cover property (events_q.prefetch_issued);
  count_prefetch_dropped :
  cover property (events_q.prefetch_dropped);
  count_btb_lookup :
  cover property (events_q.btb_lookup);
  count_btb_miss :
  cover property (events_q.btb_miss);
  count_walk :
  cover property (events_q.walk);
  count_install :
  cover property (events_q.install);
  count_fifo_hit :
  cover property (events_q.fifo_hit);
  count_snoop :
  cover property (events_q.snoop);
  count_snoop_invalidate :
  cover property (events_q.snoop_invalidate);
  count_redirect :
  cover property (events_q.redirect);
  count_train_drop :
  cover property (events_q.train_drop);
  counters_cleared :
  cover property (counter_clear);
  clear_with_event :
  cover property (counter_clear && events_q.demand_miss);

  // APB
  apb_error :
  cover property (apb_csr_psel_i && apb_csr_penable_i && csr_apb_pready_o && csr_apb_pslverr_o);
  pass_dirty_status :
  cover property (icache_csr_status_i.pass_dirty);

endmodule
