module aw_csa_tree #(
    parameter integer ROWS  = 16,
    parameter integer WIDTH = 32
) (
    input  wire [ROWS*WIDTH-1:0] rows,
    output wire [     WIDTH-1:0] sum,
    output wire [     WIDTH-1:0] carry
);

  // levels of 4:2 compressors reduce the rows to one sum and one carry row,
  // so ROWS must be a power of two of at least 4; carries past the top bit
  // are dropped, which is exact when the total fits in WIDTH
  localparam integer STACK = 2 * ROWS - 2;
  localparam integer LEVELS = $clog2(ROWS) - 1;

  wire [STACK*WIDTH-1:0] stack;

  genvar level;
  genvar group;
  generate
    assign stack[ROWS*WIDTH-1:0] = rows;

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (group = 0; group < (ROWS >> level) / 4; group = group + 1) begin : g_group
        localparam integer SRC = 2 * ROWS - 2 * (ROWS >> level) + 4 * group;
        localparam integer DST = 2 * ROWS - (ROWS >> level) + 2 * group;
        wire [WIDTH-1:0] in0;
        wire [WIDTH-1:0] in1;
        wire [WIDTH-1:0] in2;
        wire [WIDTH-1:0] in3;
        wire [WIDTH-1:0] sum_a;
        wire [WIDTH-1:0] carry_a;

        assign in0 = stack[SRC*WIDTH+:WIDTH];
        assign in1 = stack[(SRC+1)*WIDTH+:WIDTH];
        assign in2 = stack[(SRC+2)*WIDTH+:WIDTH];
        assign in3 = stack[(SRC+3)*WIDTH+:WIDTH];
        assign sum_a = in0 ^ in1 ^ in2;
        assign carry_a = {
          (in0[WIDTH-2:0] & in1[WIDTH-2:0]) | (in0[WIDTH-2:0] & in2[WIDTH-2:0]) |
              (in1[WIDTH-2:0] & in2[WIDTH-2:0]),
          1'b0
        };
        assign stack[DST*WIDTH+:WIDTH] = sum_a ^ carry_a ^ in3;
        assign stack[(DST+1)*WIDTH+:WIDTH] = {
          (sum_a[WIDTH-2:0] & carry_a[WIDTH-2:0]) | (sum_a[WIDTH-2:0] & in3[WIDTH-2:0]) |
              (carry_a[WIDTH-2:0] & in3[WIDTH-2:0]),
          1'b0
        };
      end
    end
  endgenerate

  assign sum   = stack[(STACK-2)*WIDTH+:WIDTH];
  assign carry = stack[(STACK-1)*WIDTH+:WIDTH];

endmodule
