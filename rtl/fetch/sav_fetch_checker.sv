// Protocol and packet-format assertions for fetch.
module sav_fetch_checker
  import sav_pkg::*;
#(
    parameter int unsigned SlotCount  = 8,
    parameter int unsigned BlockSlots = 8
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                be_fetch_redirect_valid_i,
    input logic                                ftq_fetch_valid_i,
    input ftq_block_t                          ftq_fetch_entry_i,
    input logic                                fetch_bpu_resteer_valid_o,
    input logic                                fetch_xlate_req_valid_o,
    input xlate_req_t                          fetch_xlate_req_o,
    input logic                                xlate_fetch_req_ready_i,
    input logic                                xlate_pending_q,
    input logic                                fetch_icache_req_valid_o,
    input logic                                icache_fetch_resp_valid_i,
    input logic                                fetch_icache_kill_o,
    input logic                                fetch_dec_valid_o,
    input dec_packet_t                         fetch_dec_packet_o,
    input logic                                dec_fetch_ready_i,
    input logic        [  $clog2(SlotCount):0] slot_count_q,
    input logic        [        SlotCount-1:0] slot_filled_q,
    input logic        [$clog2(SlotCount)-1:0] response_pointer_q,
    input logic                                block_push,
    input logic        [ $clog2(BlockSlots):0] block_count_q
);

  localparam int unsigned Parcels = ParcelsPerChunk;

  typedef logic [Parcels-1:0] parcel_mask_t;

  dec_packet_t  packet;
  parcel_mask_t valid;
  parcel_mask_t start;
  parcel_mask_t wide;
  parcel_mask_t classified;
  logic         fault;

  assign packet = fetch_dec_packet_o;
  assign valid  = packet.parcel_valid;
  assign start  = packet.inst_start;
  assign wide   = packet.inst_32;
  assign fault  = packet.page_fault || packet.access_fault;

  for (genvar i = 0; i < Parcels; i++) begin : g_classified
    assign classified[i] = packet.branch_class[i] != BR_NONE;
  end

  // DECODE HANDSHAKE
  a_decode_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o && !dec_fetch_ready_i && !be_fetch_redirect_valid_i
      |=> fetch_dec_valid_o && $stable(
      fetch_dec_packet_o
  ));

  // PACKET FORMAT
  a_valid_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o |-> ((valid >> 1) & ~valid) == '0);

  a_fault_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o && fault |-> valid == '0 && !packet.pred_taken && !packet.split_valid);

  a_fault_single_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o |-> !(packet.page_fault && packet.access_fault));

  a_upper_half_is_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o && packet.upper_half |-> fault);

  a_packet_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o && !fault |-> valid[0] && start[0]);

  a_start_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o |-> (start & ~valid) == '0);

  a_wide_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o |-> (wide & ~start) == '0);

  a_upper_halves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o |-> (valid & ~start) == (wide << 1) && !wide[Parcels-1]);

  a_class_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o |-> (classified & ~start) == '0);

  a_invalid_parcels_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o |-> (classified & ~valid) == '0);

  a_split_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o && packet.split_valid
      |-> packet.split_index != '0 && start[packet.split_index]);

  a_pc_sign_extended :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_dec_valid_o |-> packet.pc[PcWidth-1:VaddrWidth] == {(PcWidth - VaddrWidth){
      packet.pc[VaddrWidth-1]}});

  // REQUESTS AND CREDITS
  a_request_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_icache_req_valid_o |-> slot_count_q < ($clog2(
      SlotCount
  ) + 1)'(SlotCount));

  a_block_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_push |-> block_count_q < ($clog2(
      BlockSlots
  ) + 1)'(BlockSlots));

  a_response_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      icache_fetch_resp_valid_i && !fetch_icache_kill_o |-> !slot_filled_q[response_pointer_q]);

  a_translation_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_xlate_req_valid_o && !xlate_fetch_req_ready_i && !fetch_icache_kill_o
      |=> fetch_xlate_req_valid_o && $stable(
      fetch_xlate_req_o
  ));

  a_one_translation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_xlate_req_valid_o |-> !xlate_pending_q);

  a_block_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ftq_fetch_valid_i |-> ftq_fetch_entry_i.length != '0);

  // BLOCK SEQUENCE
  // The aligner runs a fall-through block straight into its successor, so
  // the successor must start where its predecessor ends.
  logic   follow_q;
  vaddr_t follow_start_q;
  logic   fault_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q       <= 1'b0;
      follow_start_q <= '0;
      fault_sent_q   <= 1'b0;
    end else begin
      if (be_fetch_redirect_valid_i || fetch_bpu_resteer_valid_o) begin
        follow_q <= 1'b0;
      end else if (block_push) begin
        follow_q       <= !ftq_fetch_entry_i.taken;
        follow_start_q <= ftq_fetch_entry_i.start + vaddr_t'({ftq_fetch_entry_i.length, 1'b0});
      end
      if (be_fetch_redirect_valid_i) begin
        fault_sent_q <= 1'b0;
      end else if (fetch_dec_valid_o && dec_fetch_ready_i && fault) begin
        fault_sent_q <= 1'b1;
      end
    end
  end

  a_fall_through_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_push && follow_q && !be_fetch_redirect_valid_i && !fetch_bpu_resteer_valid_o
      |-> ftq_fetch_entry_i.start == follow_start_q);

  a_silent_after_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_sent_q |-> !fetch_dec_valid_o && !fetch_bpu_resteer_valid_o);

  // FLUSH
  a_kill_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_icache_kill_o == (be_fetch_redirect_valid_i || fetch_bpu_resteer_valid_o));

endmodule
