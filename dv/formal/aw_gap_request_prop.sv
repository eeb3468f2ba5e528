module aw_gap_request_prop #(
    parameter integer BUF_CELLS = 8,
    parameter integer OPS_MAX = 3,
    parameter integer APPEND_EXCUSED = 1,
    parameter integer SEQ_W = 8,
    parameter integer TIME_W = 12
) (
    input wire clk,
    input wire [TIME_W-1:0] ptp_low,
    input wire [TIME_W-1:0] cfg_retry_low,
    input wire arb_lop_valid,
    input wire [3:0] arb_lop_code,
    input wire [$clog2(BUF_CELLS)-1:0] arb_lop_pkt,
    input wire [4:0] arb_lop_chan,
    input wire [SEQ_W-1:0] arb_lop_seq_low,
    input wire [1:0] arb_lop_line,
    input wire [TIME_W-1:0] arb_lop_time_low,
    input wire arb_lop_sess_low,
    input wire [SEQ_W-1:0] arb_lop_high_low,
    input wire [12:0] arb_lop_count,
    input wire [2:0] arb_lop_cause,
    input wire arb_hole_valid,
    input wire [2:0] arb_hole_code,
    input wire [4:0] arb_hole_chan,
    input wire [2:0] arb_line_down_pulse,
    input wire [2:0] arb_line_up_pulse,
    input wire pb_lop_ready,
    input wire pb_watermark,
    input wire [4:0] pb_gap_idle,
    input wire pb_gap_opened,
    input wire tbl_sweep_pass,
    input wire m_rtx_tready,
    input wire [2:0] watch
);

  `include "aw_defs.vh"

  localparam integer NG = AW_N_GAP;

  // sequences, times and sessions are kept narrow, so the upper bits of the
  // wide fields are tied to zero
  wire [63:0] ptp_time = {{(64 - TIME_W) {1'b0}}, ptp_low};
  wire [31:0] cfg_retry_timer = {{(32 - TIME_W) {1'b0}}, cfg_retry_low};
  wire [63:0] arb_lop_seq = {{(64 - SEQ_W) {1'b0}}, arb_lop_seq_low};
  wire [63:0] arb_lop_time = {{(64 - TIME_W) {1'b0}}, arb_lop_time_low};
  wire [31:0] arb_lop_sess = {31'd0, arb_lop_sess_low};
  wire [63:0] arb_lop_high = {{(64 - SEQ_W) {1'b0}}, arb_lop_high_low};
  localparam integer WAIT_MAX = 16;
  localparam integer WAIT_W = 5;

  // one reset cycle, then run
  reg  init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire rec_lop_ready;
  wire m_rtx_tvalid;

  aw_gap_rec #(
      .BUF_CELLS(BUF_CELLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ptp_time(ptp_time),
      .cfg_retry_timer(cfg_retry_timer),
      .cfg_rtx_dst_mac(48'd0),
      .cfg_rtx_src_mac(48'd0),
      .cfg_rtx_src_ip(32'd0),
      .cfg_rtx_dst_ip(32'd0),
      .cfg_rtx_src_port(16'd0),
      .cfg_rtx_dst_port(16'd0),
      .arb_lop_valid(arb_lop_valid),
      .rec_lop_ready(rec_lop_ready),
      .arb_lop_code(arb_lop_code),
      .arb_lop_pkt(arb_lop_pkt),
      .arb_lop_chan(arb_lop_chan),
      .arb_lop_seq(arb_lop_seq),
      .arb_lop_line(arb_lop_line),
      .arb_lop_time(arb_lop_time),
      .arb_lop_sess(arb_lop_sess),
      .arb_lop_high(arb_lop_high),
      .arb_lop_count(arb_lop_count),
      .arb_lop_cause(arb_lop_cause),
      .arb_hole_valid(arb_hole_valid),
      .arb_hole_code(arb_hole_code),
      .arb_hole_chan(arb_hole_chan),
      .arb_hole_lo(64'd0),
      .arb_hole_hi(64'd0),
      .arb_hole_time(64'd0),
      .arb_hole_high(64'd0),
      .arb_line_down_pulse(arb_line_down_pulse),
      .arb_line_up_pulse(arb_line_up_pulse),
      .seq_lop_valid(),
      .pb_lop_ready(pb_lop_ready),
      .seq_lop_code(),
      .seq_lop_pkt(),
      .seq_lop_chan(),
      .seq_lop_epoch(),
      .seq_lop_slot(),
      .pb_watermark(pb_watermark),
      .pb_gap_idle(pb_gap_idle),
      .pb_gap_opened(pb_gap_opened),
      .rec_gap_free(),
      .rec_decl_taken(),
      .tbl_sweep_pass(tbl_sweep_pass),
      .seq_chan_epoch(),
      .seq_rsy_pend(),
      .seq_hole_valid(),
      .seq_hole_code(),
      .seq_hole_chan(),
      .seq_hole_lo(),
      .seq_hole_hi(),
      .seq_hole_time(),
      .seq_hole_high(),
      .rec_ev_valid(),
      .rec_ev_code(),
      .rec_ev_line(),
      .rec_ev_chan(),
      .seq_evt_valid(),
      .seq_evt_code(),
      .seq_evt_data(),
      .seq_rtx_sent(),
      .m_rtx_tdata(),
      .m_rtx_tkeep(),
      .m_rtx_tlast(),
      .m_rtx_tvalid(m_rtx_tvalid),
      .m_rtx_tready(m_rtx_tready)
  );

  // environment: ptp_time never steps back, the arbiter holds an offer until
  // it is taken and offers at most OPS_MAX operations and OPS_MAX hole events
  // in any eight cycles, and the buffer takes list operations at once
  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer LOP_HELD_W = CELL_W + AW_LOP_W + AW_CHAN_W + AW_LINE_W + AW_SEQ_W + AW_TIME_W +
      AW_FSESS_W + AW_SEQ_W + AW_GAP_CNT_W + AW_RSY_W;

  reg [63:0] ptp_last_q;
  reg [2:0] watch_q;
  reg lop_wait_q;
  reg [LOP_HELD_W-1:0] lop_last_q;
  wire [LOP_HELD_W-1:0] lop_now;

  assign lop_now = {
    arb_lop_pkt,
    arb_lop_code,
    arb_lop_chan,
    arb_lop_line,
    arb_lop_seq,
    arb_lop_time,
    arb_lop_sess,
    arb_lop_high,
    arb_lop_count,
    arb_lop_cause
  };

  localparam integer OPS_WINDOW = 8;

  reg [OPS_WINDOW-2:0] offer_hist_q;
  wire lop_offer = arb_lop_valid && !lop_wait_q;
  reg [3:0] offers_in_window;
  reg [OPS_WINDOW-2:0] hole_hist_q;
  reg [3:0] holes_in_window;
  integer h;

  always @(*) begin
    offers_in_window = {3'd0, lop_offer};
    holes_in_window  = {3'd0, arb_hole_valid};
    for (h = 0; h < OPS_WINDOW - 1; h = h + 1) begin
      offers_in_window = offers_in_window + {3'd0, offer_hist_q[h]};
      holes_in_window  = holes_in_window + {3'd0, hole_hist_q[h]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_hist_q <= {(OPS_WINDOW - 1) {1'b0}};
      hole_hist_q  <= {(OPS_WINDOW - 1) {1'b0}};
    end else begin
      offer_hist_q <= {offer_hist_q[OPS_WINDOW-3:0], lop_offer};
      hole_hist_q  <= {hole_hist_q[OPS_WINDOW-3:0], arb_hole_valid};
    end
    ptp_last_q <= ptp_time;
    watch_q <= watch;
    lop_wait_q <= rst_n && arb_lop_valid && !rec_lop_ready;
    lop_last_q <= lop_now;
  end

  always @(*) begin
    if (rst_n) begin
      assume (watch == watch_q);
      assume (ptp_time >= ptp_last_q);
      assume (pb_lop_ready);
      assume (offers_in_window <= OPS_MAX);
      assume (holes_in_window <= OPS_MAX);
      if (lop_wait_q) begin
        assume (arb_lop_valid && (lop_now == lop_last_q));
      end
    end
  end

  // the watched slot's request, from the cycle it falls due to the cycle the
  // first beat of its frame is offered
  wire slot_valid = u_dut.slot_valid[watch];
  wire slot_armed = u_dut.slot_armed[watch];
  wire retry_max = u_dut.slot_retry_max[watch];
  wire [63:0] deadline = u_dut.slot_deadline[watch*64+:64];
  wire head_now = m_rtx_tvalid && u_dut.u_rtx.thead_q && u_dut.frame_slot_q[watch];
  wire due_now = slot_valid && slot_armed && !retry_max && (ptp_time >= deadline);
  wire other_taken = u_dut.req_take && !u_dut.owed_oldest[watch];
  wire appended = (APPEND_EXCUSED != 0) && u_dut.fill_slot[watch];
  wire excuse_now = !m_rtx_tready || other_taken || appended ||
      (u_dut.u_rtx.frame_busy_q && !u_dut.frame_slot_q[watch]);

  reg pend_q;
  reg excused_q;
  reg [WAIT_W-1:0] wait_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      excused_q <= 1'b0;
      wait_q <= {WAIT_W{1'b0}};
    end else if (pend_q) begin
      if (head_now || !slot_valid) begin
        pend_q <= 1'b0;
      end
      excused_q <= excused_q || excuse_now;
      if (wait_q != {WAIT_W{1'b1}}) begin
        wait_q <= wait_q + 1'b1;
      end
    end else if (due_now && !head_now) begin
      pend_q <= 1'b1;
      excused_q <= excuse_now;
      wait_q <= 1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (pend_q && !excused_q && !excuse_now && slot_valid) begin
        assert (head_now || (wait_q < WAIT_MAX));
      end
      cover (pend_q && head_now && !excused_q);
    end
  end

endmodule
