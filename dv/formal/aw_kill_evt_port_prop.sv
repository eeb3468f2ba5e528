module aw_kill_evt_port_prop #(
    parameter integer N_INST        = 128,
    parameter integer TIME_W        = 8,
    parameter integer CHECK_LOSS    = 3,
    parameter integer CHECK_LAG     = 3,
    parameter integer CHECK_COVER   = 0,
    parameter integer COVER_FULL    = 0,
    parameter integer WATCH_FIRST   = 1,
    parameter integer ORDER_READY   = 1,
    parameter integer LAG_RESET     = 1,
    parameter integer LAG_APB       = 1,
    parameter integer LAG_PIN       = 4,
    parameter integer LAG_LINES     = 6,
    parameter integer LAG_REJ       = 5,
    parameter integer LAG_RESULT    = 3,
    parameter integer LAG_INST_KILL = 24,
    parameter integer LAG_REARM     = 1,
    parameter integer LAG_REARM_RESULT = 2,
    parameter integer LAG_INST_REARM = 24
) (
    input wire clk,
    input wire sys_ready,
    input wire [TIME_W-1:0] ptp_low,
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
    input wire rp_kc_rd_valid,
    input wire [$clog2(N_INST)-1:0] rp_kc_rd_inst,
    input wire rp_mc_ready,
    input wire rp_dec_valid,
    input wire rp_dec_accept,
    input wire [7:0] rp_dec_reason,
    input wire [5:0] rp_dec_client,
    input wire rp_dec_sess_en,
    input wire [63:0] rp_dec_time,
    input wire watch_go,
    input wire [1:0] watch_port
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);
  localparam integer AGE_W = 6;
  localparam integer OPS_W = 5;
  localparam [AGE_W-1:0] AGE_TOP = {AGE_W{1'b1}};
  localparam OP_KILL = 1'b0;
  localparam OP_REARM = 1'b1;

  // decision stream: a well-formed order's map read comes 4 cycles before
  // its decision, and a frame shorter than 8 beats can follow the previous
  // last beat by 1 to 7 cycles but is followed by 7 cycles of tready low
  localparam integer ORDER_CYCLES = 8;
  localparam integer READ_AHEAD = 4;
  localparam integer READ_READY = 10;
  localparam integer DEC_READY = 14;

  // the kill time only travels with the records, so it is kept narrow
  wire [63:0] ptp_time = {{(64 - TIME_W) {1'b0}}, ptp_low};

  // one reset cycle, then run
  reg init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire kc_init_done;
  wire kc_kq_valid;
  wire [3:0] kc_evt_valid;
  wire [31:0] kc_evt_code;
  wire [127:0] kc_evt_data;
  wire kc_kill_room;
  wire kc_pin_room;

  aw_kill_ctl #(
      .N_INST(N_INST)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sys_ready       (sys_ready),
      .kc_init_done    (kc_init_done),
      .ptp_time        (ptp_time),
      .kill_pin        (kill_pin),
      .cfg_pin_scope   (cfg_pin_scope),
      .cfg_pin_target  (cfg_pin_target),
      .seq_line_up     (seq_line_up),
      .cfg_kill_auto   (cfg_kill_auto),
      .cfg_rej_rate    (cfg_rej_rate),
      .cfg_rej_wr      (cfg_rej_wr),
      .ctl_kill_valid  (ctl_kill_valid),
      .ctl_kill_scope  (ctl_kill_scope),
      .ctl_kill_target (ctl_kill_target),
      .ctl_rearm_valid (ctl_rearm_valid),
      .ctl_rearm_scope (ctl_rearm_scope),
      .ctl_rearm_target(ctl_rearm_target),
      .ctl_apb_write   (ctl_apb_write),
      .ctl_kq_req      (ctl_kq_req),
      .ctl_kq_inst     (ctl_kq_inst),
      .kc_kq_valid     (kc_kq_valid),
      .kc_kq_hit       (),
      .kc_kill_global  (),
      .kc_kill_client  (),
      .kc_kill_chan    (),
      .rp_kc_rd_valid  (rp_kc_rd_valid),
      .rp_kc_rd_inst   (rp_kc_rd_inst),
      .kc_rp_inst_kill (),
      .kc_mc_valid     (),
      .rp_mc_ready     (rp_mc_ready),
      .kc_mc_scope     (),
      .kc_mc_target    (),
      .kc_mc_cause     (),
      .kc_mc_time      (),
      .rp_dec_valid    (rp_dec_valid),
      .rp_dec_accept   (rp_dec_accept),
      .rp_dec_reason   (rp_dec_reason),
      .rp_dec_client   (rp_dec_client),
      .rp_dec_sess_en  (rp_dec_sess_en),
      .rp_dec_time     (rp_dec_time),
      .kc_evt_valid    (kc_evt_valid),
      .kc_evt_code     (kc_evt_code),
      .kc_evt_data     (kc_evt_data),
      .kc_kill_room    (kc_kill_room),
      .kc_pin_room     (kc_pin_room)
  );

  // register block and apb side
  reg [2:0] apb_hist_q;
  reg [1:0] kill_room_q;
  reg [1:0] pin_room_q;
  reg [1:0] ready_hist_q;
  reg ready_q;
  reg [4:0] ready_age_q;
  reg [3:0] pin_scope_q;
  reg [31:0] pin_target_q;
  reg query_open_q;

  // order side
  reg [5:0] count_hist_q;
  reg [READ_AHEAD-1:0] read_hist_q;
  reg [ORDER_CYCLES-2:0] read_gap_q;
  reg [3:0] dec_since_q;
  reg dec_short_q;

  wire cmd = ctl_kill_valid || ctl_rearm_valid;
  wire [1:0] pin_map_new;
  assign pin_map_new[0] = (cfg_pin_scope[1:0] != pin_scope_q[1:0]) ||
      (cfg_pin_target[15:0] != pin_target_q[15:0]);
  assign pin_map_new[1] = (cfg_pin_scope[3:2] != pin_scope_q[3:2]) ||
      (cfg_pin_target[31:16] != pin_target_q[31:16]);
  wire pin_map_change = |pin_map_new;

  always @(posedge clk) begin
    pin_scope_q  <= cfg_pin_scope;
    pin_target_q <= cfg_pin_target;
    kill_room_q  <= {kill_room_q[0], kc_kill_room};
    pin_room_q   <= {pin_room_q[0], kc_pin_room};
    ready_hist_q <= {ready_hist_q[0], sys_ready};
    if (!rst_n) begin
      apb_hist_q   <= 3'd0;
      ready_q      <= 1'b0;
      ready_age_q  <= 5'd0;
      query_open_q <= 1'b0;
      read_hist_q  <= {READ_AHEAD{1'b0}};
      count_hist_q <= 6'd0;
      read_gap_q   <= {(ORDER_CYCLES - 1) {1'b0}};
      dec_since_q  <= 4'd8;
      dec_short_q  <= 1'b0;
    end else begin
      apb_hist_q <= {apb_hist_q[1:0], ctl_apb_write};
      ready_q <= ready_q || sys_ready;
      if (sys_ready && (ready_age_q != 5'd31)) begin
        ready_age_q <= ready_age_q + 1'b1;
      end
      if (ctl_kq_req) begin
        query_open_q <= 1'b1;
      end else if (kc_kq_valid) begin
        query_open_q <= 1'b0;
      end
      read_hist_q <= {read_hist_q[READ_AHEAD-2:0], rp_kc_rd_valid};
      count_hist_q <= {count_hist_q[4:0], u_dut.u_rej.dec_counts};
      read_gap_q <= {read_gap_q[ORDER_CYCLES-3:0], rp_kc_rd_valid};
      if (rp_dec_valid) begin
        dec_since_q <= 4'd1;
        dec_short_q <= (dec_since_q < 4'd8);
      end else if (dec_since_q != 4'd8) begin
        dec_since_q <= dec_since_q + 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // a completed write loads the command, one pin map or one reject-rate
      // register at one edge. A write takes at least three cycles, and a
      // kill or rearm write four, because it holds a cycle for sys_ready and
      // the room flag, which it samples two cycles before its command shows.
      assume (!sys_ready || kc_init_done);
      assume (!ready_q || sys_ready);
      assume (!ctl_apb_write || (apb_hist_q[1:0] == 2'b00));
      assume (!cmd || (apb_hist_q == 3'b000));
      assume (!ctl_kill_valid || ctl_apb_write);
      assume (!ctl_rearm_valid || ctl_apb_write);
      assume (!(ctl_kill_valid && ctl_rearm_valid));
      assume (!cmd || (kill_room_q[1] && ready_hist_q[1]));
      if (pin_map_change) begin
        assume (ctl_apb_write && !cmd && pin_room_q[1] && (pin_map_new != 2'b11));
      end
      if (cfg_rej_wr != 64'd0) begin
        assume (ctl_apb_write && !cmd && !pin_map_change);
        assume ((cfg_rej_wr & (cfg_rej_wr - 64'd1)) == 64'd0);
      end
      assume (!ctl_kq_req || (!query_open_q && !ctl_apb_write));

      // one map read per well-formed order, and its decision 4 cycles later
      assume (!rp_kc_rd_valid || (read_gap_q == {(ORDER_CYCLES - 1) {1'b0}}));
      // orders come only once sys_ready has let the parser take beats.
      // Dropping this only adds behaviour, and a bounded run then reaches
      // reject-rate kills in fewer steps.
      if (ORDER_READY != 0) begin
        assume (!rp_kc_rd_valid || (ready_age_q >= READ_READY));
        assume (!rp_dec_valid || (ready_age_q >= DEC_READY));
      end
      assume ((rp_dec_valid && (rp_dec_reason != AW_RSN_MALFORMED)) == read_hist_q[READ_AHEAD-1]);
      assume (!rp_dec_valid || (dec_since_q >= 4'd8) || !dec_short_q);
      assume (rp_dec_accept == (rp_dec_reason == AW_RSN_NONE));
    end
  end

  // loss: a kill event never meets a full queue of its input
  generate
    if (CHECK_LOSS[0]) begin : g_rej_loss
      always @(*) begin
        if (rst_n) begin
          a_rej_evt_kept :
          assert (!u_dut.u_rec.rej_stage_q || !u_dut.u_rec.rej_evt_full || u_dut.u_rec.evt_rej_pick);
        end
      end
    end
    if (CHECK_LOSS[1]) begin : g_pin_loss
      always @(*) begin
        if (rst_n) begin
          a_pin_evt_kept :
          assert ((u_dut.u_rec.evt_push & u_dut.u_rec.evt_full & ~u_dut.u_rec.evt_in_pick) == 3'b000);
        end
      end
    end
  endgenerate

  // the second entry of each event queue is used
  generate
    if (COVER_FULL != 0) begin : g_full
      always @(*) begin
        if (rst_n) begin
          c_pin1_evt_full : cover (u_dut.u_rec.evt_full[2]);
          c_rej_evt_full : cover (u_dut.u_rec.rej_evt_full);
        end
      end
    end
  endgenerate

  // lags of the scalar sources. Each age counts the edges since the latch
  // edge of the event its source holds, so an event picked at age a is
  // reported at latch edge + a.
  wire [7:0] evt_owed = u_dut.u_rec.evt_owed_q;
  wire [2:0] in_pick = u_dut.u_rec.evt_in_pick;
  wire [2:0] in_push = u_dut.u_rec.evt_push;
  wire [2:0] in_held = u_dut.u_rec.evt_held;
  wire [7:0] slot_push = u_dut.slot_push;
  wire [1:0] pin_rec_push = u_dut.u_pin.pin_rec_push;
  wire rej_stage = u_dut.u_rec.rej_stage_q;
  wire rej_evt = u_dut.u_rec.rej_evt_held;
  wire rej_pick = u_dut.u_rec.evt_rej_pick;

  reg [AGE_W-1:0] reset_age_q;
  reg [AGE_W-1:0] apb_age_q;
  reg [AGE_W-1:0] lines_age_q;
  reg [AGE_W-1:0] rej_age_q;
  reg [AGE_W-1:0] held_age_q[0:2];
  integer p;

  function [AGE_W-1:0] older;
    input [AGE_W-1:0] age;
    begin
      older = (age == AGE_TOP) ? AGE_TOP : age + 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_age_q <= {AGE_W{1'b0}};
      apb_age_q   <= {AGE_W{1'b0}};
      lines_age_q <= {AGE_W{1'b0}};
      rej_age_q   <= {AGE_W{1'b0}};
      for (p = 0; p < 3; p = p + 1) begin
        held_age_q[p] <= {AGE_W{1'b0}};
      end
    end else begin
      reset_age_q <= slot_push[0] ? 1 : older(reset_age_q);
      apb_age_q   <= slot_push[1] ? 1 : older(apb_age_q);
      lines_age_q <= slot_push[7] ? 1 : older(lines_age_q);

      // the staged reject-rate record is one edge old
      rej_age_q   <= rej_stage ? 2 : older(rej_age_q);

      // a map result is pushed at its result cycle and a pin record one edge
      // after its latch, and either waits in its held register
      for (p = 0; p < 3; p = p + 1) begin
        if (in_push[p] && (!in_held[p] || in_pick[p])) begin
          held_age_q[p] <= (p == 0) ? 1 : 2;
        end else begin
          held_age_q[p] <= older(held_age_q[p]);
        end
      end
    end
  end

  // map ops: one op pushed in a cycle is chosen freely and followed through
  // the queue to its result and its event. Results come in push order, and
  // the ports of one cycle enter in the order apb, pin 0, pin 1.
  wire [2:0] op_push = {u_dut.pin_map_push, u_dut.q_push};
  wire res_valid = u_dut.res_valid;
  wire [1:0] res_src = u_dut.res_src;
  wire res_kind = u_dut.res_kind;
  wire res_old = u_dut.res_old;
  wire [INST_W-1:0] res_inst = u_dut.res_inst;
  wire rr_emit = u_dut.u_rearm.rr_emit;
  wire [INST_W-1:0] pin_inst0 = u_dut.pin_kill_target[0][INST_W-1:0];
  wire [INST_W-1:0] pin_inst1 = u_dut.pin_kill_target[1][INST_W-1:0];

  reg [OPS_W-1:0] ops_q;
  reg w_wait_q;
  reg w_port_q;
  reg w_rr_q;
  reg [1:0] w_src_q;
  reg w_kind_q;
  reg [INST_W-1:0] w_inst_q;
  reg [OPS_W-1:0] w_ahead_q;
  reg w_held_q;
  reg [AGE_W-1:0] w_age_q;
  reg [AGE_W-1:0] w_res_age_q;

  wire w_active = w_wait_q || w_port_q || w_rr_q;
  wire [OPS_W-1:0] push_count = {{(OPS_W - 1) {1'b0}}, op_push[0]} +
      {{(OPS_W - 1) {1'b0}}, op_push[1]} + {{(OPS_W - 1) {1'b0}}, op_push[2]};
  reg [OPS_W-1:0] start_ahead;

  // with WATCH_FIRST only an op that finds no other op ahead of it is
  // followed, which leaves the wait behind other map updates out
  wire w_start = !w_active && watch_go && (watch_port != 2'd3) && op_push[watch_port] &&
      ((WATCH_FIRST == 0) || (start_ahead == {OPS_W{1'b0}}));
  wire w_res = w_wait_q && res_valid && (w_ahead_q == {OPS_W{1'b0}});
  wire w_new_kill = w_res && (res_kind == OP_KILL) && !res_old;
  wire w_in_port = w_port_q || w_new_kill;
  wire w_port_ahead = w_port_q ? w_held_q : in_held[0];
  wire w_reported = w_in_port && in_pick[0] && !w_port_ahead;
  wire w_rr_done = w_rr_q && rr_emit;

  always @(*) begin
    start_ahead = ops_q - {{(OPS_W - 1) {1'b0}}, res_valid};
    if (watch_port != 2'd0) begin
      start_ahead = start_ahead + {{(OPS_W - 1) {1'b0}}, op_push[0]};
    end
    if (watch_port == 2'd2) begin
      start_ahead = start_ahead + {{(OPS_W - 1) {1'b0}}, op_push[1]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ops_q <= {OPS_W{1'b0}};
      w_wait_q <= 1'b0;
      w_port_q <= 1'b0;
      w_rr_q <= 1'b0;
      w_held_q <= 1'b0;
      w_age_q <= {AGE_W{1'b0}};
      w_res_age_q <= {AGE_W{1'b0}};
    end else begin
      ops_q <= ops_q + push_count - {{(OPS_W - 1) {1'b0}}, res_valid};
      w_age_q <= older(w_age_q);
      w_res_age_q <= older(w_res_age_q);

      if (w_start) begin
        w_wait_q <= 1'b1;
        w_src_q <= watch_port;
        w_kind_q <= (watch_port == 2'd0) ? u_dut.q_push_kind : OP_KILL;
        w_inst_q <= (watch_port == 2'd0) ? u_dut.q_push_inst :
            (watch_port == 2'd1) ? pin_inst0 : pin_inst1;
        w_ahead_q <= start_ahead;
        w_age_q <= 1;
      end else if (w_wait_q && res_valid) begin
        if (w_ahead_q == {OPS_W{1'b0}}) begin
          w_wait_q <= 1'b0;
          w_res_age_q <= 1;
          w_rr_q <= (res_kind == OP_REARM);
        end else begin
          w_ahead_q <= w_ahead_q - 1'b1;
        end
      end

      if (w_new_kill) begin
        w_port_q <= !w_reported;
        w_held_q <= in_held[0] && !in_pick[0];
      end else if (w_port_q) begin
        if (w_reported) begin
          w_port_q <= 1'b0;
        end else if (in_pick[0]) begin
          w_held_q <= 1'b0;
        end
      end

      if (w_rr_done) begin
        w_rr_q <= 1'b0;
      end
    end
  end

  // an instrument rearm's map result waits in rr_pend for a cycle free of
  // scalar rearm results
  reg [AGE_W-1:0] rr_age_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_age_q <= {AGE_W{1'b0}};
    end else begin
      rr_age_q <= (res_valid && (res_kind == OP_REARM)) ? 1 : older(rr_age_q);
    end
  end

  // scalar rearm pairs report at the edge after the pair
  reg scalar_pair_q;
  wire scalar_pair = u_dut.u_rearm.rearm_pair && !u_dut.u_rearm.rearm_inst_push;

  always @(posedge clk) begin
    if (!rst_n) begin
      scalar_pair_q <= 1'b0;
    end else begin
      scalar_pair_q <= scalar_pair;
    end
  end

  generate
    if (CHECK_LAG[0]) begin : g_lag
      always @(*) begin
        if (rst_n) begin
          a_reset_lag : assert (!evt_owed[0] || (reset_age_q <= LAG_RESET));
          a_apb_lag : assert (!evt_owed[1] || (apb_age_q <= LAG_APB));
          a_lines_lag : assert (!evt_owed[7] || (lines_age_q <= LAG_LINES));
          a_rej_lag : assert (!rej_evt || (rej_age_q <= LAG_REJ));
          a_pin0_lag : assert (!in_held[1] || (held_age_q[1] <= LAG_PIN));
          a_pin1_lag : assert (!in_held[2] || (held_age_q[2] <= LAG_PIN));
          a_result_lag : assert (!in_held[0] || (held_age_q[0] <= LAG_RESULT));
          a_rearm_result_lag : assert (!u_dut.rr_pend || (rr_age_q <= LAG_REARM_RESULT));
          a_rearm_lag : assert (!scalar_pair_q || kc_evt_valid[1] || kc_evt_valid[2]);

          // induction helpers: every counted reject issues in its decision
          // cycle, so the engine's stages follow the decisions
          h_rej_queue_empty : assert (!u_dut.u_rej.q_valid);
          h_rej_stages : assert (u_dut.u_rej.rej_q == count_hist_q);
        end
      end
    end

    // the chosen map op, from its push to its event
    if (CHECK_LAG[1]) begin : g_inst_lag
      always @(*) begin
        if (rst_n) begin
          if ((w_wait_q || w_port_q) && (w_kind_q == OP_KILL)) begin
            a_inst_kill_lag : assert (w_age_q <= LAG_INST_KILL);
          end
          if ((w_wait_q || w_rr_q) && (w_kind_q == OP_REARM)) begin
            a_inst_rearm_lag : assert (w_age_q + 1 <= LAG_INST_REARM);
          end
          h_ops_count : assert (ops_q == u_dut.u_map.q_count_q + u_dut.u_map.st_count -
              {{(OPS_W - 1) {1'b0}}, u_dut.u_map.q_pop});
          if (w_res) begin
            a_watch_result : assert ((res_src == w_src_q) && (res_kind == w_kind_q) &&
                (res_inst == w_inst_q));
          end
        end
      end
    end
  endgenerate

  // each lag reached at its bound, so the bounds are not loose
  generate
    if (CHECK_COVER != 0) begin : g_cover
      always @(*) begin
        if (rst_n) begin
          c_reset_lag : cover (evt_owed[0] && (reset_age_q == LAG_RESET));
          c_apb_lag : cover (evt_owed[1] && (apb_age_q == LAG_APB));
          c_lines_lag : cover (evt_owed[7] && (lines_age_q == LAG_LINES));
          c_rej_lag : cover (rej_evt && (rej_age_q == LAG_REJ));
          c_pin0_lag : cover (in_held[1] && (held_age_q[1] == LAG_PIN));
          c_pin1_lag : cover (in_held[2] && (held_age_q[2] == LAG_PIN));
          c_result_lag : cover (in_held[0] && (held_age_q[0] == LAG_RESULT));
          c_inst_kill_lag : cover (w_reported && (w_kind_q == OP_KILL) && (w_age_q == LAG_INST_KILL));
          c_inst_rearm_lag : cover (w_rr_done && (w_age_q + 1 == LAG_INST_REARM));
        end
      end
    end
  endgenerate

endmodule
