bind aw_kill_ctl aw_kill_mc_chk u_aw_kill_mc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_kill_valid (ctl_kill_valid),
    .ctl_rearm_valid(ctl_rearm_valid),
    .ctl_apb_write  (ctl_apb_write),
    .cfg_pin_scope  (cfg_pin_scope),
    .cfg_pin_target (cfg_pin_target),
    .rp_dec_valid   (rp_dec_valid),
    .kc_kill_room   (kc_kill_room),
    .kc_pin_room    (kc_pin_room),
    .kill_global    (kc_kill_global),
    .kill_client    (kc_kill_client),
    .kill_chan      (kc_kill_chan),
    .kc_mc_valid    (kc_mc_valid),
    .rp_mc_ready    (rp_mc_ready),
    .kc_mc_scope    (kc_mc_scope),
    .kc_mc_target   (kc_mc_target)
);
