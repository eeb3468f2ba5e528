module aw_feed_seq_chk #(
    parameter int BUF_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic seq_init_done,
    input logic seq_lop_valid,
    input logic pb_lop_ready,
    input logic [3:0] seq_lop_code,
    input logic [$clog2(BUF_CELLS)-1:0] seq_lop_pkt,
    input logic [4:0] seq_lop_chan,
    input logic [3:0] seq_lop_epoch,
    input logic [2:0] seq_lop_slot,
    input logic [2:0] seq_line_up,
    input logic [2:0] arb_line_down_pulse,
    input logic [2:0] arb_line_up_pulse,
    input logic [1:0] seq_ev_valid,
    input logic arb_lop_valid,
    input logic rec_lop_ready,
    input logic [250+$clog2(BUF_CELLS):0] arb_lop_data
);

  localparam logic [3:0] LOP_APPLY = 4'd2;
  localparam logic [3:0] LOP_MOVE_HELD = 4'd3;
  localparam logic [3:0] LOP_GAP_APPEND = 4'd6;

  // list op ports: held until taken
  a_lop_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_lop_valid && !pb_lop_ready) |=> seq_lop_valid);

  a_lop_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_lop_valid && !pb_lop_ready) |=> $stable(
      {seq_lop_code, seq_lop_pkt, seq_lop_chan, seq_lop_epoch, seq_lop_slot}
  ));

  a_lop_known :
  assert property (@(posedge clk) disable iff (!rst_n) seq_lop_valid |-> !$isunknown(
      {seq_lop_code, seq_lop_pkt, seq_lop_chan, seq_lop_epoch}
  ));

  a_arb_lop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_lop_valid && !rec_lop_ready) |=> (arb_lop_valid && $stable(
      arb_lop_data
  )));

  // nothing before init, and init stays done
  a_idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_init_done |-> (!seq_lop_valid && seq_ev_valid == 2'b00));

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) seq_init_done |=> seq_init_done);

  // only apply-queue and gap-list entries carry an epoch
  a_epoch_only_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_lop_valid && (seq_lop_code != LOP_APPLY) && (seq_lop_code != LOP_MOVE_HELD) &&
      (seq_lop_code != LOP_GAP_APPEND)) |-> (seq_lop_epoch == 4'd0));

  // each line pulse matches a change of seq_line_up
  a_line_pulse_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {arb_line_down_pulse, arb_line_up_pulse}
  ) <= 1);

  a_line_up_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_line_up & ~$past(
      seq_line_up
  )) == arb_line_up_pulse);

  a_line_down_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      seq_line_up
  ) & ~seq_line_up) == arb_line_down_pulse);

endmodule
