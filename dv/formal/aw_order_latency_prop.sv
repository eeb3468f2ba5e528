module aw_order_latency_prop #(
    parameter integer N_INST = 16,
    parameter integer CHECK = 0
) (
    input wire clk,
    input wire [63:0] ptp_time,
    input wire [63:0] s_ord_tdata,
    input wire [7:0] s_ord_tkeep,
    input wire s_ord_tlast,
    input wire [5:0] s_ord_tuser,
    input wire s_ord_tvalid,
    input wire [383:0] cfg_sess_client,
    input wire [63:0] cfg_sess_en,
    input wire [255:0] cfg_class_max_qty,
    input wire [255:0] cfg_class_thresh,
    input wire [4095:0] cfg_limit,
    input wire [2047:0] cfg_rate,
    input wire [63:0] cfg_rate_wr,
    input wire ctl_expo_req,
    input wire [5:0] ctl_expo_client,
    input wire [159:0] tbl_rp_rd_data,
    input wire [127:0] seq_chan_epoch,
    input wire [31:0] wd_dark,
    input wire [31:0] wd_open,
    input wire [2047:0] wd_since,
    input wire kc_kill_global,
    input wire [63:0] kc_kill_client,
    input wire [31:0] kc_kill_chan,
    input wire kc_rp_inst_kill,
    input wire [1:0] kc_mc_scope,
    input wire [15:0] kc_mc_target,
    input wire [7:0] kc_mc_cause,
    input wire [63:0] kc_mc_time,
    input wire [63:0] s_exe_tdata,
    input wire [7:0] s_exe_tkeep,
    input wire s_exe_tlast,
    input wire s_exe_tvalid
);

  localparam integer INST_W = $clog2(N_INST);
  localparam integer LATENCY = 16;
  localparam integer SPACING = 8;

  // properties checked: the answer's latency, the decision edge, or kills
  localparam integer CHECK_LATENCY = 0;
  localparam integer CHECK_DECISION = 1;
  localparam integer CHECK_KILL = 2;

  // one reset cycle, then run
  reg init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // system ready, outputs always ready and no mass-cancel
  wire sys_ready = 1'b1;
  wire m_me_tready = 1'b1;
  wire m_ses_tready = 1'b1;
  wire kc_mc_valid = 1'b0;

  wire s_ord_tready;
  wire rp_ord_room;
  wire rp_hold_slot;
  wire op_ord_valid;
  wire [7:0] op_ord_type;
  wire [7:0] op_ord_side;
  wire [31:0] op_ord_inst;
  wire [63:0] op_ord_coid;
  wire [63:0] op_ord_orig;
  wire [31:0] op_ord_price;
  wire [31:0] op_ord_qty;
  wire [5:0] op_ord_sess;
  wire [5:0] op_ord_client;
  wire op_ord_sess_en;
  wire op_ord_malformed;
  wire m_me_tlast;
  wire m_me_tvalid;
  wire m_ses_tlast;
  wire m_ses_tvalid;
  wire rp_dec_valid;
  wire rp_dec_accept;
  wire [5:0] rp_dec_client;

  aw_ord_parse #(
      .N_INST(N_INST)
  ) u_ord_parse (
      .clk             (clk),
      .rst_n           (rst_n),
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

  aw_risk_pipe #(
      .N_INST(N_INST)
  ) u_risk_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .sys_ready        (sys_ready),
      .ptp_time         (ptp_time),
      .cfg_class_max_qty(cfg_class_max_qty),
      .cfg_class_thresh (cfg_class_thresh),
      .cfg_limit        (cfg_limit),
      .cfg_rate         (cfg_rate),
      .cfg_rate_wr      (cfg_rate_wr),
      .ctl_expo_req     (ctl_expo_req),
      .ctl_expo_client  (ctl_expo_client),
      .rp_expo_valid    (),
      .rp_expo_value    (),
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
      .rp_tbl_rd_valid  (),
      .rp_tbl_rd_inst   (),
      .tbl_rp_rd_data   (tbl_rp_rd_data),
      .seq_chan_epoch   (seq_chan_epoch),
      .wd_dark          (wd_dark),
      .wd_open          (wd_open),
      .wd_since         (wd_since),
      .kc_kill_global   (kc_kill_global),
      .kc_kill_client   (kc_kill_client),
      .kc_kill_chan     (kc_kill_chan),
      .rp_kc_rd_valid   (),
      .rp_kc_rd_inst    (),
      .kc_rp_inst_kill  (kc_rp_inst_kill),
      .kc_mc_valid      (kc_mc_valid),
      .rp_mc_ready      (),
      .kc_mc_scope      (kc_mc_scope),
      .kc_mc_target     (kc_mc_target),
      .kc_mc_cause      (kc_mc_cause),
      .kc_mc_time       (kc_mc_time),
      .s_exe_tdata      (s_exe_tdata),
      .s_exe_tkeep      (s_exe_tkeep),
      .s_exe_tlast      (s_exe_tlast),
      .s_exe_tvalid     (s_exe_tvalid),
      .s_exe_tready     (),
      .m_me_tdata       (),
      .m_me_tkeep       (),
      .m_me_tlast       (m_me_tlast),
      .m_me_tvalid      (m_me_tvalid),
      .m_me_tready      (m_me_tready),
      .m_ses_tdata      (),
      .m_ses_tkeep      (),
      .m_ses_tlast      (m_ses_tlast),
      .m_ses_tuser      (),
      .m_ses_tvalid     (m_ses_tvalid),
      .m_ses_tready     (m_ses_tready),
      .rp_dec_valid     (rp_dec_valid),
      .rp_dec_accept    (rp_dec_accept),
      .rp_dec_reason    (),
      .rp_dec_client    (rp_dec_client),
      .rp_dec_sess_en   (),
      .rp_dec_time      (),
      .rp_evt_valid     (),
      .rp_evt_code      (),
      .rp_evt_data      ()
  );

  // frame ends, and whether each came a full order slot after the one before
  wire last_beat = s_ord_tvalid && s_ord_tready && s_ord_tlast;
  reg [3:0] since_last_q;
  wire spaced = (since_last_q >= SPACING);

  always @(posedge clk) begin
    if (!rst_n) begin
      since_last_q <= 4'd15;
    end else if (last_beat) begin
      since_last_q <= 4'd1;
    end else if (since_last_q != 4'd15) begin
      since_last_q <= since_last_q + 4'd1;
    end
  end

  // message starts on either output
  reg me_first_q;
  reg ses_first_q;
  wire me_start = m_me_tvalid && me_first_q;
  wire ses_start = m_ses_tvalid && ses_first_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      me_first_q  <= 1'b1;
      ses_first_q <= 1'b1;
    end else begin
      if (m_me_tvalid && m_me_tready) begin
        me_first_q <= m_me_tlast;
      end
      if (m_ses_tvalid && m_ses_tready) begin
        ses_first_q <= m_ses_tlast;
      end
    end
  end

  // spaced frame ends, LATENCY cycles back
  reg [LATENCY-1:0] due_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      due_q <= {LATENCY{1'b0}};
    end else begin
      due_q <= {due_q[LATENCY-2:0], last_beat && spaced};
    end
  end

  // a spaced frame is answered by exactly one message starting at edge 16
  // records of the parser, twelve cycles back
  reg [11:0] record_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_q <= 12'd0;
    end else begin
      record_q <= {record_q[10:0], op_ord_valid};
    end
  end

  // every record is decided exactly twelve cycles later, and nothing else is
  always @(*) begin
    if (rst_n && (CHECK == CHECK_DECISION)) begin
      assert (rp_dec_valid == record_q[11]);
    end
  end

  // kill state of the sampling cycles: the scalar scopes two cycles before the
  // decision output, the instrument's map read one cycle before
  reg [1:0] global_q;
  reg [63:0] client_q[0:1];
  reg inst_q;

  always @(posedge clk) begin
    global_q <= {global_q[0], kc_kill_global};
    client_q[0] <= kc_kill_client;
    client_q[1] <= client_q[0];
    inst_q <= kc_rp_inst_kill;
  end

  // no order is accepted under a global, client or instrument kill
  always @(*) begin
    if (rst_n && (CHECK == CHECK_KILL) && rp_dec_valid && rp_dec_accept) begin
      assert (!global_q[1]);
      assert (!client_q[1][rp_dec_client]);
      assert (!inst_q);
    end
  end

  always @(*) begin
    if (rst_n && (CHECK == CHECK_LATENCY) && due_q[LATENCY-1]) begin
      assert (me_start != ses_start);
      cover (me_start);
      cover (ses_start);
    end
  end

endmodule
