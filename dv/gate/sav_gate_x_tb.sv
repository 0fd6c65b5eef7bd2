// Gate-level netlist of sav_top from X: the control outputs must be known after reset.
`timescale 1ns / 1ps
module sav_gate_x_tb
  import sav_pkg::*;
;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned InitDoneLimit = 2000;  // edges from the release
  localparam int unsigned RunLimit = 4000;
  localparam int unsigned TailCycles = 64;  // after every required event
  localparam int unsigned ReadLatency = 12;
  localparam int unsigned QueueDepth = 32;
  localparam int unsigned ArTarget = 4;  // bursts to answer before the end
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [31:0] RegIdValue = 32'h5341_0100;
  localparam logic [ApbAddrWidth-1:0] RegBytesLo = 12'h108;
  localparam vaddr_t BootTarget = 48'h0000_8000_0000;
  localparam logic [31:0] Nop = 32'h0000_0013;

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
  logic                           rst_n;
  logic                           init_done;
  logic                           redirect_valid;
  redirect_t                      redirect;
  logic                           commit_valid;
  commit_t                        commit;
  logic                           dec_valid;
  dec_packet_t                    dec_packet;
  logic                           dec_ready;
  logic                           mmu_req_valid;
  xlate_req_t                     mmu_req;
  logic                           mmu_req_ready;
  logic                           mmu_resp_valid;
  xlate_resp_t                    mmu_resp;
  logic                           ar_valid;
  ace_ar_t                        ar;
  logic                           ar_ready;
  logic                           r_valid;
  ace_r_t                         r;
  logic                           r_ready;
  logic                           rack;
  logic                           ac_valid;
  ace_ac_t                        ac;
  logic                           ac_ready;
  logic                           cr_valid;
  ace_cr_t                        cr;
  logic                           cr_ready;
  logic                           cd_valid;
  ace_cd_t                        cd;
  logic                           aw_valid;
  ace_aw_t                        aw;
  logic                           w_valid;
  ace_w_t                         w;
  logic                           b_ready;
  logic                           wack;
  logic                           psel;
  logic                           penable;
  apb_req_t                       apb_req;
  logic        [ApbDataWidth-1:0] prdata;
  logic                           pready;
  logic                           pslverr;

  sav_top u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .ifu_be_init_done_o     (init_done),
      .be_ifu_redirect_valid_i(redirect_valid),
      .be_ifu_redirect_i      (redirect),
      .be_ifu_commit_valid_i  (commit_valid),
      .be_ifu_commit_i        (commit),
      .ifu_dec_valid_o        (dec_valid),
      .ifu_dec_packet_o       (dec_packet),
      .dec_ifu_ready_i        (dec_ready),
      .ifu_mmu_req_valid_o    (mmu_req_valid),
      .ifu_mmu_req_o          (mmu_req),
      .mmu_ifu_req_ready_i    (mmu_req_ready),
      .mmu_ifu_resp_valid_i   (mmu_resp_valid),
      .mmu_ifu_resp_i         (mmu_resp),
      .ifu_ace_ar_valid_o     (ar_valid),
      .ifu_ace_ar_o           (ar),
      .ace_ifu_ar_ready_i     (ar_ready),
      .ace_ifu_r_valid_i      (r_valid),
      .ace_ifu_r_i            (r),
      .ifu_ace_r_ready_o      (r_ready),
      .ifu_ace_rack_o         (rack),
      .ace_ifu_ac_valid_i     (ac_valid),
      .ace_ifu_ac_i           (ac),
      .ifu_ace_ac_ready_o     (ac_ready),
      .ifu_ace_cr_valid_o     (cr_valid),
      .ifu_ace_cr_o           (cr),
      .ace_ifu_cr_ready_i     (cr_ready),
      .ifu_ace_cd_valid_o     (cd_valid),
      .ifu_ace_cd_o           (cd),
      .ace_ifu_cd_ready_i     (1'b1),
      .ifu_ace_aw_valid_o     (aw_valid),
      .ifu_ace_aw_o           (aw),
      .ace_ifu_aw_ready_i     (1'b1),
      .ifu_ace_w_valid_o      (w_valid),
      .ifu_ace_w_o            (w),
      .ace_ifu_w_ready_i      (1'b1),
      .ace_ifu_b_valid_i      (1'b0),
      .ace_ifu_b_i            ('0),
      .ifu_ace_b_ready_o      (b_ready),
      .ifu_ace_wack_o         (wack),
      .apb_ifu_psel_i         (psel),
      .apb_ifu_penable_i      (penable),
      .apb_ifu_req_i          (apb_req),
      .ifu_apb_prdata_o       (prdata),
      .ifu_apb_pready_o       (pready),
      .ifu_apb_pslverr_o      (pslverr)
  );

  // TEST STATE
  int unsigned edges = 0;  // rising edges since the release, E1 first
  bit          released = 1'b0;
  int unsigned errors = 0;
  int          x_edge = -1;  // last edge before the first unknown output
  int unsigned x_seen = 0;
  int unsigned init_done_edge = 0;  // init-done high after this edge
  int unsigned redirect_edge = 0;
  int unsigned first_ar_edge = 0;
  int unsigned first_packet_edge = 0;
  int unsigned ar_count = 0;
  int unsigned beat_count = 0;
  int unsigned packet_count = 0;
  int unsigned xlate_count = 0;
  int unsigned snoops_sent = 0;
  int unsigned snoops_answered = 0;
  int unsigned apb_reads = 0;
  int unsigned done_edge = 0;

  function automatic void fail(string message);
    errors++;
    $display("E%0d sav_gate_x_tb ERROR: %s", edges, message);
  endfunction

  // X CHECKS
  // Every value is sampled 1 ns before the rising edge that takes it, after the netlist has
  // settled on the inputs of the cycle.
  function automatic void check_known(string name, logic [1023:0] value, bit enable);
    string phase;
    if (enable && ^value === 1'bx) begin
      x_seen++;
      if (x_edge < 0) x_edge = int'(edges);
      phase = released ? "" : " in reset";
      $display("E%0d sav_gate_x_tb X: %s is %0h after E%0d%s", edges, name, value, edges, phase);
    end
  endfunction

  function automatic void check_outputs();
    check_known("ifu_be_init_done_o", init_done, 1'b1);
    check_known("ifu_dec_valid_o", dec_valid, 1'b1);
    check_known("ifu_mmu_req_valid_o", mmu_req_valid, 1'b1);
    check_known("ifu_ace_ar_valid_o", ar_valid, 1'b1);
    check_known("ifu_ace_r_ready_o", r_ready, 1'b1);
    check_known("ifu_ace_rack_o", rack, 1'b1);
    check_known("ifu_ace_ac_ready_o", ac_ready, 1'b1);
    check_known("ifu_ace_cr_valid_o", cr_valid, 1'b1);
    check_known("ifu_ace_cd_valid_o", cd_valid, 1'b1);
    check_known("ifu_ace_aw_valid_o", aw_valid, 1'b1);
    check_known("ifu_ace_w_valid_o", w_valid, 1'b1);
    check_known("ifu_ace_b_ready_o", b_ready, 1'b1);
    check_known("ifu_ace_wack_o", wack, 1'b1);
    check_known("ifu_apb_pready_o", pready, 1'b1);
    check_known("ifu_apb_pslverr_o", pslverr, 1'b1);

    // tied-off write channels
    check_known("ifu_ace_cd_o", cd, 1'b1);
    check_known("ifu_ace_aw_o", aw, 1'b1);
    check_known("ifu_ace_w_o", w, 1'b1);

    // payloads under their valid
    check_known("ifu_ace_ar_o", ar, ar_valid === 1'b1);
    check_known("ifu_ace_cr_o", cr, cr_valid === 1'b1);
    check_known("ifu_mmu_req_o", mmu_req, mmu_req_valid === 1'b1);
    check_known("ifu_apb_prdata_o", prdata, psel && penable && pready === 1'b1);
    check_known("ifu_dec_packet_o.pc", dec_packet.pc, dec_valid === 1'b1);
    check_known("ifu_dec_packet_o.parcel_valid", dec_packet.parcel_valid, dec_valid === 1'b1);
    check_known("ifu_dec_packet_o.block_id", dec_packet.block_id, dec_valid === 1'b1);
    check_known("ifu_dec_packet_o fault flags", {
                dec_packet.page_fault, dec_packet.access_fault, dec_packet.upper_half},
                dec_valid === 1'b1);
  endfunction

  // MMU
  // Every page maps to itself, with one cycle from request to response.
  vpn_t              xlate_queue    [QueueDepth];
  int unsigned       xlate_head = 0;
  int unsigned       xlate_tail = 0;

  // LLC
  // One burst at a time, in order, ReadLatency cycles after its AR. Every word is a nop.
  ace_id_t           ar_ids         [QueueDepth];
  paddr_t            ar_addrs       [QueueDepth];
  logic        [7:0] ar_lens        [QueueDepth];
  int unsigned       ar_edges       [QueueDepth];
  int unsigned       ar_head = 0;
  int unsigned       ar_tail = 0;
  int unsigned       beat = 0;
  paddr_t            first_line;

  // SNOOPS AND APB
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  apb_state_e                    apb_state = APB_IDLE;
  logic       [ApbAddrWidth-1:0] apb_address;
  bit                            apb_at_release_done = 1'b0;
  bit                            apb_late_done = 1'b0;

  // Inputs of the next cycle, applied at the falling edge
  function automatic void apply_idle();
    redirect_valid = 1'b0;
    redirect       = '0;
    commit_valid   = 1'b0;
    commit         = '0;
    dec_ready      = 1'b1;
    mmu_req_ready  = 1'b1;
    mmu_resp_valid = 1'b0;
    mmu_resp       = '0;
    ar_ready       = 1'b1;
    r_valid        = 1'b0;
    r              = '0;
    ac_valid       = 1'b0;
    ac             = '0;
    cr_ready       = 1'b1;
    psel           = 1'b0;
    penable        = 1'b0;
    apb_req        = '0;
  endfunction

  // Called 1 ns before each rising edge: checks, handshakes of this edge, and the inputs
  // that the testbench drives after it.
  function automatic void sample ();
    check_outputs();
    if (!released) return;

    // boot redirect
    if (redirect_valid) redirect_edge = edges + 1;
    if (init_done === 1'b1 && init_done_edge == 0) init_done_edge = edges;

    // translation
    if (mmu_resp_valid) xlate_head++;
    if (mmu_req_valid === 1'b1 && mmu_req_ready) begin
      if (xlate_tail - xlate_head >= QueueDepth) fail("more translations than the model holds");
      xlate_queue[xlate_tail%QueueDepth] = mmu_req.vpn;
      xlate_tail++;
      xlate_count++;
    end

    // read bursts
    if (ar_valid === 1'b1 && ar_ready) begin
      if (ar_tail - ar_head >= QueueDepth) fail("more bursts than the model holds");
      if (ar_count == 0) begin
        first_ar_edge = edges + 1;
        first_line = {ar.addr[PaddrWidth-1:LineOffsetWidth], 6'd0};
      end
      ar_ids[ar_tail%QueueDepth]   = ar.id;
      ar_addrs[ar_tail%QueueDepth] = ar.addr;
      ar_lens[ar_tail%QueueDepth]  = ar.len;
      ar_edges[ar_tail%QueueDepth] = edges + 1;
      ar_tail++;
      ar_count++;
    end
    if (r_valid && r_ready === 1'b1) begin
      beat_count++;
      if (r.last) begin
        ar_head++;
        beat = 0;
      end else begin
        beat++;
      end
    end

    // decode
    if (dec_valid === 1'b1 && dec_ready) begin
      if (packet_count == 0) first_packet_edge = edges + 1;
      packet_count++;
    end

    // snoops
    if (ac_valid && ac_ready === 1'b1) snoops_sent++;
    if (cr_valid === 1'b1 && cr_ready) snoops_answered++;

    // APB
    case (apb_state)
      APB_SETUP: apb_state = APB_ACCESS;
      APB_ACCESS: begin
        if (pready === 1'b1) begin
          apb_reads++;
          apb_state = APB_IDLE;
          if (pslverr !== 1'b0)
            fail($sformatf("APB read of %h answered with PSLVERR", apb_address));
          if (apb_address == RegId && prdata !== RegIdValue)
            fail($sformatf("ID register reads %h", prdata));
        end
      end
      default:   ;
    endcase
  endfunction

  function automatic void drive();
    apply_idle();
    if (!released) return;

    // boot redirect in the first cycle that shows init-done
    if (init_done === 1'b1 && redirect_edge == 0) begin
      redirect_valid  = 1'b1;
      redirect.cause  = CAUSE_EXCEPTION;
      redirect.target = BootTarget;
    end

    if (xlate_tail != xlate_head) begin
      mmu_resp_valid = 1'b1;
      mmu_resp.ppn = ppn_t'(xlate_queue[xlate_head%QueueDepth]);
      mmu_resp.result = XLATE_OK;
    end

    if (ar_tail != ar_head && edges >= ar_edges[ar_head%QueueDepth] + ReadLatency) begin
      r_valid = 1'b1;
      r.id    = ar_ids[ar_head%QueueDepth];
      r.data  = {(ChunkWidth / 32) {Nop}};
      r.resp  = '0;
      r.last  = beat == int'(ar_lens[ar_head%QueueDepth]);
    end

    // A snoop and an APB read wait at the ports from the release, and a second snoop of a
    // filled line follows the first burst.
    if (snoops_sent == 0) begin
      ac_valid = 1'b1;
      ac.addr  = {BootTarget[PaddrWidth-1:LineOffsetWidth], 6'd0};
      ac.snoop = AcsnoopReadShared;
    end else if (snoops_sent == 1 && ar_head != 0) begin
      ac_valid = 1'b1;
      ac.addr  = first_line;
      ac.snoop = AcsnoopReadShared;
    end

    if (apb_state == APB_IDLE && !apb_at_release_done) begin
      apb_address = RegId;
      apb_state = APB_SETUP;
      apb_at_release_done = 1'b1;
    end else if (apb_state == APB_IDLE && !apb_late_done && packet_count != 0) begin
      apb_address   = RegBytesLo;
      apb_state     = APB_SETUP;
      apb_late_done = 1'b1;
    end
    if (apb_state != APB_IDLE) begin
      psel         = 1'b1;
      penable      = apb_state == APB_ACCESS;
      apb_req.addr = apb_address;
    end
  endfunction

  function automatic bit all_seen();
    return init_done_edge != 0 && redirect_edge != 0 && ar_count >= ArTarget &&
        beat_count != 0 && packet_count != 0 && snoops_answered >= 2 && apb_reads >= 2 &&
        apb_state == APB_IDLE;
  endfunction

  // RUN
  initial begin
    rst_n = 1'b0;
    apply_idle();
    repeat (ResetCycles) @(negedge clk);
    rst_n    = 1'b1;
    released = 1'b1;
    forever begin
      drive();
      #4 sample ();
      @(posedge clk);
      edges++;
      if (x_edge >= 0) break;
      if (init_done_edge == 0 && edges > InitDoneLimit) begin
        fail($sformatf("init-done not high by E%0d", InitDoneLimit));
        break;
      end
      if (done_edge == 0 && all_seen()) done_edge = edges;
      if (done_edge != 0 && edges >= done_edge + TailCycles) break;
      if (edges >= RunLimit) begin
        fail($sformatf("not every access was seen by E%0d", RunLimit));
        break;
      end
      @(negedge clk);
    end
    finish_test();
  end

  // Values during reset are sampled too, before the release.
  initial begin
    #1;
    while (!released) begin
      @(posedge clk);
      #4 check_outputs();
    end
  end

  function automatic void finish_test();
    string verdict;
    if (x_seen != 0) fail($sformatf("first unknown output after E%0d", x_edge));
    verdict = errors == 0 ? "PASS" : "FAIL";
    $write("%s gate-x edges=%0d x_edge=%0d x_values=%0d", verdict, edges, x_edge, x_seen);
    $write(" init_done_after_edge=%0d redirect_edge=%0d", init_done_edge, redirect_edge);
    $write(" first_ar_edge=%0d ars=%0d beats=%0d", first_ar_edge, ar_count, beat_count);
    $write(" translations=%0d first_packet_edge=%0d", xlate_count, first_packet_edge);
    $write(" packets=%0d snoops=%0d", packet_count, snoops_answered);
    $write(" apb_reads=%0d errors=%0d", apb_reads, errors);
    $display("");
    $finish;
  endfunction

endmodule
