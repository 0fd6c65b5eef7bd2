module sav_ftq_cover
  import sav_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      be_ftq_redirect_valid_i,
    input redirect_t be_ftq_redirect_i,
    input logic      be_ftq_commit_valid_i,
    input logic      fetch_ftq_resteer_valid_i,
    input resteer_t  fetch_ftq_resteer_i,
    input logic      bpu_ftq_push_valid_i,
    input logic      full,
    input logic      pfe_ftq_rewind_i,
    input logic      fetch_ftq_advance_i,
    input logic      fetch_level_prefetch
);

  logic redirect;

  assign redirect = be_ftq_redirect_valid_i;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // REDIRECTS
  redirect_keep :
  cover property (redirect && be_ftq_redirect_i.keep);
  redirect_drop :
  cover property (redirect && !be_ftq_redirect_i.keep);
  redirect_mispredict :
  cover property (redirect && (be_ftq_redirect_i.cause == CAUSE_MISPREDICT));
  redirect_exception :
  cover property (redirect && (be_ftq_redirect_i.cause == CAUSE_EXCEPTION));
  redirect_fence_i :
  cover property (redirect && (be_ftq_redirect_i.cause == CAUSE_FENCE_I));
  resteer_keep :
  cover property (fetch_ftq_resteer_valid_i && fetch_ftq_resteer_i.keep);
  resteer_drop :
  cover property (fetch_ftq_resteer_valid_i && !fetch_ftq_resteer_i.keep);

  // REQUESTS THAT MEET
  redirect_and_push :
  cover property (redirect && bpu_ftq_push_valid_i);
  redirect_and_resteer :
  cover property (redirect && fetch_ftq_resteer_valid_i);
  redirect_and_commit :
  cover property (redirect && be_ftq_commit_valid_i);
  redirect_when_full :
  cover property (redirect && full);
  rewind_as_fetch_passes :
  cover property (pfe_ftq_rewind_i && fetch_ftq_advance_i && fetch_level_prefetch);

endmodule
