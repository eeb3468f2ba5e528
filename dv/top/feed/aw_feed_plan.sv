// packets of the exchange laid onto the feed lines by a test, in cycles from the run's start
class aw_feed_plan;
  aw_feed_env env;
  bit [31:0] session[AW_FEED_CHANNELS];
  longint unsigned next[AW_FEED_CHANNELS];
  int lead = 0;
  int skew = 0;
  // one quote on every n-th sequence of a channel, none when zero
  int quote_every = 4;
  int joint_lost;
  int line_lost[2];
  bit [7:0] empty[$];

  function new(aw_feed_env env);
    this.env = env;
    for (int c = 0; c < AW_FEED_CHANNELS; c++) begin
      session[c] = 32'h5E55_0000 + c;
      next[c] = 64'h0123_4567_0000_0000 + 64'h10_0000 * c + $urandom_range(0, 4095);
      env.rtx_agent.lib_first[c] = next[c];
    end
  endfunction

  static function int us(real t);
    return int'(t * 390.625);
  endfunction

  function void quote(int chan, longint unsigned seq, ref bit [7:0] m[$]);
    bit [7:0] b[32];
    bit [15:0] inst = 16'(chan + AW_FEED_CHANNELS * (seq % 4));
    bit [31:0] bid = 32'(1000 + seq % 5000);
    foreach (b[i]) b[i] = 0;
    b[0] = 1;
    b[1] = 32;
    {b[3], b[2]} = inst;
    {b[11], b[10], b[9], b[8]} = bid;
    {b[15], b[14], b[13], b[12]} = 32'd100;
    {b[19], b[18], b[17], b[16]} = bid + 5;
    {b[23], b[22], b[21], b[20]} = 32'd200;
    foreach (b[i]) m.push_back(b[i]);
  endfunction

  // the next packet of a channel, sent on the lines not lost at cycle t (lead) and t + skew (lag)
  function longint unsigned put(int chan, longint t, bit lose_a = 0, bit lose_b = 0);
    longint unsigned seq = next[chan]++;
    put_seq(chan, seq, session[chan], t, lose_a, lose_b);
    return seq;
  endfunction

  function void put_seq(int chan, longint unsigned seq, bit [31:0] sess, longint t, bit lose_a, bit lose_b);
    bit [7:0] m[$];
    bit lose[2];
    aw_feed_frame f;
    lose[0] = lose_a;
    lose[1] = lose_b;
    if (quote_every > 0 && seq % quote_every == 0) quote(chan, seq, m);
    f = aw_feed_build::make(0, chan, sess, seq, m);
    env.rtx_agent.remember(chan, sess, seq, f);
    if (lose_a && lose_b) joint_lost++;
    for (int l = 0; l < 2; l++) begin
      if (lose[l]) begin
        line_lost[l]++;
        continue;
      end
      if (l != 0) f = aw_feed_build::make(l, chan, sess, seq, m);
      env.place(l, f, env.phase_start + t + (l == lead ? 0 : skew));
    end
  endfunction

  // a packet on one line only, with its own sequence and session
  function void put_one(int line, int chan, longint unsigned seq, bit [31:0] sess, longint t);
    bit [7:0] m[$];
    aw_feed_frame f;
    if (quote_every > 0 && seq % quote_every == 0) quote(chan, seq, m);
    f = aw_feed_build::make(line, chan, sess, seq, m);
    env.rtx_agent.remember(chan, sess, seq, f);
    env.place(line, f, env.phase_start + t);
  endfunction

  // steady traffic: channels from..to in turn, one packet every 'period' cycles, from t0 to t1
  function void steady(int from, int to, int period, longint t0, longint t1);
    int c = from;
    for (longint t = t0; t < t1; t += period) begin
      void'(put(c, t));
      c = c == to ? from : c + 1;
    end
  endfunction
endclass

