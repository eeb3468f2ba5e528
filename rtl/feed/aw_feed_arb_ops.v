module aw_feed_arb_ops #(
    parameter integer OP_W  = 64,
    parameter integer DEPTH = 16
) (
    input wire clk,
    input wire rst_n,
    input wire first_valid,
    input wire [OP_W-1:0] first_data,
    input wire second_valid,
    input wire [OP_W-1:0] second_data,
    output wire room,
    output wire out_valid,
    input wire out_ready,
    output wire [OP_W-1:0] out_data
);

  localparam integer BANK_DEPTH = DEPTH / 2;
  localparam integer BANK_CNT_W = $clog2(BANK_DEPTH + 1);
  localparam integer CNT_W = $clog2(DEPTH + 1);

  // every slot in flight may still push two ops, and the walk two more
  localparam integer ROOM_INT = DEPTH - 8;
  localparam [CNT_W-1:0] ROOM_MAX = ROOM_INT[CNT_W-1:0];

  reg wr_bank_q;
  reg rd_bank_q;
  wire push_one;
  wire push_two;
  wire [1:0] bank_push;
  wire [2*OP_W-1:0] bank_in_data;
  wire [1:0] bank_in_ready;
  wire [1:0] bank_valid;
  wire [1:0] bank_pop;
  wire [2*OP_W-1:0] bank_out_data;
  wire [2*BANK_CNT_W-1:0] bank_count;
  wire [CNT_W-1:0] count;
  wire [OP_W-1:0] push_first;

  // two banks filled and drained in turn take two ops in one cycle
  assign push_one = first_valid || second_valid;
  assign push_two = first_valid && second_valid;
  assign push_first = first_valid ? first_data : second_data;
  assign bank_push = wr_bank_q ? {push_one, push_two} : {push_two, push_one};
  assign bank_in_data = wr_bank_q ? {push_first, second_data} : {second_data, push_first};
  assign bank_pop = {rd_bank_q, !rd_bank_q} & {2{out_ready}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      wr_bank_q <= wr_bank_q ^ (push_one && !push_two);
      rd_bank_q <= rd_bank_q ^ (out_valid && out_ready);
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      aw_fifo #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(OP_W)
      ) u_op_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(bank_push[bank]),
          .in_ready(bank_in_ready[bank]),
          .in_data(bank_in_data[bank*OP_W+:OP_W]),
          .out_valid(bank_valid[bank]),
          .out_ready(bank_pop[bank]),
          .out_data(bank_out_data[bank*OP_W+:OP_W]),
          .count(bank_count[bank*BANK_CNT_W+:BANK_CNT_W])
      );
    end
  endgenerate

  assign count = {{(CNT_W - BANK_CNT_W) {1'b0}}, bank_count[0+:BANK_CNT_W]} +
      {{(CNT_W - BANK_CNT_W) {1'b0}}, bank_count[BANK_CNT_W+:BANK_CNT_W]};
  assign room = (count <= ROOM_MAX);
  assign out_valid = rd_bank_q ? bank_valid[1] : bank_valid[0];
  assign out_data = rd_bank_q ? bank_out_data[OP_W+:OP_W] : bank_out_data[0+:OP_W];

  wire unused_ready;
  assign unused_ready = &{1'b0, bank_in_ready};

endmodule
