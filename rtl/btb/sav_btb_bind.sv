// Binds the BTB checker.
bind sav_btb sav_btb_checker u_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done_i   (btb_bpu_init_done_o),
    .lookup_ready_i(btb_bpu_lookup_ready_o),
    .lookup_fire_i (lookup_fire),
    .head_read_i   (head_read),
    .ram_write_i   (ram_write),
    .queue_valid_i (u_wq.valid_q),
    .queue_set_i   (u_wq.set_q),
    .queue_tag_i   (u_wq.tag_q),
    .fifo_valid_i  (fifo_valid_q),
    .fifo_start_i  (fifo_start_q)
);
