// watchdog holes, close sequences, the record limit and dark channels, with orders reading them throughout
class aw_test_stale extends aw_test_credit_base;
  bit [255:0] none[$];

  function new(aw_env env);
    super.new(env);
  endfunction

  // feed B loses 1 and 3 and delivers 2 and 4; feed A delivers 1 and 3 late
  task close_sequence(int ch);
    bit [63:0] s = env.src.seq[ch];
    int inst[$] = '{ch, ch + 32, ch + 64};
    fork
      order_train(inst, 160);
      begin
        env.src.seq[ch] = s + 1;
        void'(env.src.send(ch, none, 0, 1));
        cycles(40);
        env.src.seq[ch] = s + 3;
        void'(env.src.send(ch, none, 0, 1));
        cycles(500);
        env.src.resend(ch, s, none, 1, 0);
        cycles(300);
        env.src.resend(ch, s + 2, none, 1, 0);
        env.src.resend(ch, s + 1, none, 1, 0);
        env.src.resend(ch, s + 3, none, 1, 0);
        env.src.seq[ch] = s + 4;
      end
    join
    wait_idle();
  endtask

  // 'holes' holes on feed A, feed B delivering the missing sequences after 'late' cycles
  task holes_on(int ch, int holes, int late);
    bit [63:0] s = env.src.seq[ch];
    int inst[$] = '{ch, ch + 96};
    fork
      order_train(inst, (holes * 16 + late) / 8 + 60);
      begin
        for (int k = 0; k <= holes; k++) begin
          env.src.seq[ch] = s + 2 * k;
          void'(env.src.send(ch, none, 1, 0));
        end
        cycles(late);
        for (int k = 0; k < holes; k++) env.src.resend(ch, s + 2 * k + 1, none, 0, 1);
        for (int k = 0; k <= holes; k++) env.src.resend(ch, s + 2 * k, none, 0, 1);
      end
    join
    wait_idle();
  endtask

  virtual task body();
    int inst[$];
    bring_up();
    quote_all();
    for (int k = 0; k < 8; k++) env.apb.write(16'h0408 + 16 * k, 1200 + 300 * k);
    cycles(100);

    // SR-5: the first hole closes at the commit of 2, the sequence before the next open hole
    for (int rep = 0; rep < 3; rep++) close_sequence(26);

    // DR-13: 32 holes open on one channel, filled by the other line inside the gap timer
    holes_on(24, 32, 2500);
    cycles(500);
    holes_on(24, 8, 1200);
    cycles(500);
    aw_report::measure("watchdog_overflow_expected", env.tbl.watch.overflows);

    // a dark channel comes back
    env.apb.write(16'h0020, 20000);
    fed_chans = 20;
    inst = '{25, 57};
    cycles(9000);
    order_train(inst, 10);
    void'(env.src.send(25, none));
    cycles(1200);
    order_train(inst, 10);
    quote(25, price_of(25), price_of(25) + 10);
    cycles(1200);
    order_train(inst, 10);
    env.apb.write(16'h0020, 1000000);
    wait_idle();
    line_timeout_cases(0, 10000);
    aw_report::measure("stale_rejects", env.model.reason_count[8]);

    // a 33rd hole resyncs the channel from the revealing packet; no orders while its epoch moves
    begin
      bit [63:0] s = env.src.seq[23];
      for (int k = 0; k <= 33; k++) begin
        env.src.seq[23] = s + 2 * k;
        void'(env.src.send(23, none, 1, 0));
      end
      cycles(1500);
      for (int k = 0; k < 33; k++) env.src.resend(23, s + 2 * k + 1, none, 0, 1);
      cycles(1500);
      quote(23, price_of(23), price_of(23) + 10);
      cycles(600);
      inst = '{23};
      order_train(inst, 10);
      wait_idle();
    end
    aw_report::measure("hole_record_resyncs", env.tbl.watch.resyncs);
  endtask
endclass

// gaps declared, requested and filled from the recovery line, with orders reading the channels throughout
class aw_test_recovery extends aw_test_events;
  int rtt = 2000;
  bit [255:0] none[$];
  longint unsigned reveal_ns[32];
  int declare_checks;
  bit a_only;
  bit ignore[32];

  function new(aw_env env);
    super.new(env);
    expect_no_rtx = 0;
  endfunction

  // answers every request on the recovery line one round trip after it
  task responder();
    forever begin
      aw_rtx_req r;
      if (env.rtx_reqs.size() == 0) begin
        @(posedge ctl.clk);
        continue;
      end
      r = env.rtx_reqs.pop_front();
      if (ignore[r.chan]) continue;
      while (env.now < r.e + rtt) @(posedge ctl.clk);
      for (int k = 0; k < r.count; k++) begin
        bit [255:0] msgs[$];
        bit [63:0] s = r.first + k;
        int n = 0;
        bit [255:0] m;
        while (env.store.get(
            5'(r.chan), s, n, m
        )) begin
          msgs.push_back(m);
          n++;
        end
        env.line_r.push(env.src.build(2, r.chan, r.sess, s, msgs));
      end
    end
  endtask

  // the request for channel ch went out within the declaration window after the reveal
  function void check_declare(int ch, longint unsigned from_ns, longint unsigned to_ns);
    if (reveal_ns[ch] == 0) aw_report::fail("tb", $sformatf("channel %0d: no hole recorded for the lost packet", ch));
    foreach (env.rtx_log[i]) begin
      longint unsigned d;
      if (env.rtx_log[i].chan != ch) continue;
      d = aw_time::ptp(env.rtx_log[i].e) - reveal_ns[ch];
      declare_checks++;
      aw_report::measure($sformatf("request_after_reveal_chan%0d_ns", ch), d);
      if (d < from_ns || d > to_ns)
        aw_report::fail("rtx", $sformatf(
                        "channel %0d: request %0d ns after the reveal, expected %0d to %0d", ch, d, from_ns, to_ns));
      return;
    end
    aw_report::fail("rtx", $sformatf("channel %0d: no request", ch));
  endfunction

  // a lost packet on both lines: stored for the recovery line, sent on neither
  function bit [63:0] lose(int ch);
    return env.src.send(ch, none, 0, 0);
  endfunction

  virtual task body();
    int inst[$];
    bit [63:0] x;
    bit [31:0] v;
    bring_up();
    env.apb.write(16'h0900, 32'h0203_0405);
    env.apb.write(16'h0904, 32'h0001);
    env.apb.write(16'h0908, 32'h0A0B_0C0D);
    env.apb.write(16'h090C, 32'h0E0F);
    env.apb.write(16'h0910, 32'h0A00_0001);
    env.apb.write(16'h0914, 32'h0A00_0002);
    env.apb.write(16'h0918, {16'd40001, 16'd40002});
    quote_all();
    for (int k = 0; k < 8; k++) env.apb.write(16'h0408 + 16 * k, 3000 + 500 * k);
    cycles(100);
    drain_ring();
    fork
      responder();
    join_none

    // SR-4: feed B silent but up, feed A loses a packet; the gap is declared by time alone
    keepalive_on = 0;
    a_only = 1;
    fork
      while (a_only) begin
        void'(env.src.send(31, none, 1, 0));
        cycles(600);
      end
    join_none
    void'(env.src.send(20, none, 1, 0));
    x = lose(20);
    void'(env.src.send(20, none, 1, 0));
    while (env.line_a.q.size() != 0 || env.line_a.busy) @(posedge ctl.clk);
    reveal_ns[20] = env.tbl.watch.reveal_of(20, x);
    inst = '{20, 52, 84};
    order_train(inst, 1500);
    wait_idle();
    check_declare(20, 21000, 21200);
    cycles(500);

    // DR-12: a gap on a channel at the full rate of both lines; orders stay blocked while the backlog drains
    a_only = 0;
    keepalive_on = 1;
    for (int k = 0; k < 40; k++) void'(env.src.send(21, none));
    x = lose(21);
    void'(env.src.send(21, none));
    while (env.line_a.q.size() != 0 || env.line_a.busy) @(posedge ctl.clk);
    reveal_ns[21] = env.tbl.watch.reveal_of(21, x);
    inst = '{21, 53, 85, 117};
    fork
      order_train(inst, 2500);
      for (int k = 0; k < 2400; k++) begin
        while (env.src.pending() > 2) @(posedge ctl.clk);
        void'(env.src.send(21, none));
      end
    join
    wait_idle();
    check_declare(21, 21000, 21400);
    cycles(3000);

    // more holes than watchdog records behind a gap: the overflow mark, WD_OVERFLOW and event 0x0B
    void'(env.src.send(22, none));
    x = lose(22);
    void'(env.src.send(22, none, 1, 0));
    // each hole revealed on feed A and filled by feed B two cycles later
    for (int k = 1; k <= 40; k++) begin
      bit [63:0] s = env.src.seq[22];
      wait_lines();
      env.src.seq[22] = s + 1;
      void'(env.src.send(22, none, 1, 0));
      env.src.resend(22, s, none, 0, 1);
      env.line_b.q[$].idle = 2;
      env.src.seq[22] = s + 2;
    end
    inst = '{22, 54};
    order_train(inst, 1800);
    wait_idle();
    cycles(3000);
    env.apb.check(16'h0070, env.tbl.watch.overflows, '1, "WD_OVERFLOW");
    aw_report::measure("watchdog_overflows", env.tbl.watch.overflows);
    if (env.tbl.watch.overflows != 9) aw_report::fail("model", "9 holes beyond the watchdog records expected");
    env.apb.check(16'h0100 + 4 * 62, env.rtx_frames, '1, "counter 62 (requests)");
    aw_report::measure("requests", env.rtx_frames);
    aw_report::measure("declaration_checks", declare_checks);
    no_slot_resync();
    aw_report::measure("stale_rejects", env.model.reason_count[8]);
    drain_ring();
  endtask

  // SR-2: eight unanswered gaps hold every slot, a ninth finds none and resyncs its channel past it, and a hole
  // above the new E stays open
  task no_slot_resync();
    int ch = 19;
    int inst[$] = '{19, 51};
    bit [63:0] x;
    bit [63:0] y;
    bit [255:0] q[$];
    longint t0;
    for (int c = 10; c < 18; c++) begin
      ignore[c] = 1;
      void'(env.src.send(c, none));
      void'(lose(c));
      void'(env.src.send(c, none));
    end
    cycles(800);
    t0 = env.now;
    void'(env.src.send(ch, none));
    x = lose(ch);
    q.push_back(aw_make_msg(1, 19, 0, price_of(19), 100, price_of(19) + 10, 100));
    q.push_back(aw_make_msg(1, 51, 0, price_of(51), 100, price_of(51) + 10, 100));
    for (int k = 1; k < 5; k++) begin
      if (k == 2) void'(env.src.send(ch, q));
      else void'(env.src.send(ch, none));
    end
    // y lost on feed A only, revealed 4,000 cycles after x; feed B sends it after x's resync and before y's
    // own declaration
    while (env.now < t0 + 4000) @(posedge ctl.clk);
    y = lose(ch);
    void'(env.src.send(ch, none, 1, 1));
    order_train(inst, 400);
    wait_idle();
    // orders paused around the resync, when the channel's epoch moves before any record shows it
    while (env.now < t0 + 8700) @(posedge ctl.clk);
    env.kill.events.add(8'h04, (3 << 8) | ch, 32'hFF1F, t0, t0 + 8700);
    env.tbl.watch.resync_at(ch, x + 1);
    cycles(200);
    order_train(inst, 100);
    wait_idle();
    while (env.now < t0 + 10000) @(posedge ctl.clk);
    env.src.resend(ch, y, none, 0, 1);
    cycles(300);
    order_train(inst, 60);
    wait_idle();
    env.apb.check(16'h0100 + 4 * 59, env.tbl.watch.resyncs, '1, "counter 59 (resyncs)");
  endtask
endclass

// trading status carried by quotes: a halt lost in a gap that a resync cancels comes back with the next quote
class aw_test_quote_status extends aw_test_credit_base;
  bit [255:0] none[$];
  int inst = 108;

  function new(aw_env env);
    super.new(env);
    expect_no_rtx = 0;
  endfunction

  // orders on the instrument after a message settles, which must all take the reason given
  task expect_orders(int n, bit [7:0] reason, string what);
    int prior = env.model.reason_count[reason];
    int q[$] = '{inst};
    cycles(300);
    order_train(q, n);
    wait_idle();
    if (env.model.reason_count[reason] - prior != n)
      aw_report::fail("model", $sformatf(
                      "%s: %0d of %0d orders with reason %0d", what, env.model.reason_count[reason] - prior, n, reason
                      ));
  endtask

  virtual task body();
    int ch = inst % 32;
    int p = price_of(inst);
    bit [255:0] halt[$];
    bring_up();
    quote_all();

    // each of status, quote and snapshot sets the trading status
    quote(inst, p, p + 10, 2, 1);
    expect_orders(3, AW_HALTED, "halted by a status message");
    quote(inst, p, p + 10, 1, 0);
    expect_orders(3, AW_ACCEPT, "trading again by a quote");
    quote(inst, p, p + 10, 1, 1);
    expect_orders(3, AW_HALTED, "halted by a quote");
    quote(inst, p, p + 10, 3, 0);
    expect_orders(3, AW_ACCEPT, "trading again by a snapshot");
    quote(inst, p + 10, p, 1, 1);
    expect_orders(2, AW_HALTED, "halted by a crossed quote");
    quote(inst, p, p + 10, 1, 0);
    expect_orders(2, AW_ACCEPT, "trading again");

    // A trading status above 1 makes a quote, status or snapshot malformed: both copies are dropped
    // under MSG and nothing of the frame is applied, so the halt stays. The same sequence then comes
    // again without messages, so that no hole opens.
    begin
      bit [7:0] kinds[3] = '{1, 2, 3};
      bit [7:0] values[2] = '{2, 255};
      bit [31:0] msg_before;
      bit [31:0] msg_after;
      quote(inst, p, p + 10, 2, 1);
      expect_orders(2, AW_HALTED, "halted before the malformed messages");
      env.apb.read(16'h0100 + 4 * 12, msg_before);
      foreach (kinds[k])
        foreach (values[v]) begin
          bit [255:0] bad[$];
          bit [63:0] s;
          bad.push_back(aw_make_msg(kinds[k], inst, values[v], p, 100, p + 10, 100));
          s = env.src.send(ch, bad);
          env.src.seq[ch] = s;
          void'(env.src.send(ch, none));
          expect_orders(2, AW_HALTED, $sformatf("message type %0d with trading status %0d", kinds[k], values[v]));
        end
      env.apb.read(16'h0100 + 4 * 12, msg_after);
      aw_report::measure("msg_drops_trading_status", msg_after - msg_before);
      if (msg_after - msg_before != 12)
        aw_report::fail("counter", $sformatf("counter 12 (MSG) rose by %0d for 6 malformed frames on both lines, 12 expected",
                                             msg_after - msg_before));
      quote(inst, p, p + 10, 1, 0);
      expect_orders(2, AW_ACCEPT, "trading again after the malformed messages");
    end

    // a halt lost on both lines: its gap is requested and never answered
    halt.push_back(aw_make_msg(2, inst, 1, 0, 0, 0, 0));
    void'(env.src.send(ch, halt, 0, 0));
    void'(env.src.send(ch, none));
    cycles(9500);
    if (env.rtx_frames == 0) aw_report::fail("rtx", "no request for the lost halt");
    expect_orders(2, AW_ACCEPT, "halt lost in the gap");

    // a session change on both lines resyncs the channel and cancels the gap
    env.src.session[ch] = 32'h5E55_3000 + ch;
    void'(env.src.send(ch, none, 1, 1, 5000));
    cycles(400);
    void'(env.src.send(ch, none));
    expect_orders(2, AW_EPOCH, "entry behind the new epoch");

    // the next quote carries the halt, so status and prices return together
    quote(inst, p, p + 10, 1, 1);
    expect_orders(3, AW_HALTED, "halt restored by a quote");
    quote(inst, p, p + 10, 1, 0);
    expect_orders(3, AW_ACCEPT, "trading restored by a quote");
    aw_report::measure("requests", env.rtx_frames);
  endtask
endclass

// ptp_time steps in mid-traffic: back by 1 s, and forward by more than LINE_TIMEOUT
class aw_test_ptp_step extends aw_test_credit_base;
  int quoted[$];

  function new(aw_env env);
    super.new(env);
  endfunction

  task feed_all();
    bit [255:0] none[$];
    for (int c = 0; c < fed_chans; c++) void'(env.src.send(c, none));
  endtask

  // one order every 8 cycles, cycling over every channel's instruments
  task orders_for(int n);
    for (int k = 0; k < n; k++) begin
      int i = quoted[k%quoted.size()];
      send_order(make_order(1, 0, i, mid_price(i), 1, 1 + k % 40));
    end
  endtask

  // outcomes of the orders decided with their sample edge from lo to hi
  function void tally(longint lo, longint hi, output int total, output int stale, output int killed,
                      output int accepted);
    total = 0;
    stale = 0;
    killed = 0;
    accepted = 0;
    foreach (env.decided[k]) begin
      aw_order_rec o = env.decided[k];
      if (o.e0 + 4 < lo || o.e0 + 4 > hi || o.outcomes.size() != 1) continue;
      total++;
      if (o.outcomes[0] == AW_STALE) stale++;
      if (o.outcomes[0] == AW_KILLED) killed++;
      if (o.outcomes[0] == AW_ACCEPT) accepted++;
    end
  endfunction

  task step_case(string name, longint step_ns, bit auto_kill);
    longint step_edge;
    longint back_edge;
    int total;
    int stale;
    int killed;
    int accepted;
    bit [31:0] v;
    int kills_before = lines_kills();

    env.apb.write(16'h006C, auto_kill);
    env.apb.write(16'h0010, 32'h7);
    feed_all();
    orders_for(120);
    wait_idle();

    // the feed stops long enough for every frame to count, while orders keep coming
    keepalive_on = 0;
    wait_lines();
    cycles(100);
    step_edge = longint'(ctl.cycle) + 40;
    aw_time::add_step(step_edge, step_ns * 1000);
    orders_for(300);
    wait_idle();
    env.apb.read(16'h0008, v);
    if (v[6:4] != env.lines.status_bits(env.apb.last_edge))
      aw_report::fail("line", $sformatf("%s: STATUS line bits %b, model %b", name, v[6:4],
                                        env.lines.status_bits(env.apb.last_edge)));
    check_kill_regs();

    // packets again on every channel
    back_edge = longint'(ctl.cycle);
    feed_all();
    keepalive_on = 1;
    wait_lines();
    cycles(100);
    if (auto_kill) begin
      rearm_kill(0, 0);
      cycles(20);
      check_kill_regs();
    end
    orders_for(200);
    wait_idle();

    // outcomes while dark and after the return
    tally(step_edge + 8, back_edge, total, stale, killed, accepted);
    aw_report::measure($sformatf("%s_orders_dark", name), total);
    aw_report::measure($sformatf("%s_stale", name), stale);
    aw_report::measure($sformatf("%s_killed", name), killed);
    if (total < 100 || accepted != 0 || stale + killed != total || (auto_kill ? killed == 0 : stale != total))
      aw_report::fail(
          "model", $sformatf(
          "%s: %0d orders after the step, %0d stale, %0d killed, %0d accepted", name, total, stale, killed, accepted));
    tally(back_edge + 400, longint'(ctl.cycle), total, stale, killed, accepted);
    aw_report::measure($sformatf("%s_accepted_after", name), accepted);
    if (total < 100 || accepted < total / 2)
      aw_report::fail("model", $sformatf("%s: %0d orders after packets returned, %0d accepted", name, total, accepted));
    if (lines_kills() - kills_before != int'(auto_kill))
      aw_report::fail("kill", $sformatf(
                      "%s: %0d all-lines-down kills, %0d expected", name, lines_kills() - kills_before, auto_kill));
    env.apb.write(16'h006C, 0);
  endtask

  virtual task body();
    bring_up();
    for (int i = 0; i < n_cfg; i++) if (i % 32 < fed_chans) quoted.push_back(i);
    quote_all();
    env.apb.write(16'h0014, 32'h5);
    step_case("back", -64'sd1_000_000_000, 0);
    step_case("forward", longint'(env.cfg.line_timeout) + 50_000, 0);
    step_case("back_auto", -64'sd1_000_000_000, 1);
    step_case("forward_auto", longint'(env.cfg.line_timeout) + 50_000, 1);
    line_down_count();
    aw_report::measure("line_down_events", env.lines.down_events);
    aw_report::measure("line_up_events", env.lines.up_events);
    aw_report::measure("mass_cancels_lines", lines_kills());
  endtask

  task line_down_count();
    bit [31:0] v;
    env.apb.read(16'h0100 + 4 * 60, v);
    if (v != env.lines.down_count(env.apb.last_edge))
      aw_report::fail("counter", $sformatf("counter 60 (line-down events) %0d, expected %0d", v,
                                           env.lines.down_count(env.apb.last_edge)));
  endtask

  function int lines_kills();
    int n = 0;
    foreach (env.kill.mc_q[k]) if (env.kill.mc_q[k].cause == AW_CAUSE_LINES) n++;
    return n;
  endfunction
endclass

// a jump claim on feed A followed by more than 4,096 successors, which ages past the line timeout and is accepted
// at the next successor: the claim resync is followed by a second one, cause 2, past the hole, and the dropped
// accepting packet is declared by feed B's copy of its successor and requested
class aw_test_claim_gap_large extends aw_test_events;
  localparam longint unsigned TIMEOUT_NS = 200000;
  localparam longint unsigned JUMP = 2000;
  localparam longint unsigned HOLE = 4200;
  bit [255:0] none[$];

  function new(aw_env env);
    super.new(env);
    expect_no_rtx = 0;
  endfunction

  virtual task body();
    int ch = 18;
    bit [63:0] claim;
    bit [63:0] accept;
    longint t0;
    bring_up();
    env.apb.write(16'h0020, 32'(TIMEOUT_NS));
    cycles(100);
    drain_ring();

    // channel in step on both lines
    for (int k = 0; k < 4; k++) void'(env.src.send(ch, none));
    wait_lines();
    cycles(200);

    // claim on feed A only, followed by its successors within the line timeout, then silence on the
    // channel until the claim has aged
    claim = env.src.send(ch, none, 1, 0, int'(JUMP));
    for (int k = 1; k < HOLE; k++) void'(env.src.send(ch, none, 1, 0));
    wait_lines();
    cycles(int'(TIMEOUT_NS * 100 / 256) + 1000);

    // ageing accepts only at the claiming line's next successor, which lies HOLE past the claim
    t0 = env.now;
    accept = env.src.send(ch, none, 1, 0);
    if (accept != claim + HOLE) aw_report::fail("tb", $sformatf("accepting packet 0x%0h, planned 0x%0h", accept, claim + HOLE));
    env.kill.events.add(8'h04, (5 << 8) | ch, 32'hFF1F, t0, t0 + 2000);
    env.kill.events.add(8'h04, (2 << 8) | ch, 32'hFF1F, t0, t0 + 2000);
    wait_lines();
    cycles(300);
    env.tbl.watch.resync_at(ch, claim);
    env.tbl.watch.resync_at(ch, accept);
    // the dropped accepting packet leaves the highest sequence seen one below it
    env.tbl.watch.highest[ch] = accept - 1;

    // the channel goes on from the accepting packet on both lines, and the accepting packet's own sequence is
    // requested once the gap timer has run out
    for (int k = 0; k < 8; k++) void'(env.src.send(ch, none));
    wait_lines();
    cycles(int'(25000 * 100 / 256));
    drain_ring();
    begin
      bit asked = 0;
      foreach (env.rtx_log[i]) if (env.rtx_log[i].chan == ch && env.rtx_log[i].first == accept) asked = 1;
      if (!asked) aw_report::fail("rtx", $sformatf("channel %0d: no request for the accepting packet 0x%0h", ch, accept));
    end
    env.apb.check(16'h0100 + 4 * 59, env.tbl.watch.resyncs, '1, "counter 59 (resyncs)");
    env.apb.check(16'h0100 + 4 * 62, env.rtx_log.size(), '1, "counter 62 (requests)");
  endtask
endclass

// sequencer outcomes that only the lagging feed line gives: a declared gap filled from feed A and from feed B,
// and a session change seen first on feed B
class aw_test_line_outcomes extends aw_test_events;
  bit [255:0] none[$];

  function new(aw_env env);
    super.new(env);
    expect_no_rtx = 0;
  endfunction

  function bit requested(int ch, bit [63:0] seq);
    foreach (env.rtx_log[i]) if (env.rtx_log[i].chan == ch && env.rtx_log[i].first == seq) return 1;
    return 0;
  endfunction

  virtual task body();
    int fill_a = 16;
    int fill_b = 17;
    int change_b = 15;
    bit [63:0] lost_a;
    bit [63:0] lost_b;
    bit [63:0] claim;
    longint t0;
    bring_up();
    cycles(100);
    drain_ring();
    for (int k = 0; k < 3; k++) begin
      void'(env.src.send(fill_a, none));
      void'(env.src.send(fill_b, none));
      void'(env.src.send(change_b, none));
    end
    wait_lines();
    cycles(200);

    // holes revealed on one line while the other stays silent on the channel, so both are declared by time
    lost_a = env.src.send(fill_a, none, 0, 0);
    void'(env.src.send(fill_a, none, 0, 1));
    lost_b = env.src.send(fill_b, none, 0, 0);
    void'(env.src.send(fill_b, none, 1, 0));
    wait_lines();
    cycles(9500);
    if (!requested(fill_a, lost_a)) aw_report::fail("rtx", $sformatf("channel %0d: no request for 0x%0h", fill_a, lost_a));
    if (!requested(fill_b, lost_b)) aw_report::fail("rtx", $sformatf("channel %0d: no request for 0x%0h", fill_b, lost_b));

    // the silent lines deliver the lost packets late, each the gap's next awaited sequence
    env.src.resend(fill_a, lost_a, none, 1, 0);
    env.src.resend(fill_b, lost_b, none, 0, 1);
    wait_lines();
    cycles(300);

    // feed B starts a new session, and feed A's copy of the same packet confirms it
    env.src.session[change_b] += 1;
    claim = env.src.send(change_b, none, 0, 1);
    wait_lines();
    cycles(100);
    t0 = env.now;
    env.src.resend(change_b, claim, none, 1, 0);
    env.kill.events.add(8'h04, (5 << 8) | change_b, 32'hFF1F, t0, t0 + 2000);
    wait_lines();
    cycles(300);
    env.tbl.watch.resync_at(change_b, claim);
    for (int k = 0; k < 4; k++) begin
      void'(env.src.send(fill_a, none));
      void'(env.src.send(fill_b, none));
      void'(env.src.send(change_b, none));
    end
    wait_lines();
    cycles(500);
    drain_ring();

    env.apb.check(16'h0100 + 4 * (32 + 6), 1, '1, "counter 38 (gap fills from feed A)");
    env.apb.check(16'h0100 + 4 * (40 + 6), 1, '1, "counter 46 (gap fills from feed B)");
    env.apb.check(16'h0100 + 4 * (40 + 4), 1, '1, "counter 44 (session changes on feed B)");
    env.apb.check(16'h0100 + 4 * 59, env.tbl.watch.resyncs, '1, "counter 59 (resyncs)");
    env.apb.check(16'h0100 + 4 * 62, env.rtx_frames, '1, "counter 62 (requests)");
  endtask
endclass

// feed A alone fills the packet buffer with packets held behind holes that no timer declares, so later frames
// find no free cell
class aw_test_no_cell extends aw_test;
  localparam int CHANNELS = 8;
  localparam int HELD = 600;
  localparam int CELLS = 4096;
  bit [255:0] none[$];

  function new(aw_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] used;
    bit [31:0] dropped;
    bring_up();
    env.apb.write(16'h0024, 900000);
    for (int k = 0; k < 2; k++) for (int c = 0; c < CHANNELS; c++) void'(env.src.send(c, none));
    while (env.src.pending() > 0) @(posedge ctl.clk);
    cycles(300);

    // one packet lost on both lines per channel, then feed A runs on alone
    keepalive_on = 0;
    for (int c = 0; c < CHANNELS; c++) void'(env.src.send(c, none, 0, 0));
    for (int k = 0; k < HELD; k++) for (int c = 0; c < CHANNELS; c++) void'(env.src.send(c, none, 1, 0));
    while (env.src.pending() > 0) @(posedge ctl.clk);
    cycles(300);

    env.apb.read(16'h002C, used);
    env.apb.read(16'h0100 + 4 * 13, dropped);
    aw_report::measure("buffer_cells_used", used);
    aw_report::measure("no_cell_drops", dropped);
    if (dropped < CHANNELS * HELD - CELLS)
      aw_report::fail("counter", $sformatf("counter 13 (NO_CELL) %0d, at least %0d expected", dropped,
                                           CHANNELS * HELD - CELLS));

    // the held packets leave only by a declaration, so a reset ends the case
    env.tbl.watch.enabled = 0;
    assert_reset();
    wait_init();
    keepalive_on = 1;
    cycles(500);
  endtask
endclass

// A session change resyncs a channel while the decoder still streams packets that it popped before
// the resync. The feed environment drives the lines and checks the applied stream. Channel 9 loses
// one packet on both lines, feed A delivers the next 12, each of 40 quotes over the channel's eight
// instruments, and feed B's late copy of the lost packet starts the advance over them. Feed A's first
// packet of a new session follows at once and feed B's confirms it, so the resync comes while the
// first of the walked packets are being decoded. Their records carry the old epoch, and orders for
// the channel's instruments must be rejected EPOCH until a quote or snapshot of the new epoch restores
// each one.
class aw_test_resync_popped extends aw_test_credit_base;
  int ch = 9;
  bit [31:0] old_session;
  bit [31:0] new_session;
  longint unsigned next_seq;
  int walked_packets;
  int popped_packets;

  function new(aw_env env);
    super.new(env);
    env.own_lines = 0;
  endfunction

  function int inst_of(int k);
    return ch + 32 * k;
  endfunction

  // one message of the top testbench as the bytes of a feed frame
  static function void push_msg(ref bit [7:0] m[$], input bit [255:0] v);
    for (int j = 0; j < 32; j++) m.push_back(v[8*j+:8]);
  endfunction

  // a packet of channel ch on the given lines at feed cycle 'due', B 'lag' cycles after A
  function void put(bit [31:0] sess, longint unsigned s, input bit [7:0] m[$], bit on_a, bit on_b,
                    longint due, int lag = 0);
    aw_feed_pkg::aw_feed_env f = env.feed_env;
    if (f.rtx_agent != null) f.rtx_agent.remember(ch, sess, s, aw_feed_pkg::aw_feed_build::make(0, ch, sess, s, m));
    if (on_a) f.place(0, aw_feed_pkg::aw_feed_build::make(0, ch, sess, s, m), due);
    if (on_b) f.place(1, aw_feed_pkg::aw_feed_build::make(1, ch, sess, s, m), due + lag);
  endfunction

  // quotes (kind 1) or snapshots (kind 3) of the listed instruments in one packet of the current session
  task restore(int ks[$], int kind);
    bit [7:0] m[$];
    foreach (ks[j]) push_msg(m, aw_make_msg(kind, inst_of(ks[j]), 0, price_of(inst_of(ks[j])), 100,
                                            price_of(inst_of(ks[j])) + 10, 100));
    put(new_session, next_seq++, m, 1, 1, env.feed_env.cycle + 4, 40);
    cycles(600);
  endtask

  // orders on the listed instruments, each of which must take the given reason
  task expect_orders(int ks[$], bit [7:0] reason, string what);
    int prior = env.model.reason_count[reason];
    int q[$];
    foreach (ks[j]) q.push_back(inst_of(ks[j]));
    order_train(q, 2 * q.size());
    wait_idle();
    if (env.model.reason_count[reason] - prior != 2 * q.size())
      aw_report::fail("model", $sformatf("%s: %0d of %0d orders with reason %0d", what,
                                         env.model.reason_count[reason] - prior, 2 * q.size(), reason));
  endtask

  virtual task body();
    aw_feed_pkg::aw_feed_env f = env.feed_env;
    bit [7:0] m[$];
    bit [7:0] empty[$];
    int all[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    longint unsigned lost;
    longint t;
    bit [3:0] old_epoch;
    f.n_configured = n_cfg;
    f.n_inst = env.n_inst;
    bring_up();
    keepalive_on = 0;
    f.start();
    old_session = 32'h5E55_0000 + ch;
    new_session = 32'h5E55_8000 + ch;
    next_seq = 1000;

    // every instrument of the channel quoted and tradable
    foreach (all[k]) push_msg(m, aw_make_msg(1, inst_of(k), 0, price_of(inst_of(k)), 100, price_of(inst_of(k)) + 10,
                                             100));
    put(old_session, next_seq++, m, 1, 1, f.cycle + 4, 40);
    cycles(2000);
    expect_orders(all, AW_ACCEPT, "quoted before the resync");

    // the lost packet, then 12 packets of 40 quotes each on feed A only
    lost = next_seq++;
    put(old_session, lost, empty, 0, 0, 0);
    t = f.cycle + 4;
    for (int p = 0; p < 12; p++) begin
      m.delete();
      for (int j = 0; j < 40; j++) begin
        int i = inst_of(j % 8);
        int unsigned bid = price_of(i) + (p + j) % 5;
        push_msg(m, aw_make_msg(1, i, 0, bid, 100, bid + 10, 100));
      end
      put(old_session, next_seq++, m, 1, 0, t);
      t += 168;
    end

    // feed B's copy of the lost packet starts the advance, and the session change follows on both lines
    t += 40;
    put(old_session, lost, empty, 0, 1, t);
    f.mark_line = 1;
    f.mark_chan = ch;
    f.mark_session = new_session;
    f.mark_seq = 1;
    next_seq = 1;
    put(new_session, next_seq++, empty, 1, 0, t + 4);
    put(new_session, 1, empty, 0, 1, t + 8);
    f.sort_lines();
    while (f.lines_busy()) @(negedge ctl.clk);
    cycles(1000);
    if (f.mark_cycle < 0) aw_report::fail("tb", "the confirming packet of the session change was not seen");
    old_epoch = f.committed_epoch[ch][0];
    foreach (f.committed_seq[ch][j])
      if (f.committed_epoch[ch][j] == old_epoch && f.committed_seq[ch][j] > lost &&
          f.committed_seq[ch][j] <= lost + 12) begin
        walked_packets++;
        if (f.committed_cycle[ch][j] > f.mark_cycle + 6) popped_packets++;
      end
    aw_report::measure("walked_packets_committed", walked_packets);
    aw_report::measure("walked_packets_after_confirm", popped_packets);
    if (popped_packets == 0)
      aw_report::fail("tb", "no walked packet committed after the session change; the test did not reach its case");
    if (f.committed_epoch[ch][f.committed_epoch[ch].size()-1] == old_epoch)
      aw_report::fail("tb", "no record of the new epoch after the session change");

    // every instrument lags its channel's epoch until a quote or snapshot of the new epoch
    expect_orders(all, AW_EPOCH, "after the resync");
    restore('{0, 1, 2}, 1);
    restore('{3, 4}, 3);
    expect_orders('{0, 1, 2, 3, 4}, AW_ACCEPT, "restored by a quote or snapshot");
    expect_orders('{5, 6, 7}, AW_EPOCH, "not yet restored");
    // a status message sets the trading status only, so the entry still lags
    m.delete();
    push_msg(m, aw_make_msg(2, inst_of(5), 0, 0, 0, 0, 0));
    put(new_session, next_seq++, m, 1, 1, f.cycle + 4, 40);
    cycles(600);
    expect_orders('{5}, AW_EPOCH, "status message after the resync");
    restore('{5, 6, 7}, 1);
    expect_orders(all, AW_ACCEPT, "all restored");

    aw_feed_pkg::aw_feed_rec_tests::finish(f);
    f.final_check();
    f.measure("resync_popped");
    if (f.errors != 0) aw_report::fail("feed", $sformatf("%0d feed environment errors", f.errors));
  endtask
endclass
