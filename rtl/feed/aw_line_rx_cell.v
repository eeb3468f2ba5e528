module aw_line_rx_cell #(
    parameter integer BUF_CELLS = 4096
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         sys_ready,
    input  wire                         in_valid,
    input  wire                         in_first,
    input  wire                         in_last,
    input  wire                         in_long,
    input  wire                         in_msg_valid,
    input  wire                         in_msg_write,
    input  wire [                  2:0] in_msg_lane,
    input  wire [                 63:0] in_msg_data,
    input  wire                         pb_rx_free_valid,
    input  wire [$clog2(BUF_CELLS)-1:0] pb_rx_free_cell,
    output reg                          rx_free_take,
    output reg                          rx_cw_valid,
    output reg  [$clog2(BUF_CELLS)-1:0] rx_cw_cell,
    output reg  [                511:0] rx_cw_data,
    output reg                          rx_cw_link,
    output reg  [$clog2(BUF_CELLS)-1:0] rx_cw_prev,
    output reg  [$clog2(BUF_CELLS)-1:0] out_first,
    output reg  [$clog2(BUF_CELLS)-1:0] out_last,
    output reg                          out_owned,
    output reg                          out_no_cell
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);

  // packet state: cells written, the chain ends, and one cell held for the next write
  reg cl_any_q;
  reg cl_nocell_q;
  reg cl_held_q;
  reg [CELL_W-1:0] cl_held_cell_q;
  reg [CELL_W-1:0] cl_head_q;
  reg [CELL_W-1:0] cl_tail_q;
  reg [AW_CELL_BITS-1:0] cl_data_q;
  reg [AW_CELL_BITS-1:0] cl_placed_c;

  wire cl_any_c = !in_first && cl_any_q;
  wire cl_nocell_c = !in_first && cl_nocell_q;
  wire [AW_CELL_BITS-1:0] cl_data_c = in_first ? {AW_CELL_BITS{1'b0}} : cl_data_q;

  // a header-only packet writes one zeroed cell at its last beat
  wire cl_due_c = in_valid && !cl_nocell_c && (in_msg_write || (in_last && in_long && !cl_any_c));
  wire cl_use_c = cl_due_c && cl_held_q;
  wire cl_miss_c = cl_due_c && !cl_held_q;

  // the offer seen while a take is signalled is the cell being taken
  wire cl_take_c = sys_ready && pb_rx_free_valid && !rx_free_take && (!cl_held_q || cl_use_c);

  always @(*) begin
    cl_placed_c = {AW_CELL_BITS{1'b0}};
    if (in_msg_valid) begin
      cl_placed_c[in_msg_lane*AW_DATA_W+:AW_DATA_W] = in_msg_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_free_take <= 1'b0;
      rx_cw_valid <= 1'b0;
      rx_cw_link <= 1'b0;
      cl_held_q <= 1'b0;
      cl_any_q <= 1'b0;
      cl_nocell_q <= 1'b0;
      out_owned <= 1'b0;
      out_no_cell <= 1'b0;
    end else begin
      rx_free_take <= cl_take_c;
      if (cl_take_c) begin
        cl_held_q <= 1'b1;
      end else if (cl_use_c) begin
        cl_held_q <= 1'b0;
      end

      rx_cw_valid <= cl_use_c;
      if (cl_use_c) begin
        rx_cw_link <= cl_any_c;
      end

      if (in_valid) begin
        cl_any_q <= cl_any_c || cl_use_c;
        cl_nocell_q <= cl_nocell_c || cl_miss_c;
      end
      if (in_valid && in_last) begin
        out_owned   <= in_long && (cl_any_c || cl_use_c);
        out_no_cell <= cl_nocell_c || cl_miss_c;
      end
    end
  end

  always @(posedge clk) begin
    if (cl_take_c) begin
      cl_held_cell_q <= pb_rx_free_cell;
    end
    if (cl_use_c) begin
      rx_cw_cell <= cl_held_cell_q;
      rx_cw_prev <= cl_tail_q;
      rx_cw_data <= cl_data_c | cl_placed_c;
      cl_tail_q  <= cl_held_cell_q;
      if (!cl_any_c) begin
        cl_head_q <= cl_held_cell_q;
      end
    end
    if (in_valid) begin
      cl_data_q <= cl_use_c ? {AW_CELL_BITS{1'b0}} : (cl_data_c | cl_placed_c);
    end

    // only frames of 8 beats or more own cells, and they end at least 8 cycles apart
    if (in_valid && in_last && in_long) begin
      out_first <= cl_any_c ? cl_head_q : cl_held_cell_q;
      out_last  <= cl_use_c ? cl_held_cell_q : cl_tail_q;
    end
  end

endmodule
