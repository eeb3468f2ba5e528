module aw_kill_evt_lag_prop #(
    parameter integer N_INST    = 128,
    parameter integer KILL_LAG  = 20,
    parameter integer REARM_LAG = 20,
    parameter integer TIME_W    = 8,
    parameter integer GUIDE     = 0
) (
    input wire clk,
    input wire sys_ready,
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
    input wire [1:0] watch_src,
    input wire watch_kill_go,
    input wire watch_rearm_go
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);
  localparam integer ORDER_CYCLES = 8;
  localparam integer LAG_W = 6;
  localparam OP_KILL = 1'b0;
  localparam OP_REARM = 1'b1;

  // one reset cycle, then run
  reg init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ptp_time steps once a cycle from any value; the kill time only travels
  // with the ops, so it is kept narrow
  reg [TIME_W-1:0] ptp_low;

  always @(posedge clk) begin
    ptp_low <= ptp_low + 1'b1;
  end

  wire [63:0] ptp_time = {{(64 - TIME_W) {1'b0}}, ptp_low};

  wire kc_init_done;
  wire [3:0] kc_evt_valid;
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
      .kc_kq_valid     (),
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
      .kc_evt_code     (),
      .kc_evt_data     (kc_evt_data),
      .kc_kill_room    (kc_kill_room),
      .kc_pin_room     (kc_pin_room)
  );

  // register block's side. A write completes at the earliest three cycles
  // after the previous one, and a kill or rearm write, which also waits in
  // its hold state, four cycles after. A kill or rearm passes on the room
  // reported two cycles before it reaches the unit, and a pin map write on
  // the pin room of that cycle. Order reads come at least 8 cycles apart,
  // as the order parser spaces the frames' last beats.
  reg [1:0] kill_room_q;
  reg [1:0] pin_room_q;
  reg [3:0] pin_scope_q;
  reg [31:0] pin_target_q;
  reg [2:0] apb_hist_q;
  reg [ORDER_CYCLES-2:0] read_hist_q;
  reg [ORDER_CYCLES-2:0] dec_hist_q;

  always @(posedge clk) begin
    kill_room_q <= {kill_room_q[0], kc_kill_room};
    pin_room_q <= {pin_room_q[0], kc_pin_room};
    pin_scope_q <= cfg_pin_scope;
    pin_target_q <= cfg_pin_target;
    if (!rst_n) begin
      apb_hist_q <= 3'b000;
      read_hist_q <= {(ORDER_CYCLES - 1) {1'b0}};
      dec_hist_q <= {(ORDER_CYCLES - 1) {1'b0}};
    end else begin
      apb_hist_q <= {apb_hist_q[1:0], ctl_apb_write};
      read_hist_q <= {read_hist_q[ORDER_CYCLES-3:0], rp_kc_rd_valid};
      dec_hist_q <= {dec_hist_q[ORDER_CYCLES-3:0], rp_dec_valid};
    end
  end

  wire pin_map_change = (cfg_pin_scope != pin_scope_q) || (cfg_pin_target != pin_target_q);

  always @(*) begin
    if (rst_n) begin
      assume (!ctl_rearm_valid || ctl_apb_write);
      assume (!ctl_kill_valid || ctl_apb_write);
      assume (!(ctl_kill_valid && ctl_rearm_valid));
      assume (!sys_ready || kc_init_done);
      assume (!ctl_apb_write || (apb_hist_q[1:0] == 2'b00));
      if (ctl_kill_valid || ctl_rearm_valid) begin
        assume ((apb_hist_q == 3'b000) && kill_room_q[1]);
      end
      if (pin_map_change) begin
        assume (ctl_apb_write && pin_room_q[1] && !ctl_kill_valid && !ctl_rearm_valid);
      end
      assume (!rp_kc_rd_valid || (read_hist_q == {(ORDER_CYCLES - 1) {1'b0}}));
      assume (!rp_dec_valid || (dec_hist_q == {(ORDER_CYCLES - 1) {1'b0}}));
    end
  end

  // the cover job narrows the search to quiet surroundings: mass-cancels
  // always taken, no map queries, no decisions, no client rearm and no line
  // kill. The reject-rate engine, cut in the jobs, is then held idle as it
  // would be without decisions, so a trace found here is a trace of the
  // full unit.
  generate
    if (GUIDE != 0) begin : g_guide
      always @(*) begin
        if (rst_n) begin
          assume (rp_mc_ready && !ctl_kq_req && (seq_line_up == 3'b000) && !cfg_kill_auto);
          assume (!rp_dec_valid);
          assume (!ctl_rearm_valid || (ctl_rearm_scope != AW_SCOPE_CLIENT));
          assume (!u_dut.rj_kill_valid && !u_dut.probe_first_busy && !u_dut.probe_first_done);
          assume (sys_ready == kc_init_done);
        end
      end
    end
  endgenerate

  // map results
  wire res_valid = u_dut.res_valid;
  wire res_kind = u_dut.res_kind;
  wire res_old = u_dut.res_old;
  wire [1:0] res_src = u_dut.res_src;
  wire [INST_W-1:0] res_inst = u_dut.res_inst;
  wire [TIME_W-1:0] res_time = u_dut.res_time[TIME_W-1:0];

  // the watched instrument kill, from its latch (its map op's push) to its
  // kill event. Its result is the one of its source and kill time.
  wire [2:0] kill_push = u_dut.inst_op_push;
  wire [INST_W-1:0] push_inst[0:2];

  assign push_inst[0] = ctl_kill_target[INST_W-1:0];
  assign push_inst[1] = u_dut.pin_target_all[INST_W-1:0];
  assign push_inst[2] = u_dut.pin_target_all[16+:INST_W];

  reg kill_seen_q;
  reg kill_op_q;
  reg kill_evt_q;
  reg [1:0] kill_src_q;
  reg [INST_W-1:0] kill_inst_q;
  reg [TIME_W-1:0] kill_time_q;
  reg [LAG_W-1:0] kill_lag_q;
  reg [7:0] kill_cause;

  always @(*) begin
    case (kill_src_q)
      2'd1: kill_cause = AW_CAUSE_PIN0;
      2'd2: kill_cause = AW_CAUSE_PIN1;
      default: kill_cause = AW_CAUSE_APB;
    endcase
  end

  wire kill_start = !kill_seen_q && watch_kill_go && (watch_src != 2'd3) && kill_push[watch_src];
  wire kill_result = kill_op_q && res_valid && (res_kind == OP_KILL) && (res_src == kill_src_q) &&
      (res_time == kill_time_q);
  wire kill_evt_now = kill_evt_q && kc_evt_valid[0] &&
      (kc_evt_data[31:0] == {kill_cause, 6'd0, AW_SCOPE_INST, {(16 - INST_W) {1'b0}}, kill_inst_q});
  wire kill_wait = kill_op_q || kill_evt_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_seen_q <= 1'b0;
      kill_op_q   <= 1'b0;
      kill_evt_q  <= 1'b0;
      kill_lag_q  <= {LAG_W{1'b0}};
    end else begin
      if (kill_start) begin
        kill_seen_q <= 1'b1;
        kill_op_q   <= 1'b1;
        kill_src_q  <= watch_src;
        kill_inst_q <= push_inst[watch_src];
        kill_time_q <= ptp_low;
        kill_lag_q  <= 1;
      end else if (kill_wait && (kill_lag_q != {LAG_W{1'b1}})) begin
        kill_lag_q <= kill_lag_q + 1'b1;
      end
      if (kill_result) begin
        kill_op_q  <= 1'b0;
        kill_evt_q <= !res_old;
      end
      if (kill_evt_now) begin
        kill_evt_q <= 1'b0;
      end
    end
  end

  // the watched instrument rearm, from the second write of its pair to its
  // rearm or refused event. An event in the cycle after a pair's second
  // write reports that pair.
  reg rearm_seen_q;
  reg rearm_op_q;
  reg rearm_evt_q;
  reg [INST_W-1:0] rearm_inst_q;
  reg [TIME_W-1:0] rearm_time_q;
  reg [LAG_W-1:0] rearm_lag_q;
  reg pair_past_q;

  wire rearm_start = !rearm_seen_q && watch_rearm_go && u_dut.rearm_inst_push;
  wire rearm_result = rearm_op_q && res_valid && (res_kind == OP_REARM) &&
      (res_src == 2'd0) && (res_time == rearm_time_q);
  wire rearm_evt_now = rearm_evt_q && (kc_evt_valid[1] || kc_evt_valid[2]) && !pair_past_q &&
      (kc_evt_data[63:32] == {14'd0, AW_SCOPE_INST, {(16 - INST_W) {1'b0}}, rearm_inst_q});
  wire rearm_wait = rearm_op_q || rearm_evt_q;

  always @(posedge clk) begin
    pair_past_q <= u_dut.u_rearm.rearm_pair;
    if (!rst_n) begin
      rearm_seen_q <= 1'b0;
      rearm_op_q   <= 1'b0;
      rearm_evt_q  <= 1'b0;
      rearm_lag_q  <= {LAG_W{1'b0}};
    end else begin
      if (rearm_start) begin
        rearm_seen_q <= 1'b1;
        rearm_op_q   <= 1'b1;
        rearm_inst_q <= ctl_rearm_target[INST_W-1:0];
        rearm_time_q <= ptp_low;
        rearm_lag_q  <= 1;
      end else if (rearm_wait && (rearm_lag_q != {LAG_W{1'b1}})) begin
        rearm_lag_q <= rearm_lag_q + 1'b1;
      end
      if (rearm_result) begin
        rearm_op_q  <= 1'b0;
        rearm_evt_q <= 1'b1;
      end
      if (rearm_evt_now) begin
        rearm_evt_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (kill_result) begin
        assert (res_inst == kill_inst_q);
      end
      if (rearm_result) begin
        assert (res_inst == rearm_inst_q);
      end
      if (kill_wait && !kill_evt_now) begin
        assert (kill_lag_q < KILL_LAG);
      end
      if (rearm_wait && !rearm_evt_now) begin
        assert (rearm_lag_q < REARM_LAG);
      end
      cover (kill_evt_now && (kill_lag_q == KILL_LAG));
      cover (rearm_evt_now && (rearm_lag_q == REARM_LAG));
    end
  end

endmodule
