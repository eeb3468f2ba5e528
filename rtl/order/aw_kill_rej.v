module aw_kill_rej (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  63:0] ptp_time,
    input  wire [2047:0] cfg_rej_rate,
    input  wire [  63:0] cfg_rej_wr,
    input  wire          rp_dec_valid,
    input  wire          rp_dec_accept,
    input  wire [   7:0] rp_dec_reason,
    input  wire [   5:0] rp_dec_client,
    input  wire          rp_dec_sess_en,
    input  wire [  63:0] rp_dec_time,
    input  wire          probe_first,
    input  wire          probe_hold,
    input  wire [   5:0] probe_client,
    input  wire [   5:0] probe_pair_client,
    output wire          probe_first_busy,
    output reg           probe_first_done,
    output reg           probe_first_over,
    output wire          probe_ready,
    output wire          probe_over,
    output wire          rj_kill_valid,
    output wire [   5:0] rj_kill_client
);

  `include "aw_defs.vh"

  localparam integer TICK_W = AW_TIME_W - AW_REJ_TICK_SHIFT;
  localparam integer HALF = 32;
  localparam integer TICK_HI_W = TICK_W - HALF;
  localparam integer LEVEL_W = 17;
  localparam integer DELTA_W = 16;
  localparam integer PART_W = 8;
  localparam integer PRODUCT_W = 32;
  localparam integer DIFF_W = PRODUCT_W + 2;
  localparam integer GEN_W = 2;
  localparam integer EPOCH_W = 2;
  localparam integer OP_W = EPOCH_W + GEN_W + AW_CLIENT_W + TICK_W;
  localparam integer Q_DEPTH = 4;
  localparam integer Q_COUNT_W = 3;
  localparam integer AHEAD_W = 4;
  localparam [LEVEL_W-1:0] LEVEL_MAX = AW_REJ_LEVEL_MAX[LEVEL_W-1:0];
  localparam [DELTA_W-1:0] DELTA_MAX = AW_TICK_DELTA_MAX[DELTA_W-1:0];

  integer                      i;

  // clients whose REJECT_RATE is set, decoded ahead of the issue mux
  reg     [   AW_N_CLIENT-1:0] rate_on;

  // level and tick of the last update, per client
  reg     [       LEVEL_W-1:0] level_q           [0:AW_N_CLIENT-1];
  reg     [        TICK_W-1:0] tick_q            [0:AW_N_CLIENT-1];
  reg     [   AW_N_CLIENT-1:0] tick_set_q;

  // rejects waiting for the engine
  wire                         dec_counts;
  wire    [          OP_W-1:0] dec_op;
  wire                         q_valid;
  wire                         q_in_ready;
  wire    [          OP_W-1:0] q_data;
  wire    [     Q_COUNT_W-1:0] q_count;
  wire                         rej_want;
  wire                         rej_issue;
  wire                         rej_issue_from_q;
  wire    [          OP_W-1:0] rej_op;
  wire                         dec_queue;
  reg     [         GEN_W-1:0] gen_q             [0:AW_N_CLIENT-1];
  wire                         issue_stale;
  reg     [               6:1] stale_q;
  wire    [   AW_CLIENT_W-1:0] cand_client;
  reg     [               6:1] cand_same;
  wire                         cand_slow_busy;
  wire                         cand_fast_hit;
  reg     [        TICK_W-1:0] cand_prev;
  wire                         rej_can;
  wire                         first_issue;
  wire                         fresh_issue;
  reg     [   AW_CLIENT_W-1:0] issue_client;
  reg     [        TICK_W-1:0] issue_tick;
  wire    [        TICK_W-1:0] now_tick;

  // rearm probes: the cause at a first write, judged behind the rejects
  // already waiting, and a fresh judgement kept for the second write
  reg                          first_pend_q;
  reg     [       AHEAD_W-1:0] ahead_q;
  wire    [       AHEAD_W-1:0] inflight_ahead;
  wire                         first_go;
  reg     [   AW_CLIENT_W-1:0] first_client_q;
  reg     [        TICK_W-1:0] first_tick_q;
  wire                         fresh_cancel;
  wire                         probe_reject;
  wire                         answer_wr;

  // the answer for the second write
  wire    [       EPOCH_W-1:0] epoch_now;
  reg     [       EPOCH_W-1:0] op_epoch_q        [            1:6];
  wire    [       EPOCH_W-1:0] judge_epoch;
  wire                         pend_zero;
  reg     [       LEVEL_W-1:0] probe_level_s6;
  wire                         probe_next;

  // engine stages. Probes write nothing and go between rejects.
  reg     [               6:1] rej_q;
  reg     [               6:1] slow_q;
  reg     [               6:1] first_q;
  reg     [               6:1] fresh_q;
  reg     [               6:1] cancel_q;
  reg     [               6:1] fill_q;
  reg     [   AW_CLIENT_W-1:0] client_q          [            1:6];
  reg     [        TICK_W-1:0] now_q             [            1:6];
  reg     [       DELTA_W-1:0] leak_q            [            1:6];
  reg                          on_q              [            1:6];
  reg                          size_zero_q       [            2:6];
  reg     [       DELTA_W-1:0] size_q            [            2:6];
  reg     [       LEVEL_W-1:0] plain_q           [            2:5];
  reg                          step_q            [            3:5];
  reg     [       LEVEL_W-1:0] level_s1;
  reg     [        TICK_W-1:0] prev_s1;
  reg                          prev_set_s1;
  reg     [       DELTA_W-1:0] size_s1;
  reg     [            HALF:0] span_lo_s2;
  reg     [       TICK_HI_W:0] span_hi_plain_s2;
  reg     [       TICK_HI_W:0] span_hi_borrow_s2;
  reg                          prev_set_s2;
  reg     [         LEVEL_W:0] over_q            [            2:6];
  reg     [         LEVEL_W:0] level_one_q       [            2:5];
  reg     [       DELTA_W-1:0] delta_s3;
  reg     [DELTA_W+PART_W-1:0] part_lo_s4;
  reg     [DELTA_W+PART_W-1:0] part_hi_s4;
  reg     [     PRODUCT_W-1:0] product_s5;
  reg     [     PRODUCT_W-1:0] product_s6;
  reg     [       PRODUCT_W:0] product_next_s6;

  // a reject that follows one of its own client still in flight takes that
  // op's result at stage 5 and is judged at stage 6
  reg     [       LEVEL_W-1:0] carry_q           [            1:5];
  reg     [               4:1] carry_take;
  reg     [         LEVEL_W:0] slow_over_s6;
  reg     [         LEVEL_W:0] slow_one_s6;

  // judged op: a fast one at stage 5 or a slow one at stage 6
  wire                         judge_slow;
  wire                         judge_valid;
  wire    [   AW_CLIENT_W-1:0] judge_client;
  wire    [        TICK_W-1:0] judge_tick;
  wire    [         LEVEL_W:0] judge_one;
  wire    [         LEVEL_W:0] judge_over;
  wire    [     PRODUCT_W-1:0] judge_product;
  wire                         judge_on;
  wire                         judge_size_zero;
  wire                         judge_fill;
  wire                         judge_stale;

  wire    [            HALF:0] span_lo;
  wire    [       TICK_HI_W:0] span_hi_plain;
  wire    [       TICK_HI_W:0] span_hi_borrow;
  wire    [       TICK_HI_W:0] span_hi;
  wire                         span_neg;
  wire                         span_big;
  wire    [        DIFF_W-1:0] after;
  wire                         after_pos;
  wire                         after_top;
  wire    [       LEVEL_W-1:0] level_next;
  wire                         write_back;
  wire                         kill;
  wire                         over_now;

  // the judged op's write, registered before the per-client arrays
  reg                          wb_valid_q;
  reg     [   AW_CLIENT_W-1:0] wb_client_q;
  reg     [       LEVEL_W-1:0] wb_level_q;
  reg     [        TICK_W-1:0] wb_tick_q;
  wire                         wb_issue_hit;

  // every reject of an enabled session counts, except a kill reject
  assign dec_counts = rp_dec_valid && !rp_dec_accept && rp_dec_sess_en &&
      (rp_dec_reason != AW_RSN_KILLED);
  assign dec_op = {
    epoch_now, gen_q[rp_dec_client], rp_dec_client, rp_dec_time[AW_TIME_W-1:AW_REJ_TICK_SHIFT]
  };
  assign now_tick = ptp_time[AW_TIME_W-1:AW_REJ_TICK_SHIFT];

  // issue. Rejects of different clients overlap in the engine. A reject
  // whose client has a fast op in flight that will write takes that op's
  // tick as its last tick and goes slow. It waits only behind a slow op of
  // its client and in the cycle after any slow issue, so that two ops never
  // judge together. The order spacing excludes both, so a reject is never
  // held (an assertion checks it).
  assign first_go = first_pend_q && (ahead_q == {AHEAD_W{1'b0}});
  assign rej_op = q_valid ? q_data : dec_op;
  assign cand_client = rej_op[TICK_W+:AW_CLIENT_W];

  always @(*) begin
    cand_prev = now_q[5];
    for (i = 6; i >= 1; i = i - 1) begin
      cand_same[i] = rej_q[i] && (client_q[i] == cand_client);
    end
    for (i = 5; i >= 1; i = i - 1) begin
      if (cand_same[i] && !slow_q[i] && !fill_q[i]) begin
        cand_prev = now_q[i];
      end
    end
  end

  assign cand_slow_busy = |(cand_same & slow_q);
  assign cand_fast_hit = |(cand_same[5:1] & ~slow_q[5:1] & ~fill_q[5:1]);
  assign rej_can = !cand_slow_busy && !(rej_q[1] && slow_q[1]);
  assign rej_issue_from_q = q_valid && rej_can;
  assign rej_want = q_valid || dec_counts;
  assign rej_issue = rej_want && rej_can;
  assign dec_queue = dec_counts && (q_valid || !rej_can);

  // a probe takes a slot in which no reject is waiting, so the issue muxes
  // select on the reject's presence and not on its hazard checks
  assign first_issue = first_go && !rej_want;
  assign fresh_issue = probe_hold && !first_pend_q && !probe_first && (first_q == 6'd0) &&
      (fresh_q == 6'd0) && !rej_want && pend_zero && !probe_reject;

  always @(*) begin
    if (rej_want) begin
      issue_client = rej_op[TICK_W+:AW_CLIENT_W];
      issue_tick   = rej_op[TICK_W-1:0];
    end else if (first_go) begin
      issue_client = first_client_q;
      issue_tick   = first_tick_q;
    end else begin
      issue_client = probe_pair_client;
      issue_tick   = now_tick;
    end
  end

  // a REJECT_RATE write empties the bucket, and a reject of the client that
  // is still queued then is dropped with the count it held
  assign issue_stale = (rej_op[TICK_W+AW_CLIENT_W+:GEN_W] != gen_q[issue_client]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
        gen_q[i] <= {GEN_W{1'b0}};
      end
    end else begin
      for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
        if (cfg_rej_wr[i]) begin
          gen_q[i] <= gen_q[i] + 1'b1;
        end
      end
    end
  end

  aw_fifo #(
      .DEPTH(Q_DEPTH),
      .WIDTH(OP_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_queue),
      .in_ready (q_in_ready),
      .in_data  (dec_op),
      .out_valid(q_valid),
      .out_ready(rej_issue_from_q),
      .out_data (q_data),
      .count    (q_count)
  );

  // the first write's probe takes the tick of that write and reads the
  // bucket in the first free slot once every reject counted before the write
  // has been judged. Rejects are never held, and the order spacing lets at
  // most two issue in a row, so the probe reads before any reject of its
  // client counted later has written.
  assign inflight_ahead = {3'd0, rej_q[1]} + {3'd0, rej_q[2]} + {3'd0, rej_q[3]} +
      {3'd0, rej_q[4]} + {3'd0, rej_q[5] && slow_q[5]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pend_q <= 1'b0;
      ahead_q <= {AHEAD_W{1'b0}};
    end else if (probe_first) begin
      first_pend_q <= 1'b1;
      ahead_q <= {1'b0, q_count} + inflight_ahead;
    end else begin
      if (first_issue) begin
        first_pend_q <= 1'b0;
      end
      if (judge_valid && (ahead_q != {AHEAD_W{1'b0}})) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (probe_first) begin
      first_client_q <= probe_client;
      first_tick_q   <= now_tick;
    end
  end

  always @(*) begin
    for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
      rate_on[i] = (cfg_rej_rate[i*32+:32] != 32'd0);
    end
  end

  // stage 1: the client's bucket and configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_q    <= 6'd0;
      slow_q   <= 6'd0;
      stale_q  <= 6'd0;
      first_q  <= 6'd0;
      fresh_q  <= 6'd0;
      cancel_q <= 6'd0;
      fill_q   <= 6'd0;
    end else begin
      rej_q <= {rej_q[5:1], rej_issue};
      slow_q <= {slow_q[5:1], rej_issue && cand_fast_hit};
      stale_q <= {stale_q[5:1], rej_issue && issue_stale};
      first_q <= {first_q[5:1], first_issue};
      fresh_q <= {fresh_q[5:1], fresh_issue};
      cancel_q <= {cancel_q[5:1], 1'b0} | {6{fresh_cancel}};
      fill_q[1] <= cfg_rej_wr[issue_client] || (rej_issue && issue_stale);
      for (i = 2; i <= 6; i = i + 1) begin
        fill_q[i] <= fill_q[i-1] || cfg_rej_wr[client_q[i-1]];
      end
    end
  end

  // the write of the op judged in the previous cycle lands at the end of
  // this one, so a read of its client takes it from the write register
  assign wb_issue_hit = wb_valid_q && (wb_client_q == issue_client);

  always @(posedge clk) begin
    client_q[1]   <= issue_client;
    op_epoch_q[1] <= rej_op[OP_W-1-:EPOCH_W];
    for (i = 2; i <= 6; i = i + 1) begin
      op_epoch_q[i] <= op_epoch_q[i-1];
    end
    now_q[1] <= issue_tick;
    level_s1 <= wb_issue_hit ? wb_level_q : level_q[issue_client];
    if (rej_issue && cand_fast_hit) begin
      prev_s1 <= cand_prev;
      prev_set_s1 <= 1'b1;
    end else if (wb_issue_hit) begin
      prev_s1 <= wb_tick_q;
      prev_set_s1 <= 1'b1;
    end else begin
      prev_s1 <= tick_q[issue_client];
      prev_set_s1 <= tick_set_q[issue_client];
    end
    leak_q[1] <= cfg_rej_rate[issue_client*32+:DELTA_W];
    size_s1   <= cfg_rej_rate[issue_client*32+DELTA_W+:DELTA_W];
    on_q[1]   <= rate_on[issue_client];
    for (i = 2; i <= 6; i = i + 1) begin
      leak_q[i] <= leak_q[i-1];
    end
    for (i = 2; i <= 6; i = i + 1) begin
      client_q[i] <= client_q[i-1];
    end
    for (i = 2; i <= 6; i = i + 1) begin
      now_q[i] <= now_q[i-1];
      on_q[i]  <= on_q[i-1];
    end
  end

  // stage 2: tick span in halves, level less size, level plus one. The high
  // half is taken both with and without the borrow, and stage 3 picks one.
  assign span_lo = {1'b0, now_q[1][HALF-1:0]} - {1'b0, prev_s1[HALF-1:0]};
  assign span_hi_plain = {1'b0, now_q[1][TICK_W-1:HALF]} - {1'b0, prev_s1[TICK_W-1:HALF]};
  assign span_hi_borrow = {1'b0, now_q[1][TICK_W-1:HALF]} + {1'b1, ~prev_s1[TICK_W-1:HALF]};

  always @(posedge clk) begin
    span_lo_s2 <= span_lo;
    span_hi_plain_s2 <= span_hi_plain;
    span_hi_borrow_s2 <= span_hi_borrow;
    prev_set_s2 <= prev_set_s1;
    over_q[2] <= {1'b0, level_s1} - {2'b00, size_s1};
    level_one_q[2] <= {1'b0, level_s1} + {{LEVEL_W{1'b0}}, 1'b1};
    size_zero_q[2] <= (size_s1 == {DELTA_W{1'b0}});
    size_q[2] <= size_s1;
    plain_q[2] <= level_s1;
    for (i = 3; i <= 5; i = i + 1) begin
      level_one_q[i] <= level_one_q[i-1];
      plain_q[i] <= plain_q[i-1];
    end
    for (i = 3; i <= 6; i = i + 1) begin
      size_q[i] <= size_q[i-1];
    end
    for (i = 3; i <= 6; i = i + 1) begin
      size_zero_q[i] <= size_zero_q[i-1];
    end
    for (i = 3; i <= 6; i = i + 1) begin
      over_q[i] <= over_q[i-1];
    end
  end

  // stage 3: ticks to leak, capped, and whether one tick more leaks more
  assign span_hi = span_lo_s2[HALF] ? span_hi_borrow_s2 : span_hi_plain_s2;
  assign span_neg = span_hi[TICK_HI_W];
  assign span_big = (span_hi[TICK_HI_W-1:0] != {TICK_HI_W{1'b0}}) ||
      (span_lo_s2[HALF-1:DELTA_W] != {(HALF - DELTA_W) {1'b0}});

  always @(posedge clk) begin
    if (!prev_set_s2 || span_neg) begin
      delta_s3 <= {DELTA_W{1'b0}};
    end else if (span_big) begin
      delta_s3 <= DELTA_MAX;
    end else begin
      delta_s3 <= span_lo_s2[DELTA_W-1:0];
    end
    step_q[3] <= prev_set_s2 && !span_neg && !span_big && (span_lo_s2[DELTA_W-1:0] != DELTA_MAX);
    step_q[4] <= step_q[3];
    step_q[5] <= step_q[4];
  end

  // stages 4 and 5: leak times ticks, as two 16 x 8 parts
  always @(posedge clk) begin
    part_lo_s4 <= leak_q[3] * delta_s3[PART_W-1:0];
    part_hi_s4 <= leak_q[3] * delta_s3[DELTA_W-1:PART_W];
    product_s5 <= {{PART_W{1'b0}}, part_lo_s4} + {part_hi_s4, {PART_W{1'b0}}};
  end

  // Slow ops carry the level their fast predecessor was judged with and do
  // not reread the bucket, which a REJECT_RATE write landing after the slow
  // op was counted has emptied. Stage 1 takes every judged level, and a
  // predecessor judged later overwrites it.
  always @(*) begin
    for (i = 1; i <= 4; i = i + 1) begin
      carry_take[i] = rej_q[i] && slow_q[i] && judge_valid && !judge_stale &&
          (judge_client == client_q[i]);
    end
  end

  always @(posedge clk) begin
    carry_q[1] <= level_next;
    for (i = 2; i <= 5; i = i + 1) begin
      carry_q[i] <= carry_take[i-1] ? level_next : carry_q[i-1];
    end
  end

  always @(posedge clk) begin
    product_s6   <= product_s5;
    slow_one_s6  <= {1'b0, carry_q[5]} + {{LEVEL_W{1'b0}}, 1'b1};
    slow_over_s6 <= {1'b0, carry_q[5]} - {2'b00, size_q[5]};
  end

  // the judged op
  assign judge_slow = rej_q[6] && slow_q[6];
  assign judge_valid = judge_slow || (rej_q[5] && !slow_q[5]);
  assign judge_client = judge_slow ? client_q[6] : client_q[5];
  assign judge_tick = judge_slow ? now_q[6] : now_q[5];
  assign judge_one = judge_slow ? slow_one_s6 : level_one_q[5];
  assign judge_over = judge_slow ? slow_over_s6 : over_q[5];
  assign judge_product = judge_slow ? product_s6 : product_s5;
  assign judge_on = judge_slow ? on_q[6] : on_q[5];
  assign judge_size_zero = judge_slow ? size_zero_q[6] : size_zero_q[5];
  assign judge_fill = judge_slow ? fill_q[6] : fill_q[5];
  assign judge_stale = judge_slow ? stale_q[6] : stale_q[5];

  // the leaked level plus one, and the kill. The level after the leak and
  // the new reject is above the size exactly when the level less the size
  // is at least the leak, or the size is zero.
  assign after = {{(DIFF_W - LEVEL_W - 1) {1'b0}}, judge_one} - {2'b00, judge_product};
  assign after_pos = !after[DIFF_W-1] && (after != {DIFF_W{1'b0}});
  assign after_top = (after[DIFF_W-2:LEVEL_W-1] != {(DIFF_W - LEVEL_W) {1'b0}});
  assign level_next = !after_pos ? {{(LEVEL_W - 1) {1'b0}}, 1'b1} :
      after_top ? LEVEL_MAX : after[LEVEL_W-1:0];
  assign kill = judge_on && (judge_size_zero ||
      (!judge_over[LEVEL_W] && ({{(PRODUCT_W - LEVEL_W) {1'b0}}, judge_over[LEVEL_W-1:0]} >=
      judge_product)));
  assign write_back = judge_valid && !judge_fill && !cfg_rej_wr[judge_client];

  // A write of the client's REJECT_RATE empties the bucket and wins over a
  // reject in the engine. The judged write is registered first and lands a
  // cycle later, because its level and tick fan out to every client.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= write_back;
    end
  end

  always @(posedge clk) begin
    wb_client_q <= judge_client;
    wb_level_q  <= level_next;
    wb_tick_q   <= judge_tick;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
        level_q[i] <= {LEVEL_W{1'b0}};
        tick_q[i]  <= {TICK_W{1'b0}};
      end
      tick_set_q <= {AW_N_CLIENT{1'b0}};
    end else begin
      for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
        if (cfg_rej_wr[i]) begin
          level_q[i] <= {LEVEL_W{1'b0}};
          tick_set_q[i] <= 1'b0;
        end else if (wb_valid_q && (wb_client_q == i[AW_CLIENT_W-1:0])) begin
          level_q[i] <= wb_level_q;
          tick_set_q[i] <= 1'b1;
        end
        if (wb_valid_q && (wb_client_q == i[AW_CLIENT_W-1:0]) && !cfg_rej_wr[i]) begin
          tick_q[i] <= wb_tick_q;
        end
      end
    end
  end

  // the kill is taken by the kill state at the write edge, also when a
  // REJECT_RATE write empties the bucket behind the reject
  assign rj_kill_valid = judge_valid && !judge_stale && kill;
  assign rj_kill_client = judge_client;

  // probes: the cause is present while the leaked level is above the size,
  // that is while the level less the size is above the leak. The leak one
  // tick later is judged a stage after.
  assign over_now = on_q[5] && !over_q[5][LEVEL_W] &&
      ({{(PRODUCT_W - LEVEL_W) {1'b0}}, over_q[5][LEVEL_W-1:0]} > product_s5);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_first_done <= 1'b0;
      probe_first_over <= 1'b0;
    end else begin
      probe_first_done <= first_q[5];
      if (first_q[5]) begin
        probe_first_over <= over_now;
      end
    end
  end

  always @(posedge clk) begin
    product_next_s6 <= {1'b0, product_s5} + {{(PRODUCT_W - DELTA_W + 1) {1'b0}},
        step_q[5] ? leak_q[5] : {DELTA_W{1'b0}}};
    if ({{(PRODUCT_W - LEVEL_W) {1'b0}}, plain_q[5]} > product_s5) begin
      probe_level_s6 <= plain_q[5] - product_s5[LEVEL_W-1:0];
    end else begin
      probe_level_s6 <= {LEVEL_W{1'b0}};
    end
  end

  // the answer for the second write: the probed client's level at a tick,
  // from a fresh probe or from the result of the client's last reject
  assign judge_epoch = judge_slow ? op_epoch_q[6] : op_epoch_q[5];
  assign probe_next = on_q[6] && !over_q[6][LEVEL_W] &&
      ({{(PRODUCT_W - LEVEL_W + 1) {1'b0}}, over_q[6][LEVEL_W-1:0]} > product_next_s6);
  assign answer_wr = cfg_rej_wr[probe_client];

  aw_kill_rej_ans u_ans (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_tick    (now_tick),
      .probe_first (probe_first),
      .probe_hold  (probe_hold),
      .probe_client(probe_client),
      .probe_wr    (answer_wr),
      .dec_counts  (dec_counts),
      .dec_client  (rp_dec_client),
      .dec_tick    (rp_dec_time[AW_TIME_W-1:AW_REJ_TICK_SHIFT]),
      .judge_valid (judge_valid),
      .judge_client(judge_client),
      .judge_epoch (judge_epoch),
      .judge_write (write_back),
      .judge_level (level_next),
      .judge_tick  (judge_tick),
      .judge_size  (judge_slow ? size_q[6] : size_q[5]),
      .judge_leak  (judge_slow ? leak_q[6] : leak_q[5]),
      .judge_on    (judge_on),
      .first_done  (first_q[6]),
      .fresh_done  (fresh_q[6] && !cancel_q[6]),
      .probe_level (probe_level_s6),
      .probe_tick  (now_q[6]),
      .probe_size  (size_q[6]),
      .probe_leak  (leak_q[6]),
      .probe_on    (on_q[6]),
      .probe_next  (probe_next),
      .epoch_now   (epoch_now),
      .pend_zero   (pend_zero),
      .probe_reject(probe_reject),
      .fresh_cancel(fresh_cancel),
      .probe_ready (probe_ready),
      .probe_over  (probe_over)
  );

  assign probe_first_busy = first_pend_q || (first_q != 6'd0);

  wire unused_queue;
  assign unused_queue = &{1'b0, q_in_ready, q_count, rp_dec_time[AW_REJ_TICK_SHIFT-1:0],
      ptp_time[AW_REJ_TICK_SHIFT-1:0]};

endmodule
