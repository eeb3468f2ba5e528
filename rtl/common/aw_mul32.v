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

  // each part product is reduced from PART rows by levels of 4:2
  // compressors, so PART must be a power of two of at least 4. Rows stay
  // exact when truncated, because every row is a share of a product that fits.
  localparam integer ROWS = PART;
  localparam integer STACK = 2 * ROWS - 2;
  localparam integer LEVELS = $clog2(ROWS) - 1;

  // the eight part rows are reduced by two more levels
  localparam integer MERGE_ROWS = 8;
  localparam integer MERGE_STACK = 2 * MERGE_ROWS - 2;
  localparam integer MERGE_LEVELS = 2;

  reg valid_s1;
  reg valid_s2;
  reg valid_s3;

  reg [WORD-1:0] sum_s1[0:3];
  reg [WORD-1:0] carry_s1[0:3];

  reg [WORD:0] low_s2;
  reg [WORD-1:0] high_sum_s2;
  reg [WORD-1:0] high_carry_s2;

  reg [PRODUCT-1:0] product_s3;

  wire [WORD-1:0] part_sum[0:3];
  wire [WORD-1:0] part_carry[0:3];
  wire [MERGE_STACK*PRODUCT-1:0] merge_stack;
  wire [PRODUCT-1:0] merge_sum;
  wire [PRODUCT-1:0] merge_carry;

  integer part_index;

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

  // stage 1: four part products, each left as a sum and a carry row
  genvar part;
  genvar row;
  genvar level;
  genvar group;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      wire [PART-1:0] factor_a;
      wire [PART-1:0] factor_b;
      wire [STACK*WORD-1:0] stack;

      assign factor_a = in_a[(part/2)*PART+:PART];
      assign factor_b = in_b[(part%2)*PART+:PART];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        assign stack[row*WORD+:WORD] = {{PART{1'b0}}, factor_a & {PART{factor_b[row]}}} << row;
      end

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        for (group = 0; group < (ROWS >> level) / 4; group = group + 1) begin : g_group
          localparam integer SRC = 2 * ROWS - 2 * (ROWS >> level) + 4 * group;
          localparam integer DST = 2 * ROWS - (ROWS >> level) + 2 * group;
          wire [WORD-1:0] in0;
          wire [WORD-1:0] in1;
          wire [WORD-1:0] in2;
          wire [WORD-1:0] in3;
          wire [WORD-1:0] sum_a;
          wire [WORD-1:0] carry_a;

          assign in0 = stack[SRC*WORD+:WORD];
          assign in1 = stack[(SRC+1)*WORD+:WORD];
          assign in2 = stack[(SRC+2)*WORD+:WORD];
          assign in3 = stack[(SRC+3)*WORD+:WORD];
          assign sum_a = in0 ^ in1 ^ in2;
          assign carry_a = {
            (in0[WORD-2:0] & in1[WORD-2:0]) | (in0[WORD-2:0] & in2[WORD-2:0]) |
                (in1[WORD-2:0] & in2[WORD-2:0]),
            1'b0
          };
          assign stack[DST*WORD+:WORD] = sum_a ^ carry_a ^ in3;
          assign stack[(DST+1)*WORD+:WORD] = {
            (sum_a[WORD-2:0] & carry_a[WORD-2:0]) | (sum_a[WORD-2:0] & in3[WORD-2:0]) |
                (carry_a[WORD-2:0] & in3[WORD-2:0]),
            1'b0
          };
        end
      end

      assign part_sum[part]   = stack[(STACK-2)*WORD+:WORD];
      assign part_carry[part] = stack[(STACK-1)*WORD+:WORD];
    end
  endgenerate

  always @(posedge clk) begin
    for (part_index = 0; part_index < 4; part_index = part_index + 1) begin
      sum_s1[part_index]   <= part_sum[part_index];
      carry_s1[part_index] <= part_carry[part_index];
    end
  end

  // stage 2: rows placed by weight and merged, low half added
  assign merge_stack[0*PRODUCT+:PRODUCT] = {{WORD{1'b0}}, sum_s1[0]};
  assign merge_stack[1*PRODUCT+:PRODUCT] = {{WORD{1'b0}}, carry_s1[0]};
  assign merge_stack[2*PRODUCT+:PRODUCT] = {{PART{1'b0}}, sum_s1[1], {PART{1'b0}}};
  assign merge_stack[3*PRODUCT+:PRODUCT] = {{PART{1'b0}}, carry_s1[1], {PART{1'b0}}};
  assign merge_stack[4*PRODUCT+:PRODUCT] = {{PART{1'b0}}, sum_s1[2], {PART{1'b0}}};
  assign merge_stack[5*PRODUCT+:PRODUCT] = {{PART{1'b0}}, carry_s1[2], {PART{1'b0}}};
  assign merge_stack[6*PRODUCT+:PRODUCT] = {sum_s1[3], {WORD{1'b0}}};
  assign merge_stack[7*PRODUCT+:PRODUCT] = {carry_s1[3], {WORD{1'b0}}};

  generate
    for (level = 0; level < MERGE_LEVELS; level = level + 1) begin : g_merge
      for (group = 0; group < (MERGE_ROWS >> level) / 4; group = group + 1) begin : g_group
        localparam integer SRC = 2 * MERGE_ROWS - 2 * (MERGE_ROWS >> level) + 4 * group;
        localparam integer DST = 2 * MERGE_ROWS - (MERGE_ROWS >> level) + 2 * group;
        wire [PRODUCT-1:0] in0;
        wire [PRODUCT-1:0] in1;
        wire [PRODUCT-1:0] in2;
        wire [PRODUCT-1:0] in3;
        wire [PRODUCT-1:0] sum_a;
        wire [PRODUCT-1:0] carry_a;

        assign in0 = merge_stack[SRC*PRODUCT+:PRODUCT];
        assign in1 = merge_stack[(SRC+1)*PRODUCT+:PRODUCT];
        assign in2 = merge_stack[(SRC+2)*PRODUCT+:PRODUCT];
        assign in3 = merge_stack[(SRC+3)*PRODUCT+:PRODUCT];
        assign sum_a = in0 ^ in1 ^ in2;
        assign carry_a = {
          (in0[PRODUCT-2:0] & in1[PRODUCT-2:0]) | (in0[PRODUCT-2:0] & in2[PRODUCT-2:0]) |
              (in1[PRODUCT-2:0] & in2[PRODUCT-2:0]),
          1'b0
        };
        assign merge_stack[DST*PRODUCT+:PRODUCT] = sum_a ^ carry_a ^ in3;
        assign merge_stack[(DST+1)*PRODUCT+:PRODUCT] = {
          (sum_a[PRODUCT-2:0] & carry_a[PRODUCT-2:0]) | (sum_a[PRODUCT-2:0] & in3[PRODUCT-2:0]) |
              (carry_a[PRODUCT-2:0] & in3[PRODUCT-2:0]),
          1'b0
        };
      end
    end
  endgenerate

  assign merge_sum   = merge_stack[(MERGE_STACK-2)*PRODUCT+:PRODUCT];
  assign merge_carry = merge_stack[(MERGE_STACK-1)*PRODUCT+:PRODUCT];

  always @(posedge clk) begin
    low_s2 <= {1'b0, merge_sum[WORD-1:0]} + {1'b0, merge_carry[WORD-1:0]};
    high_sum_s2 <= merge_sum[PRODUCT-1:WORD];
    high_carry_s2 <= merge_carry[PRODUCT-1:WORD];
  end

  // stage 3: high half with the carry of the low half
  always @(posedge clk) begin
    product_s3 <= {
      high_sum_s2 + high_carry_s2 + {{(WORD - 1) {1'b0}}, low_s2[WORD]}, low_s2[WORD-1:0]
    };
  end

  assign out_valid   = valid_s3;
  assign out_product = product_s3;

endmodule
