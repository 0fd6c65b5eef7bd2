// Records every write into one BTB way macro for the corner testbench.
module sav_corner_way_monitor
  import sav_pkg::*;
(
    input logic                     clk,
    input logic                     ce_in,
    input logic                     we_in,
    input logic [             10:0] addr_in,
    input logic [BtbEntryWidth-1:0] wd_in
);

  int unsigned way;

  initial way = sav_corner_pkg::add_way();

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1)
      sav_corner_pkg::way_writes.push_back('{way: way, row: int'(addr_in),
                                           entry: btb_entry_t'(wd_in)});
  end

endmodule
