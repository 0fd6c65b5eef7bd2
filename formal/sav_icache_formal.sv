// Formal environment of the instruction cache at small sizes.
module sav_icache_formal
  import sav_pkg::*;
#(
    parameter int unsigned MshrCount    = 4,
    parameter int unsigned PbLines      = 4,
    parameter int unsigned SetWidth     = 2,
    parameter int unsigned FetchDepth   = 2,
    parameter int unsigned FtqDepth     = 8,
    parameter int unsigned CrReadyBound = 4,  // CRREADY within this many cycles of CRVALID
    parameter int unsigned LineBits     = 5   // lines differ in their low bits only
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        redirect_valid_i,
    input redirect_t                   redirect_i,
    input logic                        fetch_valid_i,
    input logic      [     LineBits:0] fetch_chunk_i,
    input logic                        fetch_kill_i,
    input logic                        walk_valid_i,
    input logic      [   LineBits-1:0] walk_line_i,
    input logic      [WalkIdWidth-1:0] walk_id_i,
    input logic                        probe_valid_i,
    input logic      [   LineBits-1:0] probe_line_i,
    input block_id_t                   probe_block_i,
    input logic                        probe_fresh_i,
    input block_id_t                   fetch_id_i,
    input logic                        ar_ready_i,
    input logic                        r_valid_i,
    input ace_r_t                      r_i,
    input logic                        ac_valid_i,
    input logic      [   LineBits-1:0] ac_line_i,
    input logic      [            3:0] ac_snoop_i,
    input logic                        cr_ready_i
);

  localparam int unsigned IndexWidth = $clog2(MshrCount);

  // ADDRESSES
  // Every request draws its line from a small window, so the compares fold
  // to a few bits. Each set still sees more lines than it has ways.
  icache_fetch_req_t fetch_req;
  icache_walk_req_t  walk_req;
  icache_probe_req_t probe_req;
  ace_ac_t           ac;

  assign fetch_req.addr     = ChunkAddrWidth'(fetch_chunk_i);
  assign walk_req.line      = LineAddrWidth'(walk_line_i);
  assign walk_req.walk_id   = walk_id_i;
  assign probe_req.line     = LineAddrWidth'(probe_line_i);
  assign probe_req.block_id = probe_block_i;
  assign probe_req.fresh    = probe_fresh_i;
  assign ac.addr            = {LineAddrWidth'(ac_line_i), {LineOffsetWidth{1'b0}}};
  assign ac.snoop           = ac_snoop_i;
  assign ac.prot            = '0;

  // DUT
  logic               fetch_ready;
  logic               fetch_resp_valid;
  icache_fetch_resp_t fetch_resp;
  logic               walk_ready;
  logic               walk_resp_valid;
  icache_walk_resp_t  walk_resp;
  logic               probe_ready;
  logic               demand_miss;
  logic               pb_full;
  logic               ar_valid;
  ace_ar_t            ar;
  logic               r_ready;
  logic               rack;
  logic               ac_ready;
  logic               cr_valid;
  ace_cr_t            cr;
  sav_events_t        events;
  sav_status_t        status;

  sav_icache #(
      .MshrCount (MshrCount),
      .PbLines   (PbLines),
      .SetWidth  (SetWidth),
      .FetchDepth(FetchDepth),
      .FtqDepth  (FtqDepth)
  ) u_dut (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .be_icache_redirect_valid_i  (redirect_valid_i),
      .be_icache_redirect_i        (redirect_i),
      .fetch_icache_req_valid_i    (fetch_valid_i),
      .fetch_icache_req_i          (fetch_req),
      .icache_fetch_req_ready_o    (fetch_ready),
      .icache_fetch_resp_valid_o   (fetch_resp_valid),
      .icache_fetch_resp_o         (fetch_resp),
      .fetch_icache_kill_i         (fetch_kill_i),
      .ftq_icache_fetch_id_i       (fetch_id_i),
      .bpu_icache_walk_valid_i     (walk_valid_i),
      .bpu_icache_walk_i           (walk_req),
      .icache_bpu_walk_ready_o     (walk_ready),
      .icache_bpu_walk_resp_valid_o(walk_resp_valid),
      .icache_bpu_walk_resp_o      (walk_resp),
      .pfe_icache_probe_valid_i    (probe_valid_i),
      .pfe_icache_probe_i          (probe_req),
      .icache_pfe_probe_ready_o    (probe_ready),
      .icache_pfe_pb_full_o        (pb_full),
      .icache_pfe_demand_miss_o    (demand_miss),
      .icache_pfe_read_id_o        (),
      .icache_ace_ar_valid_o       (ar_valid),
      .icache_ace_ar_o             (ar),
      .ace_icache_ar_ready_i       (ar_ready_i),
      .ace_icache_r_valid_i        (r_valid_i),
      .ace_icache_r_i              (r_i),
      .icache_ace_r_ready_o        (r_ready),
      .icache_ace_rack_o           (rack),
      .ace_icache_ac_valid_i       (ac_valid_i),
      .ace_icache_ac_i             (ac),
      .icache_ace_ac_ready_o       (ac_ready),
      .icache_ace_cr_valid_o       (cr_valid),
      .icache_ace_cr_o             (cr),
      .ace_icache_cr_ready_i       (cr_ready_i),
      .icache_csr_events_o         (events),
      .icache_csr_status_o         (status)
  );

  // RESET
  // Reset is held in the first cycle and released for the rest of the trace.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // READ CHANNEL
  // Beats come only for an ID with an AR accepted, two per burst, RLAST on the
  // second. The checker keeps the open reads, and its read invariant ties them
  // to the MSHRs, so the induction of the retirement proof starts from a state
  // the interconnect could be in.
  logic [IndexWidth-1:0] r_index;

  assign r_index = IndexWidth'(r_i.id);

  always_comb begin
    if (rst_ni && r_valid_i) begin
      assume (32'(r_i.id) < MshrCount);
      assume (u_dut.u_sav_icache_checker.read_open_q[r_index]);
      assume (r_i.last == u_dut.u_sav_icache_checker.read_second_q[r_index]);
    end
  end

  // REACHABILITY
  // The cover task shows that traces from reset reach every MSHR complete at
  // once, a forced move meeting a snoop lookup and a waiting promotion while
  // every MSHR is busy, and a retirement that waited 2 * MshrCount - 2 cycles.
  logic [MshrCount-1:0] complete;
  logic                 contended;
  logic                 long_wait;

  always_comb begin
    long_wait = 1'b0;
    for (int unsigned entry = 0; entry < MshrCount; entry++) begin
      complete[entry] = u_dut.mshr_valid[entry] && (&u_dut.mshr_received[entry]);
      if (u_dut.u_sav_icache_checker.retire_age_q[entry] >= 8'(2 * MshrCount - 2)) begin
        long_wait = 1'b1;
      end
    end
  end

  assign contended = (&u_dut.mshr_valid) && u_dut.fill_lookup_force && u_dut.snoop_lookup_valid &&
      (|(u_dut.pb_valid & u_dut.pb_promote));

`ifndef FORMAL_SKIP_RETIRE
  always_comb begin
    if (rst_ni) begin
      cover (&complete);
      cover (contended);
      cover (long_wait);
    end
  end
`endif

  // SNOOP CHANNEL
  logic                                 ac_stall_q;
  ace_ac_t                              ac_held_q;
  logic    [$clog2(CrReadyBound+1)-1:0] cr_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ac_stall_q <= 1'b0;
      ac_held_q  <= '0;
      cr_wait_q  <= '0;
    end else begin
      ac_stall_q <= ac_valid_i && !ac_ready;
      ac_held_q  <= ac;
      cr_wait_q  <= (cr_valid && !cr_ready_i) ? cr_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!ac_stall_q || (ac_valid_i && (ac == ac_held_q)));
      assume (!cr_valid || cr_ready_i || (32'(cr_wait_q) < CrReadyBound - 1));
    end
  end

endmodule
