module aw_stale_wd_hole_chk #(
    parameter int N_SLOT = 32,
    parameter int EV_WAIT_LIMIT = 7
) (
    input logic clk,
    input logic rst_n,
    input logic op_s3,
    input logic [N_SLOT-1:0] hop_free_s3,
    input logic base_valid_s3,
    input logic [4:0] base_slot_s3,
    input logic [N_SLOT-1:0] s_valid,
    input logic [N_SLOT-1:0] s_open,
    input logic [N_SLOT-1:0] s_member,
    input logic [N_SLOT-1:0] hit,
    input logic [31:0] chan_busy,
    input logic ev_valid,
    input logic ev_ready,
    input logic [4:0] ev_chan
);

  // a head the output side has passed is a filled member
  a_popped_head_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_s3 |-> ((hop_free_s3 & ~(s_valid & ~s_open & s_member)) == '0));

  // the head is always a member of its own chain
  a_head_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_s3 && base_valid_s3) |-> (s_valid[base_slot_s3] && s_member[base_slot_s3]));

  // holes never overlap, so a fill hits at most one
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) op_s3 |-> $onehot0(hit));

  // the head event waits out at most a few advances and its channel's last
  // operation, which bounds every event's time in the queue
  a_event_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ev_valid && !ev_ready) [* EV_WAIT_LIMIT] |=> (ev_ready || !ev_valid));

  // an event is taken only when its channel has no operation in the way
  a_take_free_channel :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_valid && ev_ready) |-> !chan_busy[ev_chan]);

endmodule
