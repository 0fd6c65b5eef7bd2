// Line moves out of a complete MSHR or a promoted PB line into the array or the PB.
module sav_icache_move
  import sav_pkg::*;
#(
    parameter  int unsigned MshrCount  = DefaultMshrCount,
    parameter  int unsigned PbLines    = DefaultPbLines,
    localparam int unsigned IndexWidth = (MshrCount > 1) ? $clog2(MshrCount) : 1,
    localparam int unsigned SlotWidth  = (PbLines > 1) ? $clog2(PbLines) : 1
) (
    // move picked by the fill path
    input  logic                         fill_move_valid_i,
    input  logic                         fill_move_pb_i,
    input  logic        [IndexWidth-1:0] fill_move_index_i,
    input  logic        [ SlotWidth-1:0] fill_move_slot_i,
    // source lines
    input  line_addr_t  [ MshrCount-1:0] mshr_line_i,
    input  logic        [ MshrCount-1:0] mshr_demand_i,
    input  logic        [ MshrCount-1:0] mshr_array_i,
    input  logic        [ MshrCount-1:0] mshr_prefetch_i,
    input  logic        [ MshrCount-1:0] mshr_fresh_i,
    input  block_id_t   [ MshrCount-1:0] mshr_block_i,
    input  logic        [ MshrCount-1:0] mshr_poison_i,
    input  logic        [ MshrCount-1:0] mshr_error_i,
    input  chunk_data_t [           1:0] mshr_fill_read_data_i,
    input  line_addr_t  [   PbLines-1:0] pb_line_i,
    input  chunk_data_t [           1:0] pb_fill_read_data_i,
    input  logic                         pb_no_room_i,
    // destination
    output logic                         move_array_o,
    output line_addr_t                   move_line_o,
    output chunk_data_t [           1:0] move_data_o,
    output logic                         install_write_o,
    output logic                         install_prefetched_o,
    output logic                         fill_pb_insert_o,
    output logic                         fill_pb_insert_prefetch_o,
    output logic                         fill_pb_insert_unread_o,
    output block_id_t                    fill_pb_insert_block_o,
    output logic                         fill_pb_remove_o,
    output logic                         fill_mshr_free_valid_o
);

  // DESTINATION
  // A complete MSHR goes to the array if a demand or a walk joined, to the PB if
  // only prefetch did, and nowhere if poisoned or errored. A walk reads the
  // lines of the block that it pushes, which fetch reads next, so its lines
  // never wait unmarked in the PB. A line for the PB goes to the array instead
  // while every PB slot holds an unread prefetch or a line waiting for
  // promotion, so neither is evicted. A promotion takes a PB line to the array.
  logic mshr_usable_line;
  logic move_pb;

  assign mshr_usable_line = !mshr_poison_i[fill_move_index_i] && !mshr_error_i[fill_move_index_i];

  always_comb begin
    if (fill_move_pb_i) begin
      move_array_o = 1'b1;
      move_pb      = 1'b0;
      move_line_o  = pb_line_i[fill_move_slot_i];
      move_data_o  = pb_fill_read_data_i;
    end else begin
      move_array_o = mshr_usable_line && (mshr_array_i[fill_move_index_i] || pb_no_room_i);
      move_pb      = mshr_usable_line && !mshr_array_i[fill_move_index_i] && !pb_no_room_i;
      move_line_o  = mshr_line_i[fill_move_index_i];
      move_data_o  = mshr_fill_read_data_i;
    end
  end

  // WRITE ENABLES
  assign install_write_o = fill_move_valid_i && move_array_o;
  assign fill_pb_insert_o = fill_move_valid_i && move_pb;
  assign fill_pb_insert_prefetch_o = mshr_prefetch_i[fill_move_index_i];
  assign fill_pb_remove_o = fill_move_valid_i && fill_move_pb_i;
  assign fill_mshr_free_valid_o = fill_move_valid_i && !fill_move_pb_i;

  // PATH AND PREFETCHED MARKS
  // A prefetch of the present path enters the PB unread. One installed for lack of PB room
  // is counted on its first fetch hit.
  assign fill_pb_insert_unread_o = mshr_prefetch_i[fill_move_index_i] &&
      mshr_fresh_i[fill_move_index_i];
  assign fill_pb_insert_block_o = mshr_block_i[fill_move_index_i];
  assign install_prefetched_o = !fill_move_pb_i && mshr_prefetch_i[fill_move_index_i] &&
      !mshr_demand_i[fill_move_index_i];

endmodule
