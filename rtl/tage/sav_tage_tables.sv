// Base, tagged and SC tables with the init sweep and the same-row read bypass.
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
  logic                    init_done_q;
  logic [InitRowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + InitRowWidth'(1);
      if (init_last_o) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;
  assign init_last_o = !init_done_q && (init_row_q == InitRowWidth'(InitRows - 1));

  // BASE TABLE
  logic                         base_ram_write;
  logic [BaseRowIndexWidth-1:0] base_ram_write_row;
  logic [     BaseRowWidth-1:0] base_ram_wdata;
  logic [     BaseRowWidth-1:0] base_ram_rdata;
  logic                         base_collision;
  logic                         base_forward_q;
  logic [     BaseRowWidth-1:0] base_forward_data_q;

  assign base_ram_write     = !init_done_q || base_write_i;
  assign base_ram_write_row = init_done_q ? base_write_row_i : init_row_q;
  assign base_ram_wdata     = init_done_q ? base_wdata_i : BaseRowInit;

  sav_ram_1r1w #(
      .Depth(BaseRows),
      .Width(BaseRowWidth)
  ) u_base_ram (
      .clk_i       (clk_i),
      .read_i      (base_read_i),
      .read_addr_i (base_read_row_i),
      .rdata_o     (base_ram_rdata),
      .write_i     (base_ram_write),
      .write_addr_i(base_ram_write_row),
      .wdata_i     (base_ram_wdata)
  );

  // A read of the row written in its own cycle is unknown at the macro, so the
  // write data is kept and returned instead.
  assign base_collision = base_read_i && base_ram_write && (base_read_row_i == base_ram_write_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_forward_q <= 1'b0;
    end else if (base_read_i) begin
      base_forward_q <= base_collision;
    end
  end

  always_ff @(posedge clk_i) begin
    if (base_collision) begin
      base_forward_data_q <= base_ram_wdata;
    end
  end

  assign base_row_o = base_forward_q ? base_forward_data_q : base_ram_rdata;

  // TAGGED TABLES
  for (genvar table_index = 0; table_index < TaggedTables; table_index++) begin : g_tagged
    logic                           ram_write;
    logic [TaggedRowIndexWidth-1:0] ram_write_row;
    logic [     TaggedRowWidth-1:0] ram_wdata;
    logic [     TaggedRowWidth-1:0] ram_rdata;
    logic                           collision;
    logic                           forward_q;
    logic [     TaggedRowWidth-1:0] forward_data_q;

    // The sweep covers 128 rows, so a smaller table takes only the first ones.
    assign ram_write = init_done_q ? tagged_write_i[table_index] : (32'(init_row_q) < TaggedRows);
    assign ram_write_row = init_done_q ? tagged_write_row_i[table_index] :
        TaggedRowIndexWidth'(init_row_q);
    assign ram_wdata = init_done_q ? tagged_wdata_i[table_index] : TaggedRowInit;

    sav_ram_1r1w #(
        .Depth     (TaggedRows),
        .Width     (TaggedRowWidth),
        .ForceMacro(1'b1)
    ) u_ram (
        .clk_i       (clk_i),
        .read_i      (tagged_read_i),
        .read_addr_i (tagged_read_row_i[table_index]),
        .rdata_o     (ram_rdata),
        .write_i     (ram_write),
        .write_addr_i(ram_write_row),
        .wdata_i     (ram_wdata)
    );

    assign collision = tagged_read_i && ram_write &&
        (tagged_read_row_i[table_index] == ram_write_row);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_q <= 1'b0;
      end else if (tagged_read_i) begin
        forward_q <= collision;
      end
    end

    always_ff @(posedge clk_i) begin
      if (collision) begin
        forward_data_q <= ram_wdata;
      end
    end

    assign tagged_row_o[table_index] = forward_q ? forward_data_q : ram_rdata;
  end

  // BIAS TABLE
  logic                       bias_ram_write;
  logic [ScRowIndexWidth-1:0] bias_ram_write_row;
  logic [     ScRowWidth-1:0] bias_ram_wdata;
  logic [     ScRowWidth-1:0] bias_ram_rdata;
  logic                       bias_collision;
  logic                       bias_forward_q;
  logic [     ScRowWidth-1:0] bias_forward_data_q;

  assign bias_ram_write = init_done_q ? bias_write_i : (32'(init_row_q) < ScRows);
  assign bias_ram_write_row = init_done_q ? bias_write_row_i : ScRowIndexWidth'(init_row_q);
  assign bias_ram_wdata = init_done_q ? bias_wdata_i : '0;

  // The SC tables are 3,072 bits each and go on macros to keep them out of
  // the flop area.
  sav_ram_1r1w #(
      .Depth     (ScRows),
      .Width     (ScRowWidth),
      .ForceMacro(1'b1)
  ) u_bias_ram (
      .clk_i       (clk_i),
      .read_i      (sc_read_i),
      .read_addr_i (bias_read_row_i),
      .rdata_o     (bias_ram_rdata),
      .write_i     (bias_ram_write),
      .write_addr_i(bias_ram_write_row),
      .wdata_i     (bias_ram_wdata)
  );

  assign bias_collision = sc_read_i && bias_ram_write && (bias_read_row_i == bias_ram_write_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bias_forward_q <= 1'b0;
    end else if (sc_read_i) begin
      bias_forward_q <= bias_collision;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bias_collision) begin
      bias_forward_data_q <= bias_ram_wdata;
    end
  end

  assign bias_row_o = bias_forward_q ? bias_forward_data_q : bias_ram_rdata;

  // GEHL TABLES
  for (genvar gehl = 0; gehl < GehlTables; gehl++) begin : g_gehl
    logic                       ram_write;
    logic [ScRowIndexWidth-1:0] ram_write_row;
    logic [     ScRowWidth-1:0] ram_wdata;
    logic [     ScRowWidth-1:0] ram_rdata;
    logic                       collision;
    logic                       forward_q;
    logic [     ScRowWidth-1:0] forward_data_q;

    assign ram_write = init_done_q ? gehl_write_i[gehl] : (32'(init_row_q) < ScRows);
    assign ram_write_row = init_done_q ? gehl_write_row_i[gehl] : ScRowIndexWidth'(init_row_q);
    assign ram_wdata = init_done_q ? gehl_wdata_i[gehl] : '0;

    sav_ram_1r1w #(
        .Depth     (ScRows),
        .Width     (ScRowWidth),
        .ForceMacro(1'b1)
    ) u_ram (
        .clk_i       (clk_i),
        .read_i      (sc_read_i),
        .read_addr_i (gehl_read_row_i[gehl]),
        .rdata_o     (ram_rdata),
        .write_i     (ram_write),
        .write_addr_i(ram_write_row),
        .wdata_i     (ram_wdata)
    );

    assign collision = sc_read_i && ram_write && (gehl_read_row_i[gehl] == ram_write_row);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_q <= 1'b0;
      end else if (sc_read_i) begin
        forward_q <= collision;
      end
    end

    always_ff @(posedge clk_i) begin
      if (collision) begin
        forward_data_q <= ram_wdata;
      end
    end

    assign gehl_row_o[gehl] = forward_q ? forward_data_q : ram_rdata;
  end

endmodule
