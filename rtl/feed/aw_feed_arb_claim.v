module aw_feed_arb_claim (
    input wire clk,
    input wire rst_n,
    input wire [31:0] cfg_line_timeout,
    input wire [31:0] sel_s1,
    input wire [31:0] sess_s1,
    input wire [63:0] seq_s1,
    input wire [63:0] time_s1,
    input wire [63:0] e_s1,
    input wire [4:0] chan_s2,
    input wire line_b_s2,
    input wire other_up_s2,
    input wire new_sess_s2,
    input wire [31:0] sess_s2,
    input wire [63:0] seq_s2,
    input wire [63:0] seq_next_s2,
    input wire [63:0] time_s2,
    input wire claim_pkt_s2,
    input wire contra_s2,
    input wire below_pkt_s2,
    input wire above_pkt_s2,
    input wire clear_s2,
    output wire accept_s2,
    output wire [63:0] accept_seq_s2,
    output wire [31:0] accept_sess_s2,
    output wire below_fire_s2,
    output wire [63:0] below_low_s2,
    output reg ev_en_s2,
    output reg [2:0] ev_code_s2,
    output reg [63:0] ev_time_s2
);

  `include "aw_defs.vh"
  `include "aw_feed_arith.vh"

  localparam integer NC = AW_N_CHAN;
  localparam integer CW = AW_CLAIM_CNT_W;
  localparam integer SUCC_LAST_INT = AW_JUMP_SUCC - 1;
  localparam [CW-1:0] SUCC_LAST = SUCC_LAST_INT[CW-1:0];

  integer i;

  // claims per channel, one per feed line (index 0 feed A, 1 feed B)
  reg [NC-1:0] cv_q[0:1];
  reg [AW_SEQ_W-1:0] cseq_q[0:1][0:NC-1];
  reg [AW_FSESS_W-1:0] csess_q[0:1][0:NC-1];
  reg [AW_TIME_W-1:0] ctime_q[0:1][0:NC-1];
  reg [AW_SEQ_W-1:0] cnext_q[0:1][0:NC-1];
  reg [CW-1:0] ccnt_q[0:1][0:NC-1];
  reg [NC-1:0] clevel_q[0:1];

  // highest current-session sequence each line delivered below E + 1024
  reg [NC-1:0] lv_q[0:1];
  reg [AW_SEQ_W-1:0] lseq_q[0:1][0:NC-1];

  // runs of packets below E
  reg [NC-1:0] bv_q;
  reg [AW_TIME_W-1:0] btime_q[0:NC-1];
  reg [AW_SEQ_W-1:0] blow_q[0:NC-1];

  // s1 select and subtract halves, per line
  reg [AW_SEQ_W-1:0] cseq_s1[0:1];
  reg [AW_FSESS_W-1:0] csess_s1[0:1];
  reg [AW_TIME_W-1:0] ctime_s1[0:1];
  reg [AW_SEQ_W-1:0] cnext_s1[0:1];
  reg [CW-1:0] ccnt_s1[0:1];
  reg [AW_SEQ_W-1:0] lseq_s1[0:1];
  reg [AW_TIME_W-1:0] btime_s1;
  reg [AW_SEQ_W-1:0] blow_s1;

  always @(*) begin
    btime_s1 = {AW_TIME_W{1'b0}};
    blow_s1  = {AW_SEQ_W{1'b0}};
    for (i = 0; i < 2; i = i + 1) begin
      cseq_s1[i]  = {AW_SEQ_W{1'b0}};
      csess_s1[i] = {AW_FSESS_W{1'b0}};
      ctime_s1[i] = {AW_TIME_W{1'b0}};
      cnext_s1[i] = {AW_SEQ_W{1'b0}};
      ccnt_s1[i]  = {CW{1'b0}};
      lseq_s1[i]  = {AW_SEQ_W{1'b0}};
    end
    for (i = 0; i < NC; i = i + 1) begin
      cseq_s1[0] = cseq_s1[0] | (cseq_q[0][i] & {AW_SEQ_W{sel_s1[i]}});
      cseq_s1[1] = cseq_s1[1] | (cseq_q[1][i] & {AW_SEQ_W{sel_s1[i]}});
      csess_s1[0] = csess_s1[0] | (csess_q[0][i] & {AW_FSESS_W{sel_s1[i]}});
      csess_s1[1] = csess_s1[1] | (csess_q[1][i] & {AW_FSESS_W{sel_s1[i]}});
      ctime_s1[0] = ctime_s1[0] | (ctime_q[0][i] & {AW_TIME_W{sel_s1[i]}});
      ctime_s1[1] = ctime_s1[1] | (ctime_q[1][i] & {AW_TIME_W{sel_s1[i]}});
      cnext_s1[0] = cnext_s1[0] | (cnext_q[0][i] & {AW_SEQ_W{sel_s1[i]}});
      cnext_s1[1] = cnext_s1[1] | (cnext_q[1][i] & {AW_SEQ_W{sel_s1[i]}});
      ccnt_s1[0] = ccnt_s1[0] | (ccnt_q[0][i] & {CW{sel_s1[i]}});
      ccnt_s1[1] = ccnt_s1[1] | (ccnt_q[1][i] & {CW{sel_s1[i]}});
      lseq_s1[0] = lseq_s1[0] | (lseq_q[0][i] & {AW_SEQ_W{sel_s1[i]}});
      lseq_s1[1] = lseq_s1[1] | (lseq_q[1][i] & {AW_SEQ_W{sel_s1[i]}});
      btime_s1 = btime_s1 | (btime_q[i] & {AW_TIME_W{sel_s1[i]}});
      blow_s1 = blow_s1 | (blow_q[i] & {AW_SEQ_W{sel_s1[i]}});
    end
  end

  reg [1:0] cv_s2;
  reg [1:0] sess_eq_s2;
  reg [1:0] next_eq_s2;
  reg [32:0] dseq_lo_s2[0:1];
  reg [32:0] dseq_hi_s2[0:1];
  reg [32:0] dtime_lo_s2[0:1];
  reg [32:0] dtime_hi_s2[0:1];
  reg [AW_SEQ_W-1:0] cseq_s2[0:1];
  reg [AW_FSESS_W-1:0] csess_s2[0:1];
  reg [CW-1:0] ccnt_s2[0:1];
  reg [AW_TIME_W-1:0] ctime_s2[0:1];
  reg [1:0] lv_s2;
  reg [32:0] dlast_lo_s2[0:1];
  reg [32:0] dlast_hi_s2[0:1];
  reg [32:0] dle_lo_s2[0:1];
  reg [32:0] dle_hi_s2[0:1];
  reg [1:0] clevel_s2;
  reg bv_s2;
  reg dlow_borrow_s2;
  wire [32:0] dlow_lo_s1;
  reg [32:0] dlow_hi_s2;
  reg [32:0] dbt_lo_s2;
  reg [32:0] dbt_hi_s2;
  reg [AW_SEQ_W-1:0] blow_s2;

  assign dlow_lo_s1 = sub_fast(seq_s1[31:0], blow_s1[31:0]);

  // only the borrow of the low half is needed
  wire unused_dlow;
  assign unused_dlow = &{1'b0, dlow_lo_s1[31:0]};

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) begin
      cv_s2[i] <= |(cv_q[i] & sel_s1);
      sess_eq_s2[i] <= (csess_s1[i] == sess_s1);
      next_eq_s2[i] <= (cnext_s1[i] == seq_s1);
      dseq_lo_s2[i] <= sub_fast(seq_s1[31:0], cseq_s1[i][31:0]);
      dseq_hi_s2[i] <= sub_fast(seq_s1[63:32], cseq_s1[i][63:32]);
      dtime_lo_s2[i] <= sub_fast(time_s1[31:0], ctime_s1[i][31:0]);
      dtime_hi_s2[i] <= sub_fast(time_s1[63:32], ctime_s1[i][63:32]);
      cseq_s2[i] <= cseq_s1[i];
      csess_s2[i] <= csess_s1[i];
      ccnt_s2[i] <= ccnt_s1[i];
      ctime_s2[i] <= ctime_s1[i];
      lv_s2[i] <= |(lv_q[i] & sel_s1);
      dlast_lo_s2[i] <= sub_fast(seq_s1[31:0], lseq_s1[i][31:0]);
      dlast_hi_s2[i] <= sub_fast(seq_s1[63:32], lseq_s1[i][63:32]);
      dle_lo_s2[i] <= sub_fast(lseq_s1[i][31:0], e_s1[31:0]);
      dle_hi_s2[i] <= sub_fast(lseq_s1[i][63:32], e_s1[63:32]);
      clevel_s2[i] <= |(clevel_q[i] & sel_s1);
    end
    bv_s2 <= |(bv_q & sel_s1);
    dlow_borrow_s2 <= dlow_lo_s1[32];
    dlow_hi_s2 <= sub_fast(seq_s1[63:32], blow_s1[63:32]);
    dbt_lo_s2 <= sub_fast(time_s1[31:0], btime_s1[31:0]);
    dbt_hi_s2 <= sub_fast(time_s1[63:32], btime_s1[63:32]);
    blow_s2 <= blow_s1;
  end

  // s2: claim rules for a packet beyond the window or of another session
  wire [1:0] near;
  wire [1:0] late;
  wire [1:0] lower;
  wire [1:0] above_last;
  wire [1:0] earlier;
  wire [1:0] level;
  genvar line;
  generate
    for (line = 0; line < 2; line = line + 1) begin : g_rule
      wire borrow;
      wire hi_zero;
      wire hi_ones;
      assign borrow = dseq_lo_s2[line][32];
      assign hi_zero = (dseq_hi_s2[line][31:0] == {31'd0, borrow});
      assign hi_ones = borrow ? (dseq_hi_s2[line][31:0] == 32'd0) :
          (dseq_hi_s2[line][31:0] == 32'hffff_ffff);
      assign near[line] = (hi_zero && (dseq_lo_s2[line][31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b0}})) ||
          (hi_ones && (dseq_lo_s2[line][31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b1}}) &&
          (dseq_lo_s2[line][AW_WINDOW_W-1:0] != {AW_WINDOW_W{1'b0}}));
      assign lower[line] = dseq_hi_s2[line][32] || ((dseq_hi_s2[line] == 33'd0) && borrow);
      assign late[line] = !(((dtime_hi_s2[line] == 33'd0) && !dtime_lo_s2[line][32]) ||
          ((dtime_hi_s2[line] == 33'd1) && dtime_lo_s2[line][32])) ||
          (dtime_lo_s2[line][31:0] > cfg_line_timeout);
      assign earlier[line] = dtime_hi_s2[line][32] || ((dtime_hi_s2[line] == 33'd0) && dtime_lo_s2[line][32]);
      assign above_last[line] = !dlast_hi_s2[line][32] && !((dlast_hi_s2[line] == 33'd0) &&
          dlast_lo_s2[line][32]) && !((dlast_hi_s2[line] == 33'd0) && (dlast_lo_s2[line] == 33'd0));

      // the line's highest packet of the current session is at least E - 1,
      // or it has delivered none since the last resync
      wire le_below;
      wire le_minus_one;
      assign le_below = dle_hi_s2[line][32] || ((dle_hi_s2[line] == 33'd0) && dle_lo_s2[line][32]);
      assign le_minus_one = (dle_hi_s2[line] == 33'd0) && (dle_lo_s2[line] == {1'b1, 32'hffff_ffff});
      assign level[line] = !lv_s2[line] || !le_below || le_minus_one;
    end
  endgenerate

  wire own;
  wire other;
  wire confirm;
  wire succ;
  wire succ_last;
  wire timed_out;
  wire own_accept;

  assign own = line_b_s2;
  assign other = !line_b_s2;
  // The resync point may move below a claim only to a packet of a line that
  // is level with E. A line that lags still delivers the old stream, so a
  // lone forged packet on it can neither confirm a claim from below nor make
  // a claim that the leading line confirms from above.
  assign confirm = cv_s2[other] && sess_eq_s2[other] && near[other] &&
      (lower[other] ? level[own] : clevel_s2[other]);
  assign succ = cv_s2[own] && sess_eq_s2[own] && next_eq_s2[own];
  assign succ_last = succ && (ccnt_s2[own] == SUCC_LAST) && !other_up_s2;
  // ageing accepts only at the next successor of the claiming line's last
  // packet of the claim, so that a forged packet far above the claim cannot
  // be the accepting one and move E up to itself
  assign timed_out = succ && late[own];
  assign own_accept = succ_last || timed_out;

  // an accepted claim resyncs at the accepting packet when that lies below
  // the claim, so that the packet is applied
  wire accept_lower;

  assign accept_lower = confirm ? lower[other] : lower[own];
  assign accept_s2 = confirm || own_accept;
  assign accept_seq_s2 = accept_lower ? seq_s2 : (confirm ? cseq_s2[other] : cseq_s2[own]);
  assign accept_sess_s2 = confirm ? csess_s2[other] : csess_s2[own];

  // s2: a run of packets below E, and its lowest sequence
  wire below_low;
  wire below_late;
  wire dlow_hi_zero;
  assign dlow_hi_zero = (dlow_hi_s2[31:0] == 32'd0);
  assign below_low = dlow_hi_s2[32] || (dlow_hi_zero && dlow_borrow_s2);
  assign below_late = !(((dbt_hi_s2 == 33'd0) && !dbt_lo_s2[32]) ||
      ((dbt_hi_s2 == 33'd1) && dbt_lo_s2[32])) || (dbt_lo_s2[31:0] > cfg_line_timeout);
  assign below_fire_s2 = bv_s2 && below_late;
  assign below_low_s2 = (bv_s2 && !below_low) ? blow_s2 : seq_s2;

  // updates. A session claim keeps its first packet's sequence and time, and
  // never moves down to a lower packet, which could be forged. A jump claim
  // restarts at any packet that is not its successor.
  wire claim_upd;
  wire keep_first;
  wire last_upd;
  wire own_clear;

  assign claim_upd  = claim_pkt_s2 && !accept_s2;
  assign keep_first = new_sess_s2 && cv_s2[own] && sess_eq_s2[own];

  // a packet of the current session below E + 1024 clears its own line's claim
  // only when it lies above every earlier one of that line, so replays of old
  // packets never clear a claim
  assign last_upd   = contra_s2 && (!lv_s2[own] || above_last[own]);
  assign own_clear  = last_upd && cv_s2[own];

  // claim events for the watchdog. Every change reports the time of the
  // oldest claim still standing on either line, or a clear when none stands.
  wire restart;

  assign restart = claim_upd && !succ && !keep_first;

  always @(*) begin
    ev_en_s2   = 1'b0;
    ev_code_s2 = AW_HEV_CLAIM_OPEN;
    ev_time_s2 = time_s2;
    if (clear_s2) begin
      ev_en_s2   = |cv_s2;
      ev_code_s2 = AW_HEV_CLAIM_CLEAR;
    end else if (own_clear) begin
      ev_en_s2   = 1'b1;
      ev_code_s2 = cv_s2[other] ? AW_HEV_CLAIM_OPEN : AW_HEV_CLAIM_CLEAR;
      ev_time_s2 = ctime_s2[other];
    end else if (restart) begin
      ev_en_s2 = 1'b1;
      if (cv_s2[other] && !earlier[other]) begin
        ev_time_s2 = ctime_s2[other];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_q[0] <= {NC{1'b0}};
      cv_q[1] <= {NC{1'b0}};
      bv_q <= {NC{1'b0}};
      lv_q[0] <= {NC{1'b0}};
      lv_q[1] <= {NC{1'b0}};
      clevel_q[0] <= {NC{1'b0}};
      clevel_q[1] <= {NC{1'b0}};
      for (i = 0; i < NC; i = i + 1) begin
        cseq_q[0][i] <= {AW_SEQ_W{1'b0}};
        cseq_q[1][i] <= {AW_SEQ_W{1'b0}};
        csess_q[0][i] <= {AW_FSESS_W{1'b0}};
        csess_q[1][i] <= {AW_FSESS_W{1'b0}};
        ctime_q[0][i] <= {AW_TIME_W{1'b0}};
        ctime_q[1][i] <= {AW_TIME_W{1'b0}};
        cnext_q[0][i] <= {AW_SEQ_W{1'b0}};
        cnext_q[1][i] <= {AW_SEQ_W{1'b0}};
        ccnt_q[0][i] <= {CW{1'b0}};
        ccnt_q[1][i] <= {CW{1'b0}};
        lseq_q[0][i] <= {AW_SEQ_W{1'b0}};
        lseq_q[1][i] <= {AW_SEQ_W{1'b0}};
        btime_q[i] <= {AW_TIME_W{1'b0}};
        blow_q[i] <= {AW_SEQ_W{1'b0}};
      end
    end else begin
      // only the claiming line's own packets contradict its claim
      if (clear_s2) begin
        cv_q[0][chan_s2] <= 1'b0;
        cv_q[1][chan_s2] <= 1'b0;
        lv_q[0][chan_s2] <= 1'b0;
        lv_q[1][chan_s2] <= 1'b0;
      end else if (contra_s2) begin
        if (last_upd) begin
          cv_q[own][chan_s2]   <= 1'b0;
          lv_q[own][chan_s2]   <= 1'b1;
          lseq_q[own][chan_s2] <= seq_s2;
        end
      end else if (claim_upd) begin
        cv_q[own][chan_s2] <= 1'b1;
        cnext_q[own][chan_s2] <= seq_next_s2;
        if (succ) begin
          if (ccnt_s2[own] != SUCC_LAST) begin
            ccnt_q[own][chan_s2] <= ccnt_s2[own] + 1'b1;
          end
        end else if (keep_first) begin
          ccnt_q[own][chan_s2] <= {CW{1'b0}};
        end else begin
          cseq_q[own][chan_s2]   <= seq_s2;
          csess_q[own][chan_s2]  <= sess_s2;
          clevel_q[own][chan_s2] <= level[own];
          ctime_q[own][chan_s2]  <= time_s2;
          ccnt_q[own][chan_s2]   <= {CW{1'b0}};
        end
      end

      if (clear_s2 || above_pkt_s2) begin
        bv_q[chan_s2] <= 1'b0;
      end else if (below_pkt_s2) begin
        bv_q[chan_s2]   <= 1'b1;
        blow_q[chan_s2] <= below_low_s2;
        if (!bv_s2) begin
          btime_q[chan_s2] <= time_s2;
        end
      end
    end
  end

endmodule
