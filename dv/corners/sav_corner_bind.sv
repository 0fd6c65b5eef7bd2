bind sav_btb sav_corner_btb_monitor u_corner_btb_monitor (
    .clk_i        (clk_i),
    .write_valid_i(bpu_btb_write_valid_i),
    .write_i      (bpu_btb_write_i),
    .write_ready_i(btb_bpu_write_ready_o)
);
