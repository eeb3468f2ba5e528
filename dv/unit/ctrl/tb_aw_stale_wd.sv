`timescale 1ns / 1ps

module tb_aw_stale_wd;

  import aw_common_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int N_CHAN = 32;
  localparam int LATENCY = 3;

  // Reference of the dark rule: a channel is dark while neither feed line
  // has delivered one of its descriptors within the line timeout.
  class dark_model;
    bit seen[N_CHAN][2];
    longint unsigned last[N_CHAN][2];

    function void reset();
      foreach (seen[chan, line]) seen[chan][line] = 0;
    endfunction

    function void deliver(int chan, int line, longint unsigned stamp);
      seen[chan][line] = 1;
      last[chan][line] = stamp;
    endfunction

    function bit [N_CHAN-1:0] dark(longint unsigned now, bit [31:0] timeout);
      bit silent[2];
      for (int chan = 0; chan < N_CHAN; chan++) begin
        for (int line = 0; line < 2; line++) begin
          silent[line] = !seen[chan][line] || ((now - last[chan][line]) >= 64'(timeout));
        end
        dark[chan] = silent[0] && silent[1];
      end
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] ptp_time;
  logic [31:0] cfg_line_timeout = 32'd300;
  logic [2:0] seq_line_up = '0;
  logic seq_ev_valid = 1'b0;
  logic [2:0] seq_ev_code = '0;
  logic [1:0] seq_ev_line = '0;
  logic [4:0] seq_ev_chan = '0;
  logic [63:0] seq_ev_time = '0;
  logic tbl_cm_valid = 1'b0;
  logic [4:0] tbl_cm_chan = '0;
  logic [63:0] tbl_cm_seq = '0;
  logic [2:0] tbl_cm_op = '0;
  logic tbl_cm_last = 1'b0;
  logic [31:0] wd_dark;
  logic [31:0] wd_open;
  logic [2047:0] wd_since;

  dark_model model;
  bit [N_CHAN-1:0] expect_dark[longint unsigned];
  longint unsigned edge_count = 0;
  longint unsigned last_reset_edge = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned dark_edges = 0;
  int event_percent = 20;
  int stamp_lead = 0;
  bit [31:0] hot_chans = '1;

  always #(HALF_PERIOD) clk = ~clk;

  aw_stale_wd u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ptp_time        (ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .seq_line_up     (seq_line_up),
      .seq_ev_valid    (seq_ev_valid),
      .seq_ev_code     (seq_ev_code),
      .seq_ev_line     (seq_ev_line),
      .seq_ev_chan     (seq_ev_chan),
      .seq_ev_time     (seq_ev_time),
      .tbl_cm_valid    (tbl_cm_valid),
      .tbl_cm_chan     (tbl_cm_chan),
      .tbl_cm_seq      (tbl_cm_seq),
      .tbl_cm_op       (tbl_cm_op),
      .tbl_cm_last     (tbl_cm_last),
      .wd_dark         (wd_dark),
      .wd_open         (wd_open),
      .wd_since        (wd_since)
  );

  // events carry an ingress time a little behind ptp_time, and in some rounds
  // up to a few hundred ns ahead of it
  always @(negedge clk) begin
    int chan;
    ptp_time <= ptp_time + 64'($urandom_range(3, 1));
    seq_ev_valid <= ($urandom_range(99) < event_percent);
    do chan = $urandom_range(N_CHAN - 1); while (!hot_chans[chan]);
    seq_ev_chan <= 5'(chan);
    seq_ev_line <= 2'($urandom_range(2));
    seq_ev_code <= 3'($urandom());
    seq_ev_time <= ptp_time - 64'($urandom_range(60)) + 64'($urandom_range(stamp_lead));
    seq_line_up <= 3'($urandom());
    tbl_cm_valid <= 1'($urandom());
    tbl_cm_chan <= 5'($urandom());
    tbl_cm_op <= 3'($urandom());
  end

  // dark at edge n reflects events, ptp_time and the timeout sampled three edges before
  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      model.reset();
      expect_dark.delete();
      last_reset_edge = edge_count;
    end else begin
      if (expect_dark.exists(edge_count - LATENCY - 1)) begin
        checked++;
        if (wd_dark !== expect_dark[edge_count-LATENCY-1]) begin
          errors++;
          $error("tb_aw_stale_wd: edge %0d: dark %h, model %h", edge_count, wd_dark,
                 expect_dark[edge_count-LATENCY-1]);
        end
        expect_dark.delete(edge_count - LATENCY - 1);
      end else if ((edge_count - last_reset_edge <= LATENCY + 1) && (wd_dark !== '1)) begin
        errors++;
        $error("tb_aw_stale_wd: edge %0d: dark %h after reset", edge_count, wd_dark);
      end
      if ((wd_open !== '0) || (wd_since !== '0)) begin
        errors++;
        $error("tb_aw_stale_wd: gap outputs not zero");
      end
      if (seq_ev_valid && (seq_ev_line <= 1)) model.deliver(seq_ev_chan, seq_ev_line, seq_ev_time);
      expect_dark[edge_count] = model.dark(ptp_time, cfg_line_timeout);
      dark_edges += $countones(expect_dark[edge_count]);
    end
  end

  task automatic phase(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    int unsigned limit;
    limit = plusarg_or("max_cycles", 200000);
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_aw_stale_wd: watchdog expired after %0d cycles", limit);
  end

  initial begin
    model = new();
    ptp_time = 64'h0000_0000_ffff_f000;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int round = 0; round < 40; round++) begin
      event_percent = $urandom_range(40);
      stamp_lead = ($urandom_range(3) == 0) ? 300 : 0;
      hot_chans = ($urandom_range(1)) ? '1 : $urandom();
      if (hot_chans == 0) hot_chans = 1;
      @(negedge clk);
      case ($urandom_range(
          6
      ))
        0: cfg_line_timeout = $urandom_range(2000);
        1: cfg_line_timeout = 32'hffff_ffff - 32'($urandom_range(1) * $urandom_range(255));
        2: cfg_line_timeout = 0;
        3: cfg_line_timeout = $urandom_range(200000, 60000);
        default: cfg_line_timeout = $urandom_range(600, 50);
      endcase
      // ptp steps: back, far forward past 2^32, and across word and half-word wraps
      case ($urandom_range(
          9
      ))
        0: ptp_time = ptp_time - 64'($urandom_range(500));
        1: ptp_time = ptp_time + 64'h1_0000_0000;
        2: ptp_time = {ptp_time[63:32], 32'hffff_ff00};
        3: ptp_time = {16'($urandom()), 16'hffff, 32'hffff_ff00};
        4: ptp_time = {ptp_time[63:16], 16'hff00};
        default: ;
      endcase
      phase($urandom_range(800, 100));
      if ($urandom_range(9) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        phase($urandom_range(3, 1));
        rst_n = 1'b1;
      end
    end
    phase(10);
    $display("tb_aw_stale_wd: %0d edges checked, %0d dark channel-edges", checked, dark_edges);
    if (errors != 0) $fatal(1, "tb_aw_stale_wd: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
