module aw_kill_gate_chk (
    input logic clk,
    input logic rst_n,
    input logic kc_kill_global,
    input logic [63:0] kc_kill_client,
    input logic kc_rp_inst_kill,
    input logic rp_dec_valid,
    input logic rp_dec_accept,
    input logic [5:0] rp_dec_client
);

  // the scalar scopes are sampled two cycles before the decision output, the
  // instrument's map read one cycle before
  a_no_accept_global :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rp_dec_valid && rp_dec_accept) |-> !$past(kc_kill_global, 2));

  a_no_accept_client :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rp_dec_valid && rp_dec_accept) |-> !$past(kc_kill_client, 2)[rp_dec_client]);

  a_no_accept_inst :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rp_dec_valid && rp_dec_accept) |-> !$past(kc_rp_inst_kill));

endmodule
