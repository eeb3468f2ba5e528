module aw_msg_dec_chk #(
    parameter int N_CHAN = 32,
    parameter int CHAN_W = 5,
    parameter int MCNT_W = 6,
    parameter int OP_W = 3,
    parameter int INST_ID_W = 16,
    parameter int MQ_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [N_CHAN-1:0] pb_chan_ready,
    input logic dec_pop_valid,
    input logic pb_pop_ready,
    input logic [CHAN_W-1:0] dec_pop_chan,
    input logic pb_cell_valid,
    input logic dec_cell_ready,
    input logic pb_cell_first,
    input logic pb_cell_last,
    input logic [CHAN_W-1:0] pb_cell_chan,
    input logic [MCNT_W-1:0] pb_cell_mcnt,
    input logic dec_op_valid,
    input logic tbl_op_ready,
    input logic [OP_W-1:0] dec_op_type,
    input logic [INST_ID_W-1:0] dec_op_inst,
    input logic [7:0] dec_op_status,
    input logic [63:0] dec_op_seq,
    input logic dec_op_last,
    input logic [MQ_COUNT_W-1:0] dec_mq_count_q
);

  // message queue and op register
  localparam int MQ_DEPTH = 4;
  localparam int MAX_OPEN_LASTS = MQ_DEPTH + 1;

  // the receiver drops a frame whose quote, status or snapshot carries a
  // trading status above 1, so every such op is trading or halted
  logic status_op;
  assign status_op = (dec_op_type == 3'd1) || (dec_op_type == 3'd2) || (dec_op_type == 3'd3);

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_op_valid && tbl_op_ready && status_op) |-> (dec_op_status[7:1] == 7'd0))
  else
    $error(
        "aw_msg_dec_chk: op type %0d carries trading status %0d",
        $sampled(dec_op_type),
        $sampled(dec_op_status)
    );

  logic [CHAN_W-1:0] pops_open[$];
  int unsigned packets_open;

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dec_pop_valid, dec_cell_ready, dec_op_valid}
  ));

  // pop handshake: held while its channel stays ready, withdrawn when not
  logic pop_fire;
  assign pop_fire = dec_pop_valid && pb_pop_ready && pb_chan_ready[dec_pop_chan];

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_pop_valid && !pb_pop_ready && pb_chan_ready[dec_pop_chan]) |=> dec_pop_valid && $stable(
      dec_pop_chan
  ));

  a_pop_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_pop_valid && !pb_chan_ready[dec_pop_chan]) |=> !(dec_pop_valid && $stable(
      dec_pop_chan
  )));

  // the pick beside a pop never repeats its channel, whose registered ready
  // has not yet fallen
  a_pop_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |=> !(dec_pop_valid && $stable(
      dec_pop_chan
  )));

  // packets stream back in pop order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pops_open.delete();
      packets_open <= 0;
    end else begin
      if (pb_cell_valid && dec_cell_ready && pb_cell_first) begin
        a_cell_in_pop_order :
        assert ((pops_open.size() != 0) && (pb_cell_chan == pops_open[0]))
        else $error("aw_msg_dec_chk: first cell of channel %0d out of pop order", pb_cell_chan);
      end
      if (pb_cell_valid && dec_cell_ready && pb_cell_last && (pops_open.size() != 0)) begin
        void'(pops_open.pop_front());
      end
      if (pop_fire) begin
        pops_open.push_back(dec_pop_chan);
      end
      packets_open <= packets_open + int'(pb_cell_valid && dec_cell_ready && pb_cell_last) -
          int'(dec_op_valid && tbl_op_ready && dec_op_last);
    end
  end

  a_cells_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pb_cell_valid |-> (pops_open.size() != 0));

  // cell count agrees with the message count
  a_cell_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pb_cell_valid && pb_cell_first && pb_cell_last) |-> (pb_cell_mcnt <= 2));

  // op handshake
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_op_valid && !tbl_op_ready) |=> dec_op_valid &&
      $stable(
      {dec_op_type, dec_op_inst, dec_op_seq, dec_op_last}
  ));

  // queue room for a whole cell
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dec_mq_count_q <= MQ_COUNT_W'(MQ_DEPTH));

  a_cell_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pb_cell_valid && dec_cell_ready) |-> (dec_mq_count_q <= MQ_COUNT_W'(MQ_DEPTH - 2)));

  // every packet ends in one op marked last
  a_last_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n) packets_open <= MAX_OPEN_LASTS);

  a_last_after_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_op_valid && tbl_op_ready && dec_op_last) |-> (packets_open != 0));

  c_pop_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) pop_fire ##2 pop_fire);

  c_pop_wait :
  cover property (@(posedge clk) disable iff (!rst_n) dec_pop_valid && !pb_pop_ready);

  c_pop_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) dec_pop_valid && !pb_chan_ready[dec_pop_chan]);

  c_op_stall :
  cover property (@(posedge clk) disable iff (!rst_n) dec_op_valid && !tbl_op_ready);

endmodule
