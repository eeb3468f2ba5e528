module aw_mul32x16 #(
    parameter integer PART_WIDTH = 16,
    parameter integer WORD_WIDTH = 2 * PART_WIDTH
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [WORD_WIDTH-1:0] in_a,
    input wire [PART_WIDTH-1:0] in_b,
    output wire out_valid,
    output wire [WORD_WIDTH+PART_WIDTH-1:0] out_product
);

  localparam integer PART = PART_WIDTH;
  localparam integer WORD = WORD_WIDTH;
  localparam integer PRODUCT = WORD + PART;

  reg valid_s1;
  reg valid_s2;

  reg [WORD-1:0] low_s1;
  reg [WORD-1:0] high_s1;

  reg [PRODUCT-1:0] product_s2;

  wire [WORD-1:0] upper_sum_s1;

  // valid pipe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  // stage 1: two 16x16 partial products
  always @(posedge clk) begin
    low_s1  <= in_a[PART-1:0] * in_b;
    high_s1 <= in_a[WORD-1:PART] * in_b;
  end

  // stage 2: high product added above the low part, which cannot carry out
  assign upper_sum_s1 = high_s1 + {{PART{1'b0}}, low_s1[WORD-1:PART]};

  always @(posedge clk) begin
    product_s2 <= {upper_sum_s1, low_s1[PART-1:0]};
  end

  assign out_valid   = valid_s2;
  assign out_product = product_s2;

endmodule