// directed tests of gap recovery, resync and claims
class aw_feed_rec_tests;
  static function int us(real t);
    return aw_feed_plan::us(t);
  endfunction

  // knobs of a test that builds its own traffic; returns 0 when the name is not one of these
  static function bit setup(string name, aw_feed_env env);
    aw_feed_rtx rtx = env.rtx_agent;
    string directed[$] = '{"feed_session_gap", "feed_watermark", "feed_forged_claim", "feed_retry_dead",
                            "feed_gap_large", "feed_gaps_nine", "feed_reset_merge", "feed_dr09", "feed_dr11",
                            "feed_sr1", "feed_sr2", "feed_sr4", "feed_hostile", "feed_below_e", "feed_holes33",
                            "feed_window", "feed_ingress", "feed_same_edge", "feed_claim_replay", "feed_walk",
                            "feed_vf1_joint", "feed_vf1_watermark", "feed_claim_kinds", "feed_sweep_owed",
                            "feed_claim_lagging", "feed_stall_free", "feed_claim_low"};
    int found[$] = directed.find_index() with (item == name);
    if (found.size() == 0) return 0;
    env.n_configured = 128;
    rtx.respond = 1;
    rtx.ready_percent = 60;
    rtx.rtt_cycles = us(20);
    case (name)
      "feed_session_gap": rtx.rtt_cycles = us(80);
      "feed_walk": env.gap_timer_ns = 60000;
      "feed_stall_free": env.gap_timer_ns = 60000;
      "feed_claim_low": ;
      "feed_claim_kinds": ;
      "feed_sweep_owed": begin
        env.seq.epoch_budget = 1;
        rtx.rtt_cycles = us(40);
        rtx.ready_percent = 100;
      end
      "feed_vf1_joint": begin
        rtx.rtt_cycles = us(20);
        rtx.rtt_jitter = us(5);
        rtx.ready_percent = 100;
      end
      "feed_vf1_watermark": begin
        env.seq.watermark_allowed = 1;
        rtx.rtt_cycles = us(40);
        rtx.pace_cycles = 64;
        rtx.ready_percent = 100;
      end
      "feed_watermark": begin
        env.seq.watermark_allowed = 1;
        rtx.rtt_cycles = us(40);
        rtx.pace_cycles = us(2);
      end
      "feed_forged_claim": env.line_timeout_ns = 100000;
      "feed_retry_dead": begin
        env.retry_timer_ns = 30000;
        rtx.drop_rate = 1.0;
      end
      "feed_gap_large": ;
      "feed_gaps_nine": rtx.rtt_cycles = us(150);
      "feed_reset_merge": rtx.pace_cycles = us(1);
      "feed_dr09": rtx.rtt_cycles = us(10);
      "feed_dr11": rtx.rtt_cycles = us(25);
      "feed_sr1": env.line_timeout_ns = 100000;
      "feed_sr2": begin
        env.seq.watermark_allowed = 1;
        env.retry_timer_ns = 1000000;
        rtx.rtt_cycles = us(150);
      end
      "feed_sr4": rtx.rtt_cycles = us(10);
      "feed_below_e": env.line_timeout_ns = 50000;
      "feed_holes33": ;
      "feed_window": ;
      "feed_ingress": ;
      "feed_same_edge": ;
      "feed_claim_replay": env.line_timeout_ns = 100000;
      "feed_claim_lagging": env.line_timeout_ns = 100000;
      "feed_hostile": begin
        env.retry_timer_ns = 40000;
        rtx.rtt_cycles = us(15);
        rtx.rtt_jitter = us(10);
        rtx.ready_percent = 40;
        rtx.drop_rate = 0.15;
        rtx.dup_rate = 0.2;
        rtx.delay_rate = 0.2;
        rtx.delay_cycles = us(30);
        rtx.corrupt_rate = 0.2;
        rtx.wrong_session_rate = 0.2;
        rtx.unrequested_rate = 0.3;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  static task run(string name, aw_feed_env env);
    aw_feed_plan plan;
    env.start();
    env.phase_start = env.cycle + 16;
    plan = new(env);
    case (name)
      "feed_session_gap": session_gap(env, plan);
      "feed_watermark": watermark(env, plan);
      "feed_forged_claim": forged_claim(env, plan);
      "feed_retry_dead": retry_dead(env, plan);
      "feed_gap_large": gap_large(env, plan);
      "feed_gaps_nine": gaps_nine(env, plan);
      "feed_reset_merge": begin
        reset_merge(env, plan);
        return;
      end
      "feed_dr09": dr09(env, plan);
      "feed_dr11": dr11(env, plan);
      "feed_sr1": sr1(env, plan);
      "feed_sr2": sr2(env, plan);
      "feed_sr4": sr4(env, plan);
      "feed_hostile": hostile(env, plan);
      "feed_below_e": below_e(env, plan);
      "feed_holes33": holes33(env, plan);
      "feed_window": window(env, plan);
      "feed_ingress": ingress(env, plan);
      "feed_same_edge": same_edge(env, plan);
      "feed_claim_replay": claim_replay(env, plan);
      "feed_claim_lagging": claim_lagging(env, plan);
      "feed_walk": walk(env, plan);
      "feed_stall_free": stall_free(env, plan);
      "feed_claim_low": claim_low(env, plan);
      "feed_claim_kinds": claim_kinds(env, plan);
      "feed_sweep_owed": sweep_owed(env, plan);
      "feed_vf1_joint": vf1(env, plan, 6000);
      "feed_vf1_watermark": vf1(env, plan, 10000);
      default: ;
    endcase
    finish(env);
    $display("MEASURE %s_joint_losses %0d", name, plan.joint_lost);
    reached(name, env);
    if (name == "feed_session_gap") new_session_whole(env, name, '{2, 3, 4, 6});
    if (name == "feed_claim_kinds") new_session_whole(env, name, '{8, 9, 10});
    if (name == "feed_claim_low") new_session_whole(env, name, '{12, 13}, 100);
    if (name == "feed_walk") walk_time(env, plan);
    if (name == "feed_stall_free") stall_free_check(env, plan);
    if (name == "feed_sweep_owed") sweep_time(env);
  endtask

  static function void need(aw_feed_env env, bit ok, string what);
    if (!ok) env.fail($sformatf("the test did not reach its case: %s", what));
  endfunction

  // each test must have reached the case it was written for
  static function void reached(string name, aw_feed_env env);
    aw_feed_seq_model m = env.seq;
    case (name)
      "feed_session_gap": begin
        need(env, m.gaps_declared == 3 && m.gaps_completed == 2,
             "an old-session gap cancelled by the change, and two new-session losses recovered");
        need(env, m.resync_cause[AW_RSY_CLAIM] == 4 && m.resyncs == 4, "one accepted session claim per channel");
        need(env, m.recovery_drops >= 3, "late old-session answers dropped");
      end
      "feed_walk": begin
        need(env, m.held_count >= 1023 && m.resyncs == 1 && m.resync_cause[AW_RSY_CLAIM] == 1,
             "1,023 packets held on one channel, then a session change");
        need(env, m.jumps >= 1 && m.request_frames == 0 && m.gaps_declared == 0,
             "a forged jump, and no gap");
        need(env, m.recovery_drops > 1000, "recovery line at full rate");
      end
      "feed_stall_free": begin
        need(env, m.held_count >= 1023 && m.resyncs == 1 && m.resync_cause[AW_RSY_CLAIM] == 1,
             "1,023 packets held on one channel, then a session change");
        need(env, m.jumps >= 1 && m.request_frames == 0 && m.gaps_declared == 0, "a forged jump, and no gap");
        need(env, m.recovery_drops > 1000, "recovery line at full rate");
      end
      "feed_sweep_owed": begin
        need(env, m.resync_cause[AW_RSY_CLAIM] == 17 && m.ch[11].owed_since >= 0,
             "17 session changes in a row, the last two owed to the sweep");
        need(env, m.gaps_declared == 1 && m.gaps_completed == 1, "one gap that holds the backlog back");
      end
      "feed_claim_kinds": begin
        need(env, m.resync_cause[AW_RSY_CLAIM] == 4 && m.resyncs == 4,
             "one accepted session claim per channel, and channel 10's jump accepted beside its session claim");
        need(env, m.jumps >= 2 && m.gaps_declared == 2 && m.gaps_completed == 2,
             "a forged jump on each claiming line, and the two new packets lost on feed B and the confirming packet recovered");
      end
      "feed_vf1_joint": begin
        need(env, m.gaps_declared == 1 && m.evidence_declarations == 1 && m.requests.size() == 1 &&
             m.requests[0].count == 500, "500 packets lost on both lines declared by evidence and requested");
        need(env, m.resyncs == 0, "no resync");
      end
      "feed_vf1_watermark": begin
        need(env, m.gaps_declared == 1 && m.evidence_declarations == 1, "the joint loss declared by evidence");
        need(env, m.watermark_resyncs == 1 && m.resyncs == 1, "one watermark resync during the merge");
        need(env, m.fills > 0 && m.fills < 500, "the resync falls inside the merge");
      end
      "feed_watermark": begin
        need(env, m.watermark_resyncs == 1, "one watermark resync");
        // the channel's queue behind the gap is the buffer's occupancy, one cell a packet
        need(env, m.watermark_dropped > 3584 - 160 && m.watermark_dropped <= 3584,
             $sformatf("%0d packets dropped by the watermark resync, seven eighths of 4,096 cells is 3,584",
                       m.watermark_dropped));
      end
      "feed_forged_claim": begin
        need(env, m.jumps >= 17, "forged jumps on feed A");
        need(env, m.claims_accepted == 1, "one claim accepted after 16 successors");
      end
      "feed_retry_dead": begin
        need(env, m.request_frames == 4, "a request and three retries");
        need(env, m.resync_cause[AW_RSY_RETRIES] == 1, "one resync for exhausted retries");
      end
      "feed_gap_large": begin
        need(env, m.resync_cause[AW_RSY_CLAIM] == 1, "the 4,100-packet loss resyncs by a confirmed claim");
        need(env, m.gaps_declared == 1 && m.requests[0].count == 1000, "one request for 1,000 packets");
      end
      "feed_gaps_nine": begin
        need(env, m.gaps_declared == 9, "eight gaps, then one more after the slots free");
        need(env, m.resync_cause[AW_RSY_NO_SLOT] == 1, "the ninth gap finds no slot");
      end
      "feed_dr09": need(env, m.gaps_declared == 3, "three gaps declared by the other line's copy");
      "feed_dr11": need(env, m.gaps_declared == 8 && m.gaps_completed == 8, "eight gaps recovered");
      "feed_sr1": need(env, m.claims_accepted == 1 && m.gaps_declared == 2,
                       "a claim accepted at the timeout, its hole declared at once, and the accepting packet's own hole");
      "feed_sr2": begin
        need(env, m.watermark_resyncs == 2, "watermark resyncs of channels 9 and 10");
        need(env, m.gaps_declared == 3, "gaps 1 and 3 of channel 9 and the gap of channel 10");
      end
      "feed_sr4": need(env, m.gaps_declared == 1, "one gap declared by time");
      "feed_hostile": need(env, m.gaps_declared >= 5 && env.rtx_agent.hostile >= 5, "hostile answers to gaps");
      "feed_below_e": need(env, m.resync_cause[AW_RSY_BELOW_E] == 1 && m.gaps_declared == 1,
                           "one resync to the lowest packet below E, then its successors requested");
      "feed_holes33": need(env, m.resync_cause[AW_RSY_HOLES] == 1, "one resync for a 33rd hole record");
      "feed_ingress": need(env, m.gaps_declared == 1 && m.held_count == 5 && m.undecided[0] == 0,
                            "one hole revealed by a long frame, declared by time after four held packets");
      "feed_same_edge": need(env, m.gaps_declared == 3, "three holes declared by a feed B packet of a feed A edge");
      "feed_claim_replay": begin
        need(env, m.claims_accepted == 2 && m.resync_cause[AW_RSY_CLAIM] == 2,
             "a jump claim accepted at the line timeout while the other line replays old packets, and a session claim");
        need(env, m.gaps_declared == 3 && m.gaps_completed == 3,
             "the claim's hole, the accepting packet's own hole and the loss near the last sequence");
        need(env, m.last_seq_drops == 4, "the last sequence on both lines of two channels");
        need(env, m.resync_cause[AW_RSY_BELOW_E] == 0, "no resync of lines below E");
      end
      "feed_claim_low": begin
        need(env, m.resync_cause[AW_RSY_CLAIM] == 2 && m.resyncs == 2, "one accepted session claim per channel");
        need(env, m.refused_confirms >= 1 && m.request_frames == 0,
             "a forged low packet on the lagging line that confirms nothing, and no request");
      end
      "feed_claim_lagging": begin
        need(env, m.jumps == 2 && m.session_claims == 2,
             "a forged jump and a forged session change on the lagging line, each followed by a successor");
        need(env, m.claims_accepted == 0 && m.resyncs == 0 && m.gaps_declared == 0,
             "both claims cleared by the lagging line's next packets, no resync");
      end
      "feed_window": begin
        need(env, m.gaps_declared == 2 && m.gaps_completed == 2 && m.requests.size() == 2 &&
             m.requests[0].count == 985, "a loss of 985 packets at one thirty-second of line rate recovered by one request");
        need(env, m.requests.size() == 2 && m.requests[1].count == 100 && m.evidence_declarations == 2 && m.resyncs == 0,
             "a loss of 100 packets at full line rate declared by feed B's copy and recovered without a resync");
      end
      default: ;
    endcase
  endfunction

  static task finish(aw_feed_env env);
    env.sort_lines();
    do @(negedge env.vif[0].clk); while (env.lines_busy());
    env.drain();
  endtask

  // Session changes on both lines, one packet every 0.5 us, with the first packet of the new
  // session at 100 us. Channel 2 has no skew. On channel 3 feed A leads by 5 us and loses the last
  // three old packets, so feed B's copies arrive at E while A's claim stands, and both lines lose
  // new sequence 10. On channel 4 feed B leads by 19.999 us and loses new sequence 1, so feed A's
  // claim at 1 runs up to feed B's claim and the channel resyncs at 1. On channel 6 feed A leads by
  // 5 us, and a 3-packet loss on both lines 30 us before the change is still waiting for its 80 us
  // round trip.
  static function void session_gap(aw_feed_env env, aw_feed_plan plan);
    int chans[4] = '{2, 3, 4, 6};
    int skews[4] = '{0, us(5), 7812, us(5)};
    int leads[4] = '{0, 0, 1, 0};
    for (int i = 0; i < 400; i++) begin
      longint t = us(0.5 * i);
      for (int k = 0; k < 4; k++) begin
        int c = chans[k];
        bit lose_a = 0;
        bit lose_b = 0;
        plan.skew = skews[k];
        plan.lead = leads[k];
        if (i == 200) begin
          plan.session[c] = 32'h5E55_1000 + c;
          plan.next[c] = 1;
        end
        if (c == 3 && i >= 197 && i < 200) lose_a = 1;
        if (c == 3 && plan.next[c] == 10 && i >= 200) {lose_a, lose_b} = 2'b11;
        if (c == 4 && i == 200) lose_b = 1;
        if (c == 6 && i >= 140 && i < 143) {lose_a, lose_b} = 2'b11;
        void'(plan.put(c, t + 40 * k, lose_a, lose_b));
      end
    end
    plan.skew = 0;
    plan.lead = 0;
  endfunction

  // Jump and session claims on one line. Each line keeps a jump claim and a session claim apart,
  // so a forged jump of the old session on the line that holds a session claim leaves it standing:
  // on channel 8 feed A leads by 5 us and forges 2 us after the first new packet, and on channel 9
  // feed B does the same. The lagging line's sequence 1 confirms the session claim, and every new
  // packet is applied. On channel 10 both lines jump 5,000 ahead 5 us before the session change
  // and feed A leads by 5 us, so feed B's jump confirms feed A's jump claim beside feed A's session
  // claim, and feed B's new sequence 3 then confirms the session claim. Feed B loses new sequences
  // 1 and 2, so they are requested and recovered.
  static function void claim_kinds(aw_feed_env env, aw_feed_plan plan);
    for (int i = 0; i < 400; i++) begin
      longint t = us(0.5 * i);
      for (int c = 8; c < 11; c++) begin
        bit lose_b = 0;
        // channel 10's copies on feed B come 40 cycles later still, after feed A's first new packet
        plan.skew = us(5) + (c == 10 ? 40 : 0);
        plan.lead = c == 9;
        if (c == 10 && i == 190) plan.next[c] += 5000;
        if (i == 200) begin
          plan.session[c] = 32'h5E55_4000 + c;
          plan.next[c] = 1;
        end
        if (c == 10 && i >= 200 && plan.next[c] <= 2) lose_b = 1;
        void'(plan.put(c, t + (c == 10 ? 0 : 60 * (c - 7)), 0, lose_b));
      end
    end
    plan.put_one(0, 8, env.rtx_agent.lib_first[8] + 70000, 32'h5E55_0008, us(102) + 7);
    plan.put_one(1, 9, env.rtx_agent.lib_first[9] + 70000, 32'h5E55_0009, us(102) + 67);
    plan.skew = 0;
    plan.lead = 0;
  endfunction

  // sweeper share: both lines carry channel 12 in frames of 45 quotes back to back, and one of its
  // packets is lost on both lines, so about 3,000 cells of quotes queue behind its gap until the
  // answer comes 40 us after the request. Just after that answer releases the queue, channel 11
  // changes session 17 times in 17 consecutive packets on both lines, each confirmed at its own
  // edge, so advances 16 and 17 are owed to the sweep while the decoder works through the backlog.
  // Channel 11 goes on between the long frames, and its records show when the owed advances are made.
  static function void sweep_owed(aw_feed_env env, aw_feed_plan plan);
    longint t = 0;
    longint reveal = -1;
    longint burst;
    longint stop;
    bit [7:0] m[$];
    plan.quote_every = 0;
    for (int i = 0; i < 20; i++) begin
      for (int c = 11; c < 13; c++) void'(plan.put(c, t + 8 * (c - 11)));
      t += 64;
    end
    burst = -1;
    stop = t + 60000;
    for (int i = 0; t < stop; i++) begin
      longint unsigned seq12 = plan.next[12]++;
      bit lose = i == 10;
      m.delete();
      for (int k = 0; k < 45; k++) plan.quote(12, seq12 + k, m);
      if (!lose) begin
        aw_feed_frame f;
        env.rtx_agent.remember(12, plan.session[12], seq12, aw_feed_build::make(0, 12, plan.session[12], seq12, m));
        for (int l = 0; l < 2; l++) begin
          f = aw_feed_build::make(l, 12, plan.session[12], seq12, m);
          env.place(l, f, env.phase_start + t);
        end
      end else begin
        env.rtx_agent.remember(12, plan.session[12], seq12, aw_feed_build::make(0, 12, plan.session[12], seq12, m));
        plan.joint_lost++;
      end
      if (i == 11) reveal = t + 187;
      t += 188;
      if (reveal >= 0 && burst < 0 && t >= reveal + us(61.5)) begin
        burst = t;
        for (int k = 1; k <= 17; k++) begin
          // each session starts at its own sequence, so that the records of cut streams differ
          plan.session[11] = 32'h5E55_5000 + k;
          plan.next[11] = 100 * k;
          void'(plan.put(11, t));
          t += 8;
        end
        env.idle_from = env.phase_start + burst + 500;
        env.idle_to = env.phase_start + burst + 5000;
      end else begin
        void'(plan.put(11, t));
        t += 8;
      end
    end
  endfunction

  // the owed advances are made within two sweep passes of the table under the backlog
  static function void sweep_time(aw_feed_env env);
    aw_feed_chan st = env.seq.ch[11];
    longint bound = 2 * 16 * env.n_inst + 1024;
    longint delay;
    void'($value$plusargs("feed_sweep_bound=%d", bound));
    $display("MEASURE feed_sweep_owed_bound_cycles %0d", bound);
    $display("MEASURE feed_sweep_owed_commit_idle_max_cycles %0d", env.idle_run_max);
    if (env.idle_run_max >= 64)
      env.fail($sformatf("the feed backlog emptied: %0d cycles without a commit", env.idle_run_max));
    if (st.advanced_at < 0) begin
      env.fail("the owed epoch advances were never seen in the channel's records");
      return;
    end
    delay = longint'(real'(st.advanced_at - st.owed_since) / 2.56);
    $display("MEASURE feed_sweep_owed_advance_cycles %0d", delay);
    // channel 11 sends a packet every 196 cycles, so the advance is seen up to that much later
    if (delay > bound + 196)
      env.fail($sformatf("owed epoch advances made %0d cycles after the resync, bound %0d", delay, bound));
  endfunction

  // every packet of the new session, from sequence 1, committed once and in order in the last epoch
  static function void new_session_whole(aw_feed_env env, string name, int chans[$], longint unsigned first = 1,
                                         int count = 200);
    foreach (chans[k]) begin
      int c = chans[k];
      int n = env.committed_seq[c].size();
      bit [3:0] last_epoch;
      longint unsigned want = first;
      if (n == 0) begin
        env.fail($sformatf("channel %0d: nothing committed", c));
        continue;
      end
      last_epoch = env.committed_epoch[c][n-1];
      foreach (env.committed_seq[c][i]) begin
        if (env.committed_epoch[c][i] != last_epoch) continue;
        if (env.committed_seq[c][i] != want) begin
          env.fail($sformatf("channel %0d: new-session packet %0d committed where %0d was due", c,
                             env.committed_seq[c][i], want));
          break;
        end
        want++;
      end
      $display("MEASURE %s_chan%0d_new_session_packets %0d", name, c, want - first);
      if (want - first != count)
        env.fail($sformatf("channel %0d: %0d of %0d new-session packets committed", c, want - first, count));
    end
  endfunction

  // RV-11: all three lines at full rate with 60-byte frames over 32 channels. Feed A loses the
  // packet at E of channel 5 and delivers the next 1,023, which are held because the gap timer is
  // 60 us. Feed B lags by 25 us, so its copy of the missing packet starts an advance over all 1,023,
  // and feed A sends a forged far-future packet of the channel 40 ns later. Ten microseconds on,
  // the channel changes session on both lines. The recovery line repeats old packets throughout,
  // which are all dropped.
  // Feed A also loses its packets of the channel between its burst and feed B's fill. Each would lie
  // beyond the full window and declare the hole at E at once. Feed B delivers them later, and they
  // fill the hole that feed A's next packet of the channel reveals.
  static int walk_chan = 5;
  static longint unsigned walk_first;

  static function void walk(aw_feed_env env, aw_feed_plan plan);
    longint t = 0;
    longint walk_at;
    int c = 0;
    plan.quote_every = 0;
    plan.skew = us(25);
    for (int i = 0; i < 640; i++) begin
      void'(plan.put(i % 32, t));
      t += 8;
    end
    walk_first = plan.put(walk_chan, t, 1, 0);
    t += 8;
    for (int i = 0; i < 1023; i++) begin
      void'(plan.put(walk_chan, t));
      t += 8;
    end
    walk_at = t - 8 * 1024 + plan.skew;
    plan.put_one(0, walk_chan, plan.next[walk_chan] + 100000, plan.session[walk_chan], walk_at + 16);
    for (int i = 0; t < walk_at + us(80); i++) begin
      if (t >= walk_at + us(10) && plan.session[walk_chan] == 32'h5E55_0000 + walk_chan) begin
        plan.session[walk_chan] = 32'h5E55_3000 + walk_chan;
        plan.next[walk_chan] = 1;
      end
      void'(plan.put(i % 32, t, i % 32 == walk_chan && t < walk_at, 0));
      t += 8;
    end
    for (longint r = 2000; r < t + plan.skew; r += 8) begin
      int k = $urandom_range(0, 31);
      aw_feed_frame f = aw_feed_build::make(2, k, 32'h5E55_0000 + k, env.rtx_agent.lib_first[k], plan.empty);
      env.place(2, f, env.phase_start + r);
    end
  endfunction

  // the advance over the held packets ends within the assumed bound
  static function void walk_time(aw_feed_env env, aw_feed_plan plan);
    longint bound = 8704;
    longint start = -1;
    longint stop = -1;
    void'($value$plusargs("feed_walk_bound=%d", bound));
    foreach (env.committed_seq[walk_chan][i]) begin
      if (env.committed_seq[walk_chan][i] == walk_first && start < 0) start = env.committed_cycle[walk_chan][i];
      if (env.committed_seq[walk_chan][i] == walk_first + 1023 && stop < 0) stop = env.committed_cycle[walk_chan][i];
    end
    if (start < 0 || stop < 0) begin
      env.fail("the walked packets were not committed");
      return;
    end
    $display("MEASURE feed_walk_cycles %0d", stop - start);
    $display("MEASURE feed_walk_bound_cycles %0d", bound);
    if (stop - start > bound)
      env.fail($sformatf("the advance over 1,023 held packets took %0d cycles to commit, bound %0d", stop - start,
                         bound));
  endfunction

  // RV-11 with the resync behind the walk. Both feed lines carry all 32 channels at full rate, feed B
  // 40 cycles behind, and the recovery line repeats old packets throughout. Feed A then carries only
  // channel 6 for 1,023 packets while feed B carries the other channels, and the packet before them
  // is lost on both lines, so they are held behind one hole (the gap timer is 60 us). Feed B's late
  // copy of the missing packet starts the advance over all 1,023, and both lines return to every
  // channel. A forged far-future packet of the channel comes on feed B 1 us into the walk, and the
  // channel changes session on both lines 2 us into it, so the accepted claim's resync must wait for
  // the walk while every line keeps delivering.
  static int stall_chan = 6;
  static longint unsigned stall_first;
  static longint stall_at;

  static function void stall_free(aw_feed_env env, aw_feed_plan plan);
    longint t = 0;
    int c = 0;
    plan.quote_every = 0;
    plan.skew = 40;
    for (int i = 0; i < 640; i++) begin
      void'(plan.put(i % 32, t));
      t += 8;
    end
    stall_first = plan.next[stall_chan]++;
    env.rtx_agent.remember(stall_chan, plan.session[stall_chan], stall_first,
                           aw_feed_build::make(0, stall_chan, plan.session[stall_chan], stall_first, plan.empty));
    for (int i = 0; i < 1023; i++) begin
      plan.put_one(0, stall_chan, plan.next[stall_chan]++, plan.session[stall_chan], t);
      if (c == stall_chan) c = (c + 1) % 32;
      void'(plan.put(c, t, 1, 0));
      c = (c + 1) % 32;
      t += 8;
    end
    stall_at = t + plan.skew;
    plan.put_one(1, stall_chan, stall_first, plan.session[stall_chan], stall_at);
    // the confirming packet of the session change, and the channel's frames ahead of it
    env.mark_line = 1;
    env.mark_chan = stall_chan;
    env.mark_session = 32'h5E55_7000 + stall_chan;
    env.mark_seq = 1;
    env.mark_from = env.phase_start + stall_at;
    t = stall_at + 8;
    plan.put_one(1, stall_chan, plan.next[stall_chan] + 100000, plan.session[stall_chan], stall_at + us(1));
    for (int i = 0; t < stall_at + us(60); i++) begin
      if (t >= stall_at + us(2) && plan.session[stall_chan] == 32'h5E55_0000 + stall_chan) begin
        plan.session[stall_chan] = 32'h5E55_7000 + stall_chan;
        plan.next[stall_chan] = 1;
      end
      void'(plan.put(i % 32, t));
      t += 8;
    end
    for (longint r = 2000; r < t + plan.skew; r += 8) begin
      int k = $urandom_range(0, 31);
      aw_feed_frame f = aw_feed_build::make(2, k, 32'h5E55_0000 + k, env.rtx_agent.lib_first[k], plan.empty);
      env.place(2, f, env.phase_start + r);
    end
  endfunction

  // No frame refused for want of a cell or intake entry, every other channel exact and never
  // requested, and, when the resync leaves the walk whole, the walk committed within the bound that
  // feed_walk checks; the resync's own bound is checked from the event log in stall_free_bound
  static task stall_free_check(aw_feed_env env, aw_feed_plan plan);
    bit [31:0] no_cell;
    bit [31:0] judged;
    longint bound = 8704;
    longint start = -1;
    longint stop = -1;
    longint first_new = -1;
    longint trigger = env.phase_start + stall_at;
    int walked = 0;
    int other_errors = 0;
    int other_requests = 0;
    void'($value$plusargs("feed_walk_bound=%d", bound));

    aw_feed_tests::apb.read(AW_FEED_COUNTER + 16'(4 * (AW_CNT_RX_DROP + AW_RX_NO_CELL)), no_cell);
    $display("MEASURE feed_stall_free_no_cell_frames %0d", no_cell);
    if (no_cell != 0) env.fail($sformatf("%0d frames refused under NO_CELL", no_cell));
    for (int l = 0; l < 3; l++) begin
      int unsigned total = 0;
      for (int o = 0; o < 8; o++) begin
        aw_feed_tests::apb.read(AW_FEED_COUNTER + 16'(4 * (AW_CNT_SEQ + 8 * l + o)), judged);
        total += judged;
      end
      $display("MEASURE feed_stall_free_judged_line%0d %0d of %0d passed", l, total, env.passed[l]);
      if (total != env.passed[l])
        env.fail($sformatf("line %0d: %0d of %0d frames that passed the receiver judged by the sequencer", l, total,
                           env.passed[l]));
    end

    for (int c = 0; c < AW_FEED_CHANNELS; c++) begin
      int owed = 0;
      if (c == stall_chan) continue;
      foreach (env.seq.expected[c][i]) if (!env.seq.expected[c][i].optional) owed++;
      other_errors += env.chan_errors[c] + owed;
      other_requests += env.rtx_agent.chan_frames[c];
      if (env.chan_errors[c] + owed != 0)
        env.fail($sformatf("channel %0d: %0d records wrong or missing beside the walk", c, env.chan_errors[c] + owed));
      if (env.rtx_agent.chan_frames[c] != 0)
        env.fail($sformatf("channel %0d: %0d requests beside the walk", c, env.rtx_agent.chan_frames[c]));
    end
    $display("MEASURE feed_stall_free_other_channel_errors %0d", other_errors);
    $display("MEASURE feed_stall_free_other_channel_requests %0d", other_requests);

    // the walked packets may be cut by the resync, which the specification allows
    foreach (env.committed_seq[stall_chan][i]) begin
      longint unsigned s = env.committed_seq[stall_chan][i];
      if (env.committed_epoch[stall_chan][i] == env.seq.ch[stall_chan].epoch) begin
        if (first_new < 0) first_new = env.committed_cycle[stall_chan][i];
        continue;
      end
      if (s >= stall_first && s <= stall_first + 1023) begin
        walked++;
        if (s == stall_first && start < 0) start = env.committed_cycle[stall_chan][i];
        if (s == stall_first + 1023 && stop < 0) stop = env.committed_cycle[stall_chan][i];
      end
    end
    $display("MEASURE feed_stall_free_walked_committed %0d", walked);
    if (start < 0) env.fail("the missing packet that starts the walk was not committed");
    if (stop < 0) $display("feed_stall_free: the resync cut the walk, so its bound is not measured here");
    if (start >= 0 && stop >= 0) begin
      $display("MEASURE feed_stall_free_walk_cycles %0d", stop - start);
      $display("MEASURE feed_stall_free_walk_bound_cycles %0d", bound);
      if (stop - start > bound)
        env.fail($sformatf("the advance over 1,023 held packets took %0d cycles to commit, bound %0d", stop - start,
                           bound));
    end
    if (first_new < 0) begin
      env.fail("no record of the new session after the resync");
      return;
    end
    $display("MEASURE feed_stall_free_first_new_record_cycles %0d", first_new - trigger);
  endtask

  // checks that read the event log
  static function void after_events(string name, aw_feed_env env);
    if (name == "feed_stall_free") stall_free_bound(env);
  endfunction

  // The resync waits for the walk's 1,023 positions and for the channel's descriptors set aside
  // ahead of it, with no declaration or other resync meanwhile, so it must be made within
  // 2 x 1,023 + 8Q + 224 cycles of its confirming packet's result, 6 cycles after that packet's last
  // beat. Its event is stamped at most 4 cycles after it is made. Q is taken as every frame of the
  // channel that passed the receivers from the walk's start until the confirming packet.
  static function void stall_free_bound(aw_feed_env env);
    longint bound;
    longint taken;
    if (env.mark_cycle < 0) begin
      env.fail("the confirming packet of the session change was not seen");
      return;
    end
    if (env.resync_stamp[stall_chan] < 0) begin
      env.fail("no resync event of the walking channel in the event log");
      return;
    end
    bound = 2 * 1023 + 8 * longint'(env.mark_before) + 224 + 4;
    taken = longint'(real'(env.resync_stamp[stall_chan] - env.mark_ingress) / 2.56) - 6;
    $display("MEASURE feed_stall_free_set_aside_ahead %0d", env.mark_before);
    $display("MEASURE feed_stall_free_resync_wait_cycles %0d", taken);
    $display("MEASURE feed_stall_free_resync_bound_cycles %0d", bound);
    if (taken > bound)
      env.fail($sformatf("the resync behind the walk was made %0d cycles after its confirming packet, bound %0d", taken,
                         bound));
  endfunction

  // VF-1: one channel at full line rate, both lines lose the same 500 packets with under 1 us of
  // skew; the lagging line's next packet declares the hole at once
  static function void vf1(aw_feed_env env, aw_feed_plan plan, int packets);
    plan.quote_every = 0;
    plan.lead = $urandom_range(0, 1);
    plan.skew = $urandom_range(0, us(0.99));
    $display("MEASURE %s_skew_cycles %0d", packets > 6000 ? "feed_vf1_watermark" : "feed_vf1_joint", plan.skew);
    for (int i = 0; i < packets; i++) begin
      bit lose = i >= 2000 && i < 2500;
      void'(plan.put(7, 8 * i, lose, lose));
    end
  endfunction

  // a full-rate channel whose retransmission comes late and is paced, so the buffer reaches its
  // watermark while the fills are being merged
  static function void watermark(aw_feed_env env, aw_feed_plan plan);
    plan.quote_every = 0;
    for (longint t = 0; t < us(160); t += 8) begin
      bit lose = t >= us(10) && t < us(10) + 20 * 8;
      void'(plan.put(7, t, lose, lose));
    end
    for (longint t = 4; t < us(200); t += us(2)) void'(plan.put(3, t));
  endfunction

  // DR-03: forged far-future packets on feed A with feed B up, then down
  static function void forged_claim(aw_feed_env env, aw_feed_plan plan);
    longint unsigned jump;
    plan.skew = us(0.4);
    // both lines until 60 us, feed A alone after it
    for (int i = 0; i < 840; i++) begin
      longint t = us(0.5 * i);
      bit b_gone = i >= 120;
      // the exchange moves channel 3 forward by 5,000 while only feed A carries it
      if (i == 600) plan.next[3] += 5000;
      for (int c = 0; c < 4; c++) void'(plan.put(c, t + 16 * c, 0, b_gone));
    end
    // one forged packet each, B up and then B down
    plan.put_one(0, 1, plan.next[1] + 70000, plan.session[1], us(20) + 7);
    plan.put_one(0, 1, plan.next[1] + 90000, plan.session[1], us(250) + 7);
    // fifteen in a row: a claim and 14 successors, never accepted
    jump = plan.next[2] + 100000;
    for (int k = 0; k < 15; k++) plan.put_one(0, 2, jump + k, plan.session[2], us(260) + 40 + 8 * k);
  endfunction

  // a gap whose retransmission never comes: three retries, then a resync that keeps E
  static function void retry_dead(aw_feed_env env, aw_feed_plan plan);
    plan.skew = us(2);
    for (int i = 0; i < 320; i++) begin
      for (int c = 0; c < 4; c++) begin
        bit lose = c == 1 && i >= 20 && i < 25;
        if (c == 1 && i >= 60 && i < 230) continue;
        void'(plan.put(c, us(i) + 24 * c, lose, lose));
      end
    end
  endfunction

  // a loss of 4,100 packets on both lines is a confirmed jump, and a loss of 1,000 at low rate
  // is recovered by one request
  static function void gap_large(aw_feed_env env, aw_feed_plan plan);
    plan.skew = us(1.5);
    for (int i = 0; i < 200; i++) begin
      if (i == 40) plan.next[2] += 4100;
      for (int c = 0; c < 3; c++) void'(plan.put(c, us(i) + 24 * c));
    end
    for (int i = 0; i < 100; i++) begin
      if (i == 30) for (int k = 0; k < 1000; k++) void'(plan.put(4, us(2 * i), 1, 1));
      void'(plan.put(4, us(2 * i) + 90));
    end
  endfunction

  // nine gaps on nine channels while no retransmission has come back: the ninth finds no slot
  static function void gaps_nine(aw_feed_env env, aw_feed_plan plan);
    plan.skew = us(0.5);
    for (int i = 0; i < 300; i++) begin
      for (int c = 0; c < 10; c++) begin
        bit lose = (c < 9 && i == 20 + 3 * c) || (c == 9 && i == 230);
        void'(plan.put(c, us(i) + 24 * c, lose, lose));
      end
    end
  endfunction

  // DR-09: feed A leads by about 20 us and loses one packet; feed B's copy arrives 7,812 cycles
  // (no request) or 7,813 cycles (gap declared, then filled by that copy) after the reveal
  static function void dr09(aw_feed_env env, aw_feed_plan plan);
    longint t = 0;
    plan.skew = 7822;
    plan.quote_every = 0;
    for (int k = 0; k < 6; k++) begin
      int c = k;
      int spacing = k % 2 == 0 ? 10 : 9;
      for (int i = 0; i < 40; i++) begin
        void'(plan.put(c, t));
        t += 12;
      end
      void'(plan.put(c, t, 1, 0));
      t += spacing;
      for (int i = 0; i < 40; i++) begin
        void'(plan.put(c, t));
        t += 12;
      end
      t += us(60);
    end
  endfunction

  // DR-11: one gap each at full, half and quarter line rate, and 4,096 packets in five gaps at
  // one packet per microsecond
  static function void dr11(aw_feed_env env, aw_feed_plan plan);
    longint t = 0;
    int period[3] = '{8, 16, 32};
    int lost[3] = '{30, 300, 600};
    plan.skew = 40;
    plan.quote_every = 0;
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < 4000; i++) begin
        void'(plan.put(6, t, i >= 1000 && i < 1000 + lost[r], i >= 1000 && i < 1000 + lost[r]));
        t += period[r];
      end
      t += us(80);
    end
    for (int i = 0; i < 5; i++) begin
      void'(plan.put(8, t));
      t += us(1);
    end
    for (int g = 0; g < 5; g++) begin
      for (int k = 0; k < (g == 4 ? 820 : 819); k++) void'(plan.put(8, t, 1, 1));
      for (int i = 0; i < 25; i++) begin
        void'(plan.put(8, t));
        t += us(1);
      end
    end
    t += us(30);
  endfunction

  // SR-1: feed B stops carrying channel 4 while staying up, and feed A loses 1,100 of its packets
  static function void sr1(aw_feed_env env, aw_feed_plan plan);
    plan.skew = us(0.7);
    for (int i = 0; i < 300; i++) begin
      for (int c = 0; c < 3; c++) void'(plan.put(c, us(i) + 24 * c));
      if (i == 40) plan.next[4] += 1100;
      void'(plan.put(4, us(i) + 90, 0, i >= 20));
    end
  endfunction

  // SR-2: channel 9 on feed A only: 0, 2, 4 with 1 and 3 lost; gap 1 is declared, channel 10's
  // queue reaches the watermark and the resync of channel 9 must keep hole 3
  static function void sr2(aw_feed_env env, aw_feed_plan plan);
    longint unsigned base = plan.next[9];
    plan.quote_every = 0;
    plan.put_one(0, 9, base, plan.session[9], us(5));
    plan.put_one(0, 9, base + 2, plan.session[9], us(10));
    plan.put_one(0, 9, base + 4, plan.session[9], us(115));
    env.rtx_agent.remember(9, plan.session[9], base + 1, aw_feed_build::make(0, 9, plan.session[9], base + 1,
                                                                              plan.empty));
    env.rtx_agent.remember(9, plan.session[9], base + 3, aw_feed_build::make(0, 9, plan.session[9], base + 3,
                                                                              plan.empty));
    for (longint t = 0; t < us(200); t += 8) begin
      bit lose = t >= us(32) && t < us(32) + 10 * 8;
      void'(plan.put(10, t + 4, lose, lose));
    end
  endfunction

  // SR-4: feed B dead but not yet down, feed A loses one packet: requested at reveal + 21 us
  static function void sr4(aw_feed_env env, aw_feed_plan plan);
    plan.skew = us(0.5);
    for (int i = 0; i < 150; i++) begin
      bit b_dead = i >= 30;
      for (int c = 0; c < 2; c++) begin
        bit lose = c == 1 && i == 60;
        void'(plan.put(c, us(i) + 24 * c, lose, b_dead));
      end
    end
  endfunction

  // hostile recovery line: drops, delays, duplicates, corrupted, wrong-session and unrequested packets
  static function void hostile(aw_feed_env env, aw_feed_plan plan);
    plan.skew = $urandom_range(0, us(15));
    plan.quote_every = 3;
    for (longint t = 0; t < us(220); t += 12) begin
      int c = $urandom_range(0, 15);
      bit joint = $urandom_range(0, 999) < 2;
      bit lose_a = joint || $urandom_range(0, 999) < 5;
      bit lose_b = joint || $urandom_range(0, 999) < 5;
      void'(plan.put(c, t, lose_a, lose_b));
    end
  endfunction

  // both lines rewind channel 4 by 300 sequences in its session and stay below E for the 50 us
  // line timeout
  // line timeout. Without skew, and with the rewound packets 3 us apart, no packet falls near the
  // end of the timeout whichever packet starts it.
  static function void below_e(aw_feed_env env, aw_feed_plan plan);
    for (int i = 0; i < 250; i++) begin
      for (int c = 0; c < 3; c++) void'(plan.put(c, us(i) + 24 * c));
      if (i == 100) plan.next[4] -= 300;
      if (i < 100 || i % 3 == 1) void'(plan.put(4, us(i) + 90));
    end
  endfunction

  // 33 single losses on feed A, 0.4 us apart, reveal 33 holes before feed B, 15 us behind, fills
  // the first; feed B never delivers past a hole before filling it, so none is declared
  static function void holes33(aw_feed_env env, aw_feed_plan plan);
    longint t = 0;
    plan.skew = us(15);
    plan.quote_every = 0;
    for (int i = 0; i < 20; i++) begin
      void'(plan.put(5, t));
      t += us(1);
    end
    for (int k = 0; k < 33; k++) begin
      void'(plan.put(5, t, 1, 0));
      void'(plan.put(5, t + us(0.2)));
      t += us(0.4);
    end
    for (int i = 0; i < 100; i++) begin
      void'(plan.put(5, t));
      void'(plan.put(6, t + 40));
      t += us(1);
    end
  endfunction

  // Recovery limits: a joint loss is recovered only while the packets behind it stay inside the
  // window until the declaration. Feed B lags by 40 cycles, and its copy of the revealing packet
  // declares the hole, so 985 lost packets at one thirty-second of line rate end 1,016 above E
  // only briefly. At full line rate with no skew, feed B's copy at the revealing edge declares the
  // 100-packet hole at once, long before the packet 1,024 above E comes 18.9 us later.
  static function void window(aw_feed_env env, aw_feed_plan plan);
    longint t = 0;
    plan.quote_every = 0;
    plan.skew = 40;
    for (int i = 0; i < 180; i++) begin
      if (i == 60) for (int k = 0; k < 985; k++) void'(plan.put(7, t, 1, 1));
      void'(plan.put(7, t));
      t += 256;
    end
    t += plan.us(20);
    plan.skew = 0;
    for (int i = 0; i < 2500; i++) begin
      void'(plan.put(6, t, i >= 1000 && i < 1100, i >= 1000 && i < 1100));
      t += 8;
    end
  endfunction

  // The ingress time, and so the reveal time, is taken at a frame's last beat. Feed A alone carries
  // channel 3, and its hole is revealed by a frame of 45 messages (188 beats, 481 ns). Four later
  // packets arrive 20.3 to 20.85 us after that last beat, before the declaration by time at 21 us,
  // and must be held. A reveal time taken at an earlier beat of the long frame would declare before
  // the last two of them.
  static function void ingress(aw_feed_env env, aw_feed_plan plan);
    bit [7:0] m[$];
    longint unsigned seq;
    longint reveal;
    aw_feed_frame f;
    int after_ns[4] = '{20300, 20500, 20650, 20850};
    plan.quote_every = 0;
    for (int i = 0; i < 20; i++) void'(plan.put(3, plan.us(i), 0, 1));
    void'(plan.put(3, plan.us(20), 1, 1));
    seq = plan.next[3]++;
    for (int k = 0; k < 45; k++) plan.quote(3, seq + k, m);
    f = aw_feed_build::make(0, 3, plan.session[3], seq, m);
    env.rtx_agent.remember(3, plan.session[3], seq, f);
    env.place(0, f, env.phase_start + plan.us(21));
    // the long frame's last beat is 187 cycles after its first
    reveal = plan.us(21) + 187;
    foreach (after_ns[k]) void'(plan.put(3, reveal + longint'(after_ns[k] / 2.56) - 7, 0, 1));
    for (int i = 0; i < 40; i++) void'(plan.put(3, reveal + plan.us(23 + i) - 7, 0, 1));
  endfunction

  // A declaration by a feed B packet acts before the feed A packet of its edge is judged, so that A
  // packet is applied. Both lines carry channel 5 every 0.5 us with no skew, so the first B packet
  // past the gap timer shares its edge with the A copy, behind about 40 held packets. Channel 6 does the same at full line rate, behind about 980 held packets. On channel 8
  // feed B lags by two packets, so the A packet of the declaring edge is two sequences above it.
  static function void same_edge(aw_feed_env env, aw_feed_plan plan);
    longint t = 0;
    plan.quote_every = 0;
    for (int i = 0; i < 120; i++) void'(plan.put(5, plan.us(0.5 * i), i == 30, i == 30));
    t = plan.us(70);
    for (int i = 0; i < 3000; i++) begin
      void'(plan.put(6, t, i == 500, i == 500));
      t += 8;
    end
    t += plan.us(10);
    plan.skew = 2 * 196;
    for (int i = 0; i < 120; i++) void'(plan.put(8, t + 196 * i, i == 30, i == 30));
  endfunction

  // Channel 4: feed A jumps 5,000 ahead while feed B replays packets already applied. The replayed
  // duplicates lie below E and leave A's claim standing, so it is accepted at A's first packet past
  // the 100 us line timeout, and the hole from the claim to that packet is declared by feed B.
  // Channel 9 starts at 2^64 - 2, so E reaches the last sequence; that sequence on both lines is
  // dropped as a jump without a claim, and the channel moves on by a session change. Channel 10
  // runs up to the last sequence with E + 1024 saturated, through a loss on both lines.
  static function void claim_replay(aw_feed_env env, aw_feed_plan plan);
    longint unsigned first = plan.next[4];
    longint unsigned top;
    bit [31:0] renewed = 32'h5E55_2009;
    plan.skew = us(0.7);
    for (int i = 0; i < 40; i++) void'(plan.put(4, us(i) + 90));
    plan.next[4] += 5000;
    // the claim comes half a microsecond early, so no later packet of A lands near the timeout
    for (int i = 40; i < 170; i++) begin
      plan.put_one(0, 4, plan.next[4]++, plan.session[4], (i == 40 ? us(39.5) : us(i)) + 90);
      plan.put_one(1, 4, first + i % 40, plan.session[4], us(i) + 90 + plan.skew);
    end
    for (int i = 170; i < 260; i++) void'(plan.put(4, us(i) + 90));

    plan.next[9] = AW_FEED_SEQ_LAST - 1;
    env.rtx_agent.lib_first[9] = plan.next[9];
    void'(plan.put(9, us(2) + 40));
    void'(plan.put(9, us(4) + 40));
    for (int i = 0; i < 60; i++) begin
      plan.put_one(0, 9, 5 + i, renewed, us(10 + i) + 40);
      plan.put_one(1, 9, 5 + i, renewed, us(10 + i) + 40 + us(0.3));
    end

    top = AW_FEED_SEQ_LAST - 299;
    plan.next[10] = top;
    env.rtx_agent.lib_first[10] = top;
    for (int i = 0; i < 300; i++) void'(plan.put(10, us(i) + 60, i == 250, i == 250));
  endfunction

  // VF-11: a session change that restarts at sequence 100 on channels 12 and 13, feed A 5 us ahead.
  // Feed B forges a packet of the new session with sequence 5 on channel 12 2 us after feed A's first
  // new packet, while B still delivers the old stream and is not level with E. It must not confirm A's
  // claim, so B's own new sequence 100 confirms it and the channel resyncs at 100, and nothing below 100
  // is ever requested. Channel 13 changes session the same way without the forged packet.
  static function void claim_low(aw_feed_env env, aw_feed_plan plan);
    plan.skew = us(5);
    for (int i = 0; i < 400; i++) begin
      longint t = us(0.5 * i);
      for (int c = 12; c < 14; c++) begin
        if (i == 200) begin
          plan.session[c] = 32'h5E55_9000 + c;
          plan.next[c] = 100;
        end
        void'(plan.put(c, t + 40 * (c - 12)));
      end
    end
    plan.put_one(1, 12, 5, 32'h5E55_900C, us(102) + 7);
    plan.skew = 0;
  endfunction

  // Feed B lags by 5 us on channels 5 and 6 and forges a far-future packet 30 us in, a jump on
  // channel 5 and a new session on channel 6. Its next packets lie below E, because feed A has
  // delivered them, but above the last sequence feed B delivered, so they clear the claims. A
  // successor of each forged packet 120 us later, past the 100 us line timeout, then only records
  // a new claim, and nothing is accepted.
  static function void claim_lagging(aw_feed_env env, aw_feed_plan plan);
    plan.skew = us(5);
    for (int i = 0; i < 260; i++)
      for (int c = 5; c < 7; c++) void'(plan.put(c, us(i) + 40 * c));
    plan.put_one(1, 5, plan.next[5] + 70000, plan.session[5], us(30.5) + 200);
    plan.put_one(1, 6, 5, 32'h5E55_6006, us(30.5) + 240);
    plan.put_one(1, 5, plan.next[5] + 70001, plan.session[5], us(150.5) + 200);
    plan.put_one(1, 6, 6, 32'h5E55_6006, us(150.5) + 240);
    plan.skew = 0;
  endfunction

  // a reset while a gap is being merged, then traffic whose sequences recur
  static task reset_merge(aw_feed_env env, aw_feed_plan plan);
    aw_feed_plan again;
    plan.skew = us(0.8);
    for (int i = 0; i < 400; i++) begin
      if (i == 20) for (int k = 0; k < 200; k++) void'(plan.put(0, us(i), 1, 1));
      for (int c = 0; c < 4; c++) void'(plan.put(c, us(i) + 24 * c));
    end
    env.sort_lines();
    // the 200 packets come back one per microsecond from about 61 us
    while (env.cycle < env.phase_start + us(130)) @(negedge env.vif[0].clk);
    $display("MEASURE feed_reset_merge_fills_before_reset %0d", env.seq.fills);
    $display("MEASURE feed_reset_merge_gaps_open_at_reset %0d", env.seq.open_gaps());
    if (env.seq.open_gaps() == 0) env.fail("no gap open at the reset; the test did not reach its case");
    aw_feed_tests::reset_block(env, $urandom_range(4, 40));
    env.phase_start = env.cycle + 16;
    again = new(env);
    again.skew = us(0.8);
    for (int c = 0; c < 4; c++) again.next[c] = plan.next[c] - 300 + c;
    for (int i = 0; i < 150; i++)
      for (int c = 0; c < 4; c++) void'(again.put(c, us(i) + 24 * c, c == 2 && i == 30, c == 2 && i == 30));
    finish(env);
    $display("MEASURE feed_reset_merge_joint_losses %0d", plan.joint_lost + again.joint_lost);
  endtask
endclass
