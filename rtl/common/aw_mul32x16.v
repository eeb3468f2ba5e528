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

  // PART must be a power of two of at least 4 for the reduction tree; rows
  // stay exact when truncated, because every row is a share of a product
  // that fits
  localparam integer ROWS = PART;

  reg valid_s1;
  reg valid_s2;

  reg [PART:0] low_s1;
  reg [WORD-1:0] high_sum_s1;
  reg [WORD-1:0] high_carry_s1;

  reg [PRODUCT-1:0] product_s2;

  wire [ROWS*PRODUCT-1:0] stack;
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
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign stack[row*PRODUCT+:PRODUCT] = {{PART{1'b0}}, in_a & {WORD{in_b[row]}}} << row;
    end
  endgenerate

  aw_csa_tree #(
      .ROWS (ROWS),
      .WIDTH(PRODUCT)
  ) u_tree (
      .rows (stack),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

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
