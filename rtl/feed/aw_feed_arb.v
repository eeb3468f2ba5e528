module aw_feed_arb #(
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    output wire arb_init_done,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_line_timeout,
    input wire [31:0] cfg_gap_timer,
    input wire [2:0] rx_desc_valid,
    input wire [14:0] rx_desc_chan,
    input wire [95:0] rx_desc_sess,
    input wire [191:0] rx_desc_seq,
    input wire [3*$clog2(BUF_CELLS)-1:0] rx_desc_first,
    input wire [191:0] rx_desc_time,
    output wire [2:0] seq_rx_room,
    output wire [2:0] arb_park_drop,
    output wire arb_lop_valid,
    input wire rec_lop_ready,
    input wire [3:0] rec_gap_free,
    input wire rec_decl_taken,
    output wire [3:0] arb_lop_code,
    output wire [$clog2(BUF_CELLS)-1:0] arb_lop_pkt,
    output wire [4:0] arb_lop_chan,
    output wire [63:0] arb_lop_seq,
    output wire [1:0] arb_lop_line,
    output wire [63:0] arb_lop_time,
    output wire [31:0] arb_lop_sess,
    output wire [63:0] arb_lop_high,
    output wire [12:0] arb_lop_count,
    output wire [2:0] arb_lop_cause,
    output wire arb_hole_valid,
    output wire [2:0] arb_hole_code,
    output wire [4:0] arb_hole_chan,
    output wire [63:0] arb_hole_lo,
    output wire [63:0] arb_hole_hi,
    output wire [63:0] arb_hole_time,
    output wire [63:0] arb_hole_high,
    output wire [2:0] arb_line_down_pulse,
    output wire [2:0] arb_line_up_pulse,
    output wire [2:0] seq_line_up,
    output wire arb_ev_valid,
    output wire [2:0] arb_ev_code,
    output wire [1:0] arb_ev_line,
    output wire [4:0] arb_ev_chan
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer NC = AW_N_CHAN;
  localparam integer PAY_W = (CELL_W > AW_HOLE_OFS_W) ? CELL_W : AW_HOLE_OFS_W;
  localparam integer RING_W = PAY_W + 1;
  localparam integer RING_DEPTH = AW_N_CHAN * AW_WINDOW;
  localparam integer RING_AW = AW_CHAN_W + AW_WINDOW_W;
  localparam integer RW = AW_WINDOW_W + 1;
  localparam integer OP_W = AW_LOP_W + CELL_W + AW_CHAN_W + AW_SEQ_W + AW_LINE_W + AW_TIME_W +
      AW_FSESS_W + AW_SEQ_W + AW_GAP_COUNT_W + AW_RSY_W;
  localparam integer OP_DEPTH = 16;
  // the store never needs more entries than the buffer has cells
  localparam integer PARK_DEPTH = (BUF_CELLS < AW_PARK_DEPTH) ? BUF_CELLS : AW_PARK_DEPTH;

  reg init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign arb_init_done = init_done_q;

  // intake queues
  wire in_valid;
  wire [1:0] in_line;
  wire [AW_CHAN_W-1:0] in_chan;
  wire [NC-1:0] in_chan_sel;
  wire [AW_FSESS_W-1:0] in_sess;
  wire [AW_SEQ_W-1:0] in_seq;
  wire [CELL_W-1:0] in_cell;
  wire [AW_TIME_W-1:0] in_time;
  wire [NC-1:0] in_twin_sel;
  wire in_take;

  aw_feed_arb_in #(
      .CELL_W(CELL_W)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_chan(rx_desc_chan),
      .rx_desc_sess(rx_desc_sess),
      .rx_desc_seq(rx_desc_seq),
      .rx_desc_first(rx_desc_first),
      .rx_desc_time(rx_desc_time),
      .seq_rx_room(seq_rx_room),
      .take(in_take),
      .head_valid(in_valid),
      .head_line(in_line),
      .head_chan(in_chan),
      .head_chan_sel(in_chan_sel),
      .head_sess(in_sess),
      .head_seq(in_seq),
      .head_cell(in_cell),
      .head_time(in_time),
      .head_twin_sel(in_twin_sel)
  );

  // deferred store
  wire odd;
  wire head_valid;
  wire head_drop;
  wire [1:0] head_line;
  wire [AW_CHAN_W-1:0] head_chan;
  wire [NC-1:0] head_chan_sel;
  wire [AW_FSESS_W-1:0] head_sess;
  wire [AW_SEQ_W-1:0] head_seq;
  wire [CELL_W-1:0] head_cell;
  wire [AW_TIME_W-1:0] head_time;
  wire [NC-1:0] head_twin_sel;
  wire head_issue;
  wire head_take;
  wire head_park;
  wire park_drop;
  wire [NC-1:0] wk_chan_sel;
  wire wk_clear;
  wire [NC-1:0] div_mask;
  wire [NC-1:0] hold_mask;
  wire judge_hole_valid;
  wire [AW_HEV_W-1:0] judge_hole_code;
  wire [AW_CHAN_W-1:0] judge_hole_chan;
  wire [AW_SEQ_W-1:0] judge_hole_lo;
  wire [AW_SEQ_W-1:0] judge_hole_hi;
  wire [AW_TIME_W-1:0] judge_hole_time;
  wire [AW_SEQ_W-1:0] judge_hole_high;

  aw_feed_arb_park #(
      .CELL_W(CELL_W),
      .DEPTH (PARK_DEPTH)
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .odd(odd),
      .in_valid(in_valid && init_done_q),
      .in_line(in_line),
      .in_chan(in_chan),
      .in_chan_sel(in_chan_sel),
      .in_sess(in_sess),
      .in_seq(in_seq),
      .in_cell(in_cell),
      .in_time(in_time),
      .in_twin_sel(in_twin_sel),
      .in_take(in_take),
      .head_valid(head_valid),
      .head_drop(head_drop),
      .head_line(head_line),
      .head_chan(head_chan),
      .head_chan_sel(head_chan_sel),
      .head_sess(head_sess),
      .head_seq(head_seq),
      .head_cell(head_cell),
      .head_time(head_time),
      .head_twin_sel(head_twin_sel),
      .head_issue(head_issue),
      .slot_take(head_take),
      .slot_park(head_park),
      .park_drop(park_drop),
      .wk_chan_sel(wk_chan_sel),
      .wk_clear(wk_clear),
      .div_mask(div_mask),
      .arb_park_drop(arb_park_drop),
      .judge_hole_valid(judge_hole_valid),
      .judge_hole_code(judge_hole_code),
      .judge_hole_chan(judge_hole_chan),
      .judge_hole_lo(judge_hole_lo),
      .judge_hole_hi(judge_hole_hi),
      .judge_hole_time(judge_hole_time),
      .judge_hole_high(judge_hole_high),
      .hole_valid(arb_hole_valid),
      .hole_code(arb_hole_code),
      .hole_chan(arb_hole_chan),
      .hole_lo(arb_hole_lo),
      .hole_hi(arb_hole_hi),
      .hole_time(arb_hole_time),
      .hole_high(arb_hole_high)
  );

  // line silence
  aw_feed_arb_line u_line (
      .clk(clk),
      .rst_n(rst_n),
      .ptp_time(ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_time(rx_desc_time),
      .seq_line_up(seq_line_up),
      .arb_line_down_pulse(arb_line_down_pulse),
      .arb_line_up_pulse(arb_line_up_pulse)
  );

  // judge
  wire op_room;
  wire req_valid;
  wire [AW_CHAN_W-1:0] req_chan;
  wire [AW_TIME_W-1:0] ptp_now;
  wire req_take;
  wire [32:0] thr_scan;
  wire [NC*AW_TIME_W-1:0] front_time_flat;
  wire [NC-1:0] front_valid;
  wire [NC-1:0] front_loading;
  wire [AW_CHAN_W-1:0] wk_chan;
  wire [RW-1:0] wk_r_dec;
  wire wk_done;
  wire wk_emit;
  wire wk_emit_gap;
  wire [AW_SEQ_W-1:0] wk_emit_seq;
  wire [AW_SEQ_W-1:0] wk_ch_e;
  wire [RW-1:0] wk_ch_r;
  wire [AW_FSESS_W-1:0] wk_ch_sess;
  wire [AW_TIME_W-1:0] wk_ch_req_time;
  wire wq_push;
  wire [AW_CHAN_W-1:0] wq_push_chan;
  wire judge_ring_we_next;
  wire [RING_AW-1:0] judge_ring_addr_next;
  wire [RING_W-1:0] judge_ring_wdata_next;
  wire op1_valid;
  wire [OP_W-1:0] op1_data;
  wire op2_valid;
  wire [OP_W-1:0] op2_data;

  aw_feed_arb_judge #(
      .CELL_W(CELL_W),
      .PAY_W (PAY_W),
      .OP_W  (OP_W)
  ) u_judge (
      .clk(clk),
      .rst_n(rst_n),
      .odd(odd),
      .cfg_line_timeout(cfg_line_timeout),
      .cfg_gap_timer(cfg_gap_timer),
      .line_up(seq_line_up),
      .head_valid(head_valid),
      .head_line(head_line),
      .head_chan(head_chan),
      .head_chan_sel(head_chan_sel),
      .head_sess(head_sess),
      .head_seq(head_seq),
      .head_cell(head_cell),
      .head_time(head_time),
      .head_twin_sel(head_twin_sel),
      .head_drop(head_drop),
      .intake_valid(in_valid && init_done_q),
      .intake_time(in_time),
      .head_issue(head_issue),
      .head_take(head_take),
      .head_park(head_park),
      .park_drop(park_drop),
      .div_mask(div_mask),
      .hold_mask(hold_mask),
      .wk_clear(wk_clear),
      .req_valid(req_valid),
      .req_chan(req_chan),
      .now(ptp_now),
      .req_take(req_take),
      .thr_scan(thr_scan),
      .op_room(op_room),
      .rec_gap_free(rec_gap_free),
      .rec_decl_taken(rec_decl_taken),
      .wk_chan_sel(wk_chan_sel),
      .wk_r_dec(wk_r_dec),
      .wk_done(wk_done),
      .wk_emit(wk_emit),
      .wk_emit_gap(wk_emit_gap),
      .wk_emit_lo(wk_emit_seq[AW_HOLE_OFS_W-1:0]),
      .wk_ch_e(wk_ch_e),
      .wk_ch_r(wk_ch_r),
      .wk_ch_sess(wk_ch_sess),
      .wk_ch_req_time(wk_ch_req_time),
      .wq_push(wq_push),
      .wq_chan(wq_push_chan),
      .ring_we_next(judge_ring_we_next),
      .ring_addr_next(judge_ring_addr_next),
      .ring_wdata_next(judge_ring_wdata_next),
      .op_first_valid(op1_valid),
      .op_first_data(op1_data),
      .op_second_valid(op2_valid),
      .op_second_data(op2_data),
      .front_time_flat(front_time_flat),
      .front_valid(front_valid),
      .front_loading(front_loading),
      .ev_valid(arb_ev_valid),
      .ev_code(arb_ev_code),
      .ev_line(arb_ev_line),
      .ev_chan(arb_ev_chan),
      .hole_valid(judge_hole_valid),
      .hole_code(judge_hole_code),
      .hole_chan(judge_hole_chan),
      .hole_lo(judge_hole_lo),
      .hole_hi(judge_hole_hi),
      .hole_time(judge_hole_time),
      .hole_high(judge_hole_high)
  );

  // holes past their time by ptp_time
  aw_feed_arb_scan u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .ptp_time(ptp_time),
      .thr_scan(thr_scan),
      .front_time_flat(front_time_flat),
      .front_valid(front_valid),
      .front_loading(front_loading),
      .skip_mask(div_mask | hold_mask),
      .req_valid(req_valid),
      .req_chan(req_chan),
      .ptp_now(ptp_now),
      .req_take(req_take)
  );

  // walk queue and walk
  wire wq_in_ready;
  wire wq_valid;
  wire [AW_CHAN_W-1:0] wq_chan;
  wire wq_ready;
  wire [$clog2(NC+1)-1:0] wq_count;
  wire wk_ring_re;
  wire [RING_AW-1:0] wk_ring_addr_next;
  wire [RING_W-1:0] ring_rdata;
  wire [PAY_W-1:0] wk_emit_pay;
  wire wk_busy;

  aw_fifo #(
      .DEPTH(NC),
      .WIDTH(AW_CHAN_W)
  ) u_walk_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wq_push),
      .in_ready(wq_in_ready),
      .in_data(wq_push_chan),
      .out_valid(wq_valid),
      .out_ready(wq_ready),
      .out_data(wq_chan),
      .count(wq_count)
  );

  aw_feed_arb_walk #(
      .PAY_W(PAY_W)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .walk_issue_ok(odd && op_room),
      .wq_valid(wq_valid),
      .wq_chan(wq_chan),
      .wq_ready(wq_ready),
      .wk_chan(wk_chan),
      .wk_chan_sel(wk_chan_sel),
      .wk_ch_e(wk_ch_e),
      .wk_ch_r(wk_ch_r),
      .wk_ring_re(wk_ring_re),
      .wk_ring_addr_next(wk_ring_addr_next),
      .ring_rdata(ring_rdata),
      .wk_emit(wk_emit),
      .wk_emit_gap(wk_emit_gap),
      .wk_emit_pay(wk_emit_pay),
      .wk_emit_seq(wk_emit_seq),
      .wk_r_dec(wk_r_dec),
      .wk_done(wk_done),
      .wk_busy(wk_busy)
  );

  // reorder ring: intake writes on even cycles, the walk reads on odd ones.
  // The port is registered a cycle ahead so that no logic sits in front of
  // the macros.
  reg ring_we_q;
  reg [RING_AW-1:0] ring_addr_q;
  reg [RING_W-1:0] ring_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_we_q <= 1'b0;
    end else begin
      ring_we_q <= judge_ring_we_next;
    end
  end

  always @(posedge clk) begin
    ring_addr_q  <= odd ? judge_ring_addr_next : wk_ring_addr_next;
    ring_wdata_q <= judge_ring_wdata_next;
  end

  aw_ram_1rw #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RING_W)
  ) u_ring (
      .clk(clk),
      .en(ring_we_q || wk_ring_re),
      .we(ring_we_q),
      .addr(ring_addr_q),
      .wdata(ring_wdata_q),
      .rdata(ring_rdata)
  );

  // list ops: the judge's on odd cycles, the walk's on even ones
  wire [OP_W-1:0] walk_op;
  wire [OP_W-1:0] op_out;

  assign walk_op = {
    (wk_emit_gap ? AW_LOP_GAP_DECLARE : AW_LOP_MOVE_HELD),
    (wk_emit_gap ? {CELL_W{1'b0}} : wk_emit_pay[CELL_W-1:0]),
    wk_chan,
    wk_emit_seq,
    AW_LINE_A,
    (wk_emit_gap ? wk_ch_req_time : {AW_TIME_W{1'b0}}),
    wk_ch_sess,
    {AW_SEQ_W{1'b0}},
    (wk_emit_gap ? {{(AW_GAP_COUNT_W - AW_HOLE_OFS_W) {1'b0}}, wk_emit_pay[AW_HOLE_OFS_W-1:0]} :
        {AW_GAP_COUNT_W{1'b0}}),
    {AW_RSY_W{1'b0}}
  };

  aw_feed_arb_ops #(
      .OP_W (OP_W),
      .DEPTH(OP_DEPTH)
  ) u_ops (
      .clk(clk),
      .rst_n(rst_n),
      .first_valid(op1_valid || wk_emit),
      .first_data(wk_emit ? walk_op : op1_data),
      .second_valid(op2_valid),
      .second_data(op2_data),
      .room(op_room),
      .out_valid(arb_lop_valid),
      .out_ready(rec_lop_ready),
      .out_data(op_out)
  );

  assign {arb_lop_code, arb_lop_pkt, arb_lop_chan, arb_lop_seq, arb_lop_line, arb_lop_time,
          arb_lop_sess, arb_lop_high, arb_lop_count, arb_lop_cause} = op_out;

  // queue status is read only by the bound checker
  wire unused_status;
  assign unused_status = &{1'b0, wq_in_ready, wq_count, wk_busy};

endmodule
