module aw_feed_arb_look_chk #(
    parameter int META_W = 111
) (
    input logic clk,
    input logic rst_n,
    input logic v_s8,
    input logic hit_s8,
    input logic [META_W-1:0] meta_s7,
    input logic [4:0] c_s8,
    input logic [31:0] sess_s8,
    input logic [63:0] s_s8,
    input logic [7:0] gen_s8
);

  // a ring hit needs held state and every field to match
  a_hit_fields :
  assert property (@(posedge clk) disable iff (!rst_n) (v_s8 && hit_s8) |-> ($past(
      meta_s7[0]
  ) && ($past(
      meta_s7[6:2]
  ) == c_s8) && ($past(
      meta_s7[38:7]
  ) == sess_s8) && ($past(
      meta_s7[102:39]
  ) == s_s8) && ($past(
      meta_s7[110:103]
  ) == gen_s8)));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) v_s8 |-> !$isunknown(hit_s8));

endmodule
