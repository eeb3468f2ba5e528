+incdir+rtl/include
rtl/common/aw_sync2.v
rtl/common/aw_rst_sync.v
rtl/common/aw_fifo.v
rtl/common/aw_skid.v
rtl/common/aw_csa_tree.v
rtl/common/aw_mul32.v
rtl/common/aw_mul32x16.v
rtl/common/aw_ram_1rw.v
rtl/common/aw_ram_1r1w.v
rtl/ctrl/aw_ctrl.v
rtl/ctrl/aw_ctrl_cfg.v
rtl/ctrl/aw_ctrl_cnt.v
rtl/ctrl/aw_ctrl_credit.v
rtl/ctrl/aw_ctrl_evt.v
rtl/ctrl/aw_ctrl_regs.v
rtl/feed/aw_feed_arb.v
rtl/feed/aw_feed_arb_claim.v
rtl/feed/aw_feed_arb_hole.v
rtl/feed/aw_feed_arb_in.v
rtl/feed/aw_feed_arb_act.v
rtl/feed/aw_feed_arb_judge.v
rtl/feed/aw_feed_arb_line.v
rtl/feed/aw_feed_arb_ops.v
rtl/feed/aw_feed_arb_out.v
rtl/feed/aw_feed_arb_park.v
rtl/feed/aw_feed_arb_scan.v
rtl/feed/aw_feed_arb_walk.v
rtl/feed/aw_feed_seq.v
rtl/feed/aw_gap_slots.v
rtl/feed/aw_gap_timer.v
rtl/feed/aw_gap_epoch.v
rtl/feed/aw_gap_rtx.v
rtl/feed/aw_gap_evt.v
rtl/feed/aw_gap_exec.v
rtl/feed/aw_gap_rec.v
rtl/feed/aw_inst_tbl.v
rtl/feed/aw_inst_tbl_band.v
rtl/feed/aw_inst_tbl_rmw.v
rtl/feed/aw_inst_tbl_sweep.v
rtl/feed/aw_line_rx.v
rtl/feed/aw_line_rx_cell.v
rtl/feed/aw_line_rx_csum.v
rtl/feed/aw_msg_dec.v
rtl/feed/aw_pkt_buf.v
rtl/feed/aw_pkt_desc.v
rtl/feed/aw_pkt_free.v
rtl/feed/aw_pkt_held.v
rtl/feed/aw_pkt_link_fwd.v
rtl/feed/aw_pkt_lists.v
rtl/feed/aw_pkt_order.v
rtl/feed/aw_pkt_queue.v
rtl/feed/aw_pkt_release.v
rtl/feed/aw_pkt_rx.v
rtl/feed/aw_pkt_stream.v
rtl/order/aw_credit_expo.v
rtl/order/aw_credit_rate.v
rtl/order/aw_exe_parse.v
rtl/order/aw_kill_ctl.v
rtl/order/aw_kill_map.v
rtl/order/aw_kill_pin.v
rtl/order/aw_kill_rearm.v
rtl/order/aw_kill_rec.v
rtl/order/aw_kill_rej_ans.v
rtl/order/aw_kill_rej.v
rtl/order/aw_ord_parse.v
rtl/order/aw_risk_gate.v
rtl/order/aw_risk_out.v
rtl/order/aw_risk_pipe.v
rtl/order/aw_risk_ser.v
rtl/order/aw_stale_wd.v
rtl/order/aw_stale_wd_hole.v
rtl/order/aw_stale_wd_hole_row.v
rtl/order/aw_stale_wd_hole_chain.v
rtl/order/aw_stale_wd_out.v
rtl/top/aw_ptr_top.v
