// MMU model for the translation port, with a small ITLB and page-table walks.
//
// Ports carry the names of the sav_top translation ports with the directions turned.
// Knobs: hit_latency, walk_min, walk_max, walk_permille (demand hits that walk anyway),
//   ready_permille, default_identity (an unmapped VPN maps to itself), itlb_entries,
//   max_outstanding, hold_answers (no response leaves while set; the top test redirects
//   in that window), slow_ready (ready low for slow_low_min to slow_low_max cycles at a
//   time, and the VPN and kind taken at the first cycle of valid and answered at the
//   handshake).
// Page map tasks: map(vpn, ppn), fault(vpn, page_fault) (0 gives an access fault),
//   unmap(vpn), itlb_flush(), report().
// Demand requests hit the ITLB after hit_latency cycles or walk for walk_min to walk_max
//   cycles, then return XLATE_OK or the fault. Prefetch requests return XLATE_OK only for a
//   page in the ITLB (recent demand pages), XLATE_MISS otherwise, and the fault of a
//   faulting page. Responses come in request order, one per request, at most one a cycle.
// Checks: request valid known and low in reset, payload known while valid, at most
//   max_outstanding requests unanswered, a request not accepted offered again unchanged in
//   the next cycle unless a redirect came in its cycle, and no XLATE_MISS answer to a
//   request that was demand at its handshake.
module sav_tb_mmu
  import sav_pkg::*;
  import sav_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        be_ifu_redirect_valid_i,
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
  bit          slow_ready = 0;
  int unsigned slow_low_min = 2;
  int unsigned slow_low_max = 8;
  int unsigned slow_high_max = 2;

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
  page_t       pages                                                              [vpn_t];
  vpn_t        itlb                                                               [    $];
  pending_t    pending                                                            [    $];
  cycle_t      last_due = 0;
  bit          valid_prev = 0;
  cycle_t      last_accept_cycle = 0;
  bit          offered_q = 0;  // valid and not accepted in the last cycle
  bit          offered_redirect_q = 0;
  xlate_req_t  offered_req_q;
  bit          taken_valid = 0;  // slow_ready: request taken before its handshake
  xlate_req_t  taken_req;
  bit          ready_level = 0;
  int unsigned stretch_left = 0;

  // STATISTICS
  int unsigned demand_count = 0;
  int unsigned prefetch_count = 0;
  int unsigned walk_count = 0;
  int unsigned miss_count = 0;
  int unsigned fault_count = 0;
  int unsigned withdrawn_count = 0;
  int unsigned max_seen_outstanding = 0;
  int unsigned held_off_count = 0;
  int unsigned unstable_count = 0;
  int unsigned taken_early_count = 0;
  int unsigned demand_miss_count = 0;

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

  function automatic string describe(xlate_req_t req);
    string kind = "demand";
    if (req.prefetch) kind = "prefetch";
    return $sformatf("{VPN %h, %s}", req.vpn, kind);
  endfunction

  // REQUESTS
  // In slow_ready mode req is the request taken at first sight, and kind_at_port is the kind
  // shown at the handshake, which is what the IFU routes the answer by.
  function automatic void accept(xlate_req_t req, logic kind_at_port);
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
    if (p.resp.result == XLATE_MISS && !kind_at_port) begin
      demand_miss_count++;
      fail($sformatf("XLATE_MISS answers %s, demand at its handshake", describe(req)));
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
      last_due = 0;
      valid_prev = 0;
      offered_q = 0;
      offered_redirect_q = 0;
      taken_valid = 0;
      ready_level = 0;
      stretch_left = 0;
      mmu_ifu_req_ready_i  <= 1'b0;
      mmu_ifu_resp_valid_i <= 1'b0;
      mmu_ifu_resp_i       <= '0;
    end else begin
      if ($isunknown(ifu_mmu_req_valid_o)) fail("request valid unknown");

      // HELD REQUEST
      // Withdrawal is legal only in the cycle after a redirect.
      if (offered_q && !offered_redirect_q) begin
        if (ifu_mmu_req_valid_o !== 1'b1) begin
          unstable_count++;
          fail($sformatf(
               "request %s not accepted in cycle %0d, withdrawn without a redirect",
               describe(
                   offered_req_q
               ),
               cycle - 1
               ));
        end else if (ifu_mmu_req_o.vpn !== offered_req_q.vpn ||
                     ifu_mmu_req_o.prefetch !== offered_req_q.prefetch) begin
          unstable_count++;
          fail($sformatf(
               "request %s not accepted in cycle %0d, replaced by %s",
               describe(
                   offered_req_q
               ),
               cycle - 1,
               describe(
                   ifu_mmu_req_o
               )
               ));
        end
      end

      if (ifu_mmu_req_valid_o) begin
        if ($isunknown(ifu_mmu_req_o)) begin
          fail("request payload unknown");
        end else begin
          if (slow_ready && !taken_valid) begin
            taken_valid = 1;
            taken_req   = ifu_mmu_req_o;
            if (!mmu_ifu_req_ready_i) taken_early_count++;
          end
          if (mmu_ifu_req_ready_i) begin
            accept(slow_ready ? taken_req : ifu_mmu_req_o, ifu_mmu_req_o.prefetch);
            taken_valid = 0;
          end else begin
            held_off_count++;
          end
        end
      end else if (valid_prev) begin
        withdrawn_count++;
      end
      // After a redirect the next request is taken afresh.
      if (be_ifu_redirect_valid_i === 1'b1) taken_valid = 0;
      valid_prev = ifu_mmu_req_valid_o && !mmu_ifu_req_ready_i;
      offered_q = ifu_mmu_req_valid_o === 1'b1 && !mmu_ifu_req_ready_i;
      offered_req_q = ifu_mmu_req_o;
      offered_redirect_q = be_ifu_redirect_valid_i === 1'b1;
      if (last_due < cycle) last_due = cycle;

      // READY
      if (slow_ready) begin
        if (stretch_left == 0) begin
          ready_level = !ready_level;
          stretch_left = ready_level ? 1 + $urandom % slow_high_max :
              slow_low_min + $urandom % (slow_low_max - slow_low_min + 1);
        end
        stretch_left--;
        mmu_ifu_req_ready_i <= ready_level;
      end else begin
        mmu_ifu_req_ready_i <= ($urandom % 1000) < ready_permille;
      end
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
    $display(
        "INFO xlate hold: %0d cycles held off by ready, %0d requests changed before acceptance, %0d taken before ready, %0d XLATE_MISS answers to demand requests",
        held_off_count, unstable_count, taken_early_count, demand_miss_count);
  endfunction

endmodule
