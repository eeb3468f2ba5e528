// directed and random sequences of tb_risk_pipe

function automatic rp_frame with_act(rp_frame f, int rel, int kind, int index, bit [159:0] value,
                                     bit [63:0] value2 = 0);
  rp_action a;
  a = new(rel, kind, index, value, value2);
  f.acts.push_back(a);
  return f;
endfunction

task automatic clear_kills();
  @(negedge clk);
  w.kill_global = 0;
  w.kill_client = 0;
  w.kill_chan   = 0;
  foreach (w.inst_kill[i]) w.inst_kill[i] = 0;
endtask

task automatic test_directed();
  rp_frame f;
  bit [159:0] good;
  bit [159:0] halted;

  // plain accepts of each type
  send(order(1, 1, 1500, 10), R_NONE);
  send(order(3, 2, 1500, 10), R_NONE);
  send(order(2, 3, 0, 0), R_NONE);
  send(order(2, 100, 5, 5), R_NONE);
  drain();

  // malformed fields
  f = order(0, 1, 1500, 10);
  send(f, R_MALFORMED);
  f = order(4, 1, 1500, 10);
  send(f, R_MALFORMED);
  f = order(1, 1, 1500, 10);
  f.bytes[1] = 63;
  send(f, R_MALFORMED);
  f = order(1, 1, 1500, 10);
  f.bytes[2] = 2;
  send(f, R_MALFORMED);
  f = order(1, 1, 1500, 10);
  f.bytes[3] = 1;
  send(f, R_MALFORMED);
  send(order(1, N_INST, 1500, 10), R_MALFORMED);
  send(order(2, 32'hffff_ffff, 1500, 10), R_MALFORMED);
  send(order(1, 1, 0, 10), R_MALFORMED);
  send(order(1, 1, 1500, 0), R_MALFORMED);
  send(order(3, 1, 1500, 0), R_MALFORMED);
  send(order(3, 1, 0, 10), R_MALFORMED);
  drain();

  // framing: short, long, bad keep, at fixed latency
  for (int n = 1; n <= 7; n++) begin
    f = order(1, 1, 1500, 10);
    f.nbeats = n;
    f.gap_before = 4;
    send(f, R_MALFORMED);
    send(order(1, 2, 1500, 10), R_NONE);
  end
  for (int n = 9; n <= 12; n += 3) begin
    f = order(1, 1, 1500, 10);
    f.nbeats = n;
    send(f, R_MALFORMED);
    send(order(1, 2, 1500, 10), R_NONE);
  end
  f = order(1, 1, 1500, 10);
  f.bad_keep_beat = 0;
  send(f, R_MALFORMED);
  f = order(1, 1, 1500, 10);
  f.bad_keep_beat = 7;
  send(f, R_MALFORMED);
  f = order(2, 1, 1500, 10);
  f.bad_keep_beat = 5;
  send(f, R_MALFORMED);
  drain();

  // back-to-back short frames: the parser holds tready after each one, so
  // every one is answered at exactly 16
  for (int n = 0; n < 6; n++) begin
    f = order(1, 1, 1500, 10);
    f.nbeats = 1;
    send(f, R_MALFORMED);
  end
  send(order(1, 2, 1500, 10), R_NONE);
  f = order(1, 1, 1500, 10);
  f.nbeats = 2;
  send(f, R_MALFORMED);
  drain();

  // short and long frames right behind an order or a long frame come too
  // soon, and go out as soon as their output is free
  for (int n = 1; n <= 7; n++) begin
    for (int lead = 0; lead < 3; lead++) begin
      f = order(1, 2, 1500, 10);
      if (lead == 1) f.bytes[3] = 1;
      if (lead == 2) f.nbeats = 10;
      send(f, (lead == 0) ? R_NONE : R_MALFORMED);
      f = order(1, 1, 1500, 10);
      f.nbeats = n;
      send(f, R_MALFORMED);
      f = order(1, 1, 1500, 10);
      f.nbeats = 8 + n;
      send(f, R_MALFORMED);
      send(order(1, 3, 1500, 10), R_NONE);
    end
  end
  drain();

  // session
  send(order(1, 1, 1500, 10, 61), R_SESSION);
  send(order(2, 1, 1500, 10, 63), R_SESSION);
  drain();

  // instrument gate, one reason at a time
  @(negedge clk);
  w.tbl[4]  = make_entry(1, 1, 1, 0, 0, 4, 4, 1000, 2000);
  w.tbl[5]  = make_entry(1, 0, 0, 0, 0, 5, 5, 1000, 2000);
  w.tbl[6]  = make_entry(1, 0, 1, 0, 1, 6, 6, 1000, 2000);
  w.tbl[7]  = make_entry(1, 0, 1, 1, 0, 7, 7, 1000, 2000);
  w.dark[8] = 1;
  send(order(1, 100, 1500, 10), R_UNKNOWN);
  send(order(1, 4, 1500, 10), R_HALTED);
  send(order(1, 5, 1500, 10), R_QUOTE);
  send(order(1, 6, 1500, 10), R_EPOCH);
  send(order(1, 7, 1500, 10), R_EPOCH);
  send(order(1, 8, 1500, 10), R_STALE);
  send(order(2, 4, 1500, 10), R_NONE);
  send(order(2, 100, 1500, 10), R_NONE);
  drain();
  @(negedge clk);
  w.dark[8] = 0;

  // collar and maximum quantity boundaries (class 1: 2000)
  send(order(1, 9, 1000, 10), R_NONE);
  send(order(1, 9, 2000, 10), R_NONE);
  send(order(1, 9, 999, 10), R_COLLAR);
  send(order(1, 9, 2001, 10), R_COLLAR);
  send(order(3, 9, 32'hffff_ffff, 10), R_COLLAR);
  send(order(1, 9, 1500, 2000), R_NONE);
  send(order(1, 9, 1500, 2001), R_MAX_QTY);
  send(order(3, 9, 1500, 2001), R_MAX_QTY);
  drain();

  // gap age against the class threshold (channel and class follow the instrument)
  f = with_act(order(1, 10, 1500, 10), 3, ACT_OPEN, 10, 1, 64'd4000);
  send(f, R_STALE);
  f = with_act(order(1, 10, 1500, 10), 3, ACT_OPEN, 10, 1, 64'd3999);
  send(f, R_NONE);
  f = with_act(order(1, 8, 1500, 10), 3, ACT_OPEN, 8, 1, 64'd1000);
  send(f, R_STALE);
  f = with_act(order(1, 8, 1500, 10), 3, ACT_OPEN, 8, 1, 64'd999);
  send(f, R_NONE);
  f = with_act(order(1, 9, 1500, 10), 3, ACT_OPEN, 9, 1, 64'hffff_ffff_ffff_fff0);
  send(f, R_STALE);
  f = with_act(order(1, 9, 1500, 10), 3, ACT_OPEN, 9, 1, 64'h1_0000_0000);
  send(f, R_STALE);
  f = with_act(order(1, 9, 1500, 10), 3, ACT_OPEN, 9, 0, 64'h1_0000_0000);
  send(f, R_NONE);
  drain();
  @(negedge clk);
  w.thresh[0] = 0;
  f = with_act(order(1, 8, 1500, 10), 3, ACT_OPEN, 8, 1, 64'd1000);
  send(f, R_STALE);
  f = with_act(order(1, 8, 1500, 10), 3, ACT_OPEN, 8, 1, 64'd999);
  send(f, R_NONE);
  drain();
  @(negedge clk);
  w.thresh[0] = 500;
  w.open_gap[8] = 0;
  w.open_gap[9] = 0;
  w.open_gap[10] = 0;

  // priority of combined reasons
  @(negedge clk);
  w.tbl[11]  = make_entry(1, 1, 0, 1, 3, 11, 3, 1000, 2000);
  w.dark[11] = 1;
  send(order(1, 11, 5, 99999), R_HALTED);
  send(order(1, 100, 5, 99999, 62), R_SESSION);
  f = order(1, 11, 5, 99999, 62);
  f.bytes[3] = 9;
  send(f, R_MALFORMED);
  @(negedge clk);
  w.tbl[12]  = make_entry(1, 0, 0, 1, 0, 12, 4, 1000, 2000);
  w.tbl[13]  = make_entry(1, 0, 1, 1, 0, 13, 5, 1000, 2000);
  w.tbl[14]  = make_entry(1, 0, 1, 0, 0, 14, 6, 1000, 2000);
  w.dark[13] = 1;
  w.dark[14] = 1;
  send(order(1, 12, 5, 99999), R_QUOTE);
  send(order(1, 13, 5, 99999), R_EPOCH);
  send(order(1, 14, 5, 99999), R_STALE);
  send(order(1, 15, 5, 99999), R_COLLAR);
  drain();
  @(negedge clk);
  w.dark[11] = 0;
  w.dark[13] = 0;
  w.dark[14] = 0;

  // kill scopes, one at a time
  @(negedge clk);
  latch_kill(SC_CLIENT, 16'(2 ^ 5), CAUSE_APB, edge_n + 1);
  send(order(1, 1, 1500, 10, 2), R_KILLED);
  send(order(2, 1, 1500, 10, 2), R_KILLED);
  send(order(1, 1, 1500, 10, 3), R_NONE);
  send(order(1, 100, 1500, 10, 2), R_KILLED);
  send(order(1, 1, 1500, 10, 61), R_SESSION);
  drain();
  clear_kills();
  latch_kill(SC_CHAN, 16'd16, CAUSE_APB, edge_n + 1);
  send(order(1, 16, 1500, 10), R_KILLED);
  send(order(2, 16, 1500, 10), R_KILLED);
  send(order(1, 17, 1500, 10), R_NONE);
  drain();
  clear_kills();
  latch_kill(SC_CHAN, 16'd0, CAUSE_APB, edge_n + 1);
  send(order(2, 100, 1500, 10), R_NONE);
  send(order(1, 100, 1500, 10), R_UNKNOWN);
  send(order(2, 0, 1500, 10), R_KILLED);
  drain();
  clear_kills();
  latch_kill(SC_INST, 16'd18, CAUSE_APB, edge_n + 1);
  send(order(1, 18, 1500, 10), R_KILLED);
  send(order(2, 18, 1500, 10), R_KILLED);
  send(order(1, 19, 1500, 10), R_NONE);
  drain();
  clear_kills();
  latch_kill(SC_GLOBAL, 16'd0, CAUSE_APB, edge_n + 1);
  send(order(1, 1, 1500, 10), R_KILLED);
  send(order(2, 100, 1500, 10), R_KILLED);
  f = order(1, 1, 1500, 10);
  f.nbeats = 3;
  send(f, R_MALFORMED);
  drain();
  clear_kills();

  // a kill landing just before, at and after the decision edge
  send(with_act(order(1, 1, 1500, 10), 11, ACT_KILL, 0, SC_GLOBAL, 0), R_KILLED);
  drain();
  clear_kills();
  send(with_act(order(1, 1, 1500, 10), 12, ACT_KILL, 0, SC_GLOBAL, 0), R_NONE);
  drain();
  clear_kills();
  send(with_act(order(1, 1, 1500, 10), 13, ACT_KILL, 0, SC_GLOBAL, 0), R_NONE);
  drain();
  clear_kills();
  for (int rel = 11; rel <= 13; rel++) begin
    send(with_act(order(1, 1, 1500, 10, 7), rel, ACT_KILL, 0, SC_CLIENT, 7 ^ 5),
         (rel == 11) ? R_KILLED : R_NONE);
    drain();
    clear_kills();
    send(with_act(order(2, 20, 1500, 10), rel, ACT_KILL, 0, SC_CHAN, 20),
         (rel == 11) ? R_KILLED : R_NONE);
    drain();
    clear_kills();
  end
  for (int rel = 10; rel <= 12; rel++) begin
    send(with_act(order(1, 21, 1500, 10), rel, ACT_MAP, 21, 1), (rel <= 11) ? R_KILLED : R_NONE);
    drain();
    clear_kills();
  end

  // the entry, epoch and watchdog changing around the read edge
  good   = make_entry(1, 0, 1, 0, 0, 22, 6, 1000, 2000);
  halted = make_entry(1, 1, 1, 0, 0, 22, 6, 1000, 2000);
  for (int rel = 3; rel <= 5; rel++) begin
    send(with_act(order(1, 22, 1500, 10), rel, ACT_TBL, 22, halted),
         (rel <= 4) ? R_HALTED : R_NONE);
    drain();
    @(negedge clk);
    w.tbl[22] = good;
    send(with_act(order(1, 23, 1500, 10), rel, ACT_EPOCH, 23, 2), (rel <= 3) ? R_EPOCH : R_NONE);
    drain();
    @(negedge clk);
    w.epoch[23] = 0;
    send(with_act(order(1, 24, 1500, 10), rel, ACT_DARK, 24, 1), (rel <= 3) ? R_STALE : R_NONE);
    drain();
    @(negedge clk);
    w.dark[24] = 0;
  end
  @(negedge clk);
  w.tbl[22] = halted;
  for (int rel = 3; rel <= 5; rel++) begin
    send(with_act(order(1, 22, 1500, 10), rel, ACT_TBL, 22, good), (rel <= 4) ? R_NONE : R_HALTED);
    drain();
    @(negedge clk);
    w.tbl[22] = halted;
  end

  // a mass-cancel requested around an accepted order, with the next order 8 to 15
  // cycles behind: the next order still leaves at exactly 16
  need16 = 1;
  for (int rel = 10; rel <= 14; rel++) begin
    for (int gap = 0; gap <= 7; gap++) begin
      send(with_act(order(1, 1, 1500, 10), rel, ACT_KILL, 0, SC_CLIENT, 50), R_NONE);
      f = order(1, 2, 1500, 10);
      f.gap_before = gap;
      send(f, R_NONE);
      drain();
      clear_kills();
    end
  end
  need16 = 0;

  // mass-cancels with orders in flight on both outputs
  for (int n = 0; n < 40; n++) begin
    f = order(
        ($urandom_range(
            2
        ) == 0) ? 2 : 1,
        $urandom_range(
            31
        ),
        1500,
        10,
        $urandom_range(
            3) == 0 ? 61 : 1
    );
    if (n % 10 == 3) f = with_act(f, 5, ACT_KILL, 0, SC_CLIENT, 40 + n);
    send(f);
  end
  drain();
  clear_kills();
  test_starve();
endtask

// orders back to back while m_me is not ready for LOW cycles in every PERIOD,
// with mass-cancels requested at random points: each is taken within MC_BOUND
// cycles of reaching the head of the request queue
localparam int MC_BOUND = 96;

task automatic test_starve();
  rp_frame f;
  mc_bound = MC_BOUND;
  strict   = 0;
  for (int period = 2; period <= 12; period++) begin
    for (int low = 1; low <= period - 1; low++) begin
      me_period = period;
      me_low = low;
      for (int n = 0; n < 24; n++) begin
        f = order(1, 15 + $urandom_range(6), 1500, 10, $urandom_range(59));
        if (n % 8 == 3) f = with_act(f, $urandom_range(15), ACT_KILL, 0, SC_CLIENT, 56 + n / 8);
        send(f, R_NONE);
        while (drv_q.size() > 16) @(negedge clk);
      end
      drain();
      clear_kills();
    end
  end
  me_period = 0;
  mc_bound = 0;
  strict = 1;
endtask

// random traffic, world changes, backpressure and resets
// execution reports in the background while report_noise is set
bit report_noise = 0;

task automatic report_stream();
  while (report_noise) begin
    if ((exe_q.size() < 8) && !draining) begin
      exe_send(6'($urandom_range(15)), 64'($urandom_range(40000)), ($urandom_range(5
               ) == 0) ? $urandom_range(EXE_KINDS - 1, 1) : EXE_GOOD, $urandom_range(12));
    end
    @(negedge clk);
  end
endtask

task automatic test_random();
  rp_frame f;
  int typ;
  int inst;
  int kind;
  strict = 0;
  world_noise = 20;
  for (int c = 0; c < 8; c++) w.limit[c] = 64'($urandom_range(300000));
  for (int c = 8; c < 16; c++) set_rate(c, $urandom_range(6), $urandom_range(300));
  report_noise = 1;
  fork
    report_stream();
  join_none
  for (int phase = 0; phase < 6; phase++) begin
    case (phase)
      0: begin
        me_ready_pct  = 100;
        ses_ready_pct = 100;
      end
      1: begin
        me_ready_pct  = 70;
        ses_ready_pct = 40;
      end
      2: begin
        me_ready_pct  = 20;
        ses_ready_pct = 90;
      end
      3: begin
        me_ready_pct  = 50;
        ses_ready_pct = 50;
      end
      4: begin
        me_ready_pct  = 5;
        ses_ready_pct = 5;
      end
      default: begin
        me_ready_pct  = 100;
        ses_ready_pct = 100;
      end
    endcase
    if (phase == 5) drain();
    strict = (phase == 0) || (phase == 5);
    for (int n = 0; n < ((phase == 4) ? 60 : 500); n++) begin
      typ = $urandom_range(99);
      typ = (typ < 50) ? 1 : (typ < 75) ? 3 : (typ < 97) ? 2 : $urandom_range(255);
      inst = ($urandom_range(19) == 0) ? $urandom_range(N_INST + 3) : $urandom_range(33);
      f = order(typ, inst, 990 + $urandom_range(1020), $urandom_range(9000), $urandom_range(63));
      kind = $urandom_range(99);
      if (kind < 4) f.nbeats = $urandom_range(7, 1);
      else if (kind < 6) f.nbeats = $urandom_range(12, 9);
      else if (kind < 8) f.bad_keep_beat = $urandom_range(7);
      else if (kind < 10) f.bytes[$urandom_range(3)] = 8'($urandom);
      else if (kind < 12) f.bytes[24+$urandom_range(7)] = 0;
      f.gap_before = ($urandom_range(3) == 0) ? $urandom_range(12) : 0;
      f.stall_pct  = ($urandom_range(4) == 0) ? 20 : 0;
      if ($urandom_range(49) == 0) begin
        f = with_act(f, $urandom_range(14), ACT_KILL, 0, 2'($urandom_range(3)),
                     16'($urandom_range(63)));
      end
      if ($urandom_range(29) == 0) begin
        f = with_act(
            f,
            $urandom_range(
                2, 6
            ),
            ACT_TBL,
            inst % N_INST,
            make_entry(
                $urandom_range(
                    3
                ) != 0,
                $urandom_range(
                    3
                ) == 0,
                1,
                0,
                0,
                5'(inst),
                3'(inst),
                1000,
                2000)
        );
      end
      send(f);
      if (phase == 3 && n == 250) begin
        while (drv_q.size() >= 3) @(negedge clk);
        reset_now(2 + $urandom_range(5));
      end
      while (drv_q.size() > 40) @(negedge clk);
    end
    if (phase == 2) begin
      while (drv_q.size() >= 20) @(negedge clk);
      repeat ($urandom_range(20)) @(negedge clk);
      reset_now(3);
    end
    world_noise = (phase == 4) ? 0 : 20;
  end
  world_noise = 0;
  strict = 0;
  me_ready_pct = 100;
  ses_ready_pct = 100;
  report_noise = 0;
  drain();
  clear_kills();
  check_exposure_all();
endtask

// one order per 8 cycles, every one accepted, with mass-cancels under load
task automatic test_load();
  rp_frame f;
  int typ;
  need16 = 1;
  for (int n = 0; n < 10000; n++) begin
    typ = $urandom_range(2) + 1;
    f = order(
        typ,
        $urandom_range(
            31
        ),
        1000 + $urandom_range(
            1000
        ),
        1 + $urandom_range(
            999
        ),
        $urandom_range(
            59)
    );
    if (n % 250 == 100) begin
      f = with_act(f, $urandom_range(15), ACT_KILL, 0, SC_CLIENT, 63 ^ 5);
    end
    if (n % 250 == 200) begin
      f = with_act(f, $urandom_range(15), ACT_MAP, 1000, 1);
      f = with_act(f, $urandom_range(15), ACT_KILL, 0, SC_INST, 1001);
    end
    if (n % 250 == 150) begin
      f = with_act(f, 0, ACT_MAP, 1001, 0);
    end
    send(f, R_NONE);
    while (drv_q.size() > 64) @(negedge clk);
    if (n % 250 == 120) begin
      @(negedge clk);
      w.kill_client[63^5] = 0;
    end
  end
  drain();
endtask

// sessions map to client session ^ 5
function automatic int sess_of(int client);
  return client ^ 5;
endfunction

task automatic set_rate(int client, int size, int tokens);
  @(negedge clk);
  w.rate[client]   = {16'(size), 16'(tokens)};
  fill_req[client] = 1'b1;
  repeat (3) @(negedge clk);
endtask

// jump the time of day to the start of a tick of 1,024 ns
task automatic set_tick(longint unsigned tick);
  @(negedge clk);
  w.ptp = tick << 10;
endtask

// a release and a reservation of one client around the decision edge, at the
// exposure limit, then a release larger than the open exposure
task automatic credit_exposure();
  rp_frame f;
  int client;
  client = 12;
  @(negedge clk);
  w.limit[client] = 10000;
  for (int shift = -2; shift <= 3; shift++) begin
    send(order(1, 1, 1500, 4, sess_of(client)), R_NONE);
    drain();
    // the report's last beat lands at edge 6 + shift, so the release applies
    // at the order's decision edge plus shift
    f = with_act(order(3, 2, 1500, 4, sess_of(client)), 2 + shift, ACT_EXE, client, 2000, EXE_GOOD);
    send(f, (shift <= 0) ? R_NONE : R_EXPOSURE);
    drain();
    if (w.expo[client] != ((shift <= 0) ? 10000 : 4000)) begin
      fail($sformatf("shift %0d: model exposure %0d", shift, w.expo[client]));
    end
    check_exposure_all();
    // release everything but one, then one more than is left
    exe_send(6'(client), w.expo[client] - 1, EXE_GOOD);
    exe_send(6'(client), 2, EXE_GOOD, 2);
    exe_send(6'(client), 1, EXE_GOOD, 3);
    drain();
    if (w.expo[client] != 0) fail("exposure not back to zero");
  end

  // the limit itself, one above it, and a cancel that reserves nothing
  send(order(1, 3, 2000, 5, sess_of(client)), R_NONE);
  send(order(2, 3, 2000, 5, sess_of(client)), R_NONE);
  send(order(1, 3, 1000, 1, sess_of(client)), R_EXPOSURE);
  send(order(3, 3, 1000, 1, sess_of(client)), R_EXPOSURE);
  drain();
  exe_send(6'(client), 10000, EXE_GOOD);
  drain();

  // a notional above the limit with nothing open, and the largest limit
  send(order(1, 4, 32'hffff_ffff, 32'hffff_fff0, sess_of(client)), R_COLLAR);
  drain();
  @(negedge clk);
  w.tbl[4] = make_entry(1, 0, 1, 0, 0, 4, 4, 1, 32'hffff_ffff);
  w.max_qty[4] = 32'hffff_ffff;
  send(order(1, 4, 32'hffff_ffff, 32'hffff_ffff, sess_of(client)), R_EXPOSURE);
  drain();
  @(negedge clk);
  w.limit[client] = '1;
  send(order(1, 4, 32'hffff_ffff, 32'hffff_ffff, sess_of(client)), R_NONE);
  send(order(1, 4, 32'hffff_ffff, 32'hffff_ffff, sess_of(client)), R_EXPOSURE);
  drain();
  exe_send(6'(client), w.expo[client] + 1, EXE_GOOD);
  exe_send(6'(client), w.expo[client], EXE_GOOD, 1);
  drain();
  @(negedge clk);
  w.tbl[4] = make_entry(1, 0, 1, 0, 0, 4, 4, 1000, 2000);
  w.max_qty[4] = 5000;
  w.limit[client] = 10000;

  // malformed reports release nothing
  send(order(1, 5, 1000, 5, sess_of(client)), R_NONE);
  drain();
  for (int kind = 1; kind < EXE_KINDS; kind++) exe_send(6'(client), 5000, kind, kind % 3);
  drain();
  if (w.expo[client] != 5000) fail("a malformed report released exposure");
  exe_send(6'(client), 5000, EXE_GOOD);
  drain();
  @(negedge clk);
  w.limit[client] = '1;
  check_exposure_all();
endtask

// the token bucket at its burst edge, across a refill, at the span cap and
// with the time going back
task automatic credit_rate();
  int client;
  longint unsigned k0;
  client = 20;
  ptp_step_max = 1;
  k0 = 64'h1234_5678;
  set_rate(client, 2, 85);
  set_tick(k0);
  send(order(1, 1, 1500, 1, sess_of(client)), R_NONE);
  send(order(1, 1, 1500, 1, sess_of(client)), R_NONE);
  send(order(1, 1, 1500, 1, sess_of(client)), R_RATE);
  send(order(2, 1, 1500, 1, sess_of(client)), R_NONE);
  drain();
  set_tick(k0 + 3);
  send(order(1, 1, 1500, 1, sess_of(client)), R_RATE);
  drain();
  set_tick(k0 + 4);
  send(order(3, 1, 1500, 1, sess_of(client)), R_NONE);
  send(order(1, 1, 1500, 1, sess_of(client)), R_RATE);
  drain();
  set_tick(k0 + 4 + 65535 + 9);
  send(order(1, 1, 1500, 1, sess_of(client)), R_NONE);
  send(order(1, 1, 1500, 1, sess_of(client)), R_NONE);
  send(order(1, 1, 1500, 1, sess_of(client)), R_RATE);
  drain();
  set_tick(k0 + 10);
  send(order(1, 1, 1500, 1, sess_of(client)), R_RATE);
  drain();
  set_tick(k0 + 13);
  send(order(1, 1, 1500, 1, sess_of(client)), R_RATE);
  drain();
  set_tick(k0 + 14);
  send(order(1, 1, 1500, 1, sess_of(client)), R_NONE);
  drain();

  // an exposure reject takes no token, and RATE comes before EXPOSURE
  exe_send(6'(client), w.expo[client], EXE_GOOD);
  drain();
  @(negedge clk);
  w.limit[client] = 1000;
  set_rate(client, 1, 1);
  send(order(1, 1, 1500, 1, sess_of(client)), R_EXPOSURE);
  send(order(1, 1, 1000, 1, sess_of(client)), R_NONE);
  send(order(1, 1, 1000, 1, sess_of(client)), R_RATE);
  drain();
  exe_send(6'(client), 1000, EXE_GOOD);
  drain();

  // a size of zero rejects every order, and a zero RATE turns the check off
  set_rate(client, 0, 100);
  send(order(1, 1, 1000, 1, sess_of(client)), R_RATE);
  drain();
  set_rate(client, 0, 0);
  send(order(1, 1, 1000, 1, sess_of(client)), R_NONE);
  drain();
  exe_send(6'(client), 1000, EXE_GOOD);
  drain();
  @(negedge clk);
  w.limit[client] = '1;
  ptp_step_max = 3;
endtask

// Three releases queue behind one order, so the last of them reaches the
// engine while the next order, nine cycles later, reads the exposure of the
// same client. The sweep moves the reports across that point, where the
// release is forwarded into the order's read.
task automatic credit_forward();
  rp_frame first;
  rp_frame second;
  int client;
  int other;
  client = 40;
  other  = 41;
  @(negedge clk);
  w.limit[client] = 1000000;
  w.limit[other]  = 1000000;
  for (int shift = 0; shift <= 12; shift++) begin
    send(order(1, 1, 1000, 30, sess_of(client)), R_NONE);
    send(order(1, 1, 1000, 30, sess_of(other)), R_NONE);
    drain();
    first = order(1, 1, 1000, 2, sess_of(other));
    first = with_act(first, shift, ACT_EXE, other, 500, EXE_GOOD);
    first = with_act(first, shift + 4, ACT_EXE, other, 600, EXE_GOOD);
    first = with_act(first, shift + 8, ACT_EXE, client, 700, EXE_GOOD);
    second = order(1, 1, 1000, 3, sess_of(client));
    second.gap_before = 1;
    send(first, R_NONE);
    send(second, R_NONE);
    drain();
    check_exposure_all();
    exe_send(6'(client), w.expo[client], EXE_GOOD);
    exe_send(6'(other), w.expo[other], EXE_GOOD);
    drain();
  end
  @(negedge clk);
  w.limit[client] = '1;
  w.limit[other]  = '1;
endtask

task automatic test_credit();
  credit_exposure();
  credit_rate();
  credit_forward();
  check_exposure_all();
endtask

// orders back to back under a stream of execution reports, with limits and
// token buckets on some clients: every order leaves at exactly 16
task automatic test_reports();
  rp_frame f;
  int typ;
  int client;
  need16 = 1;
  for (int c = 0; c < 16; c++) w.limit[c] = 64'($urandom_range(200000));
  for (int c = 16; c < 32; c++) begin
    set_rate(c, $urandom_range(8), $urandom_range(400));
  end
  fork
    begin
      for (int n = 0; n < 3000; n++) begin
        typ = ($urandom_range(9) < 2) ? 2 : ($urandom_range(1) ? 1 : 3);
        client = $urandom_range(31);
        if ($urandom_range(9) == 0) client = $urandom_range(59) ^ 5;
        f = order(
            typ,
            $urandom_range(
                31
            ),
            1000 + $urandom_range(
                1000
            ),
            1 + $urandom_range(
                60
            ),
            sess_of(
                client)
        );
        send(f);
        while (drv_q.size() > 64) @(negedge clk);
        if (n % 400 == 399) begin
          @(negedge clk);
          w.ptp += 64'($urandom_range(40000));
        end
      end
    end
    begin
      for (int n = 0; n < 2500; n++) begin
        client = $urandom_range(31);
        if ($urandom_range(4) == 0) begin
          exe_send(6'(client), 64'($urandom_range(70000)), $urandom_range(EXE_KINDS - 1, 1),
                   $urandom_range(3));
        end else begin
          exe_send(6'(client), 64'($urandom_range(30000)), EXE_GOOD, $urandom_range(6));
        end
        while (exe_q.size() > 32) @(negedge clk);
      end
    end
  join
  drain();
  need16 = 0;
  check_exposure_all();
endtask
