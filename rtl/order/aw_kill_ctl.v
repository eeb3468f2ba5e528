module aw_kill_ctl #(
    parameter integer N_INST = 16384
) (
    input wire clk,
    input wire rst_n,
    input wire sys_ready,
    output wire kc_init_done,
    input wire [63:0] ptp_time,
    input wire [1:0] kill_pin,
    input wire [3:0] cfg_pin_scope,
    input wire [31:0] cfg_pin_target,
    input wire [2:0] seq_line_up,
    input wire cfg_kill_auto,
    input wire [2047:0] cfg_rej_rate,
    input wire [63:0] cfg_rej_wr,
    input wire ctl_kill_valid,
    input wire [1:0] ctl_kill_scope,
    input wire [15:0] ctl_kill_target,
    input wire ctl_rearm_valid,
    input wire [1:0] ctl_rearm_scope,
    input wire [15:0] ctl_rearm_target,
    input wire ctl_apb_write,
    input wire ctl_kq_req,
    input wire [$clog2(N_INST)-1:0] ctl_kq_inst,
    output wire kc_kq_valid,
    output wire kc_kq_hit,
    output wire kc_kill_global,
    output wire [63:0] kc_kill_client,
    output wire [31:0] kc_kill_chan,
    input wire rp_kc_rd_valid,
    input wire [$clog2(N_INST)-1:0] rp_kc_rd_inst,
    output wire kc_rp_inst_kill,
    output wire kc_mc_valid,
    input wire rp_mc_ready,
    output wire [1:0] kc_mc_scope,
    output wire [15:0] kc_mc_target,
    output wire [7:0] kc_mc_cause,
    output wire [63:0] kc_mc_time,
    input wire rp_dec_valid,
    input wire rp_dec_accept,
    input wire [7:0] rp_dec_reason,
    input wire [5:0] rp_dec_client,
    input wire rp_dec_sess_en,
    input wire [63:0] rp_dec_time,
    output wire [3:0] kc_evt_valid,
    output wire [31:0] kc_evt_code,
    output wire [127:0] kc_evt_data,
    output reg kc_kill_room,
    output reg kc_pin_room
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);
  localparam integer REC_W = AW_SCOPE_W + AW_KILL_TARGET_W + AW_CAUSE_W + AW_TIME_W;

  // map op queue: apb writes stop at Q_APB ops through kc_kill_room. Two
  // writes can pass on that count, each pushing an op, and the pins push at
  // most one op each plus one more for a pin remapped while it rises, so the
  // queue never fills.
  localparam integer Q_DEPTH = 8;
  localparam integer Q_IDX_W = 3;
  localparam integer Q_CNT_W = 4;
  localparam integer Q_APB = 3;
  localparam OP_KILL = 1'b0;
  localparam OP_REARM = 1'b1;

  // sources of map ops
  localparam [1:0] SRC_APB = 2'd0;
  localparam [1:0] SRC_PIN0 = 2'd1;
  localparam [1:0] SRC_PIN1 = 2'd2;

  // record slots
  localparam integer N_SLOT = 8;
  localparam integer N_FIRST = 2;
  localparam integer SLOT_RESET = 0;
  localparam integer SLOT_APB = 1;
  localparam integer SLOT_HOLD = 2;
  localparam integer SLOT_PIN0 = 3;
  localparam integer SLOT_PIN0_INST = 4;
  localparam integer SLOT_PIN1 = 5;
  localparam integer SLOT_PIN1_INST = 6;
  localparam integer SLOT_LINES = 7;
  // the pins report their kill events from their staged records and the
  // instrument kills from their map results, ahead of their record queues,
  // so their slots hold only mass-cancels
  localparam [N_SLOT-1:0] SLOT_ONE = {{(N_SLOT - 1) {1'b0}}, 1'b1};
  localparam [N_SLOT-1:0] SLOT_EVT = ~((SLOT_ONE << SLOT_PIN0) | (SLOT_ONE << SLOT_PIN1) |
      (SLOT_ONE << SLOT_HOLD) | (SLOT_ONE << SLOT_PIN0_INST) | (SLOT_ONE << SLOT_PIN1_INST));

  // instrument record queues, one per map op source. Kill, rearm and pin map
  // writes wait while a source has INST_REC_BUSY kills queued or in the map
  // queue. Two writes can pass before the count shows the first one's op, and
  // a pin remapped while it rises pushes one more, so a map result never
  // waits for a mass-cancel.
  localparam integer N_SRC = 3;
  localparam integer INST_REC_DEPTH = 4;
  localparam integer INST_REC_CNT_W = 3;
  localparam integer INST_REC_BUSY = 2;
  localparam integer INST_REC_W = INST_W + AW_TIME_W;

  // an apb kill waits in pready while the mass-cancel fifo is nearly full
  localparam integer MC_ROOM = 12;

  integer i;

  // pins
  wire [1:0] pin_level;
  wire [2*AW_SCOPE_W-1:0] pin_scope_all;
  wire [2*AW_KILL_TARGET_W-1:0] pin_target_all;
  wire [AW_SCOPE_W-1:0] pin_kill_scope[0:1];
  wire [AW_KILL_TARGET_W-1:0] pin_kill_target[0:1];
  wire [1:0] pin_valid;
  wire [1:0] pin_take;
  reg [1:0] pin_new;
  wire [1:0] pin_rec_valid;
  wire [2*REC_W-1:0] pin_rec_data;
  wire [1:0] pin_map_push;
  wire pin_rec_busy;
  wire [1:0] pin_evt_push;
  wire [2*REC_W-1:0] pin_evt_data;

  // reset and apb
  reg ready_seen_q;
  wire reset_kill;
  wire apb_kill;
  wire apb_rearm;
  reg apb_new;

  // all-lines-down trigger
  reg seen_up_q;
  reg lines_down_q;
  wire lines_cause;
  wire lines_fire;

  // reject-rate kills
  wire rj_kill_valid;
  wire [AW_CLIENT_W-1:0] rj_kill_client;
  wire probe_first;
  wire probe_hold;
  wire [AW_CLIENT_W-1:0] probe_client;
  wire [AW_CLIENT_W-1:0] probe_pair_client;
  wire probe_first_busy;
  wire probe_first_done;
  wire probe_first_over;
  wire probe_ready;
  wire probe_over;
  wire rej_new;

  // kill state
  reg global_q;
  wire global_live;
  reg [AW_N_CLIENT-1:0] client_live;
  reg [AW_N_CHAN-1:0] chan_live;
  reg [AW_N_CLIENT-1:0] client_q;
  reg [AW_N_CHAN-1:0] chan_q;
  reg global_set;
  reg [AW_N_CLIENT-1:0] client_set;
  reg [AW_N_CHAN-1:0] chan_set;

  // map ops
  wire apb_inst_push;
  wire q_push;
  wire q_push_kind;
  wire [INST_W-1:0] q_push_inst;
  wire [Q_CNT_W-1:0] q_count;
  wire [1:0] head_src;
  reg head_free;
  wire map_init_done;
  wire res_valid;
  wire res_kind;
  wire res_old;
  wire [1:0] res_src;
  wire [INST_W-1:0] res_inst;
  wire [AW_CAUSE_W-1:0] res_cause;
  wire [AW_TIME_W-1:0] res_time;
  wire res_new_kill;
  wire [REC_W-1:0] res_rec;

  // instrument records
  wire [N_SRC-1:0] inst_rec_push;
  wire [N_SRC-1:0] inst_rec_in_ready;
  wire [N_SRC-1:0] inst_rec_valid;
  wire [N_SRC-1:0] inst_rec_take;
  wire [N_SRC*INST_REC_W-1:0] inst_rec_data;
  wire [N_SRC*INST_REC_CNT_W-1:0] inst_rec_count;
  wire [N_SRC-1:0] inst_rec_busy;
  wire [N_SRC-1:0] inst_op_push;

  // records
  reg [N_SLOT-1:0] slot_push;
  reg [N_SLOT*REC_W-1:0] slot_data;
  wire [N_SLOT-1:0] slot_free;
  wire [1:0] pin_slot_free;
  wire [4:0] mc_count;
  wire kill_evt_valid;
  wire [31:0] kill_evt_data;
  wire mc_evt_valid;
  wire [31:0] mc_evt_data;
  wire rearm_ok;
  wire rearm_inst_push;
  wire rr_pend;
  wire rearm_evt_valid;
  wire refused_evt_valid;
  wire [AW_EVT_DATA_W-1:0] rearm_evt_data;

  // pins
  aw_kill_pin #(
      .N_INST(N_INST),
      .REC_W (REC_W)
  ) u_pin (
      .clk           (clk),
      .rst_n         (rst_n),
      .ptp_time      (ptp_time),
      .kill_pin      (kill_pin),
      .cfg_pin_scope (cfg_pin_scope),
      .cfg_pin_target(cfg_pin_target),
      .pin_enable    (ready_seen_q),
      .rearm_push    (rearm_inst_push),
      .rearm_target  (ctl_rearm_target),
      .pin_new       (pin_new),
      .pin_slot_free (pin_slot_free),
      .pin_level     (pin_level),
      .pin_take      (pin_take),
      .pin_valid     (pin_valid),
      .pin_map_push  (pin_map_push),
      .pin_rec_busy  (pin_rec_busy),
      .pin_scope_all (pin_scope_all),
      .pin_target_all(pin_target_all),
      .pin_rec_valid (pin_rec_valid),
      .pin_rec_data  (pin_rec_data),
      .pin_evt_push  (pin_evt_push),
      .pin_evt_data  (pin_evt_data)
  );

  assign pin_kill_scope[0] = pin_scope_all[0+:AW_SCOPE_W];
  assign pin_kill_scope[1] = pin_scope_all[AW_SCOPE_W+:AW_SCOPE_W];
  assign pin_kill_target[0] = pin_target_all[0+:AW_KILL_TARGET_W];
  assign pin_kill_target[1] = pin_target_all[AW_KILL_TARGET_W+:AW_KILL_TARGET_W];

  // the reset kill
  assign reset_kill = sys_ready && !ready_seen_q;
  assign apb_kill = ctl_kill_valid && ready_seen_q;
  assign apb_rearm = ctl_rearm_valid && ready_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen_q <= 1'b0;
    end else if (sys_ready) begin
      ready_seen_q <= 1'b1;
    end
  end

  // all lines down: feed lines A and B both down after one of them was up
  assign lines_cause = cfg_kill_auto && !seq_line_up[AW_LINE_A] && !seq_line_up[AW_LINE_B];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_up_q    <= 1'b0;
      lines_down_q <= 1'b0;
    end else begin
      seen_up_q    <= seen_up_q || seq_line_up[AW_LINE_A] || seq_line_up[AW_LINE_B];
      lines_down_q <= lines_cause && seen_up_q;
    end
  end

  assign lines_fire = lines_down_q && ready_seen_q && slot_free[SLOT_LINES];

  // reject-rate buckets
  aw_kill_rej u_rej (
      .clk              (clk),
      .rst_n            (rst_n),
      .ptp_time         (ptp_time),
      .cfg_rej_rate     (cfg_rej_rate),
      .cfg_rej_wr       (cfg_rej_wr),
      .rp_dec_valid     (rp_dec_valid),
      .rp_dec_accept    (rp_dec_accept),
      .rp_dec_reason    (rp_dec_reason),
      .rp_dec_client    (rp_dec_client),
      .rp_dec_sess_en   (rp_dec_sess_en),
      .rp_dec_time      (rp_dec_time),
      .probe_first      (probe_first),
      .probe_hold       (probe_hold),
      .probe_client     (probe_client),
      .probe_pair_client(probe_pair_client),
      .probe_first_busy (probe_first_busy),
      .probe_first_done (probe_first_done),
      .probe_first_over (probe_first_over),
      .probe_ready      (probe_ready),
      .probe_over       (probe_over),
      .rj_kill_valid    (rj_kill_valid),
      .rj_kill_client   (rj_kill_client)
  );

  // a kill that a rearm clears in the same cycle counts as absent, so a
  // source latching it again owes a new mass-cancel
  assign global_live = global_q && !(rearm_ok && (ctl_rearm_scope == AW_SCOPE_GLOBAL));

  always @(*) begin
    client_live = client_q;
    chan_live   = chan_q;
    if (rearm_ok && (ctl_rearm_scope == AW_SCOPE_CLIENT)) begin
      client_live[ctl_rearm_target[AW_CLIENT_W-1:0]] = 1'b0;
    end
    if (rearm_ok && (ctl_rearm_scope == AW_SCOPE_CHANNEL)) begin
      chan_live[ctl_rearm_target[AW_CHAN_W-1:0]] = 1'b0;
    end
  end

  // scalar latches of this cycle, in priority order for their records: apb
  // or reset, pin 0, pin 1, lines down, reject rate
  always @(*) begin
    global_set = 1'b0;
    client_set = {AW_N_CLIENT{1'b0}};
    chan_set = {AW_N_CHAN{1'b0}};
    apb_new = 1'b0;
    pin_new = 2'b00;

    if (reset_kill) begin
      apb_new = !global_live;
      global_set = 1'b1;
    end else if (apb_kill) begin
      case (ctl_kill_scope)
        AW_SCOPE_GLOBAL: begin
          apb_new = !global_live;
          global_set = 1'b1;
        end
        AW_SCOPE_CLIENT: begin
          if (ctl_kill_target[AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0) begin
            apb_new = !client_live[ctl_kill_target[AW_CLIENT_W-1:0]];
            client_set[ctl_kill_target[AW_CLIENT_W-1:0]] = 1'b1;
          end
        end
        AW_SCOPE_CHANNEL: begin
          if (ctl_kill_target[AW_KILL_TARGET_W-1:AW_CHAN_W] == 0) begin
            apb_new = !chan_live[ctl_kill_target[AW_CHAN_W-1:0]];
            chan_set[ctl_kill_target[AW_CHAN_W-1:0]] = 1'b1;
          end
        end
        default: ;
      endcase
    end

    for (i = 0; i < 2; i = i + 1) begin
      if (pin_take[i] && pin_valid[i]) begin
        case (pin_kill_scope[i])
          AW_SCOPE_GLOBAL: begin
            pin_new[i] = !global_live && !global_set;
            global_set = 1'b1;
          end
          AW_SCOPE_CLIENT: begin
            pin_new[i] = !client_live[pin_kill_target[i][AW_CLIENT_W-1:0]] &&
                !client_set[pin_kill_target[i][AW_CLIENT_W-1:0]];
            client_set[pin_kill_target[i][AW_CLIENT_W-1:0]] = 1'b1;
          end
          AW_SCOPE_CHANNEL: begin
            pin_new[i] = !chan_live[pin_kill_target[i][AW_CHAN_W-1:0]] &&
                !chan_set[pin_kill_target[i][AW_CHAN_W-1:0]];
            chan_set[pin_kill_target[i][AW_CHAN_W-1:0]] = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // lines down and the reject rate latch after the others of the cycle
  wire lines_new;
  assign lines_new = lines_fire && !global_live && !global_set;
  assign rej_new   = rj_kill_valid && !client_live[rj_kill_client] && !client_set[rj_kill_client];

  // rearm pairs
  aw_kill_rearm #(
      .N_INST(N_INST)
  ) u_rearm (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_rearm        (apb_rearm),
      .ctl_rearm_scope  (ctl_rearm_scope),
      .ctl_rearm_target (ctl_rearm_target),
      .ctl_apb_write    (ctl_apb_write),
      .global_q         (global_q),
      .client_q         (client_q),
      .chan_q           (chan_q),
      .pin_level        (pin_level),
      .cfg_pin_scope    (cfg_pin_scope),
      .cfg_pin_target   (cfg_pin_target),
      .lines_cause      (lines_cause),
      .probe_first      (probe_first),
      .probe_hold       (probe_hold),
      .probe_client     (probe_client),
      .probe_pair_client(probe_pair_client),
      .probe_first_done (probe_first_done),
      .probe_first_over (probe_first_over),
      .probe_over       (probe_over),
      .res_rearm        (res_valid && (res_kind == OP_REARM)),
      .res_old          (res_old),
      .res_inst         (res_inst),
      .rearm_ok         (rearm_ok),
      .rearm_inst_push  (rearm_inst_push),
      .rr_pend          (rr_pend),
      .rearm_evt_valid  (rearm_evt_valid),
      .refused_evt_valid(refused_evt_valid),
      .rearm_evt_data   (rearm_evt_data)
  );

  // scalar kill state; a latch wins over a rearm of the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_q <= 1'b0;
      client_q <= {AW_N_CLIENT{1'b0}};
      chan_q   <= {AW_N_CHAN{1'b0}};
    end else begin
      if (global_set || lines_fire) begin
        global_q <= 1'b1;
      end else if (rearm_ok && (ctl_rearm_scope == AW_SCOPE_GLOBAL)) begin
        global_q <= 1'b0;
      end
      for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
        if (client_set[i] || (rj_kill_valid && (rj_kill_client == i[AW_CLIENT_W-1:0]))) begin
          client_q[i] <= 1'b1;
        end else if (rearm_ok && (ctl_rearm_scope == AW_SCOPE_CLIENT) &&
                     (ctl_rearm_target[AW_CLIENT_W-1:0] == i[AW_CLIENT_W-1:0])) begin
          client_q[i] <= 1'b0;
        end
      end
      for (i = 0; i < AW_N_CHAN; i = i + 1) begin
        if (chan_set[i]) begin
          chan_q[i] <= 1'b1;
        end else if (rearm_ok && (ctl_rearm_scope == AW_SCOPE_CHANNEL) &&
                     (ctl_rearm_target[AW_CHAN_W-1:0] == i[AW_CHAN_W-1:0])) begin
          chan_q[i] <= 1'b0;
        end
      end
    end
  end

  // instrument map ops: an apb kill or rearm, and each pin's kill, all in one
  // cycle
  assign apb_inst_push = apb_kill && (ctl_kill_scope == AW_SCOPE_INST) &&
      (ctl_kill_target[AW_KILL_TARGET_W-1:INST_W] == 0);
  assign q_push = apb_inst_push || rearm_inst_push;
  assign q_push_kind = apb_inst_push ? OP_KILL : OP_REARM;
  assign q_push_inst = apb_inst_push ? ctl_kill_target[INST_W-1:0] : ctl_rearm_target[INST_W-1:0];

  // the queue head starts its read-modify-write once its result has room
  always @(*) begin
    case (head_src)
      SRC_PIN0: head_free = inst_rec_in_ready[SRC_PIN0];
      SRC_PIN1: head_free = inst_rec_in_ready[SRC_PIN1];
      default:  head_free = inst_rec_in_ready[SRC_APB] && !rr_pend;
    endcase
  end

  aw_kill_map #(
      .N_INST (N_INST),
      .Q_DEPTH(Q_DEPTH),
      .Q_IDX_W(Q_IDX_W),
      .Q_CNT_W(Q_CNT_W)
  ) u_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_init_done  (map_init_done),
      .op_valid       (q_push),
      .op_kind        (q_push_kind),
      .op_inst        (q_push_inst),
      .pin_op_valid   (pin_map_push),
      .pin_op_inst    ({pin_kill_target[1][INST_W-1:0], pin_kill_target[0][INST_W-1:0]}),
      .op_time        (ptp_time),
      .map_count      (q_count),
      .head_src       (head_src),
      .head_free      (head_free),
      .rp_kc_rd_valid (rp_kc_rd_valid),
      .rp_kc_rd_inst  (rp_kc_rd_inst),
      .kc_rp_inst_kill(kc_rp_inst_kill),
      .ctl_kq_req     (ctl_kq_req),
      .ctl_kq_inst    (ctl_kq_inst),
      .kc_kq_valid    (kc_kq_valid),
      .kc_kq_hit      (kc_kq_hit),
      .res_valid      (res_valid),
      .res_kind       (res_kind),
      .res_old        (res_old),
      .res_src        (res_src),
      .res_inst       (res_inst),
      .res_cause      (res_cause),
      .res_time       (res_time)
  );

  assign res_new_kill = res_valid && (res_kind == OP_KILL) && !res_old;
  assign res_rec = {
    AW_SCOPE_INST, {(AW_KILL_TARGET_W - INST_W) {1'b0}}, res_inst, res_cause, res_time
  };

  // instrument records by source, kept as instrument and kill time
  function [REC_W-1:0] inst_record;
    input [INST_REC_W-1:0] entry;
    input [AW_CAUSE_W-1:0] cause;
    begin
      inst_record = {
        AW_SCOPE_INST,
        {(AW_KILL_TARGET_W - INST_W) {1'b0}},
        entry[AW_TIME_W+:INST_W],
        cause,
        entry[AW_TIME_W-1:0]
      };
    end
  endfunction

  assign inst_op_push = {pin_map_push, apb_inst_push};

  genvar src;
  generate
    for (src = 0; src < N_SRC; src = src + 1) begin : g_inst_rec
      localparam [1:0] SRC_ID = src;

      reg  [Q_CNT_W-1:0] op_count_q;
      wire               op_done;

      // kill ops of the source in the map queue
      assign op_done = res_valid && (res_kind == OP_KILL) && (res_src == SRC_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          op_count_q <= {Q_CNT_W{1'b0}};
        end else if (inst_op_push[src] && !op_done) begin
          op_count_q <= op_count_q + 1'b1;
        end else if (op_done && !inst_op_push[src]) begin
          op_count_q <= op_count_q - 1'b1;
        end
      end

      assign inst_rec_push[src] = res_new_kill && (res_src == SRC_ID);

      aw_fifo #(
          .DEPTH(INST_REC_DEPTH),
          .WIDTH(INST_REC_W)
      ) u_inst_rec (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (inst_rec_push[src]),
          .in_ready (inst_rec_in_ready[src]),
          .in_data  ({res_inst, res_time}),
          .out_valid(inst_rec_valid[src]),
          .out_ready(inst_rec_take[src]),
          .out_data (inst_rec_data[src*INST_REC_W+:INST_REC_W]),
          .count    (inst_rec_count[src*INST_REC_CNT_W+:INST_REC_CNT_W])
      );

      assign inst_rec_busy[src] = ({{(Q_CNT_W - INST_REC_CNT_W) {1'b0}},
          inst_rec_count[src*INST_REC_CNT_W+:INST_REC_CNT_W]} + op_count_q >=
          INST_REC_BUSY[Q_CNT_W-1:0]);
    end
  endgenerate

  assign inst_rec_take = {slot_free[SLOT_PIN1_INST], slot_free[SLOT_PIN0_INST], slot_free[SLOT_HOLD]};

  // records of new latches
  assign pin_slot_free = {slot_free[SLOT_PIN1], slot_free[SLOT_PIN0]};

  always @(*) begin
    slot_push = {N_SLOT{1'b0}};
    slot_data = {(N_SLOT * REC_W) {1'b0}};

    slot_push[SLOT_RESET] = reset_kill && apb_new;
    slot_data[SLOT_RESET*REC_W+:REC_W] = {
      AW_SCOPE_GLOBAL, {AW_KILL_TARGET_W{1'b0}}, AW_CAUSE_RESET, ptp_time
    };
    slot_push[SLOT_APB] = apb_kill && (ctl_kill_scope != AW_SCOPE_INST) && apb_new;
    slot_data[SLOT_APB*REC_W+:REC_W] = {
      ctl_kill_scope,
      (ctl_kill_scope == AW_SCOPE_GLOBAL) ? {AW_KILL_TARGET_W{1'b0}} : ctl_kill_target,
      AW_CAUSE_APB,
      ptp_time
    };

    slot_push[SLOT_HOLD] = inst_rec_valid[SRC_APB] && inst_rec_take[SRC_APB];
    slot_data[SLOT_HOLD*REC_W+:REC_W] = inst_record(
        inst_rec_data[SRC_APB*INST_REC_W+:INST_REC_W], AW_CAUSE_APB
    );
    slot_push[SLOT_PIN0_INST] = inst_rec_valid[SRC_PIN0] && inst_rec_take[SRC_PIN0];
    slot_data[SLOT_PIN0_INST*REC_W+:REC_W] = inst_record(
        inst_rec_data[SRC_PIN0*INST_REC_W+:INST_REC_W], AW_CAUSE_PIN0
    );
    slot_push[SLOT_PIN1_INST] = inst_rec_valid[SRC_PIN1] && inst_rec_take[SRC_PIN1];
    slot_data[SLOT_PIN1_INST*REC_W+:REC_W] = inst_record(
        inst_rec_data[SRC_PIN1*INST_REC_W+:INST_REC_W], AW_CAUSE_PIN1
    );

    slot_push[SLOT_PIN0] = pin_rec_valid[0] && pin_slot_free[0];
    slot_data[SLOT_PIN0*REC_W+:REC_W] = pin_rec_data[0+:REC_W];
    slot_push[SLOT_PIN1] = pin_rec_valid[1] && pin_slot_free[1];
    slot_data[SLOT_PIN1*REC_W+:REC_W] = pin_rec_data[REC_W+:REC_W];

    slot_push[SLOT_LINES] = lines_new;
    slot_data[SLOT_LINES*REC_W+:REC_W] = {
      AW_SCOPE_GLOBAL, {AW_KILL_TARGET_W{1'b0}}, AW_CAUSE_LINES_DOWN, ptp_time
    };
  end

  aw_kill_rec #(
      .N_SLOT  (N_SLOT),
      .N_FIRST (N_FIRST),
      .N_EVT   (3),
      .REC_W   (REC_W),
      .SLOT_EVT(SLOT_EVT)
  ) u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .slot_push(slot_push),
      .slot_data(slot_data),
      .slot_free(slot_free),
      .evt_push({pin_evt_push, res_new_kill}),
      .evt_push_data({pin_evt_data, res_rec}),
      .rej_push(rej_new),
      .rej_data({
        AW_SCOPE_CLIENT,
        {(AW_KILL_TARGET_W - AW_CLIENT_W) {1'b0}},
        rj_kill_client,
        AW_CAUSE_REJECT_RATE,
        ptp_time
      }),
      .mc_count(mc_count),
      .kc_mc_valid(kc_mc_valid),
      .rp_mc_ready(rp_mc_ready),
      .kc_mc_scope(kc_mc_scope),
      .kc_mc_target(kc_mc_target),
      .kc_mc_cause(kc_mc_cause),
      .kc_mc_time(kc_mc_time),
      .kill_evt_valid(kill_evt_valid),
      .kill_evt_data(kill_evt_data),
      .mc_evt_valid(mc_evt_valid),
      .mc_evt_data(mc_evt_data)
  );

  // an apb kill or rearm waits in pready while the mass-cancel fifo is nearly
  // full, the map queue holds its apb share, a record queue is busy, or a
  // client's reject-rate cause is being judged. A pin map write waits only
  // for the map queue and the pins' record queues, because it can make a pin
  // latch again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kc_kill_room <= 1'b0;
      kc_pin_room  <= 1'b0;
    end else begin
      kc_kill_room <= (mc_count <= MC_ROOM[4:0]) && (q_count <= Q_APB[Q_CNT_W-1:0]) &&
          !pin_rec_busy && !(|inst_rec_busy) && !probe_first && !probe_first_busy &&
          !(probe_hold && !probe_ready);
      kc_pin_room <= (q_count <= Q_APB[Q_CNT_W-1:0]) && !pin_rec_busy &&
          !inst_rec_busy[SRC_PIN0] && !inst_rec_busy[SRC_PIN1];
    end
  end

  // outputs
  assign kc_init_done = map_init_done;
  assign kc_kill_global = global_q;
  assign kc_kill_client = client_q;
  assign kc_kill_chan = chan_q;
  assign kc_evt_valid = {mc_evt_valid, refused_evt_valid, rearm_evt_valid, kill_evt_valid};
  assign kc_evt_code = {AW_EVT_MASS_CANCEL, AW_EVT_REARM_REFUSED, AW_EVT_REARM, AW_EVT_KILL};
  assign kc_evt_data = {mc_evt_data, rearm_evt_data, rearm_evt_data, kill_evt_data};


endmodule
