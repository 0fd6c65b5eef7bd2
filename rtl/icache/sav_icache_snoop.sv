// Snoop channel: accepts AC requests, runs them through the lookup pipeline and answers on CR.
module sav_icache_snoop
  import sav_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // AC and CR
    input  logic       ace_icache_ac_valid_i,
    // AC protection is not needed by an instruction cache
    // verilator lint_off UNUSEDSIGNAL
    input  ace_ac_t    ace_icache_ac_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       icache_ace_ac_ready_o,
    output logic       icache_ace_cr_valid_o,
    output ace_cr_t    icache_ace_cr_o,
    input  logic       ace_icache_cr_ready_i,
    // lookup pipeline
    output logic       snoop_lookup_valid_o,
    output line_addr_t snoop_lookup_line_o,
    output logic       snoop_lookup_invalidate_o,
    input  logic       lookup_snoop_result_valid_i,
    input  logic       lookup_snoop_held_i,
    // events
    output logic       snoop_csr_snoop_o,
    output logic       snoop_csr_invalidate_o
);

  localparam int unsigned SpacingWidth = 2;
  localparam logic [SpacingWidth-1:0] SpacingCycles = 2'd3;  // one AC handshake every 4 cycles

  // READY ENABLE
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // OPERATION DECODE
  logic ac_fire;
  logic ac_invalidate;
  logic ac_report_shared;

  always_comb begin
    ac_invalidate    = 1'b0;
    ac_report_shared = 1'b0;
    unique case (ace_icache_ac_i.snoop)
      AcsnoopReadUnique, AcsnoopCleanInvalid, AcsnoopMakeInvalid: ac_invalidate = 1'b1;
      AcsnoopReadOnce, AcsnoopReadClean, AcsnoopReadNotSharedDirty, AcsnoopReadShared,
          AcsnoopCleanShared:
      ac_report_shared = 1'b1;
      default: ;
    endcase
  end

  // SNOOP STAGES
  logic                          issue_q;
  logic                          flight_q;
  line_addr_t                    line_q;
  logic                          invalidate_q;
  logic                          report_shared_q;
  logic                          cr_valid_q;
  ace_cr_t                       cr_q;
  logic       [SpacingWidth-1:0] spacing_q;

  assign icache_ace_ac_ready_o = enable_q && !issue_q && !flight_q && !cr_valid_q &&
      (spacing_q == '0);
  assign ac_fire = ace_icache_ac_valid_i && icache_ace_ac_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= 1'b0;
      flight_q  <= 1'b0;
      spacing_q <= '0;
    end else begin
      issue_q <= ac_fire;
      if (issue_q) begin
        flight_q <= 1'b1;
      end else if (lookup_snoop_result_valid_i) begin
        flight_q <= 1'b0;
      end
      if (ac_fire) begin
        spacing_q <= SpacingCycles;
      end else if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q          <= '0;
      invalidate_q    <= 1'b0;
      report_shared_q <= 1'b0;
    end else if (ac_fire) begin
      line_q          <= ace_icache_ac_i.addr[PaddrWidth-1:LineOffsetWidth];
      invalidate_q    <= ac_invalidate;
      report_shared_q <= ac_report_shared;
    end
  end

  assign snoop_lookup_valid_o      = issue_q;
  assign snoop_lookup_line_o       = line_q;
  assign snoop_lookup_invalidate_o = invalidate_q;

  // CR RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cr_valid_q <= 1'b0;
      cr_q       <= '0;
    end else if (lookup_snoop_result_valid_i) begin
      cr_valid_q                <= 1'b1;
      cr_q                      <= '0;
      cr_q.resp[CrrespIsShared] <= report_shared_q && lookup_snoop_held_i;
    end else if (ace_icache_cr_ready_i) begin
      cr_valid_q <= 1'b0;
    end
  end

  assign icache_ace_cr_valid_o  = cr_valid_q;
  assign icache_ace_cr_o        = cr_q;

  // EVENTS
  assign snoop_csr_snoop_o      = ac_fire;
  assign snoop_csr_invalidate_o = ac_fire && ac_invalidate;

endmodule
