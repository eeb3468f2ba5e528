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
    .arb_line_down_pulse(arb_line_down_pulse),
    .arb_line_up_pulse(arb_line_up_pulse),
    .seq_ev_valid(seq_ev_valid),
    .arb_lop_valid(arb_lop_valid),
    .rec_lop_ready(rec_lop_ready),
    .arb_lop_data({
      arb_lop_code,
      arb_lop_pkt,
      arb_lop_chan,
      arb_lop_seq,
      arb_lop_line,
      arb_lop_time,
      arb_lop_sess,
      arb_lop_high,
      arb_lop_count,
      arb_lop_cause
    })
);

bind aw_feed_arb aw_feed_arb_chk u_aw_feed_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .odd(odd),
    .op1_valid(op1_valid),
    .op2_valid(op2_valid),
    .wk_emit(wk_emit),
    .wq_push(wq_push),
    .wq_in_ready(wq_in_ready),
    .ring_we(ring_we_q),
    .wk_ring_re(wk_ring_re),
    .arb_ev_valid(arb_ev_valid),
    .arb_hole_valid(arb_hole_valid),
    .blocked(u_park.blocked_q),
    .walk_queued(u_judge.ch_walk),
    .owed(u_judge.ch_owed),
    .walk_left(u_judge.ch_r)
);

bind aw_feed_arb_in aw_feed_arb_in_chk u_aw_feed_arb_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_desc_valid(rx_desc_valid),
    .in_ready(in_ready),
    .ord_in_ready(ord_in_ready),
    .seq_rx_room(seq_rx_room)
);

bind aw_feed_arb_hole aw_feed_arb_hole_chk u_aw_feed_arb_hole_chk (
    .clk(clk),
    .rst_n(rst_n),
    .v_new(v_new),
    .lo_new(lo_new),
    .hi_new(hi_new),
    .upd(upd_s2),
    .do_reveal(do_reveal_s2),
    .do_fill(do_fill_s2),
    .split(split_s2),
    .full(full_s2),
    .alloc_found(alloc_found),
    .ops({do_clear_s2, do_drop_s2, do_inc_s2, do_fill_s2, do_reveal_s2})
);

bind aw_feed_arb_judge aw_feed_arb_judge_chk u_aw_feed_arb_judge_chk (
    .clk(clk),
    .rst_n(rst_n),
    .odd(odd_q),
    .v_s2(v_s2),
    .decl_s2(decl_s2),
    .synced_s2(synced_s2),
    .h_loading(h_loading),
    .h_front_valid(h_front_valid),
    .front_lo_s2(u_hole.lo_s2[10:0]),
    .s_s2(s_s2),
    .e_s2(e_s2),
    .hp_s2(hp_s2),
    .r_s2(r_s2),
    .r_new(r_new),
    .upd_r(upd_r),
    .head_take(head_take),
    .act(u_act.act),
    .walk_s2(walk_s2),
    .owed_s2(owed_s2),
    .fill_cand_s2(u_act.fill_cand_s2),
    .ring_we(ring_we),
    .ring_gap(ring_gap),
    .ring_slot(ring_slot),
    .evidence_s2(u_act.evidence_s2),
    .slot_free_s2(slot_free_q),
    .decl_made(decl_made),
    .rec_decl_taken(rec_decl_taken),
    .decl_pend(decl_pend_q),
    .aged_s2(aged_s2),
    .op1_en(op1_en),
    .op1_code(op1_code),
    .upd_hp(upd_hp),
    .freed(freed),
    .op1_code_out(op1_code_out)
);

bind aw_feed_arb_walk aw_feed_arb_walk_chk u_aw_feed_arb_walk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state_q(state_q),
    .in_flight(in_flight),
    .wk_ch_r(wk_ch_r),
    .emit(emit),
    .dec(dec),
    .issue(issue)
);

bind aw_feed_arb_claim aw_feed_arb_claim_chk u_aw_feed_arb_claim_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cv_jump_a(cv_q[0]),
    .cv_jump_b(cv_q[1]),
    .cv_sess_a(cv_q[2]),
    .cv_sess_b(cv_q[3]),
    .clear(clear_s2),
    .keep_sess(keep_sess_s2),
    .accept(accept_s2),
    .new_sess(new_sess_s2),
    .confirm(confirm),
    .accept_drop(accept_drop_s2),
    .chain_low(chain_low),
    .accept_seq(accept_seq_s2),
    .pkt_seq(seq_s2),
    .other_seq(cseq_s2[other]),
    .own_seq(cseq_s2[own]),
    .contra(contra_s2),
    .line_b(line_b_s2),
    .restart(restart),
    .own_clear(own_clear),
    .quiet_other(quiet_other),
    .feed_pkt(feed_pkt_s2),
    .left(left),
    .first(first),
    .claim_time({ctime_s2[3], ctime_s2[2], ctime_s2[1], ctime_s2[0]}),
    .pkt_time(time_s2),
    .ev_en(ev_en_s2),
    .ev_code(ev_code_s2),
    .ev_time(ev_time_s2)
);

bind aw_feed_arb_park aw_feed_arb_park_chk #(
    .DEPTH(DEPTH)
) u_aw_feed_arb_park_chk (
    .clk(clk),
    .rst_n(rst_n),
    .odd(odd),
    .append(append),
    .divert(divert),
    .pop(pop),
    .fill_q(fill_q),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .count_flat(count_q),
    .blocked_q(blocked_q),
    .in_chan_sel(in_chan_sel),
    .chan_sel_s2(chan_sel_s2),
    .in_div(in_div),
    .in_twin(in_twin),
    .head_issue(head_issue),
    .use_in(use_in),
    .use_rep(use_rep),
    .head_drop(head_drop),
    .head_chan_sel(head_chan_sel),
    .head_seq(head_seq),
    .in_seq(in_seq)
);
