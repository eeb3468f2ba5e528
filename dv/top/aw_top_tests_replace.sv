// Contradicted claims that keep, lend or lose their lowest packet. The new session restarts at 2, as in the
// message model's cases, so that 2 to 5 are the sequences at stake, unless a test restarts it at 1. Old sequence 31 is the old session's last packet,
// which one line delivers late behind its own new-session packets.
class aw_test_claim_replace extends aw_test_claim_new_session;
  // first new sequence committed, and the resync point
  longint unsigned new_first = 2;
  longint unsigned point = 2;
  // line of the packet that confirms or accepts the claim
  int resync_line;
  // gaps the recovery line fills: first sequence and count of each request
  longint unsigned gap_first[$];
  int gap_count[$];

  function new(aw_env env);
    super.new(env);
    old_top = OLD_LAST + 1;
  endfunction

  function longint step(real k);
    return us(0.25 * k);
  endfunction

  // old 20 to the last old packet and then new_first to 10 committed once each and in order, the new ones in
  // the last epoch
  function void check_new_applied();
    longint unsigned want[$];
    longint unsigned seen[$] = feed.committed_seq[chan];
    int n = seen.size();
    string got = "";
    for (longint unsigned s = OLD_FIRST; s <= old_top; s++) want.push_back(s);
    for (longint unsigned s = new_first; s <= NEW_LAST; s++) want.push_back(s);
    foreach (seen[i]) got = {got, $sformatf(" %0d/%0d", seen[i], feed.committed_epoch[chan][i])};
    $display("MEASURE %s_committed_packets %0d", name, n);
    $display("%s: channel %0d committed sequence/epoch:%s", name, chan, got);
    if (seen != want) begin
      feed.fail($sformatf("channel %0d: committed sequences%s, expected %0d to %0d then %0d to %0d, each once", chan,
                          got, OLD_FIRST, old_top, new_first, NEW_LAST));
      return;
    end
    for (int i = n - int'(NEW_LAST - new_first + 1); i < n; i++)
      if (feed.committed_epoch[chan][i] != feed.committed_epoch[chan][n-1] ||
          feed.committed_epoch[chan][i] == feed.committed_epoch[chan][0])
        feed.fail($sformatf("channel %0d: new sequence %0d committed in epoch %0d, old stream in %0d, last record in %0d",
                            chan, seen[i], feed.committed_epoch[chan][i], feed.committed_epoch[chan][0],
                            feed.committed_epoch[chan][n-1]));
  endfunction

  task check_new_quotes();
    bit [3:0] epoch = feed.seq.ch[chan].epoch;
    int wrong = 0;
    if (feed.committed_epoch[chan].size() != 0) epoch = feed.committed_epoch[chan][$];
    for (longint unsigned s = new_first; s <= NEW_LAST; s++) begin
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

  // One accepted claim at the resync point and one resync, of cause 5, then exactly the listed gaps requested once and filled
  // by the recovery line. A request the block leaves out is never answered, so a gap that waits for it shows
  // as a missing sequence as well.
  virtual function void reached();
    aw_feed_pkg::aw_feed_seq_model m = feed.seq;
    aw_feed_pkg::aw_feed_rtx rtx = feed.rtx_agent;
    int asked = 0;
    bit requests_match = m.requests.size() == gap_first.size();
    super.reached();
    foreach (gap_count[i]) asked += gap_count[i];
    if (requests_match)
      foreach (m.requests[i])
        if (m.requests[i].first != gap_first[i] || m.requests[i].count != gap_count[i] || m.requests[i].retry)
          requests_match = 0;
    need(m.claim_points[chan].size() == 1 && m.claim_points[chan][0] == point &&
         m.claim_lines[chan][0] == resync_line,
         $sformatf("feed %s's packet resyncs the channel at %0d", resync_line == 0 ? "A" : "B", point));
    need(m.resyncs == 1 && m.resync_cause[aw_feed_pkg::AW_RSY_CLAIM] == 1, "one resync, by the accepted claim");
    need(m.gaps_declared == gap_first.size() && m.gaps_completed == gap_first.size() && m.fills == asked,
         "every gap filled by the recovery line");
    need(requests_match, "one request for each gap, none repeated");
    need(rtx.frames == gap_first.size() && rtx.matched == gap_first.size() && rtx.sent_back == asked,
         "every request seen on m_rtx and answered");
    foreach (m.requests[i])
      $display("MEASURE %s_request_%0d 0x%0h count %0d", name, i, m.requests[i].first, m.requests[i].count);
  endfunction

  // the block's resync event and COUNTER[59] against the single resync of the case
  task check_resync();
    bit [31:0] resyncs_read;
    longint at = -1;
    foreach (feed.seq.events[i])
      if (at < 0 && feed.seq.events[i].code == aw_feed_pkg::AW_EVT_RESYNC) at = feed.seq.events[i].at;
    aw_feed_pkg::aw_feed_tests::apb.read(aw_feed_pkg::AW_FEED_COUNTER + 16'(4 * aw_feed_pkg::AW_CNT_RESYNCS),
                                         resyncs_read);
    if (resyncs_read != 1) feed.fail($sformatf("COUNTER[59] reads %0d, expected one resync", resyncs_read));
    if (feed.resync_stamp[chan] < 0) feed.fail($sformatf("event log: no resync (0x04) of channel %0d", chan));
    else if (at >= 0 && feed.resync_stamp[chan] < at)
      feed.fail($sformatf("event log: resync of channel %0d stamped %0d ns, before the packet that made it (%0d ns)",
                          chan, feed.resync_stamp[chan], at));
    else if (at >= 0) $display("MEASURE %s_resync_after_packet_ns %0d", name, feed.resync_stamp[chan] - at);
  endtask

  virtual task run();
    feed = env.feed_env;
    aw_feed_pkg::aw_feed_tests::apb = new(feed.apb_vif);
    if (feed.rtx_agent == null) feed.rtx_agent = new(feed, feed.rtx);
    feed.rtx_agent.regs.randomize_fields();
    feed.n_configured = 1024;
    feed.rtx_agent.respond = 1;
    feed.rtx_agent.ready_percent = 60;
    feed.rtx_agent.rtt_cycles = us(20);
    feed.start();
    aw_feed_pkg::aw_feed_tests::bring_up(feed);
    feed.phase_start = feed.cycle + 16;
    old_stream();
    new_stream(us(10));
    aw_feed_pkg::aw_feed_rec_tests::finish(feed);
    reached();
    check_new_applied();
    check_new_quotes();

    feed.final_check();
    aw_feed_pkg::aw_feed_tests::check_counters(feed, name);
    aw_feed_pkg::aw_feed_tests::check_events(feed, name);
    check_resync();
    feed.measure(name);
    aw_feed_pkg::aw_feed_tests::measure_recovery(feed, name);
    if (feed.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d feed errors", feed.errors);
  endtask
endclass

// Feed A delivers old 31 in time, loses new 2 to 4 and then delivers 5. Feed B loses 4, delivers 2 (its claim)
// and 3, then 31 late, which contradicts that claim, and 5, which replaces it with a level claim at 5 that
// keeps 2 as its lowest packet. Feed A's 5 confirms that claim at its own sequence, so the channel resyncs at 2,
// and 2 to 4 are requested. Both lines then deliver 6 to 10.
class aw_test_claim_replaced_low extends aw_test_claim_replace;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_replaced_low";
    chan = 18;
    resync_line = 0;
    gap_first = '{2};
    gap_count = '{3};
  endfunction

  virtual function void new_stream(longint t0);
    longint t1 = t0 + step(6);
    send(0, OLD_SESSION, OLD_LAST + 1, t0);
    send(1, NEW_SESSION, 2, t0 + step(1));
    send(1, NEW_SESSION, 3, t0 + step(2));
    send(1, OLD_SESSION, OLD_LAST + 1, t0 + step(3));
    send(1, NEW_SESSION, 5, t0 + step(4));
    send(0, NEW_SESSION, 5, t0 + step(5));
    lose(NEW_SESSION, 4);
    for (longint unsigned s = 6; s <= NEW_LAST; s++) begin
      send(0, NEW_SESSION, s, t1 + FRAME_PERIOD * (s - 6));
      send(1, NEW_SESSION, s, t1 + 4 + FRAME_PERIOD * (s - 6));
    end
  endfunction
endclass

// The set-up of top_claim_replaced_low, but feed A delivers 4 (its claim) after feed B's 5, loses 2, and
// delivers 3, which moves its claim down to 3 with a run of 3 and 4, before its 5. Feed A's 5 confirms feed
// B's claim at 5 by its own sequence and through feed A's run, so the channel resyncs at the lower of the
// two lowest packets, feed B's 2, and 2 to 4 are requested.
class aw_test_claim_replaced_reach extends aw_test_claim_replace;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_replaced_reach";
    chan = 19;
    resync_line = 0;
    gap_first = '{2};
    gap_count = '{3};
  endfunction

  virtual function void new_stream(longint t0);
    longint t1 = t0 + step(8);
    send(0, OLD_SESSION, OLD_LAST + 1, t0);
    send(1, NEW_SESSION, 2, t0 + step(1));
    send(1, NEW_SESSION, 3, t0 + step(2));
    send(1, OLD_SESSION, OLD_LAST + 1, t0 + step(3));
    send(1, NEW_SESSION, 5, t0 + step(4));
    send(0, NEW_SESSION, 4, t0 + step(5));
    send(0, NEW_SESSION, 3, t0 + step(6));
    send(0, NEW_SESSION, 5, t0 + step(7));
    for (longint unsigned s = 6; s <= NEW_LAST; s++) begin
      send(0, NEW_SESSION, s, t1 + FRAME_PERIOD * (s - 6));
      send(1, NEW_SESSION, s, t1 + 4 + FRAME_PERIOD * (s - 6));
    end
  endfunction
endclass

// Feed B delivers old 31 in time. Feed A delivers new 4 (its claim) and 2 (the claim's lowest packet), loses
// 3 and 5, and then delivers 31 late, which contradicts its claim. Feed B loses 2 and delivers 3 (a level
// claim) ahead of feed A's 31, then 4 at 55 us and 5 at 107 us, so that it stays up through the 100 us line
// timeout and 5 is its claim's first successor after it. Feed B's 5 accepts its claim, and feed A's claim
// above it lends its lowest packet, so the channel resyncs at 2. The hole 2 to 4 is declared at once and 5
// is dropped as a duplicate. Both lines then deliver 6 to 10, and 6 reveals 5, which is requested in turn.
// Feed A carries nothing for 107 us and goes down meanwhile.
class aw_test_claim_accept_above extends aw_test_claim_replace;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_accept_above";
    chan = 20;
    resync_line = 1;
    gap_first = '{2, 5};
    gap_count = '{3, 1};
  endfunction

  virtual function void new_stream(longint t0);
    longint t1 = t0 + us(108);
    send(1, OLD_SESSION, OLD_LAST + 1, t0);
    send(0, NEW_SESSION, 4, t0 + step(1));
    send(0, NEW_SESSION, 2, t0 + step(2));
    send(1, NEW_SESSION, 3, t0 + step(3));
    send(0, OLD_SESSION, OLD_LAST + 1, t0 + step(4));
    send(1, NEW_SESSION, 4, t0 + us(55));
    send(1, NEW_SESSION, 5, t0 + us(107));
    for (longint unsigned s = 6; s <= NEW_LAST; s++) begin
      send(0, NEW_SESSION, s, t1 + FRAME_PERIOD * (s - 6));
      send(1, NEW_SESSION, s, t1 + 4 + FRAME_PERIOD * (s - 6));
    end
  endfunction

  virtual task run();
    env.feed_env.line_timeout_ns = 100000;
    super.run();
  endtask
endclass

// Feed A delivers old 31 in time, loses new 2 and then delivers 3. Feed B delivers 5 (its claim) and 2 (the claim's
// lowest packet), then 31 late, which contradicts that claim, and 3, which lies between the lowest packet and
// the claim and replaces it with a level claim at 3 that keeps 2 as its lowest packet. Feed A's 3 confirms that
// claim at its own sequence, so the channel resyncs at 2, and 2 alone is requested. Both lines then deliver 4
// to 10.
class aw_test_claim_replaced_below extends aw_test_claim_replace;
  function new(aw_env env);
    super.new(env);
    name = "top_claim_replaced_below";
    chan = 22;
    resync_line = 0;
    gap_first = '{2};
    gap_count = '{1};
  endfunction

  virtual function void new_stream(longint t0);
    longint t1 = t0 + step(6);
    send(0, OLD_SESSION, OLD_LAST + 1, t0);
    send(1, NEW_SESSION, 5, t0 + step(1));
    send(1, NEW_SESSION, 2, t0 + step(2));
    send(1, OLD_SESSION, OLD_LAST + 1, t0 + step(3));
    send(1, NEW_SESSION, 3, t0 + step(4));
    send(0, NEW_SESSION, 3, t0 + step(5));
    for (longint unsigned s = 4; s <= NEW_LAST; s++) begin
      send(0, NEW_SESSION, s, t1 + FRAME_PERIOD * (s - 4));
      send(1, NEW_SESSION, s, t1 + 4 + FRAME_PERIOD * (s - 4));
    end
  endfunction
endclass

// Feed B carries a forged session 8 claim at 0 between its old 20 and 21, and its 21 contradicts it at once. The
// line timeout is 20 us and the new stream starts 22.4 us after the forged packet, while both lines are still up.
// Feed B loses new 1 and delivers 2, which replaces the aged contradicted claim with a claim at 2 that keeps
// nothing of it. Feed A delivers 1 (its claim) and 2, which confirms feed B's claim through feed A's run, so the
// channel resyncs at 1 and 1 alone is requested. Sequence 0 is never requested. Both lines then deliver 3 to 10.
class aw_test_claim_replaced_aged extends aw_test_claim_replace;
  localparam real FORGED_US = 2.4;
  localparam real NEW_US = 24.8;
  localparam longint LINE_TIMEOUT_NS = 20000;

  function new(aw_env env);
    super.new(env);
    name = "top_claim_replaced_aged";
    chan = 21;
    resync_line = 0;
    new_first = 1;
    point = 1;
    old_top = OLD_LAST;
    gap_first = '{1};
    gap_count = '{1};
  endfunction

  virtual function void old_stream();
    bit [7:0] m[$];
    for (longint unsigned s = OLD_FIRST; s <= OLD_LAST; s++) begin
      longint t = us(2 + 0.5 * (s - OLD_FIRST));
      send(0, OLD_SESSION, s, t);
      send(1, OLD_SESSION, s, t + us(0.25));

      // forged claim, never kept for retransmission
      if (s == OLD_FIRST) begin
        quote(NEW_SESSION, 0, m);
        feed.place(1, aw_feed_pkg::aw_feed_build::make(1, chan, NEW_SESSION, 0, m), feed.phase_start + us(FORGED_US));
      end
    end
  endfunction

  virtual function void reached();
    longint resync_at = -1;
    bit down_before = 0;
    super.reached();
    foreach (feed.seq.events[i]) begin
      if (resync_at < 0 && feed.seq.events[i].code == aw_feed_pkg::AW_EVT_RESYNC) resync_at = feed.seq.events[i].at;
      if (resync_at < 0 && feed.seq.events[i].code == aw_feed_pkg::AW_EVT_LINE_DOWN) down_before = 1;
    end
    need(resync_at >= 0 && !down_before, "both feed lines stay up until the change");
    need(feed.seq.session_claims == 3, "three session claim packets: the forged 0, feed B's 2 and feed A's 1");
  endfunction

  virtual function void new_stream(longint t0);
    longint start = us(NEW_US);
    longint t1 = start + step(3);
    send(1, NEW_SESSION, 2, start);
    send(0, NEW_SESSION, 1, start + step(1));
    send(0, NEW_SESSION, 2, start + step(2));
    for (longint unsigned s = 3; s <= NEW_LAST; s++) begin
      send(0, NEW_SESSION, s, t1 + FRAME_PERIOD * (s - 3));
      send(1, NEW_SESSION, s, t1 + 4 + FRAME_PERIOD * (s - 3));
    end
  endfunction

  virtual task run();
    env.feed_env.line_timeout_ns = LINE_TIMEOUT_NS;
    super.run();
  endtask
endclass
