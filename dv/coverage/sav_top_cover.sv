module sav_top_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done,
    input logic redirect_valid,
    input logic commit_valid,
    input logic ftq_full,
    input logic prefill_taken
);

  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); boot_redirect_first_cycle :
  cover property (redirect_valid && init_done && !init_done_q);

  // The BTB set of the held commit is matched by the corner test's monitor, not here.
  redirect_full_prefill_commit :
  cover property (redirect_valid && commit_valid && ftq_full && prefill_taken);

endmodule
