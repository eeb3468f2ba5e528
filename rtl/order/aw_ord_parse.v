module aw_ord_parse #(
    parameter integer N_INST = 16384
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sys_ready,
    input  wire [ 63:0] s_tdata,
    input  wire [  7:0] s_tkeep,
    input  wire         s_tlast,
    input  wire [  5:0] s_tuser,
    input  wire         s_tvalid,
    output wire         s_tready,
    input  wire [383:0] cfg_sess_client,
    input  wire [ 63:0] cfg_sess_en,
    input  wire         rp_ord_room,
    input  wire         rp_hold_slot,
    output reg          op_ord_valid,
    output reg  [  7:0] op_ord_type,
    output reg  [  7:0] op_ord_side,
    output reg  [ 31:0] op_ord_inst,
    output reg  [ 63:0] op_ord_coid,
    output reg  [ 63:0] op_ord_orig,
    output reg  [ 31:0] op_ord_price,
    output reg  [ 31:0] op_ord_qty,
    output reg  [  5:0] op_ord_sess,
    output reg  [  5:0] op_ord_client,
    output reg          op_ord_sess_en,
    output reg          op_ord_malformed
);

  `include "aw_defs.vh"

  localparam integer COUNT_W = 4;
  localparam integer BEATS_LAST = AW_ORD_BEATS - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = BEATS_LAST[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_OVER = AW_ORD_BEATS[COUNT_W-1:0];
  localparam integer HOLD_W = 4;
  localparam integer SPACING_LAST = AW_ORD_SPACING - 1;
  localparam [HOLD_W-1:0] HOLD_SHORT = SPACING_LAST[HOLD_W-1:0];
  localparam [HOLD_W-1:0] HOLD_SKIP = AW_ORD_SPACING[HOLD_W-1:0];
  localparam [7:0] KEEP_ALL = {AW_KEEP_W{1'b1}};
  localparam [31:0] INST_LIMIT = N_INST;

  // beat registers and frame state
  reg  [ AW_DATA_W-1:0] word0_q;
  reg  [ AW_DATA_W-1:0] word1_q;
  reg  [ AW_DATA_W-1:0] word2_q;
  reg  [ AW_DATA_W-1:0] word3_q;
  reg  [   COUNT_W-1:0] count_q;
  reg                   keep_bad_q;
  reg                   done_q;
  reg                   length_bad_q;
  reg  [ AW_SESS_W-1:0] sess_q;

  // ingress throttle
  reg                   ready_q;
  reg  [    HOLD_W-1:0] hold_q;
  reg                   skip_pend_q;

  wire                  take;
  wire                  take_last;
  wire                  bad_length;
  wire                  boundary;
  wire                  skip_now;
  reg  [    HOLD_W-1:0] hold_next;

  // decoded fields
  wire [           7:0] field_type;
  wire [           7:0] field_len;
  wire [           7:0] field_side;
  wire [           7:0] field_rsvd;
  wire [          31:0] field_inst;
  wire [AW_PRICE_W-1:0] field_price;
  wire [  AW_QTY_W-1:0] field_qty;
  wire                  type_ok;
  wire                  type_priced;
  wire                  fields_ok;

  // handshake
  assign take       = s_tvalid && ready_q;
  assign take_last  = take && s_tlast;
  assign bad_length = take_last && (count_q != COUNT_LAST);
  assign boundary   = take_last || (!take && (count_q == {COUNT_W{1'b0}}));
  assign skip_now   = skip_pend_q && boundary;
  assign s_tready   = ready_q;

  // beat capture
  always @(posedge clk) begin
    if (take) begin
      if (count_q == 4'd0) begin
        word0_q <= s_tdata;
        word1_q <= {AW_DATA_W{1'b0}};
        word2_q <= {AW_DATA_W{1'b0}};
        word3_q <= {AW_DATA_W{1'b0}};
      end
      if (count_q == 4'd1) begin
        word1_q <= s_tdata;
      end
      if (count_q == 4'd2) begin
        word2_q <= s_tdata;
      end
      if (count_q == 4'd3) begin
        word3_q <= s_tdata;
      end
    end
    if (take_last) begin
      sess_q <= s_tuser;
      length_bad_q <= (count_q != COUNT_LAST);
    end
  end

  // frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= {COUNT_W{1'b0}};
      keep_bad_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= take_last;
      if (take) begin
        if (s_tlast) begin
          count_q <= {COUNT_W{1'b0}};
        end else if (count_q != COUNT_OVER) begin
          count_q <= count_q + 1'b1;
        end
        keep_bad_q <= ((count_q != {COUNT_W{1'b0}}) && keep_bad_q) || (s_tkeep != KEEP_ALL);
      end
    end
  end

  // every frame that is not exactly 8 beats is followed by a hold, so the
  // next last beat comes at least 8 cycles after it
  always @(*) begin
    hold_next = (hold_q != {HOLD_W{1'b0}}) ? hold_q - 1'b1 : {HOLD_W{1'b0}};
    if (bad_length) begin
      hold_next = HOLD_SHORT;
    end
    if (skip_now) begin
      hold_next = HOLD_SKIP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      hold_q      <= {HOLD_W{1'b0}};
      skip_pend_q <= 1'b0;
    end else begin
      hold_q <= hold_next;
      ready_q <= sys_ready && rp_ord_room && (hold_next == {HOLD_W{1'b0}});
      skip_pend_q <= (skip_pend_q && !skip_now) || rp_hold_slot;
    end
  end

  // field checks
  assign field_type = word0_q[7:0];
  assign field_len = word0_q[15:8];
  assign field_side = word0_q[23:16];
  assign field_rsvd = word0_q[31:24];
  assign field_inst = word0_q[63:32];
  assign field_price = word3_q[31:0];
  assign field_qty = word3_q[63:32];

  assign type_ok = (field_type == AW_ORD_NEW) || (field_type == AW_ORD_CANCEL) ||
      (field_type == AW_ORD_REPLACE);
  assign type_priced = (field_type == AW_ORD_NEW) || (field_type == AW_ORD_REPLACE);
  assign fields_ok = type_ok && (field_len == AW_ORD_LEN) && (field_side <= AW_SIDE_SELL) &&
      (field_rsvd == 8'd0) && (field_inst < INST_LIMIT) &&
      !(type_priced && ((field_price == {AW_PRICE_W{1'b0}}) || (field_qty == {AW_QTY_W{1'b0}})));

  // order record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ord_valid <= 1'b0;
    end else begin
      op_ord_valid <= done_q;
    end
  end

  always @(posedge clk) begin
    if (done_q) begin
      op_ord_type      <= field_type;
      op_ord_side      <= field_side;
      op_ord_inst      <= field_inst;
      op_ord_coid      <= word1_q;
      op_ord_orig      <= word2_q;
      op_ord_price     <= field_price;
      op_ord_qty       <= field_qty;
      op_ord_sess      <= sess_q;
      op_ord_client    <= cfg_sess_client[sess_q*AW_CLIENT_W+:AW_CLIENT_W];
      op_ord_sess_en   <= cfg_sess_en[sess_q];
      op_ord_malformed <= length_bad_q || keep_bad_q || !fields_ok;
    end
  end

endmodule
