`timescale 1ns / 1ps

module tb_aw_stream;

  import aw_common_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int HARNESSES = 5;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned in_percent = 0;
  int unsigned out_percent = 0;
  int unsigned errors[HARNESSES];
  int unsigned delivered[HARNESSES];
  int unsigned pending[HARNESSES];
  int unsigned max_held[HARNESSES];
  int unsigned capacity[HARNESSES] = '{2, 5, 8, 2, 2};

  always #(HALF_PERIOD) clk = ~clk;

  // fifos of even, odd and power-of-two depth, and skid buffers
  aw_stream_harness #(
      .IS_FIFO(1'b1),
      .DEPTH  (2),
      .WIDTH  (8)
  ) u_fifo_2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[0]),
      .delivered(delivered[0]),
      .pending(pending[0]),
      .max_held(max_held[0])
  );

  aw_stream_harness #(
      .IS_FIFO(1'b1),
      .DEPTH  (5),
      .WIDTH  (32)
  ) u_fifo_5 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[1]),
      .delivered(delivered[1]),
      .pending(pending[1]),
      .max_held(max_held[1])
  );

  aw_stream_harness #(
      .IS_FIFO(1'b1),
      .DEPTH  (8),
      .WIDTH  (72)
  ) u_fifo_8 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[2]),
      .delivered(delivered[2]),
      .pending(pending[2]),
      .max_held(max_held[2])
  );

  aw_stream_harness #(
      .IS_FIFO(1'b0),
      .DEPTH  (2),
      .WIDTH  (1)
  ) u_skid_1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[3]),
      .delivered(delivered[3]),
      .pending(pending[3]),
      .max_held(max_held[3])
  );

  aw_stream_harness #(
      .IS_FIFO(1'b0),
      .DEPTH  (2),
      .WIDTH  (64)
  ) u_skid_64 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[4]),
      .delivered(delivered[4]),
      .pending(pending[4]),
      .max_held(max_held[4])
  );

  function automatic int unsigned total_delivered();
    int unsigned sum = 0;
    foreach (delivered[index]) sum += delivered[index];
    return sum;
  endfunction

  task automatic run_phase(int unsigned source, int unsigned sink, int unsigned cycles);
    in_percent  = source;
    out_percent = sink;
    repeat (cycles) @(posedge clk);
  endtask

  // reset asserted between clock edges, held a few cycles
  task automatic pulse_reset();
    #(HALF_PERIOD / 3);
    rst_n = 1'b0;
    repeat ($urandom_range(4, 1)) @(posedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b1;
  endtask

  initial begin
    aw_phase phase;
    int unsigned phases;
    int unsigned failures;
    int unsigned delivered_before[HARNESSES];
    int unsigned stream_cycles;

    // power-on reset, asserted with an edge so that it acts before the first clock
    rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    rst_n = 1'b0;
    phase = new();
    failures = 0;
    phases = plusarg_or("phases", 60);

    // reset with traffic already offered
    in_percent = 100;
    repeat (5) @(posedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b1;

    // throughput: a full-rate source into a ready sink
    run_phase(100, 100, 20);
    delivered_before = delivered;
    stream_cycles = 200;
    run_phase(100, 100, stream_cycles);
    foreach (delivered[index]) begin
      if (delivered[index] - delivered_before[index] != stream_cycles) begin
        failures++;
        $error("harness %0d: %0d words in %0d cycles at full rate", index,
               delivered[index] - delivered_before[index], stream_cycles);
      end
    end

    // fill, then drain
    run_phase(100, 0, 20);
    run_phase(0, 100, 20);

    // random phases with a reset in the middle of traffic
    for (int index = 0; index < phases; index++) begin
      if (!phase.randomize()) begin
        failures++;
        $error("phase randomization failed");
      end
      if (index == phases / 2) begin
        fork
          run_phase(phase.in_percent, phase.out_percent, phase.cycles);
          pulse_reset();
        join
      end else begin
        run_phase(phase.in_percent, phase.out_percent, phase.cycles);
      end
    end

    // drain
    run_phase(0, 100, 40);

    foreach (errors[index]) begin
      if (errors[index] != 0) begin
        failures++;
        $error("harness %0d: %0d check errors", index, errors[index]);
      end
      if (pending[index] != 0) begin
        failures++;
        $error("harness %0d: %0d words never delivered", index, pending[index]);
      end
      if (max_held[index] != capacity[index]) begin
        failures++;
        $error("harness %0d: held at most %0d of %0d", index, max_held[index], capacity[index]);
      end
    end

    $display("delivered %0d words", total_delivered());
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d failures", failures);
    end
    $finish;
  end

endmodule
