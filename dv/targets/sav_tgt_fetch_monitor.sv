// Passive record of fetch requests and walk stalls at the top level.
module sav_tgt_fetch_monitor
  import sav_pkg::*;
  import sav_tgt_btb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              fetch_req_valid_i,
    input icache_fetch_req_t fetch_req_i,
    input logic              fetch_req_ready_i,
    input logic              walk_active_i,
    input logic              dec_valid_i,
    input logic              dec_ready_i
);

  longint unsigned cycle = 0;

  // The BTB monitor counts the same clock edges from time zero, so both cycles agree.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (fetch_req_valid_i && fetch_req_ready_i) begin
        if (!first_request.exists(fetch_req_i.addr)) first_request[fetch_req_i.addr] = cycle;
        chunk_requests[fetch_req_i.addr].push_back(cycle);
      end
      if (walk_active_i) begin
        walk_cycles++;
        if (dec_ready_i && !dec_valid_i) walk_lost_cycles++;
      end
    end
    cycle++;
  end

endmodule
