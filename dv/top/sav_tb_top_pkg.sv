// Instruction classification and stream records for the top-level testbench.
package sav_tb_top_pkg;
  import sav_pkg::*;

  // One committed instruction of the reference commit log
  typedef struct {
    vaddr_t      pc;
    logic [31:0] bits;
    int unsigned length;
    vaddr_t      store_addr;
    int unsigned store_size;
    logic [63:0] store_data;
  } stream_entry_t;

  // One control transfer listed by objdump
  typedef struct {
    br_type_e    branch_type;
    logic        compressed;
    vaddr_t      target;
    logic [31:0] bits;
  } objdump_branch_t;

  // One delivered instruction
  typedef struct {
    vaddr_t      pc;
    logic [31:0] bits;
    int unsigned length;
    block_id_t   block_id;
  } delivered_t;

  function automatic bit is_link(logic [4:0] register);
    return register == 5'd1 || register == 5'd5;
  endfunction

  function automatic br_type_e indirect_type(logic [4:0] rd, logic [4:0] rs1);
    if (!is_link(rd) && !is_link(rs1)) return BR_IND;
    if (!is_link(rd)) return BR_RET;
    if (!is_link(rs1) || rd == rs1) return BR_IND_CALL;
    return BR_RET_CALL;
  endfunction

  function automatic int unsigned inst_length(logic [15:0] parcel);
    return (parcel[1:0] == 2'b11) ? 4 : 2;
  endfunction

  // Branch type from the instruction bits, with the link-register hints
  function automatic br_type_e classify(logic [31:0] bits);
    if (bits[1:0] == 2'b11) begin
      case (bits[6:0])
        7'b1101111: return is_link(bits[11:7]) ? BR_CALL : BR_JUMP;
        7'b1100111:
        return (bits[14:12] == 3'b000) ? indirect_type(bits[11:7], bits[19:15]) : BR_NONE;
        7'b1100011: return (bits[14:12] inside {3'b010, 3'b011}) ? BR_NONE : BR_COND;
        default: return BR_NONE;
      endcase
    end
    if (bits[1:0] == 2'b01) begin
      case (bits[15:13])
        3'b101: return BR_JUMP;
        3'b110, 3'b111: return BR_COND;
        default: return BR_NONE;
      endcase
    end
    if (bits[1:0] == 2'b10 && bits[15:13] == 3'b100 && bits[6:2] == 5'd0 && bits[11:7] != 5'd0)
      return bits[12] ? indirect_type(5'd1, bits[11:7]) : indirect_type(5'd0, bits[11:7]);
    return BR_NONE;
  endfunction

  // Reserved encodings in the branch opcodes (branch funct3 010 or 011, jalr funct3 not 000,
  // c.jr with rs1 x0) are not control transfers. The specification does not say how they are
  // classed, so a class taken from the opcode alone is accepted for them as well.
  function automatic br_type_e classify_opcode_only(logic [31:0] bits);
    if (bits[1:0] == 2'b11 && bits[6:0] == 7'b1100011) return BR_COND;
    if (bits[1:0] == 2'b11 && bits[6:0] == 7'b1100111)
      return indirect_type(bits[11:7], bits[19:15]);
    if (bits[1:0] == 2'b10 && bits[15:12] == 4'b1000 && bits[6:2] == 5'd0)
      return indirect_type(5'd0, bits[11:7]);
    return classify(bits);
  endfunction

  function automatic bit class_allowed(br_type_e packet_class, logic [31:0] bits);
    return packet_class == classify(bits) || packet_class == classify_opcode_only(bits);
  endfunction

  // Direct target of a jal, branch, c.j, c.beqz or c.bnez at pc
  function automatic vaddr_t direct_target(vaddr_t pc, logic [31:0] bits);
    logic signed [63:0] offset;
    if (bits[1:0] == 2'b11) begin
      if (bits[6:0] == 7'b1101111)
        offset = 64'(signed'({bits[31], bits[19:12], bits[20], bits[30:21], 1'b0}));
      else offset = 64'(signed'({bits[31], bits[7], bits[30:25], bits[11:8], 1'b0}));
    end else if (bits[15:13] == 3'b101) begin
      offset = 64'(signed'({
        bits[12], bits[8], bits[10:9], bits[6], bits[7], bits[2], bits[11], bits[5:3], 1'b0
      }));
    end else begin
      offset = 64'(signed'({bits[12], bits[6:5], bits[2], bits[11:10], bits[4:3], 1'b0}));
    end
    return vaddr_t'(pc + offset);
  endfunction

  function automatic bit is_fence_i(logic [31:0] bits);
    return (bits & 32'h0000_707f) == 32'h0000_100f;
  endfunction

  function automatic bit is_indirect(br_type_e branch_type);
    return branch_type inside {BR_IND, BR_IND_CALL, BR_RET, BR_RET_CALL};
  endfunction

  function automatic block_id_t block_next(block_id_t id, int unsigned ftq_depth);
    block_id_t mask = block_id_t'(2 * ftq_depth - 1);
    return (id + 1'b1) & mask;
  endfunction

  function automatic pc_t sign_extend(vaddr_t va);
    return {{(PcWidth - VaddrWidth) {va[VaddrWidth-1]}}, va};
  endfunction

endpackage
