module aw_kill_ctl_chk #(
    parameter int Q_DEPTH = 8,
    parameter int Q_CNT_W = 4,
    parameter int N_SLOT  = 8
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
    input logic [3:0] kc_evt_valid,
    input logic reset_kill,
    input logic q_push,
    input logic q_pop,
    input logic [Q_CNT_W-1:0] q_count,
    input logic [Q_CNT_W:0] map_fill,
    input logic mc_in_valid,
    input logic mc_in_ready,
    input logic rej_push,
    input logic rej_q_in_ready,
    input logic rej_dec_wait,
    input logic rej_dec_q_ready,
    input logic [6:1] rej_stage_q,
    input logic [6:1] rej_slow_q,
    input logic [5:0] rej_slow_client,
    input logic rej_judge_hit,
    input logic [5:0] rej_judge_client,
    input logic rej_pend_full,
    input logic rej_answer_wait,
    input logic [N_SLOT-1:0] slot_push,
    input logic [N_SLOT-1:0] slot_free,
    input logic rmw_write,
    input logic [1:0] res_src,
    input logic rr_valid_q,
    input logic [1:0] pin_latch_q,
    input logic [1:0] pin_rec_push,
    input logic [1:0] pin_rec_in_ready,
    input logic [1:0] pin_take,
    input logic [1:0] pin_arm,
    input logic kc_pin_room,
    input logic lines_down_q,
    input logic lines_fire,
    input logic [1:0] pin_new,
    input logic [31:0] kill_evt_data,
    input logic [2:0] evt_push,
    input logic [2:0] evt_held,
    input logic [2:0] evt_full,
    input logic [2:0] evt_in_pick,
    input logic rej_evt_set,
    input logic rej_evt_full,
    input logic rej_evt_pick,
    input logic res_new_kill,
    input logic [7:0] res_cause,
    input logic [1:0] head_src,
    input logic head_valid,
    input logic [2:0] inst_rec_in_ready
);

  localparam logic [1:0] SCOPE_INST = 2'd3;
  localparam logic [7:0] CAUSE_APB = 8'd1;
  localparam logic [7:0] CAUSE_PIN0 = 8'd2;
  localparam logic [7:0] CAUSE_PIN1 = 8'd3;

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
        kc_evt_valid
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

  a_rej_record_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) rej_push |-> rej_q_in_ready);

  // the order spacing lets every counted reject enter the engine at once,
  // which keeps each reject-rate kill within 8 edges of its decision point
  a_rej_never_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rej_dec_wait);

  a_rej_decision_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) rej_dec_wait |-> rej_dec_q_ready);

  // the count of the probed client's pending rejects never saturates
  a_rej_pend_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !rej_pend_full);

  // a second rearm write never waits long for the reject-rate answer
  a_rej_answer_live :
  assert property (@(posedge clk) disable iff (!rst_n) not (rej_answer_wait [* 40]));

  // a fast reject is judged at stage 5 and a slow one at stage 6, never both
  // in one cycle
  a_rej_one_judge :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rej_stage_q[5] && !rej_slow_q[5] && rej_stage_q[6] && rej_slow_q[6]));

  // a slow reject reaches stage 5 only after a reject of its client was
  // judged while it was at stages 0 to 4, whose level it carries
  a_rej_slow_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rej_stage_q[5] && rej_slow_q[5]) |->
      (($past(rej_judge_hit, 1) && ($past(rej_judge_client, 1) == rej_slow_client)) ||
       ($past(rej_judge_hit, 2) && ($past(rej_judge_client, 2) == rej_slow_client)) ||
       ($past(rej_judge_hit, 3) && ($past(rej_judge_client, 3) == rej_slow_client)) ||
       ($past(rej_judge_hit, 4) && ($past(rej_judge_client, 4) == rej_slow_client)) ||
       ($past(rej_judge_hit, 5) && ($past(rej_judge_client, 5) == rej_slow_client))));

  a_pin_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) (pin_rec_push & ~pin_rec_in_ready) == '0);

  a_slot_free_on_push :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_push & ~slot_free) == '0);

  a_no_kill_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sys_ready |-> !kc_mc_valid && !kc_kill_global && (kc_kill_client == '0) &&
      (kc_kill_chan == '0));

  // apb commands come at least two cycles apart and never meet the reset kill
  a_cmd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid) |=> !(ctl_kill_valid || ctl_rearm_valid));

  a_cmd_is_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid) |-> ctl_apb_write);

  a_reset_kill_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_kill |-> !ctl_kill_valid && !ctl_rearm_valid);

  a_one_query :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_kq_req |-> !query_open);

  // map op queue: the ops staged in a cycle always fit
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) int'(map_fill) <= Q_DEPTH);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(q_count) <= Q_DEPTH);

  a_pin_src :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_write |-> (res_src != 2'd3));

  // a pin latches at the edge after it arms, whatever the queues hold
  a_pin0_take :
  assert property (@(posedge clk) disable iff (!rst_n) pin_arm[0] |=> pin_take[0]);

  a_pin1_take :
  assert property (@(posedge clk) disable iff (!rst_n) pin_arm[1] |=> pin_take[1]);

  // a new scalar latch of a pin is reported by its kill event within four
  // cycles, whatever m_me and the record queues hold
  a_pin0_evt_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pin_take[0] && pin_new[0]) |-> ##[1:4] (kc_evt_valid[0] &&
      (kill_evt_data[31:24] == CAUSE_PIN0) && (kill_evt_data[17:16] != SCOPE_INST)));

  a_pin1_evt_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pin_take[1] && pin_new[1]) |-> ##[1:4] (kc_evt_valid[0] &&
      (kill_evt_data[31:24] == CAUSE_PIN1) && (kill_evt_data[17:16] != SCOPE_INST)));

  // a new instrument kill is reported by its kill event within four cycles
  // of its map result, whatever m_me and the record queues hold
  a_inst_evt_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_new_kill && (res_cause == CAUSE_APB)) |-> ##[1:4] (kc_evt_valid[0] &&
      (kill_evt_data[31:24] == CAUSE_APB) && (kill_evt_data[17:16] == SCOPE_INST)));

  a_pin0_inst_evt_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_new_kill && (res_cause == CAUSE_PIN0)) |-> ##[1:4] (kc_evt_valid[0] &&
      (kill_evt_data[31:24] == CAUSE_PIN0) && (kill_evt_data[17:16] == SCOPE_INST)));

  a_pin1_inst_evt_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_new_kill && (res_cause == CAUSE_PIN1)) |-> ##[1:4] (kc_evt_valid[0] &&
      (kill_evt_data[31:24] == CAUSE_PIN1) && (kill_evt_data[17:16] == SCOPE_INST)));

  // the map queue head never waits for room in its instrument record queue
  a_inst_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid && (head_src != 2'd3)) |-> inst_rec_in_ready[head_src]);

  c_inst_rec_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_new_kill && (inst_rec_in_ready != 3'b111));

  // a kill event never meets a full queue of its input
  a_pin_evt_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_push & evt_full & ~evt_in_pick) == '0);

  a_rej_evt_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rej_evt_set |-> !rej_evt_full || rej_evt_pick);

  c_pin_evt_held :
  cover property (@(posedge clk) disable iff (!rst_n) evt_held != '0);

  c_evt_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) evt_full != '0);

  c_rej_evt_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) rej_evt_full);

  // a pin map write passes only with room for what the pin may latch
  c_pin_room_low :
  cover property (@(posedge clk) disable iff (!rst_n) !kc_pin_room && (pin_latch_q != 2'b00));

  // the all-lines-down kill latches at the edge after its condition is seen
  a_lines_latch :
  assert property (@(posedge clk) disable iff (!rst_n) lines_fire |=> kc_kill_global);

  // a kill bit only falls with an accepted rearm
  a_global_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(kc_kill_global) |-> kc_evt_valid[1]);

  a_client_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ((($past(
      kc_kill_client
  ) & ~kc_kill_client) != '0) || (($past(
      kc_kill_chan
  ) & ~kc_kill_chan) != '0)) |-> kc_evt_valid[1]);

  a_rearm_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(kc_evt_valid[1] && kc_evt_valid[2]));

  c_slot_waits :
  cover property (@(posedge clk) disable iff (!rst_n) (~slot_free[N_SLOT-1:2] != '0) && !mc_in_valid);

  c_result_waits :
  cover property (@(posedge clk) disable iff (!rst_n) rr_valid_q);

  c_read_blocks_queue :
  cover property (@(posedge clk) disable iff (!rst_n) rp_kc_rd_valid && (q_count != '0));

  c_lines_down :
  cover property (@(posedge clk) disable iff (!rst_n) lines_down_q);

  c_reject_kill :
  cover property (@(posedge clk) disable iff (!rst_n) rej_push);

  c_reject_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) rej_stage_q[1] && (rej_stage_q[5:2] != '0));

  c_rearm_answer_late :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_rearm_valid && !rej_answer_wait &&
                  (rej_stage_q != '0));

  c_reject_slow :
  cover property (@(posedge clk) disable iff (!rst_n) rej_stage_q[6] && rej_slow_q[6]);

endmodule
