module aw_kill_rej_ans (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [43:0] now_tick,
    input  wire        probe_first,
    input  wire        probe_hold,
    input  wire [ 5:0] probe_client,
    input  wire        probe_wr,
    input  wire        dec_counts,
    input  wire [ 5:0] dec_client,
    input  wire [43:0] dec_tick,
    input  wire        judge_valid,
    input  wire [ 5:0] judge_client,
    input  wire [ 1:0] judge_epoch,
    input  wire        judge_write,
    input  wire [16:0] judge_level,
    input  wire [43:0] judge_tick,
    input  wire [15:0] judge_size,
    input  wire [15:0] judge_leak,
    input  wire        judge_on,
    input  wire        first_done,
    input  wire        fresh_done,
    input  wire [16:0] probe_level,
    input  wire [43:0] probe_tick,
    input  wire [15:0] probe_size,
    input  wire [15:0] probe_leak,
    input  wire        probe_on,
    input  wire        probe_next,
    output wire [ 1:0] epoch_now,
    output wire        pend_zero,
    output wire        probe_reject,
    output wire        fresh_cancel,
    output wire        probe_ready,
    output wire        probe_over
);

  `include "aw_defs.vh"

  localparam integer TICK_W = AW_TIME_W - AW_REJ_TICK_SHIFT;
  localparam integer LEVEL_W = 17;
  localparam integer SIZE_W = 16;
  localparam integer EPOCH_W = 2;
  localparam integer LATE_MAX = 4;
  localparam integer LATE_W = 3;
  localparam integer LATE_ROOM = 2;
  localparam integer LATE_SLOTS = 1 << LATE_W;

  integer                  i;

  // rejects of the probed client counted since the first write, still
  // waiting or in flight
  reg     [   EPOCH_W-1:0] epoch_q;
  reg     [    LATE_W-1:0] pend_q;
  reg     [    TICK_W-1:0] last_tick_q;
  wire                     mine_done;
  wire                     answer_drop;
  wire    [    TICK_W-1:0] last_tick;

  // candidate answer, from a judged reject or a probe
  wire                     judge_take;
  wire                     first_take;
  wire                     fresh_take;
  reg     [    LATE_W-1:0] cand_late;
  reg                      cand_none;
  reg                      cand_valid_q;
  reg     [    LATE_W-1:0] cand_late_q;
  reg                      cand_same_q;
  reg                      cand_probe_q;
  reg     [   LEVEL_W-1:0] cand_level_q;
  reg     [    SIZE_W-1:0] cand_size_q;
  reg     [    SIZE_W-1:0] cand_leak_q;
  reg                      cand_on_q;
  reg                      cand_next_q;
  reg     [    TICK_W-1:0] cand_tick_q;
  reg     [     LEVEL_W:0] cand_sum        [0:LATE_MAX];
  wire    [     LEVEL_W:0] cand_limit;
  reg     [LATE_SLOTS-1:0] cand_now;
  reg     [LATE_SLOTS-1:0] cand_next;
  wire    [    LATE_W-1:0] late_in;

  // the answer: the cause at its tick and the next, for each count of
  // rejects counted after it at the same tick
  reg                      ans_valid_q;
  reg     [    TICK_W-1:0] ans_tick_q;
  reg     [    TICK_W-1:0] ans_next_tick_q;
  reg     [LATE_SLOTS-1:0] ans_now_q;
  reg     [LATE_SLOTS-1:0] ans_next_q;
  reg     [    LATE_W-1:0] late_q;
  reg                      late_same_q;
  wire                     ans_usable;

  // a fresh probe stands until a counted reject or a REJECT_RATE write of its
  // client, or the end of the pairing
  assign probe_reject = dec_counts && (dec_client == probe_client);
  assign answer_drop = !probe_hold || probe_first || probe_wr;
  assign fresh_cancel = answer_drop || probe_reject;

  // every reject carries the epoch of the last first write, so the answer
  // knows how many of the probed client's later rejects are still waiting or
  // in flight behind the one it was taken from
  assign epoch_now = epoch_q + {{(EPOCH_W - 1) {1'b0}}, probe_first};
  assign mine_done = judge_valid && (judge_client == probe_client) && (judge_epoch == epoch_q) &&
      !probe_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= {EPOCH_W{1'b0}};
      pend_q  <= {LATE_W{1'b0}};
    end else if (probe_first) begin
      epoch_q <= epoch_now;
      pend_q  <= {{(LATE_W - 1) {1'b0}}, probe_reject};
    end else if (probe_reject && !mine_done) begin
      if (pend_q != {LATE_W{1'b1}}) begin
        pend_q <= pend_q + 1'b1;
      end
    end else if (!probe_reject && mine_done && (pend_q != {LATE_W{1'b0}})) begin
      pend_q <= pend_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (probe_reject) begin
      last_tick_q <= dec_tick;
    end
  end

  // a reject of the probed client sets the answer from its own result, with
  // the client's later rejects counted as late. The first write's probe
  // seeds it, and a probe in a free issue slot refreshes it while none of
  // the client's rejects is pending, which also follows a new tick.
  assign judge_take = mine_done && judge_write && !answer_drop;
  assign first_take = first_done && !answer_drop && !ans_valid_q && !cand_valid_q && !judge_take;
  assign fresh_take = fresh_done && !fresh_cancel && !judge_take && !first_take;
  assign last_tick  = probe_reject ? dec_tick : last_tick_q;

  always @(*) begin
    if (judge_take) begin
      cand_late = pend_q - 1'b1;
    end else if (first_take) begin
      cand_late = pend_q;
    end else begin
      cand_late = {LATE_W{1'b0}};
    end
    if (probe_reject && (cand_late != {LATE_W{1'b1}})) begin
      cand_late = cand_late + 1'b1;
    end
  end

  // no late reject, decided beside the count to keep the judged reject's
  // select off the tick compare
  always @(*) begin
    if (judge_take) begin
      cand_none = (pend_q == {{(LATE_W - 1) {1'b0}}, 1'b1}) && !probe_reject;
    end else if (first_take) begin
      cand_none = (pend_q == {LATE_W{1'b0}}) && !probe_reject;
    end else begin
      cand_none = !probe_reject;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= (judge_take || first_take || fresh_take) && !answer_drop;
    end
  end

  always @(posedge clk) begin
    cand_late_q <= cand_late;
    if (judge_take) begin
      cand_probe_q <= 1'b0;
      cand_level_q <= judge_level;
      cand_size_q  <= judge_size;
      cand_leak_q  <= judge_leak;
      cand_on_q    <= judge_on;
      cand_next_q  <= 1'b0;
      cand_tick_q  <= judge_tick;
      cand_same_q  <= cand_none || (last_tick == judge_tick);
    end else begin
      cand_probe_q <= 1'b1;
      cand_level_q <= probe_level;
      cand_size_q  <= probe_size;
      cand_leak_q  <= probe_leak;
      cand_on_q    <= probe_on;
      cand_next_q  <= probe_next;
      cand_tick_q  <= probe_tick;
      cand_same_q  <= cand_none || (last_tick == probe_tick);
    end
  end

  // the cause with k rejects counted after the answer at its tick: the level
  // plus k against the size at that tick, and less one leak at the next
  assign cand_limit = {2'b00, cand_size_q} + {2'b00, cand_leak_q};

  always @(*) begin
    for (i = 0; i <= LATE_MAX; i = i + 1) begin
      cand_sum[i]  = {1'b0, cand_level_q} + i[LEVEL_W:0];
      cand_now[i]  = cand_on_q && (cand_sum[i] > {2'b00, cand_size_q});
      cand_next[i] = cand_on_q && (cand_sum[i] > cand_limit);
    end
    for (i = LATE_MAX + 1; i < LATE_SLOTS; i = i + 1) begin
      cand_now[i]  = 1'b1;
      cand_next[i] = 1'b1;
    end
    if (cand_probe_q) begin
      cand_next[0] = cand_next_q;
    end
  end

  assign late_in = (probe_reject && (cand_late_q != {LATE_W{1'b1}})) ? cand_late_q + 1'b1 :
      cand_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ans_valid_q <= 1'b0;
      late_q      <= {LATE_W{1'b0}};
      late_same_q <= 1'b0;
    end else if (answer_drop) begin
      ans_valid_q <= 1'b0;
    end else if (cand_valid_q) begin
      ans_valid_q <= 1'b1;
      late_q      <= late_in;
      late_same_q <= cand_same_q && (!probe_reject || (dec_tick == cand_tick_q));
    end else if (probe_reject) begin
      if (late_q != {LATE_W{1'b1}}) begin
        late_q <= late_q + 1'b1;
      end
      late_same_q <= late_same_q && (dec_tick == ans_tick_q);
    end
  end

  always @(posedge clk) begin
    if (cand_valid_q) begin
      ans_tick_q      <= cand_tick_q;
      ans_next_tick_q <= cand_tick_q + {{(TICK_W - 1) {1'b0}}, 1'b1};
      ans_now_q       <= cand_now;
      ans_next_q      <= cand_next;
    end
  end

  // the room is given with up to two later rejects, and the control unit
  // passes the write on two cycles after it sees the room, so a write finds
  // at most LATE_MAX. Any other case reads as present and is refused.
  assign ans_usable = ans_valid_q && late_same_q && (late_q <= LATE_MAX[LATE_W-1:0]);
  assign probe_ready = ans_valid_q && late_same_q && !answer_drop && (now_tick == ans_tick_q) &&
      ((late_q < LATE_ROOM[LATE_W-1:0]) || ((late_q == LATE_ROOM[LATE_W-1:0]) && !probe_reject));
  assign probe_over = !ans_usable || ((now_tick == ans_tick_q) ? ans_now_q[late_q] :
      (now_tick == ans_next_tick_q) ? ans_next_q[late_q] : 1'b1);
  assign pend_zero = (pend_q == {LATE_W{1'b0}});

endmodule
