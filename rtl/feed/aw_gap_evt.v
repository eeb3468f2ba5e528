module aw_gap_evt (
    input wire clk,
    input wire rst_n,
    input wire rsy_valid,
    input wire [4:0] rsy_chan,
    input wire [2:0] rsy_cause,
    input wire gap_valid,
    input wire gap_closed,
    input wire [2:0] gap_slot,
    input wire [4:0] gap_chan,
    input wire [2:0] arb_line_down_pulse,
    input wire [2:0] arb_line_up_pulse,
    input wire hole_valid,
    output wire hole_room,
    input wire [2:0] hole_code,
    input wire [4:0] hole_chan,
    input wire [63:0] hole_base,
    input wire [12:0] hole_add,
    input wire [63:0] hole_time,
    input wire [63:0] hole_high,
    input wire arb_hole_valid,
    input wire [2:0] arb_hole_code,
    input wire [4:0] arb_hole_chan,
    input wire [63:0] arb_hole_lo,
    input wire [63:0] arb_hole_hi,
    input wire [63:0] arb_hole_time,
    input wire [63:0] arb_hole_high,
    output wire seq_hole_valid,
    output wire [2:0] seq_hole_code,
    output wire [4:0] seq_hole_chan,
    output wire [63:0] seq_hole_lo,
    output wire [63:0] seq_hole_hi,
    output wire [63:0] seq_hole_time,
    output wire [63:0] seq_hole_high,
    output wire [2:0] seq_evt_valid,
    output wire [23:0] seq_evt_code,
    output wire [95:0] seq_evt_data
);

  `include "aw_defs.vh"

  localparam integer HOLE_W = AW_HEV_W + AW_CHAN_W + AW_SEQ_W + AW_TIME_W + AW_SEQ_W;
  localparam integer HOLE_CNT_W = $clog2(AW_GAP_HOLE_DEPTH + 1);
  localparam integer LINE_EVT_N = 2 * AW_N_LINE;
  localparam integer HOLE_ROOM_N = AW_GAP_HOLE_DEPTH - 1;
  localparam [HOLE_CNT_W:0] HOLE_ROOM_MAX = HOLE_ROOM_N[HOLE_CNT_W:0];

  // resync and gap ports
  reg rsy_valid_q;
  reg [AW_EVT_DATA_W-1:0] rsy_data_q;
  reg gap_valid_q;
  reg [AW_EVT_CODE_W-1:0] gap_code_q;
  reg [AW_EVT_DATA_W-1:0] gap_data_q;

  // line port: down events in bits 2:0, up events in bits 5:3
  reg [LINE_EVT_N-1:0] line_pend_q;
  reg line_valid_q;
  reg [AW_EVT_CODE_W-1:0] line_code_q;
  reg [AW_EVT_DATA_W-1:0] line_data_q;
  reg [LINE_EVT_N-1:0] line_pick;
  reg line_pick_up;
  reg [AW_LINE_W-1:0] line_pick_line;
  integer idx;

  // own hole events: low-half add, high-half add, then the queue
  reg h1_valid_q;
  reg [AW_HEV_W-1:0] h1_code_q;
  reg [AW_CHAN_W-1:0] h1_chan_q;
  reg [32:0] h1_lo_q;
  reg [31:0] h1_base_hi_q;
  reg [AW_TIME_W-1:0] h1_time_q;
  reg [AW_SEQ_W-1:0] h1_high_q;
  reg h2_valid_q;
  reg [HOLE_W-1:0] h2_data_q;
  wire [31:0] h1_hi_sum;

  wire hq_in_ready;
  wire hq_out_valid;
  wire hq_pop;
  wire [HOLE_W-1:0] hq_out_data;
  wire [HOLE_CNT_W-1:0] hq_count;
  wire [HOLE_CNT_W:0] hole_held;

  // merged output
  reg out_valid_q;
  reg [AW_HEV_W-1:0] out_code_q;
  reg [AW_CHAN_W-1:0] out_chan_q;
  reg [AW_SEQ_W-1:0] out_lo_q;
  reg [AW_SEQ_W-1:0] out_hi_q;
  reg [AW_TIME_W-1:0] out_time_q;
  reg [AW_SEQ_W-1:0] out_high_q;

  // resync and gap events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsy_valid_q <= 1'b0;
      gap_valid_q <= 1'b0;
    end else begin
      rsy_valid_q <= rsy_valid;
      gap_valid_q <= gap_valid;
    end
  end

  always @(posedge clk) begin
    if (rsy_valid) begin
      rsy_data_q <= {16'd0, 5'd0, rsy_cause, 3'd0, rsy_chan};
    end
    if (gap_valid) begin
      gap_code_q <= gap_closed ? AW_EVT_GAP_CLOSED : AW_EVT_GAP_DECLARED;
      gap_data_q <= {16'd0, 5'd0, gap_slot, 3'd0, gap_chan};
    end
  end

  // line changes wait in a pending set, lowest first, one per cycle
  always @(*) begin
    line_pick = {LINE_EVT_N{1'b0}};
    line_pick_up = 1'b0;
    line_pick_line = {AW_LINE_W{1'b0}};
    for (idx = LINE_EVT_N - 1; idx >= 0; idx = idx - 1) begin
      if (line_pend_q[idx]) begin
        line_pick = {LINE_EVT_N{1'b0}};
        line_pick[idx] = 1'b1;
        line_pick_up = (idx >= AW_N_LINE);
        line_pick_line = (idx >= AW_N_LINE) ? idx[AW_LINE_W-1:0] - AW_N_LINE[AW_LINE_W-1:0] :
            idx[AW_LINE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pend_q  <= {LINE_EVT_N{1'b0}};
      line_valid_q <= 1'b0;
    end else begin
      line_pend_q  <= (line_pend_q & ~line_pick) | {arb_line_up_pulse, arb_line_down_pulse};
      line_valid_q <= (line_pend_q != {LINE_EVT_N{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (line_pend_q != {LINE_EVT_N{1'b0}}) begin
      line_code_q <= line_pick_up ? AW_EVT_LINE_UP : AW_EVT_LINE_DOWN;
      line_data_q <= {{(AW_EVT_DATA_W - AW_LINE_W) {1'b0}}, line_pick_line};
    end
  end

  // own hole events
  assign h1_hi_sum = h1_base_hi_q + {31'd0, h1_lo_q[32]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid_q <= 1'b0;
      h2_valid_q <= 1'b0;
    end else begin
      h1_valid_q <= hole_valid;
      h2_valid_q <= h1_valid_q;
    end
  end

  always @(posedge clk) begin
    // loaded every cycle, so the valid does not gate the adder's registers
    h1_code_q <= hole_code;
    h1_chan_q <= hole_chan;
    h1_lo_q <= {1'b0, hole_base[31:0]} + {20'd0, hole_add};
    h1_base_hi_q <= hole_base[63:32];
    h1_time_q <= hole_time;
    h1_high_q <= hole_high;
    if (h1_valid_q) begin
      h2_data_q <= {h1_code_q, h1_chan_q, h1_hi_sum, h1_lo_q[31:0], h1_time_q, h1_high_q};
    end
  end

  // room for one more after every event already on its way
  assign hole_held = {1'b0, hq_count} + {{HOLE_CNT_W{1'b0}}, h1_valid_q} + {{HOLE_CNT_W{1'b0}}, h2_valid_q};
  assign hole_room = (hole_held <= HOLE_ROOM_MAX) && hq_in_ready;

  aw_fifo #(
      .DEPTH(AW_GAP_HOLE_DEPTH),
      .WIDTH(HOLE_W)
  ) u_hole_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(h2_valid_q),
      .in_ready(hq_in_ready),
      .in_data(h2_data_q),
      .out_valid(hq_out_valid),
      .out_ready(hq_pop),
      .out_data(hq_out_data),
      .count(hq_count)
  );

  // the arbiter's events have no ready, so they always win the output
  assign hq_pop = !arb_hole_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= arb_hole_valid || hq_out_valid;
    end
  end

  always @(posedge clk) begin
    if (arb_hole_valid) begin
      out_code_q <= arb_hole_code;
      out_chan_q <= arb_hole_chan;
      out_lo_q   <= arb_hole_lo;
      out_hi_q   <= arb_hole_hi;
      out_time_q <= arb_hole_time;
      out_high_q <= arb_hole_high;
    end else if (hq_out_valid) begin
      {out_code_q, out_chan_q, out_lo_q, out_time_q, out_high_q} <= hq_out_data;
      out_hi_q <= hq_out_data[AW_TIME_W+AW_SEQ_W+:AW_SEQ_W];
    end
  end

  assign seq_hole_valid = out_valid_q;
  assign seq_hole_code = out_code_q;
  assign seq_hole_chan = out_chan_q;
  assign seq_hole_lo = out_lo_q;
  assign seq_hole_hi = out_hi_q;
  assign seq_hole_time = out_time_q;
  assign seq_hole_high = out_high_q;

  assign seq_evt_valid = {gap_valid_q, line_valid_q, rsy_valid_q};
  assign seq_evt_code = {gap_code_q, line_code_q, AW_EVT_RESYNC};
  assign seq_evt_data = {gap_data_q, line_data_q, rsy_data_q};

endmodule
