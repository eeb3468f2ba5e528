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

  // each part product is reduced from PART rows, so PART must be a power of
  // two of at least 4; rows stay exact when truncated, because every row is a
  // share of a product that fits
  localparam integer ROWS = PART;

  // the sum and carry rows of the four parts are merged by one more tree
  localparam integer MERGE_ROWS = 8;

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
  wire [MERGE_ROWS*PRODUCT-1:0] merge_rows;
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
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      wire [PART-1:0] factor_a;
      wire [PART-1:0] factor_b;
      wire [ROWS*WORD-1:0] stack;

      assign factor_a = in_a[(part/2)*PART+:PART];
      assign factor_b = in_b[(part%2)*PART+:PART];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        assign stack[row*WORD+:WORD] = {{PART{1'b0}}, factor_a & {PART{factor_b[row]}}} << row;
      end

      aw_csa_tree #(
          .ROWS (ROWS),
          .WIDTH(WORD)
      ) u_tree (
          .rows (stack),
          .sum  (part_sum[part]),
          .carry(part_carry[part])
      );
    end
  endgenerate

  always @(posedge clk) begin
    for (part_index = 0; part_index < 4; part_index = part_index + 1) begin
      sum_s1[part_index]   <= part_sum[part_index];
      carry_s1[part_index] <= part_carry[part_index];
    end
  end

  // stage 2: rows placed by weight and merged, low half added
  assign merge_rows[0*PRODUCT+:PRODUCT] = {{WORD{1'b0}}, sum_s1[0]};
  assign merge_rows[1*PRODUCT+:PRODUCT] = {{WORD{1'b0}}, carry_s1[0]};
  assign merge_rows[2*PRODUCT+:PRODUCT] = {{PART{1'b0}}, sum_s1[1], {PART{1'b0}}};
  assign merge_rows[3*PRODUCT+:PRODUCT] = {{PART{1'b0}}, carry_s1[1], {PART{1'b0}}};
  assign merge_rows[4*PRODUCT+:PRODUCT] = {{PART{1'b0}}, sum_s1[2], {PART{1'b0}}};
  assign merge_rows[5*PRODUCT+:PRODUCT] = {{PART{1'b0}}, carry_s1[2], {PART{1'b0}}};
  assign merge_rows[6*PRODUCT+:PRODUCT] = {sum_s1[3], {WORD{1'b0}}};
  assign merge_rows[7*PRODUCT+:PRODUCT] = {carry_s1[3], {WORD{1'b0}}};

  aw_csa_tree #(
      .ROWS (MERGE_ROWS),
      .WIDTH(PRODUCT)
  ) u_merge (
      .rows (merge_rows),
      .sum  (merge_sum),
      .carry(merge_carry)
  );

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
