// a claim test that builds its own feed traffic
class aw_test_claim_base extends aw_test;
  aw_feed_pkg::aw_feed_env feed;

  function new(aw_env env);
    super.new(env);
  endfunction

  static function int us(real t);
    return aw_feed_pkg::aw_feed_plan::us(t);
  endfunction

  function void need(bit ok, string what);
    aw_feed_pkg::aw_feed_rec_tests::need(feed, ok, what);
  endfunction
endclass

// claim cases of the feed arbiter at the top level, each on its own channels, against the sequencer model
class aw_test_claim_review extends aw_test_claim_base;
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

  aw_feed_pkg::aw_feed_plan plan;
  bit silent_claims[2];
  bit quiet_checked[2];

  function new(aw_env env);
    super.new(env);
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
    bit [31:0] renewed;

    for (int i = 0; i < 40; i++) void'(pair(REORDER_NEW, us(2 + 0.5 * i) + 96, 0, us(1)));
    renewed = 32'h5E55_C000 + REORDER_NEW;
    plan.put_one(0, REORDER_NEW, 2, renewed, t0);
    plan.put_one(0, REORDER_NEW, 1, renewed, t0 + us(0.5));
    for (int i = 1; i <= 2; i++) plan.put_one(1, REORDER_NEW, i, renewed, t0 + us(0.5 * i + 0.5) + 16);
    new_session(REORDER_NEW, renewed, 3);
    for (int i = 0; i < 120; i++) void'(pair(REORDER_NEW, t0 + us(1 + 0.5 * i), 0, us(1) + 16));

    old_behind_new(REORDER_OLD, 120, 1);
    old_behind_new(LOST_BOTH, 216, 0);
  endfunction

  // the session change of channels 26 and 28; feed A delivers the last old packet late only with late_last
  function void old_behind_new(int chan, int offset, bit late_last);
    longint t0 = us(22) + offset;
    longint unsigned before_last;
    longint unsigned last_old;
    bit [31:0] renewed = 32'h5E55_C000 + chan;
    for (int i = 0; i < 38; i++) void'(pair(chan, us(2 + 0.5 * i) + offset, 1, us(2)));
    before_last = plan.next[chan]++;
    last_old = plan.next[chan]++;
    plan.put_one(1, chan, before_last, plan.session[chan], t0 - us(1));
    plan.put_one(1, chan, last_old, plan.session[chan], t0 - us(0.5));
    plan.put_one(0, chan, before_last, plan.session[chan], t0 + us(1));
    plan.put_one(0, chan, 1, renewed, t0 + us(2));
    if (late_last) plan.put_one(0, chan, last_old, plan.session[chan], t0 + us(2.1));
    new_session(chan, renewed, 2);
    for (int i = 0; i < 120; i++) void'(pair(chan, t0 + us(0.5 + 0.5 * i), 1, us(2)));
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
    feed.line_timeout_ns = 100000;
    aw_feed_pkg::aw_feed_tests::start_directed(feed, 128, 60, us(20));
    feed.phase_start = feed.cycle + 16;
    plan = new(feed);
    traffic();
    fork
      watch_quiet(0, SILENT_JUMP, 0);
      watch_quiet(1, SILENT_SESSION, 2);
    join_none
    aw_feed_pkg::aw_feed_rec_tests::finish(feed);
    reached();

    aw_feed_pkg::aw_feed_tests::end_checks(feed, name);
    aw_feed_pkg::aw_feed_tests::verdict(feed, name);
  endtask
endclass

