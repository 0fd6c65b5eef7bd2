// Parallel-prefix instruction boundary scan over the parcels of one chunk.
module sav_predec_scan
  import sav_pkg::*;
(
    input  logic [ParcelsPerChunk-1:0] scan_active_i,  // parcel at or after the parse start
    input  logic [ParcelsPerChunk-1:0] scan_long_i,    // low bits 2'b11, a 32-bit opcode
    input  logic                       scan_entry_i,   // first parcel is an upper half
    output logic [ParcelsPerChunk-1:0] scan_start_o,
    output logic                       scan_exit_o     // next chunk begins with an upper half
);

  localparam int unsigned Levels = $clog2(ParcelsPerChunk);

  // Each parcel maps the state at its entry (0 boundary, 1 upper half) to the state at its
  // exit. A map is a pair {exit for entry 1, exit for entry 0}, and maps compose like a carry
  // lookahead, so the scan is a Kogge-Stone tree of log2(16) levels instead of a ripple.
  typedef logic [1:0] state_map_t;

  state_map_t [ParcelsPerChunk-1:0] level_map  [Levels+1];
  logic       [ParcelsPerChunk-1:0] upper_half;

  // PARCEL MAPS
  // An inactive parcel forces the state to a boundary, so parsing starts clean at the first
  // active parcel whatever came before it.
  for (genvar parcel = 0; parcel < ParcelsPerChunk; parcel++) begin : gen_parcel_map
    assign level_map[0][parcel] = {1'b0, scan_active_i[parcel] && scan_long_i[parcel]};
  end

  // PREFIX TREE
  for (genvar level = 0; level < Levels; level++) begin : gen_level
    localparam int unsigned Span = 1 << level;
    for (genvar parcel = 0; parcel < ParcelsPerChunk; parcel++) begin : gen_node
      if (parcel >= Span) begin : gen_compose
        state_map_t later_map;
        state_map_t earlier_map;
        assign later_map = level_map[level][parcel];
        assign earlier_map = level_map[level][parcel-Span];
        assign level_map[level+1][parcel] = {later_map[earlier_map[1]], later_map[earlier_map[0]]};
      end else begin : gen_pass
        assign level_map[level+1][parcel] = level_map[level][parcel];
      end
    end
  end

  // BOUNDARIES
  assign upper_half[0] = scan_entry_i;
  for (genvar parcel = 1; parcel < ParcelsPerChunk; parcel++) begin : gen_state
    assign upper_half[parcel] = level_map[Levels][parcel-1][scan_entry_i];
  end

  assign scan_start_o = scan_active_i & ~upper_half;
  assign scan_exit_o  = level_map[Levels][ParcelsPerChunk-1][scan_entry_i];

endmodule
