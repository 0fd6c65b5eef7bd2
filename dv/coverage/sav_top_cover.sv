module sav_top_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic redirect_valid,
    input logic commit_valid,
    input logic ftq_full,
    input logic prefill_taken
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // The BTB set of the held commit is matched by the corner test's monitor, not here.
  redirect_full_prefill_commit :
  cover property (redirect_valid && commit_valid && ftq_full && prefill_taken);

endmodule
