// Bound assertions for the predecoder handshake and line result.
module sav_predec_checker
  import sav_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          bpu_predec_valid_i,
    input predec_chunk_t bpu_predec_chunk_i,
    input logic          predec_bpu_valid_o,
    input predec_line_t  predec_bpu_line_o
);

  // HELPER STATE
  logic first_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_held_q <= 1'b0;
    end else if (bpu_predec_valid_i) begin
      first_held_q <= !bpu_predec_chunk_i.chunk;
    end
  end

  // CHUNK ORDER
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_predec_valid_i && bpu_predec_chunk_i.chunk |-> first_held_q)
  else $error("predec: chunk 1 without a chunk 0 before it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(bpu_predec_valid_i))
  else $error("predec: unknown chunk valid");

  // RESULT TIMING
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bpu_predec_valid_i && bpu_predec_chunk_i.chunk |=> predec_bpu_valid_o)
  else $error("predec: no line result one cycle after chunk 1");

  assert property (@(posedge clk_i) disable iff (!rst_ni) predec_bpu_valid_o |-> $past(
      bpu_predec_valid_i && bpu_predec_chunk_i.chunk
  ))
  else $error("predec: line result without chunk 1");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(predec_bpu_valid_o))
  else $error("predec: unknown result valid");

  // RESULT CONSISTENCY
  function automatic logic direct(br_type_e branch_type);
    return (branch_type == BR_COND) || (branch_type == BR_JUMP) || (branch_type == BR_CALL);
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      predec_bpu_valid_o |->
      (((predec_bpu_line_o.inst_32 << 1) & predec_bpu_line_o.inst_32) == '0))
  else $error("predec: 32-bit instruction starts inside a 32-bit instruction");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      predec_bpu_valid_o |->
      (predec_bpu_line_o.carry_out_valid == predec_bpu_line_o.inst_32[ParcelsPerLine-1]))
  else $error("predec: carry out disagrees with the last instruction");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      predec_bpu_valid_o && predec_bpu_line_o.carry_in_used |->
      !predec_bpu_line_o.inst_32[0] && (predec_bpu_line_o.branch_type[0] == BR_NONE))
  else $error("predec: parcel 0 starts an instruction after a carry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) predec_bpu_valid_o && !direct(
      predec_bpu_line_o.carry_in_branch_type
  ) |-> (predec_bpu_line_o.carry_in_target_offset == '0) &&
      (predec_bpu_line_o.carry_in_page_delta == '0))
  else $error("predec: carried target without a carried direct branch");

  for (genvar parcel = 0; parcel < ParcelsPerLine; parcel++) begin : gen_parcel_check
    if (parcel > 0) begin : gen_inside
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          predec_bpu_valid_o && (predec_bpu_line_o.branch_type[parcel] != BR_NONE) |->
          !predec_bpu_line_o.inst_32[parcel-1])
      else $error("predec: branch at parcel %0d inside a 32-bit instruction", parcel);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) predec_bpu_valid_o && !direct(
        predec_bpu_line_o.branch_type[parcel]
    ) |-> (predec_bpu_line_o.target_offset[parcel] == '0) &&
        (predec_bpu_line_o.target_page_delta[parcel] == '0))
    else $error("predec: target at parcel %0d without a direct branch", parcel);
  end

endmodule
