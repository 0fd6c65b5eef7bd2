// Translation-port arbiter for fetch, walk and prefetch with redirect epochs.
module sav_xlate_arb
  import sav_pkg::*;
#(
    parameter int unsigned Outstanding = 4
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        be_arb_redirect_valid_i,
    input  logic        fetch_arb_resteer_valid_i,
    // fetch, walk, prefetch
    input  logic        fetch_arb_req_valid_i,
    input  xlate_req_t  fetch_arb_req_i,
    output logic        arb_fetch_req_ready_o,
    output logic        arb_fetch_resp_valid_o,
    input  logic        bpu_arb_req_valid_i,
    input  xlate_req_t  bpu_arb_req_i,
    output logic        arb_bpu_req_ready_o,
    output logic        arb_bpu_resp_valid_o,
    input  logic        pfe_arb_req_valid_i,
    input  xlate_req_t  pfe_arb_req_i,
    output logic        arb_pfe_req_ready_o,
    output logic        arb_pfe_resp_valid_o,
    output xlate_resp_t arb_client_resp_o,
    output logic        arb_pfe_demand_valid_o,     // answer to fetch or walk, seen by prefetch
    output vpn_t        arb_pfe_demand_vpn_o,
    // MMU
    output logic        arb_mmu_req_valid_o,
    output xlate_req_t  arb_mmu_req_o,
    input  logic        mmu_arb_req_ready_i,
    input  logic        mmu_arb_resp_valid_i,
    input  xlate_resp_t mmu_arb_resp_i
);

  // A redirect or a resteer makes the answers in flight stale.
  logic flush;

  assign flush = be_arb_redirect_valid_i || fetch_arb_resteer_valid_i;

  localparam int unsigned PtrWidth = $clog2(Outstanding);

  typedef enum logic [1:0] {
    CLIENT_FETCH = 2'd0,
    CLIENT_WALK  = 2'd1,
    CLIENT_PFE   = 2'd2
  } client_e;

  typedef struct packed {
    client_e client;
    vpn_t    vpn;
    logic    stale;
  } pending_t;

  pending_t   [Outstanding-1:0] pending_q;
  logic       [   PtrWidth-1:0] head_q;
  logic       [   PtrWidth-1:0] tail_q;
  logic       [     PtrWidth:0] count_q;
  logic                         full;
  logic                         push;
  logic                         pop;
  client_e                      grant;
  xlate_req_t                   granted_req;

  // held offer
  logic                         held_valid_q;
  client_e                      held_client_q;
  xlate_req_t                   held_req_q;
  logic                         held_stale_q;
  client_e                      offer_client;
  logic                         offer_stale;

  // REQUEST SELECTION
  // The arbiter takes a client's request whenever nothing is held and an
  // answer slot is free, so the client readies leave flops except for the
  // priority gates, and a client that drops its request later cannot reach
  // the port.
  assign full = (count_q == (PtrWidth + 1)'(Outstanding));

  always_comb begin
    grant       = CLIENT_PFE;
    granted_req = pfe_arb_req_i;
    if (fetch_arb_req_valid_i) begin
      grant       = CLIENT_FETCH;
      granted_req = fetch_arb_req_i;
    end else if (bpu_arb_req_valid_i) begin
      grant       = CLIENT_WALK;
      granted_req = bpu_arb_req_i;
    end
  end

  assign arb_fetch_req_ready_o = !held_valid_q && !full;
  assign arb_bpu_req_ready_o = !held_valid_q && !full && !fetch_arb_req_valid_i;
  assign arb_pfe_req_ready_o = !held_valid_q && !full && !fetch_arb_req_valid_i &&
                               !bpu_arb_req_valid_i;

  // PORT
  // A held request was offered with an answer slot free, and only answers
  // arrive while it waits, so it needs no full gate.
  assign arb_mmu_req_valid_o = held_valid_q || (!full && (fetch_arb_req_valid_i ||
                                                          bpu_arb_req_valid_i ||
                                                          pfe_arb_req_valid_i));
  assign arb_mmu_req_o = held_valid_q ? held_req_q : granted_req;
  assign offer_client = held_valid_q ? held_client_q : grant;
  assign offer_stale = held_valid_q && held_stale_q;
  assign push = arb_mmu_req_valid_o && mmu_arb_req_ready_i;

  // HELD OFFER
  // An offer that the MMU does not take stays at the port until it does. The
  // only withdrawal is in the cycle after a redirect. A resteer keeps the
  // offer and marks its answer stale.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_stale_q <= 1'b0;
    end else begin
      held_valid_q <= arb_mmu_req_valid_o && !mmu_arb_req_ready_i && !be_arb_redirect_valid_i;
      held_stale_q <= offer_stale || flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!held_valid_q) begin
      held_client_q <= grant;
      held_req_q    <= granted_req;
    end
  end

  // PENDING ORDER
  assign pop = mmu_arb_resp_valid_i && (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == PtrWidth'(Outstanding - 1)) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == PtrWidth'(Outstanding - 1)) ? '0 : head_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int slot = 0; slot < Outstanding; slot++) begin
        if (flush) begin
          pending_q[slot].stale <= 1'b1;
        end
      end
      if (push) begin
        pending_q[tail_q] <= '{
            client: offer_client,
            vpn: arb_mmu_req_o.vpn,
            stale: offer_stale || flush
        };
      end
    end
  end

  // RESPONSE ROUTING
  assign arb_client_resp_o = mmu_arb_resp_i;
  assign arb_fetch_resp_valid_o = pop && !pending_q[head_q].stale &&
                                  (pending_q[head_q].client == CLIENT_FETCH);
  assign arb_bpu_resp_valid_o = pop && !pending_q[head_q].stale &&
                                (pending_q[head_q].client == CLIENT_WALK);
  assign arb_pfe_resp_valid_o = pop && !pending_q[head_q].stale &&
                                (pending_q[head_q].client == CLIENT_PFE);

  // DEMAND ANSWERS FOR PREFETCH
  assign arb_pfe_demand_valid_o = arb_fetch_resp_valid_o || arb_bpu_resp_valid_o;
  assign arb_pfe_demand_vpn_o = pending_q[head_q].vpn;

endmodule
