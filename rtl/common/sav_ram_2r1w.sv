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
  // write, which no ASAP7 macro offers, so the rows stay in flops.
  logic [Parts-1:0][PartWidth-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < Parts; part++) begin
      if (write_i && write_parts_i[part]) begin
        mem_q[write_addr_i][part] <= wdata_i[part];
      end
    end
  end

  assign rdata_a_o = mem_q[read_a_addr_i];
  assign rdata_b_o = mem_q[read_b_addr_i];

endmodule
