bind aw_ctrl aw_ctrl_chk #(
    .INST_W(INST_W)
) u_aw_ctrl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pready           (pready),
    .pslverr          (pslverr),
    .prdata           (prdata),
    .irq              (irq),
    .pb_init_done     (pb_init_done),
    .seq_init_done    (seq_init_done),
    .tbl_init_done    (tbl_init_done),
    .kc_init_done     (kc_init_done),
    .sys_ready        (sys_ready),
    .ctl_tbl_req_valid(ctl_tbl_req_valid),
    .tbl_ctl_req_ready(tbl_ctl_req_ready),
    .ctl_tbl_cmd      (ctl_tbl_cmd),
    .ctl_tbl_addr     (ctl_tbl_addr),
    .ctl_tbl_chan     (ctl_tbl_chan),
    .ctl_tbl_class    (ctl_tbl_class),
    .ctl_kill_valid   (ctl_kill_valid),
    .ctl_rearm_valid  (ctl_rearm_valid),
    .ctl_apb_write    (ctl_apb_write),
    .ctl_kq_req       (ctl_kq_req)
);
