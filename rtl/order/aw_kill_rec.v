module aw_kill_rec #(
    parameter integer              N_SLOT   = 8,
    parameter integer              N_FIRST  = 2,
    parameter integer              N_EVT    = 2,
    parameter integer              REC_W    = 90,
    parameter         [N_SLOT-1:0] SLOT_EVT = {N_SLOT{1'b1}}
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [      N_SLOT-1:0] slot_push,
    input  wire [N_SLOT*REC_W-1:0] slot_data,
    output wire [      N_SLOT-1:0] slot_free,
    input  wire [       N_EVT-1:0] evt_push,
    input  wire [ N_EVT*REC_W-1:0] evt_push_data,
    input  wire                    rej_push,
    input  wire [       REC_W-1:0] rej_data,
    output wire [             4:0] mc_count,
    output wire                    kc_mc_valid,
    input  wire                    rp_mc_ready,
    output wire [             1:0] kc_mc_scope,
    output wire [            15:0] kc_mc_target,
    output wire [             7:0] kc_mc_cause,
    output wire [            63:0] kc_mc_time,
    output reg                     kill_evt_valid,
    output reg  [            31:0] kill_evt_data,
    output reg                     mc_evt_valid,
    output reg  [            31:0] mc_evt_data
);

  `include "aw_defs.vh"

  // records hold scope, target, cause and kill time, most significant first
  localparam integer TIME_LSB = 0;
  localparam integer CAUSE_LSB = TIME_LSB + AW_TIME_W;
  localparam integer TARGET_LSB = CAUSE_LSB + AW_CAUSE_W;
  localparam integer SCOPE_LSB = TARGET_LSB + AW_KILL_TARGET_W;

  // mass-cancel fifo, sized so that its ring is a power of two. The first
  // slots (reset and apb) are pushed the cycle after their latch into room
  // kept by kc_kill_room; the other slots use what is left above it.
  localparam integer MC_DEPTH = 17;
  localparam integer MC_CNT_W = 5;
  localparam integer MC_SHARE = MC_DEPTH - 3;
  localparam integer REJ_DEPTH = 8;
  localparam integer REJ_CNT_W = 4;

  // kill events hold scope, target and cause
  localparam integer EVT_W = REC_W - AW_TIME_W;

  // kill events wait in a queue per input, head at entry 0. A pin stages new
  // kills in two cycles running at most, because each new target needs an
  // APB write, and the reject-rate input gets two in a row only from an
  // order and the short frame behind it, so two entries are kept. The map
  // result waits only behind the reset and apb slots and never uses its
  // second entry.
  localparam integer EVT_DEPTH = 2;
  localparam integer REJ_EVT_DEPTH = 2;

  integer                 i;
  integer                 k;

  // record slots
  reg     [   N_SLOT-1:0] evt_owed_q;
  reg     [   N_SLOT-1:0] mc_owed_q;
  reg     [    REC_W-1:0] data_q           [0:N_SLOT-1];

  // reject-rate records
  reg                     rej_stage_q;
  reg     [    REC_W-1:0] rej_stage_data_q;
  reg     [REJ_EVT_DEPTH-1:0] rej_wait_q;
  reg     [    EVT_W-1:0] rej_wait_data_q  [0:REJ_EVT_DEPTH-1];
  wire                    rej_evt_held;
  wire                    rej_evt_full;
  wire    [REJ_EVT_DEPTH-1:0] rej_above;
  wire    [REJ_EVT_DEPTH-1:0] rej_below;
  wire                    rej_q_valid;
  wire                    rej_q_ready;
  wire                    rej_q_in_ready;
  wire    [    REC_W-1:0] rej_q_data;
  wire    [REJ_CNT_W-1:0] rej_q_count;

  // kill events reported apart from their slots, pending from the cycle
  // of their push
  reg     [N_EVT*EVT_DEPTH-1:0] evt_wait_q;
  reg     [    EVT_W-1:0] evt_wait_data_q  [0:N_EVT*EVT_DEPTH-1];
  reg     [N_EVT*EVT_DEPTH-1:0] evt_wait_next;
  reg     [EVT_DEPTH-1:0] evt_wait;
  reg     [EVT_DEPTH-1:0] evt_above;
  reg     [EVT_DEPTH-1:0] evt_below;
  reg     [    N_EVT-1:0] evt_pop;
  reg     [    N_EVT-1:0] evt_held;
  reg     [    N_EVT-1:0] evt_full;
  reg     [    N_EVT-1:0] evt_in_owed;
  reg     [    EVT_W-1:0] evt_in_data      [ 0:N_EVT-1];
  reg     [    N_EVT-1:0] evt_in_pick;

  // picks of this cycle
  reg     [   N_SLOT-1:0] evt_pick;
  reg                     evt_rej_pick;
  reg     [   N_SLOT-1:0] mc_pick;
  reg                     mc_rej_pick;
  reg                     share_q;
  reg                     mc_in_valid;
  reg     [    REC_W-1:0] mc_in_data;
  reg     [    REC_W-1:0] evt_data;
  wire                    mc_in_ready;
  wire    [    REC_W-1:0] mc_out_data;
  wire                    mc_take;

  always @(*) begin
    for (i = 0; i < N_EVT; i = i + 1) begin
      evt_held[i] = evt_wait_q[i*EVT_DEPTH];
      evt_full[i] = evt_wait_q[i*EVT_DEPTH+EVT_DEPTH-1];
      evt_in_owed[i] = evt_push[i] || evt_held[i];
      evt_in_data[i] = evt_held[i] ? evt_wait_data_q[i*EVT_DEPTH] :
          evt_push_data[i*REC_W+AW_TIME_W+:EVT_W];
    end
  end

  // kill events: reset and apb first, then the events reported apart, then
  // a reject-rate kill, then the other slots in order. Each level below
  // overrides the ones above it.
  always @(*) begin
    evt_pick = {N_SLOT{1'b0}};
    evt_in_pick = {N_EVT{1'b0}};
    evt_rej_pick = 1'b0;
    evt_data = {REC_W{1'b0}};
    for (i = N_SLOT - 1; i >= N_FIRST; i = i - 1) begin
      if (evt_owed_q[i]) begin
        evt_pick = {N_SLOT{1'b0}};
        evt_pick[i] = 1'b1;
        evt_data = data_q[i];
      end
    end

    if (rej_evt_held) begin
      evt_pick = {N_SLOT{1'b0}};
      evt_rej_pick = 1'b1;
      evt_data = {rej_wait_data_q[0], {AW_TIME_W{1'b0}}};
    end

    for (i = N_EVT - 1; i >= 0; i = i - 1) begin
      if (evt_in_owed[i]) begin
        evt_pick = {N_SLOT{1'b0}};
        evt_rej_pick = 1'b0;
        evt_in_pick = {N_EVT{1'b0}};
        evt_in_pick[i] = 1'b1;
        evt_data = {evt_in_data[i], {AW_TIME_W{1'b0}}};
      end
    end

    for (i = N_FIRST - 1; i >= 0; i = i - 1) begin
      if (evt_owed_q[i]) begin
        evt_pick = {N_SLOT{1'b0}};
        evt_rej_pick = 1'b0;
        evt_in_pick = {N_EVT{1'b0}};
        evt_pick[i] = 1'b1;
        evt_data = data_q[i];
      end
    end
  end

  // mass-cancels: the first slots always, the rest in order while the shared
  // room lasts, a reject-rate kill last
  always @(*) begin
    mc_pick = {N_SLOT{1'b0}};
    mc_rej_pick = share_q && rej_q_valid;
    mc_in_data = rej_q_data;
    for (i = N_SLOT - 1; i >= 0; i = i - 1) begin
      if (mc_owed_q[i] && ((i < N_FIRST) || share_q)) begin
        mc_pick = {N_SLOT{1'b0}};
        mc_pick[i] = 1'b1;
        mc_rej_pick = 1'b0;
        mc_in_data = data_q[i];
      end
    end
    mc_in_valid = (mc_pick != {N_SLOT{1'b0}}) || mc_rej_pick;
  end

  assign rej_q_ready = mc_rej_pick;

  // a reject-rate record is staged for a cycle before it is queued. Its push
  // comes late in the cycle, behind the rearm judgement and ptp_time, and
  // would otherwise drive the enables of every queue entry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_stage_q <= 1'b0;
    end else begin
      rej_stage_q <= rej_push;
    end
  end

  always @(posedge clk) begin
    rej_stage_data_q <= rej_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_owed_q <= {N_SLOT{1'b0}};
      mc_owed_q  <= {N_SLOT{1'b0}};
    end else begin
      for (i = 0; i < N_SLOT; i = i + 1) begin
        if (slot_push[i]) begin
          evt_owed_q[i] <= SLOT_EVT[i];
          mc_owed_q[i]  <= 1'b1;
        end else begin
          if (evt_pick[i]) begin
            evt_owed_q[i] <= 1'b0;
          end
          if (mc_pick[i]) begin
            mc_owed_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // an event reported apart waits only behind an earlier pick. A picked head
  // moves its queue down by one, and a push goes to the first free entry, or
  // straight to the port while the queue is empty. Free entries load the
  // push data every cycle, so the data enables see only the pick.
  always @(*) begin
    for (i = 0; i < N_EVT; i = i + 1) begin
      evt_wait = evt_wait_q[i*EVT_DEPTH+:EVT_DEPTH];
      evt_above = {1'b0, evt_wait[EVT_DEPTH-1:1]};
      evt_below = {evt_wait[EVT_DEPTH-2:0], 1'b1};
      evt_pop[i] = evt_held[i] && evt_in_pick[i];
      if (evt_pop[i]) begin
        evt_wait_next[i*EVT_DEPTH+:EVT_DEPTH] = evt_above | ({EVT_DEPTH{evt_push[i]}} & evt_wait);
      end else begin
        evt_wait_next[i*EVT_DEPTH+:EVT_DEPTH] = evt_wait |
            ({EVT_DEPTH{evt_push[i] && !evt_in_pick[i]}} & evt_below);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_wait_q <= {(N_EVT * EVT_DEPTH) {1'b0}};
    end else begin
      evt_wait_q <= evt_wait_next;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < N_EVT; i = i + 1) begin
      for (k = 0; k < EVT_DEPTH - 1; k = k + 1) begin
        if (evt_pop[i] && evt_wait_q[i*EVT_DEPTH+k+1]) begin
          evt_wait_data_q[i*EVT_DEPTH+k] <= evt_wait_data_q[i*EVT_DEPTH+k+1];
        end else if (evt_pop[i] || !evt_wait_q[i*EVT_DEPTH+k]) begin
          evt_wait_data_q[i*EVT_DEPTH+k] <= evt_push_data[i*REC_W+AW_TIME_W+:EVT_W];
        end
      end
      if (evt_pop[i] || !evt_full[i]) begin
        evt_wait_data_q[i*EVT_DEPTH+EVT_DEPTH-1] <= evt_push_data[i*REC_W+AW_TIME_W+:EVT_W];
      end
    end
  end

  // reject-rate kill events, from the staged record
  assign rej_evt_held = rej_wait_q[0];
  assign rej_evt_full = rej_wait_q[REJ_EVT_DEPTH-1];
  assign rej_above = {1'b0, rej_wait_q[REJ_EVT_DEPTH-1:1]};
  assign rej_below = {rej_wait_q[REJ_EVT_DEPTH-2:0], 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_wait_q <= {REJ_EVT_DEPTH{1'b0}};
    end else if (evt_rej_pick) begin
      rej_wait_q <= rej_above | ({REJ_EVT_DEPTH{rej_stage_q}} & rej_wait_q);
    end else begin
      rej_wait_q <= rej_wait_q | ({REJ_EVT_DEPTH{rej_stage_q}} & rej_below);
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < REJ_EVT_DEPTH - 1; k = k + 1) begin
      if (evt_rej_pick && rej_wait_q[k+1]) begin
        rej_wait_data_q[k] <= rej_wait_data_q[k+1];
      end else if (evt_rej_pick || !rej_wait_q[k]) begin
        rej_wait_data_q[k] <= rej_stage_data_q[REC_W-1:AW_TIME_W];
      end
    end
    if (evt_rej_pick || !rej_evt_full) begin
      rej_wait_data_q[REJ_EVT_DEPTH-1] <= rej_stage_data_q[REC_W-1:AW_TIME_W];
    end
  end

  // a free slot takes its source's record every cycle, so only the owed bits
  // wait for the push, which comes late behind the rearm judgement
  always @(posedge clk) begin
    for (i = 0; i < N_SLOT; i = i + 1) begin
      if (slot_free[i]) begin
        data_q[i] <= slot_data[i*REC_W+:REC_W];
      end
    end
  end

  aw_fifo #(
      .DEPTH(REJ_DEPTH),
      .WIDTH(REC_W)
  ) u_rej_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rej_stage_q),
      .in_ready (rej_q_in_ready),
      .in_data  (rej_stage_data_q),
      .out_valid(rej_q_valid),
      .out_ready(rej_q_ready),
      .out_data (rej_q_data),
      .count    (rej_q_count)
  );

  aw_fifo #(
      .DEPTH(MC_DEPTH),
      .WIDTH(REC_W)
  ) u_mc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mc_in_valid),
      .in_ready (mc_in_ready),
      .in_data  (mc_in_data),
      .out_valid(kc_mc_valid),
      .out_ready(rp_mc_ready),
      .out_data (mc_out_data),
      .count    (mc_count)
  );

  // the fifo grows by at most one entry a cycle, so the share flag is taken
  // one count early and keeps the count compare off the push path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_q <= 1'b0;
    end else begin
      share_q <= (mc_count < MC_SHARE[MC_CNT_W-1:0]);
    end
  end

  // event ports
  assign mc_take = kc_mc_valid && rp_mc_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_evt_valid <= 1'b0;
      kill_evt_data  <= {AW_EVT_DATA_W{1'b0}};
      mc_evt_valid   <= 1'b0;
      mc_evt_data    <= {AW_EVT_DATA_W{1'b0}};
    end else begin
      kill_evt_valid <= (evt_pick != {N_SLOT{1'b0}}) || evt_rej_pick ||
          (evt_in_pick != {N_EVT{1'b0}});
      if ((evt_pick != {N_SLOT{1'b0}}) || evt_rej_pick || (evt_in_pick != {N_EVT{1'b0}})) begin
        kill_evt_data <= {
          evt_data[CAUSE_LSB+:AW_CAUSE_W],
          6'd0,
          evt_data[SCOPE_LSB+:AW_SCOPE_W],
          evt_data[TARGET_LSB+:AW_KILL_TARGET_W]
        };
      end
      mc_evt_valid <= mc_take;
      if (mc_take) begin
        mc_evt_data <= {
          14'd0, mc_out_data[SCOPE_LSB+:AW_SCOPE_W], mc_out_data[TARGET_LSB+:AW_KILL_TARGET_W]
        };
      end
    end
  end

  // outputs
  assign slot_free = ~(evt_owed_q | mc_owed_q);
  assign kc_mc_scope = mc_out_data[SCOPE_LSB+:AW_SCOPE_W];
  assign kc_mc_target = mc_out_data[TARGET_LSB+:AW_KILL_TARGET_W];
  assign kc_mc_cause = mc_out_data[CAUSE_LSB+:AW_CAUSE_W];
  assign kc_mc_time = mc_out_data[TIME_LSB+:AW_TIME_W];

  wire unused_fifo;
  assign unused_fifo = &{1'b0, rej_q_in_ready, rej_q_count, mc_in_ready, evt_data[AW_TIME_W-1:0]};

endmodule
