module aw_line_rx #(
    parameter integer LINE      = 0,
    parameter integer BUF_CELLS = 4096
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         sys_ready,
    input  wire                         seq_rx_room,
    input  wire [                 63:0] ptp_time,
    input  wire [                 63:0] s_tdata,
    input  wire [                  7:0] s_tkeep,
    input  wire                         s_tlast,
    input  wire [                  0:0] s_tuser,
    input  wire                         s_tvalid,
    output wire                         s_tready,
    input  wire [               1023:0] cfg_map_group,
    input  wire [                511:0] cfg_map_port,
    input  wire [                 31:0] cfg_map_en,
    input  wire                         pb_rx_free_valid,
    input  wire [$clog2(BUF_CELLS)-1:0] pb_rx_free_cell,
    output wire                         rx_free_take,
    output wire                         rx_cw_valid,
    output wire [$clog2(BUF_CELLS)-1:0] rx_cw_cell,
    output wire [                511:0] rx_cw_data,
    output wire                         rx_cw_link,
    output wire [$clog2(BUF_CELLS)-1:0] rx_cw_prev,
    output reg                          rx_desc_valid,
    output reg  [                  4:0] rx_desc_chan,
    output reg  [                 31:0] rx_desc_sess,
    output reg  [                 63:0] rx_desc_seq,
    output reg  [                  5:0] rx_desc_mcnt,
    output wire [$clog2(BUF_CELLS)-1:0] rx_desc_first,
    output wire [$clog2(BUF_CELLS)-1:0] rx_desc_last,
    output reg  [                 63:0] rx_desc_time,
    output reg                          rx_drop_valid,
    output reg  [                  3:0] rx_drop_cause,
    output reg                          rx_drop_free,
    output wire [$clog2(BUF_CELLS)-1:0] rx_drop_first,
    output wire [$clog2(BUF_CELLS)-1:0] rx_drop_last,
    output reg                          rx_frame
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer HDR_BITS = AW_CELL_BITS;
  localparam integer BEAT_W = 8;
  localparam integer LEN_W = 12;
  localparam integer END_W = 17;
  localparam integer FOLD_W = 17;
  localparam integer LANE_W = 3;

  localparam [BEAT_W-1:0] BEAT_MAX = {BEAT_W{1'b1}};
  localparam [BEAT_W-1:0] HDR_BEATS = 8'd8;
  localparam [BEAT_W-1:0] BEAT_TAG = 8'd1;
  localparam [BEAT_W-1:0] BEAT_TOTLEN = 8'd3;
  localparam [BEAT_W-1:0] BEAT_MAP = 8'd6;
  localparam [BEAT_W-1:0] BEAT_COUNT = 8'd7;
  localparam [BEAT_W-1:0] BEAT_MSG = 8'd8;

  // frame byte offsets of an untagged frame; a tag adds AW_VLAN_TAG_BYTES after the macs
  localparam integer OFS_ETYPE = 12;
  localparam integer OFS_IP = AW_L2_HDR_BYTES;
  localparam integer OFS_TOTLEN = OFS_IP + 2;
  localparam integer OFS_FRAG = OFS_IP + 6;
  localparam integer OFS_PROTO = OFS_IP + 9;
  localparam integer OFS_DST_IP = OFS_IP + 16;
  localparam integer OFS_UDP = OFS_IP + AW_IP_HDR_BYTES;
  localparam integer OFS_DST_PORT = OFS_UDP + 2;
  localparam integer OFS_ULEN = OFS_UDP + 4;
  localparam integer OFS_UCSUM = OFS_UDP + 6;
  localparam integer OFS_PKT = OFS_UDP + AW_UDP_HDR_BYTES;
  localparam integer OFS_VER = OFS_PKT + AW_PKT_HDR_VER_OFS;
  localparam integer OFS_CHAN = OFS_PKT + AW_PKT_HDR_CHAN_OFS;
  localparam integer OFS_MCNT = OFS_PKT + AW_PKT_HDR_MCNT_OFS;
  localparam integer OFS_SESS = OFS_PKT + AW_PKT_HDR_SESS_OFS;
  localparam integer OFS_SEQ = OFS_PKT + AW_PKT_HDR_SEQ_OFS;

  localparam integer L2_TAGGED_I = AW_L2_HDR_BYTES + AW_VLAN_TAG_BYTES;
  localparam integer FRAME_PAD_TAGGED_I = AW_FRAME_MIN_BYTES + AW_VLAN_TAG_BYTES;
  localparam integer TOTLEN_MIN_I = AW_IP_HDR_BYTES + AW_UDP_HDR_BYTES;
  localparam integer ULEN_LOW_I = AW_UDP_HDR_BYTES + AW_PKT_HDR_BYTES;

  localparam [END_W-1:0] L2_UNTAGGED = AW_L2_HDR_BYTES[END_W-1:0];
  localparam [END_W-1:0] L2_TAGGED = L2_TAGGED_I[END_W-1:0];
  localparam [LEN_W-1:0] FRAME_MIN = AW_FRAME_MIN_BYTES[LEN_W-1:0];
  localparam [LEN_W-1:0] FRAME_PAD_TAGGED = FRAME_PAD_TAGGED_I[LEN_W-1:0];
  localparam [LEN_W-1:0] FRAME_MAX = AW_FRAME_MAX_BYTES[LEN_W-1:0];
  localparam [LEN_W-1:0] FRAME_MAX_TAGGED = AW_FRAME_MAX_VLAN_BYTES[LEN_W-1:0];
  localparam [15:0] TOTLEN_MIN = TOTLEN_MIN_I[15:0];
  localparam [16:0] ULEN_TO_TOTLEN = AW_IP_HDR_BYTES[16:0];
  localparam [4:0] ULEN_LOW_BITS = ULEN_LOW_I[4:0];
  localparam [3:0] IP_VERSION = 4'd4;
  localparam [3:0] IP_IHL = 4'd5;
  localparam [15:0] MSG_MAX = AW_MSG_MAX[15:0];
  localparam [FOLD_W-1:0] SUM_GOOD = 17'h0ffff;

  integer k;

  // input
  wire rx_take;
  assign s_tready = sys_ready;
  assign rx_take  = s_tvalid && sys_ready;

  reg [  BEAT_W-1:0] rx_beat_q;
  reg                rx_vld_s1;
  reg                rx_last_s1;
  reg                rx_user_s1;
  reg [        63:0] rx_data_s1;
  reg [         7:0] rx_keep_s1;
  reg [  BEAT_W-1:0] rx_beat_s1;
  reg [        63:0] rx_time_s1;
  reg [       63:16] rx_prev_q;
  reg [HDR_BITS-1:0] rx_hdr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_q  <= {BEAT_W{1'b0}};
      rx_vld_s1  <= 1'b0;
      rx_last_s1 <= 1'b0;
    end else begin
      rx_vld_s1  <= rx_take;
      rx_last_s1 <= rx_take && s_tlast;
      if (rx_take) begin
        if (s_tlast) begin
          rx_beat_q <= {BEAT_W{1'b0}};
        end else if (rx_beat_q != BEAT_MAX) begin
          rx_beat_q <= rx_beat_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rx_take) begin
      rx_data_s1 <= s_tdata;
      rx_keep_s1 <= s_tkeep;
      rx_user_s1 <= s_tuser[0];
      rx_beat_s1 <= rx_beat_q;
      rx_time_s1 <= ptp_time;
      if (rx_beat_q < HDR_BEATS) begin
        rx_hdr_q[rx_beat_q[2:0]*AW_DATA_W+:AW_DATA_W] <= s_tdata;
      end
    end
    if (rx_vld_s1) begin
      rx_prev_q <= rx_data_s1[63:16];
    end
  end

  // tag and header fields
  reg rx_tag_q;
  wire rx_tag_c;
  wire [HDR_BITS-1:0] rx_hdr_c;

  assign rx_tag_c = (rx_beat_s1 == BEAT_TAG) ?
      (rx_data_s1[39:32] == AW_ETYPE_VLAN[15:8] && rx_data_s1[47:40] == AW_ETYPE_VLAN[7:0]) :
      rx_tag_q;
  // fields are read from beat 3 on, after the tag is known; shorter frames fail the length check
  assign rx_hdr_c = rx_tag_q ? (rx_hdr_q >> (8 * AW_VLAN_TAG_BYTES)) : rx_hdr_q;

  function [7:0] hdr_byte;
    input [HDR_BITS-1:0] hdr;
    input integer ofs;
    begin
      hdr_byte = hdr[8*ofs+:8];
    end
  endfunction

  wire [15:0] rx_f_etype = {hdr_byte(rx_hdr_c, OFS_ETYPE), hdr_byte(rx_hdr_c, OFS_ETYPE + 1)};
  wire [7:0] rx_f_ipb0 = hdr_byte(rx_hdr_c, OFS_IP);
  wire [15:0] rx_f_totlen = {hdr_byte(rx_hdr_c, OFS_TOTLEN), hdr_byte(rx_hdr_c, OFS_TOTLEN + 1)};
  wire [13:0] rx_f_frag = {rx_hdr_c[8*OFS_FRAG+:6], hdr_byte(rx_hdr_c, OFS_FRAG + 1)};
  wire [7:0] rx_f_proto = hdr_byte(rx_hdr_c, OFS_PROTO);
  wire [31:0] rx_f_dst_ip = {
    hdr_byte(rx_hdr_c, OFS_DST_IP),
    hdr_byte(rx_hdr_c, OFS_DST_IP + 1),
    hdr_byte(rx_hdr_c, OFS_DST_IP + 2),
    hdr_byte(rx_hdr_c, OFS_DST_IP + 3)
  };
  wire [15:0] rx_f_dst_port = {
    hdr_byte(rx_hdr_c, OFS_DST_PORT), hdr_byte(rx_hdr_c, OFS_DST_PORT + 1)
  };
  wire [15:0] rx_f_ulen = {hdr_byte(rx_hdr_c, OFS_ULEN), hdr_byte(rx_hdr_c, OFS_ULEN + 1)};
  wire [15:0] rx_f_ucsum = {hdr_byte(rx_hdr_c, OFS_UCSUM), hdr_byte(rx_hdr_c, OFS_UCSUM + 1)};
  wire [7:0] rx_f_ver = hdr_byte(rx_hdr_c, OFS_VER);
  wire [7:0] rx_f_chan = hdr_byte(rx_hdr_c, OFS_CHAN);
  wire [15:0] rx_f_mcnt = {hdr_byte(rx_hdr_c, OFS_MCNT + 1), hdr_byte(rx_hdr_c, OFS_MCNT)};
  wire [31:0] rx_f_sess = rx_hdr_c[8*OFS_SESS+:32];
  wire [63:0] rx_f_seq = rx_hdr_c[8*OFS_SEQ+:64];

  // frame state sampled mid-frame
  reg [END_W-1:0] rx_end_q;
  reg rx_mcnt_ok_q;
  reg [BEAT_W-1:0] rx_msg_last_q;
  reg rx_mac_q;
  reg rx_keep_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_tag_q      <= 1'b0;
      rx_mcnt_ok_q  <= 1'b0;
      rx_mac_q      <= 1'b0;
      rx_keep_bad_q <= 1'b0;
    end else if (rx_vld_s1) begin
      if (rx_beat_s1 == BEAT_TAG) begin
        rx_tag_q <= rx_tag_c;
      end
      if (rx_beat_s1 == BEAT_COUNT) begin
        rx_mcnt_ok_q <= (rx_f_mcnt != 16'd0) && (rx_f_mcnt <= MSG_MAX);
      end
      rx_mac_q      <= !rx_last_s1 && (rx_mac_q || rx_user_s1);
      rx_keep_bad_q <= !rx_last_s1 && (rx_keep_bad_q || (rx_keep_s1 != 8'hff));
    end
  end

  always @(posedge clk) begin
    if (rx_vld_s1 && rx_beat_s1 == BEAT_TOTLEN) begin
      rx_end_q <= {1'b0, rx_f_totlen} + (rx_tag_q ? L2_TAGGED : L2_UNTAGGED);
    end
    if (rx_vld_s1 && rx_beat_s1 == BEAT_COUNT) begin
      rx_msg_last_q <= {rx_f_mcnt[5:0], 2'b00} - 1'b1;
    end
  end

  // channel map: destination fields after beat 6, entry matches after beat 7
  reg [         31:0] rx_dst_ip_q;
  reg [         15:0] rx_dst_port_q;
  reg [AW_N_CHAN-1:0] rx_match_q;

  always @(posedge clk) begin
    if (rx_vld_s1 && rx_beat_s1 == BEAT_MAP) begin
      rx_dst_ip_q   <= rx_f_dst_ip;
      rx_dst_port_q <= rx_f_dst_port;
    end
    if (rx_vld_s1 && rx_beat_s1 == BEAT_COUNT) begin
      for (k = 0; k < AW_N_CHAN; k = k + 1) begin
        rx_match_q[k] <= cfg_map_en[k] && cfg_map_group[32*k+:32] == rx_dst_ip_q &&
            cfg_map_port[16*k+:16] == rx_dst_port_q;
      end
    end
  end

  // message realignment: message bytes start at lane 2, or lane 6 with a tag
  wire [63:0] rx_al_c;
  wire [BEAT_W-1:0] rx_al_idx_c;
  wire rx_al_vld_c;
  wire [7:0] rx_msg_type_c;
  wire [7:0] rx_msg_len_c;
  wire [7:0] rx_msg_status_c;
  wire rx_msg_bad_c;

  assign rx_al_c = rx_tag_q ? {rx_data_s1[47:0], rx_prev_q[63:48]} :
                              {rx_data_s1[15:0], rx_prev_q[63:16]};
  assign rx_al_idx_c = rx_beat_s1 - BEAT_MSG;
  assign rx_al_vld_c = rx_vld_s1 && rx_beat_s1 >= BEAT_MSG && rx_mcnt_ok_q &&
      rx_al_idx_c <= rx_msg_last_q;
  assign rx_msg_type_c = rx_al_c[AW_MSG_TYPE_LSB+:8];
  assign rx_msg_len_c = rx_al_c[AW_MSG_LEN_LSB+:8];
  assign rx_msg_status_c = rx_al_c[AW_MSG_STATUS_LSB+:8];
  assign rx_msg_bad_c = rx_al_vld_c && rx_al_idx_c[1:0] == 2'd0 && (
      rx_msg_type_c < AW_MSG_QUOTE || rx_msg_type_c > AW_MSG_HEARTBEAT ||
      rx_msg_len_c != AW_MSG_BYTES[7:0] ||
      ((rx_msg_type_c == AW_MSG_QUOTE || rx_msg_type_c == AW_MSG_STATUS ||
        rx_msg_type_c == AW_MSG_SNAPSHOT) && rx_msg_status_c > AW_STATUS_HALTED));

  // stage 2: stream registers
  reg              rx_vld_s2;
  reg              rx_last_s2;
  reg              rx_first_s2;
  reg              rx_long_s2;
  reg              rx_al_vld_s2;
  reg              rx_al_wr_s2;
  reg              rx_msg_bad_s2;
  reg [      63:0] rx_al_s2;
  reg [LANE_W-1:0] rx_al_lane_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_vld_s2     <= 1'b0;
      rx_last_s2    <= 1'b0;
      rx_first_s2   <= 1'b0;
      rx_long_s2    <= 1'b0;
      rx_al_vld_s2  <= 1'b0;
      rx_al_wr_s2   <= 1'b0;
      rx_msg_bad_s2 <= 1'b0;
    end else begin
      rx_vld_s2     <= rx_vld_s1;
      rx_last_s2    <= rx_vld_s1 && rx_last_s1;
      rx_first_s2   <= rx_vld_s1 && rx_beat_s1 == {BEAT_W{1'b0}};
      rx_long_s2    <= rx_beat_s1 >= BEAT_COUNT;
      rx_al_vld_s2  <= rx_al_vld_c;
      rx_al_wr_s2   <= rx_al_vld_c && (rx_al_idx_c[2:0] == 3'd7 || rx_al_idx_c == rx_msg_last_q);
      rx_msg_bad_s2 <= rx_msg_bad_c;
    end
  end

  always @(posedge clk) begin
    rx_al_s2      <= rx_al_c;
    rx_al_lane_s2 <= rx_al_idx_c[LANE_W-1:0];
  end

  // checksums, folded 5 cycles after the beat
  wire [FOLD_W-1:0] rx_ip_sum_s6;
  wire [FOLD_W-1:0] rx_udp_sum_s6;

  aw_line_rx_csum u_csum (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (rx_vld_s1),
      .in_data    (rx_data_s1),
      .in_beat    (rx_beat_s1),
      .in_vlan    (rx_tag_c),
      .in_udp_end (rx_end_q),
      .out_ip_sum (rx_ip_sum_s6),
      .out_udp_sum(rx_udp_sum_s6)
  );

  // message check over the packet
  reg  rx_msg_bad_q;
  wire rx_msg_bad_acc_c = (!rx_first_s2 && rx_msg_bad_q) || rx_msg_bad_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_msg_bad_q <= 1'b0;
    end else if (rx_vld_s2) begin
      rx_msg_bad_q <= rx_msg_bad_acc_c;
    end
  end

  // cells: free-cell take, assembly and writes; chain and flags are loaded with the last beat
  wire [CELL_W-1:0] rx_first_e2;
  wire [CELL_W-1:0] rx_last_e2;
  wire rx_any_e2;
  wire rx_nocell_e2;

  aw_line_rx_cell #(
      .BUF_CELLS(BUF_CELLS)
  ) u_cell (
      .clk             (clk),
      .rst_n           (rst_n),
      .sys_ready       (sys_ready),
      .in_valid        (rx_vld_s2),
      .in_first        (rx_first_s2),
      .in_last         (rx_last_s2),
      .in_long         (rx_long_s2),
      .in_msg_valid    (rx_al_vld_s2),
      .in_msg_write    (rx_al_wr_s2),
      .in_msg_lane     (rx_al_lane_s2),
      .in_msg_data     (rx_al_s2),
      .pb_rx_free_valid(pb_rx_free_valid),
      .pb_rx_free_cell (pb_rx_free_cell),
      .rx_free_take    (rx_free_take),
      .rx_cw_valid     (rx_cw_valid),
      .rx_cw_cell      (rx_cw_cell),
      .rx_cw_data      (rx_cw_data),
      .rx_cw_link      (rx_cw_link),
      .rx_cw_prev      (rx_cw_prev),
      .out_first       (rx_first_e2),
      .out_last        (rx_last_e2),
      .out_owned       (rx_any_e2),
      .out_no_cell     (rx_nocell_e2)
  );

  assign rx_desc_first = rx_first_e2;
  assign rx_desc_last  = rx_last_e2;
  assign rx_drop_first = rx_first_e2;
  assign rx_drop_last  = rx_last_e2;

  // end stage 1: frame length, fields, channel map
  reg [3:0] rx_keep_bytes_c;

  always @(*) begin
    case (rx_keep_s1)
      8'h01:   rx_keep_bytes_c = 4'd1;
      8'h03:   rx_keep_bytes_c = 4'd2;
      8'h07:   rx_keep_bytes_c = 4'd3;
      8'h0f:   rx_keep_bytes_c = 4'd4;
      8'h1f:   rx_keep_bytes_c = 4'd5;
      8'h3f:   rx_keep_bytes_c = 4'd6;
      8'h7f:   rx_keep_bytes_c = 4'd7;
      8'hff:   rx_keep_bytes_c = 4'd8;
      default: rx_keep_bytes_c = 4'd0;
    endcase
  end

  reg             rx_vld_e1;
  reg             rx_mac_e1;
  reg             rx_keep_bad_e1;
  reg             rx_tag_e1;
  reg [LEN_W-1:0] rx_len_e1;
  reg [     15:0] rx_etype_e1;
  reg [      7:0] rx_ipb0_e1;
  reg [     15:0] rx_totlen_e1;
  reg [     13:0] rx_frag_e1;
  reg [      7:0] rx_proto_e1;
  reg [     15:0] rx_ulen_e1;
  reg [     16:0] rx_ulen_ip_e1;
  reg             rx_ucsum_zero_e1;
  reg [      7:0] rx_ver_e1;
  reg [      7:0] rx_chan_e1;
  reg [     15:0] rx_mcnt_e1;
  reg [END_W-1:0] rx_end_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_vld_e1 <= 1'b0;
    end else begin
      rx_vld_e1 <= rx_vld_s1 && rx_last_s1;
    end
  end

  always @(posedge clk) begin
    rx_mac_e1 <= rx_mac_q || rx_user_s1;
    rx_keep_bad_e1 <= rx_keep_bad_q || rx_keep_bytes_c == 4'd0;
    rx_tag_e1 <= rx_tag_q;
    rx_len_e1 <= {1'b0, rx_beat_s1, 3'b000} + {{(LEN_W - 4) {1'b0}}, rx_keep_bytes_c};
    rx_etype_e1 <= rx_f_etype;
    rx_ipb0_e1 <= rx_f_ipb0;
    rx_totlen_e1 <= rx_f_totlen;
    rx_frag_e1 <= rx_f_frag;
    rx_proto_e1 <= rx_f_proto;
    rx_ulen_e1 <= rx_f_ulen;
    rx_ulen_ip_e1 <= {1'b0, rx_f_ulen} + ULEN_TO_TOTLEN;
    rx_ucsum_zero_e1 <= rx_f_ucsum == 16'd0;
    rx_ver_e1 <= rx_f_ver;
    rx_chan_e1 <= rx_f_chan;
    rx_mcnt_e1 <= rx_f_mcnt;
    rx_end_e1 <= rx_end_q;

    // descriptor fields are held from here, frames of 8 beats or more end at least 8 cycles apart
    if (rx_vld_s1 && rx_last_s1 && rx_beat_s1 >= BEAT_COUNT) begin
      rx_desc_chan <= rx_f_chan[AW_CHAN_W-1:0];
      rx_desc_sess <= rx_f_sess;
      rx_desc_seq  <= rx_f_seq;
      rx_desc_mcnt <= rx_f_mcnt[AW_MCNT_W-1:0];
      rx_desc_time <= rx_time_s1;
    end
  end

  // end stage 2: length, protocol, map and header checks
  reg                 rx_vld_e2;
  reg                 rx_mac_e2;
  reg                 rx_keep_bad_e2;
  reg                 rx_len_bad_e2;
  reg                 rx_proto_bad_e2;
  reg                 rx_map_hit_e2;
  reg [AW_CHAN_W-1:0] rx_map_chan_e2;
  reg [          7:0] rx_chan_e2;
  reg                 rx_hdr_bad_e2;
  reg                 rx_ucsum_zero_e2;
  reg                 rx_msg_bad_e2;
  reg [AW_CHAN_W-1:0] rx_map_chan_c;

  always @(*) begin
    rx_map_chan_c = {AW_CHAN_W{1'b0}};
    for (k = AW_N_CHAN - 1; k >= 0; k = k - 1) begin
      if (rx_match_q[k]) begin
        rx_map_chan_c = k[AW_CHAN_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_vld_e2     <= 1'b0;
      rx_msg_bad_e2 <= 1'b0;
    end else begin
      rx_vld_e2     <= rx_vld_e1;
      rx_msg_bad_e2 <= rx_msg_bad_acc_c;
    end
  end

  always @(posedge clk) begin
    rx_mac_e2 <= rx_mac_e1;
    rx_keep_bad_e2 <= rx_keep_bad_e1;

    // a tag added to a padded frame keeps its padding, so tagged frames may also end at 64 bytes
    rx_len_bad_e2 <= rx_len_e1 < FRAME_MIN ||
        rx_len_e1 > (rx_tag_e1 ? FRAME_MAX_TAGGED : FRAME_MAX) ||
        rx_totlen_e1 < TOTLEN_MIN ||
        {{(END_W - LEN_W) {1'b0}}, rx_len_e1} < rx_end_e1 ||
        ({{(END_W - LEN_W) {1'b0}}, rx_len_e1} > rx_end_e1 && rx_len_e1 != FRAME_MIN &&
         rx_len_e1 != (rx_tag_e1 ? FRAME_PAD_TAGGED : FRAME_MIN)) ||
        rx_ulen_ip_e1 != {1'b0, rx_totlen_e1};
    rx_proto_bad_e2 <= rx_etype_e1 != AW_ETYPE_IPV4 || rx_ipb0_e1[7:4] != IP_VERSION ||
        rx_ipb0_e1[3:0] != IP_IHL || rx_frag_e1[13] || rx_frag_e1[12:0] != 13'd0 ||
        rx_proto_e1 != AW_IP_PROTO_UDP;
    rx_map_hit_e2 <= |rx_match_q;
    rx_map_chan_e2 <= rx_map_chan_c;
    rx_chan_e2 <= rx_chan_e1;
    rx_hdr_bad_e2 <= rx_ver_e1 != AW_FEED_VERSION || rx_ulen_e1[4:0] != ULEN_LOW_BITS ||
        rx_ulen_e1[15:5] != rx_mcnt_e1[10:0] || rx_mcnt_e1[15:11] != 5'd0;
    rx_ucsum_zero_e2 <= rx_ucsum_zero_e1;
  end

  // end stage 3: causes before and after the checksums
  reg                  rx_vld_e3;
  reg                  rx_vld_e4;
  reg                  rx_vld_e5;
  reg                  rx_any_e3;
  reg                  rx_any_e4;
  reg                  rx_any_e5;
  reg [AW_RXERR_W-1:0] rx_early_e3;
  reg [AW_RXERR_W-1:0] rx_early_e4;
  reg [AW_RXERR_W-1:0] rx_early_e5;
  reg [AW_RXERR_W-1:0] rx_late_e3;
  reg [AW_RXERR_W-1:0] rx_late_e4;
  reg [AW_RXERR_W-1:0] rx_late_e5;
  reg                  rx_ucsum_zero_e3;
  reg                  rx_ucsum_zero_e4;
  reg                  rx_ucsum_zero_e5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_vld_e3 <= 1'b0;
      rx_vld_e4 <= 1'b0;
      rx_vld_e5 <= 1'b0;
      rx_any_e3 <= 1'b0;
      rx_any_e4 <= 1'b0;
      rx_any_e5 <= 1'b0;
    end else begin
      rx_vld_e3 <= rx_vld_e2;
      rx_vld_e4 <= rx_vld_e3;
      rx_vld_e5 <= rx_vld_e4;
      rx_any_e3 <= rx_any_e2;
      rx_any_e4 <= rx_any_e3;
      rx_any_e5 <= rx_any_e4;
    end
  end

  always @(posedge clk) begin
    if (rx_mac_e2) begin
      rx_early_e3 <= AW_RXERR_MAC;
    end else if (rx_keep_bad_e2) begin
      rx_early_e3 <= AW_RXERR_KEEP;
    end else if (rx_len_bad_e2) begin
      rx_early_e3 <= AW_RXERR_LENGTH;
    end else if (rx_proto_bad_e2) begin
      rx_early_e3 <= AW_RXERR_PROTO;
    end else begin
      rx_early_e3 <= AW_RXERR_NONE;
    end

    if (!rx_map_hit_e2) begin
      rx_late_e3 <= AW_RXERR_NO_MAP;
    end else if (rx_chan_e2 != {{(8 - AW_CHAN_W) {1'b0}}, rx_map_chan_e2}) begin
      rx_late_e3 <= AW_RXERR_CHAN;
    end else if (rx_hdr_bad_e2) begin
      rx_late_e3 <= AW_RXERR_HEADER;
    end else if (rx_msg_bad_e2) begin
      rx_late_e3 <= AW_RXERR_MSG;
    end else if (rx_nocell_e2 || !seq_rx_room) begin
      // the sequencer's intake queue of the line is full
      rx_late_e3 <= AW_RXERR_NO_CELL;
    end else begin
      rx_late_e3 <= AW_RXERR_NONE;
    end

    rx_ucsum_zero_e3 <= rx_ucsum_zero_e2;
    rx_early_e4 <= rx_early_e3;
    rx_late_e4 <= rx_late_e3;
    rx_ucsum_zero_e4 <= rx_ucsum_zero_e3;
    rx_early_e5 <= rx_early_e4;
    rx_late_e5 <= rx_late_e4;
    rx_ucsum_zero_e5 <= rx_ucsum_zero_e4;
  end

  // result: descriptor or drop report
  reg [AW_RXERR_W-1:0] rx_cause_c;

  always @(*) begin
    if (rx_early_e5 != AW_RXERR_NONE) begin
      rx_cause_c = rx_early_e5;
    end else if (rx_ip_sum_s6 != SUM_GOOD) begin
      rx_cause_c = AW_RXERR_IP_CSUM;
    end else if (rx_ucsum_zero_e5 || rx_udp_sum_s6 != SUM_GOOD) begin
      rx_cause_c = AW_RXERR_UDP_CSUM;
    end else begin
      rx_cause_c = rx_late_e5;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_desc_valid <= 1'b0;
      rx_drop_valid <= 1'b0;
      rx_drop_cause <= AW_RXERR_NONE;
      rx_drop_free  <= 1'b0;
      rx_frame      <= 1'b0;
    end else begin
      rx_desc_valid <= rx_vld_e5 && rx_cause_c == AW_RXERR_NONE;
      rx_drop_valid <= rx_vld_e5 && rx_cause_c != AW_RXERR_NONE;
      rx_drop_cause <= rx_vld_e5 ? rx_cause_c : AW_RXERR_NONE;
      rx_drop_free  <= rx_vld_e5 && rx_cause_c != AW_RXERR_NONE && rx_any_e5;
      rx_frame      <= rx_vld_e5;
    end
  end

endmodule
