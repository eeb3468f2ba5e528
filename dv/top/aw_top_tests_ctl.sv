// event log, interrupt causes and counters under traffic
class aw_test_events extends aw_test_credit_base;
  longint unsigned last_time;
  bit [7:0] last_code;
  int same_stamp;
  int entries_read;

  function new(aw_env env);
    super.new(env);
  endfunction

  virtual function void match(longint unsigned t, bit [7:0] code, bit [31:0] data);
    aw_evt_exp hit = null;
    if (t < last_time || (t == last_time && code < last_code))
      aw_report::fail("event", $sformatf(
                      "entry code 0x%02x at %0d after code 0x%02x at %0d", code, t, last_code, last_time));
    if (t == last_time) same_stamp++;
    last_time = t;
    last_code = code;
    foreach (env.kill.events.q[i]) begin
      aw_evt_exp e = env.kill.events.q[i];
      if (e.seen || e.code != code || ((e.data ^ data) & e.data_mask) != 0) continue;
      if (t < e.time_lo || t > e.time_hi) continue;
      hit = e;
      break;
    end
    if (hit == null)
      aw_report::fail("event", $sformatf("unexpected entry code 0x%02x data 0x%08x time %0d", code, data, t));
    else hit.seen = 1;
  endfunction

  // every expected event stamped before 'upto' was seen, or 'dropped' of them were lost to a full ring
  function void missing(longint unsigned upto, output int dropped, input bit overflow = 0);
    aw_evt_exp keep[$];
    dropped = 0;
    foreach (env.kill.events.q[i]) begin
      aw_evt_exp e = env.kill.events.q[i];
      if (e.seen) continue;
      if (e.time_hi >= upto) begin
        keep.push_back(e);
        continue;
      end
      if (e.optional) continue;
      if (overflow) dropped++;
      else
        aw_report::fail("event", $sformatf(
                        "missing code 0x%02x data 0x%08x stamped %0d to %0d", e.code, e.data, e.time_lo, e.time_hi));
    end
    env.kill.events.q = keep;
  endfunction

  task read_ring(output int n, input bit overflow = 0, output int dropped);
    bit [31:0] count;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] code;
    bit [31:0] data;
    longint unsigned upto = ctl.ptp_time;
    env.apb.read(16'h0A00, count);
    n = count;
    for (int k = 0; k < count; k++) begin
      env.apb.read(16'h0A04, lo);
      env.apb.read(16'h0A08, hi);
      env.apb.read(16'h0A0C, code);
      env.apb.read(16'h0A10, data);
      env.apb.write(16'h0A14, 0);
      if (code[31:8] != 0) aw_report::fail("register", $sformatf("EVT_CODE 0x%08x", code));
      match({hi, lo}, code[7:0], data);
    end
    entries_read += n;
    env.apb.check(16'h0A00, 0, '1, "EVT_COUNT after popping every entry");
    missing(upto, dropped, overflow);
  endtask

  // EVT_COUNT stays zero, and the next event is the only entry
  task empty_pops(int n);
    bit [31:0] v;
    env.apb.check(16'h0A00, 0, '1, "EVT_COUNT before popping an empty ring");
    repeat (n) env.apb.write(16'h0A14, 0);
    env.apb.check(16'h0A00, 0, '1, "EVT_COUNT after popping an empty ring");
    env.apb.write(16'h0040, (3 << 16) | 16'(env.n_inst));
    cycles(20);
    env.apb.check(16'h0A00, 0, '1, "EVT_COUNT after a kill outside its scope's range");
    kill_cmd(2, 30);
    cycles(100);
    env.apb.check(16'h0A00, 2, '1, "EVT_COUNT after one kill and its mass-cancel");
    env.apb.check(16'h0A0C, 8'h01, '1, "EVT_CODE of the first entry after an empty pop");
    env.apb.check(16'h0A10, {8'(AW_CAUSE_APB), 6'd0, 2'd2, 16'd30}, '1, "EVT_DATA of the first entry after an empty pop");
    rearm_kill(2, 30);
    cycles(40);
    drain_ring();
  endtask

  task drain_ring();
    int n;
    int dropped;
    read_ring(n, 0, dropped);
  endtask

  function int expect_counter(int k, longint p, bit high);
    int v = 0;
    foreach (env.decided[i]) begin
      aw_order_rec o = env.decided[i];
      longint d = o.e0 + 12;
      int hits = 0;
      foreach (o.outcomes[j]) begin
        bit [7:0] r = o.outcomes[j];
        if ((k == 18 && r == 0) || (k == 19 && r != 0) || (k >= 20 && k <= 31 && r == k - 19)) hits++;
      end
      if (high ? (d <= p && hits != 0) : (d + 8 <= p - 6 && hits == o.outcomes.size())) v++;
    end
    return v;
  endfunction

  task counters_under_traffic();
    bit [31:0] v;
    int checks = 0;
    env.apb.write(16'h0200, 0);
    env.decided.delete();
    fork
      order_stream();
    join_none
    orders_on = 1;
    exe_on = 1;
    cycles(500);
    repeat (6) begin
      for (int k = 18; k <= 31; k++) begin
        int lo;
        int hi;
        env.apb.read(16'h0100 + 4 * k, v);
        lo = expect_counter(k, env.apb.last_edge, 0);
        hi = expect_counter(k, env.apb.last_edge, 1);
        checks++;
        if (v < lo || v > hi)
          aw_report::fail("counter", $sformatf(
                          "counter %0d read %0d at edge %0d, expected %0d to %0d", k, v, env.apb.last_edge, lo, hi));
      end
      cycles($urandom_range(50, 400));
    end
    orders_on = 0;
    exe_on = 0;
    wait_idle();
    aw_report::measure("counter_reads_under_traffic", checks);
  endtask

  task line_down_count();
    bit [31:0] v;
    env.apb.read(16'h0100 + 4 * 60, v);
    if (v != env.lines.down_count(env.apb.last_edge))
      aw_report::fail("counter", $sformatf("counter 60 (line-down events) %0d, expected %0d", v,
                                           env.lines.down_count(env.apb.last_edge)));
  endtask

  task irq_causes();
    bit [255:0] none[$];
    // KILL: raised, masked, cleared
    env.apb.write(16'h0010, 7);
    env.apb.write(16'h0014, 1);
    kill_cmd(1, client_of(12));
    cycles(20);
    env.apb.check(16'h0010, 1, 32'h5, "IRQ_STATUS after a kill");
    env.apb.write(16'h0014, 0);
    cycles(20);
    env.apb.check(16'h0010, 1, 32'h5, "IRQ_STATUS masked");
    env.apb.write(16'h0014, 1);
    cycles(20);
    env.apb.write(16'h0010, 1);
    cycles(20);
    env.apb.check(16'h0010, 0, 32'h5, "IRQ_STATUS cleared");
    rearm_kill(1, client_of(12));

    // LINE_DOWN: both feed lines fall silent past a short timeout
    env.apb.write(16'h0020, 20000);
    env.apb.write(16'h0014, 4);
    keepalive_on = 0;
    cycles(9000);
    env.apb.check(16'h0010, 4, 32'h5, "IRQ_STATUS after lines down");
    env.apb.write(16'h0014, 0);
    cycles(20);
    env.apb.write(16'h0010, 4);
    cycles(20);
    env.apb.check(16'h0010, 0, 32'h5, "IRQ_STATUS line down cleared");
    keepalive_on = 1;
    cycles(1500);
    env.apb.write(16'h0020, 1000000);
    line_down_count();

    // RESYNC: a session change on both feed lines is an accepted claim
    env.apb.write(16'h0014, 2);
    env.src.session[29] = 32'h5E55_2000;
    void'(env.src.send(29, none, 1, 1, 5000));
    env.kill.events.add(8'h04, (5 << 8) | 29, 32'hFF1F, env.now, env.now + 3000);
    cycles(600);
    void'(env.src.send(29, none));
    cycles(400);
    env.apb.check(16'h0010, 2, 32'h2, "IRQ_STATUS after a resync");
    if (ctl.irq !== 1'b1) aw_report::fail("irq", "irq low with IRQ_STATUS.RESYNC enabled");
    env.apb.write(16'h0010, 2);
    cycles(10);
    env.apb.check(16'h0010, 0, 32'h2, "IRQ_STATUS resync cleared");
    if (ctl.irq !== 1'b0) aw_report::fail("irq", "irq high after IRQ_STATUS.RESYNC was cleared");
    env.apb.write(16'h0014, 0);
    env.apb.check(16'h0100 + 4 * 59, 1, '1, "counter 59 (resyncs)");
  endtask

  virtual task body();
    int n;
    int dropped;
    bit [31:0] v;
    bit [31:0] lost;
    bring_up();
    quote_all();

    // reset kill, line up, global rearm and the reset mass-cancel
    drain_ring();

    // pops on an empty ring do nothing
    empty_pops(3);

    // a kill, a refused rearm, a refused report, in one cycle at some of these offsets
    for (int off = 0; off < 12; off++) begin
      env.exe_drv.push(exe_report(client_of(1), 64'hFFFF_FFFF_FFFF));
      cycles(off);
      kill_cmd(1, client_of(13));
      wait_idle();
      rearm_kill(1, client_of(13));
      cycles(40);
    end
    env.apb.write(16'h0048, (1 << 16) | client_of(14));
    cycles(20);
    @(negedge ctl.clk);
    ctl.kill_pin[0] = 1;
    cycles(40);
    rearm_kill(1, client_of(14));
    @(negedge ctl.clk);
    ctl.kill_pin[0] = 0;
    cycles(40);
    rearm_kill(1, client_of(14));
    env.apb.write(16'h0048, 0);
    cycles(100);
    drain_ring();
    aw_report::measure("events_in_one_cycle", same_stamp);

    // partial strobes change nothing, an EVT_POP included
    kill_cmd(1, client_of(15));
    cycles(100);
    env.apb.read(16'h0A00, v);
    env.apb.write(16'h0A14, 0, 1, 4'h7);
    env.apb.check(16'h0A00, v, '1, "EVT_COUNT after a partial-strobe pop");
    env.apb.write(16'h0040, (1 << 16) | client_of(16), 1, 4'hE);
    cycles(20);
    check_kill_regs();
    rearm_kill(1, client_of(15));
    cycles(50);
    drain_ring();

    irq_causes();
    cycles(200);
    drain_ring();

    // a full ring drops the newest entries and counts them
    env.apb.read(16'h0100 + 4 * 63, lost);
    for (int k = 0; k < 1100; k++) begin
      aw_frame f = exe_report(0, 1);
      f.data[1] = 8'd31;
      env.exe_drv.push(f);
    end
    wait_idle();
    cycles(50);
    env.apb.check(16'h0A00, 1024, '1, "EVT_COUNT of a full ring");
    env.apb.read(16'h0100 + 4 * 63, v);
    read_ring(n, 1, dropped);
    aw_report::measure("events_dropped", dropped);
    if (v - lost != dropped)
      aw_report::fail("counter", $sformatf("counter 63 grew by %0d, %0d events dropped", v - lost, dropped));
    if (dropped != 1100 - 1024) aw_report::fail("event", $sformatf("%0d events dropped, expected 76", dropped));

    // logging resumes after the ring is emptied, with pops on the empty ring between
    empty_pops(2);
    kill_cmd(1, client_of(17));
    cycles(100);
    rearm_kill(1, client_of(17));
    cycles(50);
    drain_ring();

    counters_under_traffic();
    cycles(200);
    drain_ring();
    empty_pops(1);
    env.apb.check(16'h0070, env.tbl.watch.overflows, '1, "WD_OVERFLOW");
    aw_report::measure("event_entries_read", entries_read);
  endtask
endclass

// pin 0 latching new client kills by PIN_MAP writes while m_me holds back every mass-cancel
class aw_test_pin_event_wait extends aw_test_events;
  localparam int PIN_CLIENT = 40;
  localparam int WRITE_LIMIT = 2000;

  function new(aw_env env);
    super.new(env);
  endfunction

  // A write that is still waiting after the limit leaves the case without its stimulus, so it fails.
  task bounded_write(bit [15:0] addr, bit [31:0] data, string what);
    bit done = 0;
    longint start = longint'(ctl.cycle);
    fork
      begin
        env.apb.write(addr, data);
        done = 1;
      end
    join_none
    repeat (WRITE_LIMIT) if (!done) @(posedge ctl.clk);
    if (done) begin
      aw_report::measure($sformatf("%s_cycles", what), env.apb.last_edge - start);
      return;
    end
    aw_report::fail("tb", $sformatf("%s still waiting in pready after %0d cycles with m_me held", what, WRITE_LIMIT));
    env.me_ready.percent = 100;
    while (!done) @(posedge ctl.clk);
    env.me_ready.percent = 0;
  endtask

  task kill_writes();
    bit done = 0;
    longint start = longint'(ctl.cycle);
    fork
      begin
        for (int c = 0; c < 16; c++) kill_cmd(1, c);
        done = 1;
      end
    join_none
    repeat (WRITE_LIMIT) if (!done) @(posedge ctl.clk);
    if (done) begin
      aw_report::measure("kill_cmd_writes_cycles", env.apb.last_edge - start);
      return;
    end
    aw_report::fail("tb", $sformatf("KILL_CMD writes still waiting in pready after %0d cycles with m_me held",
                                    WRITE_LIMIT));
    env.me_ready.percent = 100;
    while (!done) @(posedge ctl.clk);
    env.me_ready.percent = 0;
  endtask

  // m_me held from 20 cycles after the pin maps, through the client kills
  task hold_me_kills();
    cycles(20);
    env.me_ready.percent = 0;
    cycles(20);
    kill_writes();
    cycles(400);
  endtask

  // the mass-cancels still owed after the reads, then every one sent once m_me is released 'hold' cycles later
  task release_me(int hold);
    int owed = 0;
    foreach (env.kill.mc_q[i]) if (!env.kill.mc_q[i].seen) owed++;
    aw_report::measure("mass_cancels_owed_at_reads", owed);
    cycles(hold);
    env.me_ready.percent = 100;
    cycles(800);
    foreach (env.kill.mc_q[i]) begin
      aw_mc_exp m = env.kill.mc_q[i];
      if (!m.seen)
        aw_report::fail("masscancel", $sformatf("scope %0d target %0d cause %0d not sent after m_me was released",
                                                m.scope, m.target, m.cause));
    end
  endtask

  // The scoreboard expects event 0x0A while its mass-cancel is on m_me. The specification does not time that
  // event against m_me, so with m_me held each one is allowed from its kill time on.
  function void cancel_events_from_kill_time();
    foreach (env.kill.events.q[i]) begin
      aw_evt_exp e = env.kill.events.q[i];
      if (e.seen || e.code != 8'h0A) continue;
      foreach (env.kill.mc_q[k]) begin
        aw_mc_exp m = env.kill.mc_q[k];
        if (!m.seen || ((e.data ^ {14'd0, m.scope, m.target[15:0]}) & e.data_mask) != 0) continue;
        if (m.seen_time < e.time_lo) e.time_lo = m.seen_time;
      end
    end
  endfunction

  virtual task body();
    bit [31:0] v;
    int lo;
    int hi;
    bring_up();
    cycles(200);
    drain_ring();

    // pin 0 on client 40, then m_me held through the kills and the reads
    env.sb.strict_latency = 0;
    env.apb.write(16'h0048, (1 << 16) | PIN_CLIENT);
    hold_me_kills();
    @(negedge ctl.clk);
    ctl.kill_pin[0] = 1;
    cycles(100);
    for (int k = 1; k <= 5; k++)
      bounded_write(16'h0048, (1 << 16) | (PIN_CLIENT + k), $sformatf("pin0_map_client_%0d", PIN_CLIENT + k));
    cycles(30);

    env.apb.check(16'h0058, env.kill.client_bits(1), '1, "KILL_CLIENT_HI with m_me held");
    env.apb.check(16'h0010, env.kill.irq_kill, 32'h1, "IRQ_STATUS.KILL with m_me held");
    env.apb.read(16'h0100 + 4 * 56, v);
    env.kill.latch_count(env.apb.last_edge, lo, hi);
    if (lo != hi)
      aw_report::fail("tb", $sformatf("counter 56 read at edge %0d meets a kill still latching (%0d to %0d)",
                                      env.apb.last_edge, lo, hi));
    if (v < lo || v > hi)
      aw_report::fail("counter", $sformatf("counter 56 (kills latched) %0d at edge %0d with m_me held, expected %0d",
                                           v, env.apb.last_edge, lo));
    release_me(270);

    // the kill events against their kill times
    check_kill_regs();
    env.kill.exact_event_stamps();
    cancel_events_from_kill_time();
    drain_ring();

    @(negedge ctl.clk);
    ctl.kill_pin[0] = 0;
    cycles(30);
    for (int c = 0; c < 16; c++) rearm_kill(1, c);
    for (int k = 0; k <= 5; k++) rearm_kill(1, PIN_CLIENT + k);
    env.apb.write(16'h0048, 0);
    cycles(50);
    check_kill_regs();
    drain_ring();
  endtask
endclass

// pin 0 remapped from one instrument to another while m_me holds back the first one's mass-cancel, with the
// pin high through the write or low at the write and rising again after it
class aw_test_pin_inst_evt_wait extends aw_test_pin_event_wait;
  localparam int FIRST_INST = 50;
  localparam int NEXT_INST = 51;
  localparam int PIN1_CLIENT = 40;
  bit remap_low;
  bit next_seen;
  longint unsigned next_stamp;

  function new(aw_env env, bit remap_low);
    super.new(env);
    this.remap_low = remap_low;
  endfunction

  virtual function void match(longint unsigned t, bit [7:0] code, bit [31:0] data);
    if (code == 8'h01 && data[17:0] == {2'd3, 16'(NEXT_INST)} && !next_seen) begin
      next_seen = 1;
      next_stamp = t;
    end
    super.match(t, code, data);
  endfunction

  // a read still waiting after the limit fails, and m_me is let go so that it ends
  task bounded_read(bit [15:0] addr, output bit [31:0] v, input string what);
    bit done = 0;
    bit [31:0] r;
    int ready = env.me_ready.percent;
    fork
      begin
        env.apb.read(addr, r);
        done = 1;
      end
    join_none
    repeat (WRITE_LIMIT) if (!done) @(posedge ctl.clk);
    if (!done) begin
      aw_report::fail("tb", $sformatf("%s still waiting in pready after %0d cycles", what, WRITE_LIMIT));
      env.me_ready.percent = 100;
      while (!done) @(posedge ctl.clk);
      env.me_ready.percent = ready;
    end
    v = r;
  endtask

  task check_inst(int inst, string when);
    bit [31:0] v;
    bit expected = env.kill.latched(aw_kill_key(3, 16'(inst)));
    env.apb.write(16'h0060, inst);
    bounded_read(16'h0064, v, $sformatf("KILL_INST read of instrument %0d", inst));
    if (v[0] != expected)
      aw_report::fail("register", $sformatf("KILL_INST of instrument %0d read %0d %s, expected %0d", inst, v[0], when,
                                            expected));
  endtask

  task check_kill_count(string when);
    bit [31:0] v;
    int lo;
    int hi;
    env.apb.read(16'h0100 + 4 * 56, v);
    env.kill.latch_count(env.apb.last_edge, lo, hi);
    if (lo != hi)
      aw_report::fail("tb", $sformatf("counter 56 read at edge %0d meets a kill still latching (%0d to %0d)",
                                      env.apb.last_edge, lo, hi));
    if (v < lo || v > hi)
      aw_report::fail("counter", $sformatf("counter 56 (kills latched) %0d at edge %0d %s, expected %0d", v,
                                           env.apb.last_edge, when, lo));
  endtask

  task check_refused_count();
    bit [31:0] v;
    env.apb.read(16'h0100 + 4 * 58, v);
    if (v < env.kill.rearm_refused || v > env.kill.rearm_refused + env.kill.rearm_unsure)
      aw_report::fail("counter", $sformatf("counter 58 (rearms refused) %0d, expected %0d to %0d", v,
                                           env.kill.rearm_refused, env.kill.rearm_refused + env.kill.rearm_unsure));
  endtask

  function aw_mc_exp next_kill();
    foreach (env.kill.mc_q[i])
      if (env.kill.mc_q[i].scope == 3 && env.kill.mc_q[i].target == NEXT_INST) return env.kill.mc_q[i];
    return null;
  endfunction

  // the stamp of the new instrument's kill event against the kill time of its mass-cancel
  function void check_next_stamp();
    aw_mc_exp m = next_kill();
    longint at = -1;
    if (m == null || !m.seen) begin
      aw_report::fail("masscancel", $sformatf("no mass-cancel of instrument %0d to time its kill event", NEXT_INST));
      return;
    end
    if (!next_seen) begin
      aw_report::fail("event", $sformatf("no kill event of instrument %0d in the ring", NEXT_INST));
      return;
    end
    for (longint e = m.time_lo_edge; e <= m.time_hi_edge && at < 0; e++) if (aw_time::ptp(e) == m.seen_time) at = e;
    aw_report::measure("inst_event_after_kill_ns", longint'(next_stamp) - longint'(m.seen_time));
    if (at < 0) return;
    if (next_stamp < aw_time::lowest(at, at + 4) || next_stamp > aw_time::highest(at, at + 4))
      aw_report::fail("event", $sformatf("kill event of instrument %0d stamped %0d, %0d ns after its kill time %0d",
                                         NEXT_INST, next_stamp, longint'(next_stamp) - longint'(m.seen_time),
                                         m.seen_time));
  endfunction

  virtual task body();
    longint next_latch;
    bring_up();
    cycles(200);
    drain_ring();

    // pin 0 on an instrument, pin 1 on a client, then m_me held through the kills and the reads
    env.sb.strict_latency = 0;
    env.apb.write(16'h0048, (3 << 16) | FIRST_INST);
    env.apb.write(16'h004C, (1 << 16) | PIN1_CLIENT);
    hold_me_kills();
    @(negedge ctl.clk);
    ctl.kill_pin[1] = 1;
    cycles(100);
    for (int k = 1; k <= 4; k++)
      bounded_write(16'h004C, (1 << 16) | (PIN1_CLIENT + k), $sformatf("pin1_map_client_%0d", PIN1_CLIENT + k));
    cycles(30);

    @(negedge ctl.clk);
    ctl.kill_pin[0] = 1;
    if (remap_low) begin
      cycles(180);
      @(negedge ctl.clk);
      ctl.kill_pin[0] = 0;
      cycles(20);
      bounded_write(16'h0048, (3 << 16) | NEXT_INST, "pin0_map_low");
      cycles(60);
      @(negedge ctl.clk);
      ctl.kill_pin[0] = 1;
      next_latch = longint'(ctl.cycle) + 8;
    end else begin
      cycles(200);
      bounded_write(16'h0048, (3 << 16) | NEXT_INST, "pin0_map_high");
      next_latch = env.apb.last_edge + 4;
    end
    while (longint'(ctl.cycle) < next_latch + 32) @(posedge ctl.clk);
    if (next_kill() == null)
      aw_report::fail("tb", $sformatf("instrument %0d latched no new kill in the model", NEXT_INST));

    check_inst(NEXT_INST, "with m_me held");
    check_kill_count("with m_me held");
    release_me(500);

    // every event against the model
    check_kill_regs();
    check_inst(FIRST_INST, "after m_me was released");
    check_inst(NEXT_INST, "after m_me was released");
    env.kill.exact_event_stamps();
    cancel_events_from_kill_time();
    drain_ring();
    check_next_stamp();

    // pins down, the client kills rearmed, and the counters against the model
    @(negedge ctl.clk);
    ctl.kill_pin = 0;
    cycles(30);
    for (int c = 0; c < 16; c++) rearm_kill(1, c);
    for (int k = 0; k <= 4; k++) rearm_kill(1, PIN1_CLIENT + k);
    env.apb.write(16'h0048, 0);
    env.apb.write(16'h004C, 0);
    cycles(50);
    check_kill_regs();
    check_kill_count("at the end");
    check_refused_count();
    drain_ring();
  endtask
endclass

// instrument kills from KILL_CMD and from a pin, and their rearms, with m_me free, against the event log
// and the kill and rearm counters
class aw_test_kill_inst_events extends aw_test_pin_inst_evt_wait;
  localparam int CMD_INST = 60;
  localparam int PIN_INST = 61;

  function new(aw_env env);
    super.new(env, 0);
  endfunction

  task settle_and_read();
    cycles(100);
    env.kill.exact_event_stamps();
    drain_ring();
    check_kill_count("with m_me free");
  endtask

  virtual task body();
    bring_up();
    cycles(200);
    drain_ring();

    // KILL_CMD and REARM pairs
    kill_cmd(3, CMD_INST);
    settle_and_read();
    check_inst(CMD_INST, "after KILL_CMD");
    rearm_kill(3, CMD_INST);
    settle_and_read();
    check_inst(CMD_INST, "after its rearm");

    // pin 0 rising on an instrument, then a REARM pair once it is low
    env.apb.write(16'h0048, (3 << 16) | PIN_INST);
    cycles(20);
    @(negedge ctl.clk);
    ctl.kill_pin[0] = 1;
    settle_and_read();
    check_inst(PIN_INST, "after pin 0 rose");
    @(negedge ctl.clk);
    ctl.kill_pin[0] = 0;
    cycles(30);
    rearm_kill(3, PIN_INST);
    settle_and_read();
    check_inst(PIN_INST, "after its rearm");
    env.apb.write(16'h0048, 0);

    check_kill_regs();
    check_refused_count();
  endtask
endclass
