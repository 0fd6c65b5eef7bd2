module sav_ras_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic restore_i,
    input logic pop_i,
    input logic push_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // STACK OPERATIONS
  ras_call :
  cover property (push_i && !pop_i && !restore_i);
  ras_return :
  cover property (pop_i && !push_i && !restore_i);
  ras_return_and_call :
  cover property (pop_i && push_i);

  // CHECKPOINT RESTORE
  ras_restore :
  cover property (restore_i);
  ras_restore_and_call :
  cover property (restore_i && push_i);
  ras_restore_and_return :
  cover property (restore_i && pop_i);

endmodule
