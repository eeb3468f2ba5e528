module aw_ptr_top #(
    parameter integer N_INST    = 16384,
    parameter integer BUF_CELLS = 4096
) (
    input  wire        clk,
    input  wire        rst_n,

    // feed line a
    input  wire [63:0] s_fa_tdata,
    input  wire [ 7:0] s_fa_tkeep,
    input  wire        s_fa_tlast,
    input  wire [ 0:0] s_fa_tuser,
    input  wire        s_fa_tvalid,
    output wire        s_fa_tready,

    // feed line b
    input  wire [63:0] s_fb_tdata,
    input  wire [ 7:0] s_fb_tkeep,
    input  wire        s_fb_tlast,
    input  wire [ 0:0] s_fb_tuser,
    input  wire        s_fb_tvalid,
    output wire        s_fb_tready,

    // recovery line
    input  wire [63:0] s_rr_tdata,
    input  wire [ 7:0] s_rr_tkeep,
    input  wire        s_rr_tlast,
    input  wire [ 0:0] s_rr_tuser,
    input  wire        s_rr_tvalid,
    output wire        s_rr_tready,

    // orders
    input  wire [63:0] s_ord_tdata,
    input  wire [ 7:0] s_ord_tkeep,
    input  wire        s_ord_tlast,
    input  wire [ 5:0] s_ord_tuser,
    input  wire        s_ord_tvalid,
    output wire        s_ord_tready,

    // execution reports
    input  wire [63:0] s_exe_tdata,
    input  wire [ 7:0] s_exe_tkeep,
    input  wire        s_exe_tlast,
    input  wire        s_exe_tvalid,
    output wire        s_exe_tready,

    // time and kill pins
    input  wire [63:0] ptp_time,
    input  wire [ 1:0] kill_pin,

    // apb4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,

    // matching engine
    output wire [63:0] m_me_tdata,
    output wire [ 7:0] m_me_tkeep,
    output wire        m_me_tlast,
    output wire        m_me_tvalid,
    input  wire        m_me_tready,

    // session layer
    output wire [63:0] m_ses_tdata,
    output wire [ 7:0] m_ses_tkeep,
    output wire        m_ses_tlast,
    output wire [ 5:0] m_ses_tuser,
    output wire        m_ses_tvalid,
    input  wire        m_ses_tready,

    // retransmission requests
    output wire [63:0] m_rtx_tdata,
    output wire [ 7:0] m_rtx_tkeep,
    output wire        m_rtx_tlast,
    output wire        m_rtx_tvalid,
    input  wire        m_rtx_tready,

    output wire        irq
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer INST_W = $clog2(N_INST);
  localparam integer NL = AW_N_LINE;

  // reset
  wire                               rst_sync_n;

  // control outputs
  wire                               sys_ready;
  wire [       NL*AW_N_CHAN*32-1:0]  cfg_map_group;
  wire [       NL*AW_N_CHAN*16-1:0]  cfg_map_port;
  wire [          NL*AW_N_CHAN-1:0]  cfg_map_en;
  wire [                      31:0]  cfg_line_timeout;
  wire [                      31:0]  cfg_gap_timer;
  wire [                      31:0]  cfg_retry_timer;
  wire [  AW_N_CLASS*AW_BAND_W-1:0]  cfg_class_band;
  wire [   AW_N_CLASS*AW_QTY_W-1:0]  cfg_class_max_qty;
  wire [           AW_N_CLASS*32-1:0] cfg_class_thresh;
  wire [AW_N_SESS*AW_CLIENT_W-1:0]   cfg_sess_client;
  wire [             AW_N_SESS-1:0]  cfg_sess_en;
  wire [         2*AW_SCOPE_W-1:0]   cfg_pin_scope;
  wire [   2*AW_KILL_TARGET_W-1:0]   cfg_pin_target;
  wire                               cfg_kill_auto;
  wire [                      47:0]  cfg_rtx_dst_mac;
  wire [                      47:0]  cfg_rtx_src_mac;
  wire [                      31:0]  cfg_rtx_src_ip;
  wire [                      31:0]  cfg_rtx_dst_ip;
  wire [                      15:0]  cfg_rtx_src_port;
  wire [                      15:0]  cfg_rtx_dst_port;
  wire [        AW_N_CLIENT*64-1:0]  cfg_limit;
  wire [        AW_N_CLIENT*32-1:0]  cfg_rate;
  wire [           AW_N_CLIENT-1:0]  cfg_rate_wr;
  wire [        AW_N_CLIENT*32-1:0]  cfg_rej_rate;
  wire [           AW_N_CLIENT-1:0]  cfg_rej_wr;
  wire                               ctl_expo_req;
  wire [           AW_CLIENT_W-1:0]  ctl_expo_client;

  // event ports, in code order
  wire [         AW_N_EVT_PORT-1:0]  evt_valid;
  wire [AW_N_EVT_PORT*AW_EVT_CODE_W-1:0] evt_code;
  wire [AW_N_EVT_PORT*AW_EVT_DATA_W-1:0] evt_data;

  // receivers
  wire [                    NL-1:0]  rx_free_take;
  wire [                    NL-1:0]  rx_cw_valid;
  wire [             NL*CELL_W-1:0]  rx_cw_cell;
  wire [       NL*AW_CELL_BITS-1:0]  rx_cw_data;
  wire [                    NL-1:0]  rx_cw_link;
  wire [             NL*CELL_W-1:0]  rx_cw_prev;
  wire [                    NL-1:0]  rx_desc_valid;
  wire [          NL*AW_CHAN_W-1:0]  rx_desc_chan;
  wire [         NL*AW_FSESS_W-1:0]  rx_desc_sess;
  wire [           NL*AW_SEQ_W-1:0]  rx_desc_seq;
  wire [          NL*AW_MCNT_W-1:0]  rx_desc_mcnt;
  wire [             NL*CELL_W-1:0]  rx_desc_first;
  wire [             NL*CELL_W-1:0]  rx_desc_last;
  wire [          NL*AW_TIME_W-1:0]  rx_desc_time;
  wire [                    NL-1:0]  rx_drop_valid;
  wire [         NL*AW_RXERR_W-1:0]  rx_drop_cause;
  wire [                    NL-1:0]  rx_drop_free;
  wire [             NL*CELL_W-1:0]  rx_drop_first;
  wire [             NL*CELL_W-1:0]  rx_drop_last;
  wire [                    NL-1:0]  rx_frame;

  // packet buffer
  wire                               pb_init_done;
  wire [                    NL-1:0]  pb_rx_free_valid;
  wire [             NL*CELL_W-1:0]  pb_rx_free_cell;
  wire                               pb_lop_ready;
  wire [             AW_N_CHAN-1:0]  pb_chan_ready;
  wire                               pb_pop_ready;
  wire                               pb_cell_valid;
  wire [          AW_CELL_BITS-1:0]  pb_cell_data;
  wire                               pb_cell_first;
  wire                               pb_cell_last;
  wire [             AW_CHAN_W-1:0]  pb_cell_chan;
  wire [              AW_SEQ_W-1:0]  pb_cell_seq;
  wire [            AW_EPOCH_W-1:0]  pb_cell_epoch;
  wire [             AW_MCNT_W-1:0]  pb_cell_mcnt;
  wire [                CELL_W:0]    pb_used_cells;
  wire                               pb_watermark;
  wire [                         4:0] pb_gap_idle;
  wire                               pb_gap_opened;

  // sequencing and recovery
  wire                               seq_init_done;
  wire [                    NL-1:0]  seq_rx_room;
  wire [                    NL-1:0]  seq_park_drop;
  wire                               seq_lop_valid;
  wire [              AW_LOP_W-1:0]  seq_lop_code;
  wire [                CELL_W-1:0]  seq_lop_pkt;
  wire [             AW_CHAN_W-1:0]  seq_lop_chan;
  wire [            AW_EPOCH_W-1:0]  seq_lop_epoch;
  wire [              AW_GAP_W-1:0]  seq_lop_slot;
  wire [  AW_N_CHAN*AW_EPOCH_W-1:0]  seq_chan_epoch;
  wire [             AW_N_CHAN-1:0]  seq_rsy_pend;
  wire [                    NL-1:0]  seq_line_up;
  wire [                       1:0]  seq_ev_valid;
  wire [        2*AW_VERDICT_W-1:0]  seq_ev_code;
  wire [           2*AW_LINE_W-1:0]  seq_ev_line;
  wire [           2*AW_CHAN_W-1:0]  seq_ev_chan;
  wire                               seq_hole_valid;
  wire [              AW_HEV_W-1:0]  seq_hole_code;
  wire [             AW_CHAN_W-1:0]  seq_hole_chan;
  wire [              AW_SEQ_W-1:0]  seq_hole_lo;
  wire [              AW_SEQ_W-1:0]  seq_hole_hi;
  wire [             AW_TIME_W-1:0]  seq_hole_time;
  wire [              AW_SEQ_W-1:0]  seq_hole_high;
  wire [                       2:0]  seq_evt_valid;
  wire [                      23:0]  seq_evt_code;
  wire [                      95:0]  seq_evt_data;
  wire                               seq_rtx_sent;

  wire unused_seq_chan;
  assign unused_seq_chan = &{1'b0, seq_ev_chan};

  // decoder
  wire                               dec_pop_valid;
  wire [             AW_CHAN_W-1:0]  dec_pop_chan;
  wire                               dec_cell_ready;
  wire                               dec_op_valid;
  wire [               AW_OP_W-1:0]  dec_op_type;
  wire [             AW_CHAN_W-1:0]  dec_op_chan;
  wire [              AW_SEQ_W-1:0]  dec_op_seq;
  wire [            AW_EPOCH_W-1:0]  dec_op_epoch;
  wire [          AW_INST_ID_W-1:0]  dec_op_inst;
  wire [           AW_STATUS_W-1:0]  dec_op_status;
  wire [            AW_PRICE_W-1:0]  dec_op_bid_px;
  wire [              AW_QTY_W-1:0]  dec_op_bid_qty;
  wire [            AW_PRICE_W-1:0]  dec_op_ask_px;
  wire [              AW_QTY_W-1:0]  dec_op_ask_qty;
  wire                               dec_op_last;

  // instrument table
  wire                               tbl_init_done;
  wire                               tbl_op_ready;
  wire [            AW_ENTRY_W-1:0]  tbl_rp_rd_data;
  wire                               tbl_ctl_req_ready;
  wire                               tbl_ctl_rsp_valid;
  wire [            AW_ENTRY_W-1:0]  tbl_ctl_rdata;
  wire                               tbl_cm_valid;
  wire [             AW_CHAN_W-1:0]  tbl_cm_chan;
  wire [              AW_SEQ_W-1:0]  tbl_cm_seq;
  wire [            AW_EPOCH_W-1:0]  tbl_cm_epoch;
  wire [          AW_INST_ID_W-1:0]  tbl_cm_inst;
  wire [               AW_OP_W-1:0]  tbl_cm_op;
  wire                               tbl_cm_unknown;
  wire                               tbl_cm_last;
  wire                               tbl_sweep_pass;

  // staleness watchdog
  wire [             AW_N_CHAN-1:0]  wd_dark;
  wire [             AW_N_CHAN-1:0]  wd_open;
  wire [   AW_N_CHAN*AW_TIME_W-1:0]  wd_since;
  wire                               wd_evt_valid;
  wire [         AW_EVT_CODE_W-1:0]  wd_evt_code;
  wire [         AW_EVT_DATA_W-1:0]  wd_evt_data;

  // order parser
  wire                               op_ord_valid;
  wire [                       7:0]  op_ord_type;
  wire [                       7:0]  op_ord_side;
  wire [                      31:0]  op_ord_inst;
  wire [                      63:0]  op_ord_coid;
  wire [                      63:0]  op_ord_orig;
  wire [            AW_PRICE_W-1:0]  op_ord_price;
  wire [              AW_QTY_W-1:0]  op_ord_qty;
  wire [             AW_SESS_W-1:0]  op_ord_sess;
  wire [           AW_CLIENT_W-1:0]  op_ord_client;
  wire                               op_ord_sess_en;
  wire                               op_ord_malformed;

  // risk pipeline
  wire                               rp_ord_room;
  wire                               rp_hold_slot;
  wire                               rp_tbl_rd_valid;
  wire [                INST_W-1:0]  rp_tbl_rd_inst;
  wire                               rp_kc_rd_valid;
  wire [                INST_W-1:0]  rp_kc_rd_inst;
  wire                               rp_mc_ready;
  wire                               rp_dec_valid;
  wire                               rp_dec_accept;
  wire [           AW_REASON_W-1:0]  rp_dec_reason;
  wire [           AW_CLIENT_W-1:0]  rp_dec_client;
  wire                               rp_dec_sess_en;
  wire [             AW_TIME_W-1:0]  rp_dec_time;
  wire                               rp_expo_valid;
  wire [         AW_NOTIONAL_W-1:0]  rp_expo_value;
  wire                               rp_evt_valid;
  wire [         AW_EVT_CODE_W-1:0]  rp_evt_code;
  wire [         AW_EVT_DATA_W-1:0]  rp_evt_data;

  // kill controller
  wire                               kc_init_done;
  wire                               kc_kill_global;
  wire [           AW_N_CLIENT-1:0]  kc_kill_client;
  wire [             AW_N_CHAN-1:0]  kc_kill_chan;
  wire                               kc_rp_inst_kill;
  wire                               kc_mc_valid;
  wire [            AW_SCOPE_W-1:0]  kc_mc_scope;
  wire [      AW_KILL_TARGET_W-1:0]  kc_mc_target;
  wire [            AW_CAUSE_W-1:0]  kc_mc_cause;
  wire [             AW_TIME_W-1:0]  kc_mc_time;
  wire [                       3:0]  kc_evt_valid;
  wire [                      31:0]  kc_evt_code;
  wire [                     127:0]  kc_evt_data;
  wire                               kc_kill_room;
  wire                               kc_pin_room;
  wire                               kc_kq_valid;
  wire                               kc_kq_hit;

  // control requests
  wire                               ctl_tbl_req_valid;
  wire [                       1:0]  ctl_tbl_cmd;
  wire [                INST_W-1:0]  ctl_tbl_addr;
  wire [             AW_CHAN_W-1:0]  ctl_tbl_chan;
  wire [            AW_CLASS_W-1:0]  ctl_tbl_class;
  wire                               ctl_kill_valid;
  wire [            AW_SCOPE_W-1:0]  ctl_kill_scope;
  wire [      AW_KILL_TARGET_W-1:0]  ctl_kill_target;
  wire                               ctl_rearm_valid;
  wire [            AW_SCOPE_W-1:0]  ctl_rearm_scope;
  wire [      AW_KILL_TARGET_W-1:0]  ctl_rearm_target;
  wire                               ctl_apb_write;
  wire                               ctl_kq_req;
  wire [                INST_W-1:0]  ctl_kq_inst;

  assign evt_valid = {
    wd_evt_valid,
    kc_evt_valid[3],
    rp_evt_valid,
    seq_evt_valid,
    kc_evt_valid[2:0]
  };
  assign evt_code = {
    wd_evt_code,
    kc_evt_code[3*AW_EVT_CODE_W+:AW_EVT_CODE_W],
    rp_evt_code,
    seq_evt_code,
    kc_evt_code[0+:3*AW_EVT_CODE_W]
  };
  assign evt_data = {
    wd_evt_data,
    kc_evt_data[3*AW_EVT_DATA_W+:AW_EVT_DATA_W],
    rp_evt_data,
    seq_evt_data,
    kc_evt_data[0+:3*AW_EVT_DATA_W]
  };

  aw_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // line receivers
  aw_line_rx #(
      .LINE     (0),
      .BUF_CELLS(BUF_CELLS)
  ) u_rx_a (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .sys_ready       (sys_ready),
      .seq_rx_room     (seq_rx_room[0]),
      .ptp_time        (ptp_time),
      .s_tdata         (s_fa_tdata),
      .s_tkeep         (s_fa_tkeep),
      .s_tlast         (s_fa_tlast),
      .s_tuser         (s_fa_tuser),
      .s_tvalid        (s_fa_tvalid),
      .s_tready        (s_fa_tready),
      .cfg_map_group   (cfg_map_group[0*AW_N_CHAN*32+:AW_N_CHAN*32]),
      .cfg_map_port    (cfg_map_port[0*AW_N_CHAN*16+:AW_N_CHAN*16]),
      .cfg_map_en      (cfg_map_en[0*AW_N_CHAN+:AW_N_CHAN]),
      .pb_rx_free_valid(pb_rx_free_valid[0]),
      .pb_rx_free_cell (pb_rx_free_cell[0*CELL_W+:CELL_W]),
      .rx_free_take    (rx_free_take[0]),
      .rx_cw_valid     (rx_cw_valid[0]),
      .rx_cw_cell      (rx_cw_cell[0*CELL_W+:CELL_W]),
      .rx_cw_data      (rx_cw_data[0*AW_CELL_BITS+:AW_CELL_BITS]),
      .rx_cw_link      (rx_cw_link[0]),
      .rx_cw_prev      (rx_cw_prev[0*CELL_W+:CELL_W]),
      .rx_desc_valid   (rx_desc_valid[0]),
      .rx_desc_chan    (rx_desc_chan[0*AW_CHAN_W+:AW_CHAN_W]),
      .rx_desc_sess    (rx_desc_sess[0*AW_FSESS_W+:AW_FSESS_W]),
      .rx_desc_seq     (rx_desc_seq[0*AW_SEQ_W+:AW_SEQ_W]),
      .rx_desc_mcnt    (rx_desc_mcnt[0*AW_MCNT_W+:AW_MCNT_W]),
      .rx_desc_first   (rx_desc_first[0*CELL_W+:CELL_W]),
      .rx_desc_last    (rx_desc_last[0*CELL_W+:CELL_W]),
      .rx_desc_time    (rx_desc_time[0*AW_TIME_W+:AW_TIME_W]),
      .rx_drop_valid   (rx_drop_valid[0]),
      .rx_drop_cause   (rx_drop_cause[0*AW_RXERR_W+:AW_RXERR_W]),
      .rx_drop_free    (rx_drop_free[0]),
      .rx_drop_first   (rx_drop_first[0*CELL_W+:CELL_W]),
      .rx_drop_last    (rx_drop_last[0*CELL_W+:CELL_W]),
      .rx_frame        (rx_frame[0])
  );

  aw_line_rx #(
      .LINE     (1),
      .BUF_CELLS(BUF_CELLS)
  ) u_rx_b (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .sys_ready       (sys_ready),
      .seq_rx_room     (seq_rx_room[1]),
      .ptp_time        (ptp_time),
      .s_tdata         (s_fb_tdata),
      .s_tkeep         (s_fb_tkeep),
      .s_tlast         (s_fb_tlast),
      .s_tuser         (s_fb_tuser),
      .s_tvalid        (s_fb_tvalid),
      .s_tready        (s_fb_tready),
      .cfg_map_group   (cfg_map_group[1*AW_N_CHAN*32+:AW_N_CHAN*32]),
      .cfg_map_port    (cfg_map_port[1*AW_N_CHAN*16+:AW_N_CHAN*16]),
      .cfg_map_en      (cfg_map_en[1*AW_N_CHAN+:AW_N_CHAN]),
      .pb_rx_free_valid(pb_rx_free_valid[1]),
      .pb_rx_free_cell (pb_rx_free_cell[1*CELL_W+:CELL_W]),
      .rx_free_take    (rx_free_take[1]),
      .rx_cw_valid     (rx_cw_valid[1]),
      .rx_cw_cell      (rx_cw_cell[1*CELL_W+:CELL_W]),
      .rx_cw_data      (rx_cw_data[1*AW_CELL_BITS+:AW_CELL_BITS]),
      .rx_cw_link      (rx_cw_link[1]),
      .rx_cw_prev      (rx_cw_prev[1*CELL_W+:CELL_W]),
      .rx_desc_valid   (rx_desc_valid[1]),
      .rx_desc_chan    (rx_desc_chan[1*AW_CHAN_W+:AW_CHAN_W]),
      .rx_desc_sess    (rx_desc_sess[1*AW_FSESS_W+:AW_FSESS_W]),
      .rx_desc_seq     (rx_desc_seq[1*AW_SEQ_W+:AW_SEQ_W]),
      .rx_desc_mcnt    (rx_desc_mcnt[1*AW_MCNT_W+:AW_MCNT_W]),
      .rx_desc_first   (rx_desc_first[1*CELL_W+:CELL_W]),
      .rx_desc_last    (rx_desc_last[1*CELL_W+:CELL_W]),
      .rx_desc_time    (rx_desc_time[1*AW_TIME_W+:AW_TIME_W]),
      .rx_drop_valid   (rx_drop_valid[1]),
      .rx_drop_cause   (rx_drop_cause[1*AW_RXERR_W+:AW_RXERR_W]),
      .rx_drop_free    (rx_drop_free[1]),
      .rx_drop_first   (rx_drop_first[1*CELL_W+:CELL_W]),
      .rx_drop_last    (rx_drop_last[1*CELL_W+:CELL_W]),
      .rx_frame        (rx_frame[1])
  );

  aw_line_rx #(
      .LINE     (2),
      .BUF_CELLS(BUF_CELLS)
  ) u_rx_r (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .sys_ready       (sys_ready),
      .seq_rx_room     (seq_rx_room[2]),
      .ptp_time        (ptp_time),
      .s_tdata         (s_rr_tdata),
      .s_tkeep         (s_rr_tkeep),
      .s_tlast         (s_rr_tlast),
      .s_tuser         (s_rr_tuser),
      .s_tvalid        (s_rr_tvalid),
      .s_tready        (s_rr_tready),
      .cfg_map_group   (cfg_map_group[2*AW_N_CHAN*32+:AW_N_CHAN*32]),
      .cfg_map_port    (cfg_map_port[2*AW_N_CHAN*16+:AW_N_CHAN*16]),
      .cfg_map_en      (cfg_map_en[2*AW_N_CHAN+:AW_N_CHAN]),
      .pb_rx_free_valid(pb_rx_free_valid[2]),
      .pb_rx_free_cell (pb_rx_free_cell[2*CELL_W+:CELL_W]),
      .rx_free_take    (rx_free_take[2]),
      .rx_cw_valid     (rx_cw_valid[2]),
      .rx_cw_cell      (rx_cw_cell[2*CELL_W+:CELL_W]),
      .rx_cw_data      (rx_cw_data[2*AW_CELL_BITS+:AW_CELL_BITS]),
      .rx_cw_link      (rx_cw_link[2]),
      .rx_cw_prev      (rx_cw_prev[2*CELL_W+:CELL_W]),
      .rx_desc_valid   (rx_desc_valid[2]),
      .rx_desc_chan    (rx_desc_chan[2*AW_CHAN_W+:AW_CHAN_W]),
      .rx_desc_sess    (rx_desc_sess[2*AW_FSESS_W+:AW_FSESS_W]),
      .rx_desc_seq     (rx_desc_seq[2*AW_SEQ_W+:AW_SEQ_W]),
      .rx_desc_mcnt    (rx_desc_mcnt[2*AW_MCNT_W+:AW_MCNT_W]),
      .rx_desc_first   (rx_desc_first[2*CELL_W+:CELL_W]),
      .rx_desc_last    (rx_desc_last[2*CELL_W+:CELL_W]),
      .rx_desc_time    (rx_desc_time[2*AW_TIME_W+:AW_TIME_W]),
      .rx_drop_valid   (rx_drop_valid[2]),
      .rx_drop_cause   (rx_drop_cause[2*AW_RXERR_W+:AW_RXERR_W]),
      .rx_drop_free    (rx_drop_free[2]),
      .rx_drop_first   (rx_drop_first[2*CELL_W+:CELL_W]),
      .rx_drop_last    (rx_drop_last[2*CELL_W+:CELL_W]),
      .rx_frame        (rx_frame[2])
  );

  // packet buffer and list manager
  aw_pkt_buf #(
      .BUF_CELLS(BUF_CELLS)
  ) u_pkt_buf (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .pb_init_done    (pb_init_done),
      .pb_rx_free_valid(pb_rx_free_valid),
      .pb_rx_free_cell (pb_rx_free_cell),
      .rx_free_take    (rx_free_take),
      .rx_cw_valid     (rx_cw_valid),
      .rx_cw_cell      (rx_cw_cell),
      .rx_cw_data      (rx_cw_data),
      .rx_cw_link      (rx_cw_link),
      .rx_cw_prev      (rx_cw_prev),
      .rx_desc_valid   (rx_desc_valid),
      .rx_desc_chan    (rx_desc_chan),
      .rx_desc_seq     (rx_desc_seq),
      .rx_desc_mcnt    (rx_desc_mcnt),
      .rx_desc_first   (rx_desc_first),
      .rx_desc_last    (rx_desc_last),
      .rx_drop_valid   (rx_drop_valid),
      .rx_drop_free    (rx_drop_free),
      .rx_drop_first   (rx_drop_first),
      .rx_drop_last    (rx_drop_last),
      .seq_lop_valid   (seq_lop_valid),
      .pb_lop_ready    (pb_lop_ready),
      .seq_lop_code    (seq_lop_code),
      .seq_lop_pkt     (seq_lop_pkt),
      .seq_lop_chan    (seq_lop_chan),
      .seq_lop_epoch   (seq_lop_epoch),
      .seq_lop_slot    (seq_lop_slot),
      .pb_chan_ready   (pb_chan_ready),
      .dec_pop_valid   (dec_pop_valid),
      .pb_pop_ready    (pb_pop_ready),
      .dec_pop_chan    (dec_pop_chan),
      .pb_cell_valid   (pb_cell_valid),
      .dec_cell_ready  (dec_cell_ready),
      .pb_cell_data    (pb_cell_data),
      .pb_cell_first   (pb_cell_first),
      .pb_cell_last    (pb_cell_last),
      .pb_cell_chan    (pb_cell_chan),
      .pb_cell_seq     (pb_cell_seq),
      .pb_cell_epoch   (pb_cell_epoch),
      .pb_cell_mcnt    (pb_cell_mcnt),
      .pb_used_cells   (pb_used_cells),
      .pb_watermark    (pb_watermark),
      .pb_gap_idle     (pb_gap_idle),
      .pb_gap_opened   (pb_gap_opened)
  );

  // feed arbiter with gap recovery and apply order
  aw_feed_seq #(
      .BUF_CELLS(BUF_CELLS)
  ) u_feed_seq (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .seq_init_done   (seq_init_done),
      .ptp_time        (ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .cfg_gap_timer   (cfg_gap_timer),
      .cfg_retry_timer (cfg_retry_timer),
      .cfg_rtx_dst_mac (cfg_rtx_dst_mac),
      .cfg_rtx_src_mac (cfg_rtx_src_mac),
      .cfg_rtx_src_ip  (cfg_rtx_src_ip),
      .cfg_rtx_dst_ip  (cfg_rtx_dst_ip),
      .cfg_rtx_src_port(cfg_rtx_src_port),
      .cfg_rtx_dst_port(cfg_rtx_dst_port),
      .rx_desc_valid   (rx_desc_valid),
      .rx_desc_chan    (rx_desc_chan),
      .rx_desc_sess    (rx_desc_sess),
      .rx_desc_seq     (rx_desc_seq),
      .rx_desc_mcnt    (rx_desc_mcnt),
      .rx_desc_first   (rx_desc_first),
      .rx_desc_last    (rx_desc_last),
      .rx_desc_time    (rx_desc_time),
      .seq_rx_room     (seq_rx_room),
      .seq_park_drop   (seq_park_drop),
      .seq_lop_valid   (seq_lop_valid),
      .pb_lop_ready    (pb_lop_ready),
      .seq_lop_code    (seq_lop_code),
      .seq_lop_pkt     (seq_lop_pkt),
      .seq_lop_chan    (seq_lop_chan),
      .seq_lop_epoch   (seq_lop_epoch),
      .seq_lop_slot    (seq_lop_slot),
      .pb_watermark    (pb_watermark),
      .pb_gap_idle     (pb_gap_idle),
      .pb_gap_opened   (pb_gap_opened),
      .tbl_cm_valid    (tbl_cm_valid),
      .tbl_cm_chan     (tbl_cm_chan),
      .tbl_cm_seq      (tbl_cm_seq),
      .tbl_cm_last     (tbl_cm_last),
      .tbl_sweep_pass  (tbl_sweep_pass),
      .seq_chan_epoch  (seq_chan_epoch),
      .seq_rsy_pend    (seq_rsy_pend),
      .seq_line_up     (seq_line_up),
      .seq_ev_valid    (seq_ev_valid),
      .seq_ev_code     (seq_ev_code),
      .seq_ev_line     (seq_ev_line),
      .seq_ev_chan     (seq_ev_chan),
      .seq_hole_valid  (seq_hole_valid),
      .seq_hole_code   (seq_hole_code),
      .seq_hole_chan   (seq_hole_chan),
      .seq_hole_lo     (seq_hole_lo),
      .seq_hole_hi     (seq_hole_hi),
      .seq_hole_time   (seq_hole_time),
      .seq_hole_high   (seq_hole_high),
      .seq_evt_valid   (seq_evt_valid),
      .seq_evt_code    (seq_evt_code),
      .seq_evt_data    (seq_evt_data),
      .seq_rtx_sent    (seq_rtx_sent),
      .m_rtx_tdata     (m_rtx_tdata),
      .m_rtx_tkeep     (m_rtx_tkeep),
      .m_rtx_tlast     (m_rtx_tlast),
      .m_rtx_tvalid    (m_rtx_tvalid),
      .m_rtx_tready    (m_rtx_tready)
  );

  // message decoder
  aw_msg_dec u_msg_dec (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .pb_chan_ready (pb_chan_ready),
      .dec_pop_valid (dec_pop_valid),
      .pb_pop_ready  (pb_pop_ready),
      .dec_pop_chan  (dec_pop_chan),
      .pb_cell_valid (pb_cell_valid),
      .dec_cell_ready(dec_cell_ready),
      .pb_cell_data  (pb_cell_data),
      .pb_cell_first (pb_cell_first),
      .pb_cell_last  (pb_cell_last),
      .pb_cell_chan  (pb_cell_chan),
      .pb_cell_seq   (pb_cell_seq),
      .pb_cell_epoch (pb_cell_epoch),
      .pb_cell_mcnt  (pb_cell_mcnt),
      .dec_op_valid  (dec_op_valid),
      .tbl_op_ready  (tbl_op_ready),
      .dec_op_type   (dec_op_type),
      .dec_op_chan   (dec_op_chan),
      .dec_op_seq    (dec_op_seq),
      .dec_op_epoch  (dec_op_epoch),
      .dec_op_inst   (dec_op_inst),
      .dec_op_status (dec_op_status),
      .dec_op_bid_px (dec_op_bid_px),
      .dec_op_bid_qty(dec_op_bid_qty),
      .dec_op_ask_px (dec_op_ask_px),
      .dec_op_ask_qty(dec_op_ask_qty),
      .dec_op_last   (dec_op_last)
  );

  // instrument table
  aw_inst_tbl #(
      .N_INST(N_INST)
  ) u_inst_tbl (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .tbl_init_done    (tbl_init_done),
      .cfg_class_band   (cfg_class_band),
      .seq_chan_epoch   (seq_chan_epoch),
      .dec_op_valid     (dec_op_valid),
      .tbl_op_ready     (tbl_op_ready),
      .dec_op_type      (dec_op_type),
      .dec_op_chan      (dec_op_chan),
      .dec_op_seq       (dec_op_seq),
      .dec_op_epoch     (dec_op_epoch),
      .dec_op_inst      (dec_op_inst),
      .dec_op_status    (dec_op_status),
      .dec_op_bid_px    (dec_op_bid_px),
      .dec_op_bid_qty   (dec_op_bid_qty),
      .dec_op_ask_px    (dec_op_ask_px),
      .dec_op_ask_qty   (dec_op_ask_qty),
      .dec_op_last      (dec_op_last),
      .rp_tbl_rd_valid  (rp_tbl_rd_valid),
      .rp_tbl_rd_inst   (rp_tbl_rd_inst),
      .tbl_rp_rd_data   (tbl_rp_rd_data),
      .ctl_tbl_req_valid(ctl_tbl_req_valid),
      .tbl_ctl_req_ready(tbl_ctl_req_ready),
      .ctl_tbl_cmd      (ctl_tbl_cmd),
      .ctl_tbl_addr     (ctl_tbl_addr),
      .ctl_tbl_chan     (ctl_tbl_chan),
      .ctl_tbl_class    (ctl_tbl_class),
      .tbl_ctl_rsp_valid(tbl_ctl_rsp_valid),
      .tbl_ctl_rdata    (tbl_ctl_rdata),
      .tbl_cm_valid     (tbl_cm_valid),
      .tbl_cm_chan      (tbl_cm_chan),
      .tbl_cm_seq       (tbl_cm_seq),
      .tbl_cm_epoch     (tbl_cm_epoch),
      .tbl_cm_inst      (tbl_cm_inst),
      .tbl_cm_op        (tbl_cm_op),
      .tbl_cm_unknown   (tbl_cm_unknown),
      .tbl_cm_last      (tbl_cm_last),
      .tbl_sweep_pass   (tbl_sweep_pass)
  );

  // staleness watchdog
  aw_stale_wd u_stale_wd (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ptp_time        (ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .rx_desc_valid   (rx_desc_valid[1:0]),
      .rx_desc_chan    (rx_desc_chan[2*AW_CHAN_W-1:0]),
      .rx_desc_time    (rx_desc_time[2*AW_TIME_W-1:0]),
      .seq_hole_valid  (seq_hole_valid),
      .seq_hole_code   (seq_hole_code),
      .seq_hole_chan   (seq_hole_chan),
      .seq_hole_lo     (seq_hole_lo),
      .seq_hole_hi     (seq_hole_hi),
      .seq_hole_time   (seq_hole_time),
      .seq_hole_high   (seq_hole_high),
      .seq_rsy_pend    (seq_rsy_pend),
      .tbl_cm_valid    (tbl_cm_valid),
      .tbl_cm_chan     (tbl_cm_chan),
      .tbl_cm_seq      (tbl_cm_seq),
      .tbl_cm_last     (tbl_cm_last),
      .wd_dark         (wd_dark),
      .wd_open         (wd_open),
      .wd_since        (wd_since),
      .wd_evt_valid    (wd_evt_valid),
      .wd_evt_code     (wd_evt_code),
      .wd_evt_data     (wd_evt_data)
  );

  // order parser
  aw_ord_parse #(
      .N_INST(N_INST)
  ) u_ord_parse (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .sys_ready       (sys_ready),
      .s_tdata         (s_ord_tdata),
      .s_tkeep         (s_ord_tkeep),
      .s_tlast         (s_ord_tlast),
      .s_tuser         (s_ord_tuser),
      .s_tvalid        (s_ord_tvalid),
      .s_tready        (s_ord_tready),
      .cfg_sess_client (cfg_sess_client),
      .cfg_sess_en     (cfg_sess_en),
      .rp_ord_room     (rp_ord_room),
      .rp_hold_slot    (rp_hold_slot),
      .op_ord_valid    (op_ord_valid),
      .op_ord_type     (op_ord_type),
      .op_ord_side     (op_ord_side),
      .op_ord_inst     (op_ord_inst),
      .op_ord_coid     (op_ord_coid),
      .op_ord_orig     (op_ord_orig),
      .op_ord_price    (op_ord_price),
      .op_ord_qty      (op_ord_qty),
      .op_ord_sess     (op_ord_sess),
      .op_ord_client   (op_ord_client),
      .op_ord_sess_en  (op_ord_sess_en),
      .op_ord_malformed(op_ord_malformed)
  );

  // risk pipeline
  aw_risk_pipe #(
      .N_INST(N_INST)
  ) u_risk_pipe (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .sys_ready        (sys_ready),
      .ptp_time         (ptp_time),
      .cfg_class_max_qty(cfg_class_max_qty),
      .cfg_class_thresh (cfg_class_thresh),
      .cfg_limit        (cfg_limit),
      .cfg_rate         (cfg_rate),
      .cfg_rate_wr      (cfg_rate_wr),
      .ctl_expo_req     (ctl_expo_req),
      .ctl_expo_client  (ctl_expo_client),
      .rp_expo_valid    (rp_expo_valid),
      .rp_expo_value    (rp_expo_value),
      .op_ord_valid     (op_ord_valid),
      .op_ord_type      (op_ord_type),
      .op_ord_side      (op_ord_side),
      .op_ord_inst      (op_ord_inst),
      .op_ord_coid      (op_ord_coid),
      .op_ord_orig      (op_ord_orig),
      .op_ord_price     (op_ord_price),
      .op_ord_qty       (op_ord_qty),
      .op_ord_sess      (op_ord_sess),
      .op_ord_client    (op_ord_client),
      .op_ord_sess_en   (op_ord_sess_en),
      .op_ord_malformed (op_ord_malformed),
      .rp_ord_room      (rp_ord_room),
      .rp_hold_slot     (rp_hold_slot),
      .rp_tbl_rd_valid  (rp_tbl_rd_valid),
      .rp_tbl_rd_inst   (rp_tbl_rd_inst),
      .tbl_rp_rd_data   (tbl_rp_rd_data),
      .seq_chan_epoch   (seq_chan_epoch),
      .wd_dark          (wd_dark),
      .wd_open          (wd_open),
      .wd_since         (wd_since),
      .kc_kill_global   (kc_kill_global),
      .kc_kill_client   (kc_kill_client),
      .kc_kill_chan     (kc_kill_chan),
      .rp_kc_rd_valid   (rp_kc_rd_valid),
      .rp_kc_rd_inst    (rp_kc_rd_inst),
      .kc_rp_inst_kill  (kc_rp_inst_kill),
      .kc_mc_valid      (kc_mc_valid),
      .rp_mc_ready      (rp_mc_ready),
      .kc_mc_scope      (kc_mc_scope),
      .kc_mc_target     (kc_mc_target),
      .kc_mc_cause      (kc_mc_cause),
      .kc_mc_time       (kc_mc_time),
      .s_exe_tdata      (s_exe_tdata),
      .s_exe_tkeep      (s_exe_tkeep),
      .s_exe_tlast      (s_exe_tlast),
      .s_exe_tvalid     (s_exe_tvalid),
      .s_exe_tready     (s_exe_tready),
      .m_me_tdata       (m_me_tdata),
      .m_me_tkeep       (m_me_tkeep),
      .m_me_tlast       (m_me_tlast),
      .m_me_tvalid      (m_me_tvalid),
      .m_me_tready      (m_me_tready),
      .m_ses_tdata      (m_ses_tdata),
      .m_ses_tkeep      (m_ses_tkeep),
      .m_ses_tlast      (m_ses_tlast),
      .m_ses_tuser      (m_ses_tuser),
      .m_ses_tvalid     (m_ses_tvalid),
      .m_ses_tready     (m_ses_tready),
      .rp_dec_valid     (rp_dec_valid),
      .rp_dec_accept    (rp_dec_accept),
      .rp_dec_reason    (rp_dec_reason),
      .rp_dec_client    (rp_dec_client),
      .rp_dec_sess_en   (rp_dec_sess_en),
      .rp_dec_time      (rp_dec_time),
      .rp_evt_valid     (rp_evt_valid),
      .rp_evt_code      (rp_evt_code),
      .rp_evt_data      (rp_evt_data)
  );

  // kill controller
  aw_kill_ctl #(
      .N_INST(N_INST)
  ) u_kill_ctl (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .sys_ready       (sys_ready),
      .kc_init_done    (kc_init_done),
      .ptp_time        (ptp_time),
      .kill_pin        (kill_pin),
      .cfg_pin_scope   (cfg_pin_scope),
      .cfg_pin_target  (cfg_pin_target),
      .seq_line_up     (seq_line_up),
      .cfg_kill_auto   (cfg_kill_auto),
      .cfg_rej_rate    (cfg_rej_rate),
      .cfg_rej_wr      (cfg_rej_wr),
      .ctl_kill_valid  (ctl_kill_valid),
      .ctl_kill_scope  (ctl_kill_scope),
      .ctl_kill_target (ctl_kill_target),
      .ctl_rearm_valid (ctl_rearm_valid),
      .ctl_rearm_scope (ctl_rearm_scope),
      .ctl_rearm_target(ctl_rearm_target),
      .ctl_apb_write   (ctl_apb_write),
      .ctl_kq_req      (ctl_kq_req),
      .ctl_kq_inst     (ctl_kq_inst),
      .kc_kq_valid     (kc_kq_valid),
      .kc_kq_hit       (kc_kq_hit),
      .kc_kill_global  (kc_kill_global),
      .kc_kill_client  (kc_kill_client),
      .kc_kill_chan    (kc_kill_chan),
      .rp_kc_rd_valid  (rp_kc_rd_valid),
      .rp_kc_rd_inst   (rp_kc_rd_inst),
      .kc_rp_inst_kill (kc_rp_inst_kill),
      .kc_mc_valid     (kc_mc_valid),
      .rp_mc_ready     (rp_mc_ready),
      .kc_mc_scope     (kc_mc_scope),
      .kc_mc_target    (kc_mc_target),
      .kc_mc_cause     (kc_mc_cause),
      .kc_mc_time      (kc_mc_time),
      .rp_dec_valid    (rp_dec_valid),
      .rp_dec_accept   (rp_dec_accept),
      .rp_dec_reason   (rp_dec_reason),
      .rp_dec_client   (rp_dec_client),
      .rp_dec_sess_en  (rp_dec_sess_en),
      .rp_dec_time     (rp_dec_time),
      .kc_evt_valid    (kc_evt_valid),
      .kc_evt_code     (kc_evt_code),
      .kc_evt_data     (kc_evt_data),
      .kc_kill_room    (kc_kill_room),
      .kc_pin_room     (kc_pin_room)
  );

  // control, registers and interrupt
  aw_ctrl #(
      .N_INST   (N_INST),
      .BUF_CELLS(BUF_CELLS)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ptp_time         (ptp_time),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .pb_init_done     (pb_init_done),
      .seq_init_done    (seq_init_done),
      .tbl_init_done    (tbl_init_done),
      .kc_init_done     (kc_init_done),
      .sys_ready        (sys_ready),
      .cfg_map_group    (cfg_map_group),
      .cfg_map_port     (cfg_map_port),
      .cfg_map_en       (cfg_map_en),
      .cfg_line_timeout (cfg_line_timeout),
      .cfg_gap_timer    (cfg_gap_timer),
      .cfg_retry_timer  (cfg_retry_timer),
      .cfg_class_band   (cfg_class_band),
      .cfg_class_max_qty(cfg_class_max_qty),
      .cfg_class_thresh (cfg_class_thresh),
      .cfg_sess_client  (cfg_sess_client),
      .cfg_sess_en      (cfg_sess_en),
      .cfg_pin_scope    (cfg_pin_scope),
      .cfg_pin_target   (cfg_pin_target),
      .cfg_kill_auto    (cfg_kill_auto),
      .cfg_rtx_dst_mac  (cfg_rtx_dst_mac),
      .cfg_rtx_src_mac  (cfg_rtx_src_mac),
      .cfg_rtx_src_ip   (cfg_rtx_src_ip),
      .cfg_rtx_dst_ip   (cfg_rtx_dst_ip),
      .cfg_rtx_src_port (cfg_rtx_src_port),
      .cfg_rtx_dst_port (cfg_rtx_dst_port),
      .cfg_limit        (cfg_limit),
      .cfg_rate         (cfg_rate),
      .cfg_rate_wr      (cfg_rate_wr),
      .cfg_rej_rate     (cfg_rej_rate),
      .cfg_rej_wr       (cfg_rej_wr),
      .ctl_expo_req     (ctl_expo_req),
      .ctl_expo_client  (ctl_expo_client),
      .rp_expo_valid    (rp_expo_valid),
      .rp_expo_value    (rp_expo_value),
      .ctl_tbl_req_valid(ctl_tbl_req_valid),
      .tbl_ctl_req_ready(tbl_ctl_req_ready),
      .ctl_tbl_cmd      (ctl_tbl_cmd),
      .ctl_tbl_addr     (ctl_tbl_addr),
      .ctl_tbl_chan     (ctl_tbl_chan),
      .ctl_tbl_class    (ctl_tbl_class),
      .tbl_ctl_rsp_valid(tbl_ctl_rsp_valid),
      .tbl_ctl_rdata    (tbl_ctl_rdata),
      .ctl_kill_valid   (ctl_kill_valid),
      .ctl_kill_scope   (ctl_kill_scope),
      .ctl_kill_target  (ctl_kill_target),
      .ctl_rearm_valid  (ctl_rearm_valid),
      .ctl_rearm_scope  (ctl_rearm_scope),
      .ctl_rearm_target (ctl_rearm_target),
      .ctl_apb_write    (ctl_apb_write),
      .ctl_kq_req       (ctl_kq_req),
      .ctl_kq_inst      (ctl_kq_inst),
      .kc_kq_valid      (kc_kq_valid),
      .kc_kq_hit        (kc_kq_hit),
      .kc_kill_global   (kc_kill_global),
      .kc_kill_client   (kc_kill_client),
      .kc_kill_chan     (kc_kill_chan),
      .kc_kill_room     (kc_kill_room),
      .kc_pin_room      (kc_pin_room),
      .seq_line_up      (seq_line_up),
      .pb_used_cells    (pb_used_cells),
      .rx_drop_valid    (rx_drop_valid),
      .rx_drop_cause    (rx_drop_cause),
      .rx_frame         (rx_frame),
      .seq_park_drop    (seq_park_drop),
      .seq_ev_valid     (seq_ev_valid),
      .seq_ev_code      (seq_ev_code),
      .seq_ev_line      (seq_ev_line),
      .seq_rtx_sent     (seq_rtx_sent),
      .evt_valid        (evt_valid),
      .evt_code         (evt_code),
      .evt_data         (evt_data),
      .tbl_cm_valid     (tbl_cm_valid),
      .tbl_cm_unknown   (tbl_cm_unknown),
      .tbl_cm_op        (tbl_cm_op),
      .tbl_cm_last      (tbl_cm_last),
      .rp_dec_valid     (rp_dec_valid),
      .rp_dec_accept    (rp_dec_accept),
      .rp_dec_reason    (rp_dec_reason)
  );

endmodule
