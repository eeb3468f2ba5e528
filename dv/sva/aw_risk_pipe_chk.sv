module aw_risk_pipe_chk (
    input logic clk,
    input logic rst_n,
    input logic sys_ready,
    input logic op_ord_valid,
    input logic op_ord_malformed,
    input logic rp_tbl_rd_valid,
    input logic rp_kc_rd_valid,
    input logic rp_dec_valid,
    input logic rp_dec_accept,
    input logic [7:0] rp_dec_reason,
    input logic kc_mc_valid,
    input logic rp_mc_ready,
    input logic rp_hold_slot,
    input logic order_me_push,
    input logic me_in_valid,
    input logic me_in_ready,
    input logic ses_in_valid,
    input logic ses_in_ready,
    input logic m_me_tvalid,
    input logic m_ses_tvalid
);

  // history for the $past terms below
  int unsigned warm;
  logic history;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= 0;
    else if (warm < 16) warm <= warm + 1;
  end
  assign history = (warm >= 14);

  // reads at their fixed edges, only for well-formed orders
  a_table_read_edge :
  assert property (@(posedge clk) disable iff (!rst_n || !history) rp_tbl_rd_valid == ($past(
      op_ord_valid, 2
  ) && !$past(
      op_ord_malformed, 2
  )));

  a_kill_read_edge :
  assert property (@(posedge clk) disable iff (!rst_n || !history) rp_kc_rd_valid == $past(
      rp_tbl_rd_valid, 6
  ));

  // one decision per order, twelve cycles after its record
  a_decision_edge :
  assert property (@(posedge clk) disable iff (!rst_n || !history) rp_dec_valid == $past(
      op_ord_valid, 12
  ));

  a_decision_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_dec_valid |-> (rp_dec_accept == (rp_dec_reason == 8'd0)) && (rp_dec_reason <= 8'd12));

  // message queues never overflow, an order and a mass-cancel never meet
  a_me_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) me_in_valid |-> me_in_ready);

  a_ses_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ses_in_valid |-> ses_in_ready);

  a_mc_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(order_me_push && kc_mc_valid && rp_mc_ready));

  a_mc_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rp_mc_ready |-> sys_ready);

  // a slot is asked for only while a mass-cancel waits, and asked for again
  // every cycle once a mass-cancel has waited long
  a_hold_needs_mc :
  assert property (@(posedge clk) disable iff (!rst_n) rp_hold_slot |-> $past(kc_mc_valid));

  a_hold_retried :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kc_mc_valid && !rp_mc_ready) [* 40] |-> rp_hold_slot);

  a_quiet_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !sys_ready |-> !m_me_tvalid && !m_ses_tvalid);

  c_mc_taken :
  cover property (@(posedge clk) disable iff (!rst_n) kc_mc_valid && rp_mc_ready);

  c_mc_waits :
  cover property (@(posedge clk) disable iff (!rst_n) kc_mc_valid && !rp_mc_ready);

endmodule
