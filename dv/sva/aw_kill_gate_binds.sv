bind aw_risk_pipe aw_kill_gate_chk u_aw_kill_gate_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .kc_kill_global (kc_kill_global),
    .kc_kill_client (kc_kill_client),
    .kc_rp_inst_kill(kc_rp_inst_kill),
    .rp_dec_valid   (rp_dec_valid),
    .rp_dec_accept  (rp_dec_accept),
    .rp_dec_client  (rp_dec_client)
);
