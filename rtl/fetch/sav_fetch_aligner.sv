// Packet former over a two-chunk window starting at the fetch PC.
module sav_fetch_aligner
  import sav_pkg::*;
(
    // position
    input vaddr_t pc_i,
    input block_length_t remaining_i,  // parcels of the current block from pc_i
    // current block and its successor
    input block_id_t block_id_i,
    input logic block_taken_i,
    input vaddr_t block_next_pc_i,
    input logic successor_valid_i,
    input block_length_t successor_length_i,
    input logic successor_taken_i,
    input vaddr_t successor_next_pc_i,
    // chunk holding pc_i and the chunk after it
    input chunk_data_t head_data_i,
    input logic head_page_fault_i,
    input logic head_access_fault_i,
    input logic next_filled_i,
    input chunk_data_t next_data_i,
    input logic next_page_fault_i,
    input logic next_access_fault_i,
    // result
    output dec_packet_t packet_o,
    output logic packet_valid_o,
    output logic fault_o,
    output logic cut_o,  // block ends inside the instruction at pc_i
    output logic [ParcelIndexWidth:0] consumed_o,
    output logic block_done_o,
    output logic successor_done_o,
    output logic [1:0] chunk_pops_o
);

  localparam int unsigned WindowParcels = ParcelsPerChunk;
  localparam int unsigned CountWidth = ParcelIndexWidth + 1;
  localparam int unsigned StopWidth = BlockLengthWidth + 1;
  localparam int unsigned ScanLevels = ParcelIndexWidth;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [StopWidth-1:0] stop_t;

  // WINDOW
  logic [ParcelIndexWidth-1:0] offset;
  logic [2*WindowParcels-1:0][ParcelWidth-1:0] pair;
  parcel_t [WindowParcels-1:0] window;
  logic [WindowParcels-1:0] is_32;

  assign offset = pc_i[ParcelIndexWidth:1];
  assign pair   = {next_data_i, head_data_i};

  for (genvar i = 0; i < WindowParcels; i++) begin : g_window
    assign window[i] = pair[CountWidth'(offset)+CountWidth'(i)];
    assign is_32[i]  = window[i][1:0] == 2'b11;
  end

  // BOUNDARY SCAN
  // Each parcel maps "I start an instruction" to "the next parcel starts
  // one". Composing those maps in a Kogge-Stone tree gives every start bit in
  // four levels instead of a sixteen-deep chain.
  // The last level's map from zero is never evaluated, since the first
  // parcel always starts an instruction.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ScanLevels:0][WindowParcels-1:0] map_from_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ScanLevels:0][WindowParcels-1:0] map_from_one;
  logic [WindowParcels-1:0] inst_start;

  assign map_from_zero[0] = '1;
  assign map_from_one[0]  = ~is_32;

  for (genvar level = 0; level < ScanLevels; level++) begin : g_scan_level
    localparam int unsigned Span = 1 << level;
    for (genvar i = 0; i < WindowParcels; i++) begin : g_scan_parcel
      if (i >= Span) begin : g_compose
        assign map_from_zero[level+1][i] = map_from_zero[level][i-Span] ?
            map_from_one[level][i] : map_from_zero[level][i];
        assign map_from_one[level+1][i] = map_from_one[level][i-Span] ?
            map_from_one[level][i] : map_from_zero[level][i];
      end else begin : g_pass
        assign map_from_zero[level+1][i] = map_from_zero[level][i];
        assign map_from_one[level+1][i]  = map_from_one[level][i];
      end
    end
  end

  assign inst_start = {map_from_one[ScanLevels][WindowParcels-2:0], 1'b1};

  // AVAILABLE PARCELS
  count_t head_span;
  count_t available;
  logic   next_fault;
  logic   next_usable;

  assign head_span   = count_t'(WindowParcels) - count_t'(offset);
  assign next_fault  = next_filled_i && (next_page_fault_i || next_access_fault_i);
  assign next_usable = next_filled_i && !next_fault;
  assign available   = next_usable ? count_t'(WindowParcels) : head_span;

  // STREAM STOP
  // Two packets are sized in parallel, one that stops at the current block
  // end and one that runs on into the fall-through successor. The cut
  // decision comes out of the boundary scan late and only selects between
  // them.
  logic   [   WindowParcels-1:0] wide_start;
  logic                          end_in_window;
  logic   [ParcelIndexWidth-1:0] end_parcel;
  logic                          block_end_cut;
  logic                          follow;
  stop_t                         stop_alone;
  stop_t                         stop_joined;
  count_t                        limit_alone;
  count_t                        limit_joined;

  assign wide_start = inst_start & is_32;
  assign end_in_window = remaining_i <= block_length_t'(WindowParcels);
  assign end_parcel = ParcelIndexWidth'(remaining_i - 1'b1);
  assign block_end_cut = end_in_window && wide_start[end_parcel];
  assign follow = !block_taken_i && successor_valid_i && !block_end_cut;
  assign stop_alone = stop_t'(remaining_i);
  assign stop_joined = stop_t'(remaining_i) + stop_t'(successor_length_i);
  assign limit_alone = (stop_alone < stop_t'(available)) ? count_t'(stop_alone) : available;
  assign limit_joined = (stop_joined < stop_t'(available)) ? count_t'(stop_joined) : available;

  // PACKET SIZE
  // The packet takes every parcel up to the limit, less a 32-bit
  // instruction whose upper half lies past it.
  count_t consumed_alone;
  count_t consumed_joined;
  count_t consumed;
  logic [WindowParcels-1:0] parcel_valid;

  assign consumed_alone = limit_alone - count_t'(wide_start[ParcelIndexWidth'(limit_alone-1'b1)]);
  assign consumed_joined = limit_joined -
                           count_t'(wide_start[ParcelIndexWidth'(limit_joined - 1'b1)]);
  assign consumed = follow ? consumed_joined : consumed_alone;

  for (genvar i = 0; i < WindowParcels; i++) begin : g_valid
    assign parcel_valid[i] = count_t'(i) < consumed;
  end

  // CLASSIFICATION
  function automatic logic is_link(logic [4:0] register);
    return register == 5'd1 || register == 5'd5;
  endfunction

  function automatic br_type_e jalr_class(logic [4:0] rd, logic [4:0] rs1);
    br_type_e result;
    unique case ({
      is_link(rd), is_link(rs1)
    })
      2'b00:   result = BR_IND;
      2'b01:   result = BR_RET;
      2'b10:   result = BR_IND_CALL;
      default: result = (rd == rs1) ? BR_IND_CALL : BR_RET_CALL;
    endcase
    return result;
  endfunction

  function automatic br_type_e branch_class(parcel_t low, logic [3:0] high);
    br_type_e result;
    logic [4:0] rd;
    logic [4:0] rs1;
    result = BR_NONE;
    if (low[1:0] == 2'b11) begin
      rd  = low[11:7];
      rs1 = {high, low[15]};
      unique case (low[6:0])
        7'b1100011: result = BR_COND;
        7'b1101111: result = is_link(rd) ? BR_CALL : BR_JUMP;
        7'b1100111: result = (low[14:12] == 3'b000) ? jalr_class(rd, rs1) : BR_NONE;
        default:    result = BR_NONE;
      endcase
    end else if (low[1:0] == 2'b01) begin
      unique case (low[15:13])
        3'b101:         result = BR_JUMP;
        3'b110, 3'b111: result = BR_COND;
        default:        result = BR_NONE;
      endcase
    end else if (low[1:0] == 2'b10 && low[15:13] == 3'b100 && low[6:2] == 5'd0 &&
                 low[11:7] != 5'd0) begin
      result = jalr_class(low[12] ? 5'd1 : 5'd0, low[11:7]);
    end
    return result;
  endfunction

  br_type_e [WindowParcels-1:0] class_at;

  for (genvar i = 0; i < WindowParcels; i++) begin : g_class
    if (i < WindowParcels - 1) begin : g_pair
      assign class_at[i] = branch_class(window[i], window[i+1][3:0]);
    end else begin : g_last
      assign class_at[i] = branch_class(window[i], '0);
    end
  end

  // FAULTS AND CUT
  logic head_fault;
  logic beyond_head;
  logic upper_half_fault;

  assign head_fault = head_page_fault_i || head_access_fault_i;
  assign beyond_head = follow ? (stop_joined > stop_t'(head_span)) :
                                (stop_alone > stop_t'(head_span));
  assign upper_half_fault = !head_fault && next_fault && beyond_head && (consumed == '0);
  assign fault_o = head_fault || upper_half_fault;
  assign cut_o = !head_fault && (remaining_i == block_length_t'(1)) && is_32[0];

  // BLOCK ENDS
  // A taken end retires the chunk of its last parcel, since the next chunk
  // in the buffer belongs to the target.
  logic                done_alone;
  logic                taken_alone;
  logic [CountWidth:0] end_alone;
  logic                done_joined;
  logic                split_joined;
  logic                successor_done_joined;
  logic                taken_joined;
  logic [CountWidth:0] end_joined;
  logic                split;
  logic                ends_taken;

  assign done_alone = stop_t'(consumed_alone) >= stop_alone;
  assign taken_alone = block_taken_i && done_alone;
  assign end_alone = (CountWidth + 1)'(offset) + (CountWidth + 1)'(consumed_alone) +
                     (taken_alone ? (CountWidth + 1)'(WindowParcels - 1) : '0);

  assign done_joined = stop_t'(consumed_joined) >= stop_alone;
  assign split_joined = stop_t'(consumed_joined) > stop_alone;
  assign successor_done_joined = split_joined && (stop_t'(consumed_joined) == stop_joined);
  assign taken_joined = successor_done_joined && successor_taken_i;
  assign end_joined = (CountWidth + 1)'(offset) + (CountWidth + 1)'(consumed_joined) +
                      (taken_joined ? (CountWidth + 1)'(WindowParcels - 1) : '0);

  assign split = follow && split_joined;
  assign block_done_o = follow ? done_joined : done_alone;
  assign successor_done_o = follow && successor_done_joined;
  assign ends_taken = follow ? taken_joined : taken_alone;
  assign chunk_pops_o = follow ? 2'(end_joined >> ParcelIndexWidth) :
                                 2'(end_alone >> ParcelIndexWidth);

  assign consumed_o = consumed;
  assign packet_valid_o = fault_o || (consumed != '0);

  // PACKET
  always_comb begin
    packet_o = '0;
    packet_o.pc = pc_t'($signed(pc_i));
    packet_o.block_id = block_id_i;
    if (head_fault) begin
      packet_o.page_fault   = head_page_fault_i;
      packet_o.access_fault = head_access_fault_i && !head_page_fault_i;
    end else if (upper_half_fault) begin
      packet_o.page_fault   = next_page_fault_i;
      packet_o.access_fault = next_access_fault_i && !next_page_fault_i;
      packet_o.upper_half   = 1'b1;
    end else begin
      for (int i = 0; i < WindowParcels; i++) begin
        if (parcel_valid[i]) begin
          packet_o.parcels[i]      = window[i];
          packet_o.parcel_valid[i] = 1'b1;
          packet_o.inst_start[i]   = inst_start[i];
          packet_o.inst_32[i]      = wide_start[i];
          packet_o.branch_class[i] = inst_start[i] ? class_at[i] : BR_NONE;
        end
      end
      packet_o.split_valid = split;
      packet_o.split_index = split ? ParcelIndexWidth'(remaining_i) : '0;
      packet_o.pred_taken  = ends_taken;
      if (ends_taken) begin
        packet_o.pred_target = follow ? pc_t'($signed(successor_next_pc_i)) :
            pc_t'($signed(block_next_pc_i));
      end
    end
  end

endmodule
