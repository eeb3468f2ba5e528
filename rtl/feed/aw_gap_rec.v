module aw_gap_rec #(
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_retry_timer,
    input wire [47:0] cfg_rtx_dst_mac,
    input wire [47:0] cfg_rtx_src_mac,
    input wire [31:0] cfg_rtx_src_ip,
    input wire [31:0] cfg_rtx_dst_ip,
    input wire [15:0] cfg_rtx_src_port,
    input wire [15:0] cfg_rtx_dst_port,
    input wire arb_lop_valid,
    output wire rec_lop_ready,
    input wire [3:0] arb_lop_code,
    input wire [$clog2(BUF_CELLS)-1:0] arb_lop_pkt,
    input wire [4:0] arb_lop_chan,
    input wire [63:0] arb_lop_seq,
    input wire [1:0] arb_lop_line,
    input wire [63:0] arb_lop_time,
    input wire [31:0] arb_lop_sess,
    input wire [63:0] arb_lop_high,
    input wire [12:0] arb_lop_count,
    input wire [2:0] arb_lop_cause,
    input wire arb_hole_valid,
    input wire [2:0] arb_hole_code,
    input wire [4:0] arb_hole_chan,
    input wire [63:0] arb_hole_lo,
    input wire [63:0] arb_hole_hi,
    input wire [63:0] arb_hole_time,
    input wire [63:0] arb_hole_high,
    input wire [2:0] arb_line_down_pulse,
    input wire [2:0] arb_line_up_pulse,
    output wire seq_lop_valid,
    input wire pb_lop_ready,
    output wire [3:0] seq_lop_code,
    output wire [$clog2(BUF_CELLS)-1:0] seq_lop_pkt,
    output wire [4:0] seq_lop_chan,
    output wire [3:0] seq_lop_epoch,
    output wire [2:0] seq_lop_slot,
    input wire pb_watermark,
    input wire tbl_sweep_pass,
    output wire [127:0] seq_chan_epoch,
    output wire [31:0] seq_rsy_pend,
    output wire seq_hole_valid,
    output wire [2:0] seq_hole_code,
    output wire [4:0] seq_hole_chan,
    output wire [63:0] seq_hole_lo,
    output wire [63:0] seq_hole_hi,
    output wire [63:0] seq_hole_time,
    output wire [63:0] seq_hole_high,
    output wire rec_ev_valid,
    output wire [2:0] rec_ev_code,
    output wire [1:0] rec_ev_line,
    output wire [4:0] rec_ev_chan,
    output wire [2:0] seq_evt_valid,
    output wire [23:0] seq_evt_code,
    output wire [95:0] seq_evt_data,
    output wire seq_rtx_sent,
    output wire [63:0] m_rtx_tdata,
    output wire [7:0] m_rtx_tkeep,
    output wire m_rtx_tlast,
    output wire m_rtx_tvalid,
    input wire m_rtx_tready
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer NC = AW_N_CHAN;
  localparam integer LOP_W = AW_LOP_W + CELL_W + AW_CHAN_W + AW_EPOCH_W;

  integer i;

  reg [AW_EPOCH_W-1:0] epoch_q[0:NC-1];
  wire [AW_EPOCH_W-1:0] stamp;
  wire [LOP_W-1:0] lop_data;
  wire pass;
  wire skid_ready;
  wire fill_cand;
  wire [AW_LOP_W-1:0] code_out;

  // gap slots, requests, retries and resync are not in this build: the
  // epochs keep their reset value, declarations and resyncs are taken and
  // dropped, and every fill candidate is freed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NC; i = i + 1) begin
        epoch_q[i] <= {AW_EPOCH_W{1'b0}};
      end
    end
  end

  genvar chan;
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_epoch
      assign seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] = epoch_q[chan];
    end
  endgenerate

  assign pass = (arb_lop_code != AW_LOP_GAP_DECLARE) && (arb_lop_code != AW_LOP_RESYNC);
  assign fill_cand = (arb_lop_code == AW_LOP_FILL_CAND);
  assign code_out = fill_cand ? AW_LOP_FREE_PKT : arb_lop_code;
  assign rec_lop_ready = pass ? skid_ready : 1'b1;

  // epoch stamp on entry to an apply queue
  assign stamp = ((arb_lop_code == AW_LOP_APPLY) || (arb_lop_code == AW_LOP_MOVE_HELD)) ?
      epoch_q[arb_lop_chan] : {AW_EPOCH_W{1'b0}};

  aw_skid #(
      .WIDTH(LOP_W)
  ) u_lop_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(arb_lop_valid && pass),
      .in_ready(skid_ready),
      .in_data({code_out, arb_lop_pkt, arb_lop_chan, stamp}),
      .out_valid(seq_lop_valid),
      .out_ready(pb_lop_ready),
      .out_data(lop_data)
  );

  assign seq_lop_code  = lop_data[LOP_W-1-:AW_LOP_W];
  assign seq_lop_pkt   = lop_data[AW_CHAN_W+AW_EPOCH_W+:CELL_W];
  assign seq_lop_chan  = lop_data[AW_EPOCH_W+:AW_CHAN_W];
  assign seq_lop_epoch = lop_data[AW_EPOCH_W-1:0];
  assign seq_lop_slot  = {AW_GAP_W{1'b0}};

  // outcome of a freed fill candidate
  reg ev_valid_q;
  reg [2:0] ev_code_q;
  reg [1:0] ev_line_q;
  reg [AW_CHAN_W-1:0] ev_chan_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      ev_code_q  <= 3'd0;
      ev_line_q  <= 2'd0;
      ev_chan_q  <= {AW_CHAN_W{1'b0}};
    end else begin
      ev_valid_q <= arb_lop_valid && rec_lop_ready && fill_cand;
      ev_code_q  <= (arb_lop_line == AW_LINE_R) ? AW_VERDICT_REC_DROP : AW_VERDICT_DUP;
      ev_line_q  <= arb_lop_line;
      ev_chan_q  <= arb_lop_chan;
    end
  end

  assign rec_ev_valid = ev_valid_q;
  assign rec_ev_code  = ev_code_q;
  assign rec_ev_line  = ev_line_q;
  assign rec_ev_chan  = ev_chan_q;

  // hole events pass through
  reg hole_valid_q;
  reg [2:0] hole_code_q;
  reg [AW_CHAN_W-1:0] hole_chan_q;
  reg [63:0] hole_lo_q;
  reg [63:0] hole_hi_q;
  reg [63:0] hole_time_q;
  reg [63:0] hole_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hole_valid_q <= 1'b0;
    end else begin
      hole_valid_q <= arb_hole_valid;
    end
  end

  always @(posedge clk) begin
    hole_code_q <= arb_hole_code;
    hole_chan_q <= arb_hole_chan;
    hole_lo_q   <= arb_hole_lo;
    hole_hi_q   <= arb_hole_hi;
    hole_time_q <= arb_hole_time;
    hole_high_q <= arb_hole_high;
  end

  assign seq_hole_valid = hole_valid_q;
  assign seq_hole_code = hole_code_q;
  assign seq_hole_chan = hole_chan_q;
  assign seq_hole_lo = hole_lo_q;
  assign seq_hole_hi = hole_hi_q;
  assign seq_hole_time = hole_time_q;
  assign seq_hole_high = hole_high_q;

  // line events; the line timers change one line per cycle
  reg line_evt_q;
  reg [7:0] line_code_q;
  reg [31:0] line_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_evt_q  <= 1'b0;
      line_code_q <= 8'd0;
      line_data_q <= 32'd0;
    end else begin
      line_evt_q <= |{arb_line_down_pulse, arb_line_up_pulse};
      line_code_q <= (|arb_line_down_pulse) ? AW_EVT_LINE_DOWN : AW_EVT_LINE_UP;
      line_data_q <= {
        30'd0,
        (arb_line_down_pulse[2] || arb_line_up_pulse[2]) ?
          AW_LINE_R : ((arb_line_down_pulse[1] || arb_line_up_pulse[1]) ? AW_LINE_B : AW_LINE_A)
      };
    end
  end

  assign seq_evt_valid = {1'b0, line_evt_q, 1'b0};
  assign seq_evt_code  = {8'd0, line_code_q, 8'd0};
  assign seq_evt_data  = {32'd0, line_data_q, 32'd0};
  assign seq_rsy_pend  = {NC{1'b0}};
  assign seq_rtx_sent  = 1'b0;

  // no requests in this build
  assign m_rtx_tdata   = {AW_DATA_W{1'b0}};
  assign m_rtx_tkeep   = {AW_KEEP_W{1'b0}};
  assign m_rtx_tlast   = 1'b0;
  assign m_rtx_tvalid  = 1'b0;

  wire unused_later;
  assign unused_later = &{
    1'b0,
    ptp_time,
    cfg_retry_timer,
    cfg_rtx_dst_mac,
    cfg_rtx_src_mac,
    cfg_rtx_src_ip,
    cfg_rtx_dst_ip,
    cfg_rtx_src_port,
    cfg_rtx_dst_port,
    arb_lop_seq,
    arb_lop_time,
    arb_lop_sess,
    arb_lop_high,
    arb_lop_count,
    arb_lop_cause,
    pb_watermark,
    tbl_sweep_pass,
    m_rtx_tready
  };

endmodule
