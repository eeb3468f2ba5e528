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
  localparam integer HALF_W = AW_TIME_W / 2;

  integer slot;
  integer chan;

  // last delivery per channel and feed line
  reg [N_SLOT-1:0] seen_q;
  reg [AW_TIME_W-1:0] last_q[0:N_SLOT-1];
  wire ev_feed;
  wire [AW_CHAN_W:0] ev_slot;

  // age, split into halves
  reg [AW_TIME_W-1:0] now_s1;
  reg [N_SLOT-1:0] seen_s2;
  reg [N_SLOT-1:0] borrow_s2;
  reg [HALF_W-1:0] age_lo_s2[0:N_SLOT-1];
  reg [HALF_W-1:0] age_hi_s2[0:N_SLOT-1];
  reg [HALF_W-1:0] timeout_s1;
  reg [HALF_W-1:0] timeout_s2;
  reg [HALF_W:0] diff_lo[0:N_SLOT-1];
  reg [N_SLOT-1:0] silent;
  reg [AW_N_CHAN-1:0] dark_q;

  // event capture
  assign ev_feed = seq_ev_valid && ((seq_ev_line == AW_LINE_A) || (seq_ev_line == AW_LINE_B));
  assign ev_slot = {seq_ev_chan, seq_ev_line[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= {N_SLOT{1'b0}};
    end else if (ev_feed) begin
      seen_q[ev_slot] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ev_feed) begin
      last_q[ev_slot] <= seq_ev_time;
    end
    now_s1 <= ptp_time;
    timeout_s1 <= cfg_line_timeout;
  end

  // both halves of now - last are taken in one stage. The high half is
  // compared against the low half's borrow in the next stage, so the 64-bit
  // age never needs a full-width carry chain.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_s2 <= {N_SLOT{1'b0}};
    end else begin
      seen_s2 <= seen_q;
    end
  end

  always @(*) begin
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      diff_lo[slot] = {1'b0, now_s1[HALF_W-1:0]} - {1'b0, last_q[slot][HALF_W-1:0]};
    end
  end

  always @(posedge clk) begin
    timeout_s2 <= timeout_s1;
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      age_lo_s2[slot] <= diff_lo[slot][HALF_W-1:0];
      borrow_s2[slot] <= diff_lo[slot][HALF_W];
      age_hi_s2[slot] <= now_s1[AW_TIME_W-1:HALF_W] - last_q[slot][AW_TIME_W-1:HALF_W];
    end
  end

  // a line is silent once its age reaches the timeout. The age is unsigned,
  // so a backward step of ptp_time makes it huge and the line silent.
  always @(*) begin
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      silent[slot] = !seen_s2[slot] ||
          (age_hi_s2[slot] != {{(HALF_W - 1) {1'b0}}, borrow_s2[slot]}) ||
          (age_lo_s2[slot] >= timeout_s2);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dark_q <= {AW_N_CHAN{1'b1}};
    end else begin
      for (chan = 0; chan < AW_N_CHAN; chan = chan + 1) begin
        dark_q[chan] <= silent[2*chan] && silent[2*chan+1];
      end
    end
  end

  // gap holes come with the staleness timing work
  assign wd_dark  = dark_q;
  assign wd_open  = {AW_N_CHAN{1'b0}};
  assign wd_since = {(AW_N_CHAN * AW_TIME_W) {1'b0}};

endmodule
