bind aw_stale_wd aw_stale_wd_chk u_aw_stale_wd_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ptp_time        (ptp_time),
    .cfg_line_timeout(cfg_line_timeout),
    .seq_ev_valid    (seq_ev_valid),
    .seq_ev_line     (seq_ev_line),
    .seq_ev_chan     (seq_ev_chan),
    .seq_ev_time     (seq_ev_time),
    .wd_dark         (wd_dark),
    .wd_open         (wd_open),
    .wd_since        (wd_since)
);
