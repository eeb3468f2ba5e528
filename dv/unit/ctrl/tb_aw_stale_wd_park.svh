  // set-aside records. The gap state at index n is compared with the outputs
  // three edges later, so a clear presented in the cycle ending at edge R,
  // which the watchdog loads at edge R + 259, shows from index R + 257. An
  // open at edge R voids a clear of edge R + 258 or later, whose index may
  // already have passed, so the model keeps the time of the last clear.
  localparam logic [2:0] HEV_PARK_OPEN = 3'd6;
  localparam logic [2:0] HEV_PARK_CLEAR = 3'd7;
  localparam int PARK_CLEAR_INDEX = 257;

  bit park_set[N_CHAN];
  longint unsigned park_time[N_CHAN];
  longint unsigned park_clear_at[N_CHAN];
  longint unsigned park_cleared_at[N_CHAN];
  int unsigned park_voided = 0;

  function automatic void park_reset();
    for (int chan = 0; chan < N_CHAN; chan++) begin
      park_set[chan] = 0;
      park_clear_at[chan] = 0;
      park_cleared_at[chan] = 0;
    end
  endfunction

  function automatic void park_record(logic [2:0] code, int chan, longint unsigned stamp);
    if (code == HEV_PARK_OPEN) begin
      if (park_set[chan]) begin
        if (park_clear_at[chan] != 0) park_voided++;
      end else if (park_cleared_at[chan] != 0 && park_cleared_at[chan] + 1 == edge_count) begin
        park_set[chan] = 1;
        park_voided++;
      end else begin
        park_set[chan]  = 1;
        park_time[chan] = stamp;
      end
      park_clear_at[chan] = 0;
    end else begin
      if (!park_set[chan] || park_clear_at[chan] != 0) begin
        errors++;
        $error("tb_aw_stale_wd: edge %0d: clear record for channel %0d without its open", edge_count,
               chan);
      end
      park_clear_at[chan] = edge_count + PARK_CLEAR_INDEX;
    end
  endfunction

  function automatic void park_tick();
    for (int chan = 0; chan < N_CHAN; chan++) begin
      if (park_clear_at[chan] != 0 && park_clear_at[chan] == edge_count) begin
        park_set[chan] = 0;
        park_clear_at[chan] = 0;
        park_cleared_at[chan] = edge_count;
      end
    end
  endfunction

  function automatic void park_fold(int chan, inout bit open, inout longint unsigned since);
    if (!park_set[chan]) return;
    if (!open || park_time[chan] < since) since = park_time[chan];
    open = 1;
  endfunction

  // one record driven in the cycle ending at the next edge
  task automatic park_drive(logic [2:0] code, int chan, longint unsigned stamp);
    seq_hole_valid <= 1'b1;
    seq_hole_code <= code;
    seq_hole_chan <= 5'(chan);
    seq_hole_lo <= '0;
    seq_hole_hi <= '0;
    seq_hole_time <= stamp;
    seq_hole_high <= '0;
    @(negedge clk);
    seq_hole_valid <= 1'b0;
  endtask

  // clear, then an open k cycles after the clear's cycle, stamped lead ns
  // after ptp_time there
  task automatic park_clear_open(int chan, int k, longint unsigned lead);
    @(negedge clk);
    park_drive(HEV_PARK_CLEAR, chan, 0);
    phase(k - 1);
    park_drive(HEV_PARK_OPEN, chan, now_time() + lead);
  endtask

  task automatic run_park(longint unsigned base);
    longint unsigned t_first;
    int unsigned voided_before;
    voided_before = park_voided;

    // alone
    hole(HEV_PARK_OPEN, 3, 0, 0, now_time(), 0);
    settle();
    hole(HEV_PARK_CLEAR, 3, 0, 0, 0, 0);
    phase(300);

    // behind an older hole, which then closes
    hole(HEV_OPEN, 4, base, base + 4, now_time(), 0);
    phase(20);
    hole(HEV_PARK_OPEN, 4, 0, 0, now_time(), 0);
    settle();
    for (longint unsigned seq = base; seq <= base + 4; seq++) begin
      hole(HEV_FILL, 4, seq, 0, 0, base + 8);
      phase(3);
    end
    settle();
    drain(4, base - 1, base + 8, 1);
    settle();
    hole(HEV_PARK_CLEAR, 4, 0, 0, 0, 0);
    phase(300);

    // ahead of a younger hole, which shows once the clear takes effect
    hole(HEV_PARK_OPEN, 5, 0, 0, now_time(), 0);
    phase(20);
    hole(HEV_OPEN, 5, base, base, now_time(), 0);
    settle();
    hole(HEV_PARK_CLEAR, 5, 0, 0, 0, 0);
    phase(300);
    hole(HEV_FILL, 5, base, 0, 0, base + 1);
    settle();
    drain(5, base - 1, base + 1, 1);
    settle();

    // an open while the clear holds keeps the first time, one after it
    // takes its own
    t_first = now_time();
    hole(HEV_PARK_OPEN, 6, 0, 0, t_first, 0);
    hole(HEV_PARK_OPEN, 7, 0, 0, t_first, 0);
    settle();
    park_clear_open(6, 100, 0);
    park_clear_open(7, 280, 0);
    phase(300);
    if (!wd_open[6] || wd_since[6*64+:64] != t_first || !wd_open[7] || wd_since[7*64+:64] == t_first)
    begin
      errors++;
      $error("tb_aw_stale_wd: channel 6 open %b since %0d, channel 7 open %b since %0d, first %0d",
             wd_open[6], wd_since[6*64+:64], wd_open[7], wd_since[7*64+:64], t_first);
    end
    hole(HEV_PARK_CLEAR, 6, 0, 0, 0, 0);
    hole(HEV_PARK_CLEAR, 7, 0, 0, 0, 0);
    phase(300);

    // the last cycle that voids a clear and the first that does not
    hole(HEV_PARK_OPEN, 8, 0, 0, now_time(), 0);
    hole(HEV_PARK_OPEN, 9, 0, 0, now_time(), 0);
    settle();
    park_clear_open(8, 258, 1000);
    park_clear_open(9, 259, 1000);
    phase(300);
    hole(HEV_PARK_CLEAR, 8, 0, 0, 0, 0);
    hole(HEV_PARK_CLEAR, 9, 0, 0, 0, 0);
    phase(300);

    // with a claim: the older of the two counts
    hole(HEV_CLAIM_OPEN, 10, 0, 0, now_time(), 0);
    phase(20);
    hole(HEV_PARK_OPEN, 10, 0, 0, now_time(), 0);
    settle();
    hole(HEV_CLAIM_CLEAR, 10, 0, 0, 0, 0);
    settle();
    hole(HEV_PARK_CLEAR, 10, 0, 0, 0, 0);
    phase(300);

    // records among a run of hole events that fills the queue and merges
    loose[11] = 1'b1;
    hole(HEV_PARK_OPEN, 11, 0, 0, now_time(), 0);
    for (int index = 0; index < 40; index++) begin
      @(negedge clk);
      seq_hole_valid <= 1'b1;
      seq_hole_code <= (index == 20) ? HEV_PARK_CLEAR : HEV_OPEN;
      seq_hole_chan <= 5'd11;
      seq_hole_lo <= base + 2 * index;
      seq_hole_hi <= base + 2 * index;
      seq_hole_time <= now_time();
      seq_hole_high <= base + 2 * index + 1;
    end
    @(negedge clk);
    seq_hole_valid <= 1'b0;
    phase(300);
    for (int index = 0; index < 40; index++) begin
      if (index != 20) hole(HEV_FILL, 11, base + 2 * index, 0, 0, base + 80);
    end
    settle();
    drain(11, base - 1, base + 80, 1);
    settle();
    loose[11] = 1'b0;
    settle();

    if (park_voided - voided_before != 2) begin
      errors++;
      $error("tb_aw_stale_wd: %0d clears voided, expected 2", park_voided - voided_before);
    end
    for (int chan = 3; chan <= 11; chan++) begin
      if (wd_open[chan]) begin
        errors++;
        $error("tb_aw_stale_wd: channel %0d still open after the set-aside cases", chan);
      end
    end
  endtask