// Channel 12, or the one a subclass picks, carries session 7 from sequence 20 to 30 on both lines, so both
// are level with E, and then changes to session 8 numbered from 1. Each packet carries one quote for an
// instrument of its own, so that the table shows which packets were applied. The subclass lays out the new
// stream.
class aw_test_claim_new_session extends aw_test_claim_base;
  string name = "top_claim_new_session";
  int chan = 12;
  localparam bit [31:0] OLD_SESSION = 7;
  localparam bit [31:0] NEW_SESSION = 8;
  localparam longint unsigned OLD_FIRST = 20;
  localparam longint unsigned OLD_LAST = 30;
  localparam longint unsigned NEW_LAST = 10;
  // a frame of one quote takes 12 beats, so frames due every 8 cycles leave back to back
  localparam int FRAME_PERIOD = 8;

  bit feed_b_lost_old_last;
  // the feed environment's line timeout unless set
  longint line_timeout_ns;
  // last old sequence applied
  longint unsigned old_top = OLD_LAST;

  function new(aw_env env);
    super.new(env);
  endfunction

  // instrument chan + 32 s is configured on the channel
  function bit [15:0] inst_of(longint unsigned seq);
    return 16'(chan + aw_feed_pkg::AW_FEED_CHANNELS * seq);
  endfunction

  static function bit [31:0] bid_of(bit [31:0] session, longint unsigned seq);
    return 32'(1000 * session + 10 * seq);
  endfunction

  function void quote(bit [31:0] session, longint unsigned seq, ref bit [7:0] m[$]);
    bit [7:0] b[32];
    bit [31:0] bid = bid_of(session, seq);
    foreach (b[i]) b[i] = 0;
    b[0] = 1;
    b[1] = 32;
    {b[3], b[2]} = inst_of(seq);
    {b[11], b[10], b[9], b[8]} = bid;
    {b[15], b[14], b[13], b[12]} = 32'd100;
    {b[19], b[18], b[17], b[16]} = bid + 5;
    {b[23], b[22], b[21], b[20]} = 32'd200;
    foreach (b[i]) m.push_back(b[i]);
  endfunction

  // one packet on one line at cycle t of the phase, kept for retransmission
  function void send(int line, bit [31:0] session, longint unsigned seq, longint t);
    bit [7:0] m[$];
    aw_feed_pkg::aw_feed_frame f;
    quote(session, seq, m);
    f = aw_feed_pkg::aw_feed_build::make(line, chan, session, seq, m);
    feed.rtx_agent.remember(chan, session, seq, f);
    feed.place(line, f, feed.phase_start + t);
  endfunction

  // a packet lost on both lines, kept for retransmission only
  function void lose(bit [31:0] session, longint unsigned seq);
    bit [7:0] m[$];
    quote(session, seq, m);
    feed.rtx_agent.remember(chan, session, seq, aw_feed_pkg::aw_feed_build::make(0, chan, session, seq, m));
  endfunction

  // the old stream, feed B a quarter of a microsecond behind feed A
  virtual function void old_stream();
    for (longint unsigned s = OLD_FIRST; s <= OLD_LAST; s++) begin
      longint t = us(2 + 0.5 * (s - OLD_FIRST));
      send(0, OLD_SESSION, s, t);
      if (!(feed_b_lost_old_last && s == OLD_LAST)) send(1, OLD_SESSION, s, t + us(0.25));
    end
  endfunction

  // new sequences first to last on one line, one frame every FRAME_PERIOD cycles from cycle t
  function void send_run(int line, longint unsigned first, longint unsigned last, longint t);
    for (longint unsigned s = first; s <= last; s++) send(line, NEW_SESSION, s, t + FRAME_PERIOD * (s - first));
  endfunction

  // the new stream from cycle t0, once both lines have delivered the old one
  virtual function void new_stream(longint t0);
  endfunction

  // Every sequence of the old stream and then every sequence of the new one is committed once and in order,
  // and the new ones in the channel's last epoch.
  function void check_applied();
    longint unsigned want[$];
    longint unsigned seen[$] = feed.committed_seq[chan];
    int n = seen.size();
    string got = "";
    for (longint unsigned s = OLD_FIRST; s <= old_top; s++) want.push_back(s);
    for (longint unsigned s = 1; s <= NEW_LAST; s++) want.push_back(s);
    foreach (seen[i]) got = {got, $sformatf(" %0d/%0d", seen[i], feed.committed_epoch[chan][i])};
    $display("MEASURE %s_committed_packets %0d", name, n);
    $display("%s: channel %0d committed sequence/epoch:%s", name, chan, got);
    if (seen != want) begin
      feed.fail($sformatf("channel %0d: committed sequences%s, expected %0d to %0d then 1 to %0d, each once", chan,
                          got, OLD_FIRST, old_top, NEW_LAST));
      return;
    end
    for (int i = n - int'(NEW_LAST); i < n; i++)
      if (feed.committed_epoch[chan][i] != feed.committed_epoch[chan][n-1] ||
          feed.committed_epoch[chan][i] == feed.committed_epoch[chan][0])
        feed.fail($sformatf("channel %0d: new sequence %0d committed in epoch %0d, old stream in %0d, last record in %0d",
                            chan, seen[i], feed.committed_epoch[chan][i], feed.committed_epoch[chan][0],
                            feed.committed_epoch[chan][n-1]));
  endfunction

  // every instrument of the new stream holds its new-session quote, written in the channel's current epoch
  task check_quotes();
    bit [3:0] epoch = feed.seq.ch[chan].epoch;
    int wrong = 0;
    if (feed.committed_epoch[chan].size() != 0) epoch = feed.committed_epoch[chan][$];
    for (longint unsigned s = 1; s <= NEW_LAST; s++) begin
      bit [31:0] word[3];
      bit [31:0] bid = bid_of(NEW_SESSION, s);
      feed_apb_write(aw_feed_pkg::AW_FEED_INST_ADDR, 32'(inst_of(s)));
      feed_apb_write(aw_feed_pkg::AW_FEED_INST_CMD, 1);
      for (int k = 0; k < 3; k++) aw_feed_pkg::aw_feed_tests::apb.read(aw_feed_pkg::AW_FEED_INST_DATA0 + 16'(4 * k), word[k]);
      if (word[0][0] !== 1'b1 || word[0][2] !== 1'b1 || word[0][3] !== 1'b0 || word[0][7:4] !== epoch ||
          word[1] !== bid || word[2] !== bid + 5) begin
        wrong++;
        feed.fail($sformatf("instrument %0d (sequence %0d): valid %b stale %b epoch %0d bid %0d ask %0d, expected the session %0d quote: valid 1 stale 0 epoch %0d bid %0d ask %0d",
                            inst_of(s), s, word[0][2], word[0][3], word[0][7:4], word[1], word[2], NEW_SESSION, epoch,
                            bid, bid + 5));
      end
    end
    $display("MEASURE %s_new_quotes_wrong %0d", name, wrong);
  endtask

  task feed_apb_write(bit [15:0] addr, bit [31:0] data);
    aw_feed_pkg::aw_feed_tests::apb.write(addr, data);
  endtask

  virtual function void reached();
    aw_feed_pkg::aw_feed_seq_model m = feed.seq;
    need(m.ch[chan].synced && m.ch[chan].session == NEW_SESSION, "the channel changed to the new session");
    foreach (m.claim_points[chan][i])
      $display("MEASURE %s_claim_point_%0d 0x%0h line %0d", name, i, m.claim_points[chan][i], m.claim_lines[chan][i]);
  endfunction

  virtual task run();
    feed = env.feed_env;
    if (line_timeout_ns != 0) feed.line_timeout_ns = line_timeout_ns;
    aw_feed_pkg::aw_feed_tests::start_directed(feed, 1024, 60, us(20));
    feed.phase_start = feed.cycle + 16;
    old_stream();
    new_stream(us(10));
    aw_feed_pkg::aw_feed_rec_tests::finish(feed);
    reached();
    check_applied();
    check_quotes();

    aw_feed_pkg::aw_feed_tests::end_checks(feed, name);
    aw_feed_pkg::aw_feed_tests::verdict(feed, name);
  endtask
endclass

// Feed A leads into the new session and lost sequences 1 and 2: it delivers 3 to 6 back to back. Feed B
// then delivers 1 to 10, while feed A goes on with 7 to 10 at the same pace, 4 cycles ahead of feed B.
class aw_test_claim_lead_lost extends aw_test_claim_new_session;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_lead_lost";
  endfunction

  virtual function void new_stream(longint t0);
    longint t1 = t0 + us(1);
    send_run(0, 3, 6, t0);
    send_run(1, 1, NEW_LAST, t1 + 4);
    send_run(0, 7, NEW_LAST, t1);
  endfunction
endclass

// Feed A delivers the new session as 2, 1, 3 to 10 back to back, and feed B then delivers 1 to 10 in
// order. Neither line loses a packet.
class aw_test_claim_reorder extends aw_test_claim_new_session;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_reorder";
  endfunction

  virtual function void new_stream(longint t0);
    longint unsigned order[$] = '{2, 1};
    longint t1 = t0 + us(1);
    for (longint unsigned s = 3; s <= NEW_LAST; s++) order.push_back(s);
    foreach (order[i]) send(0, NEW_SESSION, order[i], t0 + FRAME_PERIOD * i);
    send_run(1, 1, NEW_LAST, t1);
  endfunction
endclass

// Both lines deliver the new session as 3, 1, 2, 4 and on, one frame every 8 cycles, on channel 13. Feed A
// delivers 3, 1, 2, 4, 5, 6, and feed B then delivers 3, 1, 2, 4 to 10 while feed A goes on with 7 to 10,
// 4 cycles ahead of it. Feed A's 1 becomes its claim's lowest packet, so the channel resyncs there.
class aw_test_claim_low_reorder extends aw_test_claim_new_session;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_low_reorder";
    chan = 13;
  endfunction

  virtual function void new_stream(longint t0);
    longint unsigned order[$] = '{3, 1, 2};
    longint t1 = t0 + us(1);
    for (longint unsigned s = 4; s <= NEW_LAST; s++) order.push_back(s);
    for (int i = 0; i < 6; i++) send(0, NEW_SESSION, order[i], t0 + FRAME_PERIOD * i);
    foreach (order[i]) send(1, NEW_SESSION, order[i], t1 + 4 + FRAME_PERIOD * i);
    send_run(0, 7, NEW_LAST, t1);
  endfunction
endclass

// The set-up of top_claim_low_reorder, but feed B lost new sequence 1 and delivers 2 to 10 in its slots.
// Sequence 1 exists on feed A only, below feed B's first packet, which confirms feed A's claim at 2.
class aw_test_claim_low_lost extends aw_test_claim_new_session;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_low_lost";
    chan = 13;
  endfunction

  virtual function void new_stream(longint t0);
    longint unsigned order[6] = '{3, 1, 2, 4, 5, 6};
    longint t1 = t0 + us(1);
    foreach (order[i]) send(0, NEW_SESSION, order[i], t0 + FRAME_PERIOD * i);
    send_run(1, 2, NEW_LAST, t1 + 4 + FRAME_PERIOD);
    send_run(0, 7, NEW_LAST, t1);
  endfunction
endclass

// Feed A delivers new sequence 8 first and feed B only 5, so each line claims below the other's sight. Feed
// A's 1 becomes the lowest packet of its claim at 8, and feed A's 5 then confirms feed B's claim by its own
// sequence, so the channel resyncs at 1 and 1 to 4 are requested. Both lines then deliver 6 to 10.
class aw_test_claim_high_lends extends aw_test_claim_new_session;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_high_lends";
    chan = 14;
  endfunction

  virtual function void new_stream(longint t0);
    longint t1 = t0 + us(1);
    send(0, NEW_SESSION, 8, t0);
    send(1, NEW_SESSION, 5, t0 + 4);
    send_run(0, 1, 5, t0 + FRAME_PERIOD);
    for (longint unsigned s = 6; s <= NEW_LAST; s++) begin
      send(0, NEW_SESSION, s, t1 + FRAME_PERIOD * (s - 6));
      send(1, NEW_SESSION, s, t1 + 4 + FRAME_PERIOD * (s - 6));
    end
  endfunction
endclass

// Feed A leads into the new session with 1 to 4 lost and claims at 5, and feed B then delivers 1 to 4 and
// carries nothing more. Feed A's packets come 30 us apart, so 9 is its first successor past the 100 us
// line timeout and accepts the claim. Feed B's claim at 1 reaches it, so the channel resyncs at 1, and 10
// reveals the accepting packet's sequence.
class aw_test_claim_accept_reach extends aw_test_claim_new_session;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_accept_reach";
    chan = 15;
    line_timeout_ns = 100000;
  endfunction

  virtual function void new_stream(longint t0);
    for (longint unsigned s = 5; s <= 9; s++) send(0, NEW_SESSION, s, t0 + us(30) * (s - 5));
    send(0, NEW_SESSION, NEW_LAST, t0 + us(121));
    send_run(1, 1, 4, t0 + us(1));
  endfunction
endclass

// Feed B lost old sequence 30, so its claim at new sequence 3 is not level, and it delivers 3 and 4 and
// then nothing more. New sequence 2 is lost on both lines. Feed A claims at 5 and takes 1 as its claim's
// lowest packet, and its 7 is the first successor past the 100 us line timeout. Feed A keeps its gaps
// below the line timeout so that it stays up. Feed B's claim reaches feed A's, but feed A's lowest packet
// lies lower, so the channel resyncs at 1, and 8 reveals 7.
class aw_test_claim_accept_min extends aw_test_claim_new_session;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_accept_min";
    chan = 16;
    line_timeout_ns = 100000;
    feed_b_lost_old_last = 1;
  endfunction

  virtual function void new_stream(longint t0);
    lose(NEW_SESSION, 2);
    send(1, NEW_SESSION, 3, t0);
    send(1, NEW_SESSION, 4, t0 + FRAME_PERIOD);
    send(0, NEW_SESSION, 5, t0 + us(1));
    send(0, NEW_SESSION, 1, t0 + us(1) + FRAME_PERIOD);
    send(0, NEW_SESSION, 6, t0 + us(61));
    send(0, NEW_SESSION, 7, t0 + us(107));
    send_run(0, 8, NEW_LAST, t0 + us(108));
  endfunction
endclass

// Feed B delivers new sequences 3 and 1 and then the old session's last packet 31, which contradicts its
// claim at 3. Feed A delivers 31 and 3, so its own claim at 3 stands, and feed B's 4 confirms it. Feed B's
// contradicted claim at the claimed sequence reaches it and lends its lowest packet 1, so the channel
// resyncs at 1 and 1 to 3 are requested. Neither line delivered 2, and both delivered 3 only as a claim
// packet.
class aw_test_claim_same_low extends aw_test_claim_new_session;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_same_low";
    chan = 13;
    old_top = OLD_LAST + 1;
  endfunction

  virtual function void new_stream(longint t0);
    longint t1 = t0 + us(1);
    longint t2 = t0 + us(2);
    send(1, NEW_SESSION, 3, t0);
    send(1, NEW_SESSION, 1, t0 + FRAME_PERIOD);
    send(1, OLD_SESSION, OLD_LAST + 1, t0 + 2 * FRAME_PERIOD);
    send(0, OLD_SESSION, OLD_LAST + 1, t0 + 6 * FRAME_PERIOD);
    send(0, NEW_SESSION, 3, t0 + 7 * FRAME_PERIOD);
    lose(NEW_SESSION, 2);
    send_run(1, 4, NEW_LAST, t1);
    send_run(0, 4, NEW_LAST, t2);
  endfunction

  virtual function void reached();
    aw_feed_pkg::aw_feed_seq_model m = feed.seq;
    aw_feed_pkg::aw_feed_rtx rtx = feed.rtx_agent;
    super.reached();
    need(m.claim_points[chan].size() == 1 && m.claim_points[chan][0] == 1 && m.claim_lines[chan][0] == 1,
         "feed B's 4 confirms feed A's claim at 3, and the channel resyncs at feed B's lowest packet 1");
    need(m.resyncs == 1 && m.resync_cause[aw_feed_pkg::AW_RSY_CLAIM] == 1, "one resync, by the accepted claim");
    need(m.gaps_declared == 1 && m.gaps_completed == 1 && m.fills == 3,
         "one gap of 1 to 3, filled by the recovery line");
    need(m.requests.size() == 1 && m.requests[0].first == 1 && m.requests[0].count == 3,
         "one request, for 1 to 3");
    need(rtx.frames == 1 && rtx.matched == 1 && rtx.sent_back == 3, "one request seen on m_rtx and answered");
  endfunction
endclass

// One channel on feed A alone at full rate, 60-byte frames back to back with a quote frame every 64 packets,
// sequences 1 to 1,400 with 101 to 164 lost. Feed B carries nothing and stays down. The window fills at 1,125,
// about 19.7 us after 165 reveals the loss and before the gap timer runs out, so 1,125 declares 101 to 164 at
// once and is judged again behind the gap, and no packet is a forward jump. The gap's one request still waits
// for the reveal plus GAP_TIMER plus 1 us, and the recovery line answers it.
class aw_test_claim_down_loss extends aw_test_claim_base;
  string name = "top_claim_down_loss";
  localparam int CHAN = 17;
  localparam longint unsigned LAST = 1400;
  localparam longint unsigned LOST_FIRST = 101;
  localparam longint unsigned LOST_LAST = 164;
  localparam longint unsigned OVERFLOW = LOST_FIRST + 1024;
  localparam bit [15:0] KILL_AUTO = 16'h006C;

  aw_feed_pkg::aw_feed_plan plan;
  // ptp_time of the block's gap event 0x07 for the channel and of the first beat on m_rtx
  longint declared_at = -1;
  longint request_at = -1;

  function new(aw_env env);
    super.new(env);
  endfunction

  task read_reg(bit [15:0] addr, output bit [31:0] value);
    aw_feed_pkg::aw_feed_tests::apb.read(addr, value);
  endtask

  // one frame every 8 cycles; a lost packet leaves its slot empty
  function void traffic();
    plan.quote_every = 64;
    plan.next[CHAN] = 1;
    for (longint unsigned s = 1; s <= LAST; s++) begin
      bit lost = s >= LOST_FIRST && s <= LOST_LAST;
      void'(plan.put(CHAN, 8 * (s - 1), lost, 1));
    end
  endfunction

  // the gap event on the observation nets, and the first request beat
  task watch();
    forever begin
      @(posedge feed.vif[0].clk);
      if (declared_at < 0 && feed.ctl.seq_evt_valid[2] === 1'b1 &&
          feed.ctl.seq_evt_code[23:16] == aw_feed_pkg::AW_EVT_GAP_DECLARED && feed.ctl.seq_evt_data[68:64] == CHAN)
        declared_at = longint'(feed.ctl.ptp_time);
      if (request_at < 0 && feed.rtx.tvalid === 1'b1) request_at = longint'(feed.ctl.ptp_time);
    end
  endtask

  function void check_applied();
    longint unsigned seen[$] = feed.committed_seq[CHAN];
    bit in_order = seen.size() == LAST;
    foreach (seen[i]) if (seen[i] != i + 1) in_order = 0;
    $display("MEASURE %s_committed_packets %0d", name, seen.size());
    if (!in_order)
      feed.fail($sformatf("channel %0d: %0d packets committed, first %0d, last %0d, expected 1 to %0d once each in order",
                          CHAN, seen.size(), seen.size() != 0 ? seen[0] : 0, seen.size() != 0 ? seen[$] : 0, LAST));
  endfunction

  // The model's gap and request against the rule, then the block's event and request against the model's
  // reveal. The first beat must come within the 16 cycles of Retransmission requests of the cycle in which
  // ptp_time reaches the due time, which allows 17 cycles of ptp_time.
  function void reached();
    aw_feed_pkg::aw_feed_seq_model m = feed.seq;
    aw_feed_pkg::aw_feed_rtx rtx = feed.rtx_agent;
    aw_feed_pkg::aw_feed_gap g = m.all_gaps.size() != 0 ? m.all_gaps[0] : null;
    longint reveal = g != null ? g.reveal : -1;
    longint due = reveal + feed.gap_timer_ns + 1000;
    need(m.jumps == 0, "no packet of feed A dropped as a forward jump");
    need(m.claims_accepted == 0 && m.resyncs == 0, "no claim accepted, no resync");
    need(m.gaps_declared == 1 && m.gaps_completed == 1 && m.evidence_declarations == 1 && m.fills == 64,
         "one gap, declared by the window's overflow and recovered");
    need(g != null && g.lo == LOST_FIRST && g.hi == LOST_LAST && !g.by_time && feed.mark_ingress >= 0 &&
         g.declared == feed.mark_ingress && g.declared < reveal + feed.gap_timer_ns,
         "the gap of 101 to 164 declared by 1,125 as it is judged, before the gap timer runs out");
    need(m.requests.size() == 1 && m.requests[0].first == LOST_FIRST &&
         m.requests[0].count == int'(LOST_LAST - LOST_FIRST + 1) && !m.requests[0].retry && m.requests[0].due == due,
         "one request, for 101 to 164, due at the reveal plus GAP_TIMER plus 1 us");
    need(rtx.frames == 1 && rtx.matched == 1 && rtx.sent_back == 64, "one request seen on m_rtx and answered");
    need(!m.line_up[1] && feed.sent[1] == 0, "feed B down throughout");
    if (g == null) return;
    if (declared_at < feed.mark_ingress || declared_at >= reveal + feed.gap_timer_ns)
      feed.fail($sformatf("gap event 0x07 at %0d ns after the reveal, expected at or after 1,125's ingress (%0d ns) and before the gap timer (%0d ns)",
                          declared_at - reveal, feed.mark_ingress - reveal, feed.gap_timer_ns));
    if (request_at < due || real'(request_at - due) > 17 * 2.56)
      feed.fail($sformatf("first request beat at %0d ns after the reveal, due at %0d ns", request_at - reveal,
                          due - reveal));
    $display("MEASURE %s_model_declared_after_reveal_ns %0d", name, g.declared - reveal);
    $display("MEASURE %s_declared_after_reveal_ns %0d", name, declared_at - reveal);
    $display("MEASURE %s_request_after_reveal_ns %0d", name, request_at - reveal);
    $display("MEASURE %s_request_after_due_ns %0d", name, request_at - due);
  endfunction

  virtual task run();
    bit [31:0] kill_auto;
    bit [31:0] applied_before;
    bit [31:0] applied_after;
    bit [31:0] resyncs_read;
    bit [31:0] jumps_read;
    feed = env.feed_env;
    aw_feed_pkg::aw_feed_tests::start_directed(feed, 128, 100, us(1));
    read_reg(KILL_AUTO, kill_auto);
    read_reg(aw_feed_pkg::AW_FEED_COUNTER + 16'(4 * aw_feed_pkg::AW_CNT_APPLIED), applied_before);
    if (kill_auto != 0) feed.fail($sformatf("KILL_AUTO reads 0x%0h, expected its reset value 0", kill_auto));
    feed.phase_start = feed.cycle + 16;
    plan = new(feed);
    traffic();

    // the overflowing packet's ingress time
    feed.mark_line = 0;
    feed.mark_chan = CHAN;
    feed.mark_session = plan.session[CHAN];
    feed.mark_seq = OVERFLOW;
    fork
      watch();
    join_none
    aw_feed_pkg::aw_feed_rec_tests::finish(feed);
    read_reg(aw_feed_pkg::AW_FEED_COUNTER + 16'(4 * aw_feed_pkg::AW_CNT_APPLIED), applied_after);
    read_reg(aw_feed_pkg::AW_FEED_COUNTER + 16'(4 * aw_feed_pkg::AW_CNT_RESYNCS), resyncs_read);
    read_reg(aw_feed_pkg::AW_FEED_COUNTER + 16'(4 * (aw_feed_pkg::AW_CNT_SEQ + aw_feed_pkg::AW_SEQ_JUMP)), jumps_read);
    $display("MEASURE %s_applied_rise %0d", name, applied_after - applied_before);
    if (applied_after - applied_before != LAST)
      feed.fail($sformatf("COUNTER[17] rose by %0d, expected %0d", applied_after - applied_before, LAST));
    if (resyncs_read != 0) feed.fail($sformatf("COUNTER[59] reads %0d, expected no resync", resyncs_read));
    if (jumps_read != 0) feed.fail($sformatf("feed A forward jumps read %0d, expected none", jumps_read));
    reached();
    check_applied();

    aw_feed_pkg::aw_feed_tests::end_checks(feed, name);
    foreach (feed.resync_stamp[c])
      if (feed.resync_stamp[c] >= 0) feed.fail($sformatf("event log: resync (0x04) of channel %0d", c));
    aw_feed_pkg::aw_feed_tests::verdict(feed, name);
  endtask
endclass
