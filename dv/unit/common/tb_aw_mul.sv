`timescale 1ns / 1ps

module tb_aw_mul;

  import aw_common_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int WORD = 32;
  localparam int PART = 16;
  localparam int LATENCY_32X32 = 3;
  localparam int LATENCY_32X16 = 2;

  typedef struct packed {
    logic [2*WORD-1:0] wide;
    logic [WORD+PART-1:0] narrow;
  } product_t;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid = 1'b0;
  logic [WORD-1:0] in_a = '0;
  logic [WORD-1:0] in_b = '0;
  logic wide_valid;
  logic [2*WORD-1:0] wide_product;
  logic narrow_valid;
  logic [WORD+PART-1:0] narrow_product;

  // expected products by issue cycle, from the language's own multiply
  product_t issued[$];
  logic [LATENCY_32X32:0] valid_history = '0;
  product_t product_history[LATENCY_32X32+1];
  int unsigned errors = 0;
  int unsigned checked = 0;

  always #(HALF_PERIOD) clk = ~clk;

  aw_mul32 u_mul32 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_a(in_a),
      .in_b(in_b),
      .out_valid(wide_valid),
      .out_product(wide_product)
  );

  aw_mul32x16 u_mul32x16 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_a(in_a),
      .in_b(in_b[PART-1:0]),
      .out_valid(narrow_valid),
      .out_product(narrow_product)
  );

  // operands with edge values a quarter of the time
  function automatic logic [WORD-1:0] operand();
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return '1;
      2: return {{PART{1'b0}}, {PART{1'b1}}};
      3: return {{PART{1'b1}}, {PART{1'b0}}};
      default: return $urandom();
    endcase
  endfunction

  // caller registers: operands change after the edge
  always @(posedge clk) begin
    in_valid <= ($urandom_range(3) != 0);
    in_a <= operand();
    in_b <= operand();
  end

  // issue history, cleared by reset like the valid pipes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY_32X32-1:0], in_valid};
      product_history[0].wide <= {{WORD{1'b0}}, in_a} * {{WORD{1'b0}}, in_b};
      product_history[0].narrow <= {{PART{1'b0}}, in_a} * {{WORD{1'b0}}, in_b[PART-1:0]};
      for (int stage = 1; stage <= LATENCY_32X32; stage++) begin
        product_history[stage] <= product_history[stage-1];
      end
    end
  end

  // checks: valid exactly at the latency, product equal to the reference
  always @(negedge clk) begin
    if (rst_n) begin
      if (wide_valid !== valid_history[LATENCY_32X32-1]) begin
        errors++;
        $error("aw_mul32: out_valid %b, expected %b", wide_valid, valid_history[LATENCY_32X32-1]);
      end else if (wide_valid && (wide_product !== product_history[LATENCY_32X32-1].wide)) begin
        errors++;
        $error("aw_mul32: product %h, expected %h", wide_product,
               product_history[LATENCY_32X32-1].wide);
      end else if (wide_valid) begin
        checked++;
      end

      if (narrow_valid !== valid_history[LATENCY_32X16-1]) begin
        errors++;
        $error("aw_mul32x16: out_valid %b, expected %b", narrow_valid,
               valid_history[LATENCY_32X16-1]);
      end else if (narrow_valid && (narrow_product !== product_history[LATENCY_32X16-1].narrow)) begin
        errors++;
        $error("aw_mul32x16: product %h, expected %h", narrow_product,
               product_history[LATENCY_32X16-1].narrow);
      end else if (narrow_valid) begin
        checked++;
      end
    end else if ((wide_valid !== 1'b0) || (narrow_valid !== 1'b0)) begin
      errors++;
      $error("out_valid %b %b in reset", wide_valid, narrow_valid);
    end
  end

  initial begin
    int unsigned cycles;

    // power-on reset, asserted with an edge so that it acts before the first clock
    rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    rst_n  = 1'b0;
    cycles = plusarg_or("cycles", 20000);
    repeat (3) @(posedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b1;

    // reset in the middle of traffic
    repeat (cycles / 2) @(posedge clk);
    #(HALF_PERIOD / 3);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b1;
    repeat (cycles / 2) @(posedge clk);

    if ((errors == 0) && (checked > cycles)) begin
      $display("checked %0d products", checked);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d products checked", errors, checked);
    end
    $finish;
  end

endmodule
