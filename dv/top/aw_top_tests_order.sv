// orders of one client on a quoted instrument, and releases timed against them
class aw_test_credit_base extends aw_test;
  function new(aw_env env);
    super.new(env);
  endfunction

  function bit [31:0] mid_price(int i);
    aw_entry e = env.tbl.get(i);
    return (e.low + e.high) / 2;
  endfunction

  function bit [63:0] exposure(int c);
    bit [63:0] x;
    if (!env.credit.sure(c, x)) aw_report::fail("model", $sformatf("client %0d: exposure undecided", c));
    return x;
  endfunction

  task wait_idle();
    while (!env.idle() || env.exe_drv.q.size() != 0 || env.exe_drv.busy) @(posedge ctl.clk);
    cycles(20);
  endtask

  // an order and a report started together, the report's last beat 'offset' edges after the order's
  task order_and_release(aw_frame f, int c, bit [63:0] amount, int offset);
    aw_frame x = exe_report(c, amount);
    wait_idle();
    f.idle = (offset < -4) ? -4 - offset : 0;
    x.idle = (offset < -4) ? 0 : offset + 4;
    env.ord_drv.push(f);
    env.exe_drv.push(x);
    orders_sent++;
    wait_idle();
  endtask

  task release_to(int c, bit [63:0] amount);
    env.exe_drv.push(exe_report(c, amount));
    wait_idle();
  endtask

  // one order every 8 cycles on each given instrument in turn
  task order_train(int inst[$], int n);
    for (int k = 0; k < n; k++) begin
      int i = inst[k%inst.size()];
      send_order(make_order(1, 0, i, mid_price(i), 1, 1 + k % 40));
    end
  endtask

  task quote_all();
    for (int i = 0; i < n_cfg; i++) if (i % 32 < 30) quote(i, price_of(i), price_of(i) + 10);
    cycles(4000);
  endtask
endclass

