module aw_kill_inst_prop #(
    parameter integer N_INST = 128,
    parameter integer Q_DEPTH = 8,
    parameter integer Q_IDX_W = 3,
    parameter integer Q_CNT_W = 4
) (
    input wire clk,
    input wire [$clog2(N_INST)-1:0] watch,
    input wire op_valid,
    input wire op_kind,
    input wire [$clog2(N_INST)-1:0] op_inst,
    input wire [1:0] pin_op_valid,
    input wire [2*$clog2(N_INST)-1:0] pin_op_inst,
    input wire [63:0] op_time,
    input wire head_free,
    input wire rp_kc_rd_valid,
    input wire [$clog2(N_INST)-1:0] rp_kc_rd_inst,
    input wire ctl_kq_req,
    input wire [$clog2(N_INST)-1:0] ctl_kq_inst
);

  localparam integer INST_W = $clog2(N_INST);

  // one reset cycle, then run
  reg init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire map_init_done;
  wire [Q_CNT_W-1:0] map_count;
  wire kc_rp_inst_kill;

  aw_kill_map #(
      .N_INST (N_INST),
      .Q_DEPTH(Q_DEPTH),
      .Q_IDX_W(Q_IDX_W),
      .Q_CNT_W(Q_CNT_W)
  ) u_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_init_done  (map_init_done),
      .op_valid       (op_valid),
      .op_kind        (op_kind),
      .op_inst        (op_inst),
      .pin_op_valid   (pin_op_valid),
      .pin_op_inst    (pin_op_inst),
      .op_time        (op_time),
      .map_count      (map_count),
      .head_src       (),
      .head_free      (head_free),
      .rp_kc_rd_valid (rp_kc_rd_valid),
      .rp_kc_rd_inst  (rp_kc_rd_inst),
      .kc_rp_inst_kill(kc_rp_inst_kill),
      .ctl_kq_req     (ctl_kq_req),
      .ctl_kq_inst    (ctl_kq_inst),
      .kc_kq_valid    (),
      .kc_kq_hit      (),
      .res_valid      (),
      .res_kind       (),
      .res_old        (),
      .res_src        (),
      .res_inst       (),
      .res_cause      (),
      .res_time       ()
  );

  // one watched instrument, fixed for the run
  reg [INST_W-1:0] watch_q;

  always @(posedge clk) begin
    watch_q <= watch;
  end

  // the kill controller's side: ops only after the init pass and only into
  // room in the queue
  wire [Q_CNT_W-1:0] push_count = {{(Q_CNT_W - 1) {1'b0}}, op_valid} +
      {{(Q_CNT_W - 1) {1'b0}}, pin_op_valid[0]} + {{(Q_CNT_W - 1) {1'b0}}, pin_op_valid[1]};

  always @(*) begin
    if (rst_n) begin
      assume (watch == watch_q);
      assume (map_init_done || !(op_valid || (|pin_op_valid)));
      assume ({1'b0, map_count} + {1'b0, push_count} <= Q_DEPTH);
    end
  end

  // the watched instrument's kill as the ops leave it: a kill op or a pin op
  // sets it, a rearm op clears it, and a pin op of the same cycle wins
  localparam OP_KILL = 1'b0;

  wire op_watch = op_valid && (op_inst == watch);
  wire pin_watch = (pin_op_valid[0] && (pin_op_inst[0+:INST_W] == watch)) ||
      (pin_op_valid[1] && (pin_op_inst[INST_W+:INST_W] == watch));
  reg shadow_q;
  reg shadow_d1_q;
  reg ops_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= 1'b0;
      shadow_d1_q <= 1'b0;
    end else begin
      if (pin_watch) begin
        shadow_q <= 1'b1;
      end else if (op_watch) begin
        shadow_q <= (op_kind == OP_KILL);
      end
      shadow_d1_q <= shadow_q;
    end
  end

  // reads of the watched instrument after the init pass. A read sampled at
  // edge E is answered in the cycle after E + 2 and sees every op pushed
  // before E + 1.
  reg [2:0] read_watch_q;
  wire answer_valid = read_watch_q[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_watch_q <= 3'd0;
    end else begin
      read_watch_q <= {read_watch_q[1:0], rp_kc_rd_valid && map_init_done && (rp_kc_rd_inst == watch)};
    end
  end

  // a kill read, then read cleared
  reg killed_seen_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      killed_seen_q <= 1'b0;
    end else if (answer_valid && kc_rp_inst_kill) begin
      killed_seen_q <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && answer_valid) begin
      assert (kc_rp_inst_kill == shadow_d1_q);
      cover (killed_seen_q && !kc_rp_inst_kill);
    end
  end

  // the map and its pending ops hold the shadow: the ram bit, overridden by
  // the queued ops and then the staged ops for the instrument, youngest last
  localparam integer MAP_BIT_W = 6;

  reg effective;
  integer i;

  always @(*) begin
    effective = u_map.u_map.g_flop.mem[watch[INST_W-1:MAP_BIT_W]][watch[MAP_BIT_W-1:0]];
    for (i = 0; i < Q_DEPTH; i = i + 1) begin
      if (u_map.q_valid_q[i] && (u_map.q_inst_q[i] == watch)) begin
        effective = (u_map.q_kind_q[i] == OP_KILL);
      end
    end
    if (u_map.st_valid_q[0] && (u_map.st_inst_q[0] == watch)) begin
      effective = (u_map.st_kind_q == OP_KILL);
    end
    for (i = 1; i < 3; i = i + 1) begin
      if (u_map.st_valid_q[i] && (u_map.st_inst_q[i] == watch)) begin
        effective = 1'b1;
      end
    end
  end

  // the queue is filled from index 0 up to its count, and a read-modify-write
  // works on an entry at its head
  wire [Q_DEPTH:0] fill = ({{Q_DEPTH{1'b0}}, 1'b1} << u_map.q_count_q) - 1'b1;

  always @(*) begin
    if (rst_n) begin
      assert (u_map.q_count_q <= Q_DEPTH);
      assert (u_map.q_valid_q == fill[Q_DEPTH-1:0]);
      if (u_map.rmw_state_q != 2'd0) begin
        assert (u_map.q_valid_q[0]);
      end
      if (map_init_done) begin
        assert (effective == shadow_q);
      end
    end
  end

endmodule
