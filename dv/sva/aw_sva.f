dv/sva/aw_axis_chk.sv
dv/sva/aw_ctrl_chk.sv
dv/sva/aw_ctrl_evt_chk.sv
dv/sva/aw_feed_arb_chk.sv
dv/sva/aw_feed_arb_in_chk.sv
dv/sva/aw_feed_arb_hole_chk.sv
dv/sva/aw_feed_arb_judge_chk.sv
dv/sva/aw_feed_arb_claim_chk.sv
dv/sva/aw_feed_arb_walk_chk.sv
dv/sva/aw_feed_arb_park_chk.sv
dv/sva/aw_feed_seq_chk.sv
dv/sva/aw_fifo_chk.sv
dv/sva/aw_gap_evt_chk.sv
dv/sva/aw_gap_epoch_chk.sv
dv/sva/aw_gap_slots_chk.sv
dv/sva/aw_gap_rec_chk.sv
dv/sva/aw_gap_request_chk.sv
dv/sva/aw_inst_tbl_chk.sv
dv/sva/aw_kill_ctl_chk.sv
dv/sva/aw_kill_clear_chk.sv
dv/sva/aw_kill_rearm_chk.sv
dv/sva/aw_kill_inst_chk.sv
dv/sva/aw_kill_pin_chk.sv
dv/sva/aw_kill_mc_chk.sv
dv/sva/aw_kill_gate_chk.sv
dv/sva/aw_line_rx_chk.sv
dv/sva/aw_msg_dec_chk.sv
dv/sva/aw_ord_parse_chk.sv
dv/sva/aw_pkt_buf_chk.sv
dv/sva/aw_risk_pipe_chk.sv
dv/sva/aw_order_latency_chk.sv
dv/sva/aw_credit_expo_chk.sv
dv/sva/aw_credit_limit_chk.sv
dv/sva/aw_credit_ledger_chk.sv
dv/sva/aw_exe_parse_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_stale_wd_chk.sv
dv/sva/aw_stale_wd_hole_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_ctrl_binds.sv
dv/sva/aw_ctrl_evt_binds.sv
dv/sva/aw_feed_seq_binds.sv
dv/sva/aw_gap_binds.sv
dv/sva/aw_gap_slots_binds.sv
dv/sva/aw_line_rx_binds.sv
dv/sva/aw_order_binds.sv
dv/sva/aw_credit_limit_binds.sv
dv/sva/aw_credit_ledger_binds.sv
dv/sva/aw_kill_binds.sv
dv/sva/aw_kill_clear_binds.sv
dv/sva/aw_kill_rearm_binds.sv
dv/sva/aw_kill_inst_binds.sv
dv/sva/aw_kill_pin_binds.sv
dv/sva/aw_kill_mc_binds.sv
dv/sva/aw_kill_gate_binds.sv
dv/sva/aw_pkt_buf_binds.sv
dv/sva/aw_stale_wd_binds.sv
dv/sva/aw_tbl_binds.sv
dv/sva/aw_order_latency_binds.sv
