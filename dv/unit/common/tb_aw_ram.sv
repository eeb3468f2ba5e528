`timescale 1ns / 1ps

module tb_aw_ram;

  import aw_common_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int HARNESSES = 14;

  logic clk = 1'b0;
  logic start = 1'b0;
  int unsigned cycles;
  logic [HARNESSES-1:0] done;
  int unsigned errors[HARNESSES];
  int unsigned reads[HARNESSES];

  always #(HALF_PERIOD) clk = ~clk;

  // flop arrays, and macro tilings with partial rows, padded columns,
  // padded addresses and packed lanes
  aw_ram_harness #(
      .IS_1RW(1'b1),
      .DEPTH (64),
      .WIDTH (40)
  ) u_1rw_flop (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[0]),
      .errors(errors[0]),
      .reads(reads[0])
  );

  aw_ram_harness #(
      .IS_1RW(1'b1),
      .DEPTH (4096),
      .WIDTH (40)
  ) u_1rw_tiled (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[1]),
      .errors(errors[1]),
      .reads(reads[1])
  );

  aw_ram_harness #(
      .IS_1RW(1'b1),
      .DEPTH (300),
      .WIDTH (20)
  ) u_1rw_partial_row (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[2]),
      .errors(errors[2]),
      .reads(reads[2])
  );

  aw_ram_harness #(
      .IS_1RW(1'b1),
      .DEPTH (16),
      .WIDTH (300)
  ) u_1rw_short (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[3]),
      .errors(errors[3]),
      .reads(reads[3])
  );

  aw_ram_harness #(
      .IS_1RW(1'b1),
      .DEPTH (96),
      .WIDTH (50)
  ) u_1rw_one_row (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[4]),
      .errors(errors[4]),
      .reads(reads[4])
  );

  aw_ram_harness #(
      .IS_1RW(1'b0),
      .DEPTH (64),
      .WIDTH (48)
  ) u_1r1w_flop (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[5]),
      .errors(errors[5]),
      .reads(reads[5])
  );

  aw_ram_harness #(
      .IS_1RW(1'b0),
      .DEPTH (1024),
      .WIDTH (40)
  ) u_1r1w_tiled (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[6]),
      .errors(errors[6]),
      .reads(reads[6])
  );

  aw_ram_harness #(
      .IS_1RW(1'b0),
      .DEPTH (200),
      .WIDTH (100)
  ) u_1r1w_partial_row (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[7]),
      .errors(errors[7]),
      .reads(reads[7])
  );

  aw_ram_harness #(
      .IS_1RW(1'b0),
      .DEPTH (16),
      .WIDTH (300)
  ) u_1r1w_short (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[8]),
      .errors(errors[8]),
      .reads(reads[8])
  );

  // lanes that straddle two tiles
  aw_ram_harness #(
      .IS_1RW(1'b0),
      .DEPTH (4096),
      .WIDTH (12)
  ) u_1r1w_lanes_straddle (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[9]),
      .errors(errors[9]),
      .reads(reads[9])
  );

  // two lanes over a partial last row
  aw_ram_harness #(
      .IS_1RW(1'b0),
      .DEPTH (700),
      .WIDTH (24)
  ) u_1r1w_lanes_rows (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[10]),
      .errors(errors[10]),
      .reads(reads[10])
  );

  // a partial last word
  aw_ram_harness #(
      .IS_1RW(1'b0),
      .DEPTH (1000),
      .WIDTH (18)
  ) u_1r1w_lanes_partial (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[11]),
      .errors(errors[11]),
      .reads(reads[11])
  );

  // sixteen lanes in one tile
  aw_ram_harness #(
      .IS_1RW(1'b0),
      .DEPTH (2048),
      .WIDTH (4)
  ) u_1r1w_lanes_one_tile (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[12]),
      .errors(errors[12]),
      .reads(reads[12])
  );

  // deep single-port macros
  aw_ram_harness #(
      .IS_1RW(1'b1),
      .DEPTH (32768),
      .WIDTH (9)
  ) u_1rw_deep (
      .clk(clk),
      .start(start),
      .cycles(cycles),
      .done(done[13]),
      .errors(errors[13]),
      .reads(reads[13])
  );

  initial begin
    int unsigned failures;

    failures = 0;
    cycles   = plusarg_or("cycles", 4000);
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&done);

    foreach (errors[index]) begin
      if (errors[index] != 0) begin
        failures++;
        $error("harness %0d: %0d errors", index, errors[index]);
      end
      if (reads[index] < cycles / 4) begin
        failures++;
        $error("harness %0d: only %0d reads checked", index, reads[index]);
      end
    end

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d failures", failures);
    end
    $finish;
  end

endmodule
