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
    input wire e_gap_s2,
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
    input wire keep_sess_s2,
    input wire feed_pkt_s2,
    output wire accept_s2,
    output wire accept_drop_s2,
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
  localparam integer RUNW = AW_CLAIM_RUN_W;
  localparam [RUNW-1:0] RUN_ONE = {{(RUNW - 1) {1'b0}}, 1'b1};
  localparam [RUNW-1:0] RUN_MAX = AW_CLAIM_RUN_MAX[RUNW-1:0];
  localparam integer DW = AW_CLAIM_DEPTH_W;
  localparam [DW-1:0] DEPTH_ONE = {{(DW - 1) {1'b0}}, 1'b1};
  localparam [DW:0] WINDOW_LIM = 1 << AW_WINDOW_W;
  localparam [DW-1:0] WINDOW_DEPTH = 1 << AW_WINDOW_W;
  localparam [DW-1:0] SPAN_MAX = AW_CLAIM_RUN_MAX[DW-1:0];
  localparam integer NK = AW_CLAIM_SLOTS;
  localparam integer SUCC_LAST_INT = AW_JUMP_SUCC - 1;
  localparam [CW-1:0] SUCC_LAST = SUCC_LAST_INT[CW-1:0];

  // claim slots of a channel: index = {kind, line}, kind 0 a jump of the
  // current session and kind 1 another session, line 0 feed A and 1 feed B
  localparam [NK-1:0] SLOTS_SESS = 4'b1100;

  integer i;
  integer q;
  integer y;

  reg [NC-1:0] cv_q[0:NK-1];
  reg [AW_SEQ_W-1:0] cseq_q[0:NK-1][0:NC-1];
  reg [AW_FSESS_W-1:0] csess_q[0:NK-1][0:NC-1];
  reg [AW_TIME_W-1:0] ctime_q[0:NK-1][0:NC-1];
  reg [AW_SEQ_W-1:0] cnext_q[0:NK-1][0:NC-1];
  reg [CW-1:0] ccnt_q[0:NK-1][0:NC-1];
  reg [NC-1:0] clevel_q[0:NK-1];

  // claims of a line that went silent on the channel; they still stand but
  // no longer count as a gap for the watchdog
  reg [NC-1:0] cq_q[0:NK-1];

  // claims contradicted by their own line's packet; quiet as well, and never
  // accepted without the other line until that line renews them
  reg [NC-1:0] cx_q[0:NK-1];

  // length of the run from the claim that the claiming line has delivered
  // without a gap, so the run ends one below claim + length
  reg [RUNW-1:0] crun_q[0:NK-1][0:NC-1];

  // depth of the claim's lowest packet below the claim, up to 3,071 once a
  // replaced claim has kept its lowest packet
  reg [DW-1:0] cdep_q[0:NK-1][0:NC-1];

  // order in which the standing claims were made: bit y * NK + x is set when
  // slot y was made before slot x
  reg [NK*NK-1:0] older_q[0:NC-1];

  // highest current-session sequence each line delivered below E + 1024
  reg [NC-1:0] lv_q[0:1];
  reg [AW_SEQ_W-1:0] lseq_q[0:1][0:NC-1];

  // time of each line's last packet of the channel
  reg [AW_TIME_W-1:0] ltime_q[0:1][0:NC-1];

  // runs of packets below E
  reg [NC-1:0] bv_q;
  reg [AW_TIME_W-1:0] btime_q[0:NC-1];
  reg [AW_SEQ_W-1:0] blow_q[0:NC-1];

  // s1 select and subtract halves, per slot and per line
  reg [AW_SEQ_W-1:0] cseq_s1[0:NK-1];
  reg [AW_FSESS_W-1:0] csess_s1[0:NK-1];
  reg [AW_TIME_W-1:0] ctime_s1[0:NK-1];
  reg [AW_SEQ_W-1:0] cnext_s1[0:NK-1];
  reg [CW-1:0] ccnt_s1[0:NK-1];
  reg [RUNW-1:0] crun_s1[0:NK-1];
  reg [DW-1:0] cdep_s1[0:NK-1];
  reg [AW_SEQ_W-1:0] lseq_s1[0:1];
  reg [AW_TIME_W-1:0] ltime_s1[0:1];
  reg [AW_TIME_W-1:0] btime_s1;
  reg [AW_SEQ_W-1:0] blow_s1;
  reg [NK*NK-1:0] older_s1;

  always @(*) begin
    btime_s1 = {AW_TIME_W{1'b0}};
    blow_s1  = {AW_SEQ_W{1'b0}};
    older_s1 = {NK * NK{1'b0}};
    for (q = 0; q < NK; q = q + 1) begin
      cseq_s1[q]  = {AW_SEQ_W{1'b0}};
      csess_s1[q] = {AW_FSESS_W{1'b0}};
      ctime_s1[q] = {AW_TIME_W{1'b0}};
      cnext_s1[q] = {AW_SEQ_W{1'b0}};
      ccnt_s1[q]  = {CW{1'b0}};
      crun_s1[q]  = {RUNW{1'b0}};
      cdep_s1[q]  = {DW{1'b0}};
    end
    lseq_s1[0] = {AW_SEQ_W{1'b0}};
    lseq_s1[1] = {AW_SEQ_W{1'b0}};
    ltime_s1[0] = {AW_TIME_W{1'b0}};
    ltime_s1[1] = {AW_TIME_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      for (q = 0; q < NK; q = q + 1) begin
        cseq_s1[q]  = cseq_s1[q] | (cseq_q[q][i] & {AW_SEQ_W{sel_s1[i]}});
        csess_s1[q] = csess_s1[q] | (csess_q[q][i] & {AW_FSESS_W{sel_s1[i]}});
        ctime_s1[q] = ctime_s1[q] | (ctime_q[q][i] & {AW_TIME_W{sel_s1[i]}});
        cnext_s1[q] = cnext_s1[q] | (cnext_q[q][i] & {AW_SEQ_W{sel_s1[i]}});
        ccnt_s1[q]  = ccnt_s1[q] | (ccnt_q[q][i] & {CW{sel_s1[i]}});
        crun_s1[q]  = crun_s1[q] | (crun_q[q][i] & {RUNW{sel_s1[i]}});
        cdep_s1[q]  = cdep_s1[q] | (cdep_q[q][i] & {DW{sel_s1[i]}});
      end
      lseq_s1[0] = lseq_s1[0] | (lseq_q[0][i] & {AW_SEQ_W{sel_s1[i]}});
      lseq_s1[1] = lseq_s1[1] | (lseq_q[1][i] & {AW_SEQ_W{sel_s1[i]}});
      ltime_s1[0] = ltime_s1[0] | (ltime_q[0][i] & {AW_TIME_W{sel_s1[i]}});
      ltime_s1[1] = ltime_s1[1] | (ltime_q[1][i] & {AW_TIME_W{sel_s1[i]}});
      btime_s1 = btime_s1 | (btime_q[i] & {AW_TIME_W{sel_s1[i]}});
      blow_s1 = blow_s1 | (blow_q[i] & {AW_SEQ_W{sel_s1[i]}});
      older_s1 = older_s1 | (older_q[i] & {NK * NK{sel_s1[i]}});
    end
  end

  reg [NK-1:0] cv_s2;
  reg [NK-1:0] sess_eq_s2;
  reg [NK-1:0] next_eq_s2;
  reg [32:0] dseq_lo_s2[0:NK-1];
  reg [32:0] dseq_hi_s2[0:NK-1];
  reg [32:0] dtime_lo_s2[0:NK-1];
  reg [32:0] dtime_hi_s2[0:NK-1];
  reg [AW_SEQ_W-1:0] cseq_s2[0:NK-1];
  reg [AW_FSESS_W-1:0] csess_s2[0:NK-1];
  reg [CW-1:0] ccnt_s2[0:NK-1];
  reg [AW_TIME_W-1:0] ctime_s2[0:NK-1];
  reg [NK-1:0] clevel_s2;
  reg [NK-1:0] cq_s2;
  reg [NK-1:0] cx_s2;
  reg [RUNW-1:0] crun_s2[0:NK-1];
  reg [DW-1:0] cdep_s2[0:NK-1];
  reg [DW:0] clow_lo_s2[0:NK-1];
  reg [DW:0] dep_lim_s2[0:NK-1];
  reg [AW_WINDOW_W:0] run_lim_s2[0:NK-1];
  reg [NK-1:0] room_s2;
  reg [NK-1:0] dz_s2;
  reg [DW:0] ddep_ab_s2[0:1];
  reg [DW:0] ddep_ba_s2[0:1];
  reg [32:0] dab_lo_s2[0:1];
  reg [32:0] dab_hi_s2[0:1];
  reg [32:0] dba_lo_s2[0:1];
  reg [32:0] dba_hi_s2[0:1];
  reg [NK*NK-1:0] older_s2;
  reg [1:0] lv_s2;
  reg [32:0] dlast_lo_s2[0:1];
  reg [32:0] dlast_hi_s2[0:1];
  reg [32:0] dle_lo_s2[0:1];
  reg [32:0] dle_hi_s2[0:1];
  reg [32:0] dlt_lo_s2[0:1];
  reg [32:0] dlt_hi_s2[0:1];
  reg bv_s2;
  reg dlow_borrow_s2;
  wire [32:0] dlow_lo_s1;
  reg [32:0] dlow_hi_s2;
  reg [32:0] dbt_lo_s2;
  reg [32:0] dbt_hi_s2;
  reg [AW_SEQ_W-1:0] blow_s2;
  reg [32:0] dje_lo_s2[0:1];
  reg [32:0] dje_hi_s2[0:1];
  reg [DW-1:0] jlim_s2[0:1];

  assign dlow_lo_s1 = sub_fast(seq_s1[31:0], blow_s1[31:0]);

  // only the borrow of the low half is needed
  wire unused_dlow;
  assign unused_dlow = &{1'b0, dlow_lo_s1[31:0]};

  always @(posedge clk) begin
    for (q = 0; q < NK; q = q + 1) begin
      cv_s2[q] <= |(cv_q[q] & sel_s1);
      sess_eq_s2[q] <= (csess_s1[q] == sess_s1);
      next_eq_s2[q] <= (cnext_s1[q] == seq_s1);
      dseq_lo_s2[q] <= sub_fast(seq_s1[31:0], cseq_s1[q][31:0]);
      dseq_hi_s2[q] <= sub_fast(seq_s1[63:32], cseq_s1[q][63:32]);
      dtime_lo_s2[q] <= sub_fast(time_s1[31:0], ctime_s1[q][31:0]);
      dtime_hi_s2[q] <= sub_fast(time_s1[63:32], ctime_s1[q][63:32]);
      cseq_s2[q] <= cseq_s1[q];
      csess_s2[q] <= csess_s1[q];
      ccnt_s2[q] <= ccnt_s1[q];
      ctime_s2[q] <= ctime_s1[q];
      clevel_s2[q] <= |(clevel_q[q] & sel_s1);
      cq_s2[q] <= |(cq_q[q] & sel_s1);
      cx_s2[q] <= |(cx_q[q] & sel_s1);
      crun_s2[q] <= crun_s1[q];
      cdep_s2[q] <= cdep_s1[q];

      // lowest packet and its limits: a packet at offset x = 1024 - (C - p)
      // takes the lowest packet when x < 1024 - D and x >= R - 2048. 1024 - D
      // is negative for a depth above 1024, which no such packet can lower.
      // The run is at most 3,072, so R - 2048 is its low 11 bits whenever bit
      // 11 is set. Only the low 12 bits of C - D and their borrow are formed
      // here, and the upper bits take the borrow at s2, because every further
      // load on the selected claim slows the subtracts that follow the select.
      clow_lo_s2[q] <= {1'b0, cseq_s1[q][DW-1:0]} - {1'b0, cdep_s1[q]};
      dep_lim_s2[q] <= WINDOW_LIM - {1'b0, cdep_s1[q]};
      run_lim_s2[q] <= crun_s1[q][RUNW-1] ? crun_s1[q][AW_WINDOW_W:0] : {(AW_WINDOW_W + 1) {1'b0}};
      room_s2[q] <= ({1'b0, cdep_s1[q]} + {1'b0, crun_s1[q]}) < {1'b0, RUN_MAX};
      dz_s2[q] <= (cdep_s1[q] == {DW{1'b0}});
    end
    // feed A's depth less feed B's and the reverse, per kind
    for (i = 0; i < 2; i = i + 1) begin
      ddep_ab_s2[i] <= {1'b0, cdep_s1[2*i]} - {1'b0, cdep_s1[2*i+1]};
      ddep_ba_s2[i] <= {1'b0, cdep_s1[2*i+1]} - {1'b0, cdep_s1[2*i]};
    end
    // feed A's claim less feed B's and the reverse, per kind
    for (i = 0; i < 2; i = i + 1) begin
      dab_lo_s2[i] <= sub_fast(cseq_s1[2*i][31:0], cseq_s1[2*i+1][31:0]);
      dab_hi_s2[i] <= sub_fast(cseq_s1[2*i][63:32], cseq_s1[2*i+1][63:32]);
      dba_lo_s2[i] <= sub_fast(cseq_s1[2*i+1][31:0], cseq_s1[2*i][31:0]);
      dba_hi_s2[i] <= sub_fast(cseq_s1[2*i+1][63:32], cseq_s1[2*i][63:32]);
    end
    // each line's jump claim less E, in parallel with the line's last less E,
    // and the distance 1024 + D at which its lowest packet reaches E + 1024
    for (i = 0; i < 2; i = i + 1) begin
      dje_lo_s2[i] <= sub_fast(cseq_s1[i][31:0], e_s1[31:0]);
      dje_hi_s2[i] <= sub_fast(cseq_s1[i][63:32], e_s1[63:32]);
      jlim_s2[i] <= cdep_s1[i] + WINDOW_DEPTH;
    end
    for (i = 0; i < 2; i = i + 1) begin
      lv_s2[i] <= |(lv_q[i] & sel_s1);
      dlast_lo_s2[i] <= sub_fast(seq_s1[31:0], lseq_s1[i][31:0]);
      dlast_hi_s2[i] <= sub_fast(seq_s1[63:32], lseq_s1[i][63:32]);
      dle_lo_s2[i] <= sub_fast(lseq_s1[i][31:0], e_s1[31:0]);
      dle_hi_s2[i] <= sub_fast(lseq_s1[i][63:32], e_s1[63:32]);
      dlt_lo_s2[i] <= sub_fast(time_s1[31:0], ltime_s1[i][31:0]);
      dlt_hi_s2[i] <= sub_fast(time_s1[63:32], ltime_s1[i][63:32]);
    end
    older_s2 <= older_s1;
    bv_s2 <= |(bv_q & sel_s1);
    dlow_borrow_s2 <= dlow_lo_s1[32];
    dlow_hi_s2 <= sub_fast(seq_s1[63:32], blow_s1[63:32]);
    dbt_lo_s2 <= sub_fast(time_s1[31:0], btime_s1[31:0]);
    dbt_hi_s2 <= sub_fast(time_s1[63:32], btime_s1[63:32]);
    blow_s2 <= blow_s1;
  end

  // s2: claim rules for a packet beyond the window or of another session
  wire [NK-1:0] near;
  wire [NK-1:0] late;
  wire [NK-1:0] lower;
  wire [NK-1:0] same;
  wire [NK-1:0] extend;
  wire [NK-1:0] in_run;
  wire [NK-1:0] one_below;
  wire [NK-1:0] low_pkt;
  wire [NK-1:0] low_up;
  wire [NK-1:0] depth_zero;
  wire [AW_SEQ_W-1:0] low_seq[0:NK-1];
  wire [1:0] above_last;
  wire [1:0] level;
  wire [1:0] silent;
  wire [1:0] a_below;
  wire [1:0] b_below;
  wire [1:0] a_reach;
  wire [1:0] b_reach;
  wire [1:0] a_high;
  wire [1:0] b_high;
  wire [1:0] passed;
  wire [1:0] low_passed;
  genvar slot;
  genvar line;
  genvar kind;
  generate
    for (slot = 0; slot < NK; slot = slot + 1) begin : g_rule
      wire borrow;
      wire hi_zero;
      wire hi_ones;
      assign borrow = dseq_lo_s2[slot][32];
      assign hi_zero = (dseq_hi_s2[slot][31:0] == {31'd0, borrow});
      assign hi_ones = borrow ? (dseq_hi_s2[slot][31:0] == 32'd0) :
          (dseq_hi_s2[slot][31:0] == 32'hffff_ffff);
      assign near[slot] = (hi_zero && (dseq_lo_s2[slot][31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b0}})) ||
          (hi_ones && (dseq_lo_s2[slot][31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b1}}) &&
          (dseq_lo_s2[slot][AW_WINDOW_W-1:0] != {AW_WINDOW_W{1'b0}}));
      assign lower[slot] = dseq_hi_s2[slot][32] || ((dseq_hi_s2[slot] == 33'd0) && borrow);
      assign same[slot] = (dseq_hi_s2[slot] == 33'd0) && (dseq_lo_s2[slot] == 33'd0);

      // the packet is the sequence just above the claim's run
      assign extend[slot] = (dseq_hi_s2[slot] == {32'd0, borrow}) &&
          (dseq_lo_s2[slot][31:0] == {{(32 - RUNW) {1'b0}}, crun_s2[slot]}) &&
          (crun_s2[slot] != RUN_MAX);
      // the packet lies exactly one below the claim
      assign one_below[slot] = hi_ones && (dseq_lo_s2[slot][31:0] == 32'hffff_ffff);

      // the packet lies 2 to 1023 below the claim, below its lowest packet,
      // and within the span
      wire [AW_WINDOW_W:0] offset;
      assign offset = {1'b0, dseq_lo_s2[slot][AW_WINDOW_W-1:0]};
      assign low_pkt[slot] = hi_ones && (dseq_lo_s2[slot][31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b1}}) &&
          (offset != {(AW_WINDOW_W + 1) {1'b0}}) && !one_below[slot] &&
          (low_up[slot] || (!dep_lim_s2[slot][DW] && (offset < dep_lim_s2[slot][AW_WINDOW_W:0]))) &&
          (offset >= run_lim_s2[slot]);

      // a jump claim whose lowest packet E + 1024 has passed counts with its
      // lowest packet at the claim
      assign depth_zero[slot] = dz_s2[slot] || low_up[slot];
      wire [AW_SEQ_W-DW-1:0] low_hi;
      assign low_hi = cseq_s2[slot][AW_SEQ_W-1:DW] - {{(AW_SEQ_W - DW - 1) {1'b0}}, clow_lo_s2[slot][DW]};
      assign low_seq[slot] = low_up[slot] ? cseq_s2[slot] : {low_hi, clow_lo_s2[slot][DW-1:0]};
      // the packet lies inside the claim's run, so the claiming line has
      // already delivered its sequence
      assign in_run[slot] = (dseq_hi_s2[slot] == {32'd0, borrow}) &&
          (dseq_lo_s2[slot][31:0] < {{(32 - RUNW) {1'b0}}, crun_s2[slot]});
      assign late[slot] = !(((dtime_hi_s2[slot] == 33'd0) && !dtime_lo_s2[slot][32]) ||
          ((dtime_hi_s2[slot] == 33'd1) && dtime_lo_s2[slot][32])) ||
          (dtime_lo_s2[slot][31:0] > cfg_line_timeout);
    end

    for (line = 0; line < 2; line = line + 1) begin : g_line
      assign above_last[line] = !dlast_hi_s2[line][32] && !((dlast_hi_s2[line] == 33'd0) &&
          dlast_lo_s2[line][32]) && !((dlast_hi_s2[line] == 33'd0) && (dlast_lo_s2[line] == 33'd0));

      // the line's highest packet of the current session is at least E - 1,
      // or it has delivered none since the last resync
      wire le_below;
      wire le_minus_one;
      assign le_below = dle_hi_s2[line][32] || ((dle_hi_s2[line] == 33'd0) && dle_lo_s2[line][32]);
      assign le_minus_one = (dle_hi_s2[line] == 33'd0) && (dle_lo_s2[line] == {1'b1, 32'hffff_ffff});
      assign level[line] = !lv_s2[line] || !le_below || le_minus_one;

      // the line's jump claim lies below E + 1024, so it is no longer a jump,
      // or only its lowest packet does (C - E < 1024 + D), which then moves
      // up to the claim
      wire je_borrow;
      wire je_below;
      wire je_near;
      assign je_borrow = dje_lo_s2[line][32];
      assign je_below = dje_hi_s2[line][32] || ((dje_hi_s2[line] == 33'd0) && je_borrow);
      assign je_near = (dje_hi_s2[line] == {32'd0, je_borrow}) &&
          (dje_lo_s2[line][31:DW] == {(32 - DW) {1'b0}});
      assign passed[line] = je_below ||
          (je_near && (dje_lo_s2[line][DW-1:AW_WINDOW_W] == {(DW - AW_WINDOW_W) {1'b0}}));
      assign low_passed[line] = je_below || (je_near && (dje_lo_s2[line][DW-1:0] < jlim_s2[line]));

      // the line has carried no packet of the channel for the line timeout
      wire lt_ahead;
      assign lt_ahead = dlt_hi_s2[line][32] || ((dlt_hi_s2[line] == 33'd0) && dlt_lo_s2[line][32]);
      assign silent[line] = !lt_ahead && (!(((dlt_hi_s2[line] == 33'd0) && !dlt_lo_s2[line][32]) ||
          ((dlt_hi_s2[line] == 33'd1) && dlt_lo_s2[line][32])) ||
          (dlt_lo_s2[line][31:0] > cfg_line_timeout));
    end

    for (kind = 0; kind < 2; kind = kind + 1) begin : g_kind
      wire hi_zero;
      assign hi_zero = (dab_hi_s2[kind] == 33'd0);
      assign a_below[kind] = dab_hi_s2[kind][32] || (hi_zero && dab_lo_s2[kind][32]);
      assign b_below[kind] = !a_below[kind] && !(hi_zero && (dab_lo_s2[kind] == 33'd0));

      // a line's run reaches the other line's higher claim
      assign a_reach[kind] = (dba_hi_s2[kind] == {32'd0, dba_lo_s2[kind][32]}) &&
          (dba_lo_s2[kind][31:0] <= {{(32 - RUNW) {1'b0}}, crun_s2[2*kind]});
      assign b_reach[kind] = (dab_hi_s2[kind] == {32'd0, dab_lo_s2[kind][32]}) &&
          (dab_lo_s2[kind][31:0] <= {{(32 - RUNW) {1'b0}}, crun_s2[2*kind+1]});

      // a line's lower claim has its lowest packet at or above the other
      // claim's lowest packet: the claims' distance is at most the other
      // depth less the own one
      wire a_fit;
      wire b_fit;
      wire [DW:0] a_room;
      wire [DW:0] b_room;
      assign a_fit = (dba_hi_s2[kind] == {32'd0, dba_lo_s2[kind][32]}) &&
          (dba_lo_s2[kind][31:DW+1] == {(31 - DW) {1'b0}});
      assign b_fit = (dab_hi_s2[kind] == {32'd0, dab_lo_s2[kind][32]}) &&
          (dab_lo_s2[kind][31:DW+1] == {(31 - DW) {1'b0}});
      assign a_room = low_up[2*kind] ? {1'b0, cdep_s2[2*kind+1]} : ddep_ba_s2[kind];
      assign b_room = low_up[2*kind+1] ? {1'b0, cdep_s2[2*kind]} : ddep_ab_s2[kind];
      assign a_high[kind] = a_fit && !low_up[2*kind+1] && !a_room[DW] &&
          (dba_lo_s2[kind][DW:0] <= a_room);
      assign b_high[kind] = b_fit && !low_up[2*kind] && !b_room[DW] &&
          (dab_lo_s2[kind][DW:0] <= b_room);
    end
  endgenerate

  // claims that stand: a jump claim that E + 1024 has passed counts as
  // cleared, and is cleared at the next judged feed packet
  wire [NK-1:0] stale;
  wire [NK-1:0] cvv;
  assign stale = cv_s2 & {2'b00, passed};
  assign low_up = {2'b00, low_passed};
  assign cvv   = cv_s2 & ~stale;

  // the packet's own claim and the other line's claim of the same kind
  wire own_line;
  wire [1:0] own;
  wire [1:0] other;
  wire own_claim;
  wire own_below;
  wire own_above;
  wire own_same;
  wire own_reach;
  wire own_high;
  wire other_high;
  wire other_reach;
  wire cut_own;
  wire lend_own;
  wire take_other;
  wire run_low;
  wire confirm;
  wire chain_low;
  wire succ;
  wire succ_last;
  wire timed_out;
  wire own_accept;

  assign own_line = line_b_s2;
  assign own = {new_sess_s2, own_line};
  assign other = {new_sess_s2, !own_line};
  assign own_claim = cvv[own] && sess_eq_s2[own];
  assign own_below = own_line ? b_below[new_sess_s2] : a_below[new_sess_s2];
  assign own_above = own_line ? a_below[new_sess_s2] : b_below[new_sess_s2];
  assign own_reach = own_line ? b_reach[new_sess_s2] : a_reach[new_sess_s2];
  assign own_high = own_line ? b_high[new_sess_s2] : a_high[new_sess_s2];
  assign other_high = own_line ? a_high[new_sess_s2] : b_high[new_sess_s2];
  assign other_reach = own_line ? a_reach[new_sess_s2] : b_reach[new_sess_s2];
  // the two lines' claims lie at the same sequence
  assign own_same = !own_below && !own_above;

  // A packet below the other line's claim never confirms it, so a lone
  // packet of one line cannot set the resync point below a standing claim.
  // The point goes below the claim only to a lowest packet: the claim's own,
  // or that of the packet's own claim at or below it when its run reaches
  // the other claim, which a claim at the same sequence always does.
  assign run_low = own_claim && (own_below || own_same) && own_reach;
  // a contradicted claim is never confirmed, but it still lends its run
  assign confirm = cvv[other] && !cx_s2[other] && sess_eq_s2[other] && near[other] && !lower[other] &&
      (same[other] || (clevel_s2[other] && !(own_claim && own_above)) || run_low);
  assign chain_low = confirm && run_low;

  // a lower claim of the confirming line whose run falls short keeps the
  // resync point from going below its lowest packet
  assign cut_own = own_claim && own_below && !own_reach && own_high;

  // a claim at or below whose run reaches, or a higher claim, of the
  // confirming line lends its lowest packet when that lies below the
  // confirmed claim's
  assign lend_own = (chain_low && !own_high) || (own_claim && own_above && other_high);

  // ageing and the successor count accept only at the next successor of the
  // claiming line's previous packet of the claim, and never below the claim,
  // so that a forged packet far above or below it is never the accepting one.
  // A contradicted claim waits for the other line. The successor count
  // accepts a jump claim only while no packet is missing at E, so that a
  // window that overflows behind a loss with no gap slot left is not taken
  // for a jump before the loss is declared.
  assign succ = own_claim && next_eq_s2[own];
  assign succ_last = succ && (ccnt_s2[own] == SUCC_LAST) && !other_up_s2 && !(e_gap_s2 && !new_sess_s2);
  assign timed_out = succ && late[own];
  assign own_accept = (succ_last || timed_out) && !lower[own] && !cx_s2[own];

  // The accepting packet is dropped when only its own line delivered it, or
  // when it confirms from above a sequence that the claiming line already
  // delivered inside its run. The first copy of that sequence was dropped as
  // a claim packet, so a forged copy on the lagging line must not stand in
  // for it.
  assign accept_s2 = confirm || own_accept;
  assign accept_drop_s2 = (own_accept && !confirm) || (confirm && !same[other] && in_run[other]);
  // An acceptance by the claiming line takes the lowest packet of the other
  // line's claim when that lies below its own, contradicted or not: of a
  // claim at or below it only when that claim's run reaches it, and of a
  // claim above it always. The select leaves out own_accept, because the
  // point is used only at an acceptance.
  assign take_other = cvv[other] && sess_eq_s2[other] &&
      (own_below ? own_high : (other_reach && !other_high));
  assign accept_seq_s2 = (confirm ? (cut_own || lend_own) : !take_other) ?
      low_seq[own] : low_seq[other];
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

  // updates. A claim keeps its first packet's time, and a later packet of its
  // kind and session counts successors, grows the run, moves the claim down
  // when it lies exactly one below, and lowers the lowest packet when it lies
  // further below. Each kind has its own claim, so a
  // jump of the old session never replaces a session claim.
  wire claim_upd;
  wire own_again;
  wire [DW-1:0] lift_depth;
  wire lift;
  wire move_down;
  wire renew;
  wire [RUNW-1:0] run_up;
  wire young_other;
  wire last_upd;
  wire [NK-1:0] line_slots;
  wire own_quiet;
  wire [NK-1:0] other_slots;
  wire [NK-1:0] live;
  wire quiet_other;
  wire stale_live;

  // A packet of another session replaces a claim only once the claim is older
  // than the line timeout. A forged packet of a third session therefore
  // cannot move a young claim up past the packets it stands for.
  assign young_other = cvv[own] && !sess_eq_s2[own] && !late[own] && !cx_s2[own];
  assign claim_upd  = claim_pkt_s2 && !accept_s2 && !young_other;
  // a contradicted claim is renewed only by a packet that grows its run or
  // takes its lowest packet, and any other packet of its kind makes a new
  // claim in its place
  assign own_again = own_claim && !(cx_s2[own] && !extend[own] && !one_below[own] && !low_pkt[own]);
  assign move_down = own_again && one_below[own];
  assign renew = own_again && cx_s2[own];

  // A contradicted claim replaced by a packet above its lowest packet and
  // less than 1024 from the claim hands that lowest packet to the new claim
  // while the span stays within 3,072, so the packets that only it recorded
  // are recovered. Within 1024 of the claim the depth's low 12 bits tell a
  // packet above the lowest one (1 to 3,071) from one at or below it. Only
  // a claim younger than the line timeout hands it on, because a forged
  // claim contradicted long ago would otherwise set the resync point below
  // the new session's first packet.
  assign lift_depth = low_up[own] ? dseq_lo_s2[own][DW-1:0] :
      (seq_s2[DW-1:0] - clow_lo_s2[own][DW-1:0]);
  assign lift = own_claim && cx_s2[own] && !late[own] && near[own] &&
      (lift_depth != {DW{1'b0}}) && (lift_depth < SPAN_MAX);
  assign run_up = (crun_s2[own] == RUN_MAX) ? RUN_MAX : crun_s2[own] + RUN_ONE;

  // a packet of the current session below E + 1024 contradicts both claims
  // of its own line only when it lies above every earlier one of that line,
  // so replays of old packets never contradict a claim. The claims stay for
  // confirmation, so a reordered old packet gives up none of their packets.
  assign last_upd   = contra_s2 && (!lv_s2[own_line] || above_last[own_line]);
  assign line_slots = own_line ? 4'b1010 : 4'b0101;

  // A packet of one line quiets the other line's claims once that line has
  // carried nothing of the channel for the line timeout. They stay for
  // confirmation and ageing, so no packet they stand for is given up, but
  // they stop holding the channel as gapped.
  assign other_slots = ~line_slots;
  assign live = cvv & ~cq_s2;
  assign stale_live = feed_pkt_s2 && !clear_s2 && ((stale & ~cq_s2) != {NK{1'b0}});
  assign own_quiet = last_upd && ((live & line_slots) != {NK{1'b0}});
  assign quiet_other = feed_pkt_s2 && !clear_s2 && silent[!own_line] &&
      ((live & other_slots) != {NK{1'b0}});

  // claim events for the watchdog. Every change reports the time of the
  // oldest claim still standing, the one made first, or a clear when none
  // stands.
  wire restart;
  wire [1:0] own_idx;
  reg [NK-1:0] own_bit;
  reg [NK-1:0] gone;
  reg [NK-1:0] left;
  reg [NK-1:0] first;
  reg [AW_TIME_W-1:0] first_time;

  // a renewed claim counts again as the newest, from its renewing packet
  assign restart = claim_upd && (!own_again || renew);
  assign own_idx = own;

  always @(*) begin
    own_bit = {NK{1'b0}};
    own_bit[own_idx] = 1'b1;
    gone = own_quiet ? line_slots : (restart ? own_bit : {NK{1'b0}});
    if (quiet_other) begin
      gone = gone | other_slots;
    end
    if (clear_s2) begin
      left = keep_sess_s2 ? (live & SLOTS_SESS) : {NK{1'b0}};
    end else begin
      left = live & ~gone;
    end
    for (q = 0; q < NK; q = q + 1) begin
      first[q] = left[q];
      for (y = 0; y < NK; y = y + 1) begin
        if ((y != q) && left[y] && older_s2[y*NK+q]) begin
          first[q] = 1'b0;
        end
      end
    end
    first_time = {AW_TIME_W{1'b0}};
    for (q = 0; q < NK; q = q + 1) begin
      first_time = first_time | (ctime_s2[q] & {AW_TIME_W{first[q]}});
    end
  end

  always @(*) begin
    ev_en_s2   = 1'b0;
    ev_code_s2 = AW_HEV_CLAIM_OPEN;
    ev_time_s2 = time_s2;
    if (clear_s2) begin
      ev_en_s2   = |(cv_s2 & ~cq_s2);
      ev_code_s2 = (left != {NK{1'b0}}) ? AW_HEV_CLAIM_OPEN : AW_HEV_CLAIM_CLEAR;
      ev_time_s2 = first_time;
    end else if (restart) begin
      ev_en_s2 = 1'b1;
      if (left != {NK{1'b0}}) begin
        ev_time_s2 = first_time;
      end
    end else if (own_quiet || quiet_other || stale_live) begin
      ev_en_s2   = 1'b1;
      ev_code_s2 = (left != {NK{1'b0}}) ? AW_HEV_CLAIM_OPEN : AW_HEV_CLAIM_CLEAR;
      ev_time_s2 = first_time;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bv_q <= {NC{1'b0}};
      lv_q[0] <= {NC{1'b0}};
      lv_q[1] <= {NC{1'b0}};
      for (q = 0; q < NK; q = q + 1) begin
        cv_q[q] <= {NC{1'b0}};
        clevel_q[q] <= {NC{1'b0}};
        cq_q[q] <= {NC{1'b0}};
        cx_q[q] <= {NC{1'b0}};
      end
      for (i = 0; i < NC; i = i + 1) begin
        for (q = 0; q < NK; q = q + 1) begin
          cseq_q[q][i]  <= {AW_SEQ_W{1'b0}};
          csess_q[q][i] <= {AW_FSESS_W{1'b0}};
          ctime_q[q][i] <= {AW_TIME_W{1'b0}};
          cnext_q[q][i] <= {AW_SEQ_W{1'b0}};
          ccnt_q[q][i]  <= {CW{1'b0}};
          crun_q[q][i]  <= {RUNW{1'b0}};
          cdep_q[q][i]  <= {DW{1'b0}};
        end
        older_q[i] <= {NK * NK{1'b0}};
        lseq_q[0][i] <= {AW_SEQ_W{1'b0}};
        lseq_q[1][i] <= {AW_SEQ_W{1'b0}};
        ltime_q[0][i] <= {AW_TIME_W{1'b0}};
        ltime_q[1][i] <= {AW_TIME_W{1'b0}};
        btime_q[i] <= {AW_TIME_W{1'b0}};
        blow_q[i] <= {AW_SEQ_W{1'b0}};
      end
    end else begin
      // passed jump claims fall at a judged feed packet, ahead of any claim
      // that packet makes in their place
      if (feed_pkt_s2) begin
        for (q = 0; q < 2; q = q + 1) begin
          if (stale[q]) begin
            cv_q[q][chan_s2] <= 1'b0;
          end
          if (low_up[q]) begin
            cdep_q[q][chan_s2] <= {DW{1'b0}};
          end
        end
      end

      // only the claiming line's own packets contradict its claims, and only
      // a change of session clears the session claims at a resync
      if (clear_s2) begin
        for (q = 0; q < NK; q = q + 1) begin
          if (!(keep_sess_s2 && SLOTS_SESS[q])) begin
            cv_q[q][chan_s2] <= 1'b0;
          end
        end
        lv_q[0][chan_s2] <= 1'b0;
        lv_q[1][chan_s2] <= 1'b0;
      end else if (contra_s2) begin
        if (last_upd) begin
          cq_q[{1'b0, own_line}][chan_s2] <= 1'b1;
          cq_q[{1'b1, own_line}][chan_s2] <= 1'b1;
          cx_q[{1'b0, own_line}][chan_s2] <= 1'b1;
          cx_q[{1'b1, own_line}][chan_s2] <= 1'b1;
          lv_q[own_line][chan_s2] <= 1'b1;
          lseq_q[own_line][chan_s2] <= seq_s2;
        end
      end else if (claim_upd) begin
        cv_q[own][chan_s2] <= 1'b1;
        cnext_q[own][chan_s2] <= seq_next_s2;
        if (own_again) begin
          if (!succ || renew) begin
            ccnt_q[own][chan_s2] <= {CW{1'b0}};
          end else if (ccnt_s2[own] != SUCC_LAST) begin
            ccnt_q[own][chan_s2] <= ccnt_s2[own] + 1'b1;
          end

          // the run grows down only by the sequence just below the claim,
          // and a packet further below can only lower the lowest packet. The
          // run takes precedence over the lowest packet in a full span.
          if (move_down) begin
            cseq_q[own][chan_s2] <= seq_s2;
            crun_q[own][chan_s2] <= run_up;
            cdep_q[own][chan_s2] <= depth_zero[own] ? {DW{1'b0}} : cdep_s2[own] - DEPTH_ONE;
          end else if (extend[own]) begin
            crun_q[own][chan_s2] <= run_up;
            if (depth_zero[own]) begin
              cdep_q[own][chan_s2] <= {DW{1'b0}};
            end else if (!room_s2[own]) begin
              cdep_q[own][chan_s2] <= cdep_s2[own] - DEPTH_ONE;
            end
          end else if (low_pkt[own]) begin
            cdep_q[own][chan_s2] <= {DW{1'b0}} - dseq_lo_s2[own][DW-1:0];
          end

          if (renew) begin
            ctime_q[own][chan_s2] <= time_s2;
            cq_q[own][chan_s2]    <= 1'b0;
            cx_q[own][chan_s2]    <= 1'b0;
          end
        end else begin
          cseq_q[own][chan_s2]   <= seq_s2;
          csess_q[own][chan_s2]  <= sess_s2;
          clevel_q[own][chan_s2] <= level[own_line];
          cq_q[own][chan_s2]     <= 1'b0;
          cx_q[own][chan_s2]     <= 1'b0;
          crun_q[own][chan_s2]   <= RUN_ONE;
          cdep_q[own][chan_s2]   <= lift ? lift_depth : {DW{1'b0}};
          ctime_q[own][chan_s2]  <= time_s2;
          ccnt_q[own][chan_s2]   <= {CW{1'b0}};
        end

        // the restarted or renewed claim is the newest
        if (restart) begin
          for (y = 0; y < NK; y = y + 1) begin
            for (q = 0; q < NK; q = q + 1) begin
              if (own_bit[q] && (y != q)) begin
                older_q[chan_s2][y*NK+q] <= 1'b1;
              end
              if (own_bit[y]) begin
                older_q[chan_s2][y*NK+q] <= 1'b0;
              end
            end
          end
        end
      end

      if (feed_pkt_s2) begin
        ltime_q[own_line][chan_s2] <= time_s2;
      end
      if (quiet_other) begin
        cq_q[{1'b0, !own_line}][chan_s2] <= 1'b1;
        cq_q[{1'b1, !own_line}][chan_s2] <= 1'b1;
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
