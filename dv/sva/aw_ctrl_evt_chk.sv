module aw_ctrl_evt_chk #(
    parameter int N_PORT  = 9,
    parameter int IDX_W   = 10,
    parameter int DEPTH   = 1024,
    parameter int COUNT_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic [N_PORT-1:0] evt_valid,
    input logic [N_PORT-1:0] capture,
    input logic [N_PORT-1:0] port_valid,
    input logic [N_PORT-1:0] pick,
    input logic rec_valid,
    input logic rec_pop,
    input logic wr_valid_s1,
    input logic ring_write,
    input logic ring_drop,
    input logic [COUNT_W-1:0] count_q,
    input logic [IDX_W-1:0] wr_ptr_q,
    input logic [IDX_W-1:0] rd_ptr_q,
    input logic pop_q,
    input logic head_valid_q,
    input logic head_load_q,
    input logic reg_busy
);

  // drain: one event per cycle from a port that holds it
  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      pick
  ) && (rec_valid == (pick != 0)));

  a_pick_has_event :
  assert property (@(posedge clk) disable iff (!rst_n) (pick & ~port_valid) == 0);

  a_record_ends_on_pick :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> rec_valid);

  a_capture_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (capture & ~evt_valid) == 0);

  // ring bookkeeping
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= DEPTH);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (IDX_W'(wr_ptr_q - rd_ptr_q) == count_q[IDX_W-1:0]));

  a_write_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid_s1 == (ring_write || ring_drop) && !(ring_write && ring_drop));

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) ring_drop |-> (count_q == DEPTH) && !pop_q);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_q |-> (count_q != 0) && head_valid_q);

  // the oldest entry is shown whenever the ring holds one and no load is in flight
  a_head_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q != 0) |-> head_valid_q || head_load_q);

  a_head_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count_q == 0) |-> !head_valid_q);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) head_load_q |-> reg_busy);

  c_all_ports :
  cover property (@(posedge clk) disable iff (!rst_n) &evt_valid);
  c_capture_lost :
  cover property (@(posedge clk) disable iff (!rst_n) (capture != evt_valid));
  c_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ring_drop);
  c_pop_with_write :
  cover property (@(posedge clk) disable iff (!rst_n) pop_q && ring_write);

endmodule
