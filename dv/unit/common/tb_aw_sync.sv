`timescale 1ns / 1ps

module tb_aw_sync;

  import aw_common_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int WIDTH = 3;
  localparam logic [WIDTH-1:0] RESET_VALUE = 3'b101;
  localparam int STAGES = 2;

  logic clk = 1'b0;
  logic rst_n;
  logic [WIDTH-1:0] d = '0;
  logic [WIDTH-1:0] q;
  logic rst_sync_n;
  logic [WIDTH-1:0] d_history[STAGES];
  int unsigned edges_since_release = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;

  always #(HALF_PERIOD) clk = ~clk;

  aw_sync2 #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync2 (
      .clk(clk),
      .rst_n(rst_n),
      .d(d),
      .q(q)
  );

  aw_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // input changes between edges, so the expected output is exact
  always @(negedge clk) begin
    d <= WIDTH'($urandom());
  end

  // reference: reset value for two edges after release, then d delayed two edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release <= 0;
      for (int stage = 0; stage < STAGES; stage++) begin
        d_history[stage] <= RESET_VALUE;
      end
    end else begin
      if (edges_since_release < STAGES) begin
        edges_since_release <= edges_since_release + 1;
      end
      d_history[0] <= d;
      for (int stage = 1; stage < STAGES; stage++) begin
        d_history[stage] <= d_history[stage-1];
      end
    end
  end

  // checks between edges, off the quarter points where reset may toggle
  always @(negedge clk) begin
    #(HALF_PERIOD * 3 / 8);
    checked++;
    if (q !== d_history[STAGES-1]) begin
      errors++;
      $error("aw_sync2: q %b, expected %b", q, d_history[STAGES-1]);
    end
    if (rst_sync_n !== (rst_n && (edges_since_release >= STAGES))) begin
      errors++;
      $error("aw_rst_sync: rst_sync_n %b, rst_n %b, %0d edges since release", rst_sync_n, rst_n,
             edges_since_release);
    end
  end

  always @(negedge rst_n) begin
    #(HALF_PERIOD / 8);
    if ((rst_sync_n !== 1'b0) || (q !== RESET_VALUE)) begin
      errors++;
      $error("reset not asserted at once: rst_sync_n %b, q %b", rst_sync_n, q);
    end
  end

  initial begin
    int unsigned pulses;

    // power-on reset, asserted with an edge so that it acts before the first clock
    rst_n = 1'b1;
    #(HALF_PERIOD / 4);
    rst_n  = 1'b0;
    pulses = plusarg_or("pulses", 200);
    repeat (2) @(posedge clk);

    // resets of random length, released at random points in the cycle
    repeat (pulses) begin
      #((HALF_PERIOD / 4) * $urandom_range(7, 1));
      rst_n = 1'b1;
      repeat ($urandom_range(12, 1)) @(posedge clk);
      #((HALF_PERIOD / 4) * $urandom_range(7, 1));
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
    end
    #(HALF_PERIOD / 4);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    if ((errors == 0) && (checked > pulses)) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checked);
    end
    $finish;
  end

endmodule
