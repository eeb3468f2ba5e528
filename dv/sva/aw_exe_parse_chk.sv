module aw_exe_parse_chk (
    input logic clk,
    input logic rst_n,
    input logic sys_ready,
    input logic s_exe_tready,
    input logic ep_rel_valid,
    input logic ep_bad_valid,
    input logic bad_evt_in_ready,
    input logic ex_refuse_valid,
    input logic rp_evt_valid
);

  a_ready_when_initialized :
  assert property (@(posedge clk) disable iff (!rst_n) s_exe_tready == sys_ready);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(ep_rel_valid && ep_bad_valid));

  // a well-formed report is four beats, so releases are four cycles apart
  a_release_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ep_rel_valid |=> !ep_rel_valid [* 3]);

  a_event_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) ep_bad_valid |-> bad_evt_in_ready);

  a_refusal_logged :
  assert property (@(posedge clk) disable iff (!rst_n) ex_refuse_valid |=> rp_evt_valid);

  c_refusal_and_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) ex_refuse_valid && ep_bad_valid);

endmodule
