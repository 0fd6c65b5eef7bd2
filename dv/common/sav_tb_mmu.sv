// MMU model for the translation port, with a small ITLB and page-table walks.
//
// Ports carry the names of the sav_top translation ports with the directions turned.
// Knobs: hit_latency, walk_min, walk_max, walk_permille (demand hits that walk anyway),
//   ready_permille, default_identity (an unmapped VPN maps to itself), itlb_entries,
//   max_outstanding, hold_answers (no response leaves while set; the top test redirects
//   in that window).
// Page map tasks: map(vpn, ppn), fault(vpn, page_fault) (0 gives an access fault),
//   unmap(vpn), itlb_flush(), report().
// Demand requests hit the ITLB after hit_latency cycles or walk for walk_min to walk_max
//   cycles, then return XLATE_OK or the fault. Prefetch requests return XLATE_OK only for a
//   page in the ITLB (recent demand pages), XLATE_MISS otherwise, and the fault of a
//   faulting page. Responses come in request order, one per request, at most one a cycle.
// Checks: request valid known and low in reset, payload known while valid, at most
//   max_outstanding requests unanswered.
module sav_tb_mmu
  import sav_pkg::*;
  import sav_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        ifu_mmu_req_valid_o,
    input  xlate_req_t  ifu_mmu_req_o,
    output logic        mmu_ifu_req_ready_i,
    output logic        mmu_ifu_resp_valid_i,
    output xlate_resp_t mmu_ifu_resp_i
);

  // KNOBS
  int unsigned hit_latency = 1;
  int unsigned walk_min = 8;
  int unsigned walk_max = 60;
  int unsigned walk_permille = 0;
  int unsigned ready_permille = 800;
  bit          default_identity = 1;
  int unsigned itlb_entries = 32;
  int unsigned max_outstanding = 4;
  bit          hold_answers = 0;
  int unsigned max_errors = 20;

  // STATE
  typedef struct {
    ppn_t          ppn;
    xlate_result_e result;
  } page_t;

  typedef struct {
    xlate_resp_t resp;
    cycle_t      due;
    cycle_t      accepted;
  } pending_t;

  cycle_t      cycle = 0;
  int unsigned errors = 0;
  page_t       pages                    [vpn_t];
  vpn_t        itlb                     [    $];
  pending_t    pending                  [    $];
  cycle_t      last_due = 0;
  bit          valid_prev = 0;
  cycle_t      last_accept_cycle = 0;

  // STATISTICS
  int unsigned demand_count = 0;
  int unsigned prefetch_count = 0;
  int unsigned walk_count = 0;
  int unsigned miss_count = 0;
  int unsigned fault_count = 0;
  int unsigned withdrawn_count = 0;
  int unsigned max_seen_outstanding = 0;

  function automatic void fail(string msg);
    errors++;
    $display("%0d sav_tb_mmu ERROR: %s", cycle, msg);
    if (errors > max_errors) $fatal(1, "sav_tb_mmu: more than %0d errors", max_errors);
  endfunction

  // PAGE MAP
  function automatic void map(vpn_t vpn, ppn_t ppn);
    pages[vpn] = '{ppn: ppn, result: XLATE_OK};
  endfunction

  function automatic void fault(vpn_t vpn, bit page_fault);
    pages[vpn] = '{ppn: '0, result: page_fault ? XLATE_PAGE_FAULT : XLATE_ACCESS_FAULT};
    itlb_drop(vpn);
  endfunction

  function automatic void unmap(vpn_t vpn);
    pages.delete(vpn);
    itlb_drop(vpn);
  endfunction

  function automatic void itlb_flush();
    itlb.delete();
  endfunction

  function automatic page_t walk(vpn_t vpn);
    if (pages.exists(vpn)) return pages[vpn];
    if (default_identity) return '{ppn: ppn_t'(vpn), result: XLATE_OK};
    return '{ppn: '0, result: XLATE_PAGE_FAULT};
  endfunction

  // ITLB
  function automatic bit itlb_hit(vpn_t vpn);
    foreach (itlb[i]) if (itlb[i] == vpn) return 1;
    return 0;
  endfunction

  function automatic void itlb_drop(vpn_t vpn);
    for (int i = itlb.size() - 1; i >= 0; i--) if (itlb[i] == vpn) itlb.delete(i);
  endfunction

  function automatic void itlb_touch(vpn_t vpn);
    itlb_drop(vpn);
    itlb.push_back(vpn);
    while (itlb.size() > itlb_entries) void'(itlb.pop_front());
  endfunction

  // REQUESTS
  function automatic void accept(xlate_req_t req);
    page_t       page = walk(req.vpn);
    pending_t    p;
    int unsigned latency = hit_latency;
    p.resp.ppn = page.ppn;
    p.resp.result = page.result;
    if (req.prefetch) begin
      prefetch_count++;
      if (page.result == XLATE_OK && !itlb_hit(req.vpn)) begin
        p.resp.result = XLATE_MISS;
        miss_count++;
      end
    end else begin
      demand_count++;
      if (!itlb_hit(req.vpn) || ($urandom % 1000) < walk_permille) begin
        latency = walk_min + $urandom % (walk_max - walk_min + 1);
        walk_count++;
      end
      if (page.result == XLATE_OK) itlb_touch(req.vpn);
    end
    if (p.resp.result != XLATE_OK) begin
      p.resp.ppn = ppn_t'({$urandom, $urandom});
      if (p.resp.result != XLATE_MISS) fault_count++;
    end
    if (latency < 1) latency = 1;
    p.accepted = cycle;
    p.due = cycle + latency;
    if (p.due <= last_due) p.due = last_due + 1;
    last_due = p.due;
    pending.push_back(p);
    last_accept_cycle = cycle;
    if (pending.size() > max_seen_outstanding) max_seen_outstanding = pending.size();
    if (pending.size() > max_outstanding)
      fail($sformatf("%0d translation requests outstanding", pending.size()));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      last_due   = 0;
      valid_prev = 0;
      mmu_ifu_req_ready_i  <= 1'b0;
      mmu_ifu_resp_valid_i <= 1'b0;
      mmu_ifu_resp_i       <= '0;
    end else begin
      if ($isunknown(ifu_mmu_req_valid_o)) fail("request valid unknown");
      if (ifu_mmu_req_valid_o) begin
        if ($isunknown(ifu_mmu_req_o)) fail("request payload unknown");
        else if (mmu_ifu_req_ready_i) accept(ifu_mmu_req_o);
      end else if (valid_prev) begin
        withdrawn_count++;
      end
      valid_prev = ifu_mmu_req_valid_o && !mmu_ifu_req_ready_i;
      if (last_due < cycle) last_due = cycle;

      mmu_ifu_req_ready_i <= ($urandom % 1000) < ready_permille;
      if (!hold_answers && pending.size() > 0 && pending[0].due <= cycle + 1) begin
        pending_t p;
        p = pending.pop_front();
        mmu_ifu_resp_valid_i <= 1'b1;
        mmu_ifu_resp_i <= p.resp;
      end else begin
        mmu_ifu_resp_valid_i <= 1'b0;
        mmu_ifu_resp_i <= '0;
      end
    end
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i) begin
    if (!rst_ni && ifu_mmu_req_valid_o === 1'b1) fail("request valid in reset");
  end

  function automatic void report();
    $display("sav_tb_mmu: %0d demand (%0d walks), %0d prefetch (%0d misses), %0d faults",
             demand_count, walk_count, prefetch_count, miss_count, fault_count);
    $display("sav_tb_mmu: %0d withdrawn, max %0d outstanding, %0d errors", withdrawn_count,
             max_seen_outstanding, errors);
  endfunction

endmodule
