bind aw_kill_ctl aw_kill_clear_chk u_aw_kill_clear_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sys_ready       (sys_ready),
    .ctl_kill_valid  (ctl_kill_valid),
    .ctl_rearm_valid (ctl_rearm_valid),
    .ctl_rearm_scope (ctl_rearm_scope),
    .ctl_rearm_target(ctl_rearm_target),
    .ctl_apb_write   (ctl_apb_write),
    .kill_global     (kc_kill_global),
    .kill_client     (kc_kill_client),
    .kill_chan       (kc_kill_chan)
);
