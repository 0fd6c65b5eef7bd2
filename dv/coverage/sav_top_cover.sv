module sav_top_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done,
    input logic redirect_valid,
    input logic commit_valid,
    input logic ftq_full,
    input logic prefill_taken,
    input logic resteer_valid,
    input logic stale_prefetch_answer,
    input logic tail_flush_b2
);

  logic init_done_q;
  logic resteer_last_q;  // the latest flush was a resteer alone

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resteer_last_q <= 1'b0;
    end else if (redirect_valid || resteer_valid) begin
      resteer_last_q <= !redirect_valid;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); boot_redirect_first_cycle :
  cover property (redirect_valid && init_done && !init_done_q);

  // The BTB set of the held commit is matched by the corner test's monitor, not here.
  redirect_full_prefill_commit :
  cover property (redirect_valid && commit_valid && ftq_full && prefill_taken);

  // A prefetch translation that was asked for before a resteer and answered after it.
  prefetch_answer_after_resteer :
  cover property (stale_prefetch_answer && resteer_last_q);

  // Review row TR10: an exception drops the FTQ tail while B2 holds that block, and the BPU
  // keeps its prediction and restores it as dropped (TAGE build).
  flush_tail_in_b2 :
  cover property (tail_flush_b2);

endmodule
