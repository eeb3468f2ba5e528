// more holes than watchdog records behind a gap declared by time, with orders reading the channel throughout
class aw_test_cov_overflow extends aw_test_recovery;
  int ch = 22;

  function new(aw_env env);
    super.new(env);
    // the answer comes after every hole of the case has been revealed
    rtt = 8000;
  endfunction

  function bit requested(int c);
    foreach (env.rtx_log[i]) if (env.rtx_log[i].chan == c) return 1;
    return 0;
  endfunction

  virtual task body();
    int inst[$] = '{22, 54};
    bit [63:0] x;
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

    // x lost on both lines and revealed on feed A; feed B stays silent, so the gap is declared by time
    void'(env.src.send(ch, none));
    x = lose(ch);
    void'(env.src.send(ch, none, 1, 0));
    while (env.line_a.q.size() != 0 || env.line_a.busy) @(posedge ctl.clk);
    reveal_ns[ch] = env.tbl.watch.reveal_of(ch, x);
    fork
      order_train(inst, 1000);
      while (!requested(ch)) @(posedge ctl.clk);
    join
    check_declare(ch, 21000, 21200);

    // 40 holes above the gap, each revealed on feed A and filled by feed B two cycles later
    for (int k = 0; k < 40; k++) begin
      bit [63:0] s = env.src.seq[ch];
      wait_lines();
      env.src.seq[ch] = s + 1;
      void'(env.src.send(ch, none, 1, 0));
      env.src.resend(ch, s, none, 0, 1);
      env.line_b.q[$].idle = 2;
      env.src.seq[ch] = s + 2;
    end
    order_train(inst, 1800);
    wait_idle();
    cycles(3000);

    // counted and logged against the watchdog model
    env.apb.check(16'h0070, env.tbl.watch.overflows, '1, "WD_OVERFLOW");
    aw_report::measure("watchdog_overflows", env.tbl.watch.overflows);
    if (env.tbl.watch.overflows != 9) aw_report::fail("model", "9 holes beyond the watchdog records expected");
    env.apb.check(16'h0100 + 4 * 62, env.rtx_frames, '1, "counter 62 (requests)");
    aw_report::measure("requests", env.rtx_frames);
    aw_report::measure("stale_rejects", env.model.reason_count[8]);
    drain_ring();
    order_train(inst, 60);
    wait_idle();
  endtask
endclass

// eight unanswered gaps hold every slot, and a ninth hole that only feed A reveals reaches the gap timer
class aw_test_cov_no_slot extends aw_test;
  string name = "top_cov_no_slot";

  function new(aw_env env);
    super.new(env);
  endfunction

  // channels 0 to 7 lose one packet on both lines, 3 us apart, answered 80 us after each request;
  // feed B stops carrying channel 8, whose packet at 60 us feed A loses; channel 9 loses one on both
  // lines once the slots are free again
  function void traffic(aw_feed_pkg::aw_feed_plan plan);
    plan.skew = aw_feed_pkg::aw_feed_plan::us(0.5);
    for (int i = 0; i < 300; i++) begin
      for (int c = 0; c < 10; c++) begin
        bit joint = (c < 8 && i == 20 + 3 * c) || (c == 9 && i == 200);
        bit b_off = c == 8 && i >= 40;
        bit a_lost = c == 8 && i == 60;
        void'(plan.put(c, aw_feed_pkg::aw_feed_plan::us(i) + 24 * c, joint || a_lost, joint || b_off));
      end
    end
  endfunction

  virtual task run();
    aw_feed_pkg::aw_feed_env feed = env.feed_env;
    aw_feed_pkg::aw_feed_plan plan;
    aw_feed_pkg::aw_feed_seq_model m;
    aw_feed_pkg::aw_feed_tests::start_directed(feed, 128, 60, aw_feed_pkg::aw_feed_plan::us(80));
    feed.phase_start = feed.cycle + 16;
    plan = new(feed);
    traffic(plan);
    aw_feed_pkg::aw_feed_rec_tests::finish(feed);

    // the case was reached
    m = feed.seq;
    aw_feed_pkg::aw_feed_rec_tests::need(feed, m.resync_cause[aw_feed_pkg::AW_RSY_NO_SLOT] == 1 && m.resyncs == 1,
                                         "the hole of channel 8 finds no slot");
    aw_feed_pkg::aw_feed_rec_tests::need(feed, m.gaps_declared == 9 && m.evidence_declarations == 9,
                                         "eight joint losses declared by evidence, then one more after the slots free");
    aw_feed_pkg::aw_feed_rec_tests::need(feed, m.gaps_completed == 9, "every gap recovered");

    aw_feed_pkg::aw_feed_tests::end_checks(feed, name);
    aw_feed_pkg::aw_feed_tests::verdict(feed, name);
  endtask
endclass
