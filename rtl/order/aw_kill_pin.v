module aw_kill_pin #(
    parameter integer N_INST = 16384,
    parameter integer REC_W  = 90
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [       63:0] ptp_time,
    input  wire [        1:0] kill_pin,
    input  wire [        3:0] cfg_pin_scope,
    input  wire [       31:0] cfg_pin_target,
    input  wire               pin_enable,
    input  wire               rearm_push,
    input  wire [       15:0] rearm_target,
    input  wire [        1:0] pin_new,
    input  wire [        1:0] pin_slot_free,
    output wire [        1:0] pin_level,
    output wire [        1:0] pin_take,
    output reg  [        1:0] pin_valid,
    output wire [        1:0] pin_map_push,
    output wire               pin_rec_busy,
    output wire [        3:0] pin_scope_all,
    output wire [       31:0] pin_target_all,
    output wire [        1:0] pin_rec_valid,
    output wire [2*REC_W-1:0] pin_rec_data,
    output wire [        1:0] pin_evt_push,
    output wire [2*REC_W-1:0] pin_evt_data
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);

  // kill, rearm and pin map writes wait while a pin's record queue holds
  // REC_BUSY records. Two such writes can pass before the count shows the
  // first one's latch, and the pin may latch the kill it was already mapped
  // to, so the queue takes every kill the pin can latch without a wait.
  localparam integer REC_DEPTH = 4;
  localparam integer REC_CNT_W = 3;
  localparam integer REC_BUSY = 2;

  integer                        i;

  reg     [                 1:0] pin_done_q;
  reg     [                 1:0] pin_latch_q;
  reg     [                 1:0] inst_sent_q;
  wire    [                 1:0] rearm_hit;
  wire    [                 1:0] pin_rec_push;
  reg     [                 1:0] rec_stage_q;
  reg     [           REC_W-1:0] rec_stage_data_q [0:1];
  wire    [                 1:0] pin_rec_in_ready;
  reg     [      AW_SCOPE_W-1:0] pin_scope_q      [0:1];
  reg     [AW_KILL_TARGET_W-1:0] pin_target_q     [0:1];
  wire    [      AW_SCOPE_W-1:0] map_scope        [0:1];
  wire    [AW_KILL_TARGET_W-1:0] map_target       [0:1];
  wire    [                 1:0] map_change;
  wire    [                 1:0] pin_arm;
  wire    [       REC_CNT_W-1:0] rec_count        [0:1];
  wire    [                 1:0] rec_busy;
  wire    [      AW_CAUSE_W-1:0] pin_cause        [0:1];
  reg     [                 1:0] pin_inst;

  // synchronizer
  aw_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (kill_pin),
      .q    (pin_level)
  );

  // maps; a global map names no target
  assign map_scope[0] = cfg_pin_scope[0+:AW_SCOPE_W];
  assign map_scope[1] = cfg_pin_scope[AW_SCOPE_W+:AW_SCOPE_W];
  assign map_target[0] = (map_scope[0] == AW_SCOPE_GLOBAL) ? {AW_KILL_TARGET_W{1'b0}} :
      cfg_pin_target[0+:AW_KILL_TARGET_W];
  assign map_target[1] = (map_scope[1] == AW_SCOPE_GLOBAL) ? {AW_KILL_TARGET_W{1'b0}} :
      cfg_pin_target[AW_KILL_TARGET_W+:AW_KILL_TARGET_W];
  assign map_change[0] = (map_scope[0] != pin_scope_q[0]) || (map_target[0] != pin_target_q[0]);
  assign map_change[1] = (map_scope[1] != pin_scope_q[1]) || (map_target[1] != pin_target_q[1]);
  assign pin_cause[0] = AW_CAUSE_PIN0;
  assign pin_cause[1] = AW_CAUSE_PIN1;

  // an asserted pin arms with the map of that cycle, once per assertion and
  // again whenever its map changes, and latches at the next edge. Nothing
  // holds a pin back.
  assign pin_arm = pin_level & (~pin_done_q | map_change) & {2{pin_enable}};
  assign pin_take = pin_latch_q;

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      pin_inst[i] = (pin_scope_q[i] == AW_SCOPE_INST);
      case (pin_scope_q[i])
        AW_SCOPE_GLOBAL: pin_valid[i] = 1'b1;
        AW_SCOPE_CLIENT: pin_valid[i] = (pin_target_q[i][AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0);
        AW_SCOPE_CHANNEL: pin_valid[i] = (pin_target_q[i][AW_KILL_TARGET_W-1:AW_CHAN_W] == 0);
        default: pin_valid[i] = (pin_target_q[i][AW_KILL_TARGET_W-1:INST_W] == 0);
      endcase
    end
  end

  // an instrument kill that the pin has already put in the map queue stays
  // latched until a rearm of that instrument, so a pin that rises again
  // pushes no second op. This bounds the queue to the ops that apb writes
  // allow.
  assign rearm_hit[0] = rearm_push && (rearm_target == pin_target_q[0]);
  assign rearm_hit[1] = rearm_push && (rearm_target == pin_target_q[1]);
  assign pin_map_push = pin_take & pin_inst & pin_valid & (~inst_sent_q | rearm_hit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_done_q  <= 2'b00;
      pin_latch_q <= 2'b00;
      inst_sent_q <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        pin_scope_q[i]  <= AW_SCOPE_GLOBAL;
        pin_target_q[i] <= {AW_KILL_TARGET_W{1'b0}};
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        pin_latch_q[i] <= pin_arm[i];
        if (pin_arm[i]) begin
          pin_done_q[i]   <= 1'b1;
          pin_scope_q[i]  <= map_scope[i];
          pin_target_q[i] <= map_target[i];
        end else if (!pin_level[i]) begin
          pin_done_q[i] <= 1'b0;
        end
        // a remap in the cycle that pushes the old target still leaves
        // the new one to push
        if (pin_arm[i] && map_change[i]) begin
          inst_sent_q[i] <= 1'b0;
        end else if (pin_map_push[i]) begin
          inst_sent_q[i] <= 1'b1;
        end else if (rearm_hit[i]) begin
          inst_sent_q[i] <= 1'b0;
        end
      end
    end
  end

  // each pin queues the records of its scalar kills ahead of its slot. A
  // record is staged for a cycle first, because whether a latch is new is
  // known only late in the cycle. The staged record also reports the kill
  // event, so the event never waits behind mass-cancels.
  assign pin_rec_push = pin_take & pin_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_stage_q <= 2'b00;
    end else begin
      rec_stage_q <= pin_rec_push;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) begin
      rec_stage_data_q[i] <= {pin_scope_q[i], pin_target_q[i], pin_cause[i], ptp_time};
    end
  end

  aw_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_W)
  ) u_rec0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_stage_q[0]),
      .in_ready (pin_rec_in_ready[0]),
      .in_data  (rec_stage_data_q[0]),
      .out_valid(pin_rec_valid[0]),
      .out_ready(pin_slot_free[0]),
      .out_data (pin_rec_data[0+:REC_W]),
      .count    (rec_count[0])
  );

  aw_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_W)
  ) u_rec1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_stage_q[1]),
      .in_ready (pin_rec_in_ready[1]),
      .in_data  (rec_stage_data_q[1]),
      .out_valid(pin_rec_valid[1]),
      .out_ready(pin_slot_free[1]),
      .out_data (pin_rec_data[REC_W+:REC_W]),
      .count    (rec_count[1])
  );

  // room for apb writes, counting a staged record
  assign rec_busy[0] = ({1'b0, rec_count[0]} + {{REC_CNT_W{1'b0}}, rec_stage_q[0]} >=
      REC_BUSY[REC_CNT_W:0]);
  assign rec_busy[1] = ({1'b0, rec_count[1]} + {{REC_CNT_W{1'b0}}, rec_stage_q[1]} >=
      REC_BUSY[REC_CNT_W:0]);
  assign pin_rec_busy = |rec_busy;

  // the apb room keeps room in the queues
  wire unused_room;
  assign unused_room = &{1'b0, pin_rec_in_ready};

  // outputs
  assign pin_evt_push = rec_stage_q;
  assign pin_evt_data = {rec_stage_data_q[1], rec_stage_data_q[0]};
  assign pin_scope_all = {pin_scope_q[1], pin_scope_q[0]};
  assign pin_target_all = {pin_target_q[1], pin_target_q[0]};

endmodule
