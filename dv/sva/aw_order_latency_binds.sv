bind aw_ptr_top aw_order_latency_chk u_aw_order_latency_chk (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .s_ord_tvalid(s_ord_tvalid),
    .s_ord_tready(s_ord_tready),
    .s_ord_tlast (s_ord_tlast),
    .m_me_tvalid (m_me_tvalid),
    .m_me_tready (m_me_tready),
    .m_me_tlast  (m_me_tlast),
    .m_ses_tvalid(m_ses_tvalid),
    .m_ses_tready(m_ses_tready),
    .m_ses_tlast (m_ses_tlast)
);
