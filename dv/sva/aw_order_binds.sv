bind aw_ord_parse aw_ord_parse_chk u_aw_ord_parse_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sys_ready       (sys_ready),
    .s_tvalid        (s_tvalid),
    .s_tready        (s_tready),
    .s_tlast         (s_tlast),
    .bad_length      (bad_length),
    .rp_ord_room     (rp_ord_room),
    .rp_hold_slot    (rp_hold_slot),
    .skip_now        (skip_now),
    .op_ord_valid    (op_ord_valid),
    .op_ord_malformed(op_ord_malformed)
);

bind aw_risk_pipe aw_risk_pipe_chk u_aw_risk_pipe_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sys_ready       (sys_ready),
    .op_ord_valid    (op_ord_valid),
    .op_ord_malformed(op_ord_malformed),
    .rp_tbl_rd_valid (rp_tbl_rd_valid),
    .rp_kc_rd_valid  (rp_kc_rd_valid),
    .rp_dec_valid    (rp_dec_valid),
    .rp_dec_accept   (rp_dec_accept),
    .rp_dec_reason   (rp_dec_reason),
    .kc_mc_valid     (kc_mc_valid),
    .rp_mc_ready     (rp_mc_ready),
    .rp_hold_slot    (rp_hold_slot),
    .order_me_push   (u_out.order_me_push),
    .me_in_valid     (u_out.me_in_valid),
    .me_in_ready     (u_out.me_in_ready),
    .ses_in_valid    (u_out.ses_in_valid),
    .ses_in_ready    (u_out.ses_in_ready),
    .m_me_tvalid     (m_me_tvalid),
    .m_ses_tvalid    (m_ses_tvalid)
);

bind aw_risk_pipe aw_axis_chk #(
    .PAYLOAD_WIDTH(73)
) u_aw_me_axis_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .tvalid (m_me_tvalid),
    .tready (m_me_tready),
    .payload({m_me_tdata, m_me_tkeep, m_me_tlast})
);

bind aw_risk_pipe aw_axis_chk #(
    .PAYLOAD_WIDTH(79)
) u_aw_ses_axis_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .tvalid (m_ses_tvalid),
    .tready (m_ses_tready),
    .payload({m_ses_tdata, m_ses_tkeep, m_ses_tlast, m_ses_tuser})
);

bind aw_credit_expo aw_credit_expo_chk u_aw_credit_expo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .res_valid_q   (res_valid_q),
    .slot0_valid   (slot_valid_q[0]),
    .slot1_valid   (slot_valid_q[1]),
    .ep_rel_valid  (ep_rel_valid),
    .head_valid    (head_valid),
    .head_age      (head_age),
    .rel_go        (rel_go),
    .rel_write     (rel_write),
    .res_write     (res_write),
    .rel_valid_s1  (rel_valid_s1),
    .rp_expo_valid (rp_expo_valid),
    .head_expo     (rel_expo),
    .expo_at_head  (expo_q[head_client]),
    .head_amount   (head_amount),
    .amount_at_head(slot_valid_q[0] ? slot_amount_q[0] : ep_rel_amount),
    .pre_hit       (pre_rel_hit || pre_res_hit),
    .res_expo      (res_expo),
    .expo_at_res   (expo_q[res_client_q[10]])
);

bind aw_risk_pipe aw_exe_parse_chk u_aw_exe_parse_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sys_ready       (sys_ready),
    .s_exe_tready    (s_exe_tready),
    .ep_rel_valid    (ep_rel_valid),
    .ep_bad_valid    (ep_bad_valid),
    .bad_evt_in_ready(bad_evt_in_ready),
    .ex_refuse_valid (ex_refuse_valid),
    .rp_evt_valid    (rp_evt_valid)
);
