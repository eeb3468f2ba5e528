bind aw_line_rx aw_line_rx_chk #(
    .BUF_CELLS(BUF_CELLS),
    .CELL_W   (CELL_W),
    .LATENCY  (AW_RX_DESC_LATENCY)
) u_aw_line_rx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sys_ready       (sys_ready),
    .s_tvalid        (s_tvalid),
    .s_tready        (s_tready),
    .s_tlast         (s_tlast),
    .pb_rx_free_valid(pb_rx_free_valid),
    .pb_rx_free_cell (pb_rx_free_cell),
    .rx_free_take    (rx_free_take),
    .rx_cw_valid     (rx_cw_valid),
    .rx_cw_cell      (rx_cw_cell),
    .rx_cw_link      (rx_cw_link),
    .rx_cw_prev      (rx_cw_prev),
    .rx_desc_valid   (rx_desc_valid),
    .rx_desc_mcnt    (rx_desc_mcnt),
    .rx_desc_first   (rx_desc_first),
    .rx_desc_last    (rx_desc_last),
    .rx_drop_valid   (rx_drop_valid),
    .rx_drop_cause   (rx_drop_cause),
    .rx_drop_free    (rx_drop_free),
    .rx_drop_first   (rx_drop_first),
    .rx_drop_last    (rx_drop_last),
    .rx_frame        (rx_frame)
);
