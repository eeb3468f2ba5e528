module aw_gap_rtx (
    input wire clk,
    input wire rst_n,
    input wire [47:0] cfg_rtx_dst_mac,
    input wire [47:0] cfg_rtx_src_mac,
    input wire [31:0] cfg_rtx_src_ip,
    input wire [31:0] cfg_rtx_dst_ip,
    input wire [15:0] cfg_rtx_src_port,
    input wire [15:0] cfg_rtx_dst_port,
    input wire req_valid,
    output wire req_take,
    input wire [4:0] req_chan,
    input wire [31:0] req_sess,
    input wire [63:0] req_first,
    input wire [12:0] req_count,
    output wire rtx_sent,
    output wire rtx_start,
    output wire [63:0] m_rtx_tdata,
    output wire [7:0] m_rtx_tkeep,
    output wire m_rtx_tlast,
    output wire m_rtx_tvalid,
    input wire m_rtx_tready
);

  `include "aw_defs.vh"

  localparam integer BEAT_W = $clog2(AW_RTX_BEATS);
  localparam integer BEAT_LAST_N = AW_RTX_BEATS - 1;
  localparam [BEAT_W-1:0] BEAT_LAST = BEAT_LAST_N[BEAT_W-1:0];
  localparam integer CFG_W = 2 * 48 + 2 * 32 + 2 * 16;
  localparam [15:0] IP_WORD_TTL_PROTO = {AW_RTX_IP_TTL, AW_IP_PROTO_UDP};
  localparam [18:0] IP_SUM_FIXED = {3'd0, AW_RTX_IP_VER_IHL, 8'd0} + {3'd0, AW_RTX_IP_TOTAL_LEN} +
      {3'd0, AW_RTX_IP_FLAGS_DF} + {3'd0, IP_WORD_TTL_PROTO};

  // header checksum pipeline
  reg [16:0] sum_src_s1;
  reg [16:0] sum_dst_s1;
  reg [18:0] sum_s2;
  reg [16:0] fold_s3;
  reg [15:0] csum_s4;

  // configuration delayed alongside its checksum
  reg [47:0] dst_mac_s1;
  reg [47:0] src_mac_s1;
  reg [31:0] src_ip_s1;
  reg [31:0] dst_ip_s1;
  reg [15:0] src_port_s1;
  reg [15:0] dst_port_s1;
  reg [CFG_W-1:0] cfg_s2;
  reg [CFG_W-1:0] cfg_s3;
  reg [CFG_W-1:0] cfg_s4;

  // frame being sent
  reg frame_busy_q;
  reg [BEAT_W-1:0] beat_q;
  reg [CFG_W-1:0] frame_cfg_q;
  reg [15:0] frame_csum_q;
  reg [4:0] frame_chan_q;
  reg [31:0] frame_sess_q;
  reg [63:0] frame_first_q;
  reg [15:0] frame_count_q;

  // output register
  reg tvalid_q;
  reg [63:0] tdata_q;
  reg [7:0] tkeep_q;
  reg tlast_q;
  reg thead_q;
  reg start_q;
  reg sent_q;

  wire out_free;
  wire beat_issue;
  reg [63:0] beat_data;

  wire [47:0] dmac;
  wire [47:0] smac;
  wire [31:0] sip;
  wire [31:0] dip;
  wire [15:0] sport;
  wire [15:0] dport;

  // checksum of the fixed words and both addresses
  always @(posedge clk) begin
    sum_src_s1 <= {1'b0, cfg_rtx_src_ip[31:16]} + {1'b0, cfg_rtx_src_ip[15:0]};
    sum_dst_s1 <= {1'b0, cfg_rtx_dst_ip[31:16]} + {1'b0, cfg_rtx_dst_ip[15:0]};
    dst_mac_s1 <= cfg_rtx_dst_mac;
    src_mac_s1 <= cfg_rtx_src_mac;
    src_ip_s1 <= cfg_rtx_src_ip;
    dst_ip_s1 <= cfg_rtx_dst_ip;
    src_port_s1 <= cfg_rtx_src_port;
    dst_port_s1 <= cfg_rtx_dst_port;

    sum_s2 <= {2'd0, sum_src_s1} + {2'd0, sum_dst_s1} + IP_SUM_FIXED;
    cfg_s2 <= {dst_mac_s1, src_mac_s1, src_ip_s1, dst_ip_s1, src_port_s1, dst_port_s1};

    fold_s3 <= {1'b0, sum_s2[15:0]} + {14'd0, sum_s2[18:16]};
    cfg_s3 <= cfg_s2;

    csum_s4 <= ~(fold_s3[15:0] +{15'd0, fold_s3[16]});
    cfg_s4 <= cfg_s3;
  end

  // frame sequencing
  assign out_free   = !tvalid_q || m_rtx_tready;
  assign beat_issue = frame_busy_q && out_free;
  assign req_take   = req_valid && !frame_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_busy_q <= 1'b0;
      beat_q <= {BEAT_W{1'b0}};
    end else begin
      if (req_take) begin
        frame_busy_q <= 1'b1;
        beat_q <= {BEAT_W{1'b0}};
      end else if (beat_issue) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == BEAT_LAST) begin
          frame_busy_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (req_take) begin
      frame_cfg_q   <= cfg_s4;
      frame_csum_q  <= csum_s4;
      frame_chan_q  <= req_chan;
      frame_sess_q  <= req_sess;
      frame_first_q <= req_first;
      frame_count_q <= {{(AW_RTX_COUNT_W - AW_GAP_CNT_W) {1'b0}}, req_count};
    end
  end

  // beat contents, byte k of a beat in bits 8k+7:8k
  assign {dmac, smac, sip, dip, sport, dport} = frame_cfg_q;

  always @(*) begin
    case (beat_q)
      3'd0:
      beat_data = {
        smac[39:32],
        smac[47:40],
        dmac[7:0],
        dmac[15:8],
        dmac[23:16],
        dmac[31:24],
        dmac[39:32],
        dmac[47:40]
      };
      3'd1:
      beat_data = {
        8'd0,
        AW_RTX_IP_VER_IHL,
        AW_ETYPE_IPV4[7:0],
        AW_ETYPE_IPV4[15:8],
        smac[7:0],
        smac[15:8],
        smac[23:16],
        smac[31:24]
      };
      3'd2:
      beat_data = {
        AW_IP_PROTO_UDP,
        AW_RTX_IP_TTL,
        AW_RTX_IP_FLAGS_DF[7:0],
        AW_RTX_IP_FLAGS_DF[15:8],
        16'd0,
        AW_RTX_IP_TOTAL_LEN[7:0],
        AW_RTX_IP_TOTAL_LEN[15:8]
      };
      3'd3:
      beat_data = {
        dip[23:16],
        dip[31:24],
        sip[7:0],
        sip[15:8],
        sip[23:16],
        sip[31:24],
        frame_csum_q[7:0],
        frame_csum_q[15:8]
      };
      3'd4:
      beat_data = {
        AW_RTX_UDP_LEN[7:0],
        AW_RTX_UDP_LEN[15:8],
        dport[7:0],
        dport[15:8],
        sport[7:0],
        sport[15:8],
        dip[7:0],
        dip[15:8]
      };
      3'd5:
      beat_data = {frame_sess_q[15:0], frame_count_q, 3'd0, frame_chan_q, AW_FEED_VERSION, 16'd0};
      3'd6: beat_data = {frame_first_q[47:0], frame_sess_q[31:16]};
      default: beat_data = {32'd0, 16'd0, frame_first_q[63:48]};
    endcase
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
      thead_q  <= 1'b0;
      start_q  <= 1'b0;
      sent_q   <= 1'b0;
    end else begin
      if (out_free) begin
        tvalid_q <= beat_issue;
        tlast_q  <= beat_issue && (beat_q == BEAT_LAST);
        thead_q  <= beat_issue && (beat_q == {BEAT_W{1'b0}});
      end
      start_q <= tvalid_q && m_rtx_tready && thead_q;
      sent_q  <= tvalid_q && m_rtx_tready && tlast_q;
    end
  end

  always @(posedge clk) begin
    if (beat_issue) begin
      tdata_q <= beat_data;
      tkeep_q <= (beat_q == BEAT_LAST) ? AW_RTX_LAST_KEEP : {AW_KEEP_W{1'b1}};
    end
  end

  assign m_rtx_tdata = tdata_q;
  assign m_rtx_tkeep = tkeep_q;
  assign m_rtx_tlast = tlast_q;
  assign m_rtx_tvalid = tvalid_q;
  assign rtx_sent = sent_q;
  assign rtx_start = start_q;

endmodule
