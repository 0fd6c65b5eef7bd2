// Two-cycle predecoder of one 64-byte line for the probe walk.
module sav_predec
  import sav_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          bpu_predec_valid_i,
    input  predec_chunk_t bpu_predec_chunk_i,
    output logic          predec_bpu_valid_o,
    output predec_line_t  predec_bpu_line_o
);

  localparam int unsigned Positions = ParcelsPerLine;

  // Line metadata comes from chunk 0, chunk 1 contributes only its data.
  typedef struct packed {
    page_line_t                 page_line;
    logic [LineParcelWidth-1:0] start_parcel;
    logic                       carry_valid;
    parcel_t                    carry_parcel;
    logic [WalkIdWidth-1:0]     walk_id;
  } line_meta_t;

  logic                                       first_valid_p0;
  logic                                       second_valid_p1;
  logic                                       first_held_q;
  logic                                       first_held_d;
  line_meta_t                                 meta_p0;
  line_meta_t                                 meta_q;
  chunk_data_t                                first_data_q;
  logic           [ParcelsPerChunk-1:0]       first_start_q;
  logic                                       first_exit_q;

  // Each scan uses the half of its line mask that covers its own chunk.
  // verilator lint_off UNUSEDSIGNAL
  logic           [ ParcelsPerLine-1:0]       first_active_mask_p0;
  logic           [ ParcelsPerLine-1:0]       second_active_mask_p1;
  // verilator lint_on UNUSEDSIGNAL

  logic           [ParcelsPerChunk-1:0]       first_active_p0;
  logic           [ParcelsPerChunk-1:0]       first_long_p0;
  logic           [ParcelsPerChunk-1:0]       first_start_p0;
  logic                                       first_exit_p0;

  logic           [ ParcelsPerLine-1:0][15:0] line_parcels_p1;
  logic           [ParcelsPerChunk-1:0]       second_active_p1;
  logic           [ParcelsPerChunk-1:0]       second_long_p1;
  logic           [ParcelsPerChunk-1:0]       second_start_p1;
  logic                                       second_exit_p1;
  logic           [ ParcelsPerLine-1:0]       line_start_p1;
  logic           [ ParcelsPerLine-1:0]       line_long_p1;
  br_type_e       [      Positions-1:0]       position_type_p1;
  target_offset_t [      Positions-1:0]       position_offset_p1;
  page_delta_t    [      Positions-1:0]       position_delta_p1;
  target_offset_t                             carry_position_p1;
  br_type_e                                   carry_type_p1;
  target_offset_t                             carry_offset_p1;
  page_delta_t                                carry_delta_p1;
  predec_line_t                               line_p1;

  logic                                       out_valid_q;
  predec_line_t                               out_line_q;

  // CHUNK ARRIVAL
  assign first_valid_p0 = bpu_predec_valid_i && !bpu_predec_chunk_i.chunk;
  assign second_valid_p1 = bpu_predec_valid_i && bpu_predec_chunk_i.chunk && first_held_q;

  assign meta_p0 = '{
          page_line: bpu_predec_chunk_i.page_line,
          start_parcel: bpu_predec_chunk_i.start_parcel,
          carry_valid: bpu_predec_chunk_i.carry_valid,
          carry_parcel: bpu_predec_chunk_i.carry_parcel,
          walk_id: bpu_predec_chunk_i.walk_id
      };

  // FIRST CHUNK SCAN
  // A carried half instruction means parcel 0 is its upper half, and the start parcel is
  // not used.
  assign first_active_mask_p0 = bpu_predec_chunk_i.carry_valid ? '1 :
      ({ParcelsPerLine{1'b1}} << bpu_predec_chunk_i.start_parcel);
  assign first_active_p0 = first_active_mask_p0[ParcelsPerChunk-1:0];

  for (genvar parcel = 0; parcel < ParcelsPerChunk; parcel++) begin : gen_first_parcel
    assign first_long_p0[parcel] = (bpu_predec_chunk_i.data[ParcelWidth*parcel+:2] == 2'b11);
  end

  sav_predec_scan u_first_scan (
      .scan_active_i(first_active_p0),
      .scan_long_i  (first_long_p0),
      .scan_entry_i (bpu_predec_chunk_i.carry_valid),
      .scan_start_o (first_start_p0),
      .scan_exit_o  (first_exit_p0)
  );

  assign first_held_d = first_valid_p0 || (first_held_q && !bpu_predec_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_held_q <= 1'b0;
    end else begin
      first_held_q <= first_held_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_valid_p0) begin
      meta_q        <= meta_p0;
      first_data_q  <= bpu_predec_chunk_i.data;
      first_start_q <= first_start_p0;
      first_exit_q  <= first_exit_p0;
    end
  end

  // SECOND CHUNK SCAN
  assign line_parcels_p1 = {bpu_predec_chunk_i.data, first_data_q};

  assign second_active_mask_p1 = meta_q.carry_valid ? '1 :
      ({ParcelsPerLine{1'b1}} << meta_q.start_parcel);
  assign second_active_p1 = second_active_mask_p1[ParcelsPerLine-1:ParcelsPerChunk];

  for (genvar parcel = 0; parcel < ParcelsPerChunk; parcel++) begin : gen_second_parcel
    assign second_long_p1[parcel] = (bpu_predec_chunk_i.data[ParcelWidth*parcel+:2] == 2'b11);
  end

  sav_predec_scan u_second_scan (
      .scan_active_i(second_active_p1),
      .scan_long_i  (second_long_p1),
      .scan_entry_i (first_exit_q),
      .scan_start_o (second_start_p1),
      .scan_exit_o  (second_exit_p1)
  );

  assign line_start_p1 = {second_start_p1, first_start_q};

  for (genvar parcel = 0; parcel < ParcelsPerLine; parcel++) begin : gen_line_long
    assign line_long_p1[parcel] = (line_parcels_p1[parcel][1:0] == 2'b11);
  end

  // BRANCH DECODE
  // Every position is decoded as if an instruction started there, beside the scan. The
  // upper parcel of position 31 lies in the next line, so a 32-bit instruction there is
  // reported by the next line as its carried instruction.
  for (genvar parcel = 0; parcel < Positions; parcel++) begin : gen_position
    logic           [31:0] position_inst;
    target_offset_t        position_offset;

    if (parcel == Positions - 1) begin : gen_last
      assign position_inst = {16'h0000, line_parcels_p1[parcel]};
    end else begin : gen_inner
      assign position_inst = {line_parcels_p1[parcel+1], line_parcels_p1[parcel]};
    end
    assign position_offset = {meta_q.page_line, LineParcelWidth'(parcel)};

    sav_predec_decode u_decode (
        .decode_inst_i         (position_inst),
        .decode_offset_i       (position_offset),
        .decode_type_o         (position_type_p1[parcel]),
        .decode_target_offset_o(position_offset_p1[parcel]),
        .decode_page_delta_o   (position_delta_p1[parcel])
    );
  end

  // The carried instruction sits in the last parcel of the line before, which can be on the
  // page before, and its page delta counts from there.
  assign carry_position_p1 = {meta_q.page_line - 1'b1, {LineParcelWidth{1'b1}}};

  sav_predec_decode u_carry_decode (
      .decode_inst_i         ({line_parcels_p1[0], meta_q.carry_parcel}),
      .decode_offset_i       (carry_position_p1),
      .decode_type_o         (carry_type_p1),
      .decode_target_offset_o(carry_offset_p1),
      .decode_page_delta_o   (carry_delta_p1)
  );

  // LINE RESULT
  always_comb begin
    line_p1                      = '0;
    line_p1.walk_id              = meta_q.walk_id;
    line_p1.inst_32              = line_start_p1 & line_long_p1;
    line_p1.carry_in_used        = meta_q.carry_valid;
    line_p1.carry_out_valid      = second_exit_p1;
    line_p1.carry_out_parcel     = line_parcels_p1[ParcelsPerLine-1];
    line_p1.carry_in_branch_type = BR_NONE;
    if (meta_q.carry_valid) begin
      line_p1.carry_in_branch_type   = carry_type_p1;
      line_p1.carry_in_target_offset = carry_offset_p1;
      line_p1.carry_in_page_delta    = carry_delta_p1;
    end
    for (int parcel = 0; parcel < Positions; parcel++) begin
      line_p1.branch_type[parcel] = BR_NONE;
      if (line_start_p1[parcel] && !(parcel == Positions - 1 && line_long_p1[parcel])) begin
        line_p1.branch_type[parcel]       = position_type_p1[parcel];
        line_p1.target_offset[parcel]     = position_offset_p1[parcel];
        line_p1.target_page_delta[parcel] = position_delta_p1[parcel];
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= second_valid_p1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (second_valid_p1) begin
      out_line_q <= line_p1;
    end
  end

  assign predec_bpu_valid_o = out_valid_q;
  assign predec_bpu_line_o  = out_line_q;

endmodule
