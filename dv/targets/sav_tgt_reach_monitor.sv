// Passive check that the lines of a page translated on demand come from prefetch.
module sav_tgt_reach_monitor
  import sav_pkg::*;
  import sav_tb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input bit                window_open_i,
    input logic              mmu_req_valid_i,
    input logic              mmu_req_ready_i,
    input xlate_req_t        mmu_req_i,
    input logic              mmu_resp_valid_i,
    input xlate_resp_t       mmu_resp_i,
    input logic              fetch_req_valid_i,
    input icache_fetch_req_t fetch_req_i,
    input logic              fetch_req_ready_i,
    input logic              ar_valid_i,
    input ace_ar_t           ar_i,
    input logic              ar_ready_i,
    input int unsigned       walk_max_i,
    input int unsigned       llc_latency_i
);

  // RULE
  // Seen at the MMU and ACE ports and at the fetch request net of sav_top:
  // - A visit of a line opens at an accepted fetch chunk request for it when fetch has not
  //   requested the line in the previous VisitGap cycles. The sequential loop takes at least
  //   8,192 cycles a pass at 32 bytes per cycle, so each pass visits a line once.
  // - The visit is a demand miss when the first AR of the line at or after the visit's first
  //   request comes two or more cycles after it, within MissBound cycles. An AR leaves at the
  //   earliest in the cycle after its MSHR allocation, so an AR in the request's own cycle
  //   or the next was allocated no later than the request (a late prefetch, counted apart).
  //   With no AR the line was held (prefetch buffer, MSHR or array) when fetch asked.
  // - A visit is in grace when a demand-kind translation of the line's page was answered
  //   XLATE_OK at most grace_cycles before the visit opened. The grace is the MMU model's
  //   longest walk plus one LLC round trip, because the prefetch engine can only start on
  //   the page once that answer is in, and its own translation may queue behind a walk.
  // - Visits opening in the measurement window, at least MissBound cycles before it closes,
  //   are judged. The check passes when no visit outside grace is a demand miss.
  localparam int unsigned VisitGap = 1024;
  localparam int unsigned MissBound = 1024;  // MSHR wait plus lookup, far above one LLC trip
  localparam int unsigned PrintLimit = 8;

  typedef logic [PpnWidth-1:0] page_t;

  typedef struct {
    line_addr_t      line;
    longint unsigned opened;
    bit              in_grace;
    bit              decided;
    bit              demand_miss;
    bit              late_read;
    longint unsigned since_answer;  // cycles from the page's demand answer, or '1
  } visit_t;

  // KNOBS
  bit enabled = 1'b0;
  string test_name = "";

  // STATE
  longint unsigned cycle = 0;
  longint unsigned grace_cycles = 0;
  bit window_was_open = 1'b0;
  bit reported = 1'b0;
  bit xlate_kinds[$];  // prefetch kind of each accepted request, in order
  longint unsigned demand_answer[page_t];
  longint unsigned last_fetch[line_addr_t];
  int unsigned open_visit[line_addr_t];
  visit_t visits[$];

  // WINDOW TALLIES
  int unsigned demand_answers = 0;
  int unsigned prefetch_misses = 0;
  bit demand_pages[page_t];

  function automatic page_t page_of(line_addr_t line);
    return line[LineAddrWidth-1:PageOffsetWidth-LineOffsetWidth];
  endfunction

  // TRANSLATIONS
  // A request may be answered in the cycle it is accepted.
  always @(posedge clk_i) begin
    if (enabled && rst_ni) begin
      if (mmu_req_valid_i === 1'b1 && mmu_req_ready_i === 1'b1)
        xlate_kinds.push_back(mmu_req_i.prefetch);
      if (mmu_resp_valid_i === 1'b1 && xlate_kinds.size() > 0) begin
        if (!xlate_kinds.pop_front()) begin
          if (mmu_resp_i.result == XLATE_OK) begin
            demand_answer[mmu_resp_i.ppn] = cycle;
            if (window_open_i) begin
              demand_answers++;
              demand_pages[mmu_resp_i.ppn] = 1'b1;
            end
          end
        end else if (mmu_resp_i.result == XLATE_MISS && window_open_i) begin
          prefetch_misses++;
        end
      end
    end
  end

  // FETCH VISITS AND READS
  always @(posedge clk_i) begin
    if (enabled && rst_ni) begin
      if (fetch_req_valid_i === 1'b1 && fetch_req_ready_i === 1'b1) begin
        automatic line_addr_t line = fetch_req_i.addr[ChunkAddrWidth-1:1];
        if (!last_fetch.exists(line) || cycle - last_fetch[line] >= VisitGap) begin
          if (window_open_i) open(line);
          else open_visit.delete(line);
        end
        last_fetch[line] = cycle;
      end
      if (ar_valid_i === 1'b1 && ar_ready_i === 1'b1) note_read(line_of(ar_i.addr));
    end
  end

  function automatic void open(line_addr_t line);
    visit_t visit;
    page_t  page = page_of(line);
    visit.line = line;
    visit.opened = cycle;
    visit.decided = 1'b0;
    visit.demand_miss = 1'b0;
    visit.late_read = 1'b0;
    visit.since_answer = demand_answer.exists(page) ? cycle - demand_answer[page] : '1;
    visit.in_grace = visit.since_answer <= grace_cycles;
    open_visit[line] = visits.size();
    visits.push_back(visit);
  endfunction

  function automatic void note_read(line_addr_t line);
    int unsigned index;
    if (!open_visit.exists(line)) return;
    index = open_visit[line];
    if (visits[index].decided || cycle - visits[index].opened >= MissBound) return;
    visits[index].decided = 1'b1;
    if (cycle <= visits[index].opened + 1) visits[index].late_read = 1'b1;
    else visits[index].demand_miss = 1'b1;
  endfunction

  // VERDICT
  function automatic void report(longint unsigned window_end);
    int unsigned judged = 0;
    int unsigned in_grace = 0;
    int unsigned misses = 0;
    int unsigned misses_in_grace = 0;
    int unsigned late_reads = 0;
    int unsigned printed = 0;
    bit          miss_pages          [page_t];
    bit          ok;
    foreach (visits[i]) begin
      if (visits[i].opened + MissBound > window_end) continue;
      judged++;
      if (visits[i].late_read) late_reads++;
      if (visits[i].in_grace) begin
        in_grace++;
        if (visits[i].demand_miss) misses_in_grace++;
      end else if (visits[i].demand_miss) begin
        misses++;
        miss_pages[page_of(visits[i].line)] = 1'b1;
        if (printed < PrintLimit) begin
          printed++;
          if (visits[i].since_answer == '1)
            $display(
                "%0d demand miss on line %h, page never translated by a demand request",
                visits[i].opened,
                {
                  visits[i].line, 6'd0
                }
            );
          else
            $display(
                "%0d demand miss on line %h, %0d cycles after its page's demand answer",
                visits[i].opened,
                {
                  visits[i].line, 6'd0
                },
                visits[i].since_answer
            );
        end
      end
    end
    ok = misses == 0 && judged > in_grace && demand_answers > 0;
    $display(
        "%s %s reach_verdict %s grace_cycles=%0d line_visits_judged=%0d in_grace=%0d demand_misses_outside_grace=%0d pages_with_such_misses=%0d demand_misses_in_grace=%0d reads_in_request_cycle_or_next=%0d demand_translations=%0d demand_pages=%0d prefetch_translation_misses=%0d",
        ok ? "INFO" : "FAIL", test_name, ok ? "PASS" : "FAIL", grace_cycles, judged, in_grace,
        misses, miss_pages.num(), misses_in_grace, late_reads, demand_answers, demand_pages.num(),
        prefetch_misses);
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (enabled && !reported) begin
      if (window_open_i && !window_was_open)
        grace_cycles = longint'(walk_max_i) + longint'(llc_latency_i);
      if (!window_open_i && window_was_open) begin
        reported = 1'b1;
        report(cycle);
      end
      window_was_open = window_open_i;
    end
  end

  initial begin
    if ($test$plusargs("reach_check")) enabled = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
  end

endmodule
