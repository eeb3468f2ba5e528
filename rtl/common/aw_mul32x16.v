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

  // the PART rows are reduced by levels of 4:2 compressors, so PART must be
  // a power of two of at least 4. Rows stay exact when truncated, because
  // every row is a share of a product that fits.
  localparam integer ROWS = PART;
  localparam integer STACK = 2 * ROWS - 2;
  localparam integer LEVELS = $clog2(ROWS) - 1;

  reg valid_s1;
  reg valid_s2;

  reg [PART:0] low_s1;
  reg [WORD-1:0] high_sum_s1;
  reg [WORD-1:0] high_carry_s1;

  reg [PRODUCT-1:0] product_s2;

  wire [STACK*PRODUCT-1:0] stack;
  wire [PRODUCT-1:0] tree_sum;
  wire [PRODUCT-1:0] tree_carry;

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

  // stage 1: partial product rows reduced to a sum and a carry row, low part added
  genvar row;
  genvar level;
  genvar group;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign stack[row*PRODUCT+:PRODUCT] = {{PART{1'b0}}, in_a & {WORD{in_b[row]}}} << row;
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (group = 0; group < (ROWS >> level) / 4; group = group + 1) begin : g_group
        localparam integer SRC = 2 * ROWS - 2 * (ROWS >> level) + 4 * group;
        localparam integer DST = 2 * ROWS - (ROWS >> level) + 2 * group;
        wire [PRODUCT-1:0] in0;
        wire [PRODUCT-1:0] in1;
        wire [PRODUCT-1:0] in2;
        wire [PRODUCT-1:0] in3;
        wire [PRODUCT-1:0] sum_a;
        wire [PRODUCT-1:0] carry_a;

        assign in0 = stack[SRC*PRODUCT+:PRODUCT];
        assign in1 = stack[(SRC+1)*PRODUCT+:PRODUCT];
        assign in2 = stack[(SRC+2)*PRODUCT+:PRODUCT];
        assign in3 = stack[(SRC+3)*PRODUCT+:PRODUCT];
        assign sum_a = in0 ^ in1 ^ in2;
        assign carry_a = {
          (in0[PRODUCT-2:0] & in1[PRODUCT-2:0]) | (in0[PRODUCT-2:0] & in2[PRODUCT-2:0]) |
              (in1[PRODUCT-2:0] & in2[PRODUCT-2:0]),
          1'b0
        };
        assign stack[DST*PRODUCT+:PRODUCT] = sum_a ^ carry_a ^ in3;
        assign stack[(DST+1)*PRODUCT+:PRODUCT] = {
          (sum_a[PRODUCT-2:0] & carry_a[PRODUCT-2:0]) | (sum_a[PRODUCT-2:0] & in3[PRODUCT-2:0]) |
              (carry_a[PRODUCT-2:0] & in3[PRODUCT-2:0]),
          1'b0
        };
      end
    end
  endgenerate

  assign tree_sum   = stack[(STACK-2)*PRODUCT+:PRODUCT];
  assign tree_carry = stack[(STACK-1)*PRODUCT+:PRODUCT];

  always @(posedge clk) begin
    low_s1 <= {1'b0, tree_sum[PART-1:0]} + {1'b0, tree_carry[PART-1:0]};
    high_sum_s1 <= tree_sum[PRODUCT-1:PART];
    high_carry_s1 <= tree_carry[PRODUCT-1:PART];
  end

  // stage 2: high part with the carry of the low part
  always @(posedge clk) begin
    product_s2 <= {
      high_sum_s1 + high_carry_s1 + {{(WORD - 1) {1'b0}}, low_s1[PART]}, low_s1[PART-1:0]
    };
  end

  assign out_valid   = valid_s2;
  assign out_product = product_s2;

endmodule
