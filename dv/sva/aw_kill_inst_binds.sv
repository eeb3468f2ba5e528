bind aw_kill_map aw_kill_inst_chk #(
    .N_INST (N_INST),
    .Q_DEPTH(Q_DEPTH),
    .Q_CNT_W(Q_CNT_W)
) u_aw_kill_inst_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .map_init_done  (map_init_done),
    .op_valid       (op_valid),
    .op_kind        (op_kind),
    .op_inst        (op_inst),
    .pin_op_valid   (pin_op_valid),
    .pin_op_inst    (pin_op_inst),
    .map_count      (map_count),
    .q_count        (q_count_q),
    .q_valid        (q_valid_q),
    .rmw_busy       (rmw_state_q != RMW_IDLE),
    .rp_kc_rd_valid (rp_kc_rd_valid),
    .rp_kc_rd_inst  (rp_kc_rd_inst),
    .kc_rp_inst_kill(kc_rp_inst_kill)
);
