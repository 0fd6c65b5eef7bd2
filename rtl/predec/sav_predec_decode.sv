// Branch decoder for one instruction position: type by link hints and in-page direct target.
module sav_predec_decode
  import sav_pkg::*;
(
    input  logic           [31:0] decode_inst_i,           // lower parcel in [15:0]
    input  target_offset_t        decode_offset_i,         // pc[11:1]
    output br_type_e              decode_type_o,
    output target_offset_t        decode_target_offset_o,  // zero unless direct
    output page_delta_t           decode_page_delta_o      // zero unless direct
);

  localparam logic [6:0] OpcodeJal = 7'b1101111;
  localparam logic [6:0] OpcodeJalr = 7'b1100111;
  localparam logic [6:0] OpcodeBranch = 7'b1100011;
  localparam logic [1:0] QuadrantOne = 2'b01;
  localparam logic [1:0] QuadrantTwo = 2'b10;
  localparam logic [2:0] CompressedJump = 3'b101;
  localparam logic [2:0] CompressedJumpRegister = 3'b100;
  localparam logic [4:0] RegisterZero = 5'd0;
  localparam logic [4:0] RegisterRa = 5'd1;
  localparam logic [4:0] RegisterT0 = 5'd5;
  localparam int unsigned ImmediateWidth = 21;
  localparam int unsigned TargetParcelWidth = PageDeltaWidth + PageOffsetWidth - 1;

  typedef logic [ImmediateWidth-1:1] immediate_t;  // bit 0 is always zero

  logic       [                 31:0] inst;
  logic                               full_size;
  logic                               is_jal;
  logic                               is_jalr;
  logic                               is_branch;
  logic                               is_c_j;
  logic                               is_c_branch;
  logic                               is_c_jr;
  logic                               is_c_jalr;
  logic       [                  4:0] link_rd;
  logic       [                  4:0] link_rs1;
  logic                               rd_link;
  logic                               rs1_link;
  immediate_t                         immediate;
  br_type_e                           indirect_type;
  logic       [TargetParcelWidth-1:0] target_parcel;

  assign inst = decode_inst_i;

  // FORMS
  assign full_size = (inst[1:0] == 2'b11);
  assign is_jal = full_size && (inst[6:0] == OpcodeJal);
  assign is_jalr = full_size && (inst[6:0] == OpcodeJalr) && (inst[14:12] == 3'b000);
  assign is_branch = full_size && (inst[6:0] == OpcodeBranch) && (inst[14:13] != 2'b01);
  assign is_c_j = (inst[1:0] == QuadrantOne) && (inst[15:13] == CompressedJump);
  assign is_c_branch = (inst[1:0] == QuadrantOne) && (inst[15:14] == 2'b11);
  assign is_c_jr = (inst[1:0] == QuadrantTwo) && (inst[15:13] == CompressedJumpRegister) &&
                   !inst[12] && (inst[6:2] == RegisterZero) && (inst[11:7] != RegisterZero);
  assign is_c_jalr = (inst[1:0] == QuadrantTwo) && (inst[15:13] == CompressedJumpRegister) &&
                     inst[12] && (inst[6:2] == RegisterZero) && (inst[11:7] != RegisterZero);

  // LINK HINTS
  // c.jr is jalr x0 and c.jalr is jalr x1, both with rs1 in the same field as rd.
  always_comb begin
    link_rd  = inst[11:7];
    link_rs1 = inst[19:15];
    if (is_c_jr) begin
      link_rd  = RegisterZero;
      link_rs1 = inst[11:7];
    end else if (is_c_jalr) begin
      link_rd  = RegisterRa;
      link_rs1 = inst[11:7];
    end
  end

  assign rd_link  = (link_rd == RegisterRa) || (link_rd == RegisterT0);
  assign rs1_link = (link_rs1 == RegisterRa) || (link_rs1 == RegisterT0);

  always_comb begin
    if (rd_link) begin
      indirect_type = (rs1_link && (link_rs1 != link_rd)) ? BR_RET_CALL : BR_IND_CALL;
    end else begin
      indirect_type = rs1_link ? BR_RET : BR_IND;
    end
  end

  // TYPE
  always_comb begin
    decode_type_o = BR_NONE;
    if (is_jal) begin
      decode_type_o = rd_link ? BR_CALL : BR_JUMP;
    end else if (is_c_j) begin
      decode_type_o = BR_JUMP;
    end else if (is_branch || is_c_branch) begin
      decode_type_o = BR_COND;
    end else if (is_jalr || is_c_jr || is_c_jalr) begin
      decode_type_o = indirect_type;
    end
  end

  // IMMEDIATE
  always_comb begin
    immediate = '0;
    if (is_jal) begin
      immediate = {inst[31], inst[19:12], inst[20], inst[30:21]};
    end else if (is_branch) begin
      immediate = {{9{inst[31]}}, inst[7], inst[30:25], inst[11:8]};
    end else if (is_c_j) begin
      immediate = {
        {10{inst[12]}}, inst[8], inst[10:9], inst[6], inst[7], inst[2], inst[11], inst[5:3]
      };
    end else if (is_c_branch) begin
      immediate = {{13{inst[12]}}, inst[6:5], inst[2], inst[11:10], inst[4:3]};
    end
  end

  // TARGET
  // The sum counts parcels from the start of the branch's page, so its upper bits are the
  // signed page distance of the target.
  assign target_parcel = TargetParcelWidth'(signed'(immediate)) +
                         TargetParcelWidth'(decode_offset_i);

  always_comb begin
    decode_target_offset_o = '0;
    decode_page_delta_o    = '0;
    if (is_jal || is_branch || is_c_j || is_c_branch) begin
      decode_target_offset_o = target_parcel[PageOffsetWidth-2:0];
      decode_page_delta_o    = target_parcel[TargetParcelWidth-1:PageOffsetWidth-1];
    end
  end

endmodule
