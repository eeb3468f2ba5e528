module aw_credit_expo_chk (
    input logic clk,
    input logic rst_n,
    input logic [12:7] res_valid_q,
    input logic slot0_valid,
    input logic slot1_valid,
    input logic ep_rel_valid,
    input logic head_valid,
    input logic [2:0] head_age,
    input logic rel_go,
    input logic rel_write,
    input logic res_write,
    input logic rel_valid_s1,
    input logic rp_expo_valid,
    input logic [63:0] head_expo,
    input logic [63:0] expo_at_head,
    input logic [63:0] head_amount,
    input logic [63:0] amount_at_head,
    input logic pre_hit,
    input logic [63:0] res_expo,
    input logic [63:0] expo_at_res
);

  // well-formed orders are at least eight cycles apart, so two never share
  // the engine
  a_order_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid_q[7] |-> (res_valid_q[12:8] == '0));

  // a release due at or before an order's decision point is applied before the
  // order enters the engine (age 4 means due two edges after the entry)
  a_release_before_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_valid_q[10] && head_valid) |-> (head_age < 3'd4));

  // a release behind an order waits at most until the order's write, so its
  // age never saturates
  a_release_wait :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> (head_age < 3'd7));

  a_release_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (slot1_valid && ep_rel_valid) |-> rel_go);

  a_release_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) slot1_valid |-> slot0_valid);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(rel_write && res_write));

  a_release_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rel_go |-> !rel_valid_s1);

  a_readback_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rp_expo_valid |=> !rp_expo_valid);

  // exposures read a cycle early, with the write of that edge forwarded,
  // equal the array
  a_head_expo_current :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> (head_expo == expo_at_head));

  a_head_amount_current :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> (head_amount == amount_at_head));

  a_res_expo_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid_q[10] |-> (res_expo == expo_at_res));

  c_release_waits :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && !rel_go);

  c_release_and_order :
  cover property (@(posedge clk) disable iff (!rst_n) rel_go && res_valid_q[8]);

  c_release_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) pre_hit ##1 rel_go);

endmodule
