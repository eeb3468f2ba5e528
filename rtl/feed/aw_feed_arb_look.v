module aw_feed_arb_look #(
    parameter integer CELL_W = 12,
    parameter integer META_W = 111,
    parameter integer META_HELD = 0,
    parameter integer META_CHAN_LSB = 2,
    parameter integer META_SESS_LSB = 7,
    parameter integer META_SEQ_LSB = 39,
    parameter integer META_GEN_LSB = 103
) (
    input wire clk,
    input wire rst_n,
    input wire look_in,
    input wire probe_in,
    input wire [1:0] line_in,
    input wire [4:0] chan_in,
    input wire [31:0] sess_in,
    input wire [63:0] seq_in,
    input wire [CELL_W-1:0] cell_in,
    input wire [63:0] time_in,
    input wire [7:0] gen_in,
    input wire [CELL_W-1:0] ring_rdata,
    input wire [META_W-1:0] meta_rdata,
    output wire look_s7,
    output wire [4:0] c_s7,
    output wire [31:0] sess_s7,
    output wire [63:0] s_s7,
    output wire [CELL_W-1:0] cell_s7,
    output wire [7:0] gen_s7,
    output wire dup_s7,
    input wire [10:0] e_low_s7,
    output wire v_s5,
    output wire probe_s5,
    output wire [4:0] c_s5,
    output wire [63:0] s_s5,
    output wire v_s6,
    output wire probe_s6,
    output wire [4:0] c_s6,
    output wire [63:0] s_s6,
    output wire [CELL_W-1:0] found_s5,
    output wire v_s8,
    output wire probe_s8,
    output wire [1:0] line_s8,
    output wire [4:0] c_s8,
    output wire [31:0] sess_s8,
    output wire [63:0] s_s8,
    output wire [CELL_W-1:0] cell_s8,
    output wire [63:0] time_s8,
    output wire [7:0] gen_s8,
    output wire hit_s8,
    output wire dup_s8
);

  `include "aw_defs.vh"

  // one descriptor per stage, s5 to s8
  reg [3:0] valid_q;
  reg [3:0] probe_q;
  reg [1:0] line_q[0:3];
  reg [AW_CHAN_W-1:0] chan_q[0:3];
  reg [AW_FSESS_W-1:0] sess_q[0:3];
  reg [AW_SEQ_W-1:0] seq_q[0:3];
  reg [CELL_W-1:0] cell_q[0:3];
  reg [AW_TIME_W-1:0] time_q[0:3];
  reg [AW_HOLD_GEN_W-1:0] gen_q[0:3];
  reg [CELL_W-1:0] found_q;
  reg [META_W-1:0] meta_s7;
  reg hit_q;
  reg dup_q;
  wire hit_s7;
  wire [10:0] past_diff;

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 4'd0;
    end else begin
      valid_q <= {valid_q[2:0], look_in};
    end
  end

  always @(posedge clk) begin
    probe_q   <= {probe_q[2:0], probe_in};
    line_q[0] <= line_in;
    chan_q[0] <= chan_in;
    sess_q[0] <= sess_in;
    seq_q[0]  <= seq_in;
    cell_q[0] <= cell_in;
    time_q[0] <= time_in;
    gen_q[0]  <= gen_in;
    for (i = 1; i < 4; i = i + 1) begin
      line_q[i] <= line_q[i-1];
      chan_q[i] <= chan_q[i-1];
      sess_q[i] <= sess_q[i-1];
      seq_q[i]  <= seq_q[i-1];
      cell_q[i] <= cell_q[i-1];
      time_q[i] <= time_q[i-1];
      gen_q[i]  <= gen_q[i-1];
    end

    // ring data at s5 names the meta entry, read back at s7
    found_q <= ring_rdata;
    meta_s7 <= meta_rdata;

    hit_q   <= hit_s7;
    dup_q   <= dup_s7;
  end

  // ring hit: held, and channel, session, full sequence and generation match.
  // the compare is made at s7 so that the ring and meta writes of s8 can be
  // registered a cycle ahead.
  assign hit_s7 = meta_s7[META_HELD] && (meta_s7[META_CHAN_LSB+:AW_CHAN_W] == chan_q[2]) &&
      (meta_s7[META_SESS_LSB+:AW_FSESS_W] == sess_q[2]) &&
      (meta_s7[META_SEQ_LSB+:AW_SEQ_W] == seq_q[2]) &&
      (meta_s7[META_GEN_LSB+:AW_HOLD_GEN_W] == gen_q[2]);

  // an advance that cleared the entry before the meta read at s5 had moved E
  // past it by s7, so E is sampled there.
  assign past_diff = seq_q[2][10:0] - e_low_s7;
  assign dup_s7 = hit_s7 || past_diff[10];

  assign look_s7 = valid_q[2] && !probe_q[2];
  assign c_s7 = chan_q[2];
  assign sess_s7 = sess_q[2];
  assign s_s7 = seq_q[2];
  assign cell_s7 = cell_q[2];
  assign gen_s7 = gen_q[2];

  wire unused_diff;
  assign unused_diff = &{1'b0, past_diff[9:0]};

  assign v_s5 = valid_q[0];
  assign probe_s5 = probe_q[0];
  assign c_s5 = chan_q[0];
  assign s_s5 = seq_q[0];
  assign v_s6 = valid_q[1];
  assign probe_s6 = probe_q[1];
  assign c_s6 = chan_q[1];
  assign s_s6 = seq_q[1];
  assign found_s5 = found_q;
  assign v_s8 = valid_q[3];
  assign probe_s8 = probe_q[3];
  assign line_s8 = line_q[3];
  assign c_s8 = chan_q[3];
  assign sess_s8 = sess_q[3];
  assign s_s8 = seq_q[3];
  assign cell_s8 = cell_q[3];
  assign time_s8 = time_q[3];
  assign gen_s8 = gen_q[3];
  assign hit_s8 = hit_q;
  assign dup_s8 = dup_q;

endmodule
