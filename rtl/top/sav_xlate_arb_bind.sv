// Binds the translation arbiter checker into every sav_xlate_arb instance.
bind sav_xlate_arb sav_xlate_arb_checker #(
    .Outstanding(Outstanding)
) u_sav_xlate_arb_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .be_arb_redirect_valid_i(be_arb_redirect_valid_i),
    .arb_fetch_resp_valid_o (arb_fetch_resp_valid_o),
    .arb_bpu_resp_valid_o   (arb_bpu_resp_valid_o),
    .arb_pfe_resp_valid_o   (arb_pfe_resp_valid_o),
    .arb_mmu_req_valid_o    (arb_mmu_req_valid_o),
    .arb_mmu_req_o          (arb_mmu_req_o),
    .mmu_arb_req_ready_i    (mmu_arb_req_ready_i),
    .mmu_arb_resp_valid_i   (mmu_arb_resp_valid_i),
    .offer_client           (offer_client)
);
