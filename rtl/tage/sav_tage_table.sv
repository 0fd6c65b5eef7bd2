// One table of sav_tage on a 1R1W RAM. Until init-done the init sweep writes the row it
// names, and a read of the row written in its own cycle returns the written row.
module sav_tage_table
  import sav_tage_pkg::*;
#(
    parameter int unsigned Rows = 128,
    parameter int unsigned Width = 128,
    parameter logic [Width-1:0] InitRow = '0,
    localparam int unsigned RowIndexWidth = $clog2(Rows)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // init sweep
    input  logic                     init_done_i,
    input  logic [ InitRowWidth-1:0] init_row_i,
    // read, row out in the next cycle
    input  logic                     read_i,
    input  logic [RowIndexWidth-1:0] read_row_i,
    output logic [        Width-1:0] row_o,
    // training write
    input  logic                     write_i,
    input  logic [RowIndexWidth-1:0] write_row_i,
    input  logic [        Width-1:0] wdata_i
);

  logic                     ram_write;
  logic [RowIndexWidth-1:0] ram_write_row;
  logic [        Width-1:0] ram_wdata;

  // The sweep covers InitRows rows, so a smaller table takes only the first ones.
  assign ram_write     = init_done_i ? write_i : (32'(init_row_i) < Rows);
  assign ram_write_row = init_done_i ? write_row_i : RowIndexWidth'(init_row_i);
  assign ram_wdata     = init_done_i ? wdata_i : InitRow;

  sav_ram_1r1w_forward #(
      .Depth     (Rows),
      .Width     (Width),
      .ForceMacro(1'b1)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read_i),
      .read_addr_i (read_row_i),
      .rdata_o     (row_o),
      .write_i     (ram_write),
      .write_addr_i(ram_write_row),
      .wdata_i     (ram_wdata)
  );

endmodule
