// Self-checking fetch testbench with FTQ, MMU, instruction-cache and decode models.
module tb_fetch;
  import sav_pkg::*;

  // SIZES
  localparam int unsigned RegionPages = 16;
  localparam int unsigned PageParcels = 2048;
  localparam int unsigned RegionParcels = RegionPages * PageParcels;
  localparam int unsigned RegionChunks = RegionParcels / 16;
  localparam int unsigned QueueDepth = 32;
  localparam int unsigned MaxBlockParcels = 129;
  localparam int unsigned RateCycles = 1500;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned StallLimit = 5000;
  localparam int unsigned PageFaultPage = 5;
  localparam int unsigned AccessFaultPage = 11;
  localparam int unsigned StraddleLeadChunks = 3;
  localparam int unsigned StraddleCycles = 2000;

  // DUT PORTS
  logic                     clk;
  logic                     rst_n;
  logic                     redirect_valid;
  redirect_t                redirect;
  logic                     ftq_valid;
  block_id_t                ftq_id;
  ftq_block_t               ftq_entry;
  ftq_xlate_t         [1:0] ftq_xlate;
  logic                     advance;
  logic                     resteer_valid;
  resteer_t                 resteer;
  logic                     xlate_req_valid;
  xlate_req_t               xlate_req;
  logic                     xlate_req_ready;
  logic                     xlate_resp_valid;
  xlate_resp_t              xlate_resp;
  logic                     icache_req_valid;
  icache_fetch_req_t        icache_req;
  logic                     icache_req_ready;
  logic                     icache_resp_valid;
  icache_fetch_resp_t       icache_resp;
  logic                     icache_kill;
  logic                     dec_valid;
  dec_packet_t              dec_packet;
  logic                     dec_ready;
  sav_events_t              events;

  sav_fetch u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .be_fetch_redirect_valid_i(redirect_valid),
      .be_fetch_redirect_i      (redirect),
      .ftq_fetch_valid_i        (ftq_valid),
      .ftq_fetch_id_i           (ftq_id),
      .ftq_fetch_entry_i        (ftq_entry),
      .ftq_fetch_xlate_i        (ftq_xlate),
      .fetch_ftq_advance_o      (advance),
      .fetch_pfe_progress_o     (),
      .fetch_bpu_resteer_valid_o(resteer_valid),
      .fetch_bpu_resteer_o      (resteer),
      .fetch_xlate_req_valid_o  (xlate_req_valid),
      .fetch_xlate_req_o        (xlate_req),
      .xlate_fetch_req_ready_i  (xlate_req_ready),
      .xlate_fetch_resp_valid_i (xlate_resp_valid),
      .xlate_fetch_resp_i       (xlate_resp),
      .fetch_icache_req_valid_o (icache_req_valid),
      .fetch_icache_req_o       (icache_req),
      .icache_fetch_req_ready_i (icache_req_ready),
      .icache_fetch_resp_valid_i(icache_resp_valid),
      .icache_fetch_resp_i      (icache_resp),
      .fetch_icache_kill_o      (icache_kill),
      .fetch_dec_valid_o        (dec_valid),
      .fetch_dec_packet_o       (dec_packet),
      .dec_fetch_ready_i        (dec_ready),
      .fetch_csr_events_o       (events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned     errors;
  longint unsigned cycle;

  // ==========================================================================
  // PROGRAM MEMORY
  // ==========================================================================
  // Instructions are laid down one after another from the region start, so
  // every instruction boundary, size and branch class is known here.
  vaddr_t          region_base;
  parcel_t         memory         [RegionParcels];
  bit              boundary       [RegionParcels];
  bit              wide           [RegionParcels];
  br_type_e        klass          [RegionParcels];
  ppn_t            page_ppn       [  RegionPages];
  xlate_result_e   page_status    [  RegionPages];
  bit              chunk_error    [ RegionChunks];
  int unsigned     ppn_to_page    [        ppn_t];
  bit              faults_enabled;

  function automatic bit precedes_fault_page(int unsigned page);
    return page + 1 == PageFaultPage || page + 1 == AccessFaultPage;
  endfunction

  function automatic logic [4:0] pick_register(bit link);
    logic [4:0] register;
    if (link) return ($urandom_range(0, 1) != 0) ? 5'd1 : 5'd5;
    do register = 5'($urandom); while (register == 5'd1 || register == 5'd5);
    return register;
  endfunction

  // Encodes one 32-bit instruction of the given class.
  function automatic logic [31:0] encode_32(br_type_e kind);
    logic [31:0] word;
    logic [ 4:0] rd;
    logic [ 4:0] rs1;
    word = $urandom;
    unique case (kind)
      BR_NONE: begin
        unique case ($urandom_range(
            0, 2
        ))
          0: word[6:0] = 7'b0010011;
          1: word[6:0] = 7'b0110011;
          default: word[6:0] = 7'b0000011;
        endcase
      end
      BR_COND: word[6:0] = 7'b1100011;
      BR_JUMP: begin
        word[6:0]  = 7'b1101111;
        word[11:7] = pick_register(0);
      end
      BR_CALL: begin
        word[6:0]  = 7'b1101111;
        word[11:7] = pick_register(1);
      end
      default: begin
        word[6:0]   = 7'b1100111;
        word[14:12] = 3'b000;
        unique case (kind)
          BR_IND: begin
            rd  = pick_register(0);
            rs1 = pick_register(0);
          end
          BR_RET: begin
            rd  = pick_register(0);
            rs1 = pick_register(1);
          end
          BR_IND_CALL: begin
            rd  = pick_register(1);
            rs1 = ($urandom_range(0, 1) != 0) ? pick_register(0) : rd;
          end
          default: begin
            rd  = pick_register(1);
            rs1 = (rd == 5'd1) ? 5'd5 : 5'd1;
          end
        endcase
        word[11:7]  = rd;
        word[19:15] = rs1;
      end
    endcase
    return word;
  endfunction

  // Encodes one compressed instruction of the given class.
  function automatic parcel_t encode_16(br_type_e kind);
    parcel_t    parcel;
    logic [4:0] rs1;
    parcel = 16'($urandom);
    unique case (kind)
      BR_NONE: begin
        unique case ($urandom_range(
            0, 2
        ))
          0: parcel[1:0] = 2'b00;
          1: begin
            parcel[1:0]   = 2'b01;
            parcel[15:13] = 3'b000;
          end
          default: begin
            parcel[1:0]   = 2'b10;
            parcel[15:13] = 3'b000;
          end
        endcase
      end
      BR_COND: begin
        parcel[1:0]   = 2'b01;
        parcel[15:13] = ($urandom_range(0, 1) != 0) ? 3'b110 : 3'b111;
      end
      BR_JUMP: begin
        parcel[1:0]   = 2'b01;
        parcel[15:13] = 3'b101;
      end
      default: begin
        // c.jr and c.jalr
        parcel[1:0]   = 2'b10;
        parcel[15:13] = 3'b100;
        parcel[6:2]   = 5'd0;
        unique case (kind)
          BR_IND: begin
            parcel[12] = 1'b0;
            do rs1 = pick_register(0); while (rs1 == 5'd0);
          end
          BR_RET: begin
            parcel[12] = 1'b0;
            rs1 = pick_register(1);
          end
          BR_IND_CALL: begin
            parcel[12] = 1'b1;
            if ($urandom_range(0, 1) != 0) rs1 = 5'd1;
            else do rs1 = pick_register(0); while (rs1 == 5'd0);
          end
          default: begin
            parcel[12] = 1'b1;
            rs1 = 5'd5;
          end
        endcase
        parcel[11:7] = rs1;
      end
    endcase
    return parcel;
  endfunction

  function automatic br_type_e random_class(bit compressed);
    int unsigned roll;
    roll = $urandom_range(0, 99);
    if (roll < 80) return BR_NONE;
    if (compressed) begin
      unique case ($urandom_range(
          0, 5
      ))
        0: return BR_COND;
        1: return BR_JUMP;
        2: return BR_IND;
        3: return BR_RET;
        4: return BR_IND_CALL;
        default: return BR_RET_CALL;
      endcase
    end
    return br_type_e'($urandom_range(1, 7));
  endfunction

  task automatic build_memory();
    int unsigned index;
    index = 0;
    for (int i = 0; i < RegionParcels; i++) begin
      boundary[i] = 1'b0;
      wide[i]     = 1'b0;
      klass[i]    = BR_NONE;
    end
    while (index < RegionParcels) begin
      bit       is_wide;
      br_type_e kind;
      // force straddles at chunk, line and page ends often
      if (index + 1 < RegionParcels && (index % 16 == 15) && $urandom_range(0, 2) == 0) begin
        is_wide = 1'b1;
      end else if (index % PageParcels == PageParcels - 1 && index + 1 < RegionParcels &&
                   ((index / PageParcels) % 2 == 0 || index / PageParcels == PageFaultPage - 1 ||
                    index / PageParcels == AccessFaultPage - 1)) begin
        is_wide = 1'b1;
      end else begin
        is_wide = (index + 1 < RegionParcels) && ($urandom_range(0, 1) != 0);
      end
      // A page ahead of a faulting page must end on an instruction start, so that its
      // forced 32-bit instruction straddles into the faulting page.
      if (index % PageParcels == PageParcels - 2 && precedes_fault_page(index / PageParcels)) begin
        is_wide = 1'b0;
      end
      kind            = random_class(!is_wide);
      boundary[index] = 1'b1;
      wide[index]     = is_wide;
      klass[index]    = kind;
      if (is_wide) begin
        logic [31:0] word;
        word = encode_32(kind);
        memory[index] = word[15:0];
        memory[index+1] = word[31:16];
        index += 2;
      end else begin
        memory[index] = encode_16(kind);
        index += 1;
      end
    end
    for (int page = 0; page < RegionPages; page++) begin
      ppn_t ppn;
      do ppn = {$urandom, $urandom}; while (ppn_to_page.exists(ppn));
      page_ppn[page] = ppn;
      ppn_to_page[ppn] = page;
      page_status[page] = XLATE_OK;
    end
    page_status[PageFaultPage]   = XLATE_PAGE_FAULT;
    page_status[AccessFaultPage] = XLATE_ACCESS_FAULT;
    for (int chunk = 0; chunk < RegionChunks; chunk++) begin
      chunk_error[chunk] = ($urandom_range(0, 199) == 0);
    end
    // clean run-up to the directed straddles
    for (int page = 0; page < RegionPages; page++) begin
      int unsigned end_chunk;
      end_chunk = (page + 1) * PageParcels / 16;
      if (precedes_fault_page(page)) begin
        for (int chunk = end_chunk - StraddleLeadChunks; chunk < end_chunk; chunk++) begin
          chunk_error[chunk] = 1'b0;
        end
      end
    end
  endtask

  function automatic int unsigned parcel_of(vaddr_t va);
    return int'((va - region_base) >> 1);
  endfunction

  function automatic vaddr_t va_of(int unsigned parcel);
    return region_base + vaddr_t'(2 * parcel);
  endfunction

  function automatic xlate_result_e status_of_page(int unsigned page);
    return faults_enabled ? page_status[page] : XLATE_OK;
  endfunction

  function automatic bit error_of_chunk(int unsigned chunk);
    return faults_enabled && chunk_error[chunk];
  endfunction

  // First boundary at or after a parcel, within the region.
  function automatic int unsigned boundary_at_or_after(int unsigned parcel);
    while (parcel < RegionParcels && !boundary[parcel]) parcel++;
    return parcel;
  endfunction

  // ==========================================================================
  // EXPECTED STREAM
  // ==========================================================================
  typedef struct {
    bit        barrier;        // predicted end inside this instruction
    bit        keep;           // barrier: whole instructions of its block came first
    vaddr_t    pc;
    bit        is_wide;
    parcel_t   low;
    parcel_t   high;
    br_type_e  kind;
    block_id_t block_id;
    bit        block_last;
    bit        block_taken;
    vaddr_t    block_next_pc;
    bit        page_fault;
    bit        access_fault;
    bit        upper_half;
    bit        cache_error;
  } expected_t;

  expected_t expected[$];

  // Fault seen by the instruction at a parcel, from translation first and
  // then from the instruction cache.
  function automatic void fault_of(int unsigned parcel, bit only_low, output bit page_fault,
                                   output bit access_fault, output bit upper_half,
                                   output bit cache_error);
    int unsigned parts;
    page_fault   = 1'b0;
    access_fault = 1'b0;
    upper_half   = 1'b0;
    cache_error  = 1'b0;
    parts        = (wide[parcel] && !only_low) ? 2 : 1;
    for (int part = 0; part < parts; part++) begin
      int unsigned   where;
      xlate_result_e status;
      where = parcel + part;
      if (part == 1 && (where / 16) == (parcel / 16)) break;
      status = status_of_page(where / PageParcels);
      if (status != XLATE_OK) begin
        page_fault   = status == XLATE_PAGE_FAULT;
        access_fault = status != XLATE_PAGE_FAULT;
        upper_half   = part == 1;
        return;
      end
      if (error_of_chunk(where / 16)) begin
        access_fault = 1'b1;
        cache_error  = 1'b1;
        upper_half   = part == 1;
        return;
      end
    end
  endfunction

  // ==========================================================================
  // FTQ MODEL
  // ==========================================================================
  typedef struct {
    block_id_t  id;
    ftq_block_t entry;
    ftq_xlate_t xlate[2];
  } block_t;

  block_t      blocks                                       [$];
  int unsigned fetch_index;
  vaddr_t      generate_pc;
  block_id_t   generate_id;
  bit          shadow;  // blocks behind an expected resteer
  bit          no_cut;

  // phase knobs
  int unsigned push_percent;
  int unsigned taken_percent;
  int unsigned cut_percent;
  int unsigned long_percent;
  int unsigned ready_percent;
  int unsigned hit_percent;
  int unsigned decode_percent;
  int unsigned slot_percent;
  int unsigned redirect_per_mille;
  bit          rate_mode;
  int unsigned rate_min_parcels;
  int unsigned rate_max_parcels;

  function automatic ftq_xlate_t slot_for(int unsigned page);
    ftq_xlate_t slot;
    slot = '0;
    if (page >= RegionPages) return slot;
    if (status_of_page(page) == XLATE_OK) begin
      if ($urandom_range(0, 99) < slot_percent) begin
        slot = '{valid: 1'b1, result: XLATE_OK, ppn: page_ppn[page]};
      end else if ($urandom_range(0, 3) == 0) begin
        slot = '{valid: 1'b1, result: XLATE_MISS, ppn: ppn_t'({$urandom, $urandom})};
      end
    end else if ($urandom_range(0, 1) == 0) begin
      slot = '{valid: 1'b1, result: status_of_page(page), ppn: '0};
    end
    return slot;
  endfunction

  function automatic vaddr_t random_target(int unsigned from);
    int unsigned target;
    if ($urandom_range(0, 1) == 0 && from > 64 && from + 200 < RegionParcels - 400) begin
      target = from - 64 + $urandom_range(0, 192);
    end else begin
      target = $urandom_range(0, RegionParcels - 1200);
    end
    return va_of(boundary_at_or_after(target));
  endfunction

  task automatic generate_block();
    block_t      block;
    int unsigned start;
    int unsigned index;
    int unsigned length;
    int unsigned count;
    int unsigned parcel_limit;
    bit          cut;
    bit          want_cut;
    bit          taken;
    vaddr_t      next_pc;
    start = parcel_of(generate_pc);
    block.id = generate_id;
    block.entry = '0;
    for (int word = 0; word < ($bits(ftq_block_t) + 31) / 32; word++) begin
      block.entry[word*32+:32] = $urandom;
    end
    cut   = 1'b0;
    taken = 1'b0;
    if (shadow) begin
      length  = $urandom_range(1, 40);
      taken   = $urandom_range(0, 1);
      next_pc = taken ? random_target(start) : va_of(start + length);
      if (start + length + 400 > RegionParcels) begin
        taken   = 1'b1;
        next_pc = random_target(0);
      end
    end else begin
      parcel_limit = MaxBlockParcels;
      if (rate_mode && rate_min_parcels != rate_max_parcels) begin
        parcel_limit = $urandom_range(rate_min_parcels, rate_max_parcels);
      end else if (rate_mode) begin
        parcel_limit = rate_max_parcels;
      end
      if (rate_mode || $urandom_range(0, 99) < long_percent) count = 200;
      else if ($urandom_range(0, 2) == 0) count = $urandom_range(7, 30);
      else count = $urandom_range(1, 6);
      // a cut at the first instruction expects a dropped resteer
      want_cut = !no_cut && !rate_mode && ($urandom_range(0, 99) < cut_percent);
      if (want_cut && wide[start] && $urandom_range(0, 2) == 0) count = 0;
      index  = start;
      length = 0;
      for (int i = 0; i < count; i++) begin
        int unsigned size;
        size = wide[index] ? 2 : 1;
        if (length + size > parcel_limit && length != 0) break;
        length += size;
        index += size;
      end
      if (want_cut && wide[index] && length + 1 <= MaxBlockParcels) begin
        cut = 1'b1;
        length += 1;
      end
      taken = !rate_mode && ($urandom_range(0, 99) < taken_percent);
      if (start + length + 400 > RegionParcels) taken = 1'b1;
      next_pc = taken ? random_target(start) : va_of(start + length);
      // expected instructions of the block
      index   = start;
      while (index < start + length) begin
        expected_t item;
        item               = '{kind: BR_NONE, default: '0};
        item.pc            = va_of(index);
        item.is_wide       = wide[index];
        item.low           = memory[index];
        item.high          = wide[index] ? memory[index+1] : '0;
        item.kind          = klass[index];
        item.block_id      = block.id;
        item.block_taken   = taken;
        item.block_next_pc = next_pc;
        if (cut && index == start + length - 1) begin
          item.barrier = 1'b1;
          item.keep    = index != start;
          fault_of(index, 1'b1, item.page_fault, item.access_fault, item.upper_half,
                   item.cache_error);
        end else begin
          item.block_last = (index + (wide[index] ? 2 : 1)) == start + length;
          fault_of(index, 1'b0, item.page_fault, item.access_fault, item.upper_half,
                   item.cache_error);
        end
        expected.push_back(item);
        index += wide[index] ? 2 : 1;
      end
    end
    no_cut = 1'b0;
    block.entry.start = generate_pc;
    block.entry.length = block_length_t'(length);
    block.entry.taken = taken;
    block.entry.next_pc = next_pc;
    block.xlate[0] = slot_for(start / PageParcels);
    block.xlate[1] = slot_for(start / PageParcels + 1);
    blocks.push_back(block);
    generate_id = generate_id + 1'b1;
    generate_pc = next_pc;
    if (cut) shadow = 1'b1;
  endtask

  function automatic block_id_t commit_id();
    return (blocks.size() != 0) ? blocks[0].id : generate_id;
  endfunction

  // ==========================================================================
  // MMU AND INSTRUCTION-CACHE MODELS
  // ==========================================================================
  typedef struct {
    longint unsigned due;
    vpn_t            vpn;
    bit              stale;
  } xlate_pending_t;

  typedef struct {
    longint unsigned due;
    chunk_addr_t     addr;
  } fetch_pending_t;

  xlate_pending_t xlate_queue[$];
  fetch_pending_t fetch_queue[$];
  longint unsigned last_fetch_due;

  function automatic icache_fetch_resp_t fetch_response(chunk_addr_t addr);
    icache_fetch_resp_t result;
    ppn_t               ppn;
    int unsigned        chunk;
    result = '0;
    ppn = addr[ChunkAddrWidth-1:PageOffsetWidth-ChunkOffsetWidth];
    if (!ppn_to_page.exists(ppn)) begin
      $display("ERROR cycle %0d: fetch from unmapped PA %h", cycle, {addr, 5'd0});
      errors++;
      return result;
    end
    chunk = ppn_to_page[ppn] * (PageParcels / 16) + int'(addr[6:0]);
    for (int i = 0; i < 16; i++) begin
      result.data[i*16+:16] = memory[chunk*16+i];
    end
    result.error = error_of_chunk(chunk);
    return result;
  endfunction

  // ==========================================================================
  // CHECKS
  // ==========================================================================
  bit              halted;
  int unsigned     halted_wait;
  longint unsigned last_progress;
  longint unsigned bytes_total;
  longint unsigned blocks_total;

  // coverage goals
  int unsigned     cover_straddle_chunk;
  int unsigned     cover_straddle_line;
  int unsigned     cover_straddle_page;
  int unsigned     cover_split;
  int unsigned     cover_taken;
  int unsigned     cover_full;
  int unsigned     cover_page_fault;
  int unsigned     cover_access_fault;
  int unsigned     cover_upper_half;
  int unsigned     cover_resteer_keep;
  int unsigned     cover_resteer_drop;
  int unsigned     cover_redirect;
  int unsigned     cover_backpressure;
  int unsigned     cover_remap;
  int unsigned     cover_cache_error;
  pc_t             upper_half_pc;  // last upper-half fault packet

  task automatic fail(string message);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic pc_t extend(vaddr_t va);
    return pc_t'($signed(va));
  endfunction

  task automatic check_packet(dec_packet_t packet);
    int unsigned parcel;
    bit          switched;
    bit          ended_taken;
    block_id_t   block_id;
    expected_t   item;
    expected_t   last;
    last_progress = cycle;
    if (halted) begin
      fail("packet after a fault packet");
      return;
    end
    if (expected.size() == 0) begin
      fail($sformatf("unexpected packet at pc %h", packet.pc));
      return;
    end
    if (packet.page_fault || packet.access_fault) begin
      item = expected[0];
      if (packet.pc != extend(
              item.pc
          ) || packet.page_fault != item.page_fault || packet.access_fault != item.access_fault ||
              packet.upper_half != item.upper_half) begin
        fail($sformatf(
             "fault packet pc %h pf %0d af %0d uh %0d, expected pc %h pf %0d af %0d uh %0d",
             packet.pc,
             packet.page_fault,
             packet.access_fault,
             packet.upper_half,
             extend(
                 item.pc
             ),
             item.page_fault,
             item.access_fault,
             item.upper_half
             ));
      end
      if (packet.page_fault) cover_page_fault++;
      if (packet.access_fault) cover_access_fault++;
      if (packet.upper_half) begin
        cover_upper_half++;
        upper_half_pc = packet.pc;
      end
      if (item.cache_error) cover_cache_error++;
      halted = 1'b1;
      halted_wait = $urandom_range(2, 20);
      return;
    end
    if (packet.pc != extend(expected[0].pc)) begin
      fail($sformatf("packet pc %h expected %h", packet.pc, extend(expected[0].pc)));
      return;
    end
    if (packet.block_id != expected[0].block_id) begin
      fail($sformatf("block id %0d expected %0d", packet.block_id, expected[0].block_id));
    end
    parcel      = 0;
    last        = expected[0];
    switched    = 1'b0;
    ended_taken = 1'b0;
    block_id    = packet.block_id;
    while (parcel < 16 && packet.parcel_valid[parcel]) begin
      if (expected.size() == 0) begin
        fail("packet runs past the expected stream");
        return;
      end
      item = expected.pop_front();
      if (item.barrier) begin
        fail($sformatf("instruction at %h delivered across a predicted block end", item.pc));
        return;
      end
      if (item.page_fault || item.access_fault) begin
        fail($sformatf("faulting instruction at %h delivered", item.pc));
      end
      if (ended_taken) fail("instruction after a predicted-taken end");
      if (packet.pc + pc_t'(2 * parcel) != extend(item.pc)) fail("parcel position");
      if (item.block_id != block_id) begin
        if (switched || item.block_id != block_id + 1'b1 || last.block_taken) begin
          fail($sformatf("block change %0d to %0d at parcel %0d", block_id, item.block_id, parcel));
        end
        if (!packet.split_valid || packet.split_index != ParcelIndexWidth'(parcel)) begin
          fail($sformatf(
               "split %0d at %0d, expected at %0d", packet.split_valid, packet.split_index, parcel
               ));
        end
        switched = 1'b1;
        block_id = item.block_id;
      end
      if (packet.parcels[parcel] != item.low || !packet.inst_start[parcel] ||
          packet.inst_32[parcel] != item.is_wide || packet.branch_class[parcel] != item.kind) begin
        fail($sformatf(
             "parcel %0d at %h: %h start %0d wide %0d class %0d, expected %h %0d %0d",
             parcel,
             item.pc,
             packet.parcels[parcel],
             packet.inst_start[parcel],
             packet.inst_32[parcel],
             packet.branch_class[parcel],
             item.low,
             item.is_wide,
             item.kind
             ));
      end
      if (item.is_wide) begin
        if (parcel == 15 || !packet.parcel_valid[parcel+1] ||
            packet.parcels[parcel+1] != item.high || packet.inst_start[parcel+1]) begin
          fail($sformatf("upper half at %h", item.pc + 2));
        end
        if (item.pc[5:1] == 5'd31) cover_straddle_line++;
        else if (item.pc[4:1] == 4'd15) cover_straddle_chunk++;
        if (item.pc[11:1] == 11'h7ff) cover_straddle_page++;
      end
      if (item.block_last) blocks_total++;
      if (item.block_last && item.block_taken) ended_taken = 1'b1;
      last = item;
      parcel += item.is_wide ? 2 : 1;
    end
    if (parcel == 0) fail("empty packet");
    if (!switched && packet.split_valid) fail("split without a successor");
    if (switched) cover_split++;
    if (parcel == 16) cover_full++;
    if (packet.pred_taken != ended_taken) begin
      fail($sformatf("pred_taken %0d expected %0d at %h", packet.pred_taken, ended_taken, packet.pc
           ));
    end else if (ended_taken) begin
      cover_taken++;
      if (packet.pred_target != extend(last.block_next_pc)) fail("pred_target");
    end
    bytes_total += 2 * parcel;
    if (events.bytes_delivered != 6'(2 * parcel)) fail("bytes_delivered event");
  endtask

  task automatic apply_resteer(int unsigned pending_instructions);
    int unsigned position;
    int unsigned index;
    bit          found;
    last_progress = cycle;
    if (halted) fail("resteer after a fault packet");
    found = 1'b0;
    for (position = 0; position < expected.size(); position++) begin
      if (expected[position].barrier) begin
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      fail($sformatf("unexpected resteer at %h", resteer.pc));
      return;
    end
    if (resteer.block_id != expected[position].block_id || resteer.pc != expected[position].pc ||
        resteer.keep != expected[position].keep) begin
      fail($sformatf(
           "resteer id %0d pc %h keep %0d, expected id %0d pc %h keep %0d",
           resteer.block_id,
           resteer.pc,
           resteer.keep,
           expected[position].block_id,
           expected[position].pc,
           expected[position].keep
           ));
    end
    if (position != pending_instructions) begin
      fail($sformatf(
           "resteer with %0d instructions undelivered, %0d in the output",
           position,
           pending_instructions
           ));
    end
    if (resteer.keep) cover_resteer_keep++;
    else cover_resteer_drop++;
    while (expected.size() > position) void'(expected.pop_back());
    found = 1'b0;
    for (index = 0; index < blocks.size(); index++) begin
      if (blocks[index].id == resteer.block_id) begin
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      fail("resteer block not queued");
      return;
    end
    if (resteer.keep) begin
      blocks[index].entry.length  = block_length_t'((resteer.pc - blocks[index].entry.start) >> 1);
      blocks[index].entry.next_pc = resteer.pc;
      blocks[index].entry.taken   = 1'b0;
      while (blocks.size() > index + 1) void'(blocks.pop_back());
      fetch_index = index + 1;
      generate_id = resteer.block_id + 1'b1;
      generate_pc = resteer.pc;
    end else begin
      generate_pc = blocks[index].entry.start;
      while (blocks.size() > index) void'(blocks.pop_back());
      fetch_index = index;
      generate_id = resteer.block_id;
    end
    shadow = 1'b0;
    no_cut = 1'b1;
  endtask

  task automatic apply_redirect();
    int unsigned index;
    block_id_t   offset;
    offset = redirect.block_id - commit_id();
    index  = int'(offset);
    if (index > fetch_index) fail("redirect outside [commit, fetch]");
    if (redirect.keep) begin
      blocks[index].entry.next_pc = redirect.target;
      blocks[index].entry.taken   = redirect.taken;
      while (blocks.size() > index + 1) void'(blocks.pop_back());
      fetch_index = index + 1;
      generate_id = redirect.block_id + 1'b1;
    end else begin
      while (blocks.size() > index) void'(blocks.pop_back());
      fetch_index = index;
      generate_id = redirect.block_id;
    end
    generate_pc = redirect.target;
    // a redirect may follow a change of translation, so nothing may keep an old PA
    if ($urandom_range(0, 3) == 0) begin
      ppn_to_page.delete();
      for (int page = 0; page < RegionPages; page++) begin
        ppn_t ppn;
        do ppn = {$urandom, $urandom}; while (ppn_to_page.exists(ppn));
        page_ppn[page]   = ppn;
        ppn_to_page[ppn] = page;
      end
      cover_remap++;
    end
    expected.delete();
    shadow = 1'b0;
    halted = 1'b0;
    cover_redirect++;
  endtask

  // ==========================================================================
  // CYCLE SAMPLING
  // ==========================================================================
  // Everything the DUT did in the cycle that ends at this edge.
  always @(posedge clk) begin
    if (rst_n) begin
      bit          flush;
      bit          handshake;
      int unsigned pending;
      cycle++;
      handshake = dec_valid && dec_ready;
      if (dec_valid && !dec_ready) cover_backpressure++;
      if ($test$plusargs("trace")) begin
        $display(
            "%0d: req %0d/%0d %h adv %0d | dec %0d/%0d pc %h v %h | red %0d rst %0d | xl %0d/%0d %h resp %0d | fi %0d/%0d",
            cycle, icache_req_valid, icache_req_ready, icache_req.addr, advance, dec_valid,
            dec_ready, dec_packet.pc, dec_packet.parcel_valid, redirect_valid, resteer_valid,
            xlate_req_valid, xlate_req_ready, xlate_req.vpn, xlate_resp_valid, fetch_index,
            blocks.size());
        $display(
            "   resp %0d err %0d | head %0d alloc %0d rp %0d filled %b status %h count %0d blocks %0d",
            icache_resp_valid, icache_resp.error, u_dut.head_pointer_q, u_dut.alloc_pointer_q,
            u_dut.response_pointer_q, u_dut.slot_filled_q, u_dut.slot_status_q, u_dut.slot_count_q,
            u_dut.block_count_q);
        if (ftq_valid)
          $display(
              "   ftq id %0d start %h len %0d taken %0d next %h",
              ftq_id,
              ftq_entry.start,
              ftq_entry.length,
              ftq_entry.taken,
              ftq_entry.next_pc
          );
      end
      if (handshake) check_packet(dec_packet);
      else if (events.bytes_delivered != '0) fail("bytes_delivered without a handshake");
      flush = redirect_valid || resteer_valid;
      if (redirect_valid) begin
        apply_redirect();
      end else if (resteer_valid) begin
        pending = 0;
        if (dec_valid && !handshake) pending = $countones(dec_packet.inst_start);
        apply_resteer(pending);
      end
      if (advance && !flush) begin
        if (fetch_index >= blocks.size()) fail("advance past the tail");
        else fetch_index++;
      end
      // instruction cache
      if (icache_resp_valid) void'(fetch_queue.pop_front());
      if (icache_req_valid && icache_req_ready) begin
        longint unsigned due;
        // the cycle just ended is cycle - 1, and a hit answers four cycles later
        due = cycle + 3 + (($urandom_range(0, 99) < hit_percent) ? 0 : $urandom_range(1, 28));
        if (due <= last_fetch_due) due = last_fetch_due + 1;
        last_fetch_due = due;
        fetch_queue.push_back('{due: due, addr: icache_req.addr});
      end
      if (icache_kill) fetch_queue.delete();
      if (icache_kill != flush) fail("kill differs from flush");
      // translation
      if (xlate_resp_valid || (xlate_queue.size() != 0 && xlate_queue[0].stale &&
                               xlate_queue[0].due < cycle)) begin
        void'(xlate_queue.pop_front());
      end
      if (xlate_req_valid && xlate_req_ready) begin
        if (xlate_req.prefetch) fail("fetch translation of prefetch kind");
        xlate_queue.push_back(
            '{due: cycle + $urandom_range(1, 12) + (($urandom_range(0, 9) == 0) ? 40 : 0),
            vpn: xlate_req.vpn, stale: 1'b0});
      end
      if (flush) begin
        foreach (xlate_queue[i]) xlate_queue[i].stale = 1'b1;
      end
      // commit finished blocks and predict new ones
      while (blocks.size() != 0 && fetch_index > 0 &&
             (expected.size() == 0 || expected[0].block_id != blocks[0].id)) begin
        void'(blocks.pop_front());
        fetch_index--;
      end
      if (blocks.size() < QueueDepth && $urandom_range(0, 99) < push_percent) generate_block();
      if ($urandom_range(0, 9) == 0 && blocks.size() > fetch_index) begin
        int unsigned index;
        int unsigned slot;
        int unsigned page;
        index = $urandom_range(fetch_index, blocks.size() - 1);
        slot  = $urandom_range(0, 1);
        page  = parcel_of(blocks[index].entry.start) / PageParcels + slot;
        if (page < RegionPages && status_of_page(page) == XLATE_OK) begin
          blocks[index].xlate[slot] = '{valid: 1'b1, result: XLATE_OK, ppn: page_ppn[page]};
        end
      end
      if (halted && halted_wait != 0) halted_wait--;
      if (cycle - last_progress > StallLimit) begin
        fail("no progress");
        last_progress = cycle;
      end
    end
  end

  // ==========================================================================
  // INPUT DRIVE
  // ==========================================================================
  bit     force_redirect;
  vaddr_t force_target;

  task automatic drive_redirect(vaddr_t target);
    int unsigned span;
    int unsigned index;
    redirect_valid = 1'b1;
    redirect = '0;
    span = (fetch_index < blocks.size()) ? fetch_index : blocks.size();
    index = $urandom_range(0, span);
    redirect.cause = halted ? CAUSE_EXCEPTION : redirect_cause_e'($urandom_range(0, 2));
    redirect.block_id = commit_id() + block_id_t'(index);
    redirect.keep = (index < blocks.size()) && ($urandom_range(0, 1) != 0);
    redirect.target = target;
    redirect.taken = 1'($urandom);
  endtask

  always @(negedge clk) begin
    redirect_valid = 1'b0;
    if (rst_n) begin
      if (force_redirect) begin
        drive_redirect(force_target);
        force_redirect = 1'b0;
      end else if ((halted && halted_wait == 0) || $urandom_range(
              0, 999
          ) < redirect_per_mille) begin
        drive_redirect(random_target(parcel_of(generate_pc) % (RegionParcels - 1200)));
      end
    end
    ftq_valid = fetch_index < blocks.size();
    ftq_id = ftq_valid ? blocks[fetch_index].id : block_id_t'($urandom);
    ftq_entry = ftq_valid ? blocks[fetch_index].entry : ftq_block_t'({4{$urandom}});
    ftq_xlate[0] = ftq_valid ? blocks[fetch_index].xlate[0] : ftq_xlate_t'({$urandom, $urandom});
    ftq_xlate[1] = ftq_valid ? blocks[fetch_index].xlate[1] : ftq_xlate_t'({$urandom, $urandom});
    icache_req_ready = $urandom_range(0, 99) < ready_percent;
    xlate_req_ready = $urandom_range(0, 99) < ready_percent;
    dec_ready = $urandom_range(0, 99) < decode_percent;
    // responses due in the coming cycle
    icache_resp_valid = 1'b0;
    icache_resp = '0;
    if (fetch_queue.size() != 0 && fetch_queue[0].due == cycle) begin
      icache_resp_valid = 1'b1;
      icache_resp = fetch_response(fetch_queue[0].addr);
    end
    xlate_resp_valid = 1'b0;
    xlate_resp = '0;
    if (xlate_queue.size() != 0 && xlate_queue[0].due <= cycle && !xlate_queue[0].stale) begin
      int unsigned page;
      xlate_resp_valid = 1'b1;
      page = int'(xlate_queue[0].vpn - region_base[VaddrWidth-1:PageOffsetWidth]);
      if (page < RegionPages) begin
        xlate_resp.result = status_of_page(page);
        xlate_resp.ppn = page_ppn[page];
      end else begin
        xlate_resp.result = XLATE_ACCESS_FAULT;
      end
    end
  end

  // ==========================================================================
  // PHASES
  // ==========================================================================
  task automatic set_phase(int unsigned push, int unsigned taken, int unsigned cut,
                           int unsigned long_blocks, int unsigned ready, int unsigned hit,
                           int unsigned decode, int unsigned slot, int unsigned redirects,
                           bit faults, bit rate);
    push_percent       = push;
    taken_percent      = taken;
    cut_percent        = cut;
    long_percent       = long_blocks;
    ready_percent      = ready;
    hit_percent        = hit;
    decode_percent     = decode;
    slot_percent       = slot;
    redirect_per_mille = redirects;
    rate_mode          = rate;
    // a phase starts with a redirect, so no old translation or expectation survives
    @(negedge clk);
    #1;
    faults_enabled = faults;
    force_redirect = 1'b1;
    force_target   = va_of(boundary_at_or_after($urandom_range(0, 64)));
    @(negedge clk);
  endtask

  task automatic reset_models();
    blocks.delete();
    expected.delete();
    fetch_queue.delete();
    xlate_queue.delete();
    fetch_index    = 0;
    generate_id    = '0;
    generate_pc    = va_of(0);
    shadow         = 1'b0;
    no_cut         = 1'b0;
    halted         = 1'b0;
    last_fetch_due = 0;
    last_progress  = cycle;
  endtask

  // Fall-through blocks of min_parcels to max_parcels, all hits, decode always ready.
  task automatic run_rate_phase(int unsigned min_parcels, int unsigned max_parcels, real min_bytes,
                                real min_blocks);
    longint unsigned start_bytes;
    longint unsigned start_blocks;
    real             byte_rate;
    real             block_rate;
    rate_min_parcels = min_parcels;
    rate_max_parcels = max_parcels;
    set_phase(100, 0, 0, 100, 100, 100, 100, 100, 0, 1'b0, 1'b1);
    repeat (100) @(posedge clk);
    start_bytes  = bytes_total;
    start_blocks = blocks_total;
    repeat (RateCycles) @(posedge clk);
    byte_rate  = real'(bytes_total - start_bytes) / real'(RateCycles);
    block_rate = real'(blocks_total - start_blocks) / real'(RateCycles);
    $display(
        "sequential hit delivery, blocks of %0d to %0d parcels: %0.2f bytes per cycle, %0.3f blocks per cycle over %0d cycles",
        min_parcels, max_parcels, byte_rate, block_rate, RateCycles);
    if (byte_rate < min_bytes) begin
      fail($sformatf("sequential delivery %0.2f bytes per cycle, below %0.2f", byte_rate, min_bytes
           ));
    end
    if (block_rate < min_blocks) begin
      fail($sformatf(
           "sequential delivery %0.3f blocks per cycle, below %0.3f", block_rate, min_blocks));
    end
  endtask

  // A 32-bit instruction whose first half ends a translated page and whose second
  // half lies in the faulting page, reached by sequential blocks from a redirect
  // shortly before it.
  task automatic run_straddle_fault(int unsigned page);
    int unsigned upper_before;
    int unsigned start;
    pc_t         straddle_pc;
    set_phase(80, 0, 0, 20, 85, 75, 80, 50, 0, 1'b1, 1'b0);
    #1;
    start          = page * PageParcels - $urandom_range(1, StraddleLeadChunks * 16);
    force_target   = va_of(boundary_at_or_after(start));
    force_redirect = 1'b1;
    upper_before   = cover_upper_half;
    straddle_pc    = extend(va_of(page * PageParcels - 1));
    for (int wait_cycles = 0; wait_cycles < StraddleCycles; wait_cycles++) begin
      @(posedge clk);
      if (cover_upper_half != upper_before) break;
    end
    if (cover_upper_half == upper_before || upper_half_pc != straddle_pc) begin
      fail($sformatf("no upper-half fault packet on the straddle into page %0d", page));
    end
  endtask

  initial begin
    int unsigned seed;
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    bytes_total = 0;
    blocks_total = 0;
    force_redirect = 1'b0;
    faults_enabled = 1'b0;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    region_base = (seed % 2 == 0) ? 48'h0000_1234_0000 : 48'hffff_ff80_0000;
    build_memory();
    $display("memory starts %h %h %h %h", memory[0], memory[1], memory[2], memory[3]);
    set_phase(0, 0, 0, 0, 100, 100, 100, 100, 0, 1'b0, 1'b0);
    reset_models();
    rst_n = 1'b0;
    redirect_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_rate_phase(MaxBlockParcels, MaxBlockParcels, 30.0, 0.0);
    run_rate_phase(3, 8, 0.0, 0.95);
    run_rate_phase(15, 17, 30.0, 0.95);
    run_rate_phase(22, 32, 30.0, 0.0);
    // mixed traffic without faults
    set_phase(70, 35, 4, 10, 85, 75, 80, 60, 2, 1'b0, 1'b0);
    repeat (8000) @(posedge clk);
    // short blocks with heavy backpressure
    set_phase(90, 50, 6, 0, 60, 50, 40, 40, 3, 1'b0, 1'b0);
    repeat (6000) @(posedge clk);
    // reset in mid-traffic
    @(negedge clk);
    rst_n = 1'b0;
    reset_models();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    set_phase(80, 35, 4, 10, 85, 75, 80, 60, 2, 1'b0, 1'b0);
    repeat (4000) @(posedge clk);
    // faults
    set_phase(80, 30, 3, 20, 85, 75, 80, 50, 1, 1'b1, 1'b0);
    repeat (20000) @(posedge clk);
    run_straddle_fault(PageFaultPage);
    run_straddle_fault(AccessFaultPage);
    run_rate_phase(MaxBlockParcels, MaxBlockParcels, 30.0, 0.0);

    if (cover_straddle_chunk == 0) fail("no straddle across a chunk boundary");
    if (cover_straddle_line == 0) fail("no straddle across a line boundary");
    if (cover_straddle_page == 0) fail("no straddle across a page boundary");
    if (cover_split == 0) fail("no fall-through split");
    if (cover_taken == 0) fail("no predicted-taken packet");
    if (cover_full == 0) fail("no full packet");
    if (cover_page_fault == 0) fail("no page fault packet");
    if (cover_access_fault == 0) fail("no access fault packet");
    if (cover_upper_half == 0) fail("no upper-half fault packet");
    if (cover_resteer_keep == 0) fail("no kept resteer");
    if (cover_resteer_drop == 0) fail("no dropped resteer");
    if (cover_redirect == 0) fail("no redirect");
    if (cover_backpressure == 0) fail("no decode backpressure");
    if (cover_cache_error == 0) fail("no access fault from an instruction-cache error");
    if (cover_remap == 0) fail("no translation change at a redirect");
    $display("coverage: straddle chunk %0d line %0d page %0d, split %0d, taken %0d, full %0d",
             cover_straddle_chunk, cover_straddle_line, cover_straddle_page, cover_split,
             cover_taken, cover_full);
    $display("coverage: page fault %0d, access fault %0d (cache error %0d), upper half %0d",
             cover_page_fault, cover_access_fault, cover_cache_error, cover_upper_half);
    $display("coverage: resteer keep %0d drop %0d, redirect %0d, translation change %0d",
             cover_resteer_keep, cover_resteer_drop, cover_redirect, cover_remap);
    if (errors == 0) begin
      $display("PASS test-fetch seed %0d: %0d cycles, %0d bytes delivered", seed, cycle,
               bytes_total);
    end else begin
      $display("FAIL test-fetch seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL test-fetch: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

endmodule
