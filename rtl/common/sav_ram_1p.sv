// One-port RAM wrapper with a one-cycle read, mapped onto ASAP7 fakeram macros.
module sav_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // MACRO SELECTION
  if (Depth == 256 && Width == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth <= 2048 && Width <= 39 && Depth * Width > 4096) begin : g_2048x39
    logic [10:0] macro_addr;
    logic [38:0] macro_wdata;
    logic [38:0] macro_rdata;

    assign macro_addr  = 11'(addr_i);
    assign macro_wdata = 39'(wdata_i);
    assign rdata_o     = macro_rdata[Width-1:0];

    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(macro_addr),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata)
    );
  end else if (Depth * Width <= 4096) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end else begin : g_unsupported
    $error("sav_ram_1p: no macro mapping for %0d x %0d", Depth, Width);
  end

endmodule
