module sav_walk_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       scan,
    input logic       any_branch,
    input logic       last_line,
    input logic [1:0] line_count,
    input logic       xlate_fault,
    input logic       line_error,
    input logic       abort,
    input logic       walking,
    input logic       line_fire,
    input logic       carry_valid,
    input logic       next_page,
    input logic       fifo_push
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // LENGTH AND ENDINGS
  // Each length has its own property, because the cover points of a generate loop are
  // merged into one count in the coverage data.
  branch_in_line_1 :
  cover property (scan && any_branch && (line_count == 2'd0));
  branch_in_line_2 :
  cover property (scan && any_branch && (line_count == 2'd1));
  branch_in_line_3 :
  cover property (scan && any_branch && (line_count == 2'd2));
  branch_in_line_4 :
  cover property (scan && any_branch && (line_count == 2'd3));
  sequential_entry :
  cover property (scan && !any_branch && last_line);
  translation_fault :
  cover property (xlate_fault);
  line_access_error :
  cover property (line_error);
  aborted :
  cover property (abort && walking);

  // STRADDLES AND PAGES
  straddle_line_request :
  cover property (line_fire && carry_valid);
  next_page_translation :
  cover property (scan && !any_branch && !last_line && next_page);
  fifo_branch :
  cover property (fifo_push);

endmodule
