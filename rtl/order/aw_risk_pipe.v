module aw_risk_pipe #(
    parameter integer N_INST = 16384
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      sys_ready,
    input  wire [              63:0] ptp_time,
    input  wire [             255:0] cfg_class_max_qty,
    input  wire [             255:0] cfg_class_thresh,
    input  wire [            4095:0] cfg_limit,
    input  wire [            2047:0] cfg_rate,
    input  wire [              63:0] cfg_rate_wr,
    input  wire                      ctl_expo_req,
    input  wire [               5:0] ctl_expo_client,
    output wire                      rp_expo_valid,
    output wire [              63:0] rp_expo_value,
    input  wire                      op_ord_valid,
    input  wire [               7:0] op_ord_type,
    input  wire [               7:0] op_ord_side,
    input  wire [              31:0] op_ord_inst,
    input  wire [              63:0] op_ord_coid,
    input  wire [              63:0] op_ord_orig,
    input  wire [              31:0] op_ord_price,
    input  wire [              31:0] op_ord_qty,
    input  wire [               5:0] op_ord_sess,
    input  wire [               5:0] op_ord_client,
    input  wire                      op_ord_sess_en,
    input  wire                      op_ord_malformed,
    output wire                      rp_ord_room,
    output wire                      rp_hold_slot,
    output reg                       rp_tbl_rd_valid,
    output reg  [$clog2(N_INST)-1:0] rp_tbl_rd_inst,
    input  wire [             159:0] tbl_rp_rd_data,
    input  wire [             127:0] seq_chan_epoch,
    input  wire [              31:0] wd_dark,
    input  wire [              31:0] wd_open,
    input  wire [            2047:0] wd_since,
    input  wire                      kc_kill_global,
    input  wire [              63:0] kc_kill_client,
    input  wire [              31:0] kc_kill_chan,
    output reg                       rp_kc_rd_valid,
    output reg  [$clog2(N_INST)-1:0] rp_kc_rd_inst,
    input  wire                      kc_rp_inst_kill,
    input  wire                      kc_mc_valid,
    output wire                      rp_mc_ready,
    input  wire [               1:0] kc_mc_scope,
    input  wire [              15:0] kc_mc_target,
    input  wire [               7:0] kc_mc_cause,
    input  wire [              63:0] kc_mc_time,
    input  wire [              63:0] s_exe_tdata,
    input  wire [               7:0] s_exe_tkeep,
    input  wire                      s_exe_tlast,
    input  wire                      s_exe_tvalid,
    output wire                      s_exe_tready,
    output wire [              63:0] m_me_tdata,
    output wire [               7:0] m_me_tkeep,
    output wire                      m_me_tlast,
    output wire                      m_me_tvalid,
    input  wire                      m_me_tready,
    output wire [              63:0] m_ses_tdata,
    output wire [               7:0] m_ses_tkeep,
    output wire                      m_ses_tlast,
    output wire [               5:0] m_ses_tuser,
    output wire                      m_ses_tvalid,
    input  wire                      m_ses_tready,
    output wire                      rp_dec_valid,
    output reg                       rp_dec_accept,
    output reg  [               7:0] rp_dec_reason,
    output wire [               5:0] rp_dec_client,
    output wire                      rp_dec_sess_en,
    output wire [              63:0] rp_dec_time,
    output reg                       rp_evt_valid,
    output wire [               7:0] rp_evt_code,
    output reg  [              31:0] rp_evt_data
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);

  // stage numbers are edges after the last beat
  localparam integer FIRST = 2;
  localparam integer READ = AW_RP_SAMPLE_EDGE;
  localparam integer KILL = AW_RP_KILL_EDGE;
  localparam integer LAST = AW_RP_KILL_EDGE + 1;
  localparam integer NEAR_FIRST = 5;

  // carried order fields
  localparam integer P_TYPE = 0;
  localparam integer P_SIDE = P_TYPE + 8;
  localparam integer P_INST = P_SIDE + 1;
  localparam integer P_COID = P_INST + 32;
  localparam integer P_ORIG = P_COID + 64;
  localparam integer P_PRICE = P_ORIG + 64;
  localparam integer P_QTY = P_PRICE + AW_PRICE_W;
  localparam integer P_SESS = P_QTY + AW_QTY_W;
  localparam integer P_CLIENT = P_SESS + AW_SESS_W;
  localparam integer P_SESS_EN = P_CLIENT + AW_CLIENT_W;
  localparam integer P_MALFORMED = P_SESS_EN + 1;
  localparam integer PAY_W = P_MALFORMED + 1;

  integer                     stage;

  // order pipeline
  reg     [       LAST:FIRST] valid_q;
  reg     [        PAY_W-1:0] pay_q            [FIRST:LAST];
  reg     [    AW_TIME_W-1:0] time_q           [ READ:LAST];
  reg     [AW_NOTIONAL_W-1:0] notional_q       [    6:LAST];

  // channel epochs of the order's read edge, held until the gate uses them
  reg     [            127:0] epoch_all_s4;

  // gate and decision
  wire    [  AW_REASON_W-1:0] gate_reason_s10;
  wire    [    AW_CHAN_W-1:0] gate_chan_s10;
  wire                        gate_cfg_s10;
  reg     [  AW_REASON_W-1:0] reason_s11;
  reg     [    AW_CHAN_W-1:0] chan_s11;
  reg                         cfg_s11;
  reg     [  AW_REASON_W-1:0] reason_s12;
  reg                         kill_s12;
  wire                        rate_bad_s12;
  wire                        exposure_bad_s12;
  wire                        killed_s12;
  wire                        cancel_s12;
  wire                        reach_rate_s12;
  wire                        accept_s12;
  wire                        reserve_s12;
  reg     [  AW_REASON_W-1:0] reason_next;

  // execution reports and their events
  wire                        ep_rel_valid;
  wire    [  AW_CLIENT_W-1:0] ep_rel_client;
  wire    [  AW_CLIENT_W-1:0] ep_next_client;
  wire    [AW_NOTIONAL_W-1:0] ep_next_amount;
  wire    [AW_NOTIONAL_W-1:0] ep_rel_amount;
  wire                        ep_bad_valid;
  wire    [  AW_CLIENT_W-1:0] ep_bad_client;
  wire                        ex_refuse_valid;
  wire    [  AW_CLIENT_W-1:0] ex_refuse_client;
  wire                        bad_evt_valid;
  wire                        bad_evt_ready;
  wire    [  AW_CLIENT_W-1:0] bad_evt_client;
  wire                        bad_evt_in_ready;
  wire    [              2:0] bad_evt_count;

  // multiplier
  wire                        mul_in_valid;
  wire                        mul_out_valid;
  wire    [AW_NOTIONAL_W-1:0] mul_out_product;

  // output queue control
  reg     [              3:0] inflight;
  reg                         me_near;
  wire    [           LAST:1] valid_all;
  wire    [       LAST:FIRST] live;

  // stage valid and well-formed order masks
  assign valid_all = {valid_q, op_ord_valid};

  genvar g;
  generate
    for (g = FIRST; g <= LAST; g = g + 1) begin : g_live
      assign live[g] = valid_q[g] && !pay_q[g][P_MALFORMED];
    end
  endgenerate

  // stage 2 onward: order fields shift with the order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {(LAST - FIRST + 1) {1'b0}};
    end else begin
      valid_q <= {valid_q[LAST-1:FIRST], op_ord_valid};
    end
  end

  always @(posedge clk) begin
    pay_q[FIRST] <= {
      op_ord_malformed,
      op_ord_sess_en,
      op_ord_client,
      op_ord_sess,
      op_ord_qty,
      op_ord_price,
      op_ord_orig,
      op_ord_coid,
      op_ord_inst,
      op_ord_side[0],
      op_ord_type
    };
    for (stage = FIRST + 1; stage <= LAST; stage = stage + 1) begin
      pay_q[stage] <= pay_q[stage-1];
    end
  end

  // stage 3: table read, sampled by the table at the read edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_tbl_rd_valid <= 1'b0;
    end else begin
      rp_tbl_rd_valid <= live[READ-2];
    end
  end

  always @(posedge clk) begin
    rp_tbl_rd_inst <= pay_q[READ-2][P_INST+:INST_W];
  end

  // stage 4: time and channel epochs at the read edge. The watchdog state of
  // the same edge is taken by the gate at edge 8.
  always @(posedge clk) begin
    time_q[READ] <= ptp_time;
    for (stage = READ + 1; stage <= LAST; stage = stage + 1) begin
      time_q[stage] <= time_q[stage-1];
    end
    if (live[READ-1]) begin
      epoch_all_s4 <= seq_chan_epoch;
    end
  end

  // notional over stages 3 to 5
  assign mul_in_valid = live[FIRST];

  aw_mul32 u_notional (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mul_in_valid),
      .in_a       (pay_q[FIRST][P_PRICE+:AW_PRICE_W]),
      .in_b       (pay_q[FIRST][P_QTY+:AW_QTY_W]),
      .out_valid  (mul_out_valid),
      .out_product(mul_out_product)
  );

  always @(posedge clk) begin
    notional_q[6] <= mul_out_product;
    for (stage = 7; stage <= LAST; stage = stage + 1) begin
      notional_q[stage] <= notional_q[stage-1];
    end
  end

  // stages 7 to 10: instrument gate on the entry loaded at edge 6
  aw_risk_gate u_gate (
      .clk              (clk),
      .tbl_rp_rd_data   (tbl_rp_rd_data),
      .epoch_all_s4     (epoch_all_s4),
      .wd_dark          (wd_dark),
      .wd_open          (wd_open),
      .wd_since         (wd_since),
      .cfg_class_max_qty(cfg_class_max_qty),
      .cfg_class_thresh (cfg_class_thresh),
      .price_s6         (pay_q[6][P_PRICE+:AW_PRICE_W]),
      .qty_s7           (pay_q[7][P_QTY+:AW_QTY_W]),
      .time_s8          (time_q[8]),
      .gate_reason_s10  (gate_reason_s10),
      .gate_chan_s10    (gate_chan_s10),
      .gate_cfg_s10     (gate_cfg_s10)
  );

  // stage 9: instrument kill read, sampled at edge 10. The kill controller
  // registers the map word at edge 11 and loads the kill bit at edge 12.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_kc_rd_valid <= 1'b0;
    end else begin
      rp_kc_rd_valid <= live[KILL-4];
    end
  end

  always @(posedge clk) begin
    rp_kc_rd_inst <= pay_q[KILL-4][P_INST+:INST_W];
  end

  // stages 11 and 12 carry the gate verdict beside the rate and exposure
  // engines; the kill scopes are taken at the decision edge
  always @(posedge clk) begin
    chan_s11 <= gate_chan_s10;
    cfg_s11 <= gate_cfg_s10;
    reason_s11 <= gate_reason_s10;
    reason_s12 <= reason_s11;

    // the channel scope uses the entry's channel, which an entry that is not
    // configured does not have.
    kill_s12 <= kc_kill_global || kc_kill_client[pay_q[KILL-1][P_CLIENT+:AW_CLIENT_W]] ||
        (cfg_s11 && kc_kill_chan[chan_s11]);
  end

  // stage 13: decision
  assign killed_s12 = kill_s12 || kc_rp_inst_kill;
  assign cancel_s12 = (pay_q[KILL][P_TYPE+:8] == AW_ORD_CANCEL);
  assign reach_rate_s12 = live[KILL] && pay_q[KILL][P_SESS_EN] && !killed_s12 && !cancel_s12 &&
      (reason_s12 == AW_RSN_NONE);

  always @(*) begin
    if (pay_q[KILL][P_MALFORMED]) begin
      reason_next = AW_RSN_MALFORMED;
    end else if (!pay_q[KILL][P_SESS_EN]) begin
      reason_next = AW_RSN_SESSION;
    end else if (killed_s12) begin
      reason_next = AW_RSN_KILLED;
    end else if (cancel_s12) begin
      reason_next = AW_RSN_NONE;
    end else if (reason_s12 != AW_RSN_NONE) begin
      reason_next = reason_s12;
    end else if (rate_bad_s12) begin
      reason_next = AW_RSN_RATE;
    end else if (exposure_bad_s12) begin
      reason_next = AW_RSN_EXPOSURE;
    end else begin
      reason_next = AW_RSN_NONE;
    end
  end

  assign accept_s12  = (reason_next == AW_RSN_NONE);
  assign reserve_s12 = reach_rate_s12 && accept_s12;

  always @(posedge clk) begin
    rp_dec_reason <= reason_next;
    rp_dec_accept <= accept_s12;
  end

  assign rp_dec_valid = valid_q[LAST];

  // queue demand and the mass-cancel window
  always @(*) begin
    inflight = 4'd0;
    for (stage = 1; stage <= LAST; stage = stage + 1) begin
      inflight = inflight + {3'd0, valid_all[stage]};
    end
    me_near = 1'b0;
    for (stage = NEAR_FIRST; stage <= LAST; stage = stage + 1) begin
      me_near = me_near || (live[stage] && pay_q[stage][P_SESS_EN]);
    end
  end

  aw_risk_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .sys_ready       (sys_ready),
      .ord_valid_s13   (valid_q[LAST]),
      .ord_accept_s13  (rp_dec_accept),
      .ord_reason_s13  (rp_dec_reason),
      .ord_type_s13    (pay_q[LAST][P_TYPE+:8]),
      .ord_side_s13    (pay_q[LAST][P_SIDE]),
      .ord_inst_s13    (pay_q[LAST][P_INST+:32]),
      .ord_coid_s13    (pay_q[LAST][P_COID+:64]),
      .ord_orig_s13    (pay_q[LAST][P_ORIG+:64]),
      .ord_price_s13   (pay_q[LAST][P_PRICE+:AW_PRICE_W]),
      .ord_qty_s13     (pay_q[LAST][P_QTY+:AW_QTY_W]),
      .ord_sess_s13    (pay_q[LAST][P_SESS+:AW_SESS_W]),
      .ord_client_s13  (pay_q[LAST][P_CLIENT+:AW_CLIENT_W]),
      .ord_time_s13    (time_q[LAST]),
      .ord_notional_s13(notional_q[LAST]),
      .ord_inflight    (inflight),
      .ord_me_near     (me_near),
      .rp_ord_room     (rp_ord_room),
      .rp_hold_slot    (rp_hold_slot),
      .kc_mc_valid     (kc_mc_valid),
      .rp_mc_ready     (rp_mc_ready),
      .kc_mc_scope     (kc_mc_scope),
      .kc_mc_target    (kc_mc_target),
      .kc_mc_cause     (kc_mc_cause),
      .kc_mc_time      (kc_mc_time),
      .m_me_tdata      (m_me_tdata),
      .m_me_tkeep      (m_me_tkeep),
      .m_me_tlast      (m_me_tlast),
      .m_me_tvalid     (m_me_tvalid),
      .m_me_tready     (m_me_tready),
      .m_ses_tdata     (m_ses_tdata),
      .m_ses_tkeep     (m_ses_tkeep),
      .m_ses_tlast     (m_ses_tlast),
      .m_ses_tuser     (m_ses_tuser),
      .m_ses_tvalid    (m_ses_tvalid),
      .m_ses_tready    (m_ses_tready)
  );

  // rate and exposure engines
  aw_credit_rate u_rate (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_rate     (cfg_rate),
      .cfg_rate_wr  (cfg_rate_wr),
      .ord_valid_s5 (live[5]),
      .ord_client_s5(pay_q[5][P_CLIENT+:AW_CLIENT_W]),
      .ord_time_s5  (time_q[5]),
      .ord_reach    (reach_rate_s12),
      .ord_accept   (accept_s12),
      .rt_bad_s12   (rate_bad_s12)
  );

  aw_credit_expo u_expo (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_limit       (cfg_limit),
      .ord_valid_s6    (live[6]),
      .ord_client_s6   (pay_q[6][P_CLIENT+:AW_CLIENT_W]),
      .ord_notional_s6 (notional_q[6]),
      .ord_commit      (reserve_s12),
      .ex_bad_s12      (exposure_bad_s12),
      .ep_rel_valid    (ep_rel_valid),
      .ep_rel_client   (ep_rel_client),
      .ep_next_client  (ep_next_client),
      .ep_next_amount  (ep_next_amount),
      .ep_rel_amount   (ep_rel_amount),
      .ex_refuse_valid (ex_refuse_valid),
      .ex_refuse_client(ex_refuse_client),
      .ctl_expo_req    (ctl_expo_req),
      .ctl_expo_client (ctl_expo_client),
      .rp_expo_valid   (rp_expo_valid),
      .rp_expo_value   (rp_expo_value)
  );

  // execution reports
  aw_exe_parse u_exe (
      .clk           (clk),
      .rst_n         (rst_n),
      .sys_ready     (sys_ready),
      .s_tdata       (s_exe_tdata),
      .s_tkeep       (s_exe_tkeep),
      .s_tlast       (s_exe_tlast),
      .s_tvalid      (s_exe_tvalid),
      .s_tready      (s_exe_tready),
      .ep_rel_valid  (ep_rel_valid),
      .ep_rel_client (ep_rel_client),
      .ep_next_client(ep_next_client),
      .ep_next_amount(ep_next_amount),
      .ep_rel_amount (ep_rel_amount),
      .ep_bad_valid  (ep_bad_valid),
      .ep_bad_client (ep_bad_client)
  );

  // report events: a refused release goes first, malformed reports queue
  // behind it. A report ends at most once a cycle and a release at most once
  // in four, so the queue never fills.
  aw_fifo #(
      .DEPTH(4),
      .WIDTH(AW_CLIENT_W)
  ) u_bad_evt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ep_bad_valid),
      .in_ready (bad_evt_in_ready),
      .in_data  (ep_bad_client),
      .out_valid(bad_evt_valid),
      .out_ready(bad_evt_ready),
      .out_data (bad_evt_client),
      .count    (bad_evt_count)
  );

  assign bad_evt_ready = !ex_refuse_valid;
  assign rp_evt_code   = AW_EVT_EXE_REFUSED;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_evt_valid <= 1'b0;
      rp_evt_data  <= {AW_EVT_DATA_W{1'b0}};
    end else begin
      rp_evt_valid <= ex_refuse_valid || bad_evt_valid;
      if (ex_refuse_valid) begin
        rp_evt_data <= {16'd0, AW_EXE_RSN_NEGATIVE, 2'b00, ex_refuse_client};
      end else if (bad_evt_valid) begin
        rp_evt_data <= {16'd0, AW_EXE_RSN_MALFORMED, 2'b00, bad_evt_client};
      end
    end
  end

  // decision record for the reject-rate buckets
  assign rp_dec_client  = pay_q[LAST][P_CLIENT+:AW_CLIENT_W];
  assign rp_dec_sess_en = pay_q[LAST][P_SESS_EN];
  assign rp_dec_time    = time_q[LAST];

  wire unused_inputs;
  assign unused_inputs = &{1'b0, op_ord_side[7:1], mul_out_valid, bad_evt_in_ready, bad_evt_count};

endmodule
