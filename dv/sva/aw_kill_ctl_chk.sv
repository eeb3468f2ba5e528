module aw_kill_ctl_chk #(
    parameter int N_INST = 16384,
    parameter int Q_DEPTH = 4,
    parameter int Q_CNT_W = 3,
    parameter int MC_W = 90
) (
    input logic clk,
    input logic rst_n,
    input logic sys_ready,
    input logic kc_init_done,
    input logic ctl_kill_valid,
    input logic ctl_rearm_valid,
    input logic ctl_apb_write,
    input logic ctl_kq_req,
    input logic kc_kq_valid,
    input logic kc_kill_global,
    input logic [63:0] kc_kill_client,
    input logic [31:0] kc_kill_chan,
    input logic rp_kc_rd_valid,
    input logic kc_mc_valid,
    input logic rp_mc_ready,
    input logic [1:0] kc_mc_scope,
    input logic [15:0] kc_mc_target,
    input logic [7:0] kc_mc_cause,
    input logic [63:0] kc_mc_time,
    input logic kc_kill_evt,
    input logic kc_rearm_ok,
    input logic kc_rearm_refused,
    input logic reset_kill,
    input logic q_push,
    input logic q_pop,
    input logic [Q_CNT_W-1:0] q_count_q,
    input logic mc_in_valid,
    input logic mc_in_ready,
    input logic rmw_write,
    input logic [1:0] res_src,
    input logic hold_valid_q,
    input logic hold_emit,
    input logic rr_valid_q,
    input logic rr_emit,
    input logic [1:0] owe_scalar_q,
    input logic [1:0] owe_inst_q,
    input logic [1:0] pin_take,
    input logic [1:0] pin_pend_q
);

  // a query is outstanding from its request to its answer
  logic query_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) query_open <= 1'b0;
    else if (ctl_kq_req) query_open <= 1'b1;
    else if (kc_kq_valid) query_open <= 1'b0;
  end

  // outputs known out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        kc_init_done,
        kc_kq_valid,
        kc_kill_global,
        kc_kill_client,
        kc_kill_chan,
        kc_mc_valid,
        kc_kill_evt,
        kc_rearm_ok,
        kc_rearm_refused
      }
  ));

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) kc_init_done |=> kc_init_done);

  // mass-cancel requests
  a_mc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kc_mc_valid && !rp_mc_ready) |=> kc_mc_valid &&
      $stable(
      {kc_mc_scope, kc_mc_target, kc_mc_cause, kc_mc_time}
  ));

  a_mc_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) mc_in_valid |-> mc_in_ready);

  a_no_kill_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sys_ready |-> !kc_mc_valid && !kc_kill_global && (kc_kill_client == '0) &&
      (kc_kill_chan == '0));

  // apb commands come at least four cycles apart and never meet the reset kill
  a_cmd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid) |=> !(ctl_kill_valid || ctl_rearm_valid) [* 3]);

  a_cmd_is_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid) |-> ctl_apb_write);

  a_reset_kill_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_kill |-> !ctl_kill_valid && !ctl_rearm_valid);

  a_one_query :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_kq_req |-> !query_open);

  // map op queue and result holds
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_push |-> (int'(q_count_q) < Q_DEPTH) || q_pop);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(q_count_q) <= Q_DEPTH);

  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rmw_write && (res_src == 2'd0)) |-> !hold_valid_q && !rr_valid_q);

  a_owe_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rmw_write && (res_src != 2'd0)) |-> !owe_inst_q[res_src[1]]);

  a_pin_src :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_write |-> (res_src != 2'd3));

  // a pending pin is taken within three cycles unless its own earlier
  // mass-cancel is still owed or the map queue is full
  a_pin_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sys_ready && pin_pend_q[0] && !owe_scalar_q[0] && (q_count_q <= 1)) [* 3] |->
      pin_take[0] || !pin_pend_q[0]);

  // a kill bit only falls with a rearm
  a_global_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(kc_kill_global) |-> kc_rearm_ok);

  a_client_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ((($past(
      kc_kill_client
  ) & ~kc_kill_client) != '0) || (($past(
      kc_kill_chan
  ) & ~kc_kill_chan) != '0)) |-> kc_rearm_ok);

  a_rearm_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(kc_rearm_ok && kc_rearm_refused));

  c_owed_waits :
  cover property (@(posedge clk) disable iff (!rst_n) (owe_scalar_q != 2'b00) && !mc_in_ready);

  c_owed_inst :
  cover property (@(posedge clk) disable iff (!rst_n) owe_inst_q != 2'b00);

  c_hold_waits :
  cover property (@(posedge clk) disable iff (!rst_n) hold_valid_q && !hold_emit);

  c_result_waits :
  cover property (@(posedge clk) disable iff (!rst_n) rr_valid_q && !rr_emit);

  c_read_blocks_queue :
  cover property (@(posedge clk) disable iff (!rst_n) rp_kc_rd_valid && (q_count_q != '0));

endmodule
