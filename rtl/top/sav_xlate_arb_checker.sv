// Port and answer-order assertions for the translation arbiter.
module sav_xlate_arb_checker
  import sav_pkg::*;
#(
    parameter int unsigned Outstanding = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             be_arb_redirect_valid_i,
    input logic             arb_fetch_resp_valid_o,
    input logic             arb_bpu_resp_valid_o,
    input logic             arb_pfe_resp_valid_o,
    input logic             arb_mmu_req_valid_o,
    input xlate_req_t       arb_mmu_req_o,
    input logic             mmu_arb_req_ready_i,
    input logic             mmu_arb_resp_valid_i,
    input logic       [1:0] offer_client
);

  localparam int unsigned CountWidth = $clog2(Outstanding + 1);

  // HELPER STATE
  // Requests taken by the MMU and not yet answered, from the port only.
  logic [CountWidth-1:0] outstanding_q;
  logic                  accept;
  logic                  answer;

  assign accept = arb_mmu_req_valid_o && mmu_arb_req_ready_i;
  assign answer = mmu_arb_resp_valid_i && (outstanding_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountWidth'(accept) - CountWidth'(answer);
    end
  end

  // PORT REQUEST
  // The client is part of the request, because two clients can ask for one page.
  logic [$bits(offer_client)+$bits(xlate_req_t)-1:0] offer;

  assign offer = {offer_client, arb_mmu_req_o};

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_mmu_req_valid_o && !mmu_arb_req_ready_i && !be_arb_redirect_valid_i
      |=> arb_mmu_req_valid_o && $stable(
      offer
  ))
  else $error("xlate_arb: request withdrawn or changed before the MMU took it");

  // OUTSTANDING LIMIT
  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_mmu_req_valid_o |-> outstanding_q < CountWidth'(Outstanding))
  else $error("xlate_arb: request offered with %0d answers outstanding", outstanding_q);

  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mmu_arb_resp_valid_i |-> outstanding_q != '0)
  else $error("xlate_arb: MMU answer with no request outstanding");

  // ANSWER ROUTING
  a_one_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {arb_fetch_resp_valid_o, arb_bpu_resp_valid_o, arb_pfe_resp_valid_o}
  ));

  a_answer_from_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_fetch_resp_valid_o || arb_bpu_resp_valid_o || arb_pfe_resp_valid_o
      |-> mmu_arb_resp_valid_i);

endmodule
