// Drives one FIFO or skid buffer and checks it against a queue. The rules
// checked: words leave in order, none lost or added, out_valid is high
// exactly while a word is held, in_ready is high exactly while fewer than
// CAPACITY words are held (low in reset and the first cycle after it), and
// count equals the number held.
module aw_stream_harness #(
    parameter bit IS_FIFO = 1'b1,
    parameter int DEPTH   = 4,
    parameter int WIDTH   = 32
) (
    input logic clk,
    input logic rst_n,
    input int unsigned in_percent,
    input int unsigned out_percent,
    output int unsigned errors,
    output int unsigned delivered,
    output int unsigned pending,
    output int unsigned max_held
);

  import aw_common_tb_pkg::*;

  localparam int CAPACITY = IS_FIFO ? DEPTH : 2;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic in_valid = 1'b0;
  logic in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;
  logic [WIDTH-1:0] expected[$];
  int unsigned cycles_out_of_reset = 0;
  int unsigned check_errors = 0;
  int unsigned reset_errors = 0;
  int unsigned delivered_count = 0;
  int unsigned max_held_count = 0;

  aw_flow_gate in_gate = new();
  aw_flow_gate out_gate = new();

  // device under test
  if (IS_FIFO) begin : g_fifo
    aw_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data),
        .count(count)
    );
  end else begin : g_skid
    aw_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data)
    );
    assign count = '0;
  end

  // source and sink; a word is held until taken, also across a reset
  always @(posedge clk) begin
    in_gate.percent  = in_percent;
    out_gate.percent = out_percent;
    if (!in_valid || in_ready) begin
      in_valid <= in_gate.next();
      in_data  <= random_word();
    end
    out_ready <= out_gate.next();
  end

  // checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      cycles_out_of_reset <= 0;
    end else begin
      if (cycles_out_of_reset < 2) begin
        cycles_out_of_reset <= cycles_out_of_reset + 1;
      end

      if (out_valid !== (expected.size() != 0)) begin
        check_errors++;
        $error("%m: out_valid %b with %0d words held", out_valid, expected.size());
      end
      if (in_ready !== ((cycles_out_of_reset >= 1) && (expected.size() < CAPACITY))) begin
        check_errors++;
        $error("%m: in_ready %b with %0d words held", in_ready, expected.size());
      end
      if (IS_FIFO && (count !== COUNT_WIDTH'(expected.size()))) begin
        check_errors++;
        $error("%m: count %0d with %0d words held", count, expected.size());
      end

      if (out_valid && out_ready && (expected.size() != 0)) begin
        if (out_data !== expected[0]) begin
          check_errors++;
          $error("%m: out_data %h, expected %h", out_data, expected[0]);
        end
        void'(expected.pop_front());
        delivered_count++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
      if (expected.size() > max_held_count) begin
        max_held_count = expected.size();
      end
    end
  end

  // nothing moves in reset
  always @(posedge clk) begin
    if (!rst_n && (in_ready !== 1'b0 || out_valid !== 1'b0)) begin
      reset_errors++;
      $error("%m: in_ready %b, out_valid %b in reset", in_ready, out_valid);
    end
  end

  assign pending = expected.size();
  assign errors = check_errors + reset_errors;
  assign delivered = delivered_count;
  assign max_held = max_held_count;

endmodule
