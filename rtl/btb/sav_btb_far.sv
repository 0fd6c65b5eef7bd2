// Far-target table: target pages of branches whose target leaves their own page.
module sav_btb_far
  import sav_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     read_i,
    input  logic [FarIndexWidth-1:0] read_index_i,
    output logic [     VpnWidth-1:0] read_page_o,
    input  logic                     write_i,
    input  logic [FarIndexWidth-1:0] write_index_i,
    input  logic [     VpnWidth-1:0] write_page_i
);

  sav_ram_1r1w_forward #(
      .Depth(FarEntries),
      .Width(VpnWidth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read_i),
      .read_addr_i (read_index_i),
      .rdata_o     (read_page_o),
      .write_i     (write_i),
      .write_addr_i(write_index_i),
      .wdata_i     (write_page_i)
  );

endmodule
