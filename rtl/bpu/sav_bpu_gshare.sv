// gshare counter table on 1R1W macros, one 32-counter row per access.
module sav_bpu_gshare
  import sav_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    output logic                           init_done_o,
    // prediction read, row out one cycle later
    input  logic                           read_i,
    input  logic [GshareRowIndexWidth-1:0] read_row_i,
    output logic [     GshareRowWidth-1:0] read_data_o,
    // training write
    input  logic                           write_i,
    input  logic [GshareRowIndexWidth-1:0] write_row_i,
    input  logic [     GshareRowWidth-1:0] write_data_i
);

  localparam logic [GshareRowWidth-1:0] WeaklyNotTaken = {GshareRowCounters{2'b01}};

  // INIT SWEEP
  logic                           sweep_done_q;
  logic [GshareRowIndexWidth-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_row_q  <= '0;
    end else if (!sweep_done_q) begin
      sweep_row_q <= sweep_row_q + GshareRowIndexWidth'(1);
      if (sweep_row_q == GshareRowIndexWidth'(GshareRows - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = sweep_done_q;

  // TABLE
  logic                           ram_write;
  logic [GshareRowIndexWidth-1:0] ram_write_row;
  logic [     GshareRowWidth-1:0] ram_wdata;

  assign ram_write     = !sweep_done_q || write_i;
  assign ram_write_row = sweep_done_q ? write_row_i : sweep_row_q;
  assign ram_wdata     = sweep_done_q ? write_data_i : WeaklyNotTaken;

  sav_ram_1r1w_forward #(
      .Depth(GshareRows),
      .Width(GshareRowWidth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read_i),
      .read_addr_i (read_row_i),
      .rdata_o     (read_data_o),
      .write_i     (ram_write),
      .write_addr_i(ram_write_row),
      .wdata_i     (ram_wdata)
  );

endmodule
