// generated from the RTL by dv/mutants/proofs/gen_miter.py with 'python3 gen_miter.py M01' in that folder, do not edit
module M01_miter (
    input wire clk,
    input wire rst_n,
    input wire sys_ready,
    input wire seq_rx_room,
    input wire [63:0] ptp_time,
    input wire [63:0] s_tdata,
    input wire [7:0] s_tkeep,
    input wire s_tlast,
    input wire s_tuser,
    input wire s_tvalid,
    input wire [1023:0] cfg_map_group,
    input wire [511:0] cfg_map_port,
    input wire [31:0] cfg_map_en,
    input wire pb_rx_free_valid,
    input wire [11:0] pb_rx_free_cell
);

  // outputs of both copies
  wire s_tready_orig;
  wire s_tready_mut;
  wire rx_free_take_orig;
  wire rx_free_take_mut;
  wire rx_cw_valid_orig;
  wire rx_cw_valid_mut;
  wire [11:0] rx_cw_cell_orig;
  wire [11:0] rx_cw_cell_mut;
  wire [511:0] rx_cw_data_orig;
  wire [511:0] rx_cw_data_mut;
  wire rx_cw_link_orig;
  wire rx_cw_link_mut;
  wire [11:0] rx_cw_prev_orig;
  wire [11:0] rx_cw_prev_mut;
  wire rx_desc_valid_orig;
  wire rx_desc_valid_mut;
  wire [4:0] rx_desc_chan_orig;
  wire [4:0] rx_desc_chan_mut;
  wire [31:0] rx_desc_sess_orig;
  wire [31:0] rx_desc_sess_mut;
  wire [63:0] rx_desc_seq_orig;
  wire [63:0] rx_desc_seq_mut;
  wire [5:0] rx_desc_mcnt_orig;
  wire [5:0] rx_desc_mcnt_mut;
  wire [11:0] rx_desc_first_orig;
  wire [11:0] rx_desc_first_mut;
  wire [11:0] rx_desc_last_orig;
  wire [11:0] rx_desc_last_mut;
  wire [63:0] rx_desc_time_orig;
  wire [63:0] rx_desc_time_mut;
  wire rx_drop_valid_orig;
  wire rx_drop_valid_mut;
  wire [3:0] rx_drop_cause_orig;
  wire [3:0] rx_drop_cause_mut;
  wire rx_drop_free_orig;
  wire rx_drop_free_mut;
  wire [11:0] rx_drop_first_orig;
  wire [11:0] rx_drop_first_mut;
  wire [11:0] rx_drop_last_orig;
  wire [11:0] rx_drop_last_mut;
  wire rx_frame_orig;
  wire rx_frame_mut;

  aw_line_rx #(
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .sys_ready(sys_ready),
      .seq_rx_room(seq_rx_room),
      .ptp_time(ptp_time),
      .s_tdata(s_tdata),
      .s_tkeep(s_tkeep),
      .s_tlast(s_tlast),
      .s_tuser(s_tuser),
      .s_tvalid(s_tvalid),
      .cfg_map_group(cfg_map_group),
      .cfg_map_port(cfg_map_port),
      .cfg_map_en(cfg_map_en),
      .pb_rx_free_valid(pb_rx_free_valid),
      .pb_rx_free_cell(pb_rx_free_cell),
      .s_tready(s_tready_orig),
      .rx_free_take(rx_free_take_orig),
      .rx_cw_valid(rx_cw_valid_orig),
      .rx_cw_cell(rx_cw_cell_orig),
      .rx_cw_data(rx_cw_data_orig),
      .rx_cw_link(rx_cw_link_orig),
      .rx_cw_prev(rx_cw_prev_orig),
      .rx_desc_valid(rx_desc_valid_orig),
      .rx_desc_chan(rx_desc_chan_orig),
      .rx_desc_sess(rx_desc_sess_orig),
      .rx_desc_seq(rx_desc_seq_orig),
      .rx_desc_mcnt(rx_desc_mcnt_orig),
      .rx_desc_first(rx_desc_first_orig),
      .rx_desc_last(rx_desc_last_orig),
      .rx_desc_time(rx_desc_time_orig),
      .rx_drop_valid(rx_drop_valid_orig),
      .rx_drop_cause(rx_drop_cause_orig),
      .rx_drop_free(rx_drop_free_orig),
      .rx_drop_first(rx_drop_first_orig),
      .rx_drop_last(rx_drop_last_orig),
      .rx_frame(rx_frame_orig)
  );

  aw_line_rx_m01 #(
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .sys_ready(sys_ready),
      .seq_rx_room(seq_rx_room),
      .ptp_time(ptp_time),
      .s_tdata(s_tdata),
      .s_tkeep(s_tkeep),
      .s_tlast(s_tlast),
      .s_tuser(s_tuser),
      .s_tvalid(s_tvalid),
      .cfg_map_group(cfg_map_group),
      .cfg_map_port(cfg_map_port),
      .cfg_map_en(cfg_map_en),
      .pb_rx_free_valid(pb_rx_free_valid),
      .pb_rx_free_cell(pb_rx_free_cell),
      .s_tready(s_tready_mut),
      .rx_free_take(rx_free_take_mut),
      .rx_cw_valid(rx_cw_valid_mut),
      .rx_cw_cell(rx_cw_cell_mut),
      .rx_cw_data(rx_cw_data_mut),
      .rx_cw_link(rx_cw_link_mut),
      .rx_cw_prev(rx_cw_prev_mut),
      .rx_desc_valid(rx_desc_valid_mut),
      .rx_desc_chan(rx_desc_chan_mut),
      .rx_desc_sess(rx_desc_sess_mut),
      .rx_desc_seq(rx_desc_seq_mut),
      .rx_desc_mcnt(rx_desc_mcnt_mut),
      .rx_desc_first(rx_desc_first_mut),
      .rx_desc_last(rx_desc_last_mut),
      .rx_desc_time(rx_desc_time_mut),
      .rx_drop_valid(rx_drop_valid_mut),
      .rx_drop_cause(rx_drop_cause_mut),
      .rx_drop_free(rx_drop_free_mut),
      .rx_drop_first(rx_drop_first_mut),
      .rx_drop_last(rx_drop_last_mut),
      .rx_frame(rx_frame_mut)
  );

  // reset in the first cycle, and the same power-up state in both copies
  reg first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    if (first_q) begin
      assume (!rst_n);
      assume (u_orig.rx_al_lane_s2 == u_mut.rx_al_lane_s2);
      assume (u_orig.rx_al_s2 == u_mut.rx_al_s2);
      assume (u_orig.rx_al_vld_s2 == u_mut.rx_al_vld_s2);
      assume (u_orig.rx_al_wr_s2 == u_mut.rx_al_wr_s2);
      assume (u_orig.rx_any_e2 == u_mut.rx_any_e2);
      assume (u_orig.rx_any_e3 == u_mut.rx_any_e3);
      assume (u_orig.rx_any_e4 == u_mut.rx_any_e4);
      assume (u_orig.rx_any_e5 == u_mut.rx_any_e5);
      assume (u_orig.rx_beat_q == u_mut.rx_beat_q);
      assume (u_orig.rx_beat_s1 == u_mut.rx_beat_s1);
      assume (u_orig.rx_chan_e1 == u_mut.rx_chan_e1);
      assume (u_orig.rx_chan_e2 == u_mut.rx_chan_e2);
      assume (u_orig.rx_data_s1 == u_mut.rx_data_s1);
      assume (u_orig.rx_desc_chan == u_mut.rx_desc_chan);
      assume (u_orig.rx_desc_mcnt == u_mut.rx_desc_mcnt);
      assume (u_orig.rx_desc_seq == u_mut.rx_desc_seq);
      assume (u_orig.rx_desc_sess == u_mut.rx_desc_sess);
      assume (u_orig.rx_desc_time == u_mut.rx_desc_time);
      assume (u_orig.rx_desc_valid == u_mut.rx_desc_valid);
      assume (u_orig.rx_drop_cause == u_mut.rx_drop_cause);
      assume (u_orig.rx_drop_free == u_mut.rx_drop_free);
      assume (u_orig.rx_drop_valid == u_mut.rx_drop_valid);
      assume (u_orig.rx_dst_ip_q == u_mut.rx_dst_ip_q);
      assume (u_orig.rx_dst_port_q == u_mut.rx_dst_port_q);
      assume (u_orig.rx_early_e3 == u_mut.rx_early_e3);
      assume (u_orig.rx_early_e4 == u_mut.rx_early_e4);
      assume (u_orig.rx_early_e5 == u_mut.rx_early_e5);
      assume (u_orig.rx_end_e1 == u_mut.rx_end_e1);
      assume (u_orig.rx_end_q == u_mut.rx_end_q);
      assume (u_orig.rx_etype_e1 == u_mut.rx_etype_e1);
      assume (u_orig.rx_first_e2 == u_mut.rx_first_e2);
      assume (u_orig.rx_first_s2 == u_mut.rx_first_s2);
      assume (u_orig.rx_frag_e1 == u_mut.rx_frag_e1);
      assume (u_orig.rx_frame == u_mut.rx_frame);
      assume (u_orig.rx_hdr_bad_e2 == u_mut.rx_hdr_bad_e2);
      assume (u_orig.rx_hdr_q == u_mut.rx_hdr_q);
      assume (u_orig.rx_ip_sum_s6 == u_mut.rx_ip_sum_s6);
      assume (u_orig.rx_ipb0_e1 == u_mut.rx_ipb0_e1);
      assume (u_orig.rx_keep_bad_e1 == u_mut.rx_keep_bad_e1);
      assume (u_orig.rx_keep_bad_e2 == u_mut.rx_keep_bad_e2);
      assume (u_orig.rx_keep_bad_q == u_mut.rx_keep_bad_q);
      assume (u_orig.rx_keep_s1 == u_mut.rx_keep_s1);
      assume (u_orig.rx_last_e2 == u_mut.rx_last_e2);
      assume (u_orig.rx_last_s1 == u_mut.rx_last_s1);
      assume (u_orig.rx_last_s2 == u_mut.rx_last_s2);
      assume (u_orig.rx_late_e3 == u_mut.rx_late_e3);
      assume (u_orig.rx_late_e4 == u_mut.rx_late_e4);
      assume (u_orig.rx_late_e5 == u_mut.rx_late_e5);
      assume (u_orig.rx_len_bad_e2 == u_mut.rx_len_bad_e2);
      assume (u_orig.rx_len_e1 == u_mut.rx_len_e1);
      assume (u_orig.rx_long_s2 == u_mut.rx_long_s2);
      assume (u_orig.rx_mac_e1 == u_mut.rx_mac_e1);
      assume (u_orig.rx_mac_e2 == u_mut.rx_mac_e2);
      assume (u_orig.rx_mac_q == u_mut.rx_mac_q);
      assume (u_orig.rx_map_chan_e2 == u_mut.rx_map_chan_e2);
      assume (u_orig.rx_map_hit_e2 == u_mut.rx_map_hit_e2);
      assume (u_orig.rx_match_q == u_mut.rx_match_q);
      assume (u_orig.rx_mcnt_e1 == u_mut.rx_mcnt_e1);
      assume (u_orig.rx_mcnt_ok_q == u_mut.rx_mcnt_ok_q);
      assume (u_orig.rx_msg_bad_e2 == u_mut.rx_msg_bad_e2);
      assume (u_orig.rx_msg_bad_q == u_mut.rx_msg_bad_q);
      assume (u_orig.rx_msg_bad_s2 == u_mut.rx_msg_bad_s2);
      assume (u_orig.rx_msg_last_q == u_mut.rx_msg_last_q);
      assume (u_orig.rx_nocell_e2 == u_mut.rx_nocell_e2);
      assume (u_orig.rx_prev_q == u_mut.rx_prev_q);
      assume (u_orig.rx_proto_bad_e2 == u_mut.rx_proto_bad_e2);
      assume (u_orig.rx_proto_e1 == u_mut.rx_proto_e1);
      assume (u_orig.rx_tag_e1 == u_mut.rx_tag_e1);
      assume (u_orig.rx_tag_q == u_mut.rx_tag_q);
      assume (u_orig.rx_time_s1 == u_mut.rx_time_s1);
      assume (u_orig.rx_totlen_e1 == u_mut.rx_totlen_e1);
      assume (u_orig.rx_ucsum_zero_e1 == u_mut.rx_ucsum_zero_e1);
      assume (u_orig.rx_ucsum_zero_e2 == u_mut.rx_ucsum_zero_e2);
      assume (u_orig.rx_ucsum_zero_e3 == u_mut.rx_ucsum_zero_e3);
      assume (u_orig.rx_ucsum_zero_e4 == u_mut.rx_ucsum_zero_e4);
      assume (u_orig.rx_ucsum_zero_e5 == u_mut.rx_ucsum_zero_e5);
      assume (u_orig.rx_udp_sum_s6 == u_mut.rx_udp_sum_s6);
      assume (u_orig.rx_ulen_e1 == u_mut.rx_ulen_e1);
      assume (u_orig.rx_ulen_ip_e1 == u_mut.rx_ulen_ip_e1);
      assume (u_orig.rx_user_s1 == u_mut.rx_user_s1);
      assume (u_orig.rx_ver_e1 == u_mut.rx_ver_e1);
      assume (u_orig.rx_vld_e1 == u_mut.rx_vld_e1);
      assume (u_orig.rx_vld_e2 == u_mut.rx_vld_e2);
      assume (u_orig.rx_vld_e3 == u_mut.rx_vld_e3);
      assume (u_orig.rx_vld_e4 == u_mut.rx_vld_e4);
      assume (u_orig.rx_vld_e5 == u_mut.rx_vld_e5);
      assume (u_orig.rx_vld_s1 == u_mut.rx_vld_s1);
      assume (u_orig.rx_vld_s2 == u_mut.rx_vld_s2);
      assume (u_orig.u_cell.cl_any_q == u_mut.u_cell.cl_any_q);
      assume (u_orig.u_cell.cl_data_q == u_mut.u_cell.cl_data_q);
      assume (u_orig.u_cell.cl_head_q == u_mut.u_cell.cl_head_q);
      assume (u_orig.u_cell.cl_held_cell_q == u_mut.u_cell.cl_held_cell_q);
      assume (u_orig.u_cell.cl_held_q == u_mut.u_cell.cl_held_q);
      assume (u_orig.u_cell.cl_nocell_q == u_mut.u_cell.cl_nocell_q);
      assume (u_orig.u_cell.cl_tail_q == u_mut.u_cell.cl_tail_q);
      assume (u_orig.u_cell.rx_cw_cell == u_mut.u_cell.rx_cw_cell);
      assume (u_orig.u_cell.rx_cw_data == u_mut.u_cell.rx_cw_data);
      assume (u_orig.u_cell.rx_cw_link == u_mut.u_cell.rx_cw_link);
      assume (u_orig.u_cell.rx_cw_prev == u_mut.u_cell.rx_cw_prev);
      assume (u_orig.u_cell.rx_cw_valid == u_mut.u_cell.rx_cw_valid);
      assume (u_orig.u_cell.rx_free_take == u_mut.u_cell.rx_free_take);
      assume (u_orig.u_csum.cs_dbl_s2 == u_mut.u_csum.cs_dbl_s2);
      assume (u_orig.u_csum.cs_first_s2 == u_mut.u_csum.cs_first_s2);
      assume (u_orig.u_csum.cs_first_s3 == u_mut.u_csum.cs_first_s3);
      assume (u_orig.u_csum.cs_ip_acc0_s4 == u_mut.u_csum.cs_ip_acc0_s4);
      assume (u_orig.u_csum.cs_ip_acc1_s4 == u_mut.u_csum.cs_ip_acc1_s4);
      assume (u_orig.u_csum.cs_ip_pair0_s3 == u_mut.u_csum.cs_ip_pair0_s3);
      assume (u_orig.u_csum.cs_ip_pair1_s3 == u_mut.u_csum.cs_ip_pair1_s3);
      assume (u_orig.u_csum.cs_ip_s2 == u_mut.u_csum.cs_ip_s2);
      assume (u_orig.u_csum.cs_ip_tot_s5 == u_mut.u_csum.cs_ip_tot_s5);
      assume (u_orig.u_csum.cs_udp_acc0_s4 == u_mut.u_csum.cs_udp_acc0_s4);
      assume (u_orig.u_csum.cs_udp_acc1_s4 == u_mut.u_csum.cs_udp_acc1_s4);
      assume (u_orig.u_csum.cs_udp_pair0_s3 == u_mut.u_csum.cs_udp_pair0_s3);
      assume (u_orig.u_csum.cs_udp_pair1_s3 == u_mut.u_csum.cs_udp_pair1_s3);
      assume (u_orig.u_csum.cs_udp_s2 == u_mut.u_csum.cs_udp_s2);
      assume (u_orig.u_csum.cs_udp_tot_s5 == u_mut.u_csum.cs_udp_tot_s5);
    end
  end

  // every output after the first cycle
  always @(*) begin
    if (!first_q) begin
      assert (s_tready_orig == s_tready_mut);
      assert (rx_free_take_orig == rx_free_take_mut);
      assert (rx_cw_valid_orig == rx_cw_valid_mut);
      assert (rx_cw_cell_orig == rx_cw_cell_mut);
      assert (rx_cw_data_orig == rx_cw_data_mut);
      assert (rx_cw_link_orig == rx_cw_link_mut);
      assert (rx_cw_prev_orig == rx_cw_prev_mut);
      assert (rx_desc_valid_orig == rx_desc_valid_mut);
      assert (rx_desc_chan_orig == rx_desc_chan_mut);
      assert (rx_desc_sess_orig == rx_desc_sess_mut);
      assert (rx_desc_seq_orig == rx_desc_seq_mut);
      assert (rx_desc_mcnt_orig == rx_desc_mcnt_mut);
      assert (rx_desc_first_orig == rx_desc_first_mut);
      assert (rx_desc_last_orig == rx_desc_last_mut);
      assert (rx_desc_time_orig == rx_desc_time_mut);
      assert (rx_drop_valid_orig == rx_drop_valid_mut);
      assert (rx_drop_cause_orig == rx_drop_cause_mut);
      assert (rx_drop_free_orig == rx_drop_free_mut);
      assert (rx_drop_first_orig == rx_drop_first_mut);
      assert (rx_drop_last_orig == rx_drop_last_mut);
      assert (rx_frame_orig == rx_frame_mut);
    end
  end

  // induction helpers: equal state apart from rx_msg_last_q
  always @(*) begin
    assert (u_orig.rx_al_lane_s2 == u_mut.rx_al_lane_s2);
    assert (u_orig.rx_al_s2 == u_mut.rx_al_s2);
    assert (u_orig.rx_al_vld_s2 == u_mut.rx_al_vld_s2);
    assert (u_orig.rx_al_wr_s2 == u_mut.rx_al_wr_s2);
    assert (u_orig.rx_any_e2 == u_mut.rx_any_e2);
    assert (u_orig.rx_any_e3 == u_mut.rx_any_e3);
    assert (u_orig.rx_any_e4 == u_mut.rx_any_e4);
    assert (u_orig.rx_any_e5 == u_mut.rx_any_e5);
    assert (u_orig.rx_beat_q == u_mut.rx_beat_q);
    assert (u_orig.rx_beat_s1 == u_mut.rx_beat_s1);
    assert (u_orig.rx_chan_e1 == u_mut.rx_chan_e1);
    assert (u_orig.rx_chan_e2 == u_mut.rx_chan_e2);
    assert (u_orig.rx_data_s1 == u_mut.rx_data_s1);
    assert (u_orig.rx_desc_chan == u_mut.rx_desc_chan);
    assert (u_orig.rx_desc_mcnt == u_mut.rx_desc_mcnt);
    assert (u_orig.rx_desc_seq == u_mut.rx_desc_seq);
    assert (u_orig.rx_desc_sess == u_mut.rx_desc_sess);
    assert (u_orig.rx_desc_time == u_mut.rx_desc_time);
    assert (u_orig.rx_desc_valid == u_mut.rx_desc_valid);
    assert (u_orig.rx_drop_cause == u_mut.rx_drop_cause);
    assert (u_orig.rx_drop_free == u_mut.rx_drop_free);
    assert (u_orig.rx_drop_valid == u_mut.rx_drop_valid);
    assert (u_orig.rx_dst_ip_q == u_mut.rx_dst_ip_q);
    assert (u_orig.rx_dst_port_q == u_mut.rx_dst_port_q);
    assert (u_orig.rx_early_e3 == u_mut.rx_early_e3);
    assert (u_orig.rx_early_e4 == u_mut.rx_early_e4);
    assert (u_orig.rx_early_e5 == u_mut.rx_early_e5);
    assert (u_orig.rx_end_e1 == u_mut.rx_end_e1);
    assert (u_orig.rx_end_q == u_mut.rx_end_q);
    assert (u_orig.rx_etype_e1 == u_mut.rx_etype_e1);
    assert (u_orig.rx_first_e2 == u_mut.rx_first_e2);
    assert (u_orig.rx_first_s2 == u_mut.rx_first_s2);
    assert (u_orig.rx_frag_e1 == u_mut.rx_frag_e1);
    assert (u_orig.rx_frame == u_mut.rx_frame);
    assert (u_orig.rx_hdr_bad_e2 == u_mut.rx_hdr_bad_e2);
    assert (u_orig.rx_hdr_q == u_mut.rx_hdr_q);
    assert (u_orig.rx_ip_sum_s6 == u_mut.rx_ip_sum_s6);
    assert (u_orig.rx_ipb0_e1 == u_mut.rx_ipb0_e1);
    assert (u_orig.rx_keep_bad_e1 == u_mut.rx_keep_bad_e1);
    assert (u_orig.rx_keep_bad_e2 == u_mut.rx_keep_bad_e2);
    assert (u_orig.rx_keep_bad_q == u_mut.rx_keep_bad_q);
    assert (u_orig.rx_keep_s1 == u_mut.rx_keep_s1);
    assert (u_orig.rx_last_e2 == u_mut.rx_last_e2);
    assert (u_orig.rx_last_s1 == u_mut.rx_last_s1);
    assert (u_orig.rx_last_s2 == u_mut.rx_last_s2);
    assert (u_orig.rx_late_e3 == u_mut.rx_late_e3);
    assert (u_orig.rx_late_e4 == u_mut.rx_late_e4);
    assert (u_orig.rx_late_e5 == u_mut.rx_late_e5);
    assert (u_orig.rx_len_bad_e2 == u_mut.rx_len_bad_e2);
    assert (u_orig.rx_len_e1 == u_mut.rx_len_e1);
    assert (u_orig.rx_long_s2 == u_mut.rx_long_s2);
    assert (u_orig.rx_mac_e1 == u_mut.rx_mac_e1);
    assert (u_orig.rx_mac_e2 == u_mut.rx_mac_e2);
    assert (u_orig.rx_mac_q == u_mut.rx_mac_q);
    assert (u_orig.rx_map_chan_e2 == u_mut.rx_map_chan_e2);
    assert (u_orig.rx_map_hit_e2 == u_mut.rx_map_hit_e2);
    assert (u_orig.rx_match_q == u_mut.rx_match_q);
    assert (u_orig.rx_mcnt_e1 == u_mut.rx_mcnt_e1);
    assert (u_orig.rx_mcnt_ok_q == u_mut.rx_mcnt_ok_q);
    assert (u_orig.rx_msg_bad_e2 == u_mut.rx_msg_bad_e2);
    assert (u_orig.rx_msg_bad_q == u_mut.rx_msg_bad_q);
    assert (u_orig.rx_msg_bad_s2 == u_mut.rx_msg_bad_s2);
    assert (u_orig.rx_nocell_e2 == u_mut.rx_nocell_e2);
    assert (u_orig.rx_prev_q == u_mut.rx_prev_q);
    assert (u_orig.rx_proto_bad_e2 == u_mut.rx_proto_bad_e2);
    assert (u_orig.rx_proto_e1 == u_mut.rx_proto_e1);
    assert (u_orig.rx_tag_e1 == u_mut.rx_tag_e1);
    assert (u_orig.rx_tag_q == u_mut.rx_tag_q);
    assert (u_orig.rx_time_s1 == u_mut.rx_time_s1);
    assert (u_orig.rx_totlen_e1 == u_mut.rx_totlen_e1);
    assert (u_orig.rx_ucsum_zero_e1 == u_mut.rx_ucsum_zero_e1);
    assert (u_orig.rx_ucsum_zero_e2 == u_mut.rx_ucsum_zero_e2);
    assert (u_orig.rx_ucsum_zero_e3 == u_mut.rx_ucsum_zero_e3);
    assert (u_orig.rx_ucsum_zero_e4 == u_mut.rx_ucsum_zero_e4);
    assert (u_orig.rx_ucsum_zero_e5 == u_mut.rx_ucsum_zero_e5);
    assert (u_orig.rx_udp_sum_s6 == u_mut.rx_udp_sum_s6);
    assert (u_orig.rx_ulen_e1 == u_mut.rx_ulen_e1);
    assert (u_orig.rx_ulen_ip_e1 == u_mut.rx_ulen_ip_e1);
    assert (u_orig.rx_user_s1 == u_mut.rx_user_s1);
    assert (u_orig.rx_ver_e1 == u_mut.rx_ver_e1);
    assert (u_orig.rx_vld_e1 == u_mut.rx_vld_e1);
    assert (u_orig.rx_vld_e2 == u_mut.rx_vld_e2);
    assert (u_orig.rx_vld_e3 == u_mut.rx_vld_e3);
    assert (u_orig.rx_vld_e4 == u_mut.rx_vld_e4);
    assert (u_orig.rx_vld_e5 == u_mut.rx_vld_e5);
    assert (u_orig.rx_vld_s1 == u_mut.rx_vld_s1);
    assert (u_orig.rx_vld_s2 == u_mut.rx_vld_s2);
    assert (u_orig.u_cell.cl_any_q == u_mut.u_cell.cl_any_q);
    assert (u_orig.u_cell.cl_data_q == u_mut.u_cell.cl_data_q);
    assert (u_orig.u_cell.cl_head_q == u_mut.u_cell.cl_head_q);
    assert (u_orig.u_cell.cl_held_cell_q == u_mut.u_cell.cl_held_cell_q);
    assert (u_orig.u_cell.cl_held_q == u_mut.u_cell.cl_held_q);
    assert (u_orig.u_cell.cl_nocell_q == u_mut.u_cell.cl_nocell_q);
    assert (u_orig.u_cell.cl_tail_q == u_mut.u_cell.cl_tail_q);
    assert (u_orig.u_cell.rx_cw_cell == u_mut.u_cell.rx_cw_cell);
    assert (u_orig.u_cell.rx_cw_data == u_mut.u_cell.rx_cw_data);
    assert (u_orig.u_cell.rx_cw_link == u_mut.u_cell.rx_cw_link);
    assert (u_orig.u_cell.rx_cw_prev == u_mut.u_cell.rx_cw_prev);
    assert (u_orig.u_cell.rx_cw_valid == u_mut.u_cell.rx_cw_valid);
    assert (u_orig.u_cell.rx_free_take == u_mut.u_cell.rx_free_take);
    assert (u_orig.u_csum.cs_dbl_s2 == u_mut.u_csum.cs_dbl_s2);
    assert (u_orig.u_csum.cs_first_s2 == u_mut.u_csum.cs_first_s2);
    assert (u_orig.u_csum.cs_first_s3 == u_mut.u_csum.cs_first_s3);
    assert (u_orig.u_csum.cs_ip_acc0_s4 == u_mut.u_csum.cs_ip_acc0_s4);
    assert (u_orig.u_csum.cs_ip_acc1_s4 == u_mut.u_csum.cs_ip_acc1_s4);
    assert (u_orig.u_csum.cs_ip_pair0_s3 == u_mut.u_csum.cs_ip_pair0_s3);
    assert (u_orig.u_csum.cs_ip_pair1_s3 == u_mut.u_csum.cs_ip_pair1_s3);
    assert (u_orig.u_csum.cs_ip_s2 == u_mut.u_csum.cs_ip_s2);
    assert (u_orig.u_csum.cs_ip_tot_s5 == u_mut.u_csum.cs_ip_tot_s5);
    assert (u_orig.u_csum.cs_udp_acc0_s4 == u_mut.u_csum.cs_udp_acc0_s4);
    assert (u_orig.u_csum.cs_udp_acc1_s4 == u_mut.u_csum.cs_udp_acc1_s4);
    assert (u_orig.u_csum.cs_udp_pair0_s3 == u_mut.u_csum.cs_udp_pair0_s3);
    assert (u_orig.u_csum.cs_udp_pair1_s3 == u_mut.u_csum.cs_udp_pair1_s3);
    assert (u_orig.u_csum.cs_udp_s2 == u_mut.u_csum.cs_udp_s2);
    assert (u_orig.u_csum.cs_udp_tot_s5 == u_mut.u_csum.cs_udp_tot_s5);
  end

  // the mutant loads the last message index at every header beat but the
  // count beat, so it holds a stale index in the first message beat (8)
  // and the right one from beat 9 on. In beat 8 the index is compared only
  // with message index 0, and every loaded index ends in binary 11, so
  // both compares agree. took marks a beat taken since the last reset,
  // which acts at once on the flops with an asynchronous reset.
  reg took_q = 1'b0;
  wire [7:0] count_last = {u_orig.rx_f_mcnt[5:0], 2'b00} - 8'd1;
  wire took = took_q && rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      took_q <= 1'b0;
    end else if (s_tvalid && s_tready_orig) begin
      took_q <= 1'b1;
    end
  end

  always @(*) begin
    if (!first_q) begin
      assert (u_orig.rx_beat_q == 8'd0 || u_orig.rx_beat_q == u_orig.rx_beat_s1 + 8'd1 ||
          (u_orig.rx_beat_q == 8'hff && u_orig.rx_beat_s1 == 8'hff));
      assert (took || u_orig.rx_beat_q == 8'd0);
      assert (!u_orig.rx_vld_s1 || took);
      assert (!took || !(u_orig.rx_beat_s1 >= 8'd8 ||
          (u_orig.rx_beat_s1 == 8'd7 && !u_orig.rx_vld_s1)) ||
          u_orig.rx_msg_last_q == count_last);
      assert (!((u_orig.rx_beat_s1 >= 8'd9 && (u_orig.rx_vld_s1 || u_orig.rx_beat_q != 8'd0)) ||
          (u_orig.rx_beat_s1 == 8'd8 && !u_orig.rx_vld_s1 && u_orig.rx_beat_q != 8'd0)) ||
          u_orig.rx_msg_last_q == u_mut.rx_msg_last_q);
      assert (!took || (u_orig.rx_beat_s1 == 8'd0 && u_orig.rx_vld_s1) ||
          u_mut.rx_msg_last_q[1:0] == 2'b11);
    end
  end

endmodule
