module aw_inst_tbl_band (
    clk,
    rst_n,
    band_bid_px_s2,
    band_ask_px_s2,
    band_frac_s2,
    band_lo_s5,
    band_hi_s5
);

  `include "aw_defs.vh"

  localparam integer PRODUCT_W = AW_PRICE_W + AW_BAND_W;
  localparam [AW_PRICE_W-1:0] PRICE_MAX = {AW_PRICE_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [AW_PRICE_W-1:0] band_bid_px_s2;
  input wire [AW_PRICE_W-1:0] band_ask_px_s2;
  input wire [AW_BAND_W-1:0] band_frac_s2;
  output wire [AW_PRICE_W-1:0] band_lo_s5;
  output wire [AW_PRICE_W-1:0] band_hi_s5;

  reg [AW_PRICE_W:0] band_sum_s3;
  reg [AW_BAND_W-1:0] band_frac_s3;
  reg [AW_PRICE_W-1:0] band_mid_s4;
  reg [AW_PRICE_W-1:0] band_mid_s5;

  wire [AW_PRICE_W-1:0] band_mid_s3;
  wire [PRODUCT_W-1:0] band_product_s5;
  wire [AW_PRICE_W-1:0] band_width_s5;
  wire [AW_PRICE_W:0] band_low_diff_s5;
  wire [AW_PRICE_W:0] band_high_sum_s5;
  wire band_mul_valid_unused;
  wire [AW_BAND_W:0] band_dropped_bits_unused;

  // midpoint sum over 33 bits
  always @(posedge clk) begin
    band_sum_s3  <= {1'b0, band_bid_px_s2} + {1'b0, band_ask_px_s2};
    band_frac_s3 <= band_frac_s2;
  end

  assign band_mid_s3 = band_sum_s3[AW_PRICE_W:1];

  // mid times fraction, two stages
  aw_mul32x16 u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (1'b1),
      .in_a       (band_mid_s3),
      .in_b       (band_frac_s3),
      .out_valid  (band_mul_valid_unused),
      .out_product(band_product_s5)
  );

  always @(posedge clk) begin
    band_mid_s4 <= band_mid_s3;
    band_mid_s5 <= band_mid_s4;
  end

  // bits shifted out of the midpoint and the band
  assign band_dropped_bits_unused = {band_sum_s3[0], band_product_s5[AW_BAND_W-1:0]};

  // saturating limits
  assign band_width_s5 = band_product_s5[PRODUCT_W-1:AW_BAND_W];
  assign band_low_diff_s5 = {1'b0, band_mid_s5} - {1'b0, band_width_s5};
  assign band_high_sum_s5 = {1'b0, band_mid_s5} + {1'b0, band_width_s5};
  assign band_lo_s5 = band_low_diff_s5[AW_PRICE_W] ? {AW_PRICE_W{1'b0}} :
      band_low_diff_s5[AW_PRICE_W-1:0];
  assign band_hi_s5 = band_high_sum_s5[AW_PRICE_W] ? PRICE_MAX : band_high_sum_s5[AW_PRICE_W-1:0];

endmodule
