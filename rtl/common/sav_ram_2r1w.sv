// Two-read one-write line store with reads in the cycle of their address, held in flops.
module sav_ram_2r1w #(
    parameter  int unsigned Depth     = 16,
    parameter  int unsigned Parts     = 2,
    parameter  int unsigned PartWidth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                                clk_i,
    input  logic                                write_i,
    input  logic [AddrWidth-1:0]                write_addr_i,
    input  logic [    Parts-1:0]                write_parts_i,
    input  logic [    Parts-1:0][PartWidth-1:0] wdata_i,
    input  logic [AddrWidth-1:0]                read_a_addr_i,
    output logic [    Parts-1:0][PartWidth-1:0] rdata_a_o,
    input  logic [AddrWidth-1:0]                read_b_addr_i,
    output logic [    Parts-1:0][PartWidth-1:0] rdata_b_o
);

  // Both reads are used in the cycle of their address and each may meet a
  // write, which no ASAP7 macro offers, so the rows stay in flops. Each row
  // is its own register with a decoded enable, so synthesis never infers a
  // memory from it.
  logic [Depth-1:0][Parts-1:0][PartWidth-1:0] rows;

  for (genvar row = 0; row < Depth; row++) begin : g_row
    for (genvar part = 0; part < Parts; part++) begin : g_part
      logic                 write_enable;
      logic [PartWidth-1:0] data_q;

      assign write_enable = write_i && write_parts_i[part] && (write_addr_i == AddrWidth'(row));

      always_ff @(posedge clk_i) begin
        if (write_enable) begin
          data_q <= wdata_i[part];
        end
      end

      assign rows[row][part] = data_q;
    end
  end

  assign rdata_a_o = rows[read_a_addr_i];
  assign rdata_b_o = rows[read_b_addr_i];

endmodule
