bind aw_ptr_top aw_gls_known_chk u_known_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_fa_tready(s_fa_tready),
    .s_fb_tready(s_fb_tready),
    .s_rr_tready(s_rr_tready),
    .s_ord_tready(s_ord_tready),
    .s_exe_tready(s_exe_tready),
    .m_me_tvalid(m_me_tvalid),
    .m_ses_tvalid(m_ses_tvalid),
    .m_rtx_tvalid(m_rtx_tvalid),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq)
);
