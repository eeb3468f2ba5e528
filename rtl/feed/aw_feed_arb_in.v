module aw_feed_arb_in #(
    parameter integer CELL_W = 12
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] rx_desc_valid,
    input wire [14:0] rx_desc_chan,
    input wire [95:0] rx_desc_sess,
    input wire [191:0] rx_desc_seq,
    input wire [3*CELL_W-1:0] rx_desc_first,
    input wire [191:0] rx_desc_time,
    output wire [2:0] seq_rx_room,
    input wire take,
    output wire head_valid,
    output wire [1:0] head_line,
    output wire [4:0] head_chan,
    output wire [31:0] head_chan_sel,
    output wire [31:0] head_sess,
    output wire [63:0] head_seq,
    output wire [CELL_W-1:0] head_cell,
    output wire [63:0] head_time,
    output wire [31:0] head_twin_sel
);

  `include "aw_defs.vh"

  localparam integer NL = AW_N_LINE;
  localparam integer NC = AW_N_CHAN;
  localparam integer IN_DEPTH = AW_ARB_IN_DEPTH;
  localparam integer ORD_DEPTH = NL * IN_DEPTH;
  localparam integer IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam integer ORD_CNT_W = $clog2(ORD_DEPTH + 1);

  localparam integer D_CHAN_LSB = 0;
  localparam integer D_SESS_LSB = D_CHAN_LSB + AW_CHAN_W;
  localparam integer D_SEQ_LSB = D_SESS_LSB + AW_FSESS_W;
  localparam integer D_CELL_LSB = D_SEQ_LSB + AW_SEQ_W;
  localparam integer D_TIME_LSB = D_CELL_LSB + CELL_W;
  localparam integer DESC_W = D_TIME_LSB + AW_TIME_W;

  // a line has room while two entries are free: one for a descriptor already
  // judged by its receiver and on its way, one for the frame being judged
  localparam integer ROOM_MAX_INT = IN_DEPTH - 2;
  localparam [IN_CNT_W-1:0] ROOM_MAX = ROOM_MAX_INT[IN_CNT_W-1:0];

  wire [NL-1:0] in_ready;
  wire [NL-1:0] in_head_valid;
  wire [NL*DESC_W-1:0] in_head_data;
  wire [NL-1:0] in_pop;
  wire [NL*IN_CNT_W-1:0] in_count;
  wire [ORD_CNT_W-1:0] ord_count;
  wire ord_in_ready;
  wire ord_valid;
  wire [NL-1:0] ord_mask;
  wire ord_pop;
  reg [NL-1:0] served_q;
  reg [NL-1:0] room_q;
  wire [NL-1:0] remain;
  wire [NL-1:0] pick;
  wire pick_last;
  wire [DESC_W-1:0] head;
  wire [NL*NC-1:0] in_head_sel;

  // one queue per line
  genvar line;
  genvar chan;
  generate
    for (line = 0; line < NL; line = line + 1) begin : g_in
      aw_fifo #(
          .DEPTH(IN_DEPTH),
          .WIDTH(DESC_W)
      ) u_in_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(rx_desc_valid[line]),
          .in_ready(in_ready[line]),
          .in_data({
            rx_desc_time[line*AW_TIME_W+:AW_TIME_W],
            rx_desc_first[line*CELL_W+:CELL_W],
            rx_desc_seq[line*AW_SEQ_W+:AW_SEQ_W],
            rx_desc_sess[line*AW_FSESS_W+:AW_FSESS_W],
            rx_desc_chan[line*AW_CHAN_W+:AW_CHAN_W]
          }),
          .out_valid(in_head_valid[line]),
          .out_ready(in_pop[line]),
          .out_data(in_head_data[line*DESC_W+:DESC_W]),
          .count(in_count[line*IN_CNT_W+:IN_CNT_W])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          room_q[line] <= 1'b0;
        end else begin
          room_q[line] <= (in_count[line*IN_CNT_W+:IN_CNT_W] <= ROOM_MAX);
        end
      end

      for (chan = 0; chan < NC; chan = chan + 1) begin : g_sel
        assign in_head_sel[line*NC+chan] =
            (in_head_data[line*DESC_W+D_CHAN_LSB+:AW_CHAN_W] == chan);
      end
    end
  endgenerate

  assign seq_rx_room = room_q;

  // arrival order of the lines
  aw_fifo #(
      .DEPTH(ORD_DEPTH),
      .WIDTH(NL)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(|rx_desc_valid),
      .in_ready(ord_in_ready),
      .in_data(rx_desc_valid),
      .out_valid(ord_valid),
      .out_ready(ord_pop),
      .out_data(ord_mask),
      .count(ord_count)
  );

  // same-cycle arrivals are taken in line order
  assign remain = ord_mask & ~served_q;
  assign pick = remain & (~remain + 1'b1);
  assign pick_last = ((remain & ~pick) == {NL{1'b0}});
  assign head = pick[0] ? in_head_data[0+:DESC_W] :
      (pick[1] ? in_head_data[DESC_W+:DESC_W] : in_head_data[2*DESC_W+:DESC_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= {NL{1'b0}};
    end else if (take) begin
      served_q <= pick_last ? {NL{1'b0}} : (served_q | pick);
    end
  end

  assign ord_pop = take && pick_last;
  assign in_pop = take ? pick : {NL{1'b0}};

  assign head_valid = ord_valid;
  assign head_line = pick[0] ? AW_LINE_A : (pick[1] ? AW_LINE_B : AW_LINE_R);
  assign head_chan = head[D_CHAN_LSB+:AW_CHAN_W];
  assign head_chan_sel = pick[0] ? in_head_sel[0+:NC] :
      (pick[1] ? in_head_sel[NC+:NC] : in_head_sel[2*NC+:NC]);
  assign head_sess = head[D_SESS_LSB+:AW_FSESS_W];
  assign head_seq = head[D_SEQ_LSB+:AW_SEQ_W];
  assign head_cell = head[D_CELL_LSB+:CELL_W];
  assign head_time = head[D_TIME_LSB+:AW_TIME_W];

  // a feed B descriptor of the same ingress time waits behind a feed A head
  assign head_twin_sel = (pick[0] && remain[1]) ? in_head_sel[NC+:NC] : {NC{1'b0}};

  // queue status is read only by the bound checker
  wire unused_status;
  assign unused_status = &{1'b0, in_ready, in_head_valid, ord_count, ord_in_ready};

endmodule
