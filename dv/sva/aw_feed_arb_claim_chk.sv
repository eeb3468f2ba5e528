module aw_feed_arb_claim_chk (
    input logic clk,
    input logic rst_n,
    input logic [31:0] cv_a,
    input logic [31:0] cv_b,
    input logic clear,
    input logic contra,
    input logic line_b,
    input logic restart,
    input logic own_clear,
    input logic other_claim,
    input logic [63:0] other_time,
    input logic [63:0] pkt_time,
    input logic ev_en,
    input logic [2:0] ev_code,
    input logic [63:0] ev_time
);

  `include "aw_defs.vh"

  // a line's claim falls only at a resync or at a packet of that line
  a_clear_own_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|(~cv_a & $past(
      cv_a
  ))) |-> $past(
      clear || (contra && !line_b)
  ));

  a_clear_own_b :
  assert property (@(posedge clk) disable iff (!rst_n) (|(~cv_b & $past(
      cv_b
  ))) |-> $past(
      clear || (contra && line_b)
  ));

  // the watchdog hears a clear only when no claim is left standing
  a_clear_none_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && (ev_code == AW_HEV_CLAIM_CLEAR)) |-> (clear || (own_clear && !other_claim)));

  // an open carries the oldest standing claim's time
  a_open_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && (ev_code == AW_HEV_CLAIM_OPEN) && other_claim) |-> (ev_time <= other_time));

  a_open_new_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && (ev_code == AW_HEV_CLAIM_OPEN) && restart) |-> (ev_time <= pkt_time));

  a_open_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && own_clear) |-> ((ev_code == AW_HEV_CLAIM_OPEN) == other_claim));

endmodule
