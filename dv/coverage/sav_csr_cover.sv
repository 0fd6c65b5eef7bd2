module sav_csr_cover
  import sav_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input sav_events_t top_csr_events_i,
    input sav_events_t events_q,
    input logic        counter_clear,
    input logic        write_status,
    input logic        read_counter_low,
    input apb_req_t    apb_csr_req_i,
    input logic        apb_csr_psel_i,
    input logic        apb_csr_penable_i,
    input logic        csr_apb_pready_o,
    input logic        csr_apb_pslverr_o,
    input sav_status_t icache_csr_status_i
);

  localparam logic [3:0] CounterPage = 4'h1;  // PADDR[11:8] of 0x100 to 0x184
  localparam logic [4:0] LastCounter = 5'd16;

  logic       read_counter_high;
  logic [4:0] low_counter_q;
  logic       low_read_q;

  assign read_counter_high = apb_csr_psel_i && apb_csr_penable_i && csr_apb_pready_o &&
      !apb_csr_req_i.write && (apb_csr_req_i.addr[11:8] == CounterPage) &&
      (apb_csr_req_i.addr[7:3] <= LastCounter) && (apb_csr_req_i.addr[2:0] == 3'b100);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_read_q    <= 1'b0;
      low_counter_q <= '0;
    end else if (read_counter_low) begin
      low_read_q    <= 1'b1;
      low_counter_q <= apb_csr_req_i.addr[7:3];
    end
  end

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
  count_committed_btb_miss :
  cover property (events_q.committed_btb_miss);
  committed_btb_miss_with_clear :
  cover property (counter_clear && top_csr_events_i.committed_btb_miss);
  counters_cleared :
  cover property (counter_clear);
  count_dropped_three :
  cover property (events_q.prefetch_dropped == 2'd3);
  // The first is an event of the cycle before the clear, the second one of the clearing cycle.
  clear_with_event :
  cover property (counter_clear && events_q.demand_miss);
  clear_with_new_event :
  cover property (counter_clear && top_csr_events_i.demand_miss);
  shadow_of_other_counter :
  cover property (read_counter_high && low_read_q && (low_counter_q != apb_csr_req_i.addr[7:3]));

  // APB
  apb_error :
  cover property (apb_csr_psel_i && apb_csr_penable_i && csr_apb_pready_o && csr_apb_pslverr_o);
  pass_dirty_status :
  cover property (icache_csr_status_i.pass_dirty);
  status_clear_with_error :
  cover property (write_status && apb_csr_req_i.wdata[0] && icache_csr_status_i.pass_dirty);

endmodule
