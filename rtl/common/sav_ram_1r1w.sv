// One-read one-write RAM wrapper with a one-cycle read, mapped onto ASAP7 fakeregfile macros.
module sav_ram_1r1w #(
    parameter int unsigned Depth      = 128,
    parameter int unsigned Width      = 64,
    parameter bit          ForceMacro = 1'b0  // macros even at 4,096 bits or less
) (
    input  logic                     clk_i,
    input  logic                     read_i,
    input  logic [$clog2(Depth)-1:0] read_addr_i,
    output logic [        Width-1:0] rdata_o,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] write_addr_i,
    input  logic [        Width-1:0] wdata_i
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroAddrWidth = 7;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Tiles = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned TileSelWidth = (Tiles > 1) ? $clog2(Tiles) : 1;

  if (!ForceMacro && (Depth * Width <= 4096)) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[write_addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_o <= mem_q[read_addr_i];
      end
    end
  end else if ((Depth == 32) || (Depth == 64)) begin : g_shallow
    // Tables of 32 and 64 rows take the macro of their own depth, side by side.
    localparam int unsigned ColumnWidth = (Depth == 32) ? 46 : 64;
    localparam int unsigned Columns = (Width + ColumnWidth - 1) / ColumnWidth;
    localparam int unsigned RowWidth = Columns * ColumnWidth;

    logic [RowWidth-1:0] row_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // Columns past Width are padding.
    logic [RowWidth-1:0] row_rdata;
    // verilator lint_on UNUSEDSIGNAL

    assign row_wdata = RowWidth'(wdata_i);

    for (genvar column = 0; column < Columns; column++) begin : g_column
      if (Depth == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_i),
            .raddr_in (read_addr_i),
            .rdata_out(row_rdata[column*ColumnWidth+:ColumnWidth]),
            .wen_in   (write_i),
            .waddr_in (write_addr_i),
            .wdata_in (row_wdata[column*ColumnWidth+:ColumnWidth]),
            .wmask_in ({ColumnWidth{1'b1}})
        );
      end else begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_i),
            .raddr_in (read_addr_i),
            .rdata_out(row_rdata[column*ColumnWidth+:ColumnWidth]),
            .wen_in   (write_i),
            .waddr_in (write_addr_i),
            .wdata_in (row_wdata[column*ColumnWidth+:ColumnWidth]),
            .wmask_in ({ColumnWidth{1'b1}})
        );
      end
    end

    assign rdata_o = row_rdata[Width-1:0];
  end else if ((Depth == MacroDepth) && (Width > MacroWidth)) begin : g_wide
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = Columns * MacroWidth;

    logic [RowWidth-1:0] row_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // Columns past Width are padding.
    logic [RowWidth-1:0] row_rdata;
    // verilator lint_on UNUSEDSIGNAL

    assign row_wdata = RowWidth'(wdata_i);

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (read_i),
          .raddr_in (read_addr_i),
          .rdata_out(row_rdata[column*MacroWidth+:MacroWidth]),
          .wen_in   (write_i),
          .waddr_in (write_addr_i),
          .wdata_in (row_wdata[column*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end

    assign rdata_o = row_rdata[Width-1:0];
  end else if (Width <= MacroWidth) begin : g_regfile
    logic [         Tiles-1:0][MacroWidth-1:0] tile_rdata;
    logic [  TileSelWidth-1:0]                 read_tile_q;
    logic [  TileSelWidth-1:0]                 read_tile;
    logic [  TileSelWidth-1:0]                 write_tile;
    logic [MacroAddrWidth-1:0]                 read_row;
    logic [MacroAddrWidth-1:0]                 write_row;

    if (Tiles > 1) begin : g_tile_sel
      assign read_tile  = read_addr_i[AddrWidth-1:MacroAddrWidth];
      assign write_tile = write_addr_i[AddrWidth-1:MacroAddrWidth];
      assign read_row   = read_addr_i[MacroAddrWidth-1:0];
      assign write_row  = write_addr_i[MacroAddrWidth-1:0];
    end else begin : g_one_tile
      assign read_tile  = '0;
      assign write_tile = '0;
      assign read_row   = MacroAddrWidth'(read_addr_i);
      assign write_row  = MacroAddrWidth'(write_addr_i);
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_tile_q <= read_tile;
      end
    end

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (read_i && (read_tile == TileSelWidth'(tile))),
          .raddr_in (read_row),
          .rdata_out(tile_rdata[tile]),
          .wen_in   (write_i && (write_tile == TileSelWidth'(tile))),
          .waddr_in (write_row),
          .wdata_in (MacroWidth'(wdata_i)),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end

    assign rdata_o = tile_rdata[read_tile_q][Width-1:0];
  end else begin : g_unsupported
    $error("sav_ram_1r1w: no macro mapping for %0d x %0d", Depth, Width);
  end

endmodule
