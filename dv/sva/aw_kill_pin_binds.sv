bind aw_kill_ctl aw_kill_pin_chk #(
    .N_INST(N_INST)
) u_aw_kill_pin_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sys_ready     (sys_ready),
    .kill_pin      (kill_pin),
    .cfg_pin_scope (cfg_pin_scope),
    .cfg_pin_target(cfg_pin_target),
    .kill_global   (kc_kill_global),
    .kill_client   (kc_kill_client),
    .kill_chan     (kc_kill_chan),
    .pin_scope     (pin_scope_all),
    .pin_target    (pin_target_all),
    .inst_sent     (u_pin.inst_sent_q)
);
