// Top-level testbench: runs a program through sav_top against its reference commit log.
module sav_tb_top
  import sav_pkg::*;
  import sav_tb_pkg::*;
  import sav_tb_top_pkg::*;
#(
    parameter int unsigned BtbEntries        = DefaultBtbEntries,
    parameter int unsigned FtqDepth          = DefaultFtqDepth,
    parameter int unsigned MshrCount         = DefaultMshrCount,
    parameter int unsigned PbLines           = DefaultPbLines,
    parameter bit          UseTage           = 1'b0,
    parameter int unsigned TageTaggedEntries = 1024
);

  localparam int unsigned ResetEdgesMax = 3;  // ACREADY, PREADY and init-done stay low until E3
  localparam int unsigned ApbTimeout = 64;

  // APB registers (C header sav_ifu_regs.h)
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [31:0] RegIdValue = 32'h5341_0100;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h004;
  localparam logic [31:0] RegCtrlReset = 32'h0000_0001;
  localparam logic [ApbAddrWidth-1:0] RegThrottle = 12'h008;
  localparam logic [31:0] RegThrottleReset = 32'h0000_0004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegBytesLo = 12'h108;
  localparam logic [ApbAddrWidth-1:0] RegBytesHi = 12'h10c;
  localparam logic [ApbAddrWidth-1:0] RegBtbMissesLo = 12'h140;
  localparam logic [ApbAddrWidth-1:0] RegBtbMissesHi = 12'h144;
  localparam logic [ApbAddrWidth-1:0] RegCommittedBtbMissesLo = 12'h180;
  localparam logic [ApbAddrWidth-1:0] RegCommittedBtbMissesHi = 12'h184;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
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
  logic                           cd_ready;
  logic                           aw_valid;
  ace_aw_t                        aw;
  logic                           aw_ready;
  logic                           w_valid;
  ace_w_t                         w;
  logic                           w_ready;
  logic                           b_valid;
  ace_b_t                         b;
  logic                           b_ready;
  logic                           wack;
  logic                           psel;
  logic                           penable;
  apb_req_t                       apb_req;
  logic        [ApbDataWidth-1:0] prdata;
  logic                           pready;
  logic                           pslverr;

  sav_top #(
      .BtbEntries(BtbEntries),
      .FtqDepth  (FtqDepth),
      .MshrCount (MshrCount),
      .PbLines   (PbLines),
      .UseTage   (UseTage),
      .TageTaggedEntries(TageTaggedEntries)
  ) u_dut (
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
      .ace_ifu_cd_ready_i     (cd_ready),
      .ifu_ace_aw_valid_o     (aw_valid),
      .ifu_ace_aw_o           (aw),
      .ace_ifu_aw_ready_i     (aw_ready),
      .ifu_ace_w_valid_o      (w_valid),
      .ifu_ace_w_o            (w),
      .ace_ifu_w_ready_i      (w_ready),
      .ace_ifu_b_valid_i      (b_valid),
      .ace_ifu_b_i            (b),
      .ifu_ace_b_ready_o      (b_ready),
      .ifu_ace_wack_o         (wack),
      .apb_ifu_psel_i         (psel),
      .apb_ifu_penable_i      (penable),
      .apb_ifu_req_i          (apb_req),
      .ifu_apb_prdata_o       (prdata),
      .ifu_apb_pready_o       (pready),
      .ifu_apb_pslverr_o      (pslverr)
  );

  // POWER-ON
  // Flops start from random values, and a unit whose synchronized reset already starts low
  // sees no reset edge, so it is reset only by the first clock edge. Until that edge the
  // models see idle ports and stay in reset.
  logic power_on;
  logic model_rst_n;
  logic model_ar_valid;
  logic model_r_ready;
  logic model_rack;
  logic model_ac_ready;
  logic model_cr_valid;
  logic model_cd_valid;
  logic model_aw_valid;
  logic model_w_valid;
  logic model_wack;
  logic model_mmu_req_valid;

  assign model_rst_n = rst_n && !power_on;
  assign model_ar_valid = ar_valid && !power_on;
  assign model_r_ready = r_ready && !power_on;
  assign model_rack = rack && !power_on;
  assign model_ac_ready = ac_ready && !power_on;
  assign model_cr_valid = cr_valid && !power_on;
  assign model_cd_valid = cd_valid && !power_on;
  assign model_aw_valid = aw_valid && !power_on;
  assign model_w_valid = w_valid && !power_on;
  assign model_wack = wack && !power_on;
  assign model_mmu_req_valid = mmu_req_valid && !power_on;

  // FTQ PUSH MONITOR
  // Only the top-level simulators of this folder bind the monitor. The target, corner and
  // netlist copies of this testbench leave the committed-BTB-miss check out.
  logic [FtqDepth-1:0] ftq_btb_miss;
`ifdef SAV_TB_FTQ_MONITOR
  assign ftq_btb_miss = u_dut.u_ftq.u_sav_tb_ftq_monitor.slot_btb_miss_o;
`else
  assign ftq_btb_miss = '0;
