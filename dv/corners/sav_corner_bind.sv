bind sav_btb sav_corner_btb_monitor u_corner_btb_monitor (
    .clk_i                  (clk_i),
    .write_valid_i          (bpu_btb_write_valid_i),
    .write_i                (bpu_btb_write_i),
    .write_ready_i          (btb_bpu_write_ready_o),
    .fifo_push_valid_i      (bpu_btb_fifo_push_valid_i),
    .fifo_push_start_i      (bpu_btb_fifo_push_start_i),
    .fifo_push_entry_i      (bpu_btb_fifo_push_entry_i),
    .fifo_push_target_page_i(bpu_btb_fifo_push_target_page_i)
);

bind sav_btb_wq sav_corner_wq_monitor u_corner_wq_monitor (
    .clk_i       (clk_i),
    .push_valid_i(push_valid_i),
    .push_set_i  (push_set_i),
    .push_tag_i  (push_tag_i),
    .push_drop_i (push_drop_o),
    .count_i     (int'(count_q))
);

// The BTB ways are the only users of this macro.
bind fakeram7_2048x39 sav_corner_way_monitor u_corner_way_monitor (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in)
);
