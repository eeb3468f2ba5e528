module aw_stale_wd (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_line_timeout,
    input wire [1:0] rx_desc_valid,
    input wire [9:0] rx_desc_chan,
    input wire [127:0] rx_desc_time,
    input wire seq_hole_valid,
    input wire [2:0] seq_hole_code,
    input wire [4:0] seq_hole_chan,
    input wire [63:0] seq_hole_lo,
    input wire [63:0] seq_hole_hi,
    input wire [63:0] seq_hole_time,
    input wire [63:0] seq_hole_high,
    input wire [31:0] seq_rsy_pend,
    input wire tbl_cm_valid,
    input wire [4:0] tbl_cm_chan,
    input wire [63:0] tbl_cm_seq,
    input wire tbl_cm_last,
    output wire [31:0] wd_dark,
    output wire [31:0] wd_open,
    output wire [2047:0] wd_since,
    output reg wd_evt_valid,
    output reg [7:0] wd_evt_code,
    output reg [31:0] wd_evt_data
);

  `include "aw_defs.vh"

  // feed lines a and b, one slot per channel and line
  localparam integer N_FEED = 2;
  localparam integer N_SLOT = AW_N_CHAN * N_FEED;
  localparam integer WORD_W = AW_TIME_W / 2;
  localparam integer HALF_W = WORD_W / 2;

  integer slot;
  integer chan;

  // sampled time, timeout and deliveries
  reg [AW_TIME_W-1:0] now_s1;
  reg [WORD_W-1:0] timeout_s1;
  reg [N_FEED-1:0] ev_valid_s1;
  reg [AW_CHAN_W-1:0] ev_chan_s1[0:N_FEED-1];
  reg [AW_TIME_W-1:0] ev_time_s1[0:N_FEED-1];
  reg [AW_N_CHAN-1:0] rsy_pend_s1;
  reg [AW_N_CHAN-1:0] rsy_pend_s2;
  reg [AW_N_CHAN-1:0] rsy_pend_s3;

  // hole events. Code 7 in the queue is the merged entry of a channel, known
  // to the engine; on the input it is a set-aside clear, which never enters.
  localparam integer HEV_DEPTH = 16;
  localparam integer HEV_BACKLOG = 8;
  localparam integer HEV_COUNT_W = $clog2(HEV_DEPTH + 1);
  localparam integer HEV_W = AW_HEV_W + AW_CHAN_W + 3 * AW_SEQ_W;
  localparam [AW_HEV_W-1:0] HEV_MERGED = 3'd7;
  reg hev_valid_s1;
  reg [AW_HEV_W-1:0] hev_code_s1;
  reg [AW_CHAN_W-1:0] hev_chan_s1;
  reg [AW_SEQ_W-1:0] hev_lo_s1;
  reg [AW_SEQ_W-1:0] hev_hi_s1;
  reg [AW_TIME_W-1:0] hev_time_s1;
  reg [AW_SEQ_W-1:0] hev_high_s1;
  wire [HEV_W-1:0] hev_in_data;
  wire hev_in_ready;
  wire hev_out_valid;
  wire hev_out_ready;
  wire [HEV_W-1:0] hev_out_data;
  wire [HEV_COUNT_W-1:0] hev_count;
  wire [AW_HEV_W-1:0] hev_code;
  wire [AW_CHAN_W-1:0] hev_chan;
  wire [AW_SEQ_W-1:0] hev_lo;
  wire [AW_SEQ_W-1:0] hev_far;
  wire [AW_TIME_W-1:0] hev_time;
  wire hev_backlog;
  wire hev_push;
  wire [HEV_W-1:0] hev_merged_data;

  // events of a channel merged while the queue is full
  wire hev_hole_s1;
  wire hev_merge;
  wire hev_direct;
  wire hev_start;
  reg [AW_N_CHAN-1:0] mg_pend_q;
  reg [AW_N_CHAN-1:0] mg_resync_q;
  reg [AW_N_CHAN-1:0] mg_open_q;
  reg [AW_N_CHAN-1:0] mg_inc_q;
  reg [AW_TIME_W-1:0] mg_time_q[0:AW_N_CHAN-1];
  reg [AW_SEQ_W-1:0] mg_seq_q[0:AW_N_CHAN-1];
  reg [AW_CHAN_W-1:0] mg_last_q;
  reg [AW_N_CHAN-1:0] mg_above;
  reg mg_any;
  reg [AW_CHAN_W-1:0] mg_chan;
  wire mg_drain;
  wire mg_same;
  reg nx_resync;
  reg nx_open;
  reg nx_inc;
  reg [AW_TIME_W-1:0] nx_time;
  reg [AW_SEQ_W-1:0] nx_seq;
  reg out_resync;
  reg out_inc;
  reg [AW_TIME_W-1:0] out_time;
  reg [AW_SEQ_W-1:0] out_seq;

  // claims and set-aside records bypass the queue
  wire cl_valid;
  wire cl_open;
  wire pk_valid;
  wire pk_open;

  // commits
  reg cm_valid_s1;
  reg [AW_CHAN_W-1:0] cm_chan_s1;
  reg [AW_SEQ_W-1:0] cm_seq_s1;

  // between the hole engine and the output side
  wire [AW_N_CHAN-1:0] adv_req;
  wire adv_take;
  wire [AW_CHAN_W-1:0] adv_take_chan;
  wire [AW_N_CHAN*AW_SEQ_W-1:0] st_commit_seq;
  wire [AW_N_CHAN-1:0] st_head_valid;
  wire [AW_N_CHAN*5-1:0] st_head_slot;
  wire [AW_N_CHAN*3-1:0] st_pops;
  wire [AW_N_CHAN*2-1:0] st_pop_epoch;
  wire [AW_N_CHAN-1:0] st_mark_set;
  wire [AW_N_CHAN-1:0] st_mark_loss;
  wire [AW_N_CHAN*AW_SEQ_W-1:0] st_mark_seq;
  wire [AW_N_CHAN*AW_TIME_W-1:0] st_mark_time;
  wire upd_valid;
  wire [AW_CHAN_W-1:0] upd_chan;
  wire [1:0] upd_epoch;
  wire upd_head_valid;
  wire [4:0] upd_head_slot;
  wire [3:0] upd_e_valid;
  wire [3:0] upd_e_closing;
  wire [255:0] upd_e_thr;
  wire [3:0] upd_e_after_valid;
  wire [255:0] upd_e_after_time;
  wire upd_cur_valid;
  wire [AW_TIME_W-1:0] upd_cur_time;
  wire upd_adv_again;
  wire upd_same_head;
  wire upd_head_reset;
  wire upd_mark_hole;
  wire upd_mark_unrec;
  wire [AW_TIME_W-1:0] upd_mark_time;
  wire [AW_SEQ_W-1:0] upd_mark_seq;
  wire upd_mark_clear;
  wire upd_mark_loss;
  wire ovf_valid;
  wire [AW_CHAN_W-1:0] ovf_chan;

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

  // deliveries of feed lines a and b
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_s1 <= {N_FEED{1'b0}};
      rsy_pend_s1 <= {AW_N_CHAN{1'b0}};
      rsy_pend_s2 <= {AW_N_CHAN{1'b0}};
      rsy_pend_s3 <= {AW_N_CHAN{1'b0}};
    end else begin
      ev_valid_s1 <= rx_desc_valid;
      rsy_pend_s1 <= seq_rsy_pend;
      rsy_pend_s2 <= rsy_pend_s1;
      rsy_pend_s3 <= rsy_pend_s2;
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < N_FEED; slot = slot + 1) begin
      ev_chan_s1[slot] <= rx_desc_chan[slot*AW_CHAN_W+:AW_CHAN_W];
      ev_time_s1[slot] <= rx_desc_time[slot*AW_TIME_W+:AW_TIME_W];
    end
    now_s1 <= ptp_time;
    timeout_s1 <= cfg_line_timeout;
  end

  // the table is written one edge after the sample, so that it lines up with
  // the window bounds taken from the same ptp_time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= {N_SLOT{1'b0}};
    end else begin
      for (slot = 0; slot < N_FEED; slot = slot + 1) begin
        if (ev_valid_s1[slot]) begin
          seen_q[{ev_chan_s1[slot], slot[0]}] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < N_FEED; slot = slot + 1) begin
      if (ev_valid_s1[slot]) begin
        last_q[{ev_chan_s1[slot], slot[0]}] <= ev_time_s1[slot];
      end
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
        dark_q[chan] <= (!alive[2*chan] && !alive[2*chan+1]) || rsy_pend_s3[chan];
      end
    end
  end

  assign wd_dark = dark_q;

  // hole events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hev_valid_s1 <= 1'b0;
    end else begin
      hev_valid_s1 <= seq_hole_valid;
    end
  end

  always @(posedge clk) begin
    hev_code_s1 <= seq_hole_code;
    hev_chan_s1 <= seq_hole_chan;
    hev_lo_s1   <= seq_hole_lo;
    hev_hi_s1   <= seq_hole_hi;
    hev_time_s1 <= seq_hole_time;
    hev_high_s1 <= seq_hole_high;
  end

  // route: claims and set-aside records to the output side, a channel with
  // a merged entry pending keeps merging, the rest to the queue while it has
  // room
  assign cl_valid = hev_valid_s1 &&
      ((hev_code_s1 == AW_HEV_CLAIM_OPEN) || (hev_code_s1 == AW_HEV_CLAIM_CLEAR));
  assign cl_open = (hev_code_s1 == AW_HEV_CLAIM_OPEN);
  assign pk_valid = hev_valid_s1 &&
      ((hev_code_s1 == AW_HEV_PARK_OPEN) || (hev_code_s1 == AW_HEV_PARK_CLEAR));
  assign pk_open = (hev_code_s1 == AW_HEV_PARK_OPEN);
  assign hev_hole_s1 = hev_valid_s1 && !cl_valid && !pk_valid;
  assign hev_merge = hev_hole_s1 && mg_pend_q[hev_chan_s1];
  assign hev_direct = hev_hole_s1 && !mg_pend_q[hev_chan_s1] && hev_in_ready && !mg_any;
  assign hev_start = hev_hole_s1 && !mg_pend_q[hev_chan_s1] && !(hev_in_ready && !mg_any);

  // Merged entries take the queue's room ahead of new events, round robin,
  // so that each leaves within a bounded time however busy the stream is.
  always @(*) begin
    mg_any  = 1'b0;
    mg_chan = {AW_CHAN_W{1'b0}};
    for (chan = AW_N_CHAN - 1; chan >= 0; chan = chan - 1) begin
      mg_above[chan] = mg_pend_q[chan] && (chan > mg_last_q);
      if (mg_pend_q[chan]) begin
        mg_any  = 1'b1;
        mg_chan = chan[AW_CHAN_W-1:0];
      end
    end
    for (chan = AW_N_CHAN - 1; chan >= 0; chan = chan - 1) begin
      if (mg_above[chan]) begin
        mg_chan = chan[AW_CHAN_W-1:0];
      end
    end
  end

  assign mg_drain = mg_any && hev_in_ready;
  assign mg_same  = hev_merge && mg_drain && (mg_chan == hev_chan_s1);

  // The merged sequence is the last one its events saw: an open's last
  // missing sequence (the mark takes it plus one) or a fill's highest seen.
  // A run of resyncs alone is replayed as the last of them.
  always @(*) begin
    nx_resync = mg_resync_q[hev_chan_s1] && !hev_start;
    nx_open = mg_open_q[hev_chan_s1] && !hev_start;
    nx_inc = mg_inc_q[hev_chan_s1];
    nx_time = hev_start ? hev_time_s1 : mg_time_q[hev_chan_s1];
    nx_seq = mg_seq_q[hev_chan_s1];
    case (hev_code_s1)
      AW_HEV_OPEN: begin
        nx_resync = 1'b0;
        nx_open = 1'b1;
        nx_inc = 1'b1;
        nx_seq = hev_hi_s1;
        if (!mg_open_q[hev_chan_s1] || hev_start) begin
          nx_time = hev_time_s1;
        end
      end
      AW_HEV_FILL: begin
        nx_resync = 1'b0;
        nx_inc = 1'b0;
        nx_seq = hev_high_s1;
      end
      default: begin
        if (hev_start || mg_resync_q[hev_chan_s1]) begin
          nx_resync = 1'b1;
          nx_inc = 1'b0;
          nx_seq = hev_lo_s1;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_pend_q   <= {AW_N_CHAN{1'b0}};
      mg_resync_q <= {AW_N_CHAN{1'b0}};
      mg_open_q   <= {AW_N_CHAN{1'b0}};
      mg_inc_q    <= {AW_N_CHAN{1'b0}};
      mg_last_q   <= {AW_CHAN_W{1'b0}};
    end else begin
      if (mg_drain) begin
        mg_pend_q[mg_chan] <= 1'b0;
        mg_last_q <= mg_chan;
      end
      if ((hev_start || hev_merge) && !mg_same) begin
        mg_pend_q[hev_chan_s1]   <= 1'b1;
        mg_resync_q[hev_chan_s1] <= nx_resync;
        mg_open_q[hev_chan_s1]   <= nx_open;
        mg_inc_q[hev_chan_s1]    <= nx_inc;
      end
    end
  end

  always @(posedge clk) begin
    if ((hev_start || hev_merge) && !mg_same) begin
      mg_time_q[hev_chan_s1] <= nx_time;
      mg_seq_q[hev_chan_s1]  <= nx_seq;
    end
  end

  // a merged entry leaving in the cycle its channel merges takes the event along
  always @(*) begin
    out_resync = mg_same ? nx_resync : mg_resync_q[mg_chan];
    out_inc = mg_same ? nx_inc : mg_inc_q[mg_chan];
    out_time = mg_same ? nx_time : mg_time_q[mg_chan];
    out_seq = mg_same ? nx_seq : mg_seq_q[mg_chan];
  end

  // A queued event needs three words: a fill uses its highest seen and no
  // last sequence, and an open the reverse, so the two share one field.
  assign hev_merged_data = {
    out_resync ? AW_HEV_RESYNC : HEV_MERGED,
    mg_chan,
    out_resync ? out_seq : {{(AW_SEQ_W - 1) {1'b0}}, out_inc},
    out_seq,
    out_time
  };

  assign hev_push = hev_direct || mg_drain;
  assign hev_in_data = hev_direct ? {
    hev_code_s1,
    hev_chan_s1,
    hev_lo_s1,
    (hev_code_s1 == AW_HEV_FILL) ? hev_high_s1 : hev_hi_s1,
    hev_time_s1
  } : hev_merged_data;

  aw_fifo #(
      .DEPTH(HEV_DEPTH),
      .WIDTH(HEV_W)
  ) u_hev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hev_push),
      .in_ready (hev_in_ready),
      .in_data  (hev_in_data),
      .out_valid(hev_out_valid),
      .out_ready(hev_out_ready),
      .out_data (hev_out_data),
      .count    (hev_count)
  );

  assign {hev_code, hev_chan, hev_lo, hev_far, hev_time} = hev_out_data;
  assign hev_backlog = (hev_count >= HEV_BACKLOG[HEV_COUNT_W-1:0]);

  // last record of each packet, taken at the order's edge 5
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_valid_s1 <= 1'b0;
    end else begin
      cm_valid_s1 <= tbl_cm_valid && tbl_cm_last;
    end
  end

  always @(posedge clk) begin
    cm_chan_s1 <= tbl_cm_chan;
    cm_seq_s1  <= tbl_cm_seq;
  end

  aw_stale_wd_hole u_hole (
      .clk              (clk),
      .rst_n            (rst_n),
      .ev_valid         (hev_out_valid),
      .ev_ready         (hev_out_ready),
      .ev_code          (hev_code),
      .ev_chan          (hev_chan),
      .ev_lo            (hev_lo),
      .ev_hi            (hev_far),
      .ev_time          (hev_time),
      .ev_high          (hev_far),
      .ev_backlog       (hev_backlog),
      .adv_req          (adv_req),
      .adv_take         (adv_take),
      .adv_take_chan    (adv_take_chan),
      .st_commit_seq    (st_commit_seq),
      .st_head_valid    (st_head_valid),
      .st_head_slot     (st_head_slot),
      .st_pops          (st_pops),
      .st_pop_epoch     (st_pop_epoch),
      .st_mark_set      (st_mark_set),
      .st_mark_loss     (st_mark_loss),
      .st_mark_seq      (st_mark_seq),
      .st_mark_time     (st_mark_time),
      .upd_valid        (upd_valid),
      .upd_chan         (upd_chan),
      .upd_epoch        (upd_epoch),
      .upd_head_valid   (upd_head_valid),
      .upd_head_slot    (upd_head_slot),
      .upd_e_valid      (upd_e_valid),
      .upd_e_closing    (upd_e_closing),
      .upd_e_thr        (upd_e_thr),
      .upd_e_after_valid(upd_e_after_valid),
      .upd_e_after_time (upd_e_after_time),
      .upd_cur_valid    (upd_cur_valid),
      .upd_cur_time     (upd_cur_time),
      .upd_adv_again    (upd_adv_again),
      .upd_same_head    (upd_same_head),
      .upd_head_reset   (upd_head_reset),
      .upd_mark_hole    (upd_mark_hole),
      .upd_mark_unrec   (upd_mark_unrec),
      .upd_mark_time    (upd_mark_time),
      .upd_mark_seq     (upd_mark_seq),
      .upd_mark_clear   (upd_mark_clear),
      .upd_mark_loss    (upd_mark_loss),
      .ovf_valid        (ovf_valid),
      .ovf_chan         (ovf_chan)
  );

  aw_stale_wd_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .cm_valid         (cm_valid_s1),
      .cm_chan          (cm_chan_s1),
      .cm_seq           (cm_seq_s1),
      .upd_valid        (upd_valid),
      .upd_chan         (upd_chan),
      .upd_epoch        (upd_epoch),
      .upd_head_valid   (upd_head_valid),
      .upd_head_slot    (upd_head_slot),
      .upd_e_valid      (upd_e_valid),
      .upd_e_closing    (upd_e_closing),
      .upd_e_thr        (upd_e_thr),
      .upd_e_after_valid(upd_e_after_valid),
      .upd_e_after_time (upd_e_after_time),
      .upd_cur_valid    (upd_cur_valid),
      .upd_cur_time     (upd_cur_time),
      .upd_adv_again    (upd_adv_again),
      .upd_same_head    (upd_same_head),
      .upd_head_reset   (upd_head_reset),
      .upd_mark_hole    (upd_mark_hole),
      .upd_mark_unrec   (upd_mark_unrec),
      .upd_mark_time    (upd_mark_time),
      .upd_mark_seq     (upd_mark_seq),
      .upd_mark_clear   (upd_mark_clear),
      .upd_mark_loss    (upd_mark_loss),
      .cl_valid         (cl_valid),
      .cl_open          (cl_open),
      .cl_chan          (hev_chan_s1),
      .cl_time          (hev_time_s1),
      .pk_valid         (pk_valid),
      .pk_open          (pk_open),
      .pk_chan          (hev_chan_s1),
      .pk_time          (hev_time_s1),
      .adv_req          (adv_req),
      .adv_take         (adv_take),
      .adv_take_chan    (adv_take_chan),
      .st_commit_seq    (st_commit_seq),
      .st_head_valid    (st_head_valid),
      .st_head_slot     (st_head_slot),
      .st_pops          (st_pops),
      .st_pop_epoch     (st_pop_epoch),
      .st_mark_set      (st_mark_set),
      .st_mark_loss     (st_mark_loss),
      .st_mark_seq      (st_mark_seq),
      .st_mark_time     (st_mark_time),
      .wd_open          (wd_open),
      .wd_since         (wd_since)
  );

  // hole not recorded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_evt_valid <= 1'b0;
    end else begin
      wd_evt_valid <= ovf_valid;
    end
  end

  always @(posedge clk) begin
    wd_evt_code <= AW_EVT_WD_OVERFLOW;
    wd_evt_data <= {{(AW_EVT_DATA_W - AW_CHAN_W) {1'b0}}, ovf_chan};
  end

endmodule
