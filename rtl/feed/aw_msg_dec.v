module aw_msg_dec (
    clk,
    rst_n,
    pb_chan_ready,
    dec_pop_valid,
    pb_pop_ready,
    dec_pop_chan,
    pb_cell_valid,
    dec_cell_ready,
    pb_cell_data,
    pb_cell_first,
    pb_cell_last,
    pb_cell_chan,
    pb_cell_seq,
    pb_cell_epoch,
    pb_cell_mcnt,
    dec_op_valid,
    tbl_op_ready,
    dec_op_type,
    dec_op_chan,
    dec_op_seq,
    dec_op_epoch,
    dec_op_inst,
    dec_op_status,
    dec_op_bid_px,
    dec_op_bid_qty,
    dec_op_ask_px,
    dec_op_ask_qty,
    dec_op_last
);

  `include "aw_defs.vh"

  // message queue entry: op fields with the packet fields of its cell
  localparam integer MQ_ASK_QTY_LSB = 0;
  localparam integer MQ_ASK_PX_LSB = MQ_ASK_QTY_LSB + AW_QTY_W;
  localparam integer MQ_BID_QTY_LSB = MQ_ASK_PX_LSB + AW_PRICE_W;
  localparam integer MQ_BID_PX_LSB = MQ_BID_QTY_LSB + AW_QTY_W;
  localparam integer MQ_STATUS_LSB = MQ_BID_PX_LSB + AW_PRICE_W;
  localparam integer MQ_INST_LSB = MQ_STATUS_LSB + AW_STATUS_W;
  localparam integer MQ_EPOCH_LSB = MQ_INST_LSB + AW_INST_ID_W;
  localparam integer MQ_SEQ_LSB = MQ_EPOCH_LSB + AW_EPOCH_W;
  localparam integer MQ_CHAN_LSB = MQ_SEQ_LSB + AW_SEQ_W;
  localparam integer MQ_TYPE_LSB = MQ_CHAN_LSB + AW_CHAN_W;
  localparam integer MQ_LAST = MQ_TYPE_LSB + AW_OP_W;
  localparam integer MQ_W = MQ_LAST + 1;

  // four slots give a registered cell ready that still takes one cell per
  // two cycles while the table drains one op per cycle.
  localparam integer MQ_DEPTH = 4;
  localparam integer MQ_PTR_W = 2;
  localparam integer MQ_COUNT_W = 3;
  localparam integer MQ_ROOM_INT = MQ_DEPTH - 2;
  localparam [MQ_COUNT_W-1:0] MQ_ROOM_FOR_CELL = MQ_ROOM_INT[MQ_COUNT_W-1:0];

  localparam integer CELL_IDX_W = AW_MCNT_W - 1;

  input wire clk;
  input wire rst_n;
  input wire [AW_N_CHAN-1:0] pb_chan_ready;
  output reg dec_pop_valid;
  input wire pb_pop_ready;
  output reg [AW_CHAN_W-1:0] dec_pop_chan;
  input wire pb_cell_valid;
  output reg dec_cell_ready;
  input wire [AW_CELL_BITS-1:0] pb_cell_data;
  input wire pb_cell_first;
  input wire pb_cell_last;
  input wire [AW_CHAN_W-1:0] pb_cell_chan;
  input wire [AW_SEQ_W-1:0] pb_cell_seq;
  input wire [AW_EPOCH_W-1:0] pb_cell_epoch;
  input wire [AW_MCNT_W-1:0] pb_cell_mcnt;
  output reg dec_op_valid;
  input wire tbl_op_ready;
  output reg [AW_OP_W-1:0] dec_op_type;
  output reg [AW_CHAN_W-1:0] dec_op_chan;
  output reg [AW_SEQ_W-1:0] dec_op_seq;
  output reg [AW_EPOCH_W-1:0] dec_op_epoch;
  output reg [AW_INST_ID_W-1:0] dec_op_inst;
  output reg [AW_STATUS_W-1:0] dec_op_status;
  output reg [AW_PRICE_W-1:0] dec_op_bid_px;
  output reg [AW_QTY_W-1:0] dec_op_bid_qty;
  output reg [AW_PRICE_W-1:0] dec_op_ask_px;
  output reg [AW_QTY_W-1:0] dec_op_ask_qty;
  output reg dec_op_last;

  // pop scheduler
  reg [AW_CHAN_W-1:0] dec_rr_next_q;
  wire [AW_CHAN_W-1:0] dec_rr_base;
  wire [AW_N_CHAN-1:0] dec_popped_mask;
  wire [AW_N_CHAN-1:0] dec_pick_ready;
  wire [AW_N_CHAN-1:0] dec_rr_mask;
  wire [AW_N_CHAN-1:0] dec_ready_upper;
  wire [AW_N_CHAN-1:0] dec_pick_pool;
  wire dec_pick_found;
  reg [AW_CHAN_W-1:0] dec_pick_chan;
  integer dec_pick_index;
  wire dec_pop_fire;
  wire dec_pop_lost;
  wire dec_cell_fire;
  wire dec_pick_allowed;

  // cell split
  reg [CELL_IDX_W-1:0] dec_cell_idx_q;
  wire [CELL_IDX_W-1:0] dec_cell_idx;
  wire [AW_MCNT_W:0] dec_msg_base;
  wire dec_lo_present;
  wire dec_hi_present;
  wire dec_lo_push;
  wire dec_hi_push;
  wire [AW_MSG_BITS-1:0] dec_lo_msg;
  wire [AW_MSG_BITS-1:0] dec_hi_msg;
  wire [MQ_W-1:0] dec_lo_entry;
  wire [MQ_W-1:0] dec_hi_entry;
  wire [2*(AW_MSG_BITS-AW_MSG_ASK_QTY_LSB-AW_QTY_W+AW_MSG_BID_PX_LSB-AW_MSG_STATUS_LSB-AW_STATUS_W+AW_MSG_INST_LSB-AW_MSG_LEN_LSB)-1:0] dec_reserved_unused;

  // message queue
  reg [MQ_W-1:0] dec_mq[0:MQ_DEPTH-1];
  reg [MQ_PTR_W-1:0] dec_mq_wr_q;
  reg [MQ_PTR_W-1:0] dec_mq_rd_q;
  reg [MQ_COUNT_W-1:0] dec_mq_count_q;
  wire [MQ_COUNT_W-1:0] dec_mq_count_next;
  wire [MQ_PTR_W-1:0] dec_mq_wr_hi;
  wire [MQ_COUNT_W-1:0] dec_mq_push_n;
  wire dec_mq_pop;
  wire dec_out_load;
  wire [MQ_W-1:0] dec_mq_head;

  // op type from message type
  function [AW_OP_W-1:0] op_from_msg;
    input [7:0] msg_type;
    begin
      case (msg_type)
        AW_MSG_QUOTE: op_from_msg = AW_OP_QUOTE;
        AW_MSG_STATUS: op_from_msg = AW_OP_STATUS;
        AW_MSG_SNAPSHOT: op_from_msg = AW_OP_SNAPSHOT;
        AW_MSG_HEARTBEAT: op_from_msg = AW_OP_HEARTBEAT;
        default: op_from_msg = AW_OP_NONE;
      endcase
    end
  endfunction

  function [MQ_W-1:0] mq_entry;
    input [7:0] msg_type;
    input [AW_INST_ID_W-1:0] inst;
    input [AW_STATUS_W-1:0] status;
    input [AW_PRICE_W-1:0] bid_px;
    input [AW_QTY_W-1:0] bid_qty;
    input [AW_PRICE_W-1:0] ask_px;
    input [AW_QTY_W-1:0] ask_qty;
    input msg_present;
    input [AW_CHAN_W-1:0] chan;
    input [AW_SEQ_W-1:0] seq;
    input [AW_EPOCH_W-1:0] epoch;
    input last;
    begin
      mq_entry = {MQ_W{1'b0}};
      if (msg_present) begin
        mq_entry[MQ_ASK_QTY_LSB+:AW_QTY_W] = ask_qty;
        mq_entry[MQ_ASK_PX_LSB+:AW_PRICE_W] = ask_px;
        mq_entry[MQ_BID_QTY_LSB+:AW_QTY_W] = bid_qty;
        mq_entry[MQ_BID_PX_LSB+:AW_PRICE_W] = bid_px;
        mq_entry[MQ_STATUS_LSB+:AW_STATUS_W] = status;
        mq_entry[MQ_INST_LSB+:AW_INST_ID_W] = inst;
        mq_entry[MQ_TYPE_LSB+:AW_OP_W] = op_from_msg(msg_type);
      end
      mq_entry[MQ_EPOCH_LSB+:AW_EPOCH_W] = epoch;
      mq_entry[MQ_SEQ_LSB+:AW_SEQ_W] = seq;
      mq_entry[MQ_CHAN_LSB+:AW_CHAN_W] = chan;
      mq_entry[MQ_LAST] = last;
    end
  endfunction

  // handshakes. A gap opened behind the channel's queued packets can take
  // its ready away while a pop waits, so the pop fires only on a ready
  // channel and is withdrawn otherwise.
  assign dec_pop_lost = dec_pop_valid && !pb_chan_ready[dec_pop_chan];
  assign dec_pop_fire = dec_pop_valid && pb_pop_ready && pb_chan_ready[dec_pop_chan];
  assign dec_cell_fire = pb_cell_valid && dec_cell_ready;

  // the buffer's ready is registered and still shows a channel popped in this
  // cycle, so the pick made beside a pop leaves that channel out and starts
  // after it
  assign dec_rr_base = dec_pop_fire ? dec_pop_chan + 1'b1 : dec_rr_next_q;
  assign dec_popped_mask = dec_pop_fire ? ({{(AW_N_CHAN - 1) {1'b0}}, 1'b1} << dec_pop_chan) :
      {AW_N_CHAN{1'b0}};
  assign dec_pick_ready = pb_chan_ready & ~dec_popped_mask;

  // round robin pick: lowest ready channel at or above the pointer, else the
  // lowest ready channel
  assign dec_rr_mask = ~((1 << dec_rr_base) - 1);
  assign dec_ready_upper = dec_pick_ready & dec_rr_mask;
  assign dec_pick_pool = (dec_ready_upper != {AW_N_CHAN{1'b0}}) ? dec_ready_upper : dec_pick_ready;
  assign dec_pick_found = (dec_pick_ready != {AW_N_CHAN{1'b0}});

  always @(*) begin
    dec_pick_chan = {AW_CHAN_W{1'b0}};
    for (
        dec_pick_index = AW_N_CHAN - 1; dec_pick_index >= 0; dec_pick_index = dec_pick_index - 1
    ) begin
      if (dec_pick_pool[dec_pick_index]) begin
        dec_pick_chan = dec_pick_index[AW_CHAN_W-1:0];
      end
    end
  end

  // pops run ahead of the cell stream, which returns packets in pop order.
  // The buffer's job queue credit bounds the packets in flight.
  assign dec_pick_allowed = !dec_pop_valid || dec_pop_lost || dec_pop_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_pop_valid <= 1'b0;
      dec_pop_chan  <= {AW_CHAN_W{1'b0}};
      dec_rr_next_q <= {AW_CHAN_W{1'b0}};
    end else begin
      if (dec_pop_fire) begin
        dec_rr_next_q <= dec_rr_base;
      end
      if (dec_pick_allowed) begin
        dec_pop_valid <= dec_pick_found;
      end
      if (dec_pick_allowed && dec_pick_found) begin
        dec_pop_chan <= dec_pick_chan;
      end
    end
  end

  // messages present in this cell
  assign dec_cell_idx = pb_cell_first ? {CELL_IDX_W{1'b0}} : dec_cell_idx_q;
  assign dec_msg_base = {1'b0, dec_cell_idx, 1'b0};
  assign dec_lo_present = ({1'b0, pb_cell_mcnt} > dec_msg_base);
  assign dec_hi_present = ({1'b0, pb_cell_mcnt} > (dec_msg_base + 1'b1));

  // a last cell without a message still yields one op, so that the packet
  // ends in exactly one op marked last.
  assign dec_lo_push = dec_cell_fire && (dec_lo_present || pb_cell_last);
  assign dec_hi_push = dec_cell_fire && dec_hi_present;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_cell_idx_q <= {CELL_IDX_W{1'b0}};
    end else if (dec_cell_fire) begin
      dec_cell_idx_q <= dec_cell_idx + 1'b1;
    end
  end

  assign dec_lo_msg = pb_cell_data[0+:AW_MSG_BITS];
  assign dec_hi_msg = pb_cell_data[AW_MSG_BITS+:AW_MSG_BITS];

  assign dec_lo_entry = mq_entry(
      dec_lo_msg[AW_MSG_TYPE_LSB+:8],
      dec_lo_msg[AW_MSG_INST_LSB+:AW_INST_ID_W],
      dec_lo_msg[AW_MSG_STATUS_LSB+:AW_STATUS_W],
      dec_lo_msg[AW_MSG_BID_PX_LSB+:AW_PRICE_W],
      dec_lo_msg[AW_MSG_BID_QTY_LSB+:AW_QTY_W],
      dec_lo_msg[AW_MSG_ASK_PX_LSB+:AW_PRICE_W],
      dec_lo_msg[AW_MSG_ASK_QTY_LSB+:AW_QTY_W],
      dec_lo_present,
      pb_cell_chan,
      pb_cell_seq,
      pb_cell_epoch,
      pb_cell_last && !dec_hi_present
  );
  assign dec_hi_entry = mq_entry(
      dec_hi_msg[AW_MSG_TYPE_LSB+:8],
      dec_hi_msg[AW_MSG_INST_LSB+:AW_INST_ID_W],
      dec_hi_msg[AW_MSG_STATUS_LSB+:AW_STATUS_W],
      dec_hi_msg[AW_MSG_BID_PX_LSB+:AW_PRICE_W],
      dec_hi_msg[AW_MSG_BID_QTY_LSB+:AW_QTY_W],
      dec_hi_msg[AW_MSG_ASK_PX_LSB+:AW_PRICE_W],
      dec_hi_msg[AW_MSG_ASK_QTY_LSB+:AW_QTY_W],
      1'b1,
      pb_cell_chan,
      pb_cell_seq,
      pb_cell_epoch,
      pb_cell_last
  );

  // length and reserved bytes were checked by the receiver
  assign dec_reserved_unused = {
    dec_lo_msg[AW_MSG_BITS-1:AW_MSG_ASK_QTY_LSB+AW_QTY_W],
    dec_lo_msg[AW_MSG_BID_PX_LSB-1:AW_MSG_STATUS_LSB+AW_STATUS_W],
    dec_lo_msg[AW_MSG_INST_LSB-1:AW_MSG_LEN_LSB],
    dec_hi_msg[AW_MSG_BITS-1:AW_MSG_ASK_QTY_LSB+AW_QTY_W],
    dec_hi_msg[AW_MSG_BID_PX_LSB-1:AW_MSG_STATUS_LSB+AW_STATUS_W],
    dec_hi_msg[AW_MSG_INST_LSB-1:AW_MSG_LEN_LSB]
  };

  // message queue, two in and one out
  assign dec_out_load = !dec_op_valid || tbl_op_ready;
  assign dec_mq_pop = dec_out_load && (dec_mq_count_q != {MQ_COUNT_W{1'b0}});
  assign dec_mq_push_n = {{(MQ_COUNT_W - 1) {1'b0}}, dec_lo_push} +
      {{(MQ_COUNT_W - 1) {1'b0}}, dec_hi_push};
  assign dec_mq_count_next = dec_mq_count_q + dec_mq_push_n -
      {{(MQ_COUNT_W - 1) {1'b0}}, dec_mq_pop};
  assign dec_mq_wr_hi = dec_mq_wr_q + 1'b1;
  assign dec_mq_head = dec_mq[dec_mq_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_mq_wr_q <= {MQ_PTR_W{1'b0}};
      dec_mq_rd_q <= {MQ_PTR_W{1'b0}};
      dec_mq_count_q <= {MQ_COUNT_W{1'b0}};
      dec_cell_ready <= 1'b0;
    end else begin
      dec_mq_wr_q <= dec_mq_wr_q + dec_mq_push_n[MQ_PTR_W-1:0];
      if (dec_mq_pop) begin
        dec_mq_rd_q <= dec_mq_rd_q + 1'b1;
      end
      dec_mq_count_q <= dec_mq_count_next;
      dec_cell_ready <= (dec_mq_count_next <= MQ_ROOM_FOR_CELL);
    end
  end

  always @(posedge clk) begin
    if (dec_lo_push) begin
      dec_mq[dec_mq_wr_q] <= dec_lo_entry;
    end
    if (dec_hi_push) begin
      dec_mq[dec_mq_wr_hi] <= dec_hi_entry;
    end
  end

  // op register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_op_valid <= 1'b0;
    end else if (dec_out_load) begin
      dec_op_valid <= dec_mq_pop;
    end
  end

  always @(posedge clk) begin
    if (dec_mq_pop) begin
      dec_op_type <= dec_mq_head[MQ_TYPE_LSB+:AW_OP_W];
      dec_op_chan <= dec_mq_head[MQ_CHAN_LSB+:AW_CHAN_W];
      dec_op_seq <= dec_mq_head[MQ_SEQ_LSB+:AW_SEQ_W];
      dec_op_epoch <= dec_mq_head[MQ_EPOCH_LSB+:AW_EPOCH_W];
      dec_op_inst <= dec_mq_head[MQ_INST_LSB+:AW_INST_ID_W];
      dec_op_status <= dec_mq_head[MQ_STATUS_LSB+:AW_STATUS_W];
      dec_op_bid_px <= dec_mq_head[MQ_BID_PX_LSB+:AW_PRICE_W];
      dec_op_bid_qty <= dec_mq_head[MQ_BID_QTY_LSB+:AW_QTY_W];
      dec_op_ask_px <= dec_mq_head[MQ_ASK_PX_LSB+:AW_PRICE_W];
      dec_op_ask_qty <= dec_mq_head[MQ_ASK_QTY_LSB+:AW_QTY_W];
      dec_op_last <= dec_mq_head[MQ_LAST];
    end
  end

endmodule
