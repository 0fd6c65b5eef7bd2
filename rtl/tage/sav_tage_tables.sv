// Base, tagged and SC tables and the init sweep that writes every row after reset.
module sav_tage_tables
  import sav_tage_pkg::*;
#(
    parameter int unsigned TaggedEntries = DefaultTaggedEntries,
    localparam int unsigned IndexWidth = $clog2(TaggedEntries),
    localparam int unsigned TaggedRowIndexWidth = IndexWidth - TaggedColumnWidth
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    output logic                                                  init_done_o,
    output logic                                                  init_last_o,
    // reads, rows out in the next cycle
    input  logic                                                  base_read_i,
    input  logic [BaseRowIndexWidth-1:0]                          base_read_row_i,
    output logic [     BaseRowWidth-1:0]                          base_row_o,
    input  logic                                                  tagged_read_i,
    input  logic [     TaggedTables-1:0][TaggedRowIndexWidth-1:0] tagged_read_row_i,
    output logic [     TaggedTables-1:0][     TaggedRowWidth-1:0] tagged_row_o,
    input  logic                                                  sc_read_i,
    input  logic [  ScRowIndexWidth-1:0]                          bias_read_row_i,
    output logic [       ScRowWidth-1:0]                          bias_row_o,
    input  logic [       GehlTables-1:0][    ScRowIndexWidth-1:0] gehl_read_row_i,
    output logic [       GehlTables-1:0][         ScRowWidth-1:0] gehl_row_o,
    // training writes
    input  logic                                                  base_write_i,
    input  logic [BaseRowIndexWidth-1:0]                          base_write_row_i,
    input  logic [     BaseRowWidth-1:0]                          base_wdata_i,
    input  logic [     TaggedTables-1:0]                          tagged_write_i,
    input  logic [     TaggedTables-1:0][TaggedRowIndexWidth-1:0] tagged_write_row_i,
    input  logic [     TaggedTables-1:0][     TaggedRowWidth-1:0] tagged_wdata_i,
    input  logic                                                  bias_write_i,
    input  logic [  ScRowIndexWidth-1:0]                          bias_write_row_i,
    input  logic [       ScRowWidth-1:0]                          bias_wdata_i,
    input  logic [       GehlTables-1:0]                          gehl_write_i,
    input  logic [       GehlTables-1:0][    ScRowIndexWidth-1:0] gehl_write_row_i,
    input  logic [       GehlTables-1:0][         ScRowWidth-1:0] gehl_wdata_i
);

  localparam int unsigned TaggedRows = TaggedEntries / TaggedRowEntries;
  localparam logic [TaggedRowWidth-1:0] TaggedRowInit = {TaggedRowEntries{TaggedEntryInit}};
  localparam logic [BaseRowWidth-1:0] BaseRowInit = {BaseRowEntries{BaseEntryInit}};

  // INIT SWEEP
  // The sweep starts from a flop that is set by the first clock edge after reset, so no
  // write enable of a macro is high while the block is in reset. Outside the sweep the
  // tables take the training writes, whose enables are reset flops.
  logic                    init_active_q;
  logic                    init_done_q;
  logic [InitRowWidth-1:0] init_row_q;
  logic                    init_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b0;
      init_done_q   <= 1'b0;
      init_row_q    <= '0;
    end else if (init_active_q) begin
      init_row_q <= init_row_q + InitRowWidth'(1);
      if (init_last_o) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end else if (!init_done_q) begin
      init_active_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;
  assign init_last_o = init_active_q && (init_row_q == InitRowWidth'(InitRows - 1));
  assign init_idle   = !init_active_q;

  // BASE TABLE
  sav_tage_table #(
      .Rows   (BaseRows),
      .Width  (BaseRowWidth),
      .InitRow(BaseRowInit)
  ) u_base (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_idle),
      .init_row_i (init_row_q),
      .read_i     (base_read_i),
      .read_row_i (base_read_row_i),
      .row_o      (base_row_o),
      .write_i    (base_write_i),
      .write_row_i(base_write_row_i),
      .wdata_i    (base_wdata_i)
  );

  // TAGGED TABLES
  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_tagged
    sav_tage_table #(
        .Rows   (TaggedRows),
        .Width  (TaggedRowWidth),
        .InitRow(TaggedRowInit)
    ) u_table (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .init_done_i(init_idle),
        .init_row_i (init_row_q),
        .read_i     (tagged_read_i),
        .read_row_i (tagged_read_row_i[table_index]),
        .row_o      (tagged_row_o[table_index]),
        .write_i    (tagged_write_i[table_index]),
        .write_row_i(tagged_write_row_i[table_index]),
        .wdata_i    (tagged_wdata_i[table_index])
    );
  end

  // SC TABLES
  // The bias and GEHL tables are 3,072 bits each and go on macros to keep them out of the
  // flop area.
  sav_tage_table #(
      .Rows (ScRows),
      .Width(ScRowWidth)
  ) u_bias (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_idle),
      .init_row_i (init_row_q),
      .read_i     (sc_read_i),
      .read_row_i (bias_read_row_i),
      .row_o      (bias_row_o),
      .write_i    (bias_write_i),
      .write_row_i(bias_write_row_i),
      .wdata_i    (bias_wdata_i)
  );

  for (genvar gehl = 0; gehl < GehlTables; gehl++) begin : g_gehl
    sav_tage_table #(
        .Rows (ScRows),
        .Width(ScRowWidth)
    ) u_table (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .init_done_i(init_idle),
        .init_row_i (init_row_q),
        .read_i     (sc_read_i),
        .read_row_i (gehl_read_row_i[gehl]),
        .row_o      (gehl_row_o[gehl]),
        .write_i    (gehl_write_i[gehl]),
        .write_row_i(gehl_write_row_i[gehl]),
        .wdata_i    (gehl_wdata_i[gehl])
    );
  end

endmodule