class aw_test_credit extends aw_test_credit_base;
  function new(aw_env env);
    super.new(env);
  endfunction

  function aw_frame malformed_report(int c, int kind);
    aw_frame f = exe_report(c, 1);
    case (kind)
      0: begin
        f.data = new[24] (f.data);
        f.keep = new[3] (f.keep);
      end
      1: begin
        f.data = new[40] (f.data);
        f.keep = new[5] (f.keep);
        f.keep[4] = 8'hFF;
      end
      2: f.keep[1] = 8'h7F;
      3: f.keep[3] = 8'h0F;
      4: f.data[0] = 8'h31;
      5: f.data[1] = 8'd33;
      6: f.data[2] = 8'd64;
      7: f.data[3+$urandom_range(0, 4)] = 8'h01;
      default: ;
    endcase
    return f;
  endfunction

  virtual task body();
    int s = 1;
    int c = client_of(1);
    int i = 3;
    bit [31:0] p;
    bit [63:0] e;
    bit [63:0] n;
    int prior[2];
    bring_up();
    quote_all();
    p = mid_price(i);

    // exposure built by accepted orders
    for (int k = 0; k < 6; k++) send_order(make_order(1, k % 2, i, p, 100, s));
    wait_idle();

    // a release and a reservation at the limit, the release's apply edge two prior to two after the decision point
    for (int rep = 0; rep < 2; rep++)
      for (int offset = 4; offset <= 8; offset++) begin
        bit [63:0] amount;
        e = exposure(c);
        amount = e / 4 + 1;
        n = 64'(p) * 64'd50;
        set_limit(c, e - amount + n);
        cycles(20);
        prior = '{env.model.reason_count[0], env.model.reason_count[12]};
        order_and_release(make_order(rep ? 3 : 1, 0, i, p, 50, s), c, amount, offset);
        if (offset <= 6 && env.model.reason_count[0] != prior[0] + 1)
          aw_report::fail("model", $sformatf("release %0d edges prior the decision point not seen", 6 - offset));
        if (offset > 6 && env.model.reason_count[12] != prior[1] + 1)
          aw_report::fail("model", $sformatf("release %0d edges after the decision point seen", offset - 6));
        set_limit(c, 64'h0100_0000_0000_0000);
        for (int k = 0; k < 2; k++) send_order(make_order(1, 0, i, p, 100, s));
        wait_idle();
      end
    aw_report::measure("same_edge_cases", env.credit.same_edge_hits);
    if (env.credit.same_edge_hits < 2) aw_report::fail("coverage", "no release and reservation at the same edge");

    // exactly at the limit, then one above
    e = exposure(c);
    n = 64'(p) * 64'd20;
    set_limit(c, e + n);
    cycles(20);
    prior = '{env.model.reason_count[0], env.model.reason_count[12]};
    send_order(make_order(1, 0, i, p, 20, s));
    send_order(make_order(1, 0, i, p, 1, s));
    send_order(make_order(2, 0, i, 0, 0, s));
    wait_idle();
    if (env.model.reason_count[0] - prior[0] != 2 || env.model.reason_count[12] - prior[1] != 1)
      aw_report::fail("model", "at the limit: accepted, then EXPOSURE, then an accepted cancel expected");
    set_limit(c, 64'h0100_0000_0000_0000);

    // over-release, exact release to zero, release from zero
    e = exposure(c);
    prior = '{env.credit.exe_refused_negative, env.credit.exe_applied};
    release_to(c, e + 1);
    release_to(c, e);
    release_to(c, 1);
    release_to(c + 1, 64'hFFFF_FFFF_FFFF_FFFF);
    if (env.credit.exe_refused_negative - prior[0] != 3 || env.credit.exe_applied - prior[1] != 1 || exposure(c) != 0)
      aw_report::fail("model", "over-release: 3 refused and 1 applied expected, exposure zero");
    env.apb.read(16'h3000 + 8 * c, p);
    env.apb.read(16'h3004 + 8 * c, p);

    // malformed reports
    for (int k = 0; k < 8; k++) begin
      env.exe_drv.push(malformed_report(c, k));
      wait_idle();
    end

    // a sum that overflows 64 bits is above every limit
    env.apb.write(16'h0474, 32'hFFFF_FFFF);
    env.apb.write(16'h0470, 32'h0000_FFFF);
    quote(227, 32'hFFFF_FF00, 32'hFFFF_FFF0);
    cycles(600);
    set_limit(c, 64'hFFFF_FFFF_FFFF_FFFF);
    cycles(20);
    send_order(make_order(1, 0, 227, 32'hFFFF_FFFF, 32'hFFFF_FFFF, s));
    send_order(make_order(1, 1, 227, 32'hFFFF_FFFF, 32'hFFFF_FFFF, s));
    send_order(make_order(1, 1, 227, 32'hFFFF_FFFF, 32'h1, s));
    wait_idle();
    release_to(c, exposure(c));
    set_limit(c, 64'h0100_0000_0000_0000);
    aw_report::measure("exposure_rejects", env.credit.expo_rejects);

    // mixed traffic with releases at the full report rate, some clients near their limits
    for (int k = 0; k < 8; k++) set_limit(client_of(k), 64'd3_000_000);
    exe_on = 1;
    fork
      order_stream();
    join_none
    orders_on = 1;
    cycles(20000);
    orders_on = 0;
    exe_on = 0;
    wait_idle();
  endtask
endclass

class aw_test_rate extends aw_test_credit_base;
  function new(aw_env env);
    super.new(env);
  endfunction

  task burst(int i, int s, int n, int gap = 0);
    for (int k = 0; k < n; k++) begin
      aw_frame f = make_order(1, k % 2, i, mid_price(i), 1, s);
      f.idle = gap;
      send_order(f);
    end
    wait_idle();
  endtask

  virtual task body();
    int s = 2;
    int c = client_of(2);
    int i = 4;
    int prior;
    int prior_rate;
    bring_up();
    quote_all();

    // four tokens, a quarter token per 1,024 ns: the fifth order of a burst is refused
    env.apb.write(16'h2008 + 16 * c, (4 << 16) | 64);
    cycles(20);
    prior = env.model.reason_count[0];
    prior_rate = env.model.reason_count[11];
    burst(i, s, 6);
    if (env.model.reason_count[0] - prior != 4 || env.model.reason_count[11] - prior_rate != 2)
      aw_report::fail("model", "a burst of 6 over 4 tokens: 4 accepted and 2 refused expected");

    // across the refill: one order every 300 cycles, slower and faster than the rate
    burst(i, s, 12, 300);
    burst(i, s, 12, 1700);
    burst(i, s, 8, 90);

    // a write fills the bucket and unsets its time
    env.apb.write(16'h2008 + 16 * c, (4 << 16) | 64);
    cycles(20);
    burst(i, s, 6);

    // a fast rate refills to the bucket size and no further
    env.apb.write(16'h2008 + 16 * c, (3 << 16) | 16'hFFFF);
    cycles(20);
    burst(i, s, 5);
    cycles(900);
    burst(i, s, 5);

    // size zero refuses every order, rate zero never refills
    env.apb.write(16'h2008 + 16 * c, 32'h0000_FFFF);
    cycles(20);
    burst(i, s, 3);
    env.apb.write(16'h2008 + 16 * c, 32'h0002_0000);
    cycles(20);
    burst(i, s, 3, 500);

    // zero disables the check; rejected and cancelled orders take no token
    env.apb.write(16'h2008 + 16 * c, 0);
    cycles(20);
    burst(i, s, 4);
    env.apb.write(16'h2008 + 16 * c, (2 << 16) | 1);
    cycles(20);
    send_order(make_order(2, 0, i, 0, 0, s));
    send_order(make_order(1, 0, i, 1, 1, s));
    send_order(make_order(1, 0, i, mid_price(i), 1, s));
    send_order(make_order(1, 0, i, mid_price(i), 1, s));
    send_order(make_order(1, 0, i, mid_price(i), 1, s));
    wait_idle();
    aw_report::measure("rate_rejects", env.credit.rate_rejects);

    // every client limited while random orders flow
    for (int k = 0; k < 48; k++) env.apb.write(16'h2008 + 16 * client_of(k), (3 << 16) | 200);
    fork
      order_stream();
    join_none
    orders_on = 1;
    cycles(12000);
    orders_on = 0;
    wait_idle();
    for (int k = 0; k < 48; k++) env.apb.write(16'h2008 + 16 * client_of(k), 0);
  endtask
endclass

class aw_test_auto_kill extends aw_test_credit_base;
  function new(aw_env env);
    super.new(env);
  endfunction

  task reject_rate_kill();
    int s = 3;
    int c = client_of(3);
    int i = 6;
    aw_entry e = env.tbl.get(i);
    env.apb.write(16'h200C + 16 * c, (5 << 16) | 1);
    cycles(20);
    // collar rejects count; the sixth one kills the client
    for (int k = 0; k < 7; k++) send_order(make_order(1, 0, i, e.high + 100, 1, s));
    send_order(make_order(1, 0, i, mid_price(i), 1, s));
    wait_idle();
    if (env.credit.rate_kills != 1) aw_report::fail("model", "reject-rate kill expected once");
    check_kill_regs();
    // refused while the level is above the size, accepted once a write empties the bucket
    rearm_kill(1, c);
    cycles(20);
    env.apb.check(16'h0068, env.kill.rearm_status, 32'h3, "REARM_STATUS with the reject level high");
    check_kill_regs();
    send_order(make_order(1, 0, i, mid_price(i), 1, s));
    wait_idle();
    env.apb.write(16'h200C + 16 * c, (5 << 16) | 1);
    cycles(20);
    rearm_kill(1, c);
    cycles(20);
    env.apb.check(16'h0068, env.kill.rearm_status, 32'h3, "REARM_STATUS after the bucket was emptied");
    check_kill_regs();
    send_order(make_order(1, 0, i, mid_price(i), 1, s));
    // killed rejects do not count
    env.apb.write(16'h200C + 16 * client_of(4), (1 << 16) | 1);
    kill_cmd(1, client_of(4));
    cycles(20);
    for (int k = 0; k < 4; k++) send_order(make_order(1, 0, i, e.high + 100, 1, 4));
    wait_idle();
    env.apb.write(16'h200C + 16 * client_of(4), 0);
    rearm_kill(1, client_of(4));
    cycles(20);
    check_kill_regs();
    env.apb.write(16'h200C + 16 * c, 0);
  endtask

  // The kill latches within 4 edges of the second line going down, and the line-down event is stamped within
  // 4 cycles of it, so the two times differ by at most 4 cycles.
  task lines_down_kill_time();
    bit [31:0] count;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] code;
    longint unsigned down_time = 0;
    longint unsigned kill_time = 0;
    int downs = 0;
    longint diff;
    foreach (env.kill.mc_q[i])
      if (env.kill.mc_q[i].cause == AW_CAUSE_LINES && env.kill.mc_q[i].seen) kill_time = env.kill.mc_q[i].seen_time;
    env.apb.read(16'h0A00, count);
    for (int k = 0; k < count; k++) begin
      env.apb.read(16'h0A04, lo);
      env.apb.read(16'h0A08, hi);
      env.apb.read(16'h0A0C, code);
      env.apb.write(16'h0A14, 0);
      if (code[7:0] == 8'h05 && {hi, lo} <= kill_time + 100) begin
        down_time = {hi, lo};
        downs++;
      end
    end
    if (kill_time == 0 || downs < 2) begin
      aw_report::fail("kill", $sformatf("lines-down kill: mass-cancel seen %0d, line-down entries %0d", kill_time != 0,
                                        downs));
      return;
    end
    diff = longint'(kill_time) - longint'(down_time);
    aw_report::measure("lines_down_kill_minus_line_down_event_ns", diff);
    if (diff < -11 || diff > 11)
      aw_report::fail("kill", $sformatf("lines-down kill time %0d, second line-down event stamped %0d", kill_time,
                                        down_time));
  endtask

  task lines_down_kill();
    bit [255:0] none[$];
    env.apb.write(16'h0020, 20000);
    env.apb.write(16'h006C, 1);
    keepalive_on = 0;
    load_on = 0;
    // both feed lines fall silent: the global kill latches once the second is down
    cycles(9000);
    if (!env.kill.global_latched()) aw_report::fail("model", "lines-down kill expected");
    check_kill_regs();
    lines_down_kill_time();
    send_order(make_order(1, 0, 5, mid_price(5), 1, 1));
    rearm_kill(0, 0);
    cycles(20);
    env.apb.check(16'h0068, env.kill.rearm_status, 32'h3, "REARM_STATUS with both lines down");
    check_kill_regs();
    // one line back: the cause is gone
    void'(env.src.send(31, none, 1, 0));
    cycles(300);
    rearm_kill(0, 0);
    cycles(20);
    env.apb.check(16'h0068, env.kill.rearm_status, 32'h3, "REARM_STATUS with line A up");
    check_kill_regs();
    keepalive_on = 1;
    cycles(1000);
    // KILL_AUTO clear: lines down latch nothing
    env.apb.write(16'h006C, 0);
    keepalive_on = 0;
    cycles(9000);
    check_kill_regs();
    keepalive_on = 1;
    cycles(1500);
    // one line down, the other up: nothing latches
    env.apb.write(16'h006C, 1);
    keepalive_on = 0;
    for (int k = 0; k < 20; k++) begin
      void'(env.src.send(31, none, 1, 0));
      cycles(600);
    end
    check_kill_regs();
    env.apb.write(16'h006C, 0);
    keepalive_on = 1;
    env.apb.write(16'h0020, 1000000);
    cycles(1000);
  endtask

  virtual task body();
    bring_up();
    quote_all();
    reject_rate_kill();
    lines_down_kill();
    aw_report::measure("line_down_events", env.lines.down_events);
    aw_report::measure("line_up_events", env.lines.up_events);
    aw_report::measure("rearm_refused", env.kill.rearm_refused);
    aw_report::measure("rearm_accepted", env.kill.rearm_accepted);
  endtask
endclass

// pin kills while mass-cancels wait for m_me, and while instrument map updates are queued
class aw_test_pin_busy extends aw_test_credit_base;
  function new(aw_env env);
    super.new(env);
  endfunction

  task inst_stream(int i, int n);
    for (int k = 0; k < n; k++) send_order(make_order(1, 0, i, mid_price(i), 1, 5));
  endtask

  virtual task body();
    bring_up();
    quote_all();
    env.sb.strict_latency = 0;
    env.apb.write(16'h0048, (1 << 16) | client_of(20));
    env.apb.write(16'h004C, (1 << 16) | client_of(21));
    cycles(20);

    // m_me stalled: kills queue their mass-cancels, then both pins fire
    env.me_ready.percent = 0;
    fork
      for (int k = 0; k < 10; k++) kill_cmd(1, client_of(30 + k));
    join_none
    cycles(300);
    @(negedge ctl.clk);
    ctl.kill_pin[0] = 1;
    cycles(25);
    @(negedge ctl.clk);
    ctl.kill_pin[1] = 1;
    cycles(40);
    @(negedge ctl.clk);
    ctl.kill_pin = 2'b00;
    cycles(300);
    env.me_ready.percent = 100;
    cycles(600);
    wait_idle();
    check_kill_regs();
    for (int k = 0; k < 10; k++) rearm_kill(1, client_of(30 + k));
    rearm_kill(1, client_of(20));
    rearm_kill(1, client_of(21));

    // instrument kills queue map updates while pin 1 names an instrument with orders on it
    env.apb.write(16'h004C, (3 << 16) | 9);
    cycles(20);
    for (int rep = 0; rep < 8; rep++) begin
      fork
        inst_stream(9, 10);
        for (int k = 0; k < 4; k++) kill_cmd(3, 100 + 4 * rep + k);
        begin
          cycles(10 + rep);
          @(negedge ctl.clk);
          ctl.kill_pin[1] = 1;
        end
      join
      wait_idle();
      env.apb.write(16'h0060, 9);
      env.apb.check(16'h0064, 1, 1, "KILL_INST after pin 1");
      @(negedge ctl.clk);
      ctl.kill_pin[1] = 0;
      cycles(30);
      rearm_kill(3, 9);
      for (int k = 0; k < 4; k++) rearm_kill(3, 100 + 4 * rep + k);
      cycles(20);
    end
    env.apb.write(16'h0048, 0);
    env.apb.write(16'h004C, 0);
    check_kill_regs();
  endtask
endclass

// pin 0 latching while its mass-cancels wait for a stalled m_me, after map changes, and over orders in flight
class aw_test_pin_states extends aw_test_credit_base;
  int map_waits;
  // edges from the call of a PIN_MAP write to its completion, as last measured
  longint map_latency = 2;

  function new(aw_env env);
    super.new(env);
  endfunction

  // the pin is raised at a falling edge, and rise is the edge that samples it high
  task pin_rise(int pin, output longint rise);
    @(negedge ctl.clk);
    ctl.kill_pin[pin] = 1;
    @(posedge ctl.clk);
    rise = longint'(ctl.cycle);
  endtask

  task pin_fall(int pin);
    @(negedge ctl.clk);
    ctl.kill_pin[pin] = 0;
  endtask

  // A PIN_MAP write may wait in pready while the mass-cancel queue is nearly full. One that still waits after
  // 400 cycles gets m_me ready until it completes.
  task map_write(int pin, bit [31:0] map);
    bit done = 0;
    int percent = env.me_ready.percent;
    fork
      begin
        env.apb.write(pin ? 16'h004C : 16'h0048, map);
        done = 1;
      end
    join_none
    repeat (400) if (!done) @(posedge ctl.clk);
    if (done) return;
    map_waits++;
    env.me_ready.percent = 100;
    while (!done) @(posedge ctl.clk);
    env.me_ready.percent = percent;
  endtask

  function int owed();
    int n = 0;
    foreach (env.kill.mc_q[i]) if (!env.kill.mc_q[i].seen) n++;
    return n;
  endfunction

  // orders of the pin's client decided at rise + 1 and rise + 9, with the pin sampled high at a planned edge
  task rise_over_orders(int session, int inst);
    longint rise;
    longint plan = longint'(ctl.cycle) + 40;
    fork
      order_sampled_at(inst, plan - 7, session);
      order_sampled_at(inst, plan + 1, session);
      begin
        while (longint'(ctl.cycle) < plan - 1) @(posedge ctl.clk);
        pin_rise(0, rise);
      end
    join
    wait_orders();
    cycles(20);
    if (rise != plan) aw_report::fail("tb", $sformatf("pin sampled high at edge %0d, planned %0d", rise, plan));
    if (outcome_at(plan + 1) != AW_ACCEPT || outcome_at(plan + 9) != AW_KILLED)
      aw_report::fail("coverage", $sformatf("pin rising at edge %0d: orders decided at rise + 1 and + 9 not placed",
                                            plan));
  endtask

  // with the pin high, a PIN_MAP write completing at a planned edge P names the client of the session, with
  // orders decided at P - 2 and P + 6
  task map_over_orders(int session, int inst);
    longint plan = longint'(ctl.cycle) + 40;
    fork
      order_sampled_at(inst, plan - 10, session);
      order_sampled_at(inst, plan - 2, session);
      begin
        while (longint'(ctl.cycle) < plan - map_latency) @(posedge ctl.clk);
        env.apb.write(16'h0048, (1 << 16) | client_of(session));
      end
    join
    wait_orders();
    cycles(20);
    if (env.apb.last_edge != plan) aw_report::fail("tb", $sformatf("PIN0_MAP write at edge %0d, planned %0d",
                                                                   env.apb.last_edge, plan));
    if (outcome_at(plan - 2) != AW_ACCEPT || outcome_at(plan + 6) != AW_KILLED)
      aw_report::fail("coverage", $sformatf("PIN0_MAP write at edge %0d: orders decided at P - 2 and P + 6 not placed",
                                            plan));
  endtask

  virtual task body();
    longint rise;
    int inst = 5;
    longint latch_times[$];
    longint rises[int];
    bring_up();
    quote_all();
    env.sb.strict_latency = 0;

    // m_me stalled while pin 0 latches four client kills, one per map
    env.me_ready.percent = 0;
    cycles(20);
    for (int k = 0; k < 4; k++) begin
      map_write(0, (1 << 16) | client_of(10 + k));
      cycles(20);
      pin_rise(0, rise);
      rises[client_of(10+k)] = rise;
      cycles(30);
      pin_fall(0);
      cycles(30);
    end
    aw_report::measure("pin_mass_cancels_owed_before_map_change", owed());

    // a new map and the pin rising again, then a map change while it stays high
    map_write(0, (1 << 16) | client_of(14));
    cycles(20);
    pin_rise(0, rise);
    rises[client_of(14)] = rise;
    cycles(10);
    check_kill_regs();
    map_write(0, (1 << 16) | client_of(15));
    cycles(10);
    check_kill_regs();
    pin_fall(0);
    cycles(30);
    aw_report::measure("pin_mass_cancels_owed", owed());
    aw_report::measure("pin_map_writes_waited", map_waits);

    // every owed mass-cancel is sent once m_me is ready
    env.me_ready.percent = 100;
    cycles(400);
    foreach (env.kill.mc_q[i]) begin
      aw_mc_exp m = env.kill.mc_q[i];
      if (!m.seen)
        aw_report::fail("masscancel", $sformatf("scope %0d target %0d cause %0d not sent once m_me was ready",
                                                m.scope, m.target, m.cause));
      else if (m.cause == AW_CAUSE_PIN0 && rises.exists(m.target))
        latch_times.push_back(longint'(m.seen_time - aw_time::ptp(rises[m.target])));
    end
    aw_report::measure("pin_kill_time_minus_ptp_at_rise_min_ns", latch_times.min()[0]);
    aw_report::measure("pin_kill_time_minus_ptp_at_rise_max_ns", latch_times.max()[0]);
    for (int k = 0; k < 6; k++) rearm_kill(1, client_of(10 + k));
    cycles(20);
    check_kill_regs();

    // orders in flight as the pin rises and as its map changes, with m_me ready and with m_me stalled before
    // anything is owed
    for (int rep = 0; rep < 4; rep++) begin
      longint start = longint'(ctl.cycle);
      env.apb.write(16'h0048, (1 << 16) | client_of(16));
      map_latency = env.apb.last_edge - start;
      cycles(20);
      env.me_ready.percent = (rep % 2) ? 0 : 100;
      rise_over_orders(16, inst);
      cycles(20);
      map_over_orders(17, inst);
      pin_fall(0);
      cycles(30);
      env.me_ready.percent = 100;
      cycles(100);
      rearm_kill(1, client_of(16));
      rearm_kill(1, client_of(17));
      cycles(20);
    end
    env.apb.write(16'h0048, 0);
    check_kill_regs();
  endtask
endclass

// reject-rate kills of clients that send an order and a one-beat frame back to back
class aw_test_reject_pairs extends aw_test_credit_base;
  function new(aw_env env);
    super.new(env);
  endfunction

  // The order is rejected COLLAR and the one-beat frame MALFORMED. Right behind the order, the frame breaks the
  // one-order-per-8-cycles contract and is answered late; 9 cycles behind, it is answered at 16.
  task pair(int session, int i, int gap);
    aw_entry e = env.tbl.get(i);
    aw_frame f = make_order(1, 0, i, e.high + 100, 1, session);
    aw_frame g = make_order(1, 0, i, e.high + 100, 1, session);
    g.data = new[8] (g.data);
    g.keep = new[1] (g.keep);
    g.idle = gap;
    send_order(f);
    send_order(g);
  endtask

  function int rate_latches(int c);
    int n = 0;
    foreach (env.kill.mc_q[k]) if (env.kill.mc_q[k].cause == AW_CAUSE_RATE && env.kill.mc_q[k].target == c) n++;
    return n;
  endfunction

  virtual task body();
    int i = 6;
    longint times[$];
    bring_up();
    quote_all();
    env.sb.strict_latency = 0;
    for (int rep = 0; rep < 9; rep++) begin
      int s = 20 + rep;
      int c = client_of(s);
      // an even bucket size, so that an order's reject takes the level over it
      int size = 2 * (2 + rep % 3);
      int kills = rate_latches(c);
      env.apb.write(16'h200C + 16 * c, size << 16);
      cycles(20 + rep);
      for (int k = 0; k < size / 2 + 3; k++) pair(s, i, (rep % 2) ? 8 : 0);
      wait_idle();
      if (rate_latches(c) != kills + 1)
        aw_report::fail("model", $sformatf("client %0d: %0d reject-rate kills, one expected", c,
                                           rate_latches(c) - kills));
      check_kill_regs();
      env.apb.write(16'h200C + 16 * c, 0);
      cycles(20);
      rearm_kill(1, c);
      cycles(20);
      check_kill_regs();
    end
    foreach (env.kill.mc_q[k])
      if (env.kill.mc_q[k].cause == AW_CAUSE_RATE && env.kill.mc_q[k].seen)
        times.push_back(longint'(env.kill.mc_q[k].seen_time - env.kill.mc_q[k].time_lo));
    if (times.size() != 0) begin
      aw_report::measure("reject_rate_kill_time_minus_ptp_at_decision_min_ns", times.min()[0]);
      aw_report::measure("reject_rate_kill_time_minus_ptp_at_decision_max_ns", times.max()[0]);
    end
    aw_report::measure("reject_rate_kills", times.size());
  endtask
endclass
