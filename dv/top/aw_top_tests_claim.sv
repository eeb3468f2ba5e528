// claim cases of the feed arbiter at the top level, each on its own channels, against the sequencer model
class aw_test_claim_review extends aw_test;
  string name = "top_claim_review";
  localparam int FORGED_AT = 20;
  localparam int FORGED_ABOVE = 21;
  localparam int SILENT_JUMP = 22;
  localparam int SILENT_SESSION = 23;
  localparam int KEEPALIVE = 24;
  localparam int REORDER_NEW = 25;
  localparam int REORDER_OLD = 26;
  localparam int FORGED_BEYOND = 27;
  localparam int LOST_BOTH = 28;
  localparam int THIRD_SESSION = 29;
  localparam longint unsigned FAR = 1_000_000;

  aw_feed_pkg::aw_feed_env feed;
  aw_feed_pkg::aw_feed_plan plan;
  bit silent_claims[2];
  bit quiet_checked[2];

  function new(aw_env env);
    super.new(env);
  endfunction

  static function int us(real t);
    return aw_feed_pkg::aw_feed_plan::us(t);
  endfunction

  // the channel's next packet on both lines, the lagging line 'skew' cycles after the leading one
  function longint unsigned pair(int chan, longint t, int lead, int skew, bit lose_a = 0, bit lose_b = 0);
    plan.lead = lead;
    plan.skew = skew;
    return plan.put(chan, t, lose_a, lose_b);
  endfunction

  // a copy of a sequence with other content, on one line, never kept for retransmission
  function void forge(int line, int chan, bit [31:0] session, longint unsigned seq, longint t);
    bit [7:0] m[$];
    aw_feed_pkg::aw_feed_frame f;
    plan.quote(chan, seq + 1, m);
    f = aw_feed_pkg::aw_feed_build::make(line, chan, session, seq, m);
    feed.place(line, f, feed.phase_start + t);
  endfunction

  function void new_session(int chan, bit [31:0] session, longint unsigned first);
    plan.session[chan] = session;
    plan.next[chan] = first;
  endfunction

  // Feed B leads by 3 us into a new session from sequence 1. Feed A, the lagging line, delivers a
  // forged copy 0.75 us after feed B's first new packet and ahead of its own genuine copies: of
  // sequence 1 (channel 20), of sequence 2, inside feed B's run (channel 21), or of sequence 6,
  // beyond it (channel 27).
  function void forged_copy();
    int chans[3] = '{FORGED_AT, FORGED_ABOVE, FORGED_BEYOND};
    longint unsigned forged[3] = '{1, 2, 6};
    int offset[3] = '{0, 24, 192};
    foreach (chans[k]) begin
      int chan = chans[k];
      longint t0 = us(22) + offset[k];
      bit [31:0] renewed = 32'h5E55_A000 + chan;
      for (int i = 0; i < 40; i++) void'(pair(chan, us(2 + 0.5 * i) + offset[k], 1, us(3)));
      new_session(chan, renewed, 1);
      for (int i = 0; i < 120; i++) void'(pair(chan, t0 + us(0.5 * i), 1, us(3)));
      forge(0, chan, renewed, forged[k], t0 + us(0.75));
    end
  endfunction

  // Feed A leads by 1 us into a new session and delivers a forged packet of a third session between
  // new sequences 1 and 2. Feed B loses new sequence 1. The younger claim keeps its session, so feed
  // B's sequence 2 confirms feed A's claim at 1 (channel 29).
  function void third_session();
    longint t0 = us(22) + 240;
    bit [31:0] renewed = 32'h5E55_D000 + THIRD_SESSION;
    for (int i = 0; i < 40; i++) void'(pair(THIRD_SESSION, us(2 + 0.5 * i) + 240, 0, us(1)));
    new_session(THIRD_SESSION, renewed, 1);
    void'(pair(THIRD_SESSION, t0, 0, us(1), 0, 1));
    plan.put_one(0, THIRD_SESSION, 7, 32'h5E55_E000 + THIRD_SESSION, t0 + us(0.25));
    for (int i = 1; i < 120; i++) void'(pair(THIRD_SESSION, t0 + us(0.5 * i), 0, us(1)));
  endfunction

  // Both lines in step, feed A 0.5 us ahead. Feed A delivers one forged packet, a jump of a million
  // sequences (channel 22) or a packet of another session (channel 23), and then carries nothing more
  // on the channel while staying up. Feed B delivers the stream on to the end.
  function void silent_line();
    int chans[2] = '{SILENT_JUMP, SILENT_SESSION};
    foreach (chans[k]) begin
      int chan = chans[k];
      longint base = 48 + 24 * k;
      for (int i = 0; i < 20; i++) void'(pair(chan, us(2 + 0.5 * i) + base, 0, us(0.5)));
      if (k == 0) plan.put_one(0, chan, plan.next[chan] + FAR, plan.session[chan], us(12.2) + base);
      else plan.put_one(0, chan, 7, 32'h5E55_B000 + chan, us(12.2) + base);
      for (int i = 20; i < 700; i++) void'(pair(chan, us(2 + 0.5 * i) + base, 0, us(0.5), 1, 0));
    end
  endfunction

  // Reordering on one line next to a session change. Channel 25: feed A delivers new sequences
  // 2, 1, 3 and on, and feed B, two packets behind, delivers them in order. Channel 26: feed B leads
  // by 2 us and loses new sequence 1, and feed A delivers the last old packet after its new sequence 1.
  // Channel 28 is channel 26 without the reordering: feed A loses the last old packet instead.
  function void reorder();
    longint t0 = us(22) + 96;
    longint unsigned before_last;
    longint unsigned last_old;
    bit [31:0] renewed;

    for (int i = 0; i < 40; i++) void'(pair(REORDER_NEW, us(2 + 0.5 * i) + 96, 0, us(1)));
    renewed = 32'h5E55_C000 + REORDER_NEW;
    plan.put_one(0, REORDER_NEW, 2, renewed, t0);
    plan.put_one(0, REORDER_NEW, 1, renewed, t0 + us(0.5));
    for (int i = 1; i <= 2; i++) plan.put_one(1, REORDER_NEW, i, renewed, t0 + us(0.5 * i + 0.5) + 16);
    new_session(REORDER_NEW, renewed, 3);
    for (int i = 0; i < 120; i++) void'(pair(REORDER_NEW, t0 + us(1 + 0.5 * i), 0, us(1) + 16));

    t0 = us(22) + 120;
    for (int i = 0; i < 38; i++) void'(pair(REORDER_OLD, us(2 + 0.5 * i) + 120, 1, us(2)));
    before_last = plan.next[REORDER_OLD]++;
    last_old = plan.next[REORDER_OLD]++;
    plan.put_one(1, REORDER_OLD, before_last, plan.session[REORDER_OLD], t0 - us(1));
    plan.put_one(1, REORDER_OLD, last_old, plan.session[REORDER_OLD], t0 - us(0.5));
    plan.put_one(0, REORDER_OLD, before_last, plan.session[REORDER_OLD], t0 + us(1));
    renewed = 32'h5E55_C000 + REORDER_OLD;
    plan.put_one(0, REORDER_OLD, 1, renewed, t0 + us(2));
    plan.put_one(0, REORDER_OLD, last_old, plan.session[REORDER_OLD], t0 + us(2.1));
    new_session(REORDER_OLD, renewed, 2);
    for (int i = 0; i < 120; i++) void'(pair(REORDER_OLD, t0 + us(0.5 + 0.5 * i), 1, us(2)));

    t0 = us(22) + 216;
    for (int i = 0; i < 38; i++) void'(pair(LOST_BOTH, us(2 + 0.5 * i) + 216, 1, us(2)));
    before_last = plan.next[LOST_BOTH]++;
    last_old = plan.next[LOST_BOTH]++;
    plan.put_one(1, LOST_BOTH, before_last, plan.session[LOST_BOTH], t0 - us(1));
    plan.put_one(1, LOST_BOTH, last_old, plan.session[LOST_BOTH], t0 - us(0.5));
    plan.put_one(0, LOST_BOTH, before_last, plan.session[LOST_BOTH], t0 + us(1));
    renewed = 32'h5E55_C000 + LOST_BOTH;
    plan.put_one(0, LOST_BOTH, 1, renewed, t0 + us(2));
    new_session(LOST_BOTH, renewed, 2);
    for (int i = 0; i < 120; i++) void'(pair(LOST_BOTH, t0 + us(0.5 + 0.5 * i), 1, us(2)));
  endfunction

  function void keepalive();
    for (int i = 0; i < 360; i++) void'(pair(KEEPALIVE, us(1 + i) + 144, 0, us(0.3)));
  endfunction

  function void traffic();
    forged_copy();
    third_session();
    silent_line();
    reorder();
    keepalive();
  endfunction

  function void need(bit ok, string what);
    aw_feed_pkg::aw_feed_rec_tests::need(feed, ok, what);
  endfunction

  // A forged claim on a line that stops carrying the channel counts as an open gap from its ingress
  // time until the line timeout has passed and feed B's next packet of the channel is judged. Feed B
  // delivers one every 0.5 us, and the watchdog shows the change within 1 us.
  task watch_quiet(int k, int chan, int slot);
    aw_feed_pkg::aw_feed_seq_model m = feed.seq;
    longint claimed;
    while (m.ch[chan].claim[slot] == null && feed.cycle < feed.phase_start + us(30)) @(negedge feed.vif[0].clk);
    if (m.ch[chan].claim[slot] == null) return;
    silent_claims[k] = 1;
    claimed = m.ch[chan].claim[slot].ingress;
    while (feed.edge_ptp < claimed + feed.line_timeout_ns - 5000) @(negedge feed.vif[0].clk);
    if (env.hole.open[chan] !== 1'b1 || env.hole.since[64*chan+:64] !== 64'(claimed))
      feed.fail($sformatf("channel %0d: watchdog open %b since %0d %0d ns after the claim, expected open since %0d",
                          chan, env.hole.open[chan], env.hole.since[64*chan+:64], feed.edge_ptp - claimed, claimed));
    while (feed.edge_ptp < claimed + feed.line_timeout_ns + 3000) @(negedge feed.vif[0].clk);
    if (env.hole.open[chan] !== 1'b0)
      feed.fail($sformatf("channel %0d: watchdog still open since %0d, %0d ns after the silent line's claim", chan,
                          env.hole.since[64*chan+:64], feed.edge_ptp - claimed));
    quiet_checked[k] = 1;
  endtask

  function void reached();
    aw_feed_pkg::aw_feed_seq_model m = feed.seq;
    int chans[9] = '{FORGED_AT, FORGED_ABOVE, FORGED_BEYOND, THIRD_SESSION, SILENT_JUMP, SILENT_SESSION, REORDER_NEW,
                     REORDER_OLD, LOST_BOTH};
    need(m.claim_points[FORGED_AT].size() == 1 && m.claim_points[FORGED_ABOVE].size() == 1 &&
         m.claim_points[FORGED_BEYOND].size() == 1,
         "one accepted session claim on each channel of the forged copy");
    need(m.claim_points[THIRD_SESSION].size() == 1, "one accepted session claim beside a forged third session");
    need(m.inside_run_drops == 2, "confirming packets inside the other line's run on channels 21 and 29");
    need(m.claim_points[REORDER_NEW].size() == 1 && m.claim_points[REORDER_OLD].size() == 1 &&
         m.claim_points[LOST_BOTH].size() == 1, "one accepted session claim on each reordered channel");
    need(silent_claims[0] && silent_claims[1], "feed A's forged jump and forged session change each make a claim");
    need(quiet_checked[0] && quiet_checked[1], "the watchdog read before and after each silent claim went quiet");
    need(m.ch[SILENT_JUMP].session == plan.session[SILENT_JUMP] &&
         m.ch[SILENT_SESSION].session == plan.session[SILENT_SESSION],
         "feed B's stream keeps the session on the silent line's channels");
    foreach (chans[k])
      foreach (m.claim_points[chans[k]][i])
        $display("MEASURE %s_ch%0d_claim_point_%0d 0x%0h line %0d", name, chans[k], i, m.claim_points[chans[k]][i],
                 m.claim_lines[chans[k]][i]);
    $display("MEASURE %s_silent_jump_claim_standing %0d", name, m.ch[SILENT_JUMP].claim[0] != null);
    $display("MEASURE %s_silent_session_claim_standing %0d", name, m.ch[SILENT_SESSION].claim[2] != null);
  endfunction

  virtual task run();
    feed = env.feed_env;
    aw_feed_pkg::aw_feed_tests::apb = new(feed.apb_vif);
    if (feed.rtx_agent == null) feed.rtx_agent = new(feed, feed.rtx);
    feed.rtx_agent.regs.randomize_fields();
    feed.n_configured = 128;
    feed.line_timeout_ns = 100000;
    feed.rtx_agent.respond = 1;
    feed.rtx_agent.ready_percent = 60;
    feed.rtx_agent.rtt_cycles = us(20);
    feed.start();
    aw_feed_pkg::aw_feed_tests::bring_up(feed);
    feed.phase_start = feed.cycle + 16;
    plan = new(feed);
    traffic();
    fork
      watch_quiet(0, SILENT_JUMP, 0);
      watch_quiet(1, SILENT_SESSION, 2);
    join_none
    aw_feed_pkg::aw_feed_rec_tests::finish(feed);
    reached();

    feed.final_check();
    aw_feed_pkg::aw_feed_tests::check_counters(feed, name);
    aw_feed_pkg::aw_feed_tests::check_events(feed, name);
    feed.measure(name);
    aw_feed_pkg::aw_feed_tests::measure_recovery(feed, name);
    if (feed.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d feed errors", feed.errors);
  endtask
endclass
