`timescale 1ns / 1ps

module tb_aw_stale_wd;

  import aw_common_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int N_CHAN = 32;
  localparam int N_REC = 32;
  localparam int LATENCY = 3;
  localparam int GAP_LATENCY = 2;
  localparam int HOLE_SETTLE = 40;
  // cycles after its presentation by which any hole must show in the outputs
  localparam int COVER_LAG = 200;

  localparam logic [2:0] HEV_OPEN = 3'd1;
  localparam logic [2:0] HEV_FILL = 3'd2;
  localparam logic [2:0] HEV_RESYNC = 3'd3;
  localparam logic [2:0] HEV_CLAIM_OPEN = 3'd4;
  localparam logic [2:0] HEV_CLAIM_CLEAR = 3'd5;

  // Reference of the dark rule: a channel is dark while neither feed line
  // has delivered one of its descriptors within the line timeout, or while
  // its resync waits for a sweep pass.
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

    function bit [N_CHAN-1:0] dark(longint unsigned now, bit [31:0] timeout, bit [N_CHAN-1:0] pend);
      bit silent[2];
      for (int chan = 0; chan < N_CHAN; chan++) begin
        for (int line = 0; line < 2; line++) begin
          silent[line] = !seen[chan][line] || ((now - last[chan][line]) >= 64'(timeout));
        end
        dark[chan] = (silent[0] && silent[1]) || pend[chan];
      end
    endfunction
  endclass

  // Reference of the gap rule, from the specification's staleness watchdog
  // section: open holes with their reveal times, split by fills, closing at
  // the commit of the sequence before the next open hole (or the highest
  // seen at the fill), the overflow mark and the claim.
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned stamp;
    bit open;
    longint unsigned close;
  } hole_t;

  class gap_model;
    hole_t holes[N_CHAN][$];
    bit mark_set[N_CHAN];
    longint unsigned mark_seq[N_CHAN];
    longint unsigned mark_time[N_CHAN];
    bit claim_set[N_CHAN];
    longint unsigned claim_time[N_CHAN];
    int unsigned not_recorded = 0;

    function void reset();
      for (int chan = 0; chan < N_CHAN; chan++) begin
        holes[chan].delete();
        mark_set[chan]  = 0;
        claim_set[chan] = 0;
      end
    endfunction

    function void overflow(int chan, longint unsigned stamp, longint unsigned seq);
      if (!mark_set[chan]) begin
        mark_set[chan]  = 1;
        mark_time[chan] = stamp;
      end
      mark_seq[chan] = seq;
      not_recorded++;
      if (trace) $display("trace: model overflow chan %0d count %0d", chan, not_recorded);
    endfunction

    function void insert(int chan, hole_t hole);
      int index = 0;
      while ((index < holes[chan].size()) && (holes[chan][index].lo < hole.lo)) index++;
      holes[chan].insert(index, hole);
    endfunction

    function void open_hole(int chan, longint unsigned lo, longint unsigned hi,
                            longint unsigned stamp);
      hole_t hole;
      if (holes[chan].size() >= N_REC) begin
        overflow(chan, stamp, hi + 1);
        return;
      end
      if (mark_set[chan]) mark_seq[chan] = hi + 1;
      hole.lo = lo;
      hole.hi = hi;
      hole.stamp = stamp;
      hole.open = 1;
      hole.close = 0;
      insert(chan, hole);
    endfunction

    function void fill(int chan, longint unsigned seq, longint unsigned high);
      int index = -1;
      foreach (holes[chan][i]) begin
        if (holes[chan][i].open && (holes[chan][i].lo <= seq) && (seq <= holes[chan][i].hi)) begin
          index = i;
        end
      end
      if (index < 0) return;
      if ((holes[chan][index].lo == seq) && (holes[chan][index].hi == seq)) begin
        longint unsigned close = high;
        for (int i = index + 1; i < holes[chan].size(); i++) begin
          if (holes[chan][i].open) begin
            close = holes[chan][i].lo - 1;
            break;
          end
        end
        holes[chan][index].open  = 0;
        holes[chan][index].close = close;
      end else if (holes[chan][index].lo == seq) begin
        holes[chan][index].lo = seq + 1;
      end else if (holes[chan][index].hi == seq) begin
        holes[chan][index].hi = seq - 1;
      end else if (holes[chan].size() >= N_REC) begin
        overflow(chan, holes[chan][index].stamp, high);
        holes[chan][index].hi = seq - 1;
      end else begin
        hole_t upper = holes[chan][index];
        upper.lo = seq + 1;
        holes[chan][index].hi = seq - 1;
        holes[chan].insert(index + 1, upper);
      end
    endfunction

    function void resync(int chan, longint unsigned lo);
      hole_t kept[$];
      foreach (holes[chan][i]) begin
        if (holes[chan][i].hi >= lo) begin
          kept.push_back(holes[chan][i]);
          if (kept[$].open && (kept[$].lo < lo)) kept[$].lo = lo;
        end
      end
      holes[chan] = kept;
      if (mark_set[chan] && (mark_seq[chan] < lo)) mark_set[chan] = 0;
    endfunction

    function void commit(int chan, longint unsigned seq);
      hole_t kept[$];
      foreach (holes[chan][i]) begin
        if (holes[chan][i].open || (holes[chan][i].close > seq)) kept.push_back(holes[chan][i]);
      end
      holes[chan] = kept;
      if (mark_set[chan] && (mark_seq[chan] <= seq)) mark_set[chan] = 0;
    endfunction

    function void state(int chan, output bit open, output longint unsigned since);
      open  = 0;
      since = 0;
      foreach (holes[chan][i]) begin
        if (!open || (holes[chan][i].stamp < since)) since = holes[chan][i].stamp;
        open = 1;
      end
      if (mark_set[chan]) begin
        if (!open || (mark_time[chan] < since)) since = mark_time[chan];
        open = 1;
      end
      if (claim_set[chan]) begin
        if (!open || (claim_time[chan] < since)) since = claim_time[chan];
        open = 1;
      end
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] ptp_time;
  logic [31:0] cfg_line_timeout = 32'd300;
  logic [1:0] rx_desc_valid = '0;
  logic [9:0] rx_desc_chan = '0;
  logic [127:0] rx_desc_time = '0;
  logic seq_hole_valid = 1'b0;
  logic [2:0] seq_hole_code = '0;
  logic [4:0] seq_hole_chan = '0;
  logic [63:0] seq_hole_lo = '0;
  logic [63:0] seq_hole_hi = '0;
  logic [63:0] seq_hole_time = '0;
  logic [63:0] seq_hole_high = '0;
  logic [31:0] seq_rsy_pend = '0;
  logic tbl_cm_valid = 1'b0;
  logic [4:0] tbl_cm_chan = '0;
  logic [63:0] tbl_cm_seq = '0;
  logic tbl_cm_last = 1'b0;
  logic [31:0] wd_dark;
  logic [31:0] wd_open;
  logic [2047:0] wd_since;
  logic wd_evt_valid;
  logic [7:0] wd_evt_code;
  logic [31:0] wd_evt_data;

  dark_model model;
  gap_model gaps;
  bit [N_CHAN-1:0] expect_dark[longint unsigned];
  bit [N_CHAN-1:0] expect_open[longint unsigned];
  longint unsigned expect_since[longint unsigned][N_CHAN];
  longint unsigned settle_until[N_CHAN];
  longint unsigned edge_count = 0;
  longint unsigned last_reset_edge = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned gap_checked = 0;
  int unsigned cover_checked = 0;
  bit [N_CHAN-1:0] loose = '0;
  longint unsigned time_history[COVER_LAG];
  int unsigned gap_changes = 0;
  int unsigned dark_edges = 0;
  int unsigned wd_events = 0;
  int event_percent = 20;
  int stamp_lead = 0;
  bit random_feed = 1'b1;
  bit trace = 1'b0;
  bit [31:0] hot_chans = '1;

  `include "tb_aw_stale_wd_park.svh"

  always #(HALF_PERIOD) clk = ~clk;

  aw_stale_wd u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ptp_time        (ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .rx_desc_valid   (rx_desc_valid),
      .rx_desc_chan    (rx_desc_chan),
      .rx_desc_time    (rx_desc_time),
      .seq_hole_valid  (seq_hole_valid),
      .seq_hole_code   (seq_hole_code),
      .seq_hole_chan   (seq_hole_chan),
      .seq_hole_lo     (seq_hole_lo),
      .seq_hole_hi     (seq_hole_hi),
      .seq_hole_time   (seq_hole_time),
      .seq_hole_high   (seq_hole_high),
      .seq_rsy_pend    (seq_rsy_pend),
      .tbl_cm_valid    (tbl_cm_valid),
      .tbl_cm_chan     (tbl_cm_chan),
      .tbl_cm_seq      (tbl_cm_seq),
      .tbl_cm_last     (tbl_cm_last),
      .wd_dark         (wd_dark),
      .wd_open         (wd_open),
      .wd_since        (wd_since),
      .wd_evt_valid    (wd_evt_valid),
      .wd_evt_code     (wd_evt_code),
      .wd_evt_data     (wd_evt_data)
  );

  // descriptors carry an ingress time a little behind ptp_time, and in some
  // rounds up to a few hundred ns ahead of it
  always @(negedge clk) begin
    int chan;
    ptp_time <= ptp_time + 64'($urandom_range(3, 1));
    if (random_feed) begin
      for (int line = 0; line < 2; line++) begin
        rx_desc_valid[line] <= ($urandom_range(99) < event_percent);
        do chan = $urandom_range(N_CHAN - 1); while (!hot_chans[chan]);
        rx_desc_chan[line*5+:5] <= 5'(chan);
        rx_desc_time[line*64+:64] <= ptp_time - 64'($urandom_range(
            60
        )) + 64'($urandom_range(
            stamp_lead
        ));
      end
      seq_rsy_pend <= ($urandom_range(9) == 0) ? 32'($urandom()) & 32'($urandom()) : '0;
    end
  end

  // Dark at edge n reflects deliveries, ptp_time and the timeout sampled
  // three edges before. The gap state at edge n reflects the commits sampled
  // two edges before; a channel's hole events are given time to settle.
  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      model.reset();
      gaps.reset();
      expect_dark.delete();
      expect_open.delete();
      expect_since.delete();
      park_reset();
      foreach (settle_until[chan]) settle_until[chan] = edge_count + HOLE_SETTLE;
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
      if (expect_open.exists(edge_count - GAP_LATENCY - 1)) begin
        for (int chan = 0; chan < N_CHAN; chan++) begin
          if ((edge_count < settle_until[chan]) || loose[chan]) continue;
          gap_checked++;
          if ((wd_open[chan] !== expect_open[edge_count-GAP_LATENCY-1][chan]) ||
              (expect_open[edge_count-GAP_LATENCY-1][chan] &&
               (wd_since[chan*64+:64] !== expect_since[edge_count-GAP_LATENCY-1][chan]))) begin
            errors++;
            $error("tb_aw_stale_wd: edge %0d: channel %0d open %b since %0d, model %b %0d",
                   edge_count, chan, wd_open[chan], wd_since[chan*64+:64],
                   expect_open[edge_count-GAP_LATENCY-1][chan],
                   expect_since[edge_count-GAP_LATENCY-1][chan]);
          end
        end
        expect_open.delete(edge_count - GAP_LATENCY - 1);
        expect_since.delete(edge_count - GAP_LATENCY - 1);
      end
      if (wd_evt_valid) begin
        wd_events++;
        if (trace)
          $display("trace %0d: event chan %0d count %0d", edge_count, wd_evt_data[4:0], wd_events);
        if ((wd_evt_code !== 8'h0b) || (wd_evt_data[31:5] !== '0)) begin
          errors++;
          $error("tb_aw_stale_wd: event code %h data %h", wd_evt_code, wd_evt_data);
        end
      end

      for (int line = 0; line < 2; line++) begin
        if (rx_desc_valid[line]) begin
          model.deliver(rx_desc_chan[line*5+:5], line, rx_desc_time[line*64+:64]);
        end
      end
      expect_dark[edge_count] = model.dark(ptp_time, cfg_line_timeout, seq_rsy_pend);
      dark_edges += $countones(expect_dark[edge_count]);

      if (trace && seq_hole_valid) begin
        $display("trace %0d: hole code %0d chan %0d lo %0d hi %0d time %0d high %0d", edge_count,
                 seq_hole_code, seq_hole_chan, seq_hole_lo, seq_hole_hi, seq_hole_time,
                 seq_hole_high);
      end
      if (trace && tbl_cm_valid) begin
        $display("trace %0d: commit chan %0d seq %0d last %b", edge_count, tbl_cm_chan, tbl_cm_seq,
                 tbl_cm_last);
      end
      if (seq_hole_valid) begin
        case (seq_hole_code)
          HEV_OPEN: gaps.open_hole(seq_hole_chan, seq_hole_lo, seq_hole_hi, seq_hole_time);
          HEV_FILL: gaps.fill(seq_hole_chan, seq_hole_lo, seq_hole_high);
          HEV_RESYNC: gaps.resync(seq_hole_chan, seq_hole_lo);
          // every open carries the oldest standing claim's time
          HEV_CLAIM_OPEN: begin
            gaps.claim_set[seq_hole_chan]  = 1;
            gaps.claim_time[seq_hole_chan] = seq_hole_time;
          end
          HEV_CLAIM_CLEAR: gaps.claim_set[seq_hole_chan] = 0;
          HEV_PARK_OPEN, HEV_PARK_CLEAR: park_record(seq_hole_code, seq_hole_chan, seq_hole_time);
          default: ;
        endcase
        settle_until[seq_hole_chan] = edge_count + HOLE_SETTLE;
      end
      if (tbl_cm_valid && tbl_cm_last) gaps.commit(tbl_cm_chan, tbl_cm_seq);
      park_tick();
      for (int chan = 0; chan < N_CHAN; chan++) begin
        bit open;
        longint unsigned since;
        gaps.state(chan, open, since);
        park_fold(chan, open, since);
        expect_open[edge_count][chan]  = open;
        expect_since[edge_count][chan] = since;
      end
      if (expect_open.exists(edge_count - 1)) begin
        for (int chan = 0; chan < N_CHAN; chan++) begin
          if ((expect_open[edge_count][chan] != expect_open[edge_count-1][chan]) ||
              (expect_since[edge_count][chan] != expect_since[edge_count-1][chan])) begin
            gap_changes++;
          end
        end
      end

      // A gap whose oldest hole was presented COVER_LAG cycles ago or more
      // must show at least as old, whatever the unit's queue has merged.
      // Holes carry ptp_time of their presentation.
      if (edge_count >= last_reset_edge + COVER_LAG) begin
        longint unsigned aged;
        aged = time_history[edge_count%COVER_LAG];
        for (int chan = 0; chan < N_CHAN; chan++) begin
          if (expect_open[edge_count][chan] && (expect_since[edge_count][chan] <= aged)) begin
            cover_checked++;
            if ((wd_open[chan] !== 1'b1) ||
                (wd_since[chan*64+:64] > expect_since[edge_count][chan])) begin
              errors++;
              $error(
                  "tb_aw_stale_wd: edge %0d: channel %0d open %b since %0d, model open since %0d",
                  edge_count, chan, wd_open[chan], wd_since[chan*64+:64],
                  expect_since[edge_count][chan]);
            end
          end
        end
      end
      time_history[edge_count%COVER_LAG] = ptp_time;
    end
  end

  task automatic phase(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic hole(logic [2:0] code, int chan, longint unsigned lo, longint unsigned hi,
                      longint unsigned stamp, longint unsigned high);
    @(negedge clk);
    seq_hole_valid <= 1'b1;
    seq_hole_code <= code;
    seq_hole_chan <= 5'(chan);
    seq_hole_lo <= lo;
    seq_hole_hi <= hi;
    seq_hole_time <= stamp;
    seq_hole_high <= high;
    @(negedge clk);
    seq_hole_valid <= 1'b0;
  endtask

  task automatic settle();
    phase(HOLE_SETTLE + 4);
  endtask

  task automatic commit(int chan, longint unsigned seq, bit last = 1'b1);
    @(negedge clk);
    tbl_cm_valid <= 1'b1;
    tbl_cm_chan  <= 5'(chan);
    tbl_cm_seq   <= seq;
    tbl_cm_last  <= last;
    @(negedge clk);
    tbl_cm_valid <= 1'b0;
    tbl_cm_last  <= 1'b0;
  endtask

  // one commit per gap + 1 cycles from first to last, each packet one record;
  // a negative gap alternates one and two cycles
  task automatic drain(int chan, longint unsigned first, longint unsigned last, int gap = 0);
    for (longint unsigned seq = first; seq <= last; seq++) begin
      @(negedge clk);
      tbl_cm_valid <= 1'b1;
      tbl_cm_chan  <= 5'(chan);
      tbl_cm_seq   <= seq;
      tbl_cm_last  <= 1'b1;
      if ((gap < 0) && seq[0]) begin
        @(negedge clk);
        tbl_cm_valid <= 1'b0;
      end else if (gap > 0) begin
        @(negedge clk);
        tbl_cm_valid <= 1'b0;
        phase(gap - 1);
      end
    end
    @(negedge clk);
    tbl_cm_valid <= 1'b0;
    tbl_cm_last  <= 1'b0;
  endtask

  function automatic longint unsigned now_time();
    return ptp_time;
  endfunction

  // directed hole cases
  task automatic run_holes(longint unsigned base);
    longint unsigned t0;
    int chan;

    // one hole: open until the commit of the highest seen at its fill
    chan = 3;
    t0   = now_time();
    hole(HEV_OPEN, chan, base + 10, base + 10, t0, base + 11);
    settle();
    drain(chan, base + 1, base + 9, 3);
    hole(HEV_FILL, chan, base + 10, 0, 0, base + 14);
    settle();
    commit(chan, base + 10, 1'b0);
    drain(chan, base + 10, base + 14, 5);
    phase(8);

    // split, and the close sequence before the next open hole (SR-5)
    chan = 4;
    hole(HEV_OPEN, chan, base + 20, base + 29, now_time(), 0);
    phase(3);
    hole(HEV_OPEN, chan, base + 35, base + 36, now_time(), 0);
    phase(3);
    hole(HEV_OPEN, chan, base + 40, base + 40, now_time(), 0);
    settle();
    hole(HEV_FILL, chan, base + 25, 0, 0, base + 41);
    hole(HEV_FILL, chan, base + 29, 0, 0, base + 41);
    hole(HEV_FILL, chan, base + 35, 0, 0, base + 41);
    settle();
    for (longint unsigned seq = base + 20; seq <= base + 24; seq++) begin
      hole(HEV_FILL, chan, seq, 0, 0, base + 41);
      phase(6);
    end
    settle();
    drain(chan, base + 19, base + 25, 4);
    hole(HEV_FILL, chan, base + 27, 0, 0, base + 41);
    hole(HEV_FILL, chan, base + 26, 0, 0, base + 41);
    hole(HEV_FILL, chan, base + 28, 0, 0, base + 41);
    settle();
    // backlog behind the filled holes stays visible until applied (DR-12)
    drain(chan, base + 26, base + 35, 3);
    hole(HEV_FILL, chan, base + 40, 0, 0, base + 44);
    settle();
    hole(HEV_FILL, chan, base + 36, 0, 0, base + 44);
    settle();
    drain(chan, base + 36, base + 45, 3);
    phase(8);

    // resync keeps the holes at and above its E (SR-2)
    chan = 5;
    hole(HEV_OPEN, chan, base + 50, base + 51, now_time(), 0);
    phase(5);
    hole(HEV_OPEN, chan, base + 55, base + 55, now_time(), 0);
    phase(5);
    hole(HEV_OPEN, chan, base + 60, base + 63, now_time(), 0);
    settle();
    hole(HEV_RESYNC, chan, base + 53, 0, 0, 0);
    settle();
    hole(HEV_RESYNC, chan, base + 62, 0, 0, 0);
    settle();
    hole(HEV_FILL, chan, base + 55, 0, 0, base + 64);
    settle();
    drain(chan, base + 62, base + 65, 4);
    hole(HEV_FILL, chan, base + 62, 0, 0, base + 66);
    hole(HEV_FILL, chan, base + 63, 0, 0, base + 66);
    settle();
    drain(chan, base + 62, base + 66, 4);
    phase(8);

    // a claim counts as a hole from its time until it clears
    chan = 6;
    hole(HEV_OPEN, chan, base + 70, base + 70, now_time(), 0);
    settle();
    hole(HEV_CLAIM_OPEN, chan, 0, 0, now_time(), 0);
    settle();
    hole(HEV_FILL, chan, base + 70, 0, 0, base + 72);
    settle();
    drain(chan, base + 70, base + 73, 3);
    hole(HEV_CLAIM_OPEN, chan, 0, 0, now_time(), 0);
    settle();
    hole(HEV_CLAIM_CLEAR, chan, 0, 0, 0, 0);
    settle();
    hole(HEV_CLAIM_OPEN, chan, 0, 0, now_time(), 0);
    settle();
    hole(HEV_OPEN, chan, base + 80, base + 80, now_time(), 0);
    settle();
    hole(HEV_CLAIM_CLEAR, chan, 0, 0, 0, 0);
    settle();
    hole(HEV_FILL, chan, base + 80, 0, 0, base + 81);
    settle();
    drain(chan, base + 80, base + 81, 5);
    phase(8);
  endtask

  // more holes than records: the overflow mark, its event and its close
  task automatic run_overflow(int chan, longint unsigned base);
    int events_before;
    events_before = wd_events;
    for (int hole_index = 0; hole_index < N_REC + 3; hole_index++) begin
      hole(HEV_OPEN, chan, base + 2 * hole_index, base + 2 * hole_index, now_time(), 0);
      phase(6);
    end
    settle();
    if (wd_events - events_before != 3) begin
      errors++;
      $error("tb_aw_stale_wd: %0d overflow events, expected 3", wd_events - events_before);
    end
    // a split with every record in use sends its upper part to the mark
    hole(HEV_OPEN, chan + 1, base + 1, base + 9, now_time(), 0);
    for (int hole_index = 1; hole_index < N_REC; hole_index++) begin
      hole(HEV_OPEN, chan + 1, base + 10 + 2 * hole_index, base + 10 + 2 * hole_index, now_time(),
           0);
      phase(5);
    end
    settle();
    hole(HEV_FILL, chan + 1, base + 5, 0, 0, base + 80);
    settle();
    for (longint unsigned seq = base + 1; seq <= base + 4; seq++) begin
      hole(HEV_FILL, chan + 1, seq, 0, 0, base + 80);
      phase(5);
    end
    settle();
    drain(chan + 1, base + 1, base + 11, 4);
    // the mark goes at the commit of its sequence, after the fills
    for (int hole_index = 0; hole_index < N_REC + 3; hole_index++) begin
      hole(HEV_FILL, chan, base + 2 * hole_index, 0, 0, base + 2 * N_REC + 8);
      phase(5);
    end
    settle();
    drain(chan, base, base + 2 * N_REC + 10, 3);
    hole(HEV_RESYNC, chan + 1, base + 200, 0, 0, 0);
    settle();
  endtask

  // A resync removes the records below its E. Every record of the channel is
  // then taken again by new holes, which must all be recorded.
  task automatic run_resync(int chan, longint unsigned base);
    int unsigned events_before;
    int unsigned unrecorded_before;
    longint unsigned next_lo;

    // holes below E, one of them filled, and one hole across E
    for (int hole_index = 0; hole_index < 10; hole_index++) begin
      hole(HEV_OPEN, chan, base + 2 * hole_index, base + 2 * hole_index, now_time(), 0);
      phase(4);
    end
    hole(HEV_OPEN, chan, base + 20, base + 25, now_time(), 0);
    settle();
    hole(HEV_FILL, chan, base + 4, 0, 0, base + 26);
    settle();

    events_before = wd_events;
    unrecorded_before = gaps.not_recorded;
    hole(HEV_RESYNC, chan, base + 22, 0, 0, 0);
    settle();

    // the trimmed hole and 31 new ones take all 32 records
    next_lo = base + 30;
    for (int hole_index = 0; hole_index < N_REC - 1; hole_index++) begin
      hole(HEV_OPEN, chan, next_lo + 2 * hole_index, next_lo + 2 * hole_index, now_time(), 0);
      phase(5);
    end
    settle();
    if ((wd_events != events_before) || (gaps.not_recorded != unrecorded_before)) begin
      errors++;
      $error("tb_aw_stale_wd: %0d overflow events after the resync, model %0d", wd_events -
             events_before, gaps.not_recorded - unrecorded_before);
    end

    // fill and commit everything
    for (longint unsigned seq = base + 22; seq <= base + 25; seq++) begin
      hole(HEV_FILL, chan, seq, 0, 0, next_lo + 2 * N_REC);
      phase(5);
    end
    for (int hole_index = 0; hole_index < N_REC - 1; hole_index++) begin
      hole(HEV_FILL, chan, next_lo + 2 * hole_index, 0, 0, next_lo + 2 * N_REC);
      phase(5);
    end
    settle();
    drain(chan, base + 22, next_lo + 2 * N_REC, 1);
    settle();
    if (wd_open[chan]) begin
      errors++;
      $error("tb_aw_stale_wd: channel %0d still open after the resync case", chan);
    end
  endtask

  // single-sequence holes filled in order, so that each fill makes a chain
  // member, then committed at one packet per gap + 1 cycles
  task automatic run_chain(int chan, longint unsigned base, int holes, int gap);
    for (int hole_index = 0; hole_index < holes; hole_index++) begin
      hole(HEV_OPEN, chan, base + 2 * hole_index, base + 2 * hole_index, now_time(),
           base + 2 * hole_index + 1);
      phase(4);
    end
    settle();
    for (int hole_index = 0; hole_index < holes; hole_index++) begin
      hole(HEV_FILL, chan, base + 2 * hole_index, 0, 0, base + 2 * holes);
      phase(4);
    end
    settle();
    drain(chan, base - 1, base + 2 * holes + 1, gap);
    settle();
  endtask

  // random hole traffic on a few channels, each hole filled later and
  // committed in order
  task automatic run_random(int rounds, longint unsigned base, int first, int chans);
    longint unsigned next_seq [N_CHAN];
    longint unsigned committed[N_CHAN];
    longint unsigned missing  [N_CHAN] [$];
    for (int chan = 0; chan < N_CHAN; chan++) begin
      next_seq[chan]  = base;
      committed[chan] = base - 1;
    end
    for (int round = 0; round < rounds; round++) begin
      int chan = first + $urandom_range(chans - 1);
      case ($urandom_range(
          9
      ))
        0, 1: begin
          int width = $urandom_range(3, 1);
          hole(HEV_OPEN, chan, next_seq[chan] + 1, next_seq[chan] + width, now_time(),
               next_seq[chan] + width + 1);
          for (int seq = 1; seq <= width; seq++) missing[chan].push_back(next_seq[chan] + seq);
          next_seq[chan] += width + 2;
        end
        2, 3, 4, 5: begin
          if (missing[chan].size() != 0) begin
            int pick = $urandom_range(1) ? 0 : $urandom_range(missing[chan].size() - 1);
            hole(HEV_FILL, chan, missing[chan][pick], 0, 0, next_seq[chan]);
            missing[chan].delete(pick);
          end
        end
        default: begin
          longint unsigned limit = next_seq[chan];
          foreach (missing[chan][i]) if (missing[chan][i] < limit) limit = missing[chan][i];
          if (committed[chan] + 1 < limit) begin
            longint unsigned upto;
            upto = committed[chan] + 1 + $urandom_range(int'(limit - committed[chan] - 2));
            settle();
            drain(chan, committed[chan] + 1, upto, $urandom_range(3, 2));
            committed[chan] = upto;
          end
        end
      endcase
      phase($urandom_range(3));
    end
    settle();
  endtask

  // One channel at the sequencer's worst same-channel rate: feed A reveals a
  // one-packet hole with every packet, feed B fills it, and the recovery line
  // fills an older gap, each at one packet per period cycles. A period of
  // zero presents an event in every cycle. A quieter channel runs alongside.
  // Gap fills are committed as they arrive and the rest after the gap.
  task automatic run_flood(int chan, int quiet, longint unsigned base, int gap, int rounds,
                           int period);
    longint unsigned high = base + gap;
    longint unsigned fill_next = base;
    longint unsigned committed = base - 1;
    longint unsigned quiet_next = base;
    longint unsigned quiet_done = base - 1;
    longint unsigned fill_due[$];
    int unsigned events_before = wd_events;
    int step = 0;
    int step_len = (period == 0) ? 3 : period;

    loose[chan]  = 1'b1;
    loose[quiet] = 1'b1;
    if (gap != 0) begin
      hole(HEV_OPEN, chan, base, base + gap - 1, now_time(), base + gap);
    end
    settle();
    drain(chan, base - 2, base - 1, 1);
    for (int round = 0; round < rounds; round++) begin
      for (int cycle = 0; cycle < step_len; cycle++) begin
        @(negedge clk);
        seq_hole_valid <= 1'b0;
        tbl_cm_valid   <= 1'b0;
        tbl_cm_last    <= 1'b0;
        step++;
        if ((period == 0) || (cycle == 0) || (cycle == 3) || (cycle == 5)) begin
          int kind = (period == 0) ? cycle : ((cycle == 0) ? 0 : ((cycle == 3) ? 1 : 2));
          seq_hole_valid <= 1'b1;
          seq_hole_chan  <= 5'(chan);
          seq_hole_time  <= now_time();
          case (kind)
            0: begin
              seq_hole_code <= HEV_OPEN;
              seq_hole_lo   <= high + 1;
              seq_hole_hi   <= high + 1;
              seq_hole_high <= high + 2;
              high += 2;
            end
            1: begin
              seq_hole_code <= HEV_FILL;
              seq_hole_lo   <= high - 1;
              seq_hole_hi   <= high - 1;
              seq_hole_high <= high;
            end
            default: begin
              if ((fill_next < base + gap) && ((round % 4) != 3)) begin
                seq_hole_code <= HEV_FILL;
                seq_hole_lo   <= fill_next;
                seq_hole_hi   <= fill_next;
                seq_hole_high <= high;
                fill_due.push_back(fill_next);
                fill_next++;
              end else if ((round % 4) == 3) begin
                // the quiet channel: a hole and its fill, then commits
                seq_hole_chan <= 5'(quiet);
                seq_hole_code <= (quiet_next[0]) ? HEV_FILL : HEV_OPEN;
                seq_hole_lo   <= quiet_next | 64'd1;
                seq_hole_hi   <= quiet_next | 64'd1;
                seq_hole_high <= (quiet_next | 64'd1) + 1;
                quiet_next++;
              end else begin
                seq_hole_valid <= 1'b0;
              end
            end
          endcase
        end
        // one commit every other cycle, behind the fills by some 20 cycles
        if ((step % 2) == 1) begin
          if ((gap == 0) && (committed + 200 < high)) begin
            // no gap: the table trails the stream by some 100 packets
            committed++;
            tbl_cm_valid <= 1'b1;
            tbl_cm_last  <= 1'b1;
            tbl_cm_chan  <= 5'(chan);
            tbl_cm_seq   <= committed;
          end else if ((fill_due.size() > 12) && (fill_due[0] == committed + 1)) begin
            tbl_cm_valid <= 1'b1;
            tbl_cm_last  <= 1'b1;
            tbl_cm_chan  <= 5'(chan);
            tbl_cm_seq   <= fill_due.pop_front();
            committed++;
          end else if ((quiet_done + 2 < quiet_next) && (quiet_next[0] == 1'b0)) begin
            tbl_cm_valid <= 1'b1;
            tbl_cm_last  <= 1'b1;
            tbl_cm_chan  <= 5'(quiet);
            tbl_cm_seq   <= quiet_done + 1;
            quiet_done++;
          end
        end
      end
    end
    @(negedge clk);
    seq_hole_valid <= 1'b0;
    tbl_cm_valid   <= 1'b0;
    tbl_cm_last    <= 1'b0;
    settle();
    $display("tb_aw_stale_wd: flood on channel %0d, %0d events, %0d gap fills, %0d merged entries",
             chan, 3 * rounds, fill_next - base, wd_events - events_before);

    // in-order packets raise the highest seen, then the gap's last fills
    // and every packet in order
    high += 100;
    while (fill_next < base + gap) begin
      hole(HEV_FILL, chan, fill_next, 0, 0, high);
      fill_next++;
    end
    settle();
    drain(chan, committed + 1, high, 3);
    drain(quiet, quiet_done + 1, quiet_next + 1, 1);
    settle();
    loose[chan]  = 1'b0;
    loose[quiet] = 1'b0;
    settle();
    if (wd_open[chan] || wd_open[quiet]) begin
      errors++;
      $error("tb_aw_stale_wd: channels %0d and %0d still open after the flood", chan, quiet);
    end
  endtask

  initial begin
    int unsigned limit;
    limit = plusarg_or("max_cycles", 400000);
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_aw_stale_wd: watchdog expired after %0d cycles", limit);
  end

  initial begin
    model = new();
    gaps = new();
    trace = $test$plusargs("trace");
    ptp_time = 64'h0000_0000_ffff_f000;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // dark rule under random deliveries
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

    // gap rule, with sequences across the word boundary
    event_percent = 10;
    if ($test$plusargs("flood")) begin
      int rounds;
      rounds = plusarg_or("rounds", 1000);
      run_flood(9, 12, 64'h0000_0000_ffff_f000, 1000, rounds, 8);
      run_flood(9, 12, 64'h0000_0001_0000_4000, 200, rounds / 4, 0);
      run_flood(9, 12, 64'h0000_0001_0001_0000, 0, rounds, 8);
      run_flood(9, 12, 64'h0000_0001_0002_0000, 0, rounds / 4, 0);
      // a channel leaves a flood with every record free
      begin
        int unsigned events_before;
        events_before = wd_events;
        run_chain(9, 64'h0000_0001_0003_0000, 31, 0);
        run_chain(12, 64'h0000_0001_0003_0000, 31, 0);
        if (wd_events != events_before) begin
          errors++;
          $error("tb_aw_stale_wd: %0d overflow events after the floods", wd_events - events_before);
        end
      end
      phase(10);
      $display("tb_aw_stale_wd: %0d channel-edges of gap state checked, %0d cover checks",
               gap_checked, cover_checked);
      if (wd_events == 0) begin
        errors++;
        $error("tb_aw_stale_wd: the flood never filled the event queue");
      end
      if (errors != 0) $fatal(1, "tb_aw_stale_wd: %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("resync")) begin
      run_resync(14, 64'h0000_0000_ffff_ffe0);
      run_resync(15, 64'h0000_0003_0000_0000);
      phase(10);
      $display("tb_aw_stale_wd: %0d channel-edges of gap state checked, %0d changes, %0d events",
               gap_checked, gap_changes, wd_events);
      if (gaps.not_recorded != wd_events) begin
        errors++;
        $error("tb_aw_stale_wd: %0d events, model %0d holes not recorded", wd_events,
               gaps.not_recorded);
      end
      if (errors != 0) $fatal(1, "tb_aw_stale_wd: %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("park")) begin
      run_park(64'h0000_0000_ffff_fff0);
      phase(10);
      $display("tb_aw_stale_wd: %0d channel-edges of gap state checked, %0d changes, %0d clears voided",
               gap_checked, gap_changes, park_voided);
      if (errors != 0) $fatal(1, "tb_aw_stale_wd: %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("burst")) begin
      run_chain(24, 64'h0000_0000_ffff_fff0, 12, 0);
      run_chain(25, 64'h0000_0000_0000_1000, 31, 0);
      phase(10);
      $display("tb_aw_stale_wd: %0d channel-edges of gap state checked, %0d changes", gap_checked,
               gap_changes);
      if (errors != 0) $fatal(1, "tb_aw_stale_wd: %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end
    run_chain(24, 64'h0000_0000_ffff_fff0, 12, 1);
    run_chain(25, 64'h0000_0000_0000_1000, 31, 2);
    run_chain(26, 64'h0000_0000_0000_2000, 31, -1);
    run_holes(64'h0000_0000_ffff_ffe0);
    run_holes(64'h0123_4567_0000_0100);
    run_overflow(20, 64'h0000_0002_0000_0000);

    // a reset with holes, a mark and a claim on record forgets them all
    hole(HEV_OPEN, 28, 100, 104, now_time(), 0);
    hole(HEV_CLAIM_OPEN, 29, 0, 0, now_time(), 0);
    hole(HEV_FILL, 28, 102, 0, 0, 110);
    settle();
    @(negedge clk);
    rst_n = 1'b0;
    phase(2);
    rst_n = 1'b1;
    settle();
    hole(HEV_OPEN, 28, 200, 200, now_time(), 0);
    settle();
    drain(28, 199, 199);
    hole(HEV_FILL, 28, 200, 0, 0, 201);
    settle();
    drain(28, 200, 201, 3);
    settle();
    run_random(plusarg_or("rounds", 600), 64'h0000_0000_ffff_fe00, 8, 8);
    run_random(plusarg_or("rounds", 600) / 2, 64'h0000_0001_0000_0000, 18, 1);

    phase(10);
    $display("tb_aw_stale_wd: %0d edges checked, %0d dark channel-edges", checked, dark_edges);
    $display("tb_aw_stale_wd: %0d channel-edges of gap state checked, %0d changes, %0d events",
             gap_checked, gap_changes, wd_events);
    if (gaps.not_recorded != wd_events) begin
      errors++;
      $error("tb_aw_stale_wd: %0d events, model %0d holes not recorded", wd_events,
             gaps.not_recorded);
    end
    if (errors != 0) $fatal(1, "tb_aw_stale_wd: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
