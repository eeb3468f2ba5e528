bind aw_gap_rec aw_gap_rec_chk u_aw_gap_rec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arb_lop_valid(arb_lop_valid),
    .rec_lop_ready(rec_lop_ready),
    .arb_lop_code(arb_lop_code),
    .arb_lop_count(arb_lop_count),
    .b_fill(b_valid_q && !b_int_q && !b_rsy_q && !b_close_q && (b_code_q == AW_LOP_FILL_CAND)),
    .hit_vec(hit_vec),
    .slot_valid(slot_valid),
    .open_slot(open_slot),
    .fill_slot(fill_slot),
    .clear_slot(clear_slot),
    .out_push(u_exec.out_push),
    .out_ready(u_exec.out_ready),
    .slot_owed(slot_owed),
    .slot_first(u_slots.first_q),
    .sent_slot(sent_slot),
    .retry_slot(retry_slot),
    .slot_expired(slot_expired),
    .frame_slot(frame_slot_q),
    .start_slot(start_slot),
    .hole_push(hole_push),
    .hole_room(hole_room),
    .ev_push(u_exec.ev_push),
    .seq_lop_valid(seq_lop_valid),
    .pb_lop_ready(pb_lop_ready),
    .seq_lop_code(seq_lop_code),
    .seq_evt_valid(seq_evt_valid),
    .m_rtx_tvalid(m_rtx_tvalid),
    .m_rtx_tready(m_rtx_tready),
    .m_rtx_tlast(m_rtx_tlast),
    .m_rtx_tkeep(m_rtx_tkeep),
    .seq_rtx_sent(seq_rtx_sent),
    .rec_gap_free(rec_gap_free),
    .decl_taken(decl_taken),
    .rec_decl_taken(rec_decl_taken)
);

bind aw_gap_rtx aw_axis_chk #(
    .PAYLOAD_WIDTH(64 + 8 + 1)
) u_aw_gap_rtx_axis_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_rtx_tvalid),
    .tready(m_rtx_tready),
    .payload({m_rtx_tdata, m_rtx_tkeep, m_rtx_tlast})
);

bind aw_gap_evt aw_gap_evt_chk #(
    .HOLE_CNT_W(HOLE_CNT_W)
) u_aw_gap_evt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arb_line_down_pulse(arb_line_down_pulse),
    .arb_line_up_pulse(arb_line_up_pulse),
    .line_pend(line_pend_q),
    .h2_valid(h2_valid_q),
    .hq_in_ready(hq_in_ready),
    .hole_held(hole_held),
    .arb_hole_valid(arb_hole_valid),
    .seq_hole_valid(seq_hole_valid)
);

bind aw_gap_epoch aw_gap_epoch_chk u_aw_gap_epoch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tbl_sweep_pass(tbl_sweep_pass),
    .adv_valid(adv_valid),
    .adv_chan(adv_chan),
    .seq_chan_epoch(seq_chan_epoch),
    .seq_rsy_pend(seq_rsy_pend)
);

bind aw_gap_rec aw_gap_request_chk u_aw_gap_request_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ptp_time(ptp_time),
    .arb_lop_valid(arb_lop_valid),
    .rec_lop_ready(rec_lop_ready),
    .arb_hole_valid(arb_hole_valid),
    .pb_lop_ready(pb_lop_ready),
    .slot_valid(slot_valid),
    .slot_armed(slot_armed),
    .slot_retry_max(slot_retry_max),
    .slot_deadline(slot_deadline),
    .fill_slot(fill_slot),
    .owed_oldest(owed_oldest),
    .frame_slot(frame_slot_q),
    .req_take(req_take),
    .frame_busy(u_rtx.frame_busy_q),
    .frame_head(u_rtx.thead_q),
    .m_rtx_tvalid(m_rtx_tvalid),
    .m_rtx_tready(m_rtx_tready)
);
