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
    input wire [2:0] rx_desc_valid,
    input wire [14:0] rx_desc_chan,
    input wire [95:0] rx_desc_sess,
    input wire [191:0] rx_desc_seq,
    input wire [17:0] rx_desc_mcnt,
    input wire [3*$clog2(BUF_CELLS)-1:0] rx_desc_first,
    input wire [3*$clog2(BUF_CELLS)-1:0] rx_desc_last,
    input wire [191:0] rx_desc_time,
    output wire seq_lop_valid,
    input wire pb_lop_ready,
    output wire [3:0] seq_lop_code,
    output wire [$clog2(BUF_CELLS)-1:0] seq_lop_pkt,
    output wire [4:0] seq_lop_chan,
    output wire [3:0] seq_lop_epoch,
    output wire [2:0] seq_lop_slot,
    input wire pb_watermark,
    input wire tbl_cm_valid,
    input wire [4:0] tbl_cm_chan,
    input wire [63:0] tbl_cm_seq,
    input wire tbl_cm_last,
    input wire tbl_sweep_pass,
    output wire [127:0] seq_chan_epoch,
    output wire [2:0] seq_line_up,
    output wire seq_ev_valid,
    output wire [2:0] seq_ev_code,
    output wire [1:0] seq_ev_line,
    output wire [4:0] seq_ev_chan,
    output wire [63:0] seq_ev_time,
    output wire seq_line_down_evt,
    output wire seq_line_up_evt,
    output wire seq_resync_evt,
    output wire [4:0] seq_resync_chan,
    output wire [63:0] m_rtx_tdata,
    output wire [7:0] m_rtx_tkeep,
    output wire m_rtx_tlast,
    output wire m_rtx_tvalid,
    input wire m_rtx_tready
);

  localparam integer CELL_W = $clog2(BUF_CELLS);

  wire arb_lop_valid;
  wire rec_lop_ready;
  wire [3:0] arb_lop_code;
  wire [CELL_W-1:0] arb_lop_pkt;
  wire [4:0] arb_lop_chan;
  wire [63:0] arb_lop_seq;

  // inputs for gap recovery, resync and requests, which come later
  wire unused_later;
  assign unused_later = &{
    1'b0,
    cfg_gap_timer,
    cfg_retry_timer,
    rx_desc_mcnt,
    rx_desc_last,
    pb_watermark,
    tbl_cm_valid,
    tbl_cm_chan,
    tbl_cm_seq,
    tbl_cm_last,
    tbl_sweep_pass,
    m_rtx_tready,
    arb_lop_seq
  };

  // classification, reorder ring and advance
  aw_feed_arb #(
      .BUF_CELLS(BUF_CELLS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_init_done(seq_init_done),
      .ptp_time(ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_chan(rx_desc_chan),
      .rx_desc_sess(rx_desc_sess),
      .rx_desc_seq(rx_desc_seq),
      .rx_desc_first(rx_desc_first),
      .rx_desc_time(rx_desc_time),
      .arb_lop_valid(arb_lop_valid),
      .rec_lop_ready(rec_lop_ready),
      .arb_lop_code(arb_lop_code),
      .arb_lop_pkt(arb_lop_pkt),
      .arb_lop_chan(arb_lop_chan),
      .arb_lop_seq(arb_lop_seq),
      .seq_line_up(seq_line_up),
      .seq_line_down_evt(seq_line_down_evt),
      .seq_line_up_evt(seq_line_up_evt),
      .seq_ev_valid(seq_ev_valid),
      .seq_ev_code(seq_ev_code),
      .seq_ev_line(seq_ev_line),
      .seq_ev_chan(seq_ev_chan),
      .seq_ev_time(seq_ev_time)
  );

  // epochs and the list op port
  aw_gap_rec #(
      .BUF_CELLS(BUF_CELLS)
  ) u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .arb_lop_valid(arb_lop_valid),
      .rec_lop_ready(rec_lop_ready),
      .arb_lop_code(arb_lop_code),
      .arb_lop_pkt(arb_lop_pkt),
      .arb_lop_chan(arb_lop_chan),
      .seq_lop_valid(seq_lop_valid),
      .pb_lop_ready(pb_lop_ready),
      .seq_lop_code(seq_lop_code),
      .seq_lop_pkt(seq_lop_pkt),
      .seq_lop_chan(seq_lop_chan),
      .seq_lop_epoch(seq_lop_epoch),
      .seq_lop_slot(seq_lop_slot),
      .seq_chan_epoch(seq_chan_epoch),
      .seq_resync_evt(seq_resync_evt),
      .seq_resync_chan(seq_resync_chan),
      .m_rtx_tdata(m_rtx_tdata),
      .m_rtx_tkeep(m_rtx_tkeep),
      .m_rtx_tlast(m_rtx_tlast),
      .m_rtx_tvalid(m_rtx_tvalid)
  );

endmodule
