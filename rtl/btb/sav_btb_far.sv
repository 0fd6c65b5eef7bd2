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

  logic [VpnWidth-1:0] ram_rdata;
  logic                forward_q;
  logic [VpnWidth-1:0] forward_page_q;
  logic                collision;

  sav_ram_1r1w #(
      .Depth(FarEntries),
      .Width(VpnWidth)
  ) u_ram (
      .clk_i       (clk_i),
      .read_i      (read_i),
      .read_addr_i (read_index_i),
      .rdata_o     (ram_rdata),
      .write_i     (write_i),
      .write_addr_i(write_index_i),
      .wdata_i     (write_page_i)
  );

  // SAME-ROW BYPASS
  // The macro returns unknown data for a row written in the read cycle, so
  // the write data is kept and returned in its place.
  assign collision = read_i && write_i && (read_index_i == write_index_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else if (read_i) begin
      forward_q <= collision;
    end
  end

  always_ff @(posedge clk_i) begin
    if (collision) begin
      forward_page_q <= write_page_i;
    end
  end

  assign read_page_o = forward_q ? forward_page_q : ram_rdata;

endmodule
