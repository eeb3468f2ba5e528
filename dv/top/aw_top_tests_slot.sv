// a declaration by evidence on either side of the edge from which a freed gap slot counts
class aw_test_slot_free extends aw_test;
  string name = "top_slot_free";
  int fill_chan = 7;
  int evidence_chan = 9;
  int offset_first = -4;
  int offsets = 36;
  int period = aw_feed_pkg::aw_feed_plan::us(2.5);
  int start = aw_feed_pkg::aw_feed_plan::us(10);

  function new(aw_env env);
    super.new(env);
  endfunction

  function void hold(aw_feed_pkg::aw_feed_plan plan, int c, longint t);
    longint unsigned s = plan.next[c];
    plan.next[c] += 3;
    plan.put_one(0, c, s, plan.session[c], t);
    plan.put_one(1, c, s, plan.session[c], t + 20);
    plan.put_seq(c, s + 1, plan.session[c], t + 50, 1, 1);
    plan.put_one(0, c, s + 2, plan.session[c], t + 100);
    plan.put_one(1, c, s + 2, plan.session[c], t + 200);
  endfunction

  // Channels 0 to 6 lose one packet on both lines and wait 200 us for the answer. In each round the
  // fill channel takes the eighth slot by evidence and feed A fills it at t + 600, and feed B's packet
  // that declares the evidence channel's hole comes 'offset' cycles later. Feed B's copy of the lost
  // packet follows, as a fill or as the packet at E.
  function void traffic(aw_feed_pkg::aw_feed_plan plan);
    for (int c = 0; c < 7; c++) hold(plan, c, aw_feed_pkg::aw_feed_plan::us(2) + 60 * c);
    for (int k = 0; k < offsets; k++) begin
      longint t = start + k * period;
      int offset = offset_first + k;
      longint unsigned s = plan.next[fill_chan];
      longint unsigned u = plan.next[evidence_chan];
      bit [31:0] fs = plan.session[fill_chan];
      bit [31:0] es = plan.session[evidence_chan];
      plan.next[fill_chan] += 3;
      plan.next[evidence_chan] += 3;

      plan.put_one(0, fill_chan, s, fs, t);
      plan.put_one(0, evidence_chan, u, es, t + 150);
      plan.put_one(0, fill_chan, s + 2, fs, t + 200);
      plan.put_one(0, evidence_chan, u + 2, es, t + 300);
      plan.put_one(0, fill_chan, s + 1, fs, t + 600);

      plan.put_one(1, fill_chan, s, fs, t + 20);
      plan.put_one(1, fill_chan, s + 2, fs, t + 100);
      plan.put_one(1, evidence_chan, u, es, t + 170);
      plan.put_seq(evidence_chan, u + 1, es, t + 250, 1, 1);
      plan.put_one(1, evidence_chan, u + 2, es, t + 600 + offset);
      plan.put_one(1, evidence_chan, u + 1, es, t + 850 + offset);
    end
  endfunction

  // every declaration by evidence of the evidence channel against the block's own gap events
  function void compare_rounds(aw_feed_pkg::aw_feed_env feed);
    aw_feed_pkg::aw_feed_seq_model m = feed.seq;
    int rounds = 0;
    int just_before = 0;
    int just_after = 0;
    int wrong = 0;
    foreach (m.decisions[i]) begin
      aw_feed_pkg::aw_feed_slot_decision d = m.decisions[i];
      bit seen = 0;
      longint margin;
      longint free;
      if (d.chan != evidence_chan) continue;
      rounds++;
      foreach (m.declared_seen[evidence_chan][n])
        if (m.declared_seen[evidence_chan][n] >= d.issue_edge - 2 && m.declared_seen[evidence_chan][n] <= d.issue_edge + 64)
          seen = 1;
      free = -1;
      foreach (m.all_gaps[n])
        if (m.all_gaps[n].chan == fill_chan && m.all_gaps[n].free_edge >= 0 &&
            (free < 0 || (m.all_gaps[n].free_edge - d.issue_edge) * (m.all_gaps[n].free_edge - d.issue_edge) <
                         (free - d.issue_edge) * (free - d.issue_edge)))
          free = m.all_gaps[n].free_edge;
      margin = free >= 0 ? d.issue_edge - (free + 3) : 1000;
      $display("slot round %0d: issue edge %0d, fill freed at %0d, margin %0d, count %0d, model %0d, block %0d", rounds,
               d.issue_edge, free, margin, d.count, d.declared, seen);
      if (seen != d.declared) begin
        wrong++;
        feed.fail($sformatf("declaration by evidence issued at edge %0d, %0d edges from the free at %0d: model %0d, block %0d",
                            d.issue_edge, margin, free, d.declared, seen));
      end
      // with every slot in use the free alone decides
      if (d.count == 0 && margin >= -2 && margin < 0 && !d.declared) just_before++;
      if (d.count == 1 && margin >= 0 && margin <= 1 && d.declared) just_after++;
    end
    $display("MEASURE %s_rounds %0d", name, rounds);
    $display("MEASURE %s_just_before %0d", name, just_before);
    $display("MEASURE %s_just_after %0d", name, just_after);
    $display("MEASURE %s_parked %0d", name, m.parked);
    aw_feed_pkg::aw_feed_rec_tests::need(feed, rounds == offsets, "one declaration by evidence per round");
    aw_feed_pkg::aw_feed_rec_tests::need(feed, just_before != 0, "a descriptor issued one or two edges before the free counts");
    aw_feed_pkg::aw_feed_rec_tests::need(feed, just_after != 0, "a descriptor issued at or one edge after the first edge the free counts");
    aw_feed_pkg::aw_feed_rec_tests::need(feed, wrong == 0, "every round predicted");
  endfunction

  virtual task run();
    aw_feed_pkg::aw_feed_env feed = env.feed_env;
    aw_feed_pkg::aw_feed_plan plan;
    aw_feed_pkg::aw_feed_seq_model m;
    aw_feed_pkg::aw_feed_tests::start_directed(feed, 128, 60, aw_feed_pkg::aw_feed_plan::us(200));
    feed.phase_start = feed.cycle + 16;
    plan = new(feed);
    traffic(plan);
    aw_feed_pkg::aw_feed_rec_tests::finish(feed);

    m = feed.seq;
    compare_rounds(feed);
    aw_feed_pkg::aw_feed_rec_tests::need(feed, m.resyncs == 0, "no resync");
    aw_feed_pkg::aw_feed_rec_tests::need(feed, m.unpaired_closes == 0, "every gap-closed event belongs to a gap");

    aw_feed_pkg::aw_feed_tests::end_checks(feed, name);
    aw_feed_pkg::aw_feed_tests::verdict(feed, name);
  endtask
endclass
