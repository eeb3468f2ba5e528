  // set-aside records on the hole stream, checked in every test against a
  // shadow of the store's per-channel counts: an open carries the ingress
  // time of the first descriptor set aside since the channel had none, a
  // clear follows the hole event of the slot that popped the last entry, and
  // a channel that sets a descriptor aside again before its clear has left
  // gets neither record
  int pk_count[NC];
  bit pk_shown[NC];
  bit pk_want_open[NC];
  longint unsigned pk_open_time[NC];
  longint unsigned pk_append_at[NC];
  longint unsigned pk_last_pop[NC];
  longint unsigned pk_open_at[NC];
  longint unsigned pk_clear_at[NC];
  int pk_opens[NC];
  int pk_clears[NC];
  int pk_replay_holes[NC];
  int pk_merged = 0;
  int pk_open_wait_max = 0;
  longint unsigned pk_open_age_max = 0;
  int pk_errors = 0;

  function automatic void pk_fail(string msg);
    pk_errors++;
    tb_fail(msg);
  endfunction

  function automatic void pk_reset();
    for (int c = 0; c < NC; c++) begin
      pk_count[c] = 0;
      pk_shown[c] = 1'b0;
      pk_want_open[c] = 1'b0;
      pk_opens[c] = 0;
      pk_clears[c] = 0;
      pk_replay_holes[c] = 0;
      pk_last_pop[c] = 0;
      pk_open_at[c] = 0;
      pk_clear_at[c] = 0;
    end
  endfunction

  initial pk_reset();

  always @(posedge clk) begin
    if (!rst_n) begin
      pk_reset();
    end else begin
      // records and the judge's own events, before this cycle's store moves
      if (dut.arb_hole_valid) begin
        int c;
        c = dut.arb_hole_chan;
        if (dut.arb_hole_code == AW_HEV_PARK_OPEN) begin
          int wait_cycles;
          if (!pk_want_open[c]) pk_fail($sformatf("channel %0d: open record not expected", c));
          else if (dut.arb_hole_time != pk_open_time[c])
            pk_fail($sformatf("channel %0d: open record time %0d, first set aside at %0d", c,
                              dut.arb_hole_time, pk_open_time[c]));
          wait_cycles = int'(cycle - pk_append_at[c]);
          if (wait_cycles > pk_open_wait_max) pk_open_wait_max = wait_cycles;
          if (ptp_time >= dut.arb_hole_time && ptp_time - dut.arb_hole_time > pk_open_age_max)
            pk_open_age_max = ptp_time - dut.arb_hole_time;
          pk_want_open[c] = 1'b0;
          pk_opens[c]++;
          pk_open_at[c] = cycle;
        end else if (dut.arb_hole_code == AW_HEV_PARK_CLEAR) begin
          if (!pk_shown[c] || pk_want_open[c])
            pk_fail($sformatf("channel %0d: clear record without its open", c));
          if (pk_count[c] != 0)
            pk_fail($sformatf("channel %0d: clear record with %0d entries set aside", c, pk_count[c]));
          if (cycle < pk_last_pop[c] + 3)
            pk_fail($sformatf("channel %0d: clear record %0d cycles after the last pop, ahead of its hole event",
                              c, cycle - pk_last_pop[c]));
          pk_shown[c] = 1'b0;
          pk_clears[c]++;
          pk_clear_at[c] = cycle;
        end else if (dut.arb_hole_code == AW_HEV_OPEN && pk_shown[c]) begin
          pk_replay_holes[c]++;
        end
      end

      // the store's appends and pops
      if (dut.u_arb.u_park.append) begin
        int c;
        c = dut.u_arb.u_park.in_chan;
        if (pk_count[c] == 0) begin
          if (pk_shown[c]) begin
            pk_merged++;
          end else begin
            pk_shown[c] = 1'b1;
            pk_want_open[c] = 1'b1;
            pk_open_time[c] = dut.u_arb.u_park.in_time;
            pk_append_at[c] = cycle;
          end
        end
        pk_count[c]++;
      end
      if (dut.u_arb.u_park.pop) begin
        for (int c = 0; c < NC; c++) begin
          if (dut.u_arb.u_park.chan_sel_s2[c]) begin
            pk_count[c]--;
            if (pk_count[c] == 0) pk_last_pop[c] = cycle;
          end
        end
      end
    end
  end

  // after the drain every channel's records are closed
  function automatic void park_records_final();
    int opens;
    int clears;
    opens  = 0;
    clears = 0;
    for (int c = 0; c < NC; c++) begin
      opens += pk_opens[c];
      clears += pk_clears[c];
      if (pk_count[c] != 0 || pk_shown[c] || pk_want_open[c])
        pk_fail($sformatf("channel %0d: %0d entries, record %s after the drain", c, pk_count[c],
                          pk_want_open[c] ? "open not sent" : (pk_shown[c] ? "not cleared" : "closed")));
    end
    $display(
        "set-aside records: %0d opens, %0d clears, %0d set-asides merged into a standing record; open record at most %0d cycles after its set-aside and %0d ns after the ingress time",
        opens, clears, pk_merged, pk_open_wait_max, pk_open_age_max);
  endfunction

  // Channel 12 holds 1,023 packets on A above a packet that A lost, and B
  // fills it, so the walk runs 1,023 positions. A jump on A and B then
  // resyncs the channel, and the resync waits for the channel's own walk, so
  // the confirming packet and every later one of the channel are set aside.
  // A skips one sequence of the later ones and B carries it, so a replayed
  // packet reveals a hole that B fills. Channel 13 does the same, and while
  // its walk runs channel 14 (eight held packets and a fill) accepts a jump
  // of its own, whose resync waits for channel 14's walk, queued behind
  // channel 13's. Channel 14's later packets then stand in the store behind
  // channel 13's blocked head. Each of the three channels must get one open
  // with the ingress time of its first set-aside descriptor and one clear,
  // after the hole event of its skipped sequence on replay, and channel 14's
  // clear must follow the end of channel 13's walk.
  localparam int PR_OWN = 12;
  localparam int PR_LEAD = 13;
  localparam int PR_BEHIND = 14;
  localparam int PR_HELD = 1023;
  localparam int PR_SHORT = 8;
  localparam int PR_AFTER = 200;
  localparam int PR_SKIP = 40;
  localparam int PR_BEHIND_FROM = 9;
  localparam longint unsigned PR_BASE = 64'd20_000;
  localparam longint unsigned PR_JUMP = 64'd3_000_000;
  longint unsigned pr_next[NC];
  longint unsigned pr_lead_walk_end = 0;
  bit pr_lead_walking = 1'b0;
  longint unsigned pr_open_limit_ns = 800;
  packet pr_plan[$];

  function automatic void pr_put(int line, int c, longint unsigned seq, longint unsigned at);
    packet p;
    p = new(line, c, 32'h9a00 + c, seq, at);
    pr_plan.push_back(p);
  endfunction

  // A on every 16th cycle, B 20 cycles after A, so that B's copy of a
  // sequence that A skips comes after A's next packet
  function automatic void pr_run(int c, longint unsigned first, int n, int skip, longint unsigned at);
    longint unsigned s;
    s = first;
    for (int k = 0; k < n; k++) begin
      if (k != skip) pr_put(AW_LINE_A, c, s, at + 16 * k);
      pr_put(AW_LINE_B, c, s, at + 20 + 16 * k);
      s++;
    end
    pr_next[c] = s;
  endfunction

  // start, the lost packet and the held run on A, the fill on B, then the
  // jump on A and B and the run after it
  function automatic void pr_walk(int c, longint unsigned t, output longint unsigned t_fill);
    longint unsigned j;
    pr_put(AW_LINE_A, c, PR_BASE, t);
    for (int k = 0; k < PR_HELD; k++) pr_put(AW_LINE_A, c, PR_BASE + 2 + k, t + 16 * (k + 1));
    t_fill = t + 16 * (PR_HELD + 1) + 4;
    pr_put(AW_LINE_B, c, PR_BASE + 1, t_fill);
    j = PR_BASE + 2 + PR_HELD + PR_JUMP;
    pr_run(c, j, PR_AFTER, PR_SKIP, t_fill + 44);
  endfunction

  task automatic sc_park_records();
    longint unsigned t;
    longint unsigned t_fill;
    longint unsigned e;
    cfg_gap_timer = 32'd400_000;
    pr_plan.delete();
    t = cycle + 10;
    pr_walk(PR_OWN, t, t_fill);

    // the leading walk, and the short one beside it on the free cycles of A
    t = t_fill + 16 * PR_AFTER + 400;
    pr_walk(PR_LEAD, t, t_fill);
    pr_put(AW_LINE_A, PR_BEHIND, PR_BASE, t + 8);
    for (int k = 0; k < PR_SHORT; k++) pr_put(AW_LINE_A, PR_BEHIND, PR_BASE + 2 + k, t + 8 + 16 * (k + 1));
    pr_put(AW_LINE_B, PR_BEHIND, PR_BASE + 1, t_fill + 8);
    e = PR_BASE + 2 + PR_SHORT;
    pr_run(PR_BEHIND, e + PR_JUMP, PR_AFTER - PR_BEHIND_FROM, 20, t_fill + 44 + 8 + 16 * PR_BEHIND_FROM);

    pr_plan.sort(p) with (p.at);
    foreach (pr_plan[i]) sched.add(pr_plan[i]);
  endtask

  // end of the leading channel's first walk
  always @(posedge clk) begin
    if (rst_n && test_name == "park_records") begin
      if (dut.u_arb.u_walk.wk_busy && dut.u_arb.wk_chan == PR_LEAD) pr_lead_walking = 1'b1;
      if (pr_lead_walking && pr_lead_walk_end == 0 &&
          !(dut.u_arb.u_walk.wk_busy && dut.u_arb.wk_chan == PR_LEAD)) begin
        pr_lead_walking  = 1'b0;
        pr_lead_walk_end = cycle;
      end
    end
  end

  function automatic void park_records_check();
    int chans[3] = '{PR_OWN, PR_LEAD, PR_BEHIND};
    foreach (chans[i]) begin
      int c;
      c = chans[i];
      $display("channel %0d: %0d opens, %0d clears, %0d holes revealed while set aside; open at %0d, clear at %0d",
               c, pk_opens[c], pk_clears[c], pk_replay_holes[c], pk_open_at[c], pk_clear_at[c]);
      if (pk_opens[c] != 1 || pk_clears[c] != 1)
        pk_fail($sformatf("channel %0d: expected one open and one clear record", c));
      if (pk_replay_holes[c] == 0)
        pk_fail($sformatf("channel %0d: no hole revealed by a replayed descriptor before the clear", c));
      if (stub.next_apply[c] != pr_next[c])
        pk_fail($sformatf("channel %0d applied up to %0d, sent up to %0d", c, stub.next_apply[c], pr_next[c]));
    end
    $display("channel %0d walk ended at %0d", PR_LEAD, pr_lead_walk_end);
    if (pr_lead_walk_end == 0 || pk_clear_at[PR_BEHIND] <= pr_lead_walk_end ||
        pk_open_at[PR_BEHIND] >= pr_lead_walk_end)
      pk_fail($sformatf("channel %0d was not set aside across the end of channel %0d's walk", PR_BEHIND,
                        PR_LEAD));
    if (pk_open_age_max >= pr_open_limit_ns)
      pk_fail($sformatf("an open record left %0d ns after its ingress time, limit %0d", pk_open_age_max,
                        pr_open_limit_ns));
    if (dut.u_arb.u_park.fill_q != 0) pk_fail("the store did not drain");
  endfunction
