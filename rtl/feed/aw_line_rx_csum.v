module aw_line_rx_csum (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [63:0] in_data,
    input  wire [ 7:0] in_beat,
    input  wire        in_vlan,
    input  wire [16:0] in_udp_end,
    output reg  [16:0] out_ip_sum,
    output reg  [16:0] out_udp_sum
);

  `include "aw_defs.vh"

  localparam integer BEAT_W = 8;
  localparam integer POS_W = 12;
  localparam integer END_W = 17;
  localparam integer LANE_W = 3;
  localparam integer WORDS = AW_DATA_W / 16;
  localparam integer PAIR_W = 18;
  localparam integer ACC_W = 27;
  localparam integer TOT_W = 28;
  localparam integer FOLD_W = 17;

  localparam integer OFS_IP = AW_L2_HDR_BYTES;
  localparam integer OFS_SRC_IP = OFS_IP + 12;
  localparam integer OFS_UDP = OFS_IP + AW_IP_HDR_BYTES;
  localparam integer IP_LO_VLAN_I = OFS_IP + AW_VLAN_TAG_BYTES;
  localparam integer IP_HI_VLAN_I = OFS_UDP + AW_VLAN_TAG_BYTES;
  localparam integer UDP_LO_VLAN_I = OFS_SRC_IP + AW_VLAN_TAG_BYTES;

  localparam [POS_W-1:0] IP_LO = OFS_IP[POS_W-1:0];
  localparam [POS_W-1:0] IP_LO_VLAN = IP_LO_VLAN_I[POS_W-1:0];
  localparam [POS_W-1:0] IP_HI = OFS_UDP[POS_W-1:0];
  localparam [POS_W-1:0] IP_HI_VLAN = IP_HI_VLAN_I[POS_W-1:0];
  localparam [POS_W-1:0] UDP_LO = OFS_SRC_IP[POS_W-1:0];
  localparam [POS_W-1:0] UDP_LO_VLAN = UDP_LO_VLAN_I[POS_W-1:0];

  // the udp length word sits in beat 4 (word 3), or in beat 5 (word 1) with a tag
  localparam [BEAT_W-1:0] BEAT_ULEN = 8'd4;
  localparam [BEAT_W-1:0] BEAT_ULEN_VLAN = 8'd5;
  localparam [BEAT_W-1:0] BEAT_TOTLEN = 8'd3;
  localparam [ACC_W-1:0] PSEUDO_PROTO = {{(ACC_W - 8) {1'b0}}, AW_IP_PROTO_UDP};

  integer k;

  function [15:0] word_be;
    input [63:0] data;
    input integer index;
    begin
      word_be = {data[16*index+:8], data[16*index+8+:8]};
    end
  endfunction

  function [16:0] word_dbl;
    input [15:0] word;
    input dbl;
    begin
      word_dbl = dbl ? {word, 1'b0} : {1'b0, word};
    end
  endfunction

  function [ACC_W-1:0] acc_ext;
    input [PAIR_W-1:0] pair;
    begin
      acc_ext = {{(ACC_W - PAIR_W) {1'b0}}, pair};
    end
  endfunction

  // byte masks
  reg [     63:0] cs_ip_mask_c;
  reg [     63:0] cs_udp_mask_c;
  reg [WORDS-1:0] cs_dbl_c;
  reg [POS_W-1:0] cs_pos_c;

  always @(*) begin
    for (k = 0; k < AW_KEEP_W; k = k + 1) begin
      cs_pos_c = {1'b0, in_beat, k[LANE_W-1:0]};
      cs_ip_mask_c[8*k+:8] = {8{
        in_valid &&
        (in_vlan ? (cs_pos_c >= IP_LO_VLAN && cs_pos_c < IP_HI_VLAN) :
                   (cs_pos_c >= IP_LO && cs_pos_c < IP_HI))
      }};
      cs_udp_mask_c[8*k+:8] = {8{
        in_valid &&
        (cs_pos_c >= (in_vlan ? UDP_LO_VLAN : UDP_LO)) &&
        (in_beat <= BEAT_TOTLEN || {{(END_W - POS_W) {1'b0}}, cs_pos_c} < in_udp_end)
      }};
    end
    cs_dbl_c = {WORDS{1'b0}};
    if (in_vlan) begin
      cs_dbl_c[1] = in_beat == BEAT_ULEN_VLAN;
    end else begin
      cs_dbl_c[3] = in_beat == BEAT_ULEN;
    end
  end

  reg              cs_first_s2;
  reg              cs_first_s3;
  reg [      63:0] cs_ip_s2;
  reg [      63:0] cs_udp_s2;
  reg [ WORDS-1:0] cs_dbl_s2;
  reg [PAIR_W-1:0] cs_ip_pair0_s3;
  reg [PAIR_W-1:0] cs_ip_pair1_s3;
  reg [PAIR_W-1:0] cs_udp_pair0_s3;
  reg [PAIR_W-1:0] cs_udp_pair1_s3;
  reg [ ACC_W-1:0] cs_ip_acc0_s4;
  reg [ ACC_W-1:0] cs_ip_acc1_s4;
  reg [ ACC_W-1:0] cs_udp_acc0_s4;
  reg [ ACC_W-1:0] cs_udp_acc1_s4;
  reg [ TOT_W-1:0] cs_ip_tot_s5;
  reg [ TOT_W-1:0] cs_udp_tot_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_first_s2 <= 1'b0;
      cs_first_s3 <= 1'b0;
    end else begin
      cs_first_s2 <= in_valid && in_beat == {BEAT_W{1'b0}};
      cs_first_s3 <= cs_first_s2;
    end
  end

  always @(posedge clk) begin
    cs_ip_s2 <= in_data & cs_ip_mask_c;
    cs_udp_s2 <= in_data & cs_udp_mask_c;
    cs_dbl_s2 <= cs_dbl_c;

    // pair sums
    cs_ip_pair0_s3 <= word_dbl(word_be(cs_ip_s2, 0), 1'b0) + word_dbl(word_be(cs_ip_s2, 1), 1'b0);
    cs_ip_pair1_s3 <= word_dbl(word_be(cs_ip_s2, 2), 1'b0) + word_dbl(word_be(cs_ip_s2, 3), 1'b0);
    cs_udp_pair0_s3 <= word_dbl(
        word_be(cs_udp_s2, 0), cs_dbl_s2[0]
    ) + word_dbl(
        word_be(cs_udp_s2, 1), cs_dbl_s2[1]
    );
    cs_udp_pair1_s3 <= word_dbl(
        word_be(cs_udp_s2, 2), cs_dbl_s2[2]
    ) + word_dbl(
        word_be(cs_udp_s2, 3), cs_dbl_s2[3]
    );

    // accumulate; the pseudo header protocol seeds the udp sum and its length word counts twice
    cs_ip_acc0_s4 <= (cs_first_s3 ? {ACC_W{1'b0}} : cs_ip_acc0_s4) + acc_ext(cs_ip_pair0_s3);
    cs_ip_acc1_s4 <= (cs_first_s3 ? {ACC_W{1'b0}} : cs_ip_acc1_s4) + acc_ext(cs_ip_pair1_s3);
    cs_udp_acc0_s4 <= (cs_first_s3 ? PSEUDO_PROTO : cs_udp_acc0_s4) + acc_ext(cs_udp_pair0_s3);
    cs_udp_acc1_s4 <= (cs_first_s3 ? {ACC_W{1'b0}} : cs_udp_acc1_s4) + acc_ext(cs_udp_pair1_s3);

    // total and fold
    cs_ip_tot_s5 <= cs_ip_acc0_s4 + cs_ip_acc1_s4;
    cs_udp_tot_s5 <= cs_udp_acc0_s4 + cs_udp_acc1_s4;
    out_ip_sum <= {1'b0, cs_ip_tot_s5[15:0]} +
        {{(FOLD_W + 16 - TOT_W) {1'b0}}, cs_ip_tot_s5[TOT_W-1:16]};
    out_udp_sum <= {1'b0, cs_udp_tot_s5[15:0]} +
        {{(FOLD_W + 16 - TOT_W) {1'b0}}, cs_udp_tot_s5[TOT_W-1:16]};
  end

endmodule
