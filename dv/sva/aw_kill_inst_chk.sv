module aw_kill_inst_chk #(
    parameter int N_INST  = 16384,
    parameter int Q_DEPTH = 8,
    parameter int Q_CNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic map_init_done,
    input logic op_valid,
    input logic op_kind,
    input logic [$clog2(N_INST)-1:0] op_inst,
    input logic [1:0] pin_op_valid,
    input logic [2*$clog2(N_INST)-1:0] pin_op_inst,
    input logic [Q_CNT_W-1:0] map_count,
    input logic [Q_CNT_W-1:0] q_count,
    input logic [Q_DEPTH-1:0] q_valid,
    input logic rmw_busy,
    input logic rp_kc_rd_valid,
    input logic [$clog2(N_INST)-1:0] rp_kc_rd_inst,
    input logic kc_rp_inst_kill
);

  localparam int INST_W = $clog2(N_INST);
  localparam logic OP_KILL = 1'b0;

  // ops applied to the shadow a cycle late, so that it holds the ops that a
  // read answered in this cycle sees
  logic op_valid_q;
  logic op_kind_q;
  logic [INST_W-1:0] op_inst_q;
  logic [1:0] pin_valid_q;
  logic [2*INST_W-1:0] pin_inst_q;
  logic [N_INST-1:0] shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q  <= 1'b0;
      pin_valid_q <= 2'b00;
      shadow_q    <= '0;
    end else begin
      op_valid_q  <= op_valid;
      pin_valid_q <= pin_op_valid;
      if (op_valid_q) shadow_q[op_inst_q] <= (op_kind_q == OP_KILL);
      if (pin_valid_q[0]) shadow_q[pin_inst_q[0+:INST_W]] <= 1'b1;
      if (pin_valid_q[1]) shadow_q[pin_inst_q[INST_W+:INST_W]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    op_kind_q  <= op_kind;
    op_inst_q  <= op_inst;
    pin_inst_q <= pin_op_inst;
  end

  // reads after the init pass, answered three cycles later
  logic [2:0] read_valid_q;
  logic [INST_W-1:0] read_inst_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[1:0], rp_kc_rd_valid && map_init_done};
    end
  end

  always_ff @(posedge clk) begin
    read_inst_q[0] <= rp_kc_rd_inst;
    read_inst_q[1] <= read_inst_q[0];
    read_inst_q[2] <= read_inst_q[1];
  end

  // an instrument kill reads as its last op left it: set by a kill, cleared
  // only by a rearm
  a_inst_kill_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q[2] |-> (kc_rp_inst_kill == shadow_q[read_inst_q[2]]));

  // the queue is filled from index 0 up to its count, and a read-modify-write
  // works on an entry at its head
  a_queue_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(q_count) <= Q_DEPTH) && (32'(q_valid) == (32'(1) << q_count) - 1));

  a_rmw_head :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_busy |-> q_valid[0]);

  // the callers' side: ops only after the init pass and only into room
  a_map_op_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid || (|pin_op_valid)) |-> map_init_done);

  a_map_op_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(map_count) + 32'(op_valid) + 32'(pin_op_valid[0]) + 32'(pin_op_valid[1])) <= Q_DEPTH);

endmodule
