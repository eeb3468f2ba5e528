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
    output wire kc_kill_evt,
    output wire kc_rearm_ok,
    output wire kc_rearm_refused,
    output reg kc_kill_room
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);

  // map op queue
  localparam integer Q_DEPTH = 4;
  localparam integer Q_IDX_W = 2;
  localparam integer Q_CNT_W = 3;
  localparam integer Q_SAFE = 1;
  localparam OP_KILL = 1'b0;
  localparam OP_REARM = 1'b1;

  // sources of map ops
  localparam [1:0] SRC_APB = 2'd0;
  localparam [1:0] SRC_PIN0 = 2'd1;
  localparam [1:0] SRC_PIN1 = 2'd2;

  // mass-cancel request fifo, sized so that its ring is a power of two
  localparam integer MC_DEPTH = 17;
  localparam integer MC_CNT_W = 5;
  localparam integer MC_W = AW_SCOPE_W + AW_KILL_TARGET_W + AW_CAUSE_W + AW_TIME_W;
  localparam integer MC_SAFE = MC_DEPTH - 2;
  localparam integer MC_ROOM = MC_DEPTH - 4;
  localparam integer MC_PIN_ROOM = MC_SAFE - 1;

  integer i;

  // pins
  wire [1:0] pin_level;
  reg [1:0] pin_done_q;
  reg [1:0] pin_pend_q;
  reg [AW_SCOPE_W-1:0] pin_scope_q[0:1];
  reg [AW_KILL_TARGET_W-1:0] pin_target_q[0:1];
  wire [AW_SCOPE_W-1:0] pin_scope[0:1];
  wire [AW_KILL_TARGET_W-1:0] pin_target[0:1];
  wire [1:0] pin_map_change;
  wire [1:0] pin_arm;
  wire [1:0] pin_ready;
  reg pin_q_room_q;
  wire pin_slot;
  wire [1:0] pin_take;

  // reset kill
  reg ready_seen_q;
  wire reset_kill;
  wire apb_kill;
  wire apb_rearm;

  // kill state
  reg global_q;
  reg [AW_N_CLIENT-1:0] client_q;
  reg [AW_N_CHAN-1:0] chan_q;

  // intake op
  reg kill_valid;
  reg [AW_SCOPE_W-1:0] kill_scope;
  reg [AW_KILL_TARGET_W-1:0] kill_target;
  reg [AW_CAUSE_W-1:0] kill_cause;
  reg [1:0] kill_src;
  wire target_client_ok;
  wire target_chan_ok;
  wire target_inst_ok;
  reg scalar_new;
  wire kill_inst_push;
  wire [AW_KILL_TARGET_W-1:0] kill_mc_target;
  wire [MC_W-1:0] kill_mc_data;

  // rearm pairing
  reg rearm_first_q;
  reg [AW_SCOPE_W-1:0] rearm_scope_q;
  reg [AW_KILL_TARGET_W-1:0] rearm_target_q;
  reg rearm_cause_q;
  wire rearm_cause_now;
  wire rearm_pair;
  wire rearm_absent;
  wire rearm_client_ok;
  wire rearm_chan_ok;
  wire rearm_inst_ok;
  reg rearm_latched;
  wire rearm_scalar;
  wire rearm_inst_push;
  wire scalar_ok;
  wire scalar_refused;

  // map op queue
  wire q_push;
  wire q_push_kind;
  wire [1:0] q_push_src;
  wire [INST_W-1:0] q_push_inst;
  wire [Q_CNT_W-1:0] q_count_q;
  wire [1:0] head_src;
  reg head_free;
  wire map_init_done;

  // map results
  wire rmw_write;
  wire res_kind;
  wire res_old;
  wire [1:0] res_src;
  wire [INST_W-1:0] res_inst;
  wire [AW_CAUSE_W-1:0] res_cause;
  wire [AW_TIME_W-1:0] res_time;
  wire res_new_kill;
  wire [MC_W-1:0] res_mc_data;

  // apb instrument results
  reg hold_valid_q;
  reg [MC_W-1:0] hold_data_q;
  reg rr_valid_q;
  reg rr_ok_q;
  wire hold_emit;
  wire rr_emit;

  // mass-cancels owed to each pin: one for its scalar kills, one for its
  // instrument kills
  reg [1:0] owe_scalar_q;
  reg [1:0] owe_inst_q;
  reg [MC_W-1:0] owe_scalar_data_q[0:1];
  reg [MC_W-1:0] owe_inst_data_q[0:1];
  reg [3:0] owe_emit;

  // mass-cancel fifo
  reg apb_mc;
  reg apb_mc_q;
  reg [MC_W-1:0] apb_mc_data_q;
  wire [AW_KILL_TARGET_W-1:0] apb_mc_target;
  wire [MC_W-1:0] apb_mc_data;
  reg mc_in_valid;
  reg [MC_W-1:0] mc_in_data;
  wire mc_in_ready;
  wire [MC_W-1:0] mc_out_data;
  wire [MC_CNT_W-1:0] mc_count;
  reg mc_pin_room_q;

  // event pulses
  reg kill_evt_q;
  reg rearm_ok_q;
  reg rearm_refused_q;

  // pin synchronizer
  aw_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_pin_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (kill_pin),
      .q    (pin_level)
  );

  // pin maps
  assign pin_scope[0] = cfg_pin_scope[0+:AW_SCOPE_W];
  assign pin_scope[1] = cfg_pin_scope[AW_SCOPE_W+:AW_SCOPE_W];
  assign pin_target[0] = cfg_pin_target[0+:AW_KILL_TARGET_W];
  assign pin_target[1] = cfg_pin_target[AW_KILL_TARGET_W+:AW_KILL_TARGET_W];
  assign pin_map_change[0] = (pin_scope[0] != pin_scope_q[0]) || (pin_target[0] != pin_target_q[0]);
  assign pin_map_change[1] = (pin_scope[1] != pin_scope_q[1]) || (pin_target[1] != pin_target_q[1]);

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

  // a pin takes a free intake cycle and latches its kill there, whatever the
  // mass-cancel fifo holds, because its mass-cancel is owed in a register of
  // its own until the fifo has room. An instrument kill needs room in the map
  // queue, which keeps draining while its mass-cancel is owed.
  assign pin_ready[0] = (pin_scope_q[0] == AW_SCOPE_INST) ? pin_q_room_q : !owe_scalar_q[0];
  assign pin_ready[1] = (pin_scope_q[1] == AW_SCOPE_INST) ? pin_q_room_q : !owe_scalar_q[1];
  assign pin_slot = ready_seen_q && !reset_kill && !apb_kill && !apb_rearm;
  assign pin_take[0] = pin_pend_q[0] && pin_ready[0] && pin_slot;
  assign pin_take[1] = pin_pend_q[1] && pin_ready[1] && pin_slot && !pin_take[0];
  assign pin_arm = pin_level & (~pin_done_q | pin_map_change) & ~pin_pend_q;

  // an asserted pin arms a request with the map of that cycle, once per
  // assertion and again whenever its map changes. The request stays pending
  // until an intake cycle takes it, so a short pulse is never lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_done_q <= 2'b00;
      pin_pend_q <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        pin_scope_q[i]  <= AW_SCOPE_GLOBAL;
        pin_target_q[i] <= {AW_KILL_TARGET_W{1'b0}};
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (pin_arm[i]) begin
          pin_done_q[i]   <= 1'b1;
          pin_pend_q[i]   <= 1'b1;
          pin_scope_q[i]  <= pin_scope[i];
          pin_target_q[i] <= pin_target[i];
        end else begin
          if (!pin_level[i]) begin
            pin_done_q[i] <= 1'b0;
          end
          if (pin_take[i]) begin
            pin_pend_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // intake select
  always @(*) begin
    kill_valid  = 1'b1;
    kill_scope  = AW_SCOPE_GLOBAL;
    kill_target = {AW_KILL_TARGET_W{1'b0}};
    kill_cause  = AW_CAUSE_RESET;
    kill_src    = SRC_APB;
    if (reset_kill) begin
      kill_cause = AW_CAUSE_RESET;
    end else if (apb_kill) begin
      kill_scope  = ctl_kill_scope;
      kill_target = ctl_kill_target;
      kill_cause  = AW_CAUSE_APB;
    end else if (pin_take[0]) begin
      kill_scope  = pin_scope_q[0];
      kill_target = pin_target_q[0];
      kill_cause  = AW_CAUSE_PIN0;
      kill_src    = SRC_PIN0;
    end else if (pin_take[1]) begin
      kill_scope  = pin_scope_q[1];
      kill_target = pin_target_q[1];
      kill_cause  = AW_CAUSE_PIN1;
      kill_src    = SRC_PIN1;
    end else begin
      kill_valid = 1'b0;
    end
  end

  assign target_client_ok = (kill_target[AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0);
  assign target_chan_ok   = (kill_target[AW_KILL_TARGET_W-1:AW_CHAN_W] == 0);
  assign target_inst_ok   = (kill_target[AW_KILL_TARGET_W-1:INST_W] == 0);

  always @(*) begin
    scalar_new = 1'b0;
    if (kill_valid) begin
      case (kill_scope)
        AW_SCOPE_GLOBAL: scalar_new = !global_q;
        AW_SCOPE_CLIENT: scalar_new = target_client_ok && !client_q[kill_target[AW_CLIENT_W-1:0]];
        AW_SCOPE_CHANNEL: scalar_new = target_chan_ok && !chan_q[kill_target[AW_CHAN_W-1:0]];
        default: scalar_new = 1'b0;
      endcase
    end
  end

  assign kill_inst_push = kill_valid && (kill_scope == AW_SCOPE_INST) && target_inst_ok;
  assign kill_mc_target = (kill_scope == AW_SCOPE_GLOBAL) ? {AW_KILL_TARGET_W{1'b0}} : kill_target;
  assign kill_mc_data = {kill_scope, kill_mc_target, kill_cause, ptp_time};

  // rearm pairing and cause check
  assign rearm_cause_now =
      (pin_level[0] && (pin_scope[0] == ctl_rearm_scope) &&
       ((ctl_rearm_scope == AW_SCOPE_GLOBAL) || (pin_target[0] == ctl_rearm_target))) ||
      (pin_level[1] && (pin_scope[1] == ctl_rearm_scope) &&
       ((ctl_rearm_scope == AW_SCOPE_GLOBAL) || (pin_target[1] == ctl_rearm_target)));
  assign rearm_pair = apb_rearm && rearm_first_q && (ctl_rearm_scope == rearm_scope_q) &&
      (ctl_rearm_target == rearm_target_q);
  assign rearm_absent = !rearm_cause_now && !rearm_cause_q;
  assign rearm_client_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0);
  assign rearm_chan_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:AW_CHAN_W] == 0);
  assign rearm_inst_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:INST_W] == 0);

  always @(*) begin
    case (ctl_rearm_scope)
      AW_SCOPE_GLOBAL: rearm_latched = global_q;
      AW_SCOPE_CLIENT:
      rearm_latched = rearm_client_ok && client_q[ctl_rearm_target[AW_CLIENT_W-1:0]];
      AW_SCOPE_CHANNEL: rearm_latched = rearm_chan_ok && chan_q[ctl_rearm_target[AW_CHAN_W-1:0]];
      default: rearm_latched = 1'b0;
    endcase
  end

  // an instrument rearm is judged by its map read, so its result comes later.
  assign rearm_scalar = rearm_pair && (ctl_rearm_scope != AW_SCOPE_INST);
  assign rearm_inst_push = rearm_pair && (ctl_rearm_scope == AW_SCOPE_INST) && rearm_absent &&
      rearm_inst_ok;
  assign scalar_ok = rearm_scalar && rearm_absent && rearm_latched;
  assign scalar_refused = rearm_pair && !scalar_ok && !rearm_inst_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_first_q  <= 1'b0;
      rearm_scope_q  <= AW_SCOPE_GLOBAL;
      rearm_target_q <= {AW_KILL_TARGET_W{1'b0}};
      rearm_cause_q  <= 1'b0;
    end else if (apb_rearm) begin
      rearm_first_q <= !rearm_pair;
      if (!rearm_pair) begin
        rearm_scope_q  <= ctl_rearm_scope;
        rearm_target_q <= ctl_rearm_target;
        rearm_cause_q  <= rearm_cause_now;
      end
    end else if (ctl_apb_write) begin
      rearm_first_q <= 1'b0;
    end
  end

  // scalar kill state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_q <= 1'b0;
      client_q <= {AW_N_CLIENT{1'b0}};
      chan_q   <= {AW_N_CHAN{1'b0}};
    end else begin
      if (kill_valid) begin
        case (kill_scope)
          AW_SCOPE_GLOBAL: global_q <= 1'b1;
          AW_SCOPE_CLIENT: begin
            if (target_client_ok) begin
              client_q[kill_target[AW_CLIENT_W-1:0]] <= 1'b1;
            end
          end
          AW_SCOPE_CHANNEL: begin
            if (target_chan_ok) begin
              chan_q[kill_target[AW_CHAN_W-1:0]] <= 1'b1;
            end
          end
          default: ;
        endcase
      end else if (scalar_ok) begin
        case (ctl_rearm_scope)
          AW_SCOPE_GLOBAL: global_q <= 1'b0;
          AW_SCOPE_CLIENT: client_q[ctl_rearm_target[AW_CLIENT_W-1:0]] <= 1'b0;
          AW_SCOPE_CHANNEL: chan_q[ctl_rearm_target[AW_CHAN_W-1:0]] <= 1'b0;
          default: ;
        endcase
      end
    end
  end

  // instrument map
  assign q_push = kill_inst_push || rearm_inst_push;
  assign q_push_kind = rearm_inst_push ? OP_REARM : OP_KILL;
  assign q_push_src = rearm_inst_push ? SRC_APB : kill_src;
  assign q_push_inst = rearm_inst_push ? ctl_rearm_target[INST_W-1:0] : kill_target[INST_W-1:0];

  // room in the map queue for a pin, taken a cycle early: the queue grows by
  // at most one op a cycle, so the count this cycle is at most Q_SAFE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_q_room_q <= 1'b0;
    end else begin
      pin_q_room_q <= (q_count_q < Q_SAFE[Q_CNT_W-1:0]) ||
          ((q_count_q == Q_SAFE[Q_CNT_W-1:0]) && !q_push);
    end
  end

  // the queue head starts its read-modify-write once its result has a free
  // register
  always @(*) begin
    case (head_src)
      SRC_PIN0: head_free = !owe_inst_q[0];
      SRC_PIN1: head_free = !owe_inst_q[1];
      default:  head_free = !hold_valid_q && !rr_valid_q;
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
      .op_src         (q_push_src),
      .op_inst        (q_push_inst),
      .op_cause       (kill_cause),
      .op_time        (ptp_time),
      .map_count      (q_count_q),
      .head_src       (head_src),
      .head_free      (head_free),
      .rp_kc_rd_valid (rp_kc_rd_valid),
      .rp_kc_rd_inst  (rp_kc_rd_inst),
      .kc_rp_inst_kill(kc_rp_inst_kill),
      .ctl_kq_req     (ctl_kq_req),
      .ctl_kq_inst    (ctl_kq_inst),
      .kc_kq_valid    (kc_kq_valid),
      .kc_kq_hit      (kc_kq_hit),
      .res_valid      (rmw_write),
      .res_kind       (res_kind),
      .res_old        (res_old),
      .res_src        (res_src),
      .res_inst       (res_inst),
      .res_cause      (res_cause),
      .res_time       (res_time)
  );

  assign res_new_kill = rmw_write && (res_kind == OP_KILL) && !res_old;
  assign res_mc_data = {
    AW_SCOPE_INST, {(AW_KILL_TARGET_W - INST_W) {1'b0}}, res_inst, res_cause, res_time
  };

  // apb instrument results wait for a cycle free of intake results
  assign hold_emit = hold_valid_q && !apb_mc_q && mc_in_ready;
  assign rr_emit = rr_valid_q && !rearm_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      rr_valid_q   <= 1'b0;
      rr_ok_q      <= 1'b0;
    end else begin
      if (res_new_kill && (res_src == SRC_APB)) begin
        hold_valid_q <= 1'b1;
      end else if (hold_emit) begin
        hold_valid_q <= 1'b0;
      end
      if (rmw_write && (res_kind == OP_REARM)) begin
        rr_valid_q <= 1'b1;
        rr_ok_q    <= res_old;
      end else if (rr_emit) begin
        rr_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (res_new_kill && (res_src == SRC_APB)) begin
      hold_data_q <= res_mc_data;
    end
  end

  // owed pin mass-cancels enter the fifo in free cycles while it has room
  // beyond the share kept for apb kills
  always @(*) begin
    owe_emit = 4'b0000;
    if (!apb_mc_q && !hold_valid_q && mc_pin_room_q) begin
      if (owe_scalar_q[0]) begin
        owe_emit[0] = 1'b1;
      end else if (owe_inst_q[0]) begin
        owe_emit[1] = 1'b1;
      end else if (owe_scalar_q[1]) begin
        owe_emit[2] = 1'b1;
      end else if (owe_inst_q[1]) begin
        owe_emit[3] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_scalar_q <= 2'b00;
      owe_inst_q   <= 2'b00;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (pin_take[i] && scalar_new) begin
          owe_scalar_q[i] <= 1'b1;
        end else if (owe_emit[2*i]) begin
          owe_scalar_q[i] <= 1'b0;
        end
        if (res_new_kill && (res_src == ((i == 0) ? SRC_PIN0 : SRC_PIN1))) begin
          owe_inst_q[i] <= 1'b1;
        end else if (owe_emit[2*i+1]) begin
          owe_inst_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) begin
      if (pin_take[i]) begin
        owe_scalar_data_q[i] <= kill_mc_data;
      end
      if (res_new_kill && (res_src == ((i == 0) ? SRC_PIN0 : SRC_PIN1))) begin
        owe_inst_data_q[i] <= res_mc_data;
      end
    end
  end

  // mass-cancel requests: a new reset or apb scalar kill goes in first, one
  // cycle after its intake. It is decoded from the command itself, so the pin
  // intake stays off the fifo write path.
  always @(*) begin
    apb_mc = 1'b0;
    if (reset_kill) begin
      apb_mc = !global_q;
    end else if (apb_kill) begin
      case (ctl_kill_scope)
        AW_SCOPE_GLOBAL: apb_mc = !global_q;
        AW_SCOPE_CLIENT:
        apb_mc = (ctl_kill_target[AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0) &&
            !client_q[ctl_kill_target[AW_CLIENT_W-1:0]];
        AW_SCOPE_CHANNEL:
        apb_mc = (ctl_kill_target[AW_KILL_TARGET_W-1:AW_CHAN_W] == 0) &&
            !chan_q[ctl_kill_target[AW_CHAN_W-1:0]];
        default: apb_mc = 1'b0;
      endcase
    end
  end

  assign apb_mc_target = (reset_kill || (ctl_kill_scope == AW_SCOPE_GLOBAL)) ?
      {AW_KILL_TARGET_W{1'b0}} : ctl_kill_target;
  assign apb_mc_data = reset_kill ?
      {AW_SCOPE_GLOBAL, apb_mc_target, AW_CAUSE_RESET, ptp_time} :
      {ctl_kill_scope, apb_mc_target, AW_CAUSE_APB, ptp_time};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_mc_q <= 1'b0;
    end else begin
      apb_mc_q <= apb_mc;
    end
  end

  always @(posedge clk) begin
    if (apb_mc) begin
      apb_mc_data_q <= apb_mc_data;
    end
  end

  always @(*) begin
    mc_in_valid = apb_mc_q || hold_emit || (owe_emit != 4'b0000);
    mc_in_data  = apb_mc_data_q;
    if (hold_emit) begin
      mc_in_data = hold_data_q;
    end else if (owe_emit[0]) begin
      mc_in_data = owe_scalar_data_q[0];
    end else if (owe_emit[1]) begin
      mc_in_data = owe_inst_data_q[0];
    end else if (owe_emit[2]) begin
      mc_in_data = owe_scalar_data_q[1];
    end else if (owe_emit[3]) begin
      mc_in_data = owe_inst_data_q[1];
    end
  end

  aw_fifo #(
      .DEPTH(MC_DEPTH),
      .WIDTH(MC_W)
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

  // event pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_evt_q      <= 1'b0;
      rearm_ok_q      <= 1'b0;
      rearm_refused_q <= 1'b0;
    end else begin
      kill_evt_q      <= mc_in_valid && mc_in_ready;
      rearm_ok_q      <= scalar_ok || (rr_emit && rr_ok_q);
      rearm_refused_q <= scalar_refused || (rr_emit && !rr_ok_q);
    end
  end

  // the fifo grows by at most one entry a cycle, so a room flag taken one
  // count early keeps the fifo's count compare off the owed push path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_pin_room_q <= 1'b0;
    end else begin
      mc_pin_room_q <= (mc_count < MC_PIN_ROOM[MC_CNT_W-1:0]);
    end
  end

  // an apb kill waits in pready while the mass-cancel fifo is nearly full.
  // the margin covers the kill the apb command itself adds and one owed
  // request from each pin pushed before the command arrives.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kc_kill_room <= 1'b0;
    end else begin
      kc_kill_room <= (mc_count <= MC_ROOM[MC_CNT_W-1:0]);
    end
  end

  // outputs
  assign kc_init_done = map_init_done;
  assign kc_kill_global = global_q;
  assign kc_kill_client = client_q;
  assign kc_kill_chan = chan_q;
  assign kc_mc_scope = mc_out_data[MC_W-1-:AW_SCOPE_W];
  assign kc_mc_target = mc_out_data[AW_CAUSE_W+AW_TIME_W+:AW_KILL_TARGET_W];
  assign kc_mc_cause = mc_out_data[AW_TIME_W+:AW_CAUSE_W];
  assign kc_mc_time = mc_out_data[AW_TIME_W-1:0];
  assign kc_kill_evt = kill_evt_q;
  assign kc_rearm_ok = rearm_ok_q;
  assign kc_rearm_refused = rearm_refused_q;

endmodule
