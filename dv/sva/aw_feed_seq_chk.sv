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
    input logic seq_line_down_evt,
    input logic seq_line_up_evt,
    input logic seq_ev_valid,
    input logic m_rtx_tvalid
);

  localparam logic [2:0] LOP_APPLY = 3'd2;
  localparam logic [2:0] LOP_MOVE_HELD = 3'd3;

  // list op port: held until taken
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

  // nothing before init, and init stays done
  a_idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_init_done |-> (!seq_lop_valid && !seq_ev_valid));

  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) seq_init_done |=> seq_init_done);

  // only apply-queue entries carry an epoch
  a_epoch_only_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_lop_valid && (seq_lop_code != LOP_APPLY) && (seq_lop_code != LOP_MOVE_HELD)) |->
      (seq_lop_epoch == 4'd0));

  // line events never meet, and each matches a change of seq_line_up
  a_line_evt_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_line_down_evt && seq_line_up_evt));

  a_line_up_evt :
  assert property (@(posedge clk) disable iff (!rst_n) seq_line_up_evt |-> ($countones(
      seq_line_up & ~$past(seq_line_up)
  ) == 1 && $countones(
      $past(seq_line_up) & ~seq_line_up
  ) == 0));

  a_line_down_evt :
  assert property (@(posedge clk) disable iff (!rst_n) seq_line_down_evt |-> ($countones(
      $past(seq_line_up) & ~seq_line_up
  ) == 1 && $countones(
      seq_line_up & ~$past(seq_line_up)
  ) == 0));

  a_line_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!seq_line_up_evt && !seq_line_down_evt) |-> (seq_line_up == $past(
      seq_line_up
  )));

  // no retransmission requests in this build
  a_rtx_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !m_rtx_tvalid);

endmodule
