// a write for the load test's APB thread, from a pin thread
class aw_apb_req;
  bit rearm;
  bit [1:0] scope;
  bit [15:0] addr;
  bit [31:0] data;
  bit done;
endclass

// kill and rearm event stamps read from the ring against the kill times and rearm writes, with the largest
// lag kept per group
class aw_test_stamp_base extends aw_test_pin_inst_evt_wait;
  longint unsigned stamps[bit [39:0]];
  int mc_checked;
  bit [17:0] rearm_target[$];
  longint rearm_edge[$];
  longint lag_ns[string];
  longint lag_cycles[string];
  string lag_where[string];
  int lag_count[string];
  string where;
  string group;
  longint ref_edge;
  longint last_write = -1;
  int writes_in_row;
  int writes_four_apart;
  longint pready_wait_max;

  function new(aw_env env);
    super.new(env, 0);
  endfunction

  virtual function void match(longint unsigned t, bit [7:0] code, bit [31:0] data);
    bit [39:0] k = stamp_key(code, data);
    if (code inside {8'h01, 8'h02, 8'h03}) begin
      if (stamps.exists(k))
        aw_report::fail("tb", $sformatf("code 0x%02x data 0x%08x logged twice between two lag checks", code, data));
      stamps[k] = t;
    end
    super.match(t, code, data);
  endfunction

  static function bit [39:0] stamp_key(bit [7:0] code, bit [31:0] data);
    return {code, data & ((code == 8'h01) ? 32'hFF03_FFFF : 32'h0003_FFFF)};
  endfunction

  // the edge from 'from' to 'from + span' at which ptp_time reads t, -1 when there is none
  static function longint edge_of(longint unsigned t, longint from, longint span);
    for (longint e = from; e <= from + span; e++) if (aw_time::ptp(e) == t) return e;
    return -1;
  endfunction

  // Called at a falling edge, so the setup phase starts at once and writes in a row follow each other as
  // closely as pready allows.
  task write_now(bit [15:0] addr, bit [31:0] data);
    bit [31:0] r;
    bit err;
    longint start = longint'(ctl.cycle);
    env.apb.access(1, addr, data, r, err, 1);
    if (err) aw_report::fail("apb", $sformatf("write 0x%04x: pslverr", addr));
    if (env.apb.last_edge - start - 1 > pready_wait_max) pready_wait_max = env.apb.last_edge - start - 1;
    if (addr == 16'h0040 && last_write >= 0 && start == last_write + 1) begin
      writes_in_row++;
      if (env.apb.last_edge - last_write <= 4) writes_four_apart++;
    end
    last_write = env.apb.last_edge;
  endtask

  task rearm_now(int scope, int target);
    write_now(16'h0044, (scope << 16) | target);
    write_now(16'h0044, (scope << 16) | target);
    rearm_target.push_back(18'((scope << 16) | target));
    rearm_edge.push_back(env.apb.last_edge);
  endtask

  task rearm_timed(int scope, int target);
    rearm_kill(scope, target);
    rearm_target.push_back(18'((scope << 16) | target));
    rearm_edge.push_back(env.apb.last_edge);
  endtask

  function void note(string kind, longint ns, longint cyc, string text);
    $display("LAG %s_%s %s: %s, %0d ns, %0d cycles", group, kind, where, text, ns, cyc);
    keep_max({group, "_", kind}, ns, cyc, text);
    keep_max({"all_", kind}, ns, cyc, text);
  endfunction

  function void keep_max(string k, longint ns, longint cyc, string text);
    if (!lag_count.exists(k)) begin
      lag_count[k] = 0;
      lag_cycles[k] = cyc - 1;
    end
    lag_count[k]++;
    if (cyc > lag_cycles[k]) begin
      lag_ns[k] = ns;
      lag_cycles[k] = cyc;
      lag_where[k] = {group, " ", where, ", ", text};
    end
  endfunction

  // Every kill since the last check against its own mass-cancel's kill time, and every timed rearm against
  // its second write. A rearm clears at P + 2, so its event is held to that edge plus the kill's lag.
  function void check_lags();
    for (int i = mc_checked; i < env.kill.mc_q.size(); i++) begin
      aw_mc_exp m = env.kill.mc_q[i];
      bit [39:0] k = stamp_key(8'h01, {m.cause, 6'd0, m.scope, m.target[15:0]});
      string text = $sformatf("scope %0d target %0d cause %0d", m.scope, m.target, m.cause);
      longint at;
      longint ev;
      if (!m.seen) begin
        aw_report::fail("masscancel", $sformatf("%s %s: no mass-cancel", where, text));
        continue;
      end
      if (!stamps.exists(k)) begin
        aw_report::fail("event", $sformatf("%s %s: no kill event in the ring", where, text));
        continue;
      end
      at = edge_of(m.seen_time, m.time_lo_edge, m.time_hi_edge - m.time_lo_edge);
      ev = (at < 0) ? -1 : edge_of(stamps[k], at, 4 * AW_INST_EVT_LAG_CYCLES);
      if (ev < 0) begin
        aw_report::fail("event", $sformatf("%s %s: kill event stamped %0d, kill time %0d", where, text, stamps[k],
                                           m.seen_time));
        continue;
      end
      text = $sformatf("%s latched at edge %0d", text, at - ref_edge);
      note((m.scope == 3) ? "inst_kill" : "scalar_kill", longint'(stamps[k] - m.seen_time), ev - at, text);
      if (ev - at > aw_kill_evt_lag(m.scope))
        aw_report::fail("event", $sformatf("%s %s: kill event %0d cycles after its kill time, %0d allowed", where,
                                           text, ev - at, aw_kill_evt_lag(m.scope)));
    end
    mc_checked = env.kill.mc_q.size();
    foreach (rearm_target[i]) begin
      bit [39:0] acc = stamp_key(8'h02, rearm_target[i]);
      bit [39:0] ref_key = stamp_key(8'h03, rearm_target[i]);
      bit refused = !stamps.exists(acc);
      longint p = rearm_edge[i];
      longint ev;
      int limit = refused ? 6 : 2 + aw_kill_evt_lag(rearm_target[i][17:16]);
      string text = $sformatf("scope %0d target %0d", rearm_target[i][17:16], rearm_target[i][15:0]);
      string kind = {(rearm_target[i][17:16] == 3) ? "inst" : "scalar", refused ? "_refused" : "_rearm"};
      if (refused && !stamps.exists(ref_key)) begin
        aw_report::fail("event", $sformatf("%s rearm of %s at edge %0d: no rearm event in the ring", where, text, p));
        continue;
      end
      ev = edge_of(stamps[refused ? ref_key : acc], p, 4 * AW_INST_EVT_LAG_CYCLES);
      if (ev < 0) begin
        aw_report::fail("event", $sformatf("%s rearm of %s at edge %0d: event stamped %0d", where, text, p,
                                           stamps[refused ? ref_key : acc]));
        continue;
      end
      note(kind, longint'(stamps[refused ? ref_key : acc] - aw_time::ptp(p)), ev - p,
           $sformatf("%s written at edge %0d", text, p - ref_edge));
      if (ev - p > limit)
        aw_report::fail("event", $sformatf("%s rearm of %s: event %0d cycles after its second write, %0d allowed",
                                           where, text, ev - p, limit));
    end
    rearm_target.delete();
    rearm_edge.delete();
    stamps.delete();
  endfunction

  // the ring read once every mass-cancel is out, then the lags
  task read_lags();
    env.kill.exact_event_stamps();
    cancel_events_from_kill_time();
    drain_ring();
    check_lags();
  endtask

  function void report_lags();
    foreach (lag_count[k]) begin
      aw_report::measure({k, "_events"}, lag_count[k]);
      aw_report::measure({k, "_event_lag_max_ns"}, lag_ns[k]);
      aw_report::measure({k, "_event_lag_max_cycles"}, lag_cycles[k]);
      $display("LAG_MAX %s %0d ns %0d cycles at %s", k, lag_ns[k], lag_cycles[k], lag_where[k]);
    end
  endfunction

  task start_clean();
    bring_up();
    quote_all();
    drain_ring();
    mc_checked = env.kill.mc_q.size();
    stamps.delete();
  endtask
endclass

// A KILL_CMD write on one instrument swept over the instrument latch of pin 0, of pin 1 and of both pins, with
// m_me ready, first alone and then under orders on the three instruments.
class aw_test_kill_inst_stamp_sweep extends aw_test_stamp_base;
  localparam int PIN0_INST = 70;
  localparam int PIN1_INST = 71;
  localparam int CMD_INST = 72;
  localparam int FIRST_OFFSET = -9;
  localparam int OFFSETS = 22;
  localparam int PHASE_LO = -5;
  localparam int PHASES = 16;
  int order_inst[$];

  function new(aw_env env);
    super.new(env);
  endfunction

  task inst_orders();
    int k = 0;
    forever begin
      if (orders_on && order_inst.size() != 0) begin
        int i = order_inst[k%order_inst.size()];
        send_order(make_order(1, 0, i, mid_price(i), 1, 1 + k % 40));
        k++;
      end else @(posedge ctl.clk);
    end
  endtask

  // The pins rise at the falling edge after 'base', the write starts at the falling edge after
  // 'base + offset'. The phase is the write's completing edge minus the edge that samples the pins high.
  task phase(bit [1:0] pins, int offset, bit orders, output longint phase_edges);
    int inst[$];
    longint base;
    longint e;
    longint p;
    if (pins[0]) inst.push_back(PIN0_INST);
    if (pins[1]) inst.push_back(PIN1_INST);
    inst.push_back(CMD_INST);
    order_inst = inst;
    orders_on = orders;
    cycles(40);
    base = longint'(ctl.cycle) + 10;
    fork
      begin
        while (longint'(ctl.cycle) < base - ((offset < 0) ? offset : 0)) @(posedge ctl.clk);
        @(negedge ctl.clk);
        ctl.kill_pin = pins;
      end
      begin
        while (longint'(ctl.cycle) < base + ((offset > 0) ? offset : 0)) @(posedge ctl.clk);
        @(negedge ctl.clk);
        write_now(16'h0040, (3 << 16) | CMD_INST);
        p = env.apb.last_edge;
      end
    join
    cycles(2);
    e = env.kill.pin_change[pins[0] ? 0 : 1];
    phase_edges = p - e;
    ref_edge = e;
    where = $sformatf("phase %0d", phase_edges);
    cycles(120);
    orders_on = 0;
    wait_idle();
    foreach (inst[k]) check_inst(inst[k], $sformatf("at phase %0d", phase_edges));
    read_lags();

    @(negedge ctl.clk);
    ctl.kill_pin = 0;
    cycles(20);
    foreach (inst[k]) rearm_timed(3, inst[k]);
    cycles(60);
    foreach (inst[k]) check_inst(inst[k], $sformatf("after the rearms at phase %0d", phase_edges));
    read_lags();
  endtask

  task sweep(bit [1:0] pins, bit orders);
    bit hit[int];
    longint ph;
    group = $sformatf("%s_%s", (pins == 2'b01) ? "pin0" : (pins == 2'b10) ? "pin1" : "pins", orders ? "orders" : "quiet");
    for (int k = 0; k < OFFSETS; k++) begin
      phase(pins, FIRST_OFFSET + k, orders, ph);
      hit[int'(ph)] = 1;
    end
    for (int k = PHASE_LO; k < PHASE_LO + PHASES; k++)
      if (!hit.exists(k)) aw_report::fail("tb", $sformatf("%s: phase %0d not reached", group, k));
  endtask

  virtual task body();
    start_clean();
    env.apb.write(16'h0048, (3 << 16) | PIN0_INST);
    env.apb.write(16'h004C, (3 << 16) | PIN1_INST);
    fork
      inst_orders();
    join_none
    for (int orders = 0; orders < 2; orders++) begin
      sweep(2'b01, orders);
      sweep(2'b10, orders);
      sweep(2'b11, orders);
    end
    env.apb.write(16'h0048, 0);
    env.apb.write(16'h004C, 0);
    check_kill_regs();
    check_kill_count("at the end");
    check_refused_count();
    report_lags();
  endtask
endclass

// Instrument KILL_CMD writes back to back with REARM pairs and an odd client kill between them, both pins
// latching instruments and remapped between rises, and orders at the port's full rate, with m_me always ready
// and then at random readiness. Each burst kills a fresh set of instruments, so every event in the ring
// belongs to one kill or rearm.
class aw_test_kill_inst_stamp_load extends aw_test_stamp_base;
  localparam int BURSTS = 4;
  localparam int ACTIONS = 200;
  localparam int PIN_POOL = 15;
  aw_apb_req reqs[$];
  bit traffic_on;
  int pins_busy;
  int cmd_free[$];
  int client_free[$];
  int hot[$];
  int dropped_before;
  int kills_written;
  int rearms_written;
  int pin_rises;

  function new(aw_env env);
    super.new(env);
  endfunction

  function int pin_inst(int pin, int k);
    return 224 + pin * PIN_POOL + k;
  endfunction

  // half the orders on instruments that a kill names, the rest anywhere in the quoted set
  task load_orders();
    forever begin
      if (orders_on) begin
        int i = (hot.size() != 0 && $urandom_range(0, 1)) ? hot[$urandom_range(0, hot.size() - 1)] :
            $urandom_range(0, 253);
        if (i % 32 >= 30) i -= 2;
        send_order(make_order(($urandom_range(0, 3) == 0) ? 2 : 1, 0, i, mid_price(i), 1, $urandom_range(0, 47)));
      end else @(posedge ctl.clk);
    end
  endtask

  task request(bit rearm, bit [1:0] scope, bit [15:0] addr, bit [31:0] data);
    aw_apb_req r = new();
    r.rearm = rearm;
    r.scope = scope;
    r.addr = addr;
    r.data = data;
    reqs.push_back(r);
    while (!r.done) @(posedge ctl.clk);
  endtask

  // Each rise latches a fresh instrument. The rearm waits 12 edges after the fall, past the synchronizer,
  // so the pin's cause is absent at both writes.
  task pin_loop(int pin);
    int k = 0;
    pins_busy++;
    while (traffic_on && k < PIN_POOL) begin
      int i = pin_inst(pin, k++);
      request(0, 0, pin ? 16'h004C : 16'h0048, (3 << 16) | i);
      hot.push_back(i);
      cycles($urandom_range(3, 40));
      @(negedge ctl.clk);
      ctl.kill_pin[pin] = 1;
      pin_rises++;
      cycles($urandom_range(10, 60));
      @(negedge ctl.clk);
      ctl.kill_pin[pin] = 0;
      cycles($urandom_range(12, 30));
      request(1, 3, 16'h0044, i);
    end
    pins_busy--;
  endtask

  // the only APB master while the burst runs, so every write in a row takes the bus at the falling edge
  task apb_loop();
    int killed[$];
    int clients[$];
    int n = 0;
    last_write = -1;
    @(negedge ctl.clk);
    while (n < ACTIONS || pins_busy != 0 || reqs.size() != 0) begin
      int r = $urandom_range(0, 99);
      if (n >= ACTIONS) traffic_on = 0;
      if (reqs.size() != 0) begin
        aw_apb_req q = reqs.pop_front();
        if (q.rearm) rearm_now(q.scope, q.data[15:0]);
        else write_now(q.addr, q.data);
        q.done = 1;
      end else if (n >= ACTIONS) begin
        @(negedge ctl.clk);
        continue;
      end else if (r < 30 && killed.size() > 2) begin
        int k = $urandom_range(0, killed.size() - 3);
        rearm_now(3, killed[k]);
        killed.delete(k);
        rearms_written++;
      end else if (r < 34 && client_free.size() != 0) begin
        int c = client_free.pop_front();
        write_now(16'h0040, (1 << 16) | c);
        clients.push_back(c);
      end else if (r < 37 && clients.size() != 0) begin
        rearm_now(1, clients.pop_front());
      end else if (cmd_free.size() != 0) begin
        int i = cmd_free.pop_front();
        write_now(16'h0040, (3 << 16) | i);
        killed.push_back(i);
        hot.push_back(i);
        if (hot.size() > 12) void'(hot.pop_front());
        kills_written++;
      end
      n++;
      // a few idle cycles now and then move the writes against the pins and the orders
      if ($urandom_range(0, 9) == 0) repeat ($urandom_range(1, 3)) @(negedge ctl.clk);
    end
  endtask

  task check_dropped(string when);
    bit [31:0] v;
    env.apb.read(16'h0100 + 4 * 63, v);
    if (v != dropped_before)
      aw_report::fail("event", $sformatf("%s: counter 63 (events dropped) rose by %0d", when, v - dropped_before));
    dropped_before = v;
  endtask

  task burst(int b, bit random_ready);
    int touched[$];
    group = random_ready ? "random" : "full";
    where = $sformatf("burst %0d", b);
    ref_edge = 0;
    cmd_free.delete();
    for (int i = 0; i < 224; i++) if (i % 32 < 30) cmd_free.push_back(i);
    cmd_free.shuffle();
    cmd_free = cmd_free[0:149];
    client_free.delete();
    for (int c = 0; c < 64; c++) client_free.push_back(c);
    client_free.shuffle();
    touched = cmd_free;
    for (int k = 0; k < PIN_POOL; k++) touched.push_back(pin_inst(0, k));
    for (int k = 0; k < PIN_POOL; k++) touched.push_back(pin_inst(1, k));
    hot.delete();

    if (random_ready) env.me_ready.percent = $urandom_range(20, 90);
    aw_report::measure($sformatf("burst_%0d_m_me_ready_percent", b), env.me_ready.percent);
    orders_on = 1;
    cycles(40);
    traffic_on = 1;
    fork
      pin_loop(0);
      pin_loop(1);
      apb_loop();
    join
    traffic_on = 0;
    orders_on = 0;
    wait_idle();
    env.me_ready.percent = 100;
    cycles(400);

    // kill registers and every touched instrument against the model, then the events
    check_kill_regs();
    foreach (touched[k]) check_inst(touched[k], $sformatf("after burst %0d", b));
    read_lags();
    check_dropped(where);

    // what is still latched is rearmed one pair at a time
    where = $sformatf("burst %0d clean-up", b);
    for (int c = 0; c < 64; c++) if (env.kill.latched(aw_kill_key(1, 16'(c)))) rearm_timed(1, c);
    foreach (touched[k]) if (env.kill.latched(aw_kill_key(3, 16'(touched[k])))) rearm_timed(3, touched[k]);
    cycles(60);
    check_kill_regs();
    read_lags();
    check_dropped(where);
  endtask

  virtual task body();
    bit [31:0] v;
    start_clean();
    env.sb.strict_latency = 0;
    env.apb.read(16'h0100 + 4 * 63, v);
    dropped_before = v;
    fork
      load_orders();
    join_none
    for (int b = 0; b < BURSTS; b++) burst(b, b >= BURSTS / 2);
    env.apb.write(16'h0048, 0);
    env.apb.write(16'h004C, 0);
    check_kill_count("at the end");
    check_refused_count();
    aw_report::measure("inst_kill_cmd_writes", kills_written);
    aw_report::measure("inst_rearm_pairs_between_kills", rearms_written);
    aw_report::measure("pin_rises", pin_rises);
    aw_report::measure("kill_cmd_writes_right_after_a_write", writes_in_row);
    aw_report::measure("kill_cmd_writes_four_edges_after_a_write", writes_four_apart);
    aw_report::measure("pready_wait_max_cycles", pready_wait_max);
    report_lags();
  endtask
endclass
