module aw_feed_seq #(
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    output wire seq_init_done,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_line_timeout,
    input wire [31:0] cfg_gap_timer,
    input wire [31:0] cfg_retry_timer,
    input wire [47:0] cfg_rtx_dst_mac,
    input wire [47:0] cfg_rtx_src_mac,
    input wire [31:0] cfg_rtx_src_ip,
    input wire [31:0] cfg_rtx_dst_ip,
    input wire [15:0] cfg_rtx_src_port,
    input wire [15:0] cfg_rtx_dst_port,
    input wire [2:0] rx_desc_valid,
    input wire [14:0] rx_desc_chan,
    input wire [95:0] rx_desc_sess,
    input wire [191:0] rx_desc_seq,
    input wire [17:0] rx_desc_mcnt,
    input wire [3*$clog2(BUF_CELLS)-1:0] rx_desc_first,
    input wire [3*$clog2(BUF_CELLS)-1:0] rx_desc_last,
    input wire [191:0] rx_desc_time,
    output wire [2:0] seq_rx_room,
    output wire [2:0] seq_park_drop,
    output wire seq_lop_valid,
    input wire pb_lop_ready,
    output wire [3:0] seq_lop_code,
    output wire [$clog2(BUF_CELLS)-1:0] seq_lop_pkt,
    output wire [4:0] seq_lop_chan,
    output wire [3:0] seq_lop_epoch,
    output wire [2:0] seq_lop_slot,
    input wire pb_watermark,
    input wire [4:0] pb_gap_idle,
    input wire pb_gap_opened,
    input wire tbl_cm_valid,
    input wire [4:0] tbl_cm_chan,
    input wire [63:0] tbl_cm_seq,
    input wire tbl_cm_last,
    input wire tbl_sweep_pass,
    output wire [127:0] seq_chan_epoch,
    output wire [31:0] seq_rsy_pend,
    output wire [2:0] seq_line_up,
    output wire [1:0] seq_ev_valid,
    output wire [5:0] seq_ev_code,
    output wire [3:0] seq_ev_line,
    output wire [9:0] seq_ev_chan,
    output wire seq_hole_valid,
    output wire [2:0] seq_hole_code,
    output wire [4:0] seq_hole_chan,
    output wire [63:0] seq_hole_lo,
    output wire [63:0] seq_hole_hi,
    output wire [63:0] seq_hole_time,
    output wire [63:0] seq_hole_high,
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

  localparam integer CELL_W = $clog2(BUF_CELLS);

  wire arb_lop_valid;
  wire rec_lop_ready;
  wire [3:0] rec_gap_free;
  wire rec_decl_taken;
  wire [3:0] arb_lop_code;
  wire [CELL_W-1:0] arb_lop_pkt;
  wire [4:0] arb_lop_chan;
  wire [63:0] arb_lop_seq;
  wire [1:0] arb_lop_line;
  wire [63:0] arb_lop_time;
  wire [31:0] arb_lop_sess;
  wire [63:0] arb_lop_high;
  wire [12:0] arb_lop_count;
  wire [2:0] arb_lop_cause;
  wire arb_hole_valid;
  wire [2:0] arb_hole_code;
  wire [4:0] arb_hole_chan;
  wire [63:0] arb_hole_lo;
  wire [63:0] arb_hole_hi;
  wire [63:0] arb_hole_time;
  wire [63:0] arb_hole_high;
  wire [2:0] arb_line_down_pulse;
  wire [2:0] arb_line_up_pulse;
  wire arb_ev_valid;
  wire [2:0] arb_ev_code;
  wire [1:0] arb_ev_line;
  wire [4:0] arb_ev_chan;
  wire rec_ev_valid;
  wire [2:0] rec_ev_code;
  wire [1:0] rec_ev_line;
  wire [4:0] rec_ev_chan;

  // the watchdog takes commits and message counts from their sources
  wire unused_inputs;
  assign unused_inputs = &{1'b0, rx_desc_mcnt, rx_desc_last, tbl_cm_valid, tbl_cm_chan, tbl_cm_seq, tbl_cm_last};

  // classification, hole records, claims, reorder ring and walk
  aw_feed_arb #(
      .BUF_CELLS(BUF_CELLS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_init_done(seq_init_done),
      .ptp_time(ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .cfg_gap_timer(cfg_gap_timer),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_chan(rx_desc_chan),
      .rx_desc_sess(rx_desc_sess),
      .rx_desc_seq(rx_desc_seq),
      .rx_desc_first(rx_desc_first),
      .rx_desc_time(rx_desc_time),
      .seq_rx_room(seq_rx_room),
      .arb_park_drop(seq_park_drop),
      .arb_lop_valid(arb_lop_valid),
      .rec_lop_ready(rec_lop_ready),
      .rec_gap_free(rec_gap_free),
      .rec_decl_taken(rec_decl_taken),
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
      .arb_hole_lo(arb_hole_lo),
      .arb_hole_hi(arb_hole_hi),
      .arb_hole_time(arb_hole_time),
      .arb_hole_high(arb_hole_high),
      .arb_line_down_pulse(arb_line_down_pulse),
      .arb_line_up_pulse(arb_line_up_pulse),
      .seq_line_up(seq_line_up),
      .arb_ev_valid(arb_ev_valid),
      .arb_ev_code(arb_ev_code),
      .arb_ev_line(arb_ev_line),
      .arb_ev_chan(arb_ev_chan)
  );

  // gaps, requests, epochs and the list op port
  aw_gap_rec #(
      .BUF_CELLS(BUF_CELLS)
  ) u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .ptp_time(ptp_time),
      .cfg_retry_timer(cfg_retry_timer),
      .cfg_rtx_dst_mac(cfg_rtx_dst_mac),
      .cfg_rtx_src_mac(cfg_rtx_src_mac),
      .cfg_rtx_src_ip(cfg_rtx_src_ip),
      .cfg_rtx_dst_ip(cfg_rtx_dst_ip),
      .cfg_rtx_src_port(cfg_rtx_src_port),
      .cfg_rtx_dst_port(cfg_rtx_dst_port),
      .arb_lop_valid(arb_lop_valid),
      .rec_lop_ready(rec_lop_ready),
      .rec_gap_free(rec_gap_free),
      .rec_decl_taken(rec_decl_taken),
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
      .arb_hole_lo(arb_hole_lo),
      .arb_hole_hi(arb_hole_hi),
      .arb_hole_time(arb_hole_time),
      .arb_hole_high(arb_hole_high),
      .arb_line_down_pulse(arb_line_down_pulse),
      .arb_line_up_pulse(arb_line_up_pulse),
      .seq_lop_valid(seq_lop_valid),
      .pb_lop_ready(pb_lop_ready),
      .seq_lop_code(seq_lop_code),
      .seq_lop_pkt(seq_lop_pkt),
      .seq_lop_chan(seq_lop_chan),
      .seq_lop_epoch(seq_lop_epoch),
      .seq_lop_slot(seq_lop_slot),
      .pb_watermark(pb_watermark),
      .pb_gap_idle(pb_gap_idle),
      .pb_gap_opened(pb_gap_opened),
      .tbl_sweep_pass(tbl_sweep_pass),
      .seq_chan_epoch(seq_chan_epoch),
      .seq_rsy_pend(seq_rsy_pend),
      .seq_hole_valid(seq_hole_valid),
      .seq_hole_code(seq_hole_code),
      .seq_hole_chan(seq_hole_chan),
      .seq_hole_lo(seq_hole_lo),
      .seq_hole_hi(seq_hole_hi),
      .seq_hole_time(seq_hole_time),
      .seq_hole_high(seq_hole_high),
      .rec_ev_valid(rec_ev_valid),
      .rec_ev_code(rec_ev_code),
      .rec_ev_line(rec_ev_line),
      .rec_ev_chan(rec_ev_chan),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt_code(seq_evt_code),
      .seq_evt_data(seq_evt_data),
      .seq_rtx_sent(seq_rtx_sent),
      .m_rtx_tdata(m_rtx_tdata),
      .m_rtx_tkeep(m_rtx_tkeep),
      .m_rtx_tlast(m_rtx_tlast),
      .m_rtx_tvalid(m_rtx_tvalid),
      .m_rtx_tready(m_rtx_tready)
  );

  // outcome ports: 0 from the arbiter, 1 from gap recovery
  assign seq_ev_valid = {rec_ev_valid, arb_ev_valid};
  assign seq_ev_code  = {rec_ev_code, arb_ev_code};
  assign seq_ev_line  = {rec_ev_line, arb_ev_line};
  assign seq_ev_chan  = {rec_ev_chan, arb_ev_chan};

endmodule
