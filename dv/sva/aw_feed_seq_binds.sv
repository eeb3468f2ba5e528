bind aw_feed_seq aw_feed_seq_chk #(
    .BUF_CELLS(BUF_CELLS)
) u_aw_feed_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_init_done(seq_init_done),
    .seq_lop_valid(seq_lop_valid),
    .pb_lop_ready(pb_lop_ready),
    .seq_lop_code(seq_lop_code),
    .seq_lop_pkt(seq_lop_pkt),
    .seq_lop_chan(seq_lop_chan),
    .seq_lop_epoch(seq_lop_epoch),
    .seq_lop_slot(seq_lop_slot),
    .seq_line_up(seq_line_up),
    .seq_line_down_evt(seq_line_down_evt),
    .seq_line_up_evt(seq_line_up_evt),
    .seq_ev_valid(seq_ev_valid),
    .m_rtx_tvalid(m_rtx_tvalid)
);

bind aw_feed_arb aw_feed_arb_chk #(
    .BUF_CELLS(BUF_CELLS)
) u_aw_feed_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done_q),
    .odd(odd_q),
    .rx_desc_valid(rx_desc_valid),
    .in_ready(in_ready),
    .ord_in_ready(ord_in_ready),
    .op_push(op_push),
    .op_in_ready(op_in_ready),
    .op_bank_push(op_bank_push),
    .op_bank_in_ready(op_bank_in_ready),
    .op_bank_count_0(op_bank_count[3:0]),
    .op_bank_count_1(op_bank_count[7:4]),
    .ev_s4(ev_s4),
    .look_s8(look_s8),
    .ev_spill(ev_spill_q),
    .wq_trig(wq_trig),
    .wq_probe_hit(wq_probe_hit),
    .wq_spill(wq_spill_q),
    .wq_push(wq_push),
    .wq_in_ready(wq_in_ready),
    .acc_s2(acc_s2),
    .verdict_s2(verdict_s2),
    .check_s2(check_s2),
    .c_s2(c_s2),
    .s_s2(s_s2),
    .v_s4(v_s4),
    .check_s4(check_s4),
    .c_s4(c_s4),
    .s_s4(s_s4),
    .open_s2(ch_open[c_s2]),
    .open_add(acc_s2 && upd_busy_s2),
    .open_end_s2(v_s8 && (c_s8 == c_s2)),
    .v_s8(v_s8),
    .wk_hit(wk_hit),
    .wk_miss_known(wk_miss_known),
    .wk_chan(wk_chan),
    .wk_hit_seq(wk_hit_seq),
    .wk_r_dec(wk_r_dec),
    .wk_e_we(wk_e_we),
    .wk_e_value(wk_e_value),
    .ch_e_wk(ch_e[wk_chan]),
    .ring_en(ring_en),
    .ring_we(ring_we),
    .v_s3(v_s3),
    .wk_ring_re(wk_ring_re),
    .meta_we_s4(meta_a_we),
    .v_s5(v_s5),
    .wk_meta_re(wk_meta_re),
    .ch_sess_s2(ch_sess[c_s2]),
    .ch_e_s2(ch_e[c_s2]),
    .lop_code(arb_lop_code),
    .lop_valid(arb_lop_valid),
    .lop_ready(rec_lop_ready),
    .lop_chan(arb_lop_chan),
    .lop_seq(arb_lop_seq)
);

bind aw_feed_arb_walk aw_feed_arb_walk_chk #(
    .META_W(META_W)
) u_aw_feed_arb_walk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue(issue),
    .v_w5(v_w5),
    .hit_w5(hit_w5),
    .done(done),
    .retry(retry),
    .state_q(state_q),
    .in_flight(in_flight),
    .chan_q(chan_q),
    .seq_w5(seq_w5),
    .meta_w4(meta_w4),
    .wk_ch_sess(wk_ch_sess),
    .wk_ch_gen(wk_ch_gen)
);

bind aw_feed_arb_look aw_feed_arb_look_chk #(
    .META_W(META_W)
) u_aw_feed_arb_look_chk (
    .clk(clk),
    .rst_n(rst_n),
    .v_s8(v_s8),
    .hit_s8(hit_s8),
    .meta_s7(meta_s7),
    .c_s8(c_s8),
    .sess_s8(sess_s8),
    .s_s8(s_s8),
    .gen_s8(gen_s8)
);
