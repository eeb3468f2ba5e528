bind aw_kill_ctl aw_kill_rearm_chk #(
    .N_INST(N_INST)
) u_aw_kill_rearm_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sys_ready       (sys_ready),
    .kc_init_done    (kc_init_done),
    .ctl_rearm_valid (ctl_rearm_valid),
    .ctl_rearm_scope (ctl_rearm_scope),
    .ctl_rearm_target(ctl_rearm_target),
    .ctl_apb_write   (ctl_apb_write),
    .pin_level       (pin_level),
    .cfg_pin_scope   (cfg_pin_scope),
    .cfg_pin_target  (cfg_pin_target),
    .map_rearm       (q_push && (q_push_kind == OP_REARM)),
    .map_inst        (q_push_inst),
    .kill_global     (kc_kill_global),
    .kill_client     (kc_kill_client),
    .kill_chan       (kc_kill_chan)
);
