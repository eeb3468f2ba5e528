module aw_credit_limit_chk (
    input logic clk,
    input logic rst_n,
    input logic [4095:0] cfg_limit,
    input logic ord_valid_s6,
    input logic [5:0] ord_client_s6,
    input logic ord_commit,
    input logic ex_bad_s12,
    input logic res_due,
    input logic res_write,
    input logic [5:0] res_client,
    input logic [63:0] res_value,
    input logic [63:0] res_read,
    input logic rel_write,
    input logic [63:0] rel_value,
    input logic [63:0] expo_at_rel
);

  logic [63:0] limit_s6;

  assign limit_s6 = cfg_limit[ord_client_s6*64+:64];

  // the pipeline's side: an order is committed only at its decision, when
  // its exposure check passed
  a_commit_checked :
  assert property (@(posedge clk) disable iff (!rst_n) ord_commit |-> (res_due && !ex_bad_s12));

  // an accepted order's exposure stays within the limit sampled with it and
  // adds its notional without a carry out
  a_accept_client :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_write |-> (res_client == $past(ord_client_s6, 6)));

  a_accept_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_write |-> (res_value <= $past(limit_s6, 6)));

  a_accept_no_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_write |-> (res_value >= $past(res_read, 2)));

  // a release applied never takes the exposure below zero
  a_release_no_borrow :
  assert property (@(posedge clk) disable iff (!rst_n) rel_write |-> (rel_value <= expo_at_rel));

endmodule
