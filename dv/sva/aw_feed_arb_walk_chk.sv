module aw_feed_arb_walk_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] state_q,
    input logic [1:0] in_flight,
    input logic [10:0] wk_ch_r,
    input logic emit,
    input logic [10:0] dec,
    input logic issue
);

  localparam logic [1:0] ST_RUN = 2'd3;

  // a running walk always has positions left or reads in flight, so it ends
  a_run_has_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_RUN) |-> (wk_ch_r != 11'd0 || in_flight != 2'd0));

  // a step never takes more positions than are left
  a_step_within :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> (dec != 11'd0 && dec <= wk_ch_r));

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 2'd2);

  a_issue_running :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (state_q == ST_RUN));

endmodule
