// Keeps the BTB-miss flag of the latest block pushed into each FTQ slot.
module sav_tb_ftq_monitor
  import sav_pkg::*;
#(
    parameter  int unsigned FtqDepth  = DefaultFtqDepth,
    localparam int unsigned SlotWidth = $clog2(FtqDepth)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      redirect_valid_i,
    input  logic                      push_valid_i,
    input  ftq_entry_t                push_entry_i,
    input  logic                      push_ready_i,
    input  block_id_t                 tail_id_i,
    output logic       [FtqDepth-1:0] slot_btb_miss_o
);

  // A push in the cycle of a redirect is dropped. A push that a resteer drops is followed by
  // another push into the same slot before that slot can commit, so it needs no rule here.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_btb_miss_o <= '0;
    end else if (push_valid_i === 1'b1 && push_ready_i === 1'b1 && redirect_valid_i !== 1'b1) begin
      slot_btb_miss_o[tail_id_i[SlotWidth-1:0]] <= push_entry_i.btb_miss;
    end
  end

endmodule
