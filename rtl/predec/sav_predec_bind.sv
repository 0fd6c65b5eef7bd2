// Binds the predecoder checker (simulation file list only).
bind sav_predec sav_predec_checker u_predec_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .bpu_predec_valid_i(bpu_predec_valid_i),
    .bpu_predec_chunk_i(bpu_predec_chunk_i),
    .predec_bpu_valid_o(predec_bpu_valid_o),
    .predec_bpu_line_o (predec_bpu_line_o)
);
