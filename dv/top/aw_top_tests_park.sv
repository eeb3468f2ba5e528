// an order placed at a threshold crossing, with the outcome that its side of the crossing implies
class aw_park_probe;
  int inst;
  longint sample;
  bit [7:0] expected;
  string what;
  // an older hole of the channel may still hide the crossing until this edge
  longint hidden_until = -1;
  // the set-aside time alone must decide the order, and this is that time
  bit by_aside;
  longint unsigned since;
endclass

// set-aside records seen at the watchdog's hole event input
class aw_test_park_base extends aw_test_credit_base;
  function new(aw_env env);
    super.new(env);
  endfunction

  // index of the first open or clear record of channel ch in the log from index 'from', -1 when none comes
  // within 'limit' cycles
  task wait_record(int ch, bit open, int from, longint limit, output int index);
    longint stop = env.now + limit;
    index = -1;
    while (env.now < stop) begin
      for (int i = from; i < env.tbl.watch.aside.log.size(); i++)
      if (env.tbl.watch.aside.log[i].chan == ch && env.tbl.watch.aside.log[i].open == open) begin
        index = i;
        return;
      end
      @(posedge ctl.clk);
    end
  endtask
endclass

// Orders at the gap thresholds of a channel whose descriptors are set aside. Channel Y (21) has one
// instrument of class 0 (1 us) and one of class 7 (8 us). In the first case Y's packets a window
// ahead of its queued walk are set aside behind X's (22) entry, which waits for the last steps of
// X's walk, queued behind Y's and Z's (20); a packet of Y that reveals a hole and feed B's fill of it
// follow into the store, and both classes turn from STALE to accepted where Y's clear record takes
// effect. In the second case Y's packet at the top of the window waits for the last step of Y's own
// walk. The cases run with the orders one cycle before, at and after each crossing.
class aw_test_park_stale extends aw_test_park_base;
  localparam longint unsigned FAST_NS = 1000;
  localparam longint unsigned SLOW_NS = 8000;
  localparam int HELD = 1023;
  localparam int Z_HELD = 64;
  // Y's walk in the rounds that the set-aside time decides
  localparam int Y_SHORT = 8;
  // X's packet that waits at the head of the store, above X's lost one
  localparam int X_AHEAD = 2040;
  // Y's packet that the test sends once Y's clear record is seen, above Y's walked hole
  localparam int Y_VOID_AHEAD = 1624;
  int chan_z = 20;
  int chan_y = 21;
  int chan_x = 22;
  int chan_v = 23;
  bit [255:0] none[$];
  aw_park_probe probes[$];
  int hits[string];
  int not_reached;
  // rises of the set-aside time that an older hole hid
  int hidden;
  // orders that the set-aside time decided, per class
  int by_aside_fast;
  int by_aside_slow;

  function new(aw_env env);
    super.new(env);
  endfunction

  function int fast_inst();
    return chan_y;
  endfunction

  function int slow_inst();
    return chan_y + 32 * 7;
  endfunction

  // first sample point from edge 'from' at which ptp_time minus t reaches ns
  static function longint crossing(longint unsigned t, longint unsigned ns, longint from);
    longint s = from;
    while (aw_time::ptp(s) - t < ns) s++;
    return s;
  endfunction

  // One order sampled 'offset' edges from crossing c. Before a rise the order passes and from it on it
  // is STALE, and the other way round at a fall.
  task probe(int inst, longint c, int offset, bit rise, string what, output aw_park_probe p);
    p = new();
    p.inst = inst;
    p.sample = c + offset;
    p.expected = (rise ^ (offset < 0)) ? AW_STALE : AW_ACCEPT;
    p.what = $sformatf("%s_cycle_%s", what, (offset < 0) ? "before" : (offset == 0) ? "at" : "after");
    probes.push_back(p);
    fork
      order_sampled_at(p.inst, p.sample);
    join_none
  endtask

  // A wait behind the walks of 'positions' positions, by the bound of Feed sequencing, with room for
  // the few entries and actions of these cases.
  static function longint wait_bound(int positions);
    return 2 * positions + 8 * (16 + 8) + 224;
  endfunction

  function void missed(string what);
    not_reached++;
    aw_report::fail("coverage", what);
  endfunction

  // one packet lost on both lines, Y's first held packet alone on feed A, and the rises of both
  // classes at the hole's age
  task hole_rises(int offset, output bit [63:0] lost);
    longint reveal;
    aw_park_probe p;
    lost = env.src.send(chan_y, none, 0, 0);
    void'(env.src.send(chan_y, none, 1, 0));
    wait_lines();
    reveal = env.tbl.watch.reveal_edge_in(chan_y, lost, lost);
    if (reveal < 0) begin
      missed("no hole recorded for Y's lost packet");
      return;
    end
    probe(fast_inst(), crossing(aw_time::ptp(reveal), FAST_NS, reveal), offset, 1, "hole_fast", p);
    probe(slow_inst(), crossing(aw_time::ptp(reveal), SLOW_NS, reveal), offset, 1, "hole_slow", p);
  endtask

  // Y's filled hole closes at the commit of the last packet its walk moves, and hides the probe's
  // crossing until then
  task hole_close(longint b0, bit [63:0] lost, string name, aw_park_probe rise = null, aw_park_probe other = null);
    longint stop = b0 + 20000;
    while (env.now < stop) begin
      @(posedge ctl.clk);
      if (env.tbl.watch.reveal_of(chan_y, lost) == 0) begin
        aw_report::measure(name, env.now - b0);
        if (rise != null) rise.hidden_until = env.now + 1;
        if (other != null) other.hidden_until = env.now + 1;
        return;
      end
    end
  endtask

  task behind_other_walk(int offset, bit slow_clear);
    aw_park_probe p;
    aw_park_probe rise;
    bit [63:0] lost_z;
    bit [63:0] lost_y;
    bit [63:0] lost_x;
    longint b0;
    longint y0_edge;
    longint y1_edge;
    int mark = env.tbl.watch.aside.log.size();
    int open_index;
    int clear_index;
    int x_clear;

    hole_rises(offset, lost_y);
    lost_z = env.src.send(chan_z, none, 0, 0);
    lost_x = env.src.send(chan_x, none, 0, 0);
    for (int k = 0; k < HELD; k++) begin
      if (k < Z_HELD) void'(env.src.send(chan_z, none, 1, 0));
      if (k != 0) void'(env.src.send(chan_y, none, 1, 0));
      void'(env.src.send(chan_x, none, 1, 0));
    end
    wait_lines();
    cycles(40);

    // late copies on feed B: Z's short walk starts, and Y's and X's queue behind it
    env.src.resend(chan_z, lost_z, none, 0, 1);
    env.src.resend(chan_y, lost_y, none, 0, 1);
    env.src.resend(chan_x, lost_x, none, 0, 1);

    // X's packet a window ahead of its queued walk waits for that walk's last steps. Y's packet at E
    // waits only while the late copy holds its ring slot, and the next one waits for Y's walk behind
    // X's entry, with no hole.
    cycles(17);
    env.src.seq[chan_x] = lost_x + X_AHEAD;
    void'(env.src.send(chan_x, none, 1, 0));
    void'(env.src.send(chan_y, none, 1, 0));
    wait_lines();
    b0 = env.line_b.last_edge - 16;
    y0_edge = env.line_a.last_edge;
    void'(env.src.send(chan_y, none, 1, 0));
    wait_lines();
    y1_edge = env.line_a.last_edge;

    // a hole of one sequence and feed B's fill of it join Y's entries
    void'(env.src.send(chan_y, none, 1, 0));
    void'(env.src.send(chan_y, none, 1, 0, 1));
    wait_lines();
    cycles(8);
    env.src.resend(chan_y, lost_y + HELD + 4, none, 0, 1);

    wait_record(chan_y, 1, mark, 2000, open_index);
    if (open_index < 0) begin
      missed("round behind X's walk: no open record of Y");
    end else begin
      aw_feed_pkg::aw_aside_rec r = env.tbl.watch.aside.log[open_index];
      longint first = (r.since == aw_time::ptp(y0_edge)) ? y0_edge : y1_edge;
      aw_report::measure("aside_open_after_ingress_cycles", r.at - first);
      if (r.since != aw_time::ptp(first))
        aw_report::fail("set-aside", $sformatf(
                        "Y's open record at edge %0d carries %0d ns, its packets at E and E + 1 came in at %0d and %0d ns",
                        r.at,
                        r.since,
                        aw_time::ptp(
                            y0_edge
                        ),
                        aw_time::ptp(
                            y1_edge
                        )
                        ));
      probe(slow_inst(), crossing(r.since, SLOW_NS, first), offset, 1, "aside_slow", rise);
      rise.hidden_until = rise.sample + 1000000;
      fork
        hole_close(b0, lost_y, "walk_close_y_cycles", rise);
      join_none
      wait_record(chan_y, 0, open_index, wait_bound(3 * HELD), clear_index);
      if (clear_index < 0) begin
        missed("round behind X's walk: no clear record of Y within the bound");
      end else begin
        longint at = env.tbl.watch.aside.log[clear_index].at;
        aw_report::measure("aside_walk_wait_cycles", at - first);
        if (slow_clear) probe(slow_inst(), at + aw_feed_pkg::AW_ASIDE_CLEAR_DELAY, offset, 0, "clear_slow", p);
        else probe(fast_inst(), at + aw_feed_pkg::AW_ASIDE_CLEAR_DELAY, offset, 0, "clear_fast", p);
      end
    end

    // X's hole above its walk is filled once X has nothing set aside
    wait_record(chan_x, 0, mark, wait_bound(3 * HELD), x_clear);
    if (x_clear < 0) missed("round behind X's walk: no clear record of X");
    for (int k = HELD + 1; k < X_AHEAD; k++) env.src.resend(chan_x, lost_x + k, none, 0, 1);
    wait_lines();
    cycles(1000);
  endtask

  task behind_own_walk(int offset);
    aw_park_probe p;
    bit [63:0] lost;
    longint yh_edge;
    longint c;
    int mark = env.tbl.watch.aside.log.size();
    int open_index;
    int clear_index;

    hole_rises(offset, lost);
    for (int k = 1; k < HELD; k++) void'(env.src.send(chan_y, none, 1, 0));
    wait_lines();
    cycles(40);
    env.src.resend(chan_y, lost, none, 0, 1);
    wait_lines();
    fork
      hole_close(env.line_b.last_edge, lost, "own_walk_close_cycles");
    join_none

    // the last sequence of the window above E waits for the last step of the walk
    cycles(16);
    env.src.seq[chan_y] = lost + 2 * HELD + 1;
    void'(env.src.send(chan_y, none, 1, 0));
    wait_lines();
    yh_edge = env.line_a.last_edge;
    c = crossing(aw_time::ptp(yh_edge), SLOW_NS, yh_edge);
    probe(slow_inst(), c, offset, 1, "own_slow", p);

    wait_record(chan_y, 1, mark, 2000, open_index);
    if (open_index < 0) begin
      missed("round behind Y's walk: no open record of Y");
    end else begin
      aw_feed_pkg::aw_aside_rec r = env.tbl.watch.aside.log[open_index];
      if (r.since != aw_time::ptp(yh_edge))
        aw_report::fail("set-aside", $sformatf(
                        "Y's open record at edge %0d carries %0d ns, the packet set aside came in at %0d ns",
                        r.at,
                        r.since,
                        aw_time::ptp(
                            yh_edge
                        )
                        ));
      wait_record(chan_y, 0, open_index, wait_bound(HELD), clear_index);
      if (clear_index < 0) missed("round behind Y's walk: no clear record of Y within the bound");
      else aw_report::measure("aside_own_wait_cycles", env.tbl.watch.aside.log[clear_index].at - yh_edge);
    end

    // feed B fills the hole below the waiting packet after the 8 us crossing
    while (env.now < c + 40) @(posedge ctl.clk);
    for (int k = 0; k < HELD; k++) env.src.resend(chan_y, lost + HELD + 1 + k, none, 0, 1);
    wait_lines();
    cycles(1000);
  endtask

  // Y walks Y_SHORT positions behind Z's short walk, and V's and X's walks of 1,023 positions queue
  // behind Y's. Y's packet at the top of its window is set aside before Y's walk starts and waits behind
  // X's entry. The hole it reveals reaches the watchdog only when it is judged, so once Y's walked hole has
  // closed the set-aside time alone decides the orders of both classes.
  task behind_walks_decided(int offset);
    aw_park_probe fast;
    aw_park_probe slow;
    bit [63:0] lost_z;
    bit [63:0] lost_y;
    bit [63:0] lost_v;
    bit [63:0] lost_x;
    bit [63:0] top;
    longint b0;
    longint top_edge;
    longint unsigned since;
    int mark = env.tbl.watch.aside.log.size();
    int open_index;
    int clear_index;
    int x_clear;

    lost_z = env.src.send(chan_z, none, 0, 0);
    lost_y = env.src.send(chan_y, none, 0, 0);
    lost_v = env.src.send(chan_v, none, 0, 0);
    lost_x = env.src.send(chan_x, none, 0, 0);
    for (int k = 0; k < HELD; k++) begin
      if (k < Z_HELD) void'(env.src.send(chan_z, none, 1, 0));
      if (k < Y_SHORT) void'(env.src.send(chan_y, none, 1, 0));
      void'(env.src.send(chan_v, none, 1, 0));
      void'(env.src.send(chan_x, none, 1, 0));
    end
    wait_lines();
    cycles(40);

    // late copies on feed B queue Y's, V's and X's walks behind Z's
    b0 = env.now;
    env.src.resend(chan_z, lost_z, none, 0, 1);
    env.src.resend(chan_y, lost_y, none, 0, 1);
    env.src.resend(chan_v, lost_v, none, 0, 1);
    env.src.resend(chan_x, lost_x, none, 0, 1);
    wait_lines();

    // X's packet a window ahead takes the head of the store, and Y's packet at the top of its window
    // follows it while Z still walks
    env.src.seq[chan_x] = lost_x + X_AHEAD;
    void'(env.src.send(chan_x, none, 1, 0));
    env.src.seq[chan_y] = lost_y + 1024 + Y_SHORT;
    top = env.src.send(chan_y, none, 1, 0);
    wait_lines();
    // the line's last frame may be a keepalive, so the edge comes from the hole that the packet reveals
    top_edge = env.tbl.watch.reveal_edge_in(chan_y, lost_y + Y_SHORT + 1, top - 1);
    if (top_edge < 0) begin
      missed("round behind V's and X's walks: no hole recorded below Y's packet at the top of the window");
      top_edge = env.line_a.last_edge;
    end
    since = aw_time::ptp(top_edge);

    probe(fast_inst(), crossing(since, FAST_NS, top_edge), offset, 1, "decided_fast", fast);
    probe(slow_inst(), crossing(since, SLOW_NS, top_edge), offset, 1, "decided_slow", slow);
    fast.by_aside = 1;
    fast.since = since;
    slow.by_aside = 1;
    slow.since = since;
    fork
      hole_close(b0, lost_y, "short_walk_close_y_cycles", fast, slow);
    join_none

    wait_record(chan_y, 1, mark, 2000, open_index);
    if (open_index < 0) begin
      missed("round behind V's and X's walks: no open record of Y");
    end else begin
      aw_feed_pkg::aw_aside_rec r = env.tbl.watch.aside.log[open_index];
      aw_report::measure("aside_open_after_ingress_cycles", r.at - top_edge);
      if (r.since != since)
        aw_report::fail("set-aside", $sformatf(
                        "Y's open record at edge %0d carries %0d ns, its packet at the window's top came in at %0d ns",
                        r.at,
                        r.since,
                        since
                        ));
      wait_record(chan_y, 0, open_index, wait_bound(Z_HELD + Y_SHORT + 2 * HELD), clear_index);
      if (clear_index < 0) missed("round behind V's and X's walks: no clear record of Y within the bound");
      else aw_report::measure("aside_decided_wait_cycles", env.tbl.watch.aside.log[clear_index].at - top_edge);
    end

    // X's and Y's holes above their walks are filled once neither has anything set aside
    wait_record(chan_x, 0, mark, wait_bound(Z_HELD + Y_SHORT + 2 * HELD), x_clear);
    if (x_clear < 0) missed("round behind V's and X's walks: no clear record of X");
    for (int k = HELD + 1; k < X_AHEAD; k++) env.src.resend(chan_x, lost_x + k, none, 0, 1);
    for (bit [63:0] q = lost_y + Y_SHORT + 1; q < top; q++) env.src.resend(chan_y, q, none, 1, 0);
    wait_lines();
    cycles(1000);
  endtask

  // X walks first and Y's walk queues behind it, so Y's packets at E and E + 1 wait for Y's own walk to
  // start. Once Y's clear record is seen, Y's next packet, a window ahead of the walk, is set aside again
  // before the clear takes effect. Y's walked hole stays open meanwhile, so the orders at the clear's
  // edge are STALE with or without the void.
  task void_round();
    aw_park_probe p;
    bit [63:0] lost_x;
    bit [63:0] lost_y;
    bit [63:0] ahead = 0;
    longint at;
    int mark = env.tbl.watch.aside.log.size();
    int open_index;
    int clear_index;
    int reopen_index = -1;
    int last_clear;

    lost_x = env.src.send(chan_x, none, 0, 0);
    lost_y = env.src.send(chan_y, none, 0, 0);
    for (int k = 0; k < HELD; k++) begin
      void'(env.src.send(chan_x, none, 1, 0));
      void'(env.src.send(chan_y, none, 1, 0));
    end
    wait_lines();
    cycles(40);
    env.src.resend(chan_x, lost_x, none, 0, 1);
    env.src.resend(chan_y, lost_y, none, 0, 1);
    wait_lines();
    void'(env.src.send(chan_y, none, 1, 0));
    void'(env.src.send(chan_y, none, 1, 0));
    wait_lines();

    wait_record(chan_y, 1, mark, 2000, open_index);
    if (open_index < 0) begin
      missed("void round: no open record of Y");
    end else begin
      wait_record(chan_y, 0, open_index, wait_bound(2 * HELD), clear_index);
      if (clear_index < 0) begin
        missed("void round: no clear record of Y within the bound");
      end else begin
        at = env.tbl.watch.aside.log[clear_index].at;
        env.src.seq[chan_y] = lost_y + Y_VOID_AHEAD;
        ahead = env.src.send(chan_y, none, 1, 0);
        p = new();
        p.inst = fast_inst();
        p.sample = at + aw_feed_pkg::AW_ASIDE_CLEAR_DELAY;
        p.expected = AW_STALE;
        p.what = "void_fast_cycle_at";
        probes.push_back(p);
        fork
          order_sampled_at(p.inst, p.sample);
        join_none
        wait_record(chan_y, 1, clear_index, 300, reopen_index);
        if (reopen_index < 0) begin
          missed("void round: Y set nothing aside within 300 cycles of its clear record");
        end else begin
          longint after = env.tbl.watch.aside.log[reopen_index].at - at;
          aw_report::measure("void_open_after_clear_cycles", after);
          if (after > aw_feed_pkg::AW_ASIDE_CLEAR_DELAY + aw_feed_pkg::AW_ASIDE_OPEN_LEAD)
            missed($sformatf("void round: Y's open record came %0d cycles after its clear, too late to void it",
                             after));
          wait_record(chan_y, 0, reopen_index, wait_bound(2 * HELD), last_clear);
          if (last_clear < 0) missed("void round: no clear record of Y after the void");
        end
      end
    end

    // feed B fills the hole below Y's packet above its walk
    if (ahead != 0)
      for (bit [63:0] q = lost_y + HELD + 3; q < ahead; q++) env.src.resend(chan_y, q, none, 0, 1);
    wait_lines();
    cycles(1000);
  endtask

  // the decided order with decision point d, null when there is none
  function aw_order_rec order_at(longint d);
    for (int k = env.decided.size() - 1; k >= 0; k--) if (env.decided[k].e0 + 12 == d) return env.decided[k];
    return null;
  endfunction

  // Empty when the set-aside time decided the order sampled at p.sample: the model counted Y as set aside
  // with p.since, took that as the open time, and held no older hole, while the hole that Y's set-aside
  // packet reveals reached the watchdog only after the sample point.
  function string aside_decided(aw_park_probe p);
    aw_order_rec o = order_at(p.sample + 8);
    longint seen = env.tbl.watch.aside.event_with_time(chan_y, p.since);
    if (o == null) return "no order record";
    if (!env.tbl.watch.aside.counted_since[chan_y].exists(p.sample)) return "the model did not count Y as set aside";
    if (env.tbl.watch.aside.counted_since[chan_y][p.sample] != p.since)
      return $sformatf("the model counted Y as set aside from %0d ns",
                       env.tbl.watch.aside.counted_since[chan_y][p.sample]);
    if (o.gap_age < 0 || o.t4 - o.gap_age != p.since) return "the model's open time is not the set-aside time";
    if (o.hole_any && o.hole_time < p.since) return $sformatf("the model held a hole of Y from %0d ns", o.hole_time);
    if (seen < 0) return "no hole event of Y carries the set-aside time";
    if (seen <= p.sample) return $sformatf("the hole event with the set-aside time came at edge %0d", seen);
    return "";
  endfunction

  task check_probes();
    foreach (probes[i]) begin
      aw_park_probe p = probes[i];
      bit [7:0] got;
      while (env.now < p.sample + 10) @(posedge ctl.clk);
      got = outcome_at(p.sample + 8);
      if (got == 8'hFF) begin
        missed($sformatf("%s: no single-outcome order sampled at edge %0d", p.what, p.sample));
        continue;
      end
      if (p.by_aside) begin
        string why = aside_decided(p);
        if (p.sample <= p.hidden_until)
          aw_report::fail("park", $sformatf("%s: Y's walked hole was open until edge %0d, after the sample point %0d",
                                            p.what, p.hidden_until, p.sample));
        else if (why != "")
          aw_report::fail("park", $sformatf("%s: not decided by the set-aside time, %s", p.what, why));
        else if (p.inst == fast_inst()) by_aside_fast++;
        else by_aside_slow++;
      end else if (p.sample <= p.hidden_until) begin
        hidden++;
        continue;
      end
      if (got != p.expected)
        aw_report::fail("park", $sformatf(
                        "%s: order on instrument %0d sampled at edge %0d took reason %0d, %0d by its crossing",
                        p.what,
                        p.inst,
                        p.sample,
                        got,
                        p.expected
                        ));
      if (!hits.exists(p.what)) hits[p.what] = 0;
      hits[p.what] += 1;
    end
  endtask

  virtual task body();
    bring_up();
    quote_all();
    env.apb.write(16'h0024, 200000);
    env.apb.write(16'h0408, FAST_NS);
    env.apb.write(16'h0408 + 16 * 7, SLOW_NS);
    env.tbl.watch.aside.logging = 1;
    cycles(200);

    for (int r = 0; r < 6; r++) behind_other_walk(r % 3 - 1, r >= 3);
    for (int r = 0; r < 3; r++) behind_own_walk(r - 1);
    for (int r = 0; r < 3; r++) behind_walks_decided(r - 1);
    void_round();
    check_probes();

    foreach (hits[w]) aw_report::measure(w, hits[w]);
    aw_report::measure("aside_opens_y", env.tbl.watch.aside.opens[chan_y]);
    aw_report::measure("aside_clears_y", env.tbl.watch.aside.clears[chan_y]);
    aw_report::measure("aside_voided_y", env.tbl.watch.aside.voided[chan_y]);
    aw_report::measure("aside_counted_orders_y", env.tbl.watch.aside.counted[chan_y]);
    aw_report::measure("aside_opens_all", env.tbl.watch.aside.opens.sum());
    aw_report::measure("park_not_reached", not_reached);
    aw_report::measure("aside_rises_hidden", hidden);
    aw_report::measure("aside_decided_fast", by_aside_fast);
    aw_report::measure("aside_decided_slow", by_aside_slow);
    aw_report::measure("park_stale_cycles", env.now);
    if (env.tbl.watch.aside.opens[chan_y] < 13)
      aw_report::fail("coverage", $sformatf("%0d open records of Y, at least one per round expected",
                                            env.tbl.watch.aside.opens[chan_y]));
    if (by_aside_fast < 3 || by_aside_slow < 3)
      aw_report::fail("coverage", $sformatf(
                      "%0d orders of class 0 and %0d of class 7 decided by the set-aside time, 3 of each expected",
                      by_aside_fast,
                      by_aside_slow
                      ));
    if (env.tbl.watch.aside.voided[chan_y] < 1) aw_report::fail("coverage", "no clear record of Y was voided");
  endtask
endclass

// The set-aside store filled behind a blocked head. Channel X's (18) walk is queued behind Z's (16)
// and Y's (17), and X's packet a window ahead of it waits for the walk's last steps at the head of
// the store. Nothing leaves the store meanwhile, so X's next 1,023 packets, alternating between feed A
// and feed B four cycles apart, fill it, and the packet after them is freed and counted under
// NO_CELL of its line. The other line's copy of that packet is sent once X's clear record is seen.
class aw_test_park_full extends aw_test_park_base;
  localparam int HELD = 1023;
  localparam int STORE = 1024;
  int chan_z = 16;
  int chan_y = 17;
  int chan_x = 18;
  bit [255:0] none[$];
  bit [63:0] applied[$];
  bit watching;

  function new(aw_env env);
    super.new(env);
  endfunction

  task watch_commits();
    while (watching) begin
      @(posedge ctl.clk);
      if (env.cm.valid === 1'b1 && env.cm.chan == chan_x && env.cm.last === 1'b1) applied.push_back(env.cm.seq);
    end
  endtask

  virtual task body();
    bit [63:0] lost[3];
    int chans[3] = '{chan_z, chan_y, chan_x};
    bit [63:0] fill[$];
    bit [63:0] freed;
    int freed_line;
    int mark;
    int open_index;
    int clear_index;
    longint last_in;
    bit [31:0] values[64];
    int judged[2];

    if (env.buf_cells <= STORE) begin
      aw_report::fail("tb", $sformatf("the set-aside store holds every one of the %0d cells, so it cannot fill",
                                      env.buf_cells));
      return;
    end
    bring_up();
    env.apb.write(16'h0024, 200000);
    env.tbl.watch.aside.logging = 1;
    env.tbl.watch.aside.full_expected = 1;
    foreach (chans[k]) void'(env.src.send(chans[k], none));
    cycles(200);

    // one packet lost on both lines per channel, then the held runs on feed A
    foreach (chans[k]) lost[k] = env.src.send(chans[k], none, 0, 0);
    for (int i = 0; i < HELD; i++) foreach (chans[k]) void'(env.src.send(chans[k], none, 1, 0));
    wait_lines();
    cycles(40);
    watching = 1;
    fork
      watch_commits();
    join_none

    // late copies: Z walks, and Y's and X's walks queue behind it
    mark = env.tbl.watch.aside.log.size();
    foreach (chans[k]) env.src.resend(chans[k], lost[k], none, 0, 1);
    cycles(17);
    env.src.seq[chan_x] = lost[2] + 2040;
    void'(env.src.send(chan_x, none, 1, 0));
    wait_lines();

    // 1,024 more packets of X, the last of which finds the store full
    for (int i = HELD + 1; i <= 2 * HELD + 2; i++) if (i != 2040) fill.push_back(lost[2] + i);
    foreach (fill[i]) env.src.resend(chan_x, fill[i], none, i % 2 == 0, i % 2 == 1);
    env.line_b.q[0].idle = 4;
    freed = fill[$];
    freed_line = (fill.size() - 1) % 2;
    env.src.seq[chan_x] = freed + 1;
    wait_lines();
    last_in = env.now;

    wait_record(chan_x, 1, mark, 100, open_index);
    if (open_index < 0) begin
      aw_report::fail("coverage", "no open record of X");
    end else begin
      wait_record(chan_x, 0, open_index, 4 * (2 * 3 * HELD + 8 * STORE + 224), clear_index);
      if (clear_index < 0) aw_report::fail("coverage", "no clear record of X within the bound");
      else if (env.tbl.watch.aside.log[clear_index].at < last_in)
        aw_report::fail("coverage", $sformatf(
                        "X's clear record at edge %0d came before its last packet at edge %0d, so the store never filled",
                        env.tbl.watch.aside.log[clear_index].at,
                        last_in
                        ));
    end

    // the freed packet comes again on the other line and is applied in its place
    cycles(500);
    env.src.resend(chan_x, freed, none, freed_line == 1, freed_line == 0);
    wait_lines();
    cycles(3000);
    watching = 0;

    // the applied stream of X holds every sequence once and in order
    for (int i = 0; i < applied.size(); i++)
    if (applied[i] != lost[2] + i) begin
      aw_report::fail("stream", $sformatf("X's record %0d is sequence 0x%0h, 0x%0h expected", i, applied[i],
                                          lost[2] + i));
      break;
    end
    if (applied.size() != 2 * HELD + 3)
      aw_report::fail("stream", $sformatf("%0d packets of X applied, %0d expected", applied.size(), 2 * HELD + 3));

    // NO_CELL counts the freed packet on its own line only
    for (int k = 0; k < 64; k++) env.apb.read(16'h0100 + 4 * k, values[k]);
    for (int l = 0; l < 2; l++) begin
      judged[l] = 0;
      for (int o = 0; o < 8; o++) judged[l] += values[32+8*l+o];
      aw_report::measure($sformatf("line%0d_received_less_judged", l), values[l] - judged[l]);
      if (values[l] - judged[l] != (l == freed_line))
        aw_report::fail("counter", $sformatf("line %0d: %0d frames received, %0d judged, %0d freed expected", l,
                                             values[l], judged[l], l == freed_line));
    end
    aw_report::measure("no_cell_frames", values[13]);
    if (values[13] != 1) aw_report::fail("counter", $sformatf("counter 13 (NO_CELL) %0d, 1 expected", values[13]));
    for (int k = 3; k < 13; k++)
      if (values[k] != 0) aw_report::fail("counter", $sformatf("counter %0d %0d, no receiver drop expected", k, values[k]));
    aw_report::measure("store_bound_max", env.tbl.watch.aside.bound_max);
    aw_report::measure("store_full_hits", env.tbl.watch.aside.full_hits);
    if (env.tbl.watch.aside.full_hits != 1)
      aw_report::fail("model", $sformatf("the model's store bound passed %0d entries %0d times, once expected", STORE,
                                         env.tbl.watch.aside.full_hits));
  endtask
endclass