`endif

  // MODELS
  sav_tb_backend #(
      .FtqDepth(FtqDepth)
  ) u_backend (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .redirect_valid_o(redirect_valid),
      .redirect_o      (redirect),
      .commit_valid_o  (commit_valid),
      .commit_o        (commit),
      .dec_valid_i     (dec_valid),
      .dec_packet_i    (dec_packet),
      .dec_ready_o     (dec_ready),
      .ftq_btb_miss_i  (ftq_btb_miss)
  );

  sav_tb_mmu u_mmu (
      .clk_i                  (clk),
      .rst_ni                 (model_rst_n),
      .be_ifu_redirect_valid_i(redirect_valid),
      .ifu_mmu_req_valid_o    (model_mmu_req_valid),
      .ifu_mmu_req_o          (mmu_req),
      .mmu_ifu_req_ready_i    (mmu_req_ready),
      .mmu_ifu_resp_valid_i   (mmu_resp_valid),
      .mmu_ifu_resp_i         (mmu_resp)
  );

  sav_tb_ace_llc #(
      .MshrCount(MshrCount)
  ) u_llc (
      .clk_i             (clk),
      .rst_ni            (model_rst_n),
      .ifu_ace_ar_valid_o(model_ar_valid),
      .ifu_ace_ar_o      (ar),
      .ace_ifu_ar_ready_i(ar_ready),
      .ace_ifu_r_valid_i (r_valid),
      .ace_ifu_r_i       (r),
      .ifu_ace_r_ready_o (model_r_ready),
      .ifu_ace_rack_o    (model_rack),
      .ace_ifu_ac_valid_i(ac_valid),
      .ace_ifu_ac_i      (ac),
      .ifu_ace_ac_ready_o(model_ac_ready),
      .ifu_ace_cr_valid_o(model_cr_valid),
      .ifu_ace_cr_o      (cr),
      .ace_ifu_cr_ready_i(cr_ready),
      .ifu_ace_cd_valid_o(model_cd_valid),
      .ifu_ace_cd_o      (cd),
      .ace_ifu_cd_ready_i(cd_ready),
      .ifu_ace_aw_valid_o(model_aw_valid),
      .ifu_ace_aw_o      (aw),
      .ace_ifu_aw_ready_i(aw_ready),
      .ifu_ace_w_valid_o (model_w_valid),
      .ifu_ace_w_o       (w),
      .ace_ifu_w_ready_i (w_ready),
      .ace_ifu_b_valid_i (b_valid),
      .ace_ifu_b_i       (b),
      .ifu_ace_b_ready_o (b_ready),
      .ifu_ace_wack_o    (model_wack)
  );

  // TEST STATE
  string           test_name;
  int unsigned     top_errors = 0;
  longint unsigned cycle = 0;
  ppn_t            page_map                                   [      vpn_t];
  vpn_t            vpn_of_ppn                                 [      ppn_t];
  bit              stored_lines                               [line_addr_t];
  line_addr_t      code_lines                                 [          $];
  int unsigned     max_cycles = 200000;
  int unsigned     end_wait = 8;
  int unsigned     rewrite_interval = 0;
  int unsigned     rewrites = 0;
  int unsigned     reset_count = 0;
  int unsigned     reset_after = 3000;
  int unsigned     reset_length = 5;
  int unsigned     resets_done = 0;
  int unsigned     post_reset_edges = 0;
  bit              post_reset_watch = 1'b0;
  int              acready_edge = -1;
  int              ac_handshake_edge = -1;
  int              pready_edge = -1;
  int              init_done_edge = -1;
  int unsigned     redirects_over_walks = 0;
  int unsigned     translations_outstanding = 0;
  int unsigned     require_redirects_over_walks = 0;
  bit              require_exceptions = 1'b0;
  bit              require_fault = 1'b0;
  bit              require_upper_half = 1'b0;
  bit              require_access_faults = 1'b0;
  bit              prefetch_off = 1'b0;
  real             loop_limit = 0.0;
  longint unsigned counter_bytes = 0;
  longint unsigned counter_btb_misses = 0;
  longint unsigned counter_committed_btb_misses = 0;
  bit              committed_btb_misses_read = 1'b0;
  bit              apb_error;  // PSLVERR of the last APB read
  int unsigned     require_flush_b2 = 0;

  function automatic void fail(string message);
    top_errors++;
    $display("%0d sav_tb_top ERROR: %s", cycle, message);
  endfunction

  // ADDRESS MAP
  // Program pages go to scattered physical pages, so a wrong translation shows up as
  // wrong bits. Every other page maps to itself, as in the MMU model.
  localparam ppn_t PpnBase = ppn_t'(36'h00a0_0000);
  localparam int unsigned MappedPages = 64;  // program pages are permuted within these

  function automatic paddr_t va_to_pa(vaddr_t va);
    vpn_t vpn = va[VaddrWidth-1:PageOffsetWidth];
    ppn_t ppn = page_map.exists(vpn) ? page_map[vpn] : ppn_t'(vpn);
    return {ppn, va[PageOffsetWidth-1:0]};
  endfunction

  function automatic void map_page(vpn_t vpn);
    int unsigned slot;
    if (page_map.exists(vpn)) return;
    slot = page_map.num();
    if (slot >= MappedPages) fail($sformatf("program has more than %0d pages", MappedPages));
    page_map[vpn] = PpnBase + ppn_t'(((slot * 37) + 11) % MappedPages);
    vpn_of_ppn[page_map[vpn]] = vpn;
    u_mmu.map(vpn, page_map[vpn]);
  endfunction

  // The page translates again once the back end has taken its fault.
  bit fault_was_armed = 1'b0;
  always @(posedge clk) begin
    if (fault_was_armed && !u_backend.fault_armed)
      u_mmu.map(u_backend.fault_vpn, va_to_pa({u_backend.fault_vpn, 12'd0}) >> PageOffsetWidth);
    fault_was_armed <= u_backend.fault_armed;
  end

  // PROGRAM IMAGE
  task automatic load_image(string file);
    int                         fd;
    logic       [         63:0] va;
    logic       [         63:0] word;
    line_data_t                 lines[line_addr_t];
    logic       [LineBytes-1:0] masks[line_addr_t];
    fd = $fopen(file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", file));
      return;
    end
    while ($fscanf(
        fd, "%h %h\n", va, word
    ) == 2) begin
      paddr_t      pa;
      line_addr_t  line;
      int unsigned offset;
      map_page(va[VaddrWidth-1:PageOffsetWidth]);
      pa = va_to_pa(vaddr_t'(va));
      line = line_of(pa);
      offset = int'(pa[LineOffsetWidth-1:0]);
      if (!lines.exists(line)) begin
        lines[line] = '0;
        masks[line] = '0;
      end
      lines[line][offset*8+:64] = word;
      masks[line][offset+:8] = 8'hff;
    end
    $fclose(fd);
    foreach (lines[line]) begin
      u_llc.apply_write(line, lines[line], masks[line]);
      code_lines.push_back(line);
    end
    if (lines.num() == 0) fail($sformatf("%s holds no word", file));
  endtask

  // STORES OF THE PROGRAM
  // Committed stores reach the LLC model in order; write_bytes snoops the line first.
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && u_backend.store_queue.size() > 0) begin
        automatic int            index = u_backend.store_queue.pop_front();
        automatic stream_entry_t entry = u_backend.stream[index];
        automatic line_data_t    data = '0;
        data[63:0] = entry.store_data;
        u_backend.stores_in_flight++;
        u_llc.write_bytes(va_to_pa(vaddr_t'(entry.store_addr)), data, entry.store_size);
        u_backend.stores_in_flight--;
      end
    end
  end

  // REWRITES OF CODE LINES
  // Another master rewrites a code line with its own bytes: an invalidating snoop and a
  // new version of equal data, so the commit log stays valid.
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && rewrite_interval != 0 && cycle % rewrite_interval == 0 &&
          code_lines.size() > 0) begin
        automatic line_addr_t line = code_lines[$urandom%code_lines.size()];
        if (!stored_lines.exists(line)) begin
          automatic line_data_t data = u_llc.read_line({line, 6'd0});
          rewrites++;
          u_llc.write_bytes({line, 6'd0}, data, LineBytes);
        end
      end
    end
  end

  // LINE CHECKS AT THE CACHE FETCH PORT
  // Every chunk returned to fetch is checked with the cycle of its lookup. Parcels at
  // decode are checked with the oldest of the last lookups of their chunk.
  typedef struct {
    chunk_addr_t     chunk;
    longint unsigned lookup;
  } lookup_t;

  lookup_t         lookups      [           $];
  longint unsigned chunk_lookups[chunk_addr_t] [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups.delete();
    end else begin
      if (u_dut.icache_fetch_resp_valid === 1'b1) begin
        if (lookups.size() == 0) begin
          fail("cache response to fetch with no request waiting");
        end else begin
          automatic lookup_t done = lookups.pop_front();
          automatic paddr_t  pa = {done.chunk, 5'd0};
          if (!u_dut.icache_fetch_resp.error) begin
            if (!u_llc.tlm.check_delivered(
                    pa, int'(pa[ChunkOffsetWidth]), u_dut.icache_fetch_resp.data, done.lookup
                ))
              fail($sformatf("line check at the fetch port: %s", u_llc.tlm.last_message));
            chunk_lookups[done.chunk].push_back(done.lookup);
            if (chunk_lookups[done.chunk].size() > 4) void'(chunk_lookups[done.chunk].pop_front());
          end
        end
      end
      if (u_dut.fetch_icache_kill === 1'b1) lookups.delete();
      else if (u_dut.fetch_icache_req_valid === 1'b1 && u_dut.icache_fetch_req_ready === 1'b1)
        lookups.push_back('{chunk: u_dut.fetch_icache_req.addr, lookup: u_llc.cycle});
    end
  end

  // RETURN OVER AN UNTOUCHED FETCH BLOCK
  // A pointer return on a demand miss after fetch has requested the last chunk of its block
  // leaves the next block at the fetch pointer with nothing requested. The lines of that
  // block are followed until the engine probes them, fetch requests them first, or a flush,
  // the enable going low or another return ends the scan.
  int unsigned demand_returns = 0;
  int unsigned untouched_returns = 0;
  int unsigned untouched_lines = 0;
  int unsigned untouched_probed = 0;  // probed by the engine before fetch asked for them
  int unsigned untouched_fetched = 0;  // requested by fetch before any probe
  int unsigned require_untouched_probes = 0;
  bit untouched_open[line_addr_t];
  bit return_q = 1'b0;

  function automatic void close_untouched();
    untouched_open.delete();
  endfunction

  // The netlist copy of this testbench for make gate-test has no engine nets to watch.
`ifndef SAV_GATE_NETLIST
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_q <= 1'b0;
      close_untouched();
    end else begin
      automatic
      bit
      scan_end = redirect_valid === 1'b1 || u_dut.fetch_resteer_valid === 1'b1 ||
          u_dut.csr_config.prefetch_enable !== 1'b1 || u_dut.pfe_ftq_rewind === 1'b1;
      if (u_dut.pfe_icache_probe_valid === 1'b1 && u_dut.icache_pfe_probe_ready === 1'b1 &&
          untouched_open.exists(
              u_dut.pfe_icache_probe.line
          )) begin
        untouched_probed++;
        untouched_open.delete(u_dut.pfe_icache_probe.line);
      end
      if (u_dut.fetch_icache_req_valid === 1'b1 && u_dut.icache_fetch_req_ready === 1'b1) begin
        automatic line_addr_t line = u_dut.fetch_icache_req.addr[ChunkAddrWidth-1:1];
        if (untouched_open.exists(line)) begin
          untouched_fetched++;
          untouched_open.delete(line);
        end
      end
      if (scan_end) close_untouched();

      // The cycle after a demand-miss return, the prefetch pointer is at the fetch block.
      if (return_q && !scan_end && u_dut.ftq_fetch_valid === 1'b1 &&
          u_dut.ftq_pfe_id == u_dut.ftq_fetch_id && !u_dut.fetch_pfe_progress.started &&
          !u_dut.fetch_pfe_progress.shared) begin
        automatic vaddr_t start = u_dut.ftq_fetch_entry.start;
        automatic vaddr_t last = start + vaddr_t'(2 * u_dut.ftq_fetch_entry.length) - 1;
        untouched_returns++;
        for (
            vaddr_t va = {start[VaddrWidth-1:LineOffsetWidth], 6'd0}; va <= last; va += LineBytes
        ) begin
          untouched_open[line_of(va_to_pa(va))] = 1'b1;
          untouched_lines++;
        end
      end
      return_q <= u_dut.pfe_ftq_rewind === 1'b1 && u_dut.u_pfe.rescan_q !== 1'b1;
      if (u_dut.pfe_ftq_rewind === 1'b1 && u_dut.u_pfe.rescan_q !== 1'b1) demand_returns++;
    end
  end
`endif

  // Both chunks of a line not read since the last fence.i, requested in consecutive cycles
  int unsigned cold_pairs = 0;
  bit          require_cold_pairs = 1'b0;
  bit          previous_cold;
  chunk_addr_t previous_chunk;
  bit          read_since_fence          [line_addr_t];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_cold <= 1'b0;
      read_since_fence.delete();
    end else begin
      if (u_dut.fetch_icache_req_valid === 1'b1 && u_dut.icache_fetch_req_ready === 1'b1) begin
        automatic chunk_addr_t chunk = u_dut.fetch_icache_req.addr;
        automatic line_addr_t line = chunk[ChunkAddrWidth-1:1];
        automatic bit in_flight = ar_valid === 1'b1 && line_of(ar.addr) == line;
        automatic bit cold = !read_since_fence.exists(line) && !in_flight;
        if (previous_cold && cold && chunk == (previous_chunk ^ chunk_addr_t'(1))) cold_pairs++;
        previous_cold  <= cold;
        previous_chunk <= chunk;
      end else begin
        previous_cold <= 1'b0;
      end
      if (ar_valid === 1'b1 && ar_ready === 1'b1) read_since_fence[line_of(ar.addr)] = 1'b1;
      if (redirect_valid === 1'b1 && redirect.cause == CAUSE_FENCE_I) read_since_fence.delete();
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_valid === 1'b1 && dec_ready) begin
      for (int i = 0; i < ParcelsPerChunk; i++) begin
        if (dec_packet.parcel_valid[i]) begin
          automatic paddr_t      pa = va_to_pa(vaddr_t'(dec_packet.pc + 2 * i));
          automatic chunk_addr_t chunk = pa[PaddrWidth-1:ChunkOffsetWidth];
          if (!chunk_lookups.exists(chunk) || chunk_lookups[chunk].size() == 0) begin
            fail($sformatf(
                 "parcel at %h delivered, but its chunk never came from the cache",
                 dec_packet.pc + 2 * i
                 ));
          end else if (!u_llc.tlm.check_parcel(
                  pa, dec_packet.parcels[i], chunk_lookups[chunk][0]
              )) begin
            fail($sformatf("line check at decode: %s", u_llc.tlm.last_message));
          end
        end
      end
    end
  end

  // FENCE.I SEEN BY THE MODELS
  always @(posedge clk) begin
    if (rst_n && redirect_valid === 1'b1 && redirect.cause == CAUSE_FENCE_I) begin
      u_llc.tlm.note_fence_i(u_llc.cycle);
      u_llc.note_fence_i(u_llc.cycle + 1);
    end
  end

  // ARS PER LINE
  int unsigned ar_per_line         [line_addr_t];
  int unsigned repeat_ar_lines = 0;

  always @(posedge clk) begin
    if (rst_n && ar_valid === 1'b1 && ar_ready === 1'b1) begin
      automatic line_addr_t line = line_of(ar.addr);
      if (ar_per_line.exists(line)) begin
        ar_per_line[line]++;
        if (ar_per_line[line] == 2) repeat_ar_lines++;
        if (u_backend.trace)
          $display(
              "%0d AR %0d for line %h, %0d invalidations of it so far",
              cycle,
              ar_per_line[line],
              {
                line, 6'd0
              },
              u_llc.tlm.invalidations.exists(
                  line
              ) ? u_llc.tlm.invalidations[line].size() : 0
          );
      end else begin
        ar_per_line[line] = 1;
      end
    end
  end

  // ERROR RESPONSES
  // A line read with an error response becomes a legal cause of an access fault at every
  // VA that maps to it.
  line_addr_t ar_line_of_id          [ace_id_t];
  bit         pass_dirty_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && ar_valid === 1'b1 && ar_ready === 1'b1) ar_line_of_id[ar.id] = line_of(ar.addr);
    if (rst_n && r_valid === 1'b1 && r_ready === 1'b1 && (r.resp[1] || r.resp[2]) &&
        ar_line_of_id.exists(
            r.id
        )) begin
      automatic line_addr_t line = ar_line_of_id[r.id];
      automatic ppn_t ppn = line[LineAddrWidth-1:PageOffsetWidth-LineOffsetWidth];
      automatic vpn_t vpn = vpn_of_ppn.exists(ppn) ? vpn_of_ppn[ppn] : vpn_t'(ppn);
      u_backend.errored_lines[{vpn, line[PageOffsetWidth-LineOffsetWidth-1:0], 6'd0}] = 1'b1;
      if (r.resp[2]) pass_dirty_seen = 1'b1;
    end
  end

  // One code line answers every read with SLVERR until the back end has taken an access
  // fault, so that fetch itself meets the error.
  bit     error_line_armed = 1'b0;
  paddr_t error_line_pa;

  always @(posedge clk) begin
    if (error_line_armed && redirect_valid === 1'b1 && redirect.cause == CAUSE_EXCEPTION &&
        u_backend.access_faults != 0) begin
      u_llc.set_line_error(error_line_pa, RERR_NONE);
      error_line_armed = 1'b0;
    end
  end

  // TRANSLATIONS OUTSTANDING AT A REDIRECT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      translations_outstanding = 0;
    end else begin
      if (redirect_valid && translations_outstanding > 0) redirects_over_walks++;
      if (mmu_req_valid && mmu_req_ready) translations_outstanding++;
      if (mmu_resp_valid && translations_outstanding > 0) translations_outstanding--;
    end
  end

  // ACCEPT AFTER AN UPDATE OF THE SAME ID
  // At FTQ depth 8 the slot freed by a commit can take the next block in the cycle after the
  // commit's update (review row TR4). The count is taken at the ports of sav_tage, which only
  // the TAGE build elaborates, so Verilator sees these names only with SAV_TAGE_BUILD.
`ifdef SAV_TAGE_BUILD
  int unsigned                        tage_reaccepts = 0;
  int unsigned                        tage_trained_reaccepts = 0;
  int unsigned                        require_reaccepts = 0;
  logic                               tage_update_valid_q;
  logic                               tage_update_train_q;
  logic        [$clog2(FtqDepth)-1:0] tage_update_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tage_update_valid_q <= 1'b0;
      tage_update_train_q <= 1'b0;
      tage_update_id_q    <= '0;
    end else begin
      if (tage_update_valid_q && u_dut.u_bpu.g_tage.u_tage.fe_tage_result_accept_i === 1'b1 &&
          u_dut.u_bpu.g_tage.u_tage.tage_fe_result_valid_o === 1'b1 &&
          u_dut.u_bpu.g_tage.u_tage.tage_fe_result_id_o == tage_update_id_q) begin
        tage_reaccepts++;
        if (tage_update_train_q) tage_trained_reaccepts++;
      end
      tage_update_valid_q <= u_dut.u_bpu.g_tage.u_tage.fe_tage_update_valid_i === 1'b1;
      tage_update_train_q <= u_dut.u_bpu.g_tage.u_tage.fe_tage_update_train_i === 1'b1;
      tage_update_id_q    <= u_dut.u_bpu.g_tage.u_tage.fe_tage_update_id_i;
    end
  end
`endif

  // RESET BEHAVIOUR
  // Every port stays quiet while the reset pin is low and until edge E3.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!power_on && (!rst_n || (post_reset_watch && post_reset_edges < ResetEdgesMax))) begin
      if (ar_valid === 1'b1) fail("ARVALID during reset");
      if (cr_valid === 1'b1) fail("CRVALID during reset");
      if (dec_valid === 1'b1) fail("decode valid during reset");
      if (mmu_req_valid === 1'b1) fail("translation request during reset");
      if (init_done === 1'b1) fail("init-done during reset");
      if (rst_n && post_reset_edges < ResetEdgesMax - 1) begin
        if (ac_ready === 1'b1) fail("ACREADY before E3");
        if (pready === 1'b1) fail("PREADY before E3");
      end
    end
  end

  // init-done stays high until the next reset
  logic init_done_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_seen <= 1'b0;
    end else begin
      if (init_done === 1'b1) init_done_seen <= 1'b1;
      else if (init_done_seen) fail("init-done fell without a reset");
    end
  end

  // Edges counted from the reset release: E1 is the first rising edge after it.
  always @(posedge clk) begin
    if (post_reset_watch && rst_n) begin
      if (ac_ready === 1'b1 && acready_edge < 0) acready_edge = int'(post_reset_edges);
      if (ac_ready === 1'b1 && ac_valid === 1'b1 && ac_handshake_edge < 0)
        ac_handshake_edge = int'(post_reset_edges) + 1;
      if (pready === 1'b1 && pready_edge < 0) pready_edge = int'(post_reset_edges);
      if (init_done === 1'b1 && init_done_edge < 0) init_done_edge = int'(post_reset_edges);
      post_reset_edges++;
    end
  end

  // APB
  task automatic apb_read(input logic [ApbAddrWidth-1:0] address, output logic [31:0] data);
    int unsigned waited = 0;
    psel <= 1'b1;
    penable <= 1'b0;
    apb_req <= '{addr: address, write: 1'b0, wdata: '0};
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (pready !== 1'b1 && waited < ApbTimeout) begin
      waited++;
      @(posedge clk);
    end
    if (pready !== 1'b1) fail($sformatf("APB read of %h not answered", address));
    data = prdata;
    apb_error = pslverr === 1'b1;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [ApbAddrWidth-1:0] address, input logic [31:0] data);
    int unsigned waited = 0;
    psel <= 1'b1;
    penable <= 1'b0;
    apb_req <= '{addr: address, write: 1'b1, wdata: data};
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (pready !== 1'b1 && waited < ApbTimeout) begin
      waited++;
      @(posedge clk);
    end
    if (pready !== 1'b1 || pslverr === 1'b1)
      fail($sformatf("APB write of %h to %h not taken", data, address));
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Reset released at a falling edge; a snoop and an APB read wait at the ports from E1.
  task automatic release_reset(bit access_at_release);
    logic    [31:0] data;
    ace_cr_t        response;
    @(negedge clk);
    rst_n = 1'b1;
    post_reset_watch = 1'b1;
    post_reset_edges = 0;
    acready_edge = -1;
    ac_handshake_edge = -1;
    pready_edge = -1;
    init_done_edge = -1;
    if (access_at_release) begin
      fork
        u_llc.snoop({code_lines[0], 6'd0}, AcsnoopReadShared, response);
        apb_read(RegId, data);
      join
      if (data != RegIdValue) fail($sformatf("ID register reads %h after reset", data));
      apb_read(RegCtrl, data);
      if (data != RegCtrlReset) fail($sformatf("CTRL register reads %h after reset", data));
      apb_read(RegThrottle, data);
      if (data != RegThrottleReset) fail($sformatf("THROTTLE register reads %h after reset", data));
      if (prefetch_off) apb_write(RegCtrl, '0);
    end
  endtask

  task automatic wait_init_done();
    while (init_done !== 1'b1) @(posedge clk);
    @(posedge clk);
    $write("reset: ACREADY high after E%0d, first AC handshake at E%0d,", acready_edge,
           ac_handshake_edge);
    $display(" PREADY high after E%0d, init-done after E%0d", pready_edge, init_done_edge);
    if (acready_edge < int'(ResetEdgesMax) || pready_edge < int'(ResetEdgesMax))
      fail("ACREADY or PREADY high before E3");
  endtask

  // RUN
  initial begin
    string              file;
    int unsigned        value;
    logic        [63:0] address;
    rst_n = 1'b1;
    power_on = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    apb_req = '0;
    while (u_llc.tlm == null) #1;
    #2 rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk) power_on = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "top";
    if ($value$plusargs("stream=%s", file)) u_backend.load_stream(file);
    else fail("no +stream file");
    if ($value$plusargs("branches=%s", file)) u_backend.load_objdump(file);
    else fail("no +branches file");
    if ($value$plusargs("image=%s", file)) load_image(file);
    else fail("no +image file");
    foreach (u_backend.stream[i]) begin
      if (u_backend.stream[i].store_size != 0)
        stored_lines[line_of(va_to_pa(vaddr_t'(u_backend.stream[i].store_addr)))] = 1'b1;
    end

    // back end knobs
    if ($value$plusargs("ready_permille=%d", value)) u_backend.ready_permille = value;
    if ($value$plusargs("exception_interval=%d", value)) u_backend.exception_interval = value;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    if ($test$plusargs("trace")) u_backend.trace = 1'b1;
    if ($value$plusargs("drain_commits=%d", value)) u_backend.drain_commits = value[0];
    if ($value$plusargs("commit_permille=%d", value)) u_backend.commit_permille = value;
    if ($value$plusargs("restart_exception_interval=%d", value))
      u_backend.restart_exception_interval = value;
    if ($value$plusargs("full_exception_interval=%d", value))
      u_backend.full_exception_interval = value;
    if ($value$plusargs("apply_stores=%d", value)) u_backend.apply_stores = value[0];
    if ($value$plusargs("loop_pc=%h", address)) u_backend.loop_pc = vaddr_t'(address);
    if ($value$plusargs("loop_limit=%f", loop_limit)) begin
    end
    if ($value$plusargs("fault_va=%h", address)) begin
      u_backend.fault_vpn   = address[VaddrWidth-1:PageOffsetWidth];
      u_backend.fault_armed = 1'b1;
      u_mmu.fault(u_backend.fault_vpn, 1'b1);
      require_fault = 1'b1;
    end
    if ($value$plusargs("require_cold_pairs=%d", value)) require_cold_pairs = value[0];
    if ($value$plusargs("require_untouched_probes=%d", value)) require_untouched_probes = value;
    if ($value$plusargs("prefetch_off=%d", value)) prefetch_off = value[0];
    if ($value$plusargs("require_access_faults=%d", value)) require_access_faults = value[0];
    if ($value$plusargs("require_upper_half=%d", value)) require_upper_half = value[0];
    if ($value$plusargs("require_exceptions=%d", value)) require_exceptions = value[0];
    if ($value$plusargs("require_redirects_over_walks=%d", value))
      require_redirects_over_walks = value;
`ifdef SAV_TAGE_BUILD
    if ($value$plusargs("require_reaccepts=%d", value)) require_reaccepts = value;
`else
    if ($test$plusargs("require_reaccepts")) fail("+require_reaccepts needs the TAGE build");
`endif
    if ($value$plusargs("require_flush_b2=%d", value)) require_flush_b2 = value;

    // LLC knobs
    if ($value$plusargs("llc_fixed=%d", value)) begin
      u_llc.latency_mode = LAT_FIXED;
      u_llc.fixed_latency = value;
      u_llc.order_mode = ORDER_IN_ORDER;
    end
    if ($value$plusargs("llc_max=%d", value)) u_llc.max_latency = value;
    if ($value$plusargs("llc_order=%d", value)) u_llc.order_mode = llc_order_e'(value);
    if ($value$plusargs("snoop_permille=%d", value)) u_llc.snoop_permille = value;
    if ($value$plusargs("error_permille=%d", value)) u_llc.error_permille = value;
    if ($value$plusargs("error_stream_index=%d", value)) begin
      error_line_pa = va_to_pa(u_backend.stream[value].pc);
      u_llc.set_line_error(error_line_pa, RERR_SLVERR);
      error_line_armed = 1'b1;
    end
    if ($value$plusargs("rewrite_interval=%d", value)) rewrite_interval = value;
    u_llc.snoop_base  = {PpnBase, 12'd0};
    u_llc.snoop_lines = MappedPages * 4096 / LineBytes;

    // MMU knobs
    if ($value$plusargs("mmu_walk_min=%d", value)) u_mmu.walk_min = value;
    if ($value$plusargs("mmu_walk_max=%d", value)) u_mmu.walk_max = value;
    if ($value$plusargs("mmu_itlb=%d", value)) u_mmu.itlb_entries = value;
    if ($value$plusargs("mmu_walk_permille=%d", value)) u_mmu.walk_permille = value;
    if ($value$plusargs("mmu_slow=%d", value)) u_mmu.slow_ready = value[0];
    if ($value$plusargs("mmu_slow_low_max=%d", value)) u_mmu.slow_low_max = value;
    if ($value$plusargs("mmu_max_errors=%d", value)) u_mmu.max_errors = value;

    // reset knobs
    if ($value$plusargs("reset_count=%d", value)) reset_count = value;
    if ($value$plusargs("reset_after=%d", value)) reset_after = value;
    if ($value$plusargs("reset_length=%d", value)) reset_length = value;

    repeat (4) @(posedge clk);
    release_reset(1'b1);
    wait_init_done();

    // resets in mid-traffic, each followed by a run from boot
    while (resets_done < reset_count) begin
      repeat (reset_after + $urandom % reset_after) @(posedge clk);
      if (u_backend.done) break;
      $display("%0d reset in mid-traffic after %0d instructions", cycle, u_backend.instructions);
      @(negedge clk);
      rst_n = 1'b0;
      post_reset_watch = 1'b0;
      repeat (reset_length) @(posedge clk);
      release_reset(1'b1);
      wait_init_done();
      resets_done++;
    end
  end

  // END OF TEST
  // Decode stops taking packets, then the bytes counter must match the packets taken.
  initial begin
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] status;
    while (!u_backend.done && !u_backend.hung && cycle < max_cycles &&
           top_errors + u_backend.errors < 20)
    @(posedge clk);
    u_backend.ready_permille = 0;
    repeat (end_wait) @(posedge clk);
    if (u_backend.done) begin
      apb_read(RegStatus, status);
      if (status[0] != pass_dirty_seen)
        fail($sformatf(
             "STATUS PASS_DIRTY reads %b, PassDirty %0s",
             status[0],
             pass_dirty_seen ? "was returned" : "never returned"
             ));
      apb_read(RegBytesLo, low);
      apb_read(RegBytesHi, high);
      counter_bytes = {high, low};
      if (counter_bytes != u_backend.bytes_since_reset)
        fail($sformatf(
             "bytes-delivered counter reads %0d, decode took %0d bytes",
             counter_bytes,
             u_backend.bytes_since_reset
             ));
      apb_read(RegBtbMissesLo, low);
      apb_read(RegBtbMissesHi, high);
      counter_btb_misses = {high, low};
      check_committed_btb_misses();
    end
    finish_test();
  end

  // Counter 16 against the blocks that the back end committed with the BTB-miss flag of their
  // push. Commits are counted a cycle after their update, and the last update went out
  // before the end wait.
  task automatic check_committed_btb_misses();
    logic [31:0] low;
    logic [31:0] high;
`ifdef SAV_TB_FTQ_MONITOR
    apb_read(RegCommittedBtbMissesLo, low);
    if (apb_error) begin
      fail("CNT_16_LO gives PSLVERR: no committed-BTB-miss counter");
      return;
    end
    apb_read(RegCommittedBtbMissesHi, high);
    counter_committed_btb_misses = {high, low};
    committed_btb_misses_read = 1'b1;
    if (counter_committed_btb_misses != longint'(u_backend.committed_btb_misses))
      fail($sformatf(
           "committed-BTB-miss counter reads %0d, the back end committed %0d flagged blocks",
           counter_committed_btb_misses,
           u_backend.committed_btb_misses
           ));
`else
    $display("INFO committed BTB misses: not checked, this simulator binds no FTQ monitor");
`endif
  endtask

  function automatic void finish_test();
    int unsigned     errors;
    longint unsigned run_cycles;
    real             bytes_per_cycle;
    real             loop_rate = 0.0;
    string           verdict;

    if (!u_backend.done) fail($sformatf("program not finished after %0d cycles", cycle));
    run_cycles = (u_backend.done ? u_backend.run_end : u_backend.cycle) - u_backend.run_start;
    if (resets_done < reset_count)
      fail($sformatf("%0d of %0d resets done", resets_done, reset_count));
    if (require_cold_pairs && cold_pairs == 0)
      fail("fetch never requested both chunks of a cold line back to back");
    if (require_access_faults && u_backend.access_faults == 0)
      fail("no access-fault packet was delivered");
    if (require_fault && u_backend.faults == 0) fail("no fault packet was delivered");
    if (require_upper_half && u_backend.faults_upper_half == 0)
      fail("no fault packet with upper_half on a straddling instruction");
    if (require_exceptions && (u_backend.exceptions_kept == 0 || u_backend.exceptions_dropped == 0))
      fail($sformatf(
           "exceptions kept %0d, dropped %0d: both kinds are needed",
           u_backend.exceptions_kept,
           u_backend.exceptions_dropped
           ));
    if (redirects_over_walks < require_redirects_over_walks)
      fail($sformatf(
           "%0d redirects met an outstanding translation, %0d needed",
           redirects_over_walks,
           require_redirects_over_walks
           ));
    if (untouched_probed < require_untouched_probes)
      fail($sformatf(
           "%0d lines of untouched fetch blocks probed after a return, %0d needed",
           untouched_probed,
           require_untouched_probes
           ));
`ifdef SAV_TAGE_BUILD
    if (tage_trained_reaccepts < require_reaccepts)
      fail($sformatf(
           "%0d accepts of an ID in the cycle after its training update, %0d needed",
           tage_trained_reaccepts,
           require_reaccepts
           ));
`endif
    // review row TR10: flushes of the block in B2, counted at the ports of sav_tage
`ifdef SAV_TAGE_BUILD
`ifdef SAV_TB_FTQ_MONITOR
    if (u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.errors != 0)
      fail($sformatf(
           "%0d flushes of the FTQ tail differ from the sav_tage rules",
           u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.errors
           ));
    if (u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.b2_flushes_with_bit < require_flush_b2)
      fail($sformatf(
           "%0d flushes of a B2 block after a push for it, %0d needed",
           u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.b2_flushes_with_bit,
           require_flush_b2
           ));
    if (require_flush_b2 != 0 && !u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_history.active)
      fail("the history checker was not active");
`else
    if (require_flush_b2 != 0) fail("+require_flush_b2 needs the flush monitor of dv/top");
`endif
`else
    if (require_flush_b2 != 0) fail("+require_flush_b2 needs the TAGE build");
`endif
    if ((u_backend.restart_exception_interval != 0 || u_backend.full_exception_interval != 0) &&
        u_backend.tail_exceptions == 0)
      fail("no exception dropped the FTQ tail");
    if (rewrite_interval != 0 && rewrites == 0) fail("no code line was rewritten");
    if (u_llc.snoop_permille != 0) begin
      int unsigned snoops = 0;
      foreach (u_llc.snoop_count[i]) snoops += u_llc.snoop_count[i];
      if (snoops == 0) fail("no snoop was sent");
    end
    if (loop_limit > 0.0 && u_backend.loop_pc == '0) fail("no +loop_pc for the loop measurement");
    if (u_backend.loop_pc != '0) begin
      if (u_backend.loop_hits <= u_backend.loop_warmup + 1) begin
        fail("the measured loop ran too few times");
      end else begin
        loop_rate = real'(u_backend.loop_last - u_backend.loop_first) /
            real'(u_backend.loop_hits - u_backend.loop_warmup);
        if (loop_limit > 0.0 && loop_rate > loop_limit)
          fail($sformatf("%.3f cycles per loop iteration, limit %.3f", loop_rate, loop_limit));
      end
    end
    if (run_cycles == 0) run_cycles = 1;
    bytes_per_cycle = real'(u_backend.bytes_delivered) / real'(run_cycles);

    u_llc.report();
    u_mmu.report();
    errors  = top_errors + u_backend.errors + u_llc.errors + u_llc.tlm.failures + u_mmu.errors;
    verdict = (errors == 0) ? "PASS" : "FAIL";
    // one parsable line: verdict, test name, then key=value figures
    $write("%s %s cycles=%0d", verdict, test_name, run_cycles);
    $write(" instructions=%0d packets=%0d", u_backend.instructions, u_backend.packets);
    $write(" bytes=%0d bytes_per_cycle=%.3f", u_backend.bytes_delivered, bytes_per_cycle);
    $write(" correct_bytes_per_cycle=%.3f", real'(u_backend.bytes_correct) / real'(run_cycles));
    $write(" redirects=%0d mispredicts=%0d", u_backend.redirects, u_backend.mispredicts);
    $write(" exceptions_kept=%0d", u_backend.exceptions_kept);
    $write(" exceptions_dropped=%0d", u_backend.exceptions_dropped);
    $write(" faults=%0d faults_upper_half=%0d", u_backend.faults, u_backend.faults_upper_half);
    $write(" access_faults=%0d", u_backend.access_faults);
    $write(" fences=%0d commits=%0d", u_backend.fences, u_backend.commits_sent);
    $write(" counter_bytes=%0d ars=%0d", counter_bytes, u_llc.ar_count);
    $write(" ar_lines=%0d repeat_ar_lines=%0d", ar_per_line.num(), repeat_ar_lines);
    $write(" cold_pairs=%0d tlm_checks=%0d", cold_pairs, u_llc.tlm.checks);
    $write(" demand_returns=%0d untouched_returns=%0d", demand_returns, untouched_returns);
    $write(" untouched_lines=%0d", untouched_lines);
    $write(" untouched_probed=%0d untouched_fetched=%0d", untouched_probed, untouched_fetched);
    $write(" rewrites=%0d redirects_over_walks=%0d", rewrites, redirects_over_walks);
    $write(" resets=%0d reset_acready_edge=%0d", resets_done, acready_edge);
    $write(" reset_ac_handshake_edge=%0d", ac_handshake_edge);
    $write(" reset_pready_edge=%0d reset_init_done_edge=%0d", pready_edge, init_done_edge);
    $write(" loop_cycles_per_iteration=%.3f errors=%0d", loop_rate, errors);
    $display("");
    $display("INFO MPKI %.2f (%0d mispredicts, %0d instructions)", u_backend.mpki(),
             u_backend.mispredict_redirects, u_backend.instructions);
`ifdef SAV_TAGE_BUILD
    $display("INFO tage reaccepts %0d, %0d after a training update", tage_reaccepts,
             tage_trained_reaccepts);
`endif
    if (committed_btb_misses_read)
      $display(
          "INFO committed BTB misses: counter 16 reads %0d, back end %0d of %0d committed blocks, counter 8 reads %0d",
          counter_committed_btb_misses,
          u_backend.committed_btb_misses,
          u_backend.committed_blocks,
          counter_btb_misses
      );
    if (u_backend.restart_exception_interval != 0 || u_backend.full_exception_interval != 0)
      $display(
          "INFO flush of the FTQ tail: %0d exceptions, %0d single blocks committed to refill the FTQ",
          u_backend.tail_exceptions,
          u_backend.tail_steps
      );
`ifdef SAV_TAGE_BUILD
`ifdef SAV_TB_FTQ_MONITOR
    $display(
        "INFO tage flush: %0d flushes of the FTQ tail, %0d with its block in B2, %0d of them after a push for it, %0d with a full FTQ (%0d pushing a bit, %0d beside an update), %0d with B2 empty",
        u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.tail_flushes,
        u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.b2_flushes,
        u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.b2_flushes_with_bit,
        u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.b2_full_flushes,
        u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.b2_full_pushes,
        u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.b2_full_updates,
        u_dut.u_bpu.g_tage.u_tage.u_sav_tb_tage_flush.b2_empty_flushes);
`endif
`endif
    if (errors != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

endmodule
