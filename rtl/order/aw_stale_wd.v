module aw_stale_wd (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_line_timeout,
    input wire [2:0] seq_line_up,
    input wire seq_ev_valid,
    input wire [2:0] seq_ev_code,
    input wire [1:0] seq_ev_line,
    input wire [4:0] seq_ev_chan,
    input wire [63:0] seq_ev_time,
    input wire tbl_cm_valid,
    input wire [4:0] tbl_cm_chan,
    input wire [63:0] tbl_cm_seq,
    input wire [2:0] tbl_cm_op,
    input wire tbl_cm_last,
    output wire [31:0] wd_dark,
    output wire [31:0] wd_open,
    output wire [2047:0] wd_since
);

  `include "aw_defs.vh"

  // feed lines a and b, one slot per channel and line
  localparam integer N_FEED = 2;
  localparam integer N_SLOT = AW_N_CHAN * N_FEED;
  localparam integer WORD_W = AW_TIME_W / 2;
  localparam integer HALF_W = WORD_W / 2;

  integer slot;
  integer chan;

  // sampled time, timeout and event
  reg [AW_TIME_W-1:0] now_s1;
  reg [WORD_W-1:0] timeout_s1;
  reg ev_valid_s1;
  reg [AW_CHAN_W:0] ev_slot_s1;
  reg [AW_TIME_W-1:0] ev_time_s1;
  wire ev_feed;

  // last delivery per channel and feed line
  reg [N_SLOT-1:0] seen_q;
  reg [AW_TIME_W-1:0] last_q[0:N_SLOT-1];

  // window bounds
  reg [WORD_W:0] floor_diff;
  reg [WORD_W-1:0] now_hi_dec;
  reg [WORD_W-1:0] floor_lo_s2;
  reg floor_wrap_s2;
  reg [WORD_W-1:0] now_hi_dec_s2;
  reg [WORD_W-1:0] now_hi_flip_s2;
  reg [WORD_W-1:0] ceil_lo_s2;
  reg ceil_wrap_s2;

  // per-slot compares, in halves
  reg [WORD_W-1:0] hi_diff[0:N_SLOT-1];
  reg [N_SLOT-1:0] seen_s3;
  reg [N_SLOT-1:0] above_up_s3;
  reg [N_SLOT-1:0] at_up_s3;
  reg [N_SLOT-1:0] above_lo_s3;
  reg [N_SLOT-1:0] below_up_s3;
  reg [N_SLOT-1:0] level_up_s3;
  reg [N_SLOT-1:0] below_lo_s3;
  reg [N_SLOT-1:0] hi_prev_s3;
  reg [N_SLOT-1:0] hi_now_s3;
  reg floor_wrap_s3;
  reg ceil_wrap_s3;

  // window test
  reg [N_SLOT-1:0] above_floor;
  reg [N_SLOT-1:0] to_now;
  reg [N_SLOT-1:0] alive;
  reg [AW_N_CHAN-1:0] dark_q;

  // event capture
  assign ev_feed = seq_ev_valid && ((seq_ev_line == AW_LINE_A) || (seq_ev_line == AW_LINE_B));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_s1 <= 1'b0;
    end else begin
      ev_valid_s1 <= ev_feed;
    end
  end

  always @(posedge clk) begin
    ev_slot_s1 <= {seq_ev_chan, seq_ev_line[0]};
    ev_time_s1 <= seq_ev_time;
    now_s1 <= ptp_time;
    timeout_s1 <= cfg_line_timeout;
  end

  // the table is written one edge after the sample, so that it lines up with
  // the window bounds taken from the same ptp_time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= {N_SLOT{1'b0}};
    end else if (ev_valid_s1) begin
      seen_q[ev_slot_s1] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ev_valid_s1) begin
      last_q[ev_slot_s1] <= ev_time_s1;
    end
  end

  // A line is alive while now - last < timeout. With floor = now - timeout
  // this is last in (floor, now] modulo 2^64, so the slots only compare their
  // stamp against shared bounds. The window spans at most two high words: the
  // one of now, and the one below when the floor's low word wraps.
  always @(*) begin
    floor_diff = {1'b0, now_s1[WORD_W-1:0]} - {1'b0, timeout_s1};
    now_hi_dec = now_s1[AW_TIME_W-1:WORD_W] - 1'b1;
  end

  // The high word of now differs from the word below it in the bits of
  // now_hi_flip, so a slot tests both with one set of xors.
  always @(posedge clk) begin
    floor_lo_s2 <= floor_diff[WORD_W-1:0];
    floor_wrap_s2 <= floor_diff[WORD_W];
    now_hi_dec_s2 <= now_hi_dec;
    now_hi_flip_s2 <= now_hi_dec ^ now_s1[AW_TIME_W-1:WORD_W];
    ceil_lo_s2 <= now_s1[WORD_W-1:0] + 1'b1;
    ceil_wrap_s2 <= (now_s1[WORD_W-1:0] == {WORD_W{1'b1}});
  end

  // slot compares
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_s3 <= {N_SLOT{1'b0}};
    end else begin
      seen_s3 <= seen_q;
    end
  end

  always @(*) begin
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      hi_diff[slot] = last_q[slot][AW_TIME_W-1:WORD_W] ^ now_hi_dec_s2;
    end
  end

  always @(posedge clk) begin
    floor_wrap_s3 <= floor_wrap_s2;
    ceil_wrap_s3  <= ceil_wrap_s2;
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      above_up_s3[slot] <= last_q[slot][WORD_W-1:HALF_W] > floor_lo_s2[WORD_W-1:HALF_W];
      at_up_s3[slot]    <= last_q[slot][WORD_W-1:HALF_W] == floor_lo_s2[WORD_W-1:HALF_W];
      above_lo_s3[slot] <= last_q[slot][HALF_W-1:0] > floor_lo_s2[HALF_W-1:0];
      below_up_s3[slot] <= last_q[slot][WORD_W-1:HALF_W] < ceil_lo_s2[WORD_W-1:HALF_W];
      level_up_s3[slot] <= last_q[slot][WORD_W-1:HALF_W] == ceil_lo_s2[WORD_W-1:HALF_W];
      below_lo_s3[slot] <= last_q[slot][HALF_W-1:0] < ceil_lo_s2[HALF_W-1:0];
      hi_prev_s3[slot]  <= hi_diff[slot] == {WORD_W{1'b0}};
      hi_now_s3[slot]   <= hi_diff[slot] == now_hi_flip_s2;
    end
  end

  // When the floor's low word wraps, a stamp above it sits in the word below
  // now and any other one in the word of now. The low word of now + 1 wraps
  // only when the low word of now is all ones, and then every stamp is at or
  // below now.
  always @(*) begin
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      above_floor[slot] = above_up_s3[slot] || (at_up_s3[slot] && above_lo_s3[slot]);
      to_now[slot] = ceil_wrap_s3 || below_up_s3[slot] || (level_up_s3[slot] && below_lo_s3[slot]);
      if (floor_wrap_s3) begin
        alive[slot] = seen_s3[slot] && ((above_floor[slot] && hi_prev_s3[slot]) ||
            (!above_floor[slot] && hi_now_s3[slot] && to_now[slot]));
      end else begin
        alive[slot] = seen_s3[slot] && above_floor[slot] && hi_now_s3[slot] && to_now[slot];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dark_q <= {AW_N_CHAN{1'b1}};
    end else begin
      for (chan = 0; chan < AW_N_CHAN; chan = chan + 1) begin
        dark_q[chan] <= !alive[2*chan] && !alive[2*chan+1];
      end
    end
  end

  // gap holes come with the staleness timing work
  assign wd_dark  = dark_q;
  assign wd_open  = {AW_N_CHAN{1'b0}};
  assign wd_since = {(AW_N_CHAN * AW_TIME_W) {1'b0}};

endmodule
