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
  for (genvar lines = 1; lines <= 4; lines++) begin : g_lines
    branch_found : cover property (scan && any_branch && (line_count == 2'(lines - 1)));
  end
  sequential_entry : cover property (scan && !any_branch && last_line);
  translation_fault : cover property (xlate_fault);
  line_access_error : cover property (line_error);
  aborted : cover property (abort && walking);

  // STRADDLES AND PAGES
  straddle_line_request : cover property (line_fire && carry_valid);
  next_page_translation : cover property (scan && !any_branch && !last_line && next_page);
  fifo_branch : cover property (fifo_push);

endmodule
