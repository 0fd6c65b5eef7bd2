// Chunk requests, fetch translation, alignment and decode packets.
module sav_fetch
  import sav_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     be_fetch_redirect_valid_i,
    input  redirect_t                be_fetch_redirect_i,
    // fetch target queue
    input  logic                     ftq_fetch_valid_i,
    input  block_id_t                ftq_fetch_id_i,
    input  ftq_block_t               ftq_fetch_entry_i,
    input  ftq_xlate_t         [1:0] ftq_fetch_xlate_i,
    output logic                     fetch_ftq_advance_o,
    output fetch_progress_t          fetch_pfe_progress_o,
    // resteer to the FTQ and BPU
    output logic                     fetch_bpu_resteer_valid_o,
    output resteer_t                 fetch_bpu_resteer_o,
    // translation
    output logic                     fetch_xlate_req_valid_o,
    output xlate_req_t               fetch_xlate_req_o,
    input  logic                     xlate_fetch_req_ready_i,
    input  logic                     xlate_fetch_resp_valid_i,
    input  xlate_resp_t              xlate_fetch_resp_i,
    // instruction cache
    output logic                     fetch_icache_req_valid_o,
    output icache_fetch_req_t        fetch_icache_req_o,
    input  logic                     icache_fetch_req_ready_i,
    input  logic                     icache_fetch_resp_valid_i,
    input  icache_fetch_resp_t       icache_fetch_resp_i,
    output logic                     fetch_icache_kill_o,
    // decode
    output logic                     fetch_dec_valid_o,
    output dec_packet_t              fetch_dec_packet_o,
    input  logic                     dec_fetch_ready_i,
    output sav_events_t              fetch_csr_events_o
);

  // Eight chunk slots cover the four-cycle hit latency, the two-chunk
  // aligner window and the pop-to-credit delay, so hits stream at one
  // chunk per cycle.
  localparam int unsigned SlotCount = 8;
  localparam int unsigned SlotWidth = $clog2(SlotCount);
  // A block holds its slot for six cycles from its push to the count update
  // after its last pop, so eight slots let fall-through blocks enter at one
  // per cycle. The count must stay a power of two for the pointer wrap.
  localparam int unsigned BlockSlots = 8;
  localparam int unsigned BlockSlotWidth = $clog2(BlockSlots);
  localparam int unsigned ChunkIndexWidth = BlockLengthWidth - ParcelIndexWidth + 1;
  localparam int unsigned PageChunkWidth = PageOffsetWidth - ChunkOffsetWidth;
  localparam int unsigned CountWidth = ParcelIndexWidth + 1;

  typedef logic [SlotWidth-1:0] slot_pointer_t;
  typedef logic [BlockSlotWidth-1:0] block_pointer_t;
  typedef logic [ChunkIndexWidth-1:0] chunk_index_t;
  typedef logic [ChunkVaWidth-1:0] chunk_va_t;

  // Block as the aligner sees it.
  typedef struct packed {
    block_id_t     id;
    vaddr_t        start;
    block_length_t length;
    logic          taken;
    vaddr_t        next_pc;
  } fetch_block_t;

  // One chunk slot of the response buffer.
  typedef struct packed {
    logic page_fault;
    logic access_fault;
  } slot_status_t;

  // Only the redirect valid is read.
  /* verilator lint_off UNUSEDSIGNAL */
  redirect_t redirect_unused;
  assign redirect_unused = be_fetch_redirect_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // FLUSH
  logic redirect;
  logic resteer;
  logic cut_found;
  logic flush;

  assign redirect = be_fetch_redirect_valid_i;
  assign flush    = redirect || resteer;

  // REQUEST SIDE

  // request state
  logic                                 started_q;  // current FTQ block has issued a chunk
  chunk_index_t                         chunk_index_q;
  chunk_va_t                            chunk_va_q;
  logic                                 share_q;  // previous block falls through mid-chunk
  logic                                 stop_q;  // translation fault slot issued
  logic                                 align_halt_q;

  // page register
  logic                                 page_valid_q;
  vpn_t                                 page_vpn_q;
  ppn_t                                 page_ppn_q;
  xlate_result_e                        page_result_q;
  logic                                 xlate_pending_q;
  logic                                 xlate_hold_q;
  vpn_t                                 xlate_vpn_q;

  // buffer occupancy
  logic          [         SlotWidth:0] slot_count_q;
  logic          [    BlockSlotWidth:0] block_count_q;

  // BLOCK GEOMETRY
  ftq_block_t                           entry;
  chunk_va_t                            start_chunk;
  logic          [  BlockLengthWidth:0] last_parcel;
  chunk_index_t                         chunk_last;
  logic                                 skip_first;
  logic                                 block_ends_mid_chunk;
  logic          [ParcelIndexWidth-1:0] end_parcel_offset;

  assign entry = ftq_fetch_entry_i;
  assign start_chunk = entry.start[VaddrWidth-1:ChunkOffsetWidth];
  assign last_parcel          = (BlockLengthWidth + 1)'(entry.start[ChunkOffsetWidth-1:1]) +
                                (BlockLengthWidth + 1)'(entry.length) - 1'b1;
  assign chunk_last = chunk_index_t'(last_parcel >> ParcelIndexWidth);
  assign skip_first = share_q;
  assign end_parcel_offset = entry.start[ChunkOffsetWidth-1:1] + ParcelIndexWidth'(entry.length);
  assign block_ends_mid_chunk = !entry.taken && (end_parcel_offset != '0);

  // CURRENT CHUNK
  chunk_index_t chunk_index;
  chunk_va_t    chunk_va;
  logic         zero_chunk;
  logic         last_chunk;

  assign chunk_index = started_q ? chunk_index_q : chunk_index_t'(skip_first);
  // A shared first chunk was the last one requested, so the chunk after it
  // is already in chunk_va_q and no adder sits behind the FTQ read.
  assign chunk_va    = (started_q || skip_first) ? chunk_va_q : start_chunk;
  assign zero_chunk  = !started_q && skip_first && (chunk_last == '0);
  assign last_chunk  = chunk_index == chunk_last;

  // TRANSLATION SELECT
  vpn_t       chunk_page;
  logic       next_page;
  ftq_xlate_t slot_xlate;
  logic       slot_ok;
  logic       page_hit;
  logic       page_ok;
  logic       page_fault;
  ppn_t       ppn;

  assign chunk_page = chunk_va[ChunkVaWidth-1:PageChunkWidth];
  assign next_page  = chunk_page != entry.start[VaddrWidth-1:PageOffsetWidth];
  assign slot_xlate = ftq_fetch_xlate_i[next_page];
  assign slot_ok    = slot_xlate.valid && (slot_xlate.result == XLATE_OK);
  assign page_hit   = page_valid_q && (page_vpn_q == chunk_page);
  assign page_ok    = page_hit && (page_result_q == XLATE_OK);
  assign page_fault = page_hit && (page_result_q != XLATE_OK) && !slot_ok;
  assign ppn        = slot_ok ? slot_xlate.ppn : page_ppn_q;

  // REQUEST DECISION
  logic active;
  logic slot_room;
  logic block_room;
  logic request_fire;
  logic fault_fire;
  logic zero_fire;
  logic block_push;
  logic xlate_needed;

  assign active = ftq_fetch_valid_i && !stop_q && !align_halt_q;
  assign slot_room = slot_count_q < (SlotWidth + 1)'(SlotCount);
  assign block_room = started_q || (block_count_q < (BlockSlotWidth + 1)'(BlockSlots));

  assign fetch_icache_req_valid_o = active && !zero_chunk && (slot_ok || page_ok) && slot_room &&
                                    block_room;
  assign fetch_icache_req_o.addr = {ppn, chunk_va[PageChunkWidth-1:0]};
  assign request_fire = fetch_icache_req_valid_o && icache_fetch_req_ready_i;
  assign fault_fire = active && !zero_chunk && page_fault && slot_room && block_room;
  assign zero_fire = active && zero_chunk && block_room;
  assign block_push = !started_q && (request_fire || fault_fire || zero_fire);
  assign fetch_ftq_advance_o = (request_fire && last_chunk) || zero_fire;

  assign xlate_needed = active && !zero_chunk && !slot_ok && !page_hit;
  // A raised translation request is held until accepted, even if an FTQ
  // slot makes it unnecessary, and is dropped only by a flush.
  assign fetch_xlate_req_valid_o = xlate_hold_q || (xlate_needed && !xlate_pending_q);
  assign fetch_xlate_req_o = '{vpn: xlate_hold_q ? xlate_vpn_q : chunk_page, prefetch: 1'b0};

  // REQUEST STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      chunk_index_q <= '0;
      chunk_va_q    <= '0;
      share_q       <= 1'b0;
      stop_q        <= 1'b0;
    end else if (flush) begin
      started_q <= 1'b0;
      share_q   <= 1'b0;
      stop_q    <= 1'b0;
    end else begin
      if (request_fire) begin
        started_q     <= !last_chunk;
        chunk_index_q <= chunk_index + 1'b1;
        chunk_va_q    <= chunk_va + 1'b1;
      end
      if (fetch_ftq_advance_o) begin
        share_q <= block_ends_mid_chunk;
      end
      if (fault_fire) begin
        stop_q <= 1'b1;
      end
    end
  end

  assign fetch_pfe_progress_o = '{started: started_q, shared: share_q, next_chunk: chunk_va_q};

  // PAGE REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_q    <= 1'b0;
      xlate_pending_q <= 1'b0;
      xlate_hold_q    <= 1'b0;
    end else if (flush) begin
      page_valid_q    <= 1'b0;
      xlate_pending_q <= 1'b0;
      xlate_hold_q    <= 1'b0;
    end else begin
      xlate_hold_q <= fetch_xlate_req_valid_o && !xlate_fetch_req_ready_i;
      if (fetch_xlate_req_valid_o && xlate_fetch_req_ready_i) begin
        xlate_pending_q <= 1'b1;
      end else if (xlate_fetch_resp_valid_i) begin
        xlate_pending_q <= 1'b0;
      end
      if (xlate_fetch_resp_valid_i) begin
        page_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_xlate_req_valid_o && !xlate_hold_q) begin
      xlate_vpn_q <= chunk_page;
    end
    if (xlate_fetch_resp_valid_i) begin
      page_vpn_q    <= xlate_vpn_q;
      page_ppn_q    <= xlate_fetch_resp_i.ppn;
      page_result_q <= xlate_fetch_resp_i.result;
    end
  end

  // CHUNK SLOTS
  chunk_data_t   [SlotCount-1:0] slot_data_q;
  slot_status_t  [SlotCount-1:0] slot_status_q;
  logic          [SlotCount-1:0] slot_filled_q;
  slot_pointer_t                 alloc_pointer_q;
  slot_pointer_t                 response_pointer_q;
  slot_pointer_t                 head_pointer_q;
  slot_pointer_t                 next_pointer;
  logic                          slot_alloc;
  logic                          response;
  logic          [          1:0] chunk_pops;

  assign slot_alloc   = request_fire || fault_fire;
  // The cache's response leaves a register, so one can arrive in the cycle of
  // a kill. It belongs to a chunk that the flush drops, and is dropped too.
  assign response     = icache_fetch_resp_valid_i && !flush;
  assign next_pointer = head_pointer_q + 1'b1;

  // Pop counts arrive late from the aligner, so every outcome is formed
  // ahead and the pop count only selects.
  logic          [SlotWidth:0] slot_count_base;
  logic          [SlotWidth:0] slot_count_next;
  slot_pointer_t               head_pointer_next;

  assign slot_count_base = slot_count_q + (SlotWidth + 1)'(slot_alloc);

  always_comb begin
    unique case (chunk_pops)
      2'd0: begin
        slot_count_next   = slot_count_base;
        head_pointer_next = head_pointer_q;
      end
      2'd1: begin
        slot_count_next   = slot_count_base - 1'b1;
        head_pointer_next = head_pointer_q + 1'b1;
      end
      default: begin
        slot_count_next   = slot_count_base - (SlotWidth + 1)'(2);
        head_pointer_next = head_pointer_q + SlotWidth'(2);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_filled_q      <= '0;
      slot_status_q      <= '0;
      alloc_pointer_q    <= '0;
      response_pointer_q <= '0;
      head_pointer_q     <= '0;
      slot_count_q       <= '0;
    end else if (flush) begin
      slot_filled_q      <= '0;
      alloc_pointer_q    <= '0;
      response_pointer_q <= '0;
      head_pointer_q     <= '0;
      slot_count_q       <= '0;
    end else begin
      if (chunk_pops != 2'd0) begin
        slot_filled_q[head_pointer_q] <= 1'b0;
      end
      if (chunk_pops == 2'd2) begin
        slot_filled_q[next_pointer] <= 1'b0;
      end
      if (fault_fire) begin
        slot_filled_q[alloc_pointer_q] <= 1'b1;
        slot_status_q[alloc_pointer_q] <= '{
            page_fault: page_result_q == XLATE_PAGE_FAULT,
            access_fault: page_result_q != XLATE_PAGE_FAULT
        };
      end
      if (response) begin
        slot_filled_q[response_pointer_q] <= 1'b1;
        slot_status_q[response_pointer_q] <= '{
            page_fault: 1'b0,
            access_fault: icache_fetch_resp_i.error
        };
        response_pointer_q <= response_pointer_q + 1'b1;
      end
      if (slot_alloc) begin
        alloc_pointer_q <= alloc_pointer_q + 1'b1;
      end
      head_pointer_q <= head_pointer_next;
      slot_count_q   <= slot_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (response) begin
      slot_data_q[response_pointer_q] <= icache_fetch_resp_i.data;
    end
  end

  // BLOCK QUEUE
  // Entries stay in place and only the pointers move, so the late pop count
  // drives two pointers and the aligner position reload instead of every
  // entry.
  fetch_block_t   [  BlockSlots-1:0] block_q;
  fetch_block_t                      pushed_block;
  block_pointer_t                    block_head_q;
  block_pointer_t                    block_tail_q;
  logic           [             1:0] block_pops;
  logic           [BlockSlotWidth:0] block_kept;
  fetch_block_t                      current_block;
  // The successor's ID is implied by the current block.
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_block_t                      successor_block;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pushed_block = '{
          id: ftq_fetch_id_i,
          start: entry.start,
          length: entry.length,
          taken: entry.taken,
          next_pc: entry.next_pc
      };
  assign block_kept = block_count_q - (BlockSlotWidth + 1)'(block_pops);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_count_q <= '0;
      block_head_q  <= '0;
      block_tail_q  <= '0;
    end else if (flush) begin
      block_count_q <= '0;
      block_head_q  <= '0;
      block_tail_q  <= '0;
    end else begin
      if (block_push || block_pops != 2'd0) begin
        block_count_q <= block_kept + (BlockSlotWidth + 1)'(block_push);
      end
      if (block_push) begin
        block_tail_q <= block_tail_q + 1'b1;
      end
      if (block_pops != 2'd0) begin
        block_head_q <= block_head_q + block_pointer_t'(block_pops);
      end
    end
  end

  // The slots are reset because the aligner's join compare reads the successor slot
  // before it is written, and a netlist started from X must not carry that X into the
  // block-done decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else if (block_push) begin
      block_q[block_tail_q] <= pushed_block;
    end
  end

  assign current_block   = block_q[block_head_q];
  assign successor_block = block_q[block_head_q+1'b1];

  // HEAD RELOAD
  // The position registers take the start and length of the block that
  // becomes the head. Both candidates are read ahead of the pop count.
  vaddr_t        third_start;
  block_length_t third_length;
  vaddr_t        head_start_next;
  block_length_t head_length_next;

  assign third_start  = block_q[block_head_q+2'd2].start;
  assign third_length = block_q[block_head_q+2'd2].length;

  always_comb begin
    if (block_push && block_kept == '0) begin
      head_start_next  = pushed_block.start;
      head_length_next = pushed_block.length;
    end else if (block_pops == 2'd2) begin
      head_start_next  = third_start;
      head_length_next = third_length;
    end else if (block_pops == 2'd1) begin
      head_start_next  = successor_block.start;
      head_length_next = successor_block.length;
    end else begin
      head_start_next  = current_block.start;
      head_length_next = current_block.length;
    end
  end

  // ALIGNER
  vaddr_t                         align_pc_q;
  block_length_t                  align_remaining_q;
  vaddr_t                         align_pc;
  block_length_t                  align_remaining;
  logic                           head_ready;
  logic                           align_act;

  dec_packet_t                    packet;
  logic                           packet_valid;
  logic                           packet_fault;
  logic                           block_cut;
  logic          [CountWidth-1:0] consumed;
  logic                           block_done;
  logic                           successor_done;
  logic          [           1:0] aligner_chunk_pops;
  logic                           out_valid_q;
  dec_packet_t                    out_packet_q;
  logic          [CountWidth-1:0] out_parcels_q;
  logic                           out_free;
  logic                           packet_fire;
  logic                           pops_fire;

  // The position registers always describe the head block, so the aligner
  // starts from flops.
  assign align_pc        = align_pc_q;
  assign align_remaining = align_remaining_q;
  assign head_ready      = slot_filled_q[head_pointer_q] && (block_count_q != '0);
  assign align_act       = head_ready && !align_halt_q && !redirect;

  sav_fetch_aligner u_aligner (
      .pc_i               (align_pc),
      .remaining_i        (align_remaining),
      .block_id_i         (current_block.id),
      .block_taken_i      (current_block.taken),
      .block_next_pc_i    (current_block.next_pc),
      .successor_valid_i  (block_count_q > (BlockSlotWidth + 1)'(1)),
      .successor_length_i (successor_block.length),
      .successor_taken_i  (successor_block.taken),
      .successor_next_pc_i(successor_block.next_pc),
      .head_data_i        (slot_data_q[head_pointer_q]),
      .head_page_fault_i  (slot_status_q[head_pointer_q].page_fault),
      .head_access_fault_i(slot_status_q[head_pointer_q].access_fault),
      .next_filled_i      (slot_filled_q[next_pointer]),
      .next_data_i        (slot_data_q[next_pointer]),
      .next_page_fault_i  (slot_status_q[next_pointer].page_fault),
      .next_access_fault_i(slot_status_q[next_pointer].access_fault),
      .packet_o           (packet),
      .packet_valid_o     (packet_valid),
      .fault_o            (packet_fault),
      .cut_o              (block_cut),
      .consumed_o         (consumed),
      .block_done_o       (block_done),
      .successor_done_o   (successor_done),
      .chunk_pops_o       (aligner_chunk_pops)
  );

  assign out_free = !out_valid_q || dec_fetch_ready_i;
  assign packet_fire = align_act && packet_valid && !block_cut && out_free;
  assign cut_found = align_act && block_cut;

  assign pops_fire = packet_fire && !packet_fault;
  assign chunk_pops = pops_fire ? aligner_chunk_pops : 2'd0;
  assign block_pops = pops_fire ? (2'(block_done) + 2'(successor_done)) : 2'd0;

  // RESTEER
  // The resteer leaves from a register, one cycle after the cut is found,
  // to keep the aligner off the FTQ, BPU and PFE flush paths. The aligner
  // holds at the cut meanwhile, and a redirect in either cycle wins. The
  // port is the register itself, so that it crosses at the flop time: in
  // the cycle of a redirect every receiver drops it, as fetch does here.
  logic     resteer_q;
  resteer_t resteer_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resteer_q <= 1'b0;
    end else begin
      resteer_q <= cut_found && !flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_found) begin
      resteer_data_q <= '{
          block_id: current_block.id,
          pc: align_pc,
          keep: align_remaining != current_block.length
      };
    end
  end

  assign resteer = resteer_q && !redirect;
  assign fetch_bpu_resteer_valid_o = resteer_q;
  assign fetch_bpu_resteer_o = resteer_data_q;

  // ALIGNER POSITION
  // The next PC is carry-selected, so only a five-bit add follows the late
  // packet size.
  logic          [ParcelIndexWidth:0] parcel_sum;
  chunk_va_t                          align_chunk_next;
  vaddr_t                             align_pc_next;
  block_length_t                      successor_remaining;

  assign parcel_sum = {1'b0, align_pc[ChunkOffsetWidth-1:1]} + consumed;
  assign align_chunk_next = align_pc[VaddrWidth-1:ChunkOffsetWidth] + 1'b1;
  assign align_pc_next = {
    parcel_sum[ParcelIndexWidth] ? align_chunk_next : align_pc[VaddrWidth-1:ChunkOffsetWidth],
    parcel_sum[ParcelIndexWidth-1:0],
    1'b0
  };
  assign successor_remaining = successor_block.length -
                               (block_length_t'(consumed) - align_remaining);

  logic head_reload;

  assign head_reload = (block_count_q == '0) ||
                       (pops_fire && (successor_done || (block_done && !packet.split_valid)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_pc_q        <= '0;
      align_remaining_q <= '0;
    end else if (head_reload) begin
      align_pc_q        <= head_start_next;
      align_remaining_q <= head_length_next;
    end else if (pops_fire) begin
      align_pc_q <= align_pc_next;
      align_remaining_q <= packet.split_valid ? successor_remaining :
                                                align_remaining - block_length_t'(consumed);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_halt_q <= 1'b0;
    end else if (flush) begin
      align_halt_q <= 1'b0;
    end else if (packet_fire && packet_fault) begin
      align_halt_q <= 1'b1;
    end
  end

  // DECODE OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (redirect) begin
      out_valid_q <= 1'b0;
    end else if (packet_fire) begin
      out_valid_q <= 1'b1;
    end else if (dec_fetch_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (packet_fire) begin
      out_packet_q  <= packet;
      out_parcels_q <= packet_fault ? '0 : consumed;
    end
  end

  assign fetch_dec_valid_o   = out_valid_q;
  assign fetch_dec_packet_o  = out_packet_q;
  assign fetch_icache_kill_o = flush;

  // EVENTS
  always_comb begin
    fetch_csr_events_o = '0;
    if (out_valid_q && dec_fetch_ready_i) begin
      fetch_csr_events_o.bytes_delivered = {out_parcels_q, 1'b0};
    end
  end

endmodule
