// Binds the fetch checker into every sav_fetch instance.
bind sav_fetch sav_fetch_checker #(
    .SlotCount (SlotCount),
    .BlockSlots(BlockSlots)
) u_sav_fetch_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .be_fetch_redirect_valid_i(be_fetch_redirect_valid_i),
    .ftq_fetch_valid_i        (ftq_fetch_valid_i),
    .ftq_fetch_entry_i        (ftq_fetch_entry_i),
    .fetch_bpu_resteer_valid_o(fetch_bpu_resteer_valid_o),
    .fetch_xlate_req_valid_o  (fetch_xlate_req_valid_o),
    .fetch_xlate_req_o        (fetch_xlate_req_o),
    .xlate_fetch_req_ready_i  (xlate_fetch_req_ready_i),
    .xlate_pending_q          (xlate_pending_q),
    .fetch_icache_req_valid_o (fetch_icache_req_valid_o),
    .icache_fetch_resp_valid_i(icache_fetch_resp_valid_i),
    .fetch_icache_kill_o      (fetch_icache_kill_o),
    .fetch_dec_valid_o        (fetch_dec_valid_o),
    .fetch_dec_packet_o       (fetch_dec_packet_o),
    .dec_fetch_ready_i        (dec_fetch_ready_i),
    .slot_count_q             (slot_count_q),
    .slot_filled_q            (slot_filled_q),
    .response_pointer_q       (response_pointer_q),
    .block_push               (block_push),
    .block_count_q            (block_count_q)
);
