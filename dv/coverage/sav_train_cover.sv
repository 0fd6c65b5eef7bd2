module sav_train_cover
  import sav_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      redirect_valid_i,
    input redirect_t redirect_i,
    input logic      terminating,
    input logic      corrected,
    input block_id_t commit_block,
    input logic      btb_write_valid,
    input logic      entry_differs
);

  // LATEST REDIRECT
  logic      latest_kept_q;
  block_id_t latest_block_q;
  logic      earlier_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_kept_q  <= 1'b0;
      latest_block_q <= '0;
    end else if (redirect_valid_i) begin
      latest_kept_q  <= redirect_i.keep;
      latest_block_q <= redirect_i.block_id;
    end
  end

  // The mark of the block in T1 came from a kept redirect older than the latest one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earlier_mark_q <= 1'b0;
    end else begin
      earlier_mark_q <= terminating && corrected &&
          !(latest_kept_q && (latest_block_q == commit_block));
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // An entry that looks right is written only because of that mark.
  corrected_before_latest_redirect :
  cover property (btb_write_valid && earlier_mark_q && !entry_differs);

endmodule
