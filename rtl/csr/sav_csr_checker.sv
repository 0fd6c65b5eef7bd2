// Bound assertions for the APB completer and the configuration it drives.
module sav_csr_checker
  import sav_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           apb_csr_psel_i,
    input logic                           apb_csr_penable_i,
    input apb_req_t                       apb_csr_req_i,
    input logic        [ApbDataWidth-1:0] csr_apb_prdata_o,
    input logic                           csr_apb_pready_o,
    input logic                           csr_apb_pslverr_o,
    input sav_config_t                    csr_top_config_o
);

  logic access_done;

  assign access_done = apb_csr_psel_i && apb_csr_penable_i && csr_apb_pready_o;

  // READY IN RESET
  // Checked from the second sampled reset cycle, because a simulation that starts with the
  // reset already low applies it only at the first clock edge.
  logic reset_sampled_q = 1'b0;  // simulation-only helper, so it may start from a value

  always_ff @(posedge clk_i) begin
    reset_sampled_q <= !rst_ni;
  end

  assert property (@(posedge clk_i) !rst_ni && reset_sampled_q |-> !csr_apb_pready_o)
  else $error("csr: PREADY high in reset");

  assert property (@(posedge clk_i) rst_ni && !$past(rst_ni) |-> !csr_apb_pready_o)
  else $error("csr: PREADY high in the first cycle after reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_apb_pready_o |=> csr_apb_pready_o)
  else $error("csr: PREADY fell outside reset");

  // REQUESTER PROTOCOL
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_csr_psel_i && !apb_csr_penable_i |=> apb_csr_psel_i && apb_csr_penable_i)
  else $error("csr: setup phase not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_csr_psel_i && apb_csr_penable_i && !csr_apb_pready_o |=>
      apb_csr_psel_i && apb_csr_penable_i && $stable(
      apb_csr_req_i
  ))
  else $error("csr: access phase changed before PREADY");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_csr_psel_i && !apb_csr_penable_i |=> $stable(
      apb_csr_req_i
  ))
  else $error("csr: request changed between setup and access");

  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_csr_penable_i |-> apb_csr_psel_i)
  else $error("csr: PENABLE without PSEL");

  // COMPLETER RESPONSE
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_apb_pslverr_o |-> access_done)
  else $error("csr: PSLVERR outside a completing access");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_done && csr_apb_pslverr_o && !apb_csr_req_i.write |-> csr_apb_prdata_o == '0)
  else $error("csr: read data not zero on an error");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {csr_apb_pready_o, csr_apb_pslverr_o, csr_top_config_o}
  ))
  else $error("csr: unknown control output");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_done && !apb_csr_req_i.write |-> !$isunknown(
      csr_apb_prdata_o
  ))
  else $error("csr: unknown read data");

  // CONFIGURATION
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_top_config_o.throttle_depth <= ThrottleWidth'(ThrottleMax))
  else $error("csr: throttle depth above its maximum");

endmodule
