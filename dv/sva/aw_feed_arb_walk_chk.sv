module aw_feed_arb_walk_chk #(
    parameter int META_W = 111
) (
    input logic clk,
    input logic rst_n,
    input logic issue,
    input logic v_w5,
    input logic hit_w5,
    input logic done,
    input logic retry,
    input logic [1:0] state_q,
    input logic [1:0] in_flight,
    input logic [4:0] chan_q,
    input logic [63:0] seq_w5,
    input logic [META_W-1:0] meta_w4,
    input logic [31:0] wk_ch_sess,
    input logic [7:0] wk_ch_gen
);

  localparam logic [1:0] ST_RUN = 2'd3;

  // an advance hit needs held state and every field to match
  a_hit_fields :
  assert property (@(posedge clk) disable iff (!rst_n) (v_w5 && hit_w5) |-> ($past(
      meta_w4[0]
  ) && ($past(
      meta_w4[6:2]
  ) == chan_q) && ($past(
      meta_w4[38:7]
  ) == $past(
      wk_ch_sess
  )) && ($past(
      meta_w4[102:39]
  ) == seq_w5) && ($past(
      meta_w4[110:103]
  ) == $past(
      wk_ch_gen
  ))));

  // issue only while running, never with a decision in the same cycle
  a_issue_running :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (state_q == ST_RUN) && !v_w5);

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 2'd3);

  // consecutive decisions are consecutive sequences
  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_w5 && hit_w5 && !done) ##2 v_w5 |-> (seq_w5 == $past(
      seq_w5, 2
  ) + 64'd1));

  a_done_or_retry :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && retry));

endmodule
