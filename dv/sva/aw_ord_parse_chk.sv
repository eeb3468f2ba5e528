module aw_ord_parse_chk (
    input logic clk,
    input logic rst_n,
    input logic sys_ready,
    input logic s_tvalid,
    input logic s_tready,
    input logic s_tlast,
    input logic bad_length,
    input logic rp_ord_room,
    input logic rp_hold_slot,
    input logic skip_now,
    input logic op_ord_valid,
    input logic op_ord_malformed
);

  logic take_last;
  assign take_last = s_tvalid && s_tready && s_tlast;

  // history for the $past terms below
  int unsigned warm;
  logic history;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= 0;
    else if (warm < 4) warm <= warm + 1;
  end
  assign history = (warm >= 3);

  // ingress handshake
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_tready));

  a_no_take_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (s_tvalid && s_tready) |-> sys_ready);

  a_room_throttles :
  assert property (@(posedge clk) disable iff (!rst_n) !rp_ord_room |=> !s_tready);

  // spacing after a frame of the wrong length and for a skipped slot
  a_short_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bad_length |=> !s_tready [* 7]);

  a_skip_hold :
  assert property (@(posedge clk) disable iff (!rst_n) skip_now |=> !s_tready [* 8]);

  // one record per frame, well-formed records at least 8 cycles apart
  a_record_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n) take_last |-> ##2 op_ord_valid);

  a_record_needs_last :
  assert property (@(posedge clk) disable iff (!rst_n || !history) op_ord_valid |-> $past(
      take_last, 2
  ));

  a_wellformed_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_ord_valid && !op_ord_malformed) |=> !(op_ord_valid && !op_ord_malformed) [* 7]);

  a_record_known :
  assert property (@(posedge clk) disable iff (!rst_n) op_ord_valid |-> !$isunknown(
      op_ord_malformed
  ));

  c_short_hold :
  cover property (@(posedge clk) disable iff (!rst_n) bad_length);

  c_skip :
  cover property (@(posedge clk) disable iff (!rst_n) skip_now);

  c_hold_request :
  cover property (@(posedge clk) disable iff (!rst_n) rp_hold_slot);

endmodule
