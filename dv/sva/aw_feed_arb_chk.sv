module aw_feed_arb_chk (
    input logic clk,
    input logic rst_n,
    input logic odd,
    input logic op1_valid,
    input logic op2_valid,
    input logic wk_emit,
    input logic wq_push,
    input logic wq_in_ready,
    input logic ring_we,
    input logic wk_ring_re,
    input logic arb_ev_valid,
    input logic arb_hole_valid,
    input logic [31:0] blocked,
    input logic [31:0] walk_queued,
    input logic [31:0] owed,
    input logic [10:0] walk_left[32]
);

  // the judge pushes ops on odd cycles and the walk on even ones
  a_op_parity :
  assert property (@(posedge clk) disable iff (!rst_n) (op1_valid || op2_valid) |-> odd);

  a_walk_parity :
  assert property (@(posedge clk) disable iff (!rst_n) wk_emit |-> !odd);

  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) op2_valid |-> op1_valid);

  // a channel is queued for the walk at most once, so the queue never fills
  a_walk_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_in_ready);

  // intake writes the ring on even cycles and the walk reads it on odd ones
  a_ring_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(ring_we && wk_ring_re));

  a_ring_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n) ring_we |-> !odd);

  // one outcome and one hole event per cycle at most, on alternate cycles
  a_outcome_parity :
  assert property (@(posedge clk) disable iff (!rst_n) arb_ev_valid |-> odd);

  // a blocked channel always has a walk step or a mark still to come, which
  // clears the flag, and a walk count or a mark always has its walk queued
  logic [31:0] pending;
  always_comb begin
    for (int c = 0; c < 32; c++) pending[c] = (walk_left[c] != 11'd0) || owed[c];
  end

  a_blocked_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (blocked & ~pending) == 32'd0);

  a_pending_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~walk_queued) == 32'd0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {op1_valid, op2_valid, wk_emit, arb_ev_valid, arb_hole_valid}
  ));

endmodule
