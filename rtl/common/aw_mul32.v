module aw_mul32 #(
    parameter integer PART_WIDTH = 16,
    parameter integer WORD_WIDTH = 2 * PART_WIDTH
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [WORD_WIDTH-1:0] in_a,
    input wire [WORD_WIDTH-1:0] in_b,
    output wire out_valid,
    output wire [2*WORD_WIDTH-1:0] out_product
);

  localparam integer PART = PART_WIDTH;
  localparam integer WORD = WORD_WIDTH;
  localparam integer PRODUCT = 2 * WORD;
  localparam integer MIDDLE = WORD + 1;
  localparam integer UPPER = PRODUCT - PART;

  reg valid_s1;
  reg valid_s2;
  reg valid_s3;

  reg [WORD-1:0] low_low_s1;
  reg [WORD-1:0] low_high_s1;
  reg [WORD-1:0] high_low_s1;
  reg [WORD-1:0] high_high_s1;

  reg [PRODUCT-1:0] outer_s2;
  reg [MIDDLE-1:0] middle_s2;

  reg [PRODUCT-1:0] product_s3;

  wire [UPPER-1:0] upper_sum_s2;

  // valid pipe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // stage 1: four 16x16 partial products
  always @(posedge clk) begin
    low_low_s1   <= in_a[PART-1:0] * in_b[PART-1:0];
    low_high_s1  <= in_a[PART-1:0] * in_b[WORD-1:PART];
    high_low_s1  <= in_a[WORD-1:PART] * in_b[PART-1:0];
    high_high_s1 <= in_a[WORD-1:PART] * in_b[WORD-1:PART];
  end

  // stage 2: cross terms added, outer terms placed side by side
  always @(posedge clk) begin
    outer_s2  <= {high_high_s1, low_low_s1};
    middle_s2 <= {1'b0, low_high_s1} + {1'b0, high_low_s1};
  end

  // stage 3: middle term added above the low part
  assign upper_sum_s2 = outer_s2[PRODUCT-1:PART] + {{(UPPER - MIDDLE) {1'b0}}, middle_s2};

  always @(posedge clk) begin
    product_s3 <= {upper_sum_s2, outer_s2[PART-1:0]};
  end

  assign out_valid   = valid_s3;
  assign out_product = product_s3;

endmodule
