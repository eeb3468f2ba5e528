module aw_risk_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sys_ready,
    input  wire        ord_valid_s13,
    input  wire        ord_accept_s13,
    input  wire [ 7:0] ord_reason_s13,
    input  wire [ 7:0] ord_type_s13,
    input  wire        ord_side_s13,
    input  wire [31:0] ord_inst_s13,
    input  wire [63:0] ord_coid_s13,
    input  wire [63:0] ord_orig_s13,
    input  wire [31:0] ord_price_s13,
    input  wire [31:0] ord_qty_s13,
    input  wire [ 5:0] ord_sess_s13,
    input  wire [ 5:0] ord_client_s13,
    input  wire [63:0] ord_time_s13,
    input  wire [63:0] ord_notional_s13,
    input  wire [ 3:0] ord_inflight,
    input  wire        ord_me_near,
    output reg         rp_ord_room,
    output reg         rp_hold_slot,
    input  wire        kc_mc_valid,
    output reg         rp_mc_ready,
    input  wire [ 1:0] kc_mc_scope,
    input  wire [15:0] kc_mc_target,
    input  wire [ 7:0] kc_mc_cause,
    input  wire [63:0] kc_mc_time,
    output wire [63:0] m_me_tdata,
    output wire [ 7:0] m_me_tkeep,
    output wire        m_me_tlast,
    output wire        m_me_tvalid,
    input  wire        m_me_tready,
    output wire [63:0] m_ses_tdata,
    output wire [ 7:0] m_ses_tkeep,
    output wire        m_ses_tlast,
    output wire [ 5:0] m_ses_tuser,
    output wire        m_ses_tvalid,
    input  wire        m_ses_tready
);

  `include "aw_defs.vh"

  // message queues hold compact entries; the serializers expand them to beats
  localparam integer ME_DEPTH = 8;
  localparam integer SES_DEPTH = 8;
  localparam integer ME_COUNT_W = $clog2(ME_DEPTH + 1);
  localparam integer SES_COUNT_W = $clog2(SES_DEPTH + 1);
  localparam integer W = AW_DATA_W;
  localparam integer ME_ENTRY_W = 4 * W + AW_CLIENT_W + AW_TIME_W + AW_NOTIONAL_W;
  localparam integer SES_ENTRY_W = 3 * W + AW_SESS_W;
  localparam integer QUIET_W = 4;
  localparam [QUIET_W-1:0] QUIET_FULL = AW_ME_BEATS[QUIET_W-1:0];
  localparam [QUIET_W-1:0] QUIET_ONE = 1;
  localparam integer SUM_W = 5;
  localparam integer RETRY_W = 5;
  localparam [RETRY_W-1:0] RETRY_WAIT = 31;

  // orders not yet counted in ord_inflight when a room decision reaches the
  // parser, and one mass-cancel pushed on the same stale view.
  localparam [SUM_W-1:0] ORDER_MARGIN = 2;
  localparam [SUM_W-1:0] MC_MARGIN = 1;
  localparam [SUM_W-1:0] ME_LIMIT = ME_DEPTH[SUM_W-1:0];
  localparam [SUM_W-1:0] SES_LIMIT = SES_DEPTH[SUM_W-1:0];

  // m_me queue
  wire                   me_in_valid;
  wire                   me_in_ready;
  wire [ ME_ENTRY_W-1:0] me_in_data;
  wire                   me_out_valid;
  wire                   me_out_ready;
  wire [ ME_ENTRY_W-1:0] me_out_data;
  wire [ ME_COUNT_W-1:0] me_count;
  wire [            2:0] me_beat;
  reg  [          W-1:0] me_beat_data;

  // m_ses queue
  wire                   ses_in_valid;
  wire                   ses_in_ready;
  wire [SES_ENTRY_W-1:0] ses_in_data;
  wire                   ses_out_valid;
  wire                   ses_out_ready;
  wire [SES_ENTRY_W-1:0] ses_out_data;
  wire [SES_COUNT_W-1:0] ses_count;
  wire [            2:0] ses_beat;
  reg  [          W-1:0] ses_beat_data;

  // the queue depth rule keeps both queues from overflowing
  wire                   me_user_unused;
  wire                   unused_ready;
  assign unused_ready = &{1'b0, me_in_ready, ses_in_ready, me_user_unused};

  // mass-cancel slot
  reg  [   QUIET_W-1:0] me_quiet_q;
  wire [   QUIET_W-1:0] me_quiet_next;
  reg                   hold_sent_q;
  reg  [   RETRY_W-1:0] retry_q;
  wire                  retry_due;
  wire                  order_me_push;
  wire                  mc_take;

  // entry formats
  wire [         W-1:0] order_word0;
  wire [         W-1:0] mc_word0;
  wire [         W-1:0] order_notional;
  wire [ME_ENTRY_W-1:0] order_entry;
  wire [ME_ENTRY_W-1:0] mc_entry;
  wire [         W-1:0] reject_word0;
  wire [     SUM_W-1:0] me_demand;
  wire [     SUM_W-1:0] ses_demand;

  assign order_me_push = ord_valid_s13 && ord_accept_s13;
  assign mc_take = kc_mc_valid && rp_mc_ready;

  assign order_word0 = {
    ord_inst_s13,
    {(8 - AW_SESS_W) {1'b0}},
    ord_sess_s13,
    7'd0,
    ord_side_s13,
    AW_ORD_LEN,
    ord_type_s13
  };
  assign order_notional = (ord_type_s13 == AW_ORD_CANCEL) ? {W{1'b0}} : ord_notional_s13;
  assign order_entry = {
    order_notional,
    ord_time_s13,
    ord_client_s13,
    ord_qty_s13,
    ord_price_s13,
    ord_orig_s13,
    ord_coid_s13,
    order_word0
  };

  assign mc_word0 = {
    {(32 - AW_KILL_TARGET_W) {1'b0}},
    kc_mc_target,
    kc_mc_cause,
    {(8 - AW_SCOPE_W) {1'b0}},
    kc_mc_scope,
    AW_ORD_LEN,
    AW_ME_MASS_CANCEL
  };
  assign mc_entry = {{(ME_ENTRY_W - 2 * W) {1'b0}}, kc_mc_time, mc_word0};

  assign reject_word0 = {
    ord_inst_s13, ord_type_s13, ord_reason_s13, AW_SES_REJECT_LEN, AW_SES_REJECT
  };

  // queue inputs; the slot rule keeps an order and a mass-cancel from meeting
  assign me_in_valid = order_me_push || mc_take;
  assign me_in_data = mc_take ? mc_entry : order_entry;
  assign ses_in_valid = ord_valid_s13 && !ord_accept_s13;
  assign ses_in_data = {ord_sess_s13, ord_time_s13, ord_coid_s13, reject_word0};

  aw_fifo #(
      .DEPTH(ME_DEPTH),
      .WIDTH(ME_ENTRY_W)
  ) u_me_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (me_in_valid),
      .in_ready (me_in_ready),
      .in_data  (me_in_data),
      .out_valid(me_out_valid),
      .out_ready(me_out_ready),
      .out_data (me_out_data),
      .count    (me_count)
  );

  aw_fifo #(
      .DEPTH(SES_DEPTH),
      .WIDTH(SES_ENTRY_W)
  ) u_ses_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ses_in_valid),
      .in_ready (ses_in_ready),
      .in_data  (ses_in_data),
      .out_valid(ses_out_valid),
      .out_ready(ses_out_ready),
      .out_data (ses_out_data),
      .count    (ses_count)
  );

  // beat selects
  always @(*) begin
    case (me_beat)
      3'd0: me_beat_data = me_out_data[0*W+:W];
      3'd1: me_beat_data = me_out_data[1*W+:W];
      3'd2: me_beat_data = me_out_data[2*W+:W];
      3'd3: me_beat_data = me_out_data[3*W+:W];
      3'd4: me_beat_data = {{(W - AW_CLIENT_W) {1'b0}}, me_out_data[4*W+:AW_CLIENT_W]};
      3'd5: me_beat_data = me_out_data[4*W+AW_CLIENT_W+:AW_TIME_W];
      3'd6: me_beat_data = me_out_data[4*W+AW_CLIENT_W+AW_TIME_W+:AW_NOTIONAL_W];
      default: me_beat_data = {W{1'b0}};
    endcase
  end

  always @(*) begin
    case (ses_beat)
      3'd0: ses_beat_data = ses_out_data[0*W+:W];
      3'd1: ses_beat_data = ses_out_data[1*W+:W];
      3'd2: ses_beat_data = ses_out_data[2*W+:W];
      default: ses_beat_data = {W{1'b0}};
    endcase
  end

  aw_risk_ser #(
      .BEATS (AW_ME_BEATS),
      .USER_W(1)
  ) u_me_ser (
      .clk       (clk),
      .rst_n     (rst_n),
      .sys_ready (sys_ready),
      .head_valid(me_out_valid),
      .head_pop  (me_out_ready),
      .beat_index(me_beat),
      .beat_data (me_beat_data),
      .beat_user (1'b0),
      .m_tdata   (m_me_tdata),
      .m_tkeep   (m_me_tkeep),
      .m_tlast   (m_me_tlast),
      .m_tuser   (me_user_unused),
      .m_tvalid  (m_me_tvalid),
      .m_tready  (m_me_tready)
  );

  aw_risk_ser #(
      .BEATS (AW_SES_BEATS),
      .USER_W(AW_SESS_W)
  ) u_ses_ser (
      .clk       (clk),
      .rst_n     (rst_n),
      .sys_ready (sys_ready),
      .head_valid(ses_out_valid),
      .head_pop  (ses_out_ready),
      .beat_index(ses_beat),
      .beat_data (ses_beat_data),
      .beat_user (ses_out_data[3*W+:AW_SESS_W]),
      .m_tdata   (m_ses_tdata),
      .m_tkeep   (m_ses_tkeep),
      .m_tlast   (m_ses_tlast),
      .m_tuser   (m_ses_tuser),
      .m_tvalid  (m_ses_tvalid),
      .m_tready  (m_ses_tready)
  );

  // room for every order that may still reach a queue
  assign me_demand = {{(SUM_W - ME_COUNT_W) {1'b0}}, me_count} +
      {{(SUM_W - 4) {1'b0}}, ord_inflight} + ORDER_MARGIN + MC_MARGIN;
  assign ses_demand = {{(SUM_W - SES_COUNT_W) {1'b0}}, ses_count} +
      {{(SUM_W - 4) {1'b0}}, ord_inflight} + ORDER_MARGIN;

  // a mass-cancel goes in only where no order message can start within
  // eight cycles either side, so order latency is not disturbed.
  assign me_quiet_next = me_in_valid ? QUIET_ONE :
      (me_quiet_q == QUIET_FULL) ? QUIET_FULL : me_quiet_q + 1'b1;

  // a mass-cancel first asks for one skipped slot. When that slot passes
  // without it being taken (the queue was still draining under back-pressure),
  // it asks every cycle, so the parser stops orders until it goes in.
  assign retry_due = (retry_q == {RETRY_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_ord_room  <= 1'b0;
      rp_mc_ready  <= 1'b0;
      rp_hold_slot <= 1'b0;
      hold_sent_q  <= 1'b0;
      retry_q      <= RETRY_WAIT;
      me_quiet_q   <= QUIET_FULL;
    end else begin
      rp_ord_room <= (me_demand <= ME_LIMIT) && (ses_demand <= SES_LIMIT);
      rp_mc_ready <= sys_ready && !ord_me_near && (me_quiet_next == QUIET_FULL) &&
          (me_demand <= ME_LIMIT);
      me_quiet_q <= me_quiet_next;
      rp_hold_slot <= kc_mc_valid && !mc_take && (!hold_sent_q || retry_due);
      if (mc_take || !kc_mc_valid) begin
        hold_sent_q <= 1'b0;
        retry_q     <= RETRY_WAIT;
      end else begin
        hold_sent_q <= 1'b1;
        if (hold_sent_q && !retry_due) begin
          retry_q <= retry_q - 1'b1;
        end
      end
    end
  end

endmodule
