// Branch decoder for one instruction position: type by link hints and direct target.
module sav_predec_decode
  import sav_pkg::*;
(
    input  logic     [31:0] decode_inst_i,   // lower parcel in [15:0]
    input  vaddr_t          decode_pc_i,
    output br_type_e        decode_type_o,
    output vaddr_t          decode_target_o  // zero unless a direct branch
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

  typedef logic [ImmediateWidth-1:0] immediate_t;

  logic       [31:0] inst;
  logic              full_size;
  logic              is_jal;
  logic              is_jalr;
  logic              is_branch;
  logic              is_c_j;
  logic              is_c_branch;
  logic              is_c_jr;
  logic              is_c_jalr;
  logic       [ 4:0] link_rd;
  logic       [ 4:0] link_rs1;
  logic              rd_link;
  logic              rs1_link;
  immediate_t        immediate;
  br_type_e          indirect_type;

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
      immediate = {inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};
    end else if (is_branch) begin
      immediate = {{9{inst[31]}}, inst[7], inst[30:25], inst[11:8], 1'b0};
    end else if (is_c_j) begin
      immediate = {
        {10{inst[12]}}, inst[8], inst[10:9], inst[6], inst[7], inst[2], inst[11], inst[5:3], 1'b0
      };
    end else if (is_c_branch) begin
      immediate = {{13{inst[12]}}, inst[6:5], inst[2], inst[11:10], inst[4:3], 1'b0};
    end
  end

  // TARGET
  always_comb begin
    decode_target_o = '0;
    if (is_jal || is_branch || is_c_j || is_c_branch) begin
      decode_target_o = decode_pc_i + {{(VaddrWidth - ImmediateWidth) {immediate[ImmediateWidth-1]}},
                                       immediate};
    end
  end

endmodule
