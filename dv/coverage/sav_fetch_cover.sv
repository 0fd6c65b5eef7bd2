module sav_fetch_cover
  import sav_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        fetch_dec_valid_o,
    input dec_packet_t fetch_dec_packet_o,
    input logic        dec_fetch_ready_i
);

  localparam int unsigned ChunkParcelBits = 4;  // parcel index within 32 bytes
  localparam int unsigned LineParcelBits = 5;
  localparam int unsigned PageParcelBits = 11;

  logic        taken;
  logic [47:0] parcel_pc;
  logic        straddle_chunk;
  logic        straddle_line;
  logic        straddle_page;

  assign taken = fetch_dec_valid_o && dec_fetch_ready_i;

  // STRADDLES
  // A 32-bit instruction whose first parcel is the last of its chunk, line or page.
  always_comb begin
    straddle_chunk = 1'b0;
    straddle_line  = 1'b0;
    straddle_page  = 1'b0;
    parcel_pc      = '0;
    for (int unsigned parcel = 0; parcel + 1 < ParcelsPerChunk; parcel++) begin
      parcel_pc = 48'(fetch_dec_packet_o.pc) + 48'(2 * parcel);
      if (fetch_dec_packet_o.parcel_valid[parcel] && fetch_dec_packet_o.inst_start[parcel] &&
          fetch_dec_packet_o.inst_32[parcel]) begin
        if (&parcel_pc[ChunkParcelBits:1]) straddle_chunk = 1'b1;
        if (&parcel_pc[LineParcelBits:1]) straddle_line = 1'b1;
        if (&parcel_pc[PageParcelBits:1]) straddle_page = 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // PACKETS
  packet_full :
  cover property (taken && (&fetch_dec_packet_o.parcel_valid));
  packet_split :
  cover property (taken && fetch_dec_packet_o.split_valid);
  packet_split_and_taken :
  cover property (taken && fetch_dec_packet_o.split_valid && fetch_dec_packet_o.pred_taken);
  decode_stall :
  cover property (fetch_dec_valid_o && !dec_fetch_ready_i);
  straddle_across_chunk :
  cover property (taken && straddle_chunk);
  straddle_across_line :
  cover property (taken && straddle_line);
  straddle_across_page :
  cover property (taken && straddle_page);

  // FAULTS
  fault_page :
  cover property (taken && fetch_dec_packet_o.page_fault);
  fault_access :
  cover property (taken && fetch_dec_packet_o.access_fault);
  fault_upper_half :
  cover property (taken && fetch_dec_packet_o.upper_half);

endmodule
