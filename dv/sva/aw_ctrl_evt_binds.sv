bind aw_ctrl_evt aw_ctrl_evt_chk #(
    .N_PORT (N_PORT),
    .IDX_W  (AW_EVT_IDX_W),
    .DEPTH  (AW_EVT_DEPTH),
    .COUNT_W(COUNT_W)
) u_aw_ctrl_evt_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .evt_valid   (evt_valid),
    .capture     (capture),
    .port_valid  (port_valid),
    .pick        (pick),
    .rec_valid   (rec_valid),
    .rec_pop     (rec_pop),
    .wr_valid_s1 (wr_valid_s1),
    .ring_write  (ring_write),
    .ring_drop   (ring_drop),
    .count_q     (count_q),
    .wr_ptr_q    (wr_ptr_q),
    .rd_ptr_q    (rd_ptr_q),
    .pop_q       (pop_q),
    .head_valid_q(head_valid_q),
    .head_load_q (head_load_q),
    .reg_busy    (reg_busy)
);
