module aw_feed_arb_claim_chk (
    input logic clk,
    input logic rst_n,
    input logic [31:0] cv_jump_a,
    input logic [31:0] cv_jump_b,
    input logic [31:0] cv_sess_a,
    input logic [31:0] cv_sess_b,
    input logic clear,
    input logic keep_sess,
    input logic accept,
    input logic new_sess,
    input logic confirm,
    input logic accept_drop,
    input logic chain_low,
    input logic [63:0] accept_seq,
    input logic [63:0] pkt_seq,
    input logic [63:0] other_seq,
    input logic [63:0] own_seq,
    input logic [63:0] other_low,
    input logic [63:0] own_low,
    input logic cut_own,
    input logic own_claim,
    input logic [11:0] own_run,
    input logic replace,
    input logic lift,
    input logic [11:0] lift_depth,
    input logic [63:0] own_time,
    input logic [31:0] line_timeout,
    input logic succ_last,
    input logic timed_out,
    input logic e_gap,
    input logic other_claim,
    input logic [11:0] other_run,
    input logic [3:0] cv,
    input logic [47:0] depth,
    input logic [47:0] run,
    input logic contra,
    input logic line_b,
    input logic restart,
    input logic own_quiet,
    input logic own_contra,
    input logic other_contra,
    input logic quiet_other,
    input logic feed_pkt,
    input logic [3:0] left,
    input logic [3:0] first,
    input logic [255:0] claim_time,
    input logic [63:0] pkt_time,
    input logic ev_en,
    input logic [2:0] ev_code,
    input logic [63:0] ev_time
);

  `include "aw_defs.vh"

  // session claims fall only at a resync, so a contradicted claim stays
  // until a new claim replaces it, and jump claims also at a judged feed
  // packet once E + 1024 has passed them
  a_clear_only_resync :
  assert property (@(posedge clk) disable iff (!rst_n) (|((~cv_sess_a & $past(
      cv_sess_a
  )) | (~cv_sess_b & $past(
      cv_sess_b
  )))) |-> $past(
      clear
  ));

  a_jump_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (|((~cv_jump_a & $past(
      cv_jump_a
  )) | (~cv_jump_b & $past(
      cv_jump_b
  )))) |-> $past(
      clear || feed_pkt
  ));

  // a contradicted claim is never confirmed
  a_contra_no_confirm :
  assert property (@(posedge clk) disable iff (!rst_n) confirm |-> !other_contra);

  // a contradicted claim is accepted only by the other line
  a_contra_no_own_accept :
  assert property (@(posedge clk) disable iff (!rst_n) (accept && !confirm) |-> !own_contra);

  // a silent line's claims are quieted only by a judged feed packet
  a_stale_on_feed :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_other |-> (feed_pkt && !clear));

  // a resync clears the session claims only when it accepts one of them
  a_sess_clear_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> (keep_sess == !(accept && new_sess)));

  // every other resync leaves them standing
  a_keep_sess :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clear && keep_sess) |=> ((cv_sess_a == $past(cv_sess_a)) && (cv_sess_b == $past(cv_sess_b))));

  // a confirming packet lies at or above the other line's claim, and the
  // channel resyncs at that claim's lowest packet, at the higher of the two
  // lowest packets where the own line's lower claim's run falls short, or at
  // the lower of the two where that run reaches or the own claim lies above
  logic own_above;
  logic [63:0] low_min;
  assign own_above = own_claim && (own_seq > other_seq);
  assign low_min = (own_low < other_low) ? own_low : other_low;

  a_confirm_from_above :
  assert property (@(posedge clk) disable iff (!rst_n) confirm |-> (pkt_seq >= other_seq));

  a_confirm_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      confirm |-> (chain_low ? (accept_seq == low_min) :
      (cut_own ? ((accept_seq == own_low) && (own_low >= other_low)) :
      (own_above ? (accept_seq == low_min) : (accept_seq == other_low)))));

  // the span from a lowest packet to the top of its claim's run never
  // exceeds 3,072
  logic [3:0] span_ok;
  logic [3:0] low_ok;
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      span_ok[q] = !cv[q] || ((13'(depth[q*12+:12]) + 13'(run[q*12+:12])) <= 13'(AW_CLAIM_RUN_MAX));
    end
    low_ok[0] = (own_low <= own_seq) && (own_seq - own_low < 64'(AW_CLAIM_RUN_MAX));
    low_ok[1] = (other_low <= other_seq) && (other_seq - other_low < 64'(AW_CLAIM_RUN_MAX));
    low_ok[3:2] = 2'b11;
  end

  a_span_cap :
  assert property (@(posedge clk) disable iff (!rst_n) &span_ok);

  a_low_near :
  assert property (@(posedge clk) disable iff (!rst_n) &low_ok);

  // a chained claim lies at or below the other line's claim
  a_chain_below :
  assert property (@(posedge clk) disable iff (!rst_n) chain_low |-> (own_seq <= other_seq));

  // a confirming packet is dropped only when it lies above the claimed
  // sequence, so the copy at the claim itself is still applied
  a_confirm_drop_above :
  assert property (@(posedge clk) disable iff (!rst_n)
      (confirm && accept_drop) |-> (pkt_seq > other_seq));

  // a claim accepted by its own line resyncs at its lowest packet, or at the
  // lower of that and the lowest packet of the other line's claim above it,
  // or at or below it when that claim's run reaches it, and only at a packet
  // at or above the claim
  logic other_lends;
  assign other_lends = other_claim &&
      ((other_seq > own_seq) || (own_seq - other_seq <= 64'(other_run)));

  a_own_accept_at_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && !confirm) |->
      ((accept_seq == (other_lends ? low_min : own_low)) && (pkt_seq >= own_seq)));

  // a contradicted claim no older than the line timeout hands its lowest
  // packet to the claim that replaces it only from above that lowest packet,
  // less than 1,024 from the claim and within the span
  logic own_young;
  logic own_near;
  assign own_young = (pkt_time - own_time) <= 64'(line_timeout);
  assign own_near = (pkt_seq >= own_seq) ? (pkt_seq - own_seq < 64'd1024) : (own_seq - pkt_seq < 64'd1024);

  a_lift_from_above :
  assert property (@(posedge clk) disable iff (!rst_n)
      lift |-> (own_claim && own_contra && own_young && own_near && (pkt_seq > own_low) &&
      (pkt_seq - own_low < 64'(AW_CLAIM_RUN_MAX)) && (64'(lift_depth) == pkt_seq - own_low)));

  // such a replacement always keeps the lowest packet
  a_lift_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (replace && own_claim && own_contra && own_young && own_near && (pkt_seq > own_low) &&
      (pkt_seq - own_low < 64'(AW_CLAIM_RUN_MAX))) |-> lift);

  // with the other line down, the successor count accepts a jump claim only
  // while no packet is missing at E; ageing alone accepts while one is
  a_succ_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && !confirm && e_gap && !new_sess) |-> (timed_out && !succ_last));

  // no acceptance resyncs above its accepting packet, so that packet is
  // never dropped as a duplicate
  a_accept_not_above :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (accept_seq <= pkt_seq));

  // the watchdog hears a clear only when no claim is left standing, and an
  // open names exactly one claim left as the oldest
  a_clear_none_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && (ev_code == AW_HEV_CLAIM_CLEAR)) |-> (left == 4'd0));

  a_open_one_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && (ev_code == AW_HEV_CLAIM_OPEN) && (left != 4'd0)) |-> $onehot(first & left));

  // claims are made in ingress-time order, so the one made first is the
  // oldest unless ptp_time stepped back past a standing claim
  logic [3:0] not_older;
  logic [3:0] from_past;
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      not_older[q] = !left[q] || (ev_time <= claim_time[q*64+:64]);
      from_past[q] = !left[q] || (claim_time[q*64+:64] <= pkt_time);
    end
  end

  a_open_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && (ev_code == AW_HEV_CLAIM_OPEN) && (left != 4'd0) && (&from_past)) |-> (&not_older));

  a_open_new_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && restart && (left == 4'd0)) |-> (ev_time == pkt_time));

  a_open_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_en && (own_quiet || quiet_other) && !restart) |->
      ((ev_code == AW_HEV_CLAIM_OPEN) == (left != 4'd0)));

endmodule
