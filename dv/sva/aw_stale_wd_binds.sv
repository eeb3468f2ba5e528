bind aw_stale_wd aw_stale_wd_chk u_aw_stale_wd_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ptp_time        (ptp_time),
    .cfg_line_timeout(cfg_line_timeout),
    .rx_desc_valid   (rx_desc_valid),
    .rx_desc_chan    (rx_desc_chan),
    .rx_desc_time    (rx_desc_time),
    .seq_rsy_pend    (seq_rsy_pend),
    .hev_push        (hev_valid_s1),
    .hev_room        (hev_in_ready),
    .upd_valid       (upd_valid),
    .upd_head_valid  (upd_head_valid),
    .upd_f0_valid    (upd_e_valid[0]),
    .wd_dark         (wd_dark),
    .wd_open         (wd_open),
    .wd_since        (wd_since),
    .wd_evt_valid    (wd_evt_valid),
    .wd_evt_code     (wd_evt_code)
);

bind aw_stale_wd_hole aw_stale_wd_hole_chk u_aw_stale_wd_hole_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .op_s3        (op_s3),
    .hop_free_s3  (hop_free_s3),
    .base_valid_s3(base_valid_s3),
    .base_slot_s3 (base_slot_s3),
    .s_valid      (s_valid),
    .s_open       (s_open),
    .s_member     (s_member),
    .hit          (hit),
    .chan_busy    (chan_busy),
    .ev_valid     (ev_valid),
    .ev_ready     (ev_ready),
    .ev_chan      (ev_chan)
);
