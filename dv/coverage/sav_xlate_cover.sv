module sav_xlate_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic push,
    input logic pop,
    input logic head_stale,
    input logic flush_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); stale_answer_dropped :
  cover property (pop && head_stale);
  answer_during_flush :
  cover property (pop && flush_i);
  request_during_flush :
  cover property (push && flush_i);

endmodule
