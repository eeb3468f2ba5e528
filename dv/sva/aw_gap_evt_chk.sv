module aw_gap_evt_chk #(
    parameter int HOLE_CNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] arb_line_down_pulse,
    input logic [2:0] arb_line_up_pulse,
    input logic [5:0] line_pend,
    input logic h2_valid,
    input logic hq_in_ready,
    input logic [HOLE_CNT_W:0] hole_held,
    input logic arb_hole_valid,
    input logic seq_hole_valid
);

  `include "aw_defs.vh"

  // the hole queue never loses an event
  a_hole_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) h2_valid |-> hq_in_ready);

  a_hole_held :
  assert property (@(posedge clk) disable iff (!rst_n) hole_held <= (HOLE_CNT_W + 1)'(AW_GAP_HOLE_DEPTH));

  a_arb_hole_out :
  assert property (@(posedge clk) disable iff (!rst_n) arb_hole_valid |=> seq_hole_valid);

  // a line change is never merged with one still waiting
  a_line_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({arb_line_up_pulse, arb_line_down_pulse} & line_pend) == '0);

endmodule
