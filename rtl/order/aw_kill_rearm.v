module aw_kill_rearm #(
    parameter integer N_INST = 16384
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      apb_rearm,
    input  wire [               1:0] ctl_rearm_scope,
    input  wire [              15:0] ctl_rearm_target,
    input  wire                      ctl_apb_write,
    input  wire                      global_q,
    input  wire [              63:0] client_q,
    input  wire [              31:0] chan_q,
    input  wire [               1:0] pin_level,
    input  wire [               3:0] cfg_pin_scope,
    input  wire [              31:0] cfg_pin_target,
    input  wire                      lines_cause,
    output wire                      probe_first,
    output wire                      probe_hold,
    output wire [               5:0] probe_client,
    output wire [               5:0] probe_pair_client,
    input  wire                      probe_first_done,
    input  wire                      probe_first_over,
    input  wire                      probe_over,
    input  wire                      res_rearm,
    input  wire                      res_old,
    input  wire [$clog2(N_INST)-1:0] res_inst,
    output wire                      rearm_ok,
    output wire                      rearm_inst_push,
    output reg                       rr_pend,
    output reg                       rearm_evt_valid,
    output reg                       refused_evt_valid,
    output reg  [              31:0] rearm_evt_data
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);

  // pairing
  reg                         rearm_first_q;
  reg  [      AW_SCOPE_W-1:0] rearm_scope_q;
  reg  [AW_KILL_TARGET_W-1:0] rearm_target_q;
  reg                         rearm_cause_q;
  wire                        pin_cause;
  wire                        cause_first;
  wire                        cause_now;
  wire                        rearm_pair;
  wire                        rearm_absent;
  wire                        client_ok;
  wire                        chan_ok;
  wire                        inst_ok;
  reg                         rearm_latched;
  wire                        rearm_scalar;
  wire                        scalar_refused;

  // instrument rearm result
  reg                         rr_ok_q;
  reg  [          INST_W-1:0] rr_inst_q;
  wire                        rr_emit;

  // causes: a synchronized pin mapped to the scope and target, all lines
  // down for the global scope, and the reject rate of a client
  assign pin_cause =
      (pin_level[0] && (cfg_pin_scope[0+:AW_SCOPE_W] == ctl_rearm_scope) &&
       ((ctl_rearm_scope == AW_SCOPE_GLOBAL) ||
        (cfg_pin_target[0+:AW_KILL_TARGET_W] == ctl_rearm_target))) ||
      (pin_level[1] && (cfg_pin_scope[AW_SCOPE_W+:AW_SCOPE_W] == ctl_rearm_scope) &&
       ((ctl_rearm_scope == AW_SCOPE_GLOBAL) ||
        (cfg_pin_target[AW_KILL_TARGET_W+:AW_KILL_TARGET_W] == ctl_rearm_target)));
  assign cause_first = pin_cause || ((ctl_rearm_scope == AW_SCOPE_GLOBAL) && lines_cause);
  assign cause_now = cause_first || ((ctl_rearm_scope == AW_SCOPE_CLIENT) && client_ok &&
      probe_over);

  assign rearm_pair = apb_rearm && rearm_first_q && (ctl_rearm_scope == rearm_scope_q) &&
      (ctl_rearm_target == rearm_target_q);
  assign rearm_absent = !cause_now && !rearm_cause_q;
  assign client_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0);
  assign chan_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:AW_CHAN_W] == 0);
  assign inst_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:INST_W] == 0);

  always @(*) begin
    case (ctl_rearm_scope)
      AW_SCOPE_GLOBAL: rearm_latched = global_q;
      AW_SCOPE_CLIENT: rearm_latched = client_ok && client_q[ctl_rearm_target[AW_CLIENT_W-1:0]];
      AW_SCOPE_CHANNEL: rearm_latched = chan_ok && chan_q[ctl_rearm_target[AW_CHAN_W-1:0]];
      default: rearm_latched = 1'b0;
    endcase
  end

  // an instrument rearm is judged by its map read, so its result comes later.
  assign rearm_scalar = rearm_pair && (ctl_rearm_scope != AW_SCOPE_INST);
  assign rearm_inst_push = rearm_pair && (ctl_rearm_scope == AW_SCOPE_INST) && rearm_absent &&
      inst_ok;
  assign rearm_ok = rearm_scalar && rearm_absent && rearm_latched;
  assign scalar_refused = rearm_pair && !rearm_ok && !rearm_inst_push;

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
        rearm_cause_q  <= cause_first;
      end
    end else begin
      if (ctl_apb_write) begin
        rearm_first_q <= 1'b0;
      end
      if (probe_first_done && probe_first_over) begin
        rearm_cause_q <= 1'b1;
      end
    end
  end

  // the reject-rate cause of a client is judged by the bucket engine: at the
  // first write behind the rejects already counted, and for the second write
  // by a probe kept fresh while the pair is open
  assign probe_first = apb_rearm && !rearm_pair && (ctl_rearm_scope == AW_SCOPE_CLIENT) &&
      client_ok;
  assign probe_hold = rearm_first_q && (rearm_scope_q == AW_SCOPE_CLIENT) &&
      (rearm_target_q[AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0);
  assign probe_client = probe_first ? ctl_rearm_target[AW_CLIENT_W-1:0] :
      rearm_target_q[AW_CLIENT_W-1:0];

  // a fresh probe issues only while a pair is open, so its client comes
  // straight from a register and keeps the apb decode off the issue muxes
  assign probe_pair_client = rearm_target_q[AW_CLIENT_W-1:0];

  // instrument rearm results wait for a cycle free of scalar results
  assign rr_emit = rr_pend && !rearm_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_pend <= 1'b0;
      rr_ok_q <= 1'b0;
    end else if (res_rearm) begin
      rr_pend <= 1'b1;
      rr_ok_q <= res_old;
    end else if (rr_emit) begin
      rr_pend <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (res_rearm) begin
      rr_inst_q <= res_inst;
    end
  end

  // rearm events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_evt_valid   <= 1'b0;
      refused_evt_valid <= 1'b0;
      rearm_evt_data    <= {AW_EVT_DATA_W{1'b0}};
    end else begin
      rearm_evt_valid   <= rearm_ok || (rr_emit && rr_ok_q);
      refused_evt_valid <= scalar_refused || (rr_emit && !rr_ok_q);
      if (rearm_pair && !rearm_inst_push) begin
        rearm_evt_data <= {14'd0, ctl_rearm_scope, ctl_rearm_target};
      end else if (rr_emit) begin
        rearm_evt_data <= {14'd0, AW_SCOPE_INST, {(AW_KILL_TARGET_W - INST_W) {1'b0}}, rr_inst_q};
      end
    end
  end

endmodule
