module aw_risk_gate (
    input  wire          clk,
    input  wire [ 159:0] tbl_rp_rd_data,
    input  wire [ 127:0] epoch_all_s4,
    input  wire [  31:0] wd_dark,
    input  wire [  31:0] wd_open,
    input  wire [2047:0] wd_since,
    input  wire [ 255:0] cfg_class_max_qty,
    input  wire [ 255:0] cfg_class_thresh,
    input  wire [  31:0] price_s6,
    input  wire [  31:0] qty_s7,
    input  wire [  63:0] time_s8,
    output reg  [   7:0] gate_reason_s10,
    output reg  [   4:0] gate_chan_s10,
    output reg           gate_cfg_s10
);

  `include "aw_defs.vh"

  localparam integer HALF_W = AW_TIME_W / 2;
  localparam [31:0] THRESH_MIN = AW_STALE_MIN_NS;

  // table entry fields
  wire                  ent_cfg;
  wire                  ent_halted;
  wire                  ent_quote_valid;
  wire                  ent_stale;
  wire [AW_EPOCH_W-1:0] ent_epoch;
  wire [ AW_CHAN_W-1:0] ent_chan;
  wire [AW_CLASS_W-1:0] ent_class;
  wire [AW_PRICE_W-1:0] ent_band_lo;
  wire [AW_PRICE_W-1:0] ent_band_hi;

  // stage 7
  reg                   cfg_s7;
  reg                   halted_s7;
  reg                   quote_bad_s7;
  reg                   epoch_bad_s7;
  reg  [ AW_CHAN_W-1:0] chan_s7;
  reg  [          31:0] thresh_s7;
  reg  [  AW_QTY_W-1:0] max_qty_s7;
  reg                   collar_bad_s7;

  // stage 8
  reg                   cfg_s8;
  reg                   halted_s8;
  reg                   quote_bad_s8;
  reg                   epoch_bad_s8;
  reg  [ AW_CHAN_W-1:0] chan_s8;
  reg                   dark_s8;
  reg                   open_s8;
  reg                   collar_bad_s8;
  reg                   qty_bad_s8;
  reg  [ AW_TIME_W-1:0] since_s8;
  reg  [          31:0] thresh_s8;

  // stage 9
  reg                   cfg_s9;
  reg                   halted_s9;
  reg                   quote_bad_s9;
  reg                   epoch_bad_s9;
  reg  [ AW_CHAN_W-1:0] chan_s9;
  reg                   dark_s9;
  reg                   open_s9;
  reg                   collar_bad_s9;
  reg                   qty_bad_s9;
  reg  [          31:0] thresh_s9;
  reg  [    HALF_W-1:0] age_lo_s9;
  reg                   age_borrow_s9;
  reg  [    HALF_W-1:0] age_hi_s9;

  wire [      HALF_W:0] age_lo_diff;
  wire [    HALF_W-1:0] age_hi_diff;
  wire                  age_hi_zero;
  wire                  age_hi_set;
  wire                  age_lo_over;
  wire                  stale_s9;

  assign ent_cfg = tbl_rp_rd_data[AW_ENT_CONFIGURED];
  assign ent_halted = tbl_rp_rd_data[AW_ENT_HALTED];
  assign ent_quote_valid = tbl_rp_rd_data[AW_ENT_QUOTE_VALID];
  assign ent_stale = tbl_rp_rd_data[AW_ENT_STALE];
  assign ent_epoch = tbl_rp_rd_data[AW_ENT_EPOCH_LSB+:AW_EPOCH_W];
  assign ent_chan = tbl_rp_rd_data[AW_ENT_CHAN_LSB+:AW_CHAN_W];
  assign ent_class = tbl_rp_rd_data[AW_ENT_CLASS_LSB+:AW_CLASS_W];
  assign ent_band_lo = tbl_rp_rd_data[AW_ENT_BAND_LO_LSB+:AW_PRICE_W];
  assign ent_band_hi = tbl_rp_rd_data[AW_ENT_BAND_HI_LSB+:AW_PRICE_W];

  // stage 7: entry flags, channel and class selects, collar
  always @(posedge clk) begin
    cfg_s7 <= ent_cfg;
    halted_s7 <= ent_halted;
    quote_bad_s7 <= !ent_quote_valid;
    epoch_bad_s7 <= ent_stale || (ent_epoch != epoch_all_s4[ent_chan*AW_EPOCH_W+:AW_EPOCH_W]);
    chan_s7 <= ent_chan;
    thresh_s7 <= cfg_class_thresh[ent_class*32+:32];
    max_qty_s7 <= cfg_class_max_qty[ent_class*AW_QTY_W+:AW_QTY_W];
    collar_bad_s7 <= (price_s6 < ent_band_lo) || (price_s6 > ent_band_hi);
  end

  // stage 8: watchdog state of the entry's channel, threshold floor, quantity
  // limit. The watchdog loads its outputs at edge 7 from ptp_time and events
  // of edge 4, so the state taken here is that of the sample point.
  always @(posedge clk) begin
    cfg_s8 <= cfg_s7;
    halted_s8 <= halted_s7;
    quote_bad_s8 <= quote_bad_s7;
    epoch_bad_s8 <= epoch_bad_s7;
    chan_s8 <= chan_s7;
    dark_s8 <= wd_dark[chan_s7];
    open_s8 <= wd_open[chan_s7];
    since_s8 <= wd_since[chan_s7*AW_TIME_W+:AW_TIME_W];
    collar_bad_s8 <= collar_bad_s7;
    qty_bad_s8 <= (qty_s7 > max_qty_s7);
    thresh_s8 <= (thresh_s7 < THRESH_MIN) ? THRESH_MIN : thresh_s7;
  end

  // stage 9: both halves of the gap age, the high half without its borrow
  assign age_lo_diff = {1'b0, time_s8[HALF_W-1:0]} - {1'b0, since_s8[HALF_W-1:0]};
  assign age_hi_diff = time_s8[AW_TIME_W-1:HALF_W] - since_s8[AW_TIME_W-1:HALF_W];

  always @(posedge clk) begin
    cfg_s9 <= cfg_s8;
    halted_s9 <= halted_s8;
    quote_bad_s9 <= quote_bad_s8;
    epoch_bad_s9 <= epoch_bad_s8;
    chan_s9 <= chan_s8;
    dark_s9 <= dark_s8;
    open_s9 <= open_s8;
    collar_bad_s9 <= collar_bad_s8;
    qty_bad_s9 <= qty_bad_s8;
    thresh_s9 <= thresh_s8;
    age_lo_s9 <= age_lo_diff[HALF_W-1:0];
    age_borrow_s9 <= age_lo_diff[HALF_W];
    age_hi_s9 <= age_hi_diff;
  end

  // stage 10: the age against the threshold and the gate verdict, lowest code
  // first. The high half of the age is zero when its difference is zero
  // without a borrow or one with a borrow.
  assign age_hi_zero = age_borrow_s9 ? (age_hi_s9 == {{(HALF_W - 1) {1'b0}}, 1'b1}) :
      (age_hi_s9 == {HALF_W{1'b0}});
  assign age_hi_set = !age_hi_zero;
  assign age_lo_over = (age_lo_s9 >= thresh_s9);
  assign stale_s9 = dark_s9 || (open_s9 && (age_hi_set || age_lo_over));

  always @(posedge clk) begin
    gate_chan_s10 <= chan_s9;
    gate_cfg_s10  <= cfg_s9;
    if (!cfg_s9) begin
      gate_reason_s10 <= AW_RSN_UNKNOWN;
    end else if (halted_s9) begin
      gate_reason_s10 <= AW_RSN_HALTED;
    end else if (quote_bad_s9) begin
      gate_reason_s10 <= AW_RSN_QUOTE;
    end else if (epoch_bad_s9) begin
      gate_reason_s10 <= AW_RSN_EPOCH;
    end else if (stale_s9) begin
      gate_reason_s10 <= AW_RSN_STALE;
    end else if (collar_bad_s9) begin
      gate_reason_s10 <= AW_RSN_COLLAR;
    end else if (qty_bad_s9) begin
      gate_reason_s10 <= AW_RSN_MAX_QTY;
    end else begin
      gate_reason_s10 <= AW_RSN_NONE;
    end
  end

endmodule
