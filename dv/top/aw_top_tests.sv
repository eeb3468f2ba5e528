class aw_test;
  aw_env env;
  virtual aw_ctl_if ctl;
  int n_cfg = 256;
  int fed_chans = 30;
  bit keepalive_on;
  bit load_on;
  bit exe_on;
  bit orders_on;
  int order_percent_valid = 90;
  int orders_sent;
  bit expect_no_rtx = 1;
  longint unsigned coid_next;
  longint timed_push = -100;
  int unsigned base_price[int unsigned];

  function new(aw_env env);
    this.env = env;
    ctl = env.ctl;
    coid_next = {32'($urandom), 32'h0000_0001};
  endfunction

  virtual task body();
  endtask

  virtual task run();
    env.start();
    release_reset();
    wait_init();
    fork
      keepalive();
      feed_load();
      exe_load();
    join_none
    body();
    drain();
    finish();
  endtask

  task cycles(int n);
    repeat (n) @(posedge ctl.clk);
  endtask

  task release_reset(int n = 8);
    repeat (n) @(negedge ctl.clk);
    ctl.rst_n = 1;
  endtask

  // asynchronous assertion, off the clock edges
  task assert_reset(int hold = 6);
    #(0.3 + 0.001 * $urandom_range(0, 900));
    ctl.rst_n = 0;
    release_reset(hold);
  endtask

  task wait_init();
    bit [31:0] v;
    while (!env.init_done) @(posedge ctl.clk);
    env.apb.read(16'h0008, v);
    if (v[1:0] != 2'b11)
      aw_report::fail("register", $sformatf("STATUS after initialization 0x%08x, INIT_DONE and global kill expected", v
                      ));
  endtask

  function bit [5:0] client_of(int s);
    return 6'((s * 7 + 3) % 64);
  endfunction

  task program_maps();
    for (int r = 0; r < 3; r++)
      for (int c = 0; c < 32; c++) begin
        env.apb.write(16'h1000 + 16'h100 * r + 8 * c, {8'd239, 8'd100, 8'(r), 8'(c)});
        env.apb.write(16'h1004 + 16'h100 * r + 8 * c, 32'h8000_0000 | (30000 + c));
      end
    env.tbl.watch.enabled = 1;
  endtask

  task configure(int i);
    env.apb.write(16'h0080, i);
    env.apb.write(16'h0098, ((i / 32) % 8) << 8 | (i % 32));
    env.apb.write(16'h009C, 2);
  endtask

  task set_limit(int c, bit [63:0] v);
    env.apb.write(16'h2000 + 16 * ((c + 1) % 64), v[31:0]);
    env.apb.write(16'h2004 + 16 * c, v[63:32]);
  endtask

  task bring_up(bit rearm = 1);
    program_maps();
    for (int c = 0; c < 64; c++) set_limit(c, 64'h0100_0000_0000_0000);
    for (int s = 0; s < 48; s++) env.apb.write(16'h0800 + 4 * s, 32'h8000_0000 | client_of(s));
    for (int k = 0; k < 8; k++) begin
      env.apb.write(16'h0400 + 16 * k, 328 * (k + 1));
      env.apb.write(16'h0404 + 16 * k, 500 * (k + 1));
    end
    for (int i = 0; i < n_cfg; i++) configure(i);
    keepalive_on = 1;
    cycles(400);
    if (rearm) rearm_kill(0, 0);
  endtask

  task kill_cmd(int scope, int target);
    env.apb.write(16'h0040, (scope << 16) | target);
  endtask

  task rearm_kill(int scope, int target);
    env.apb.write(16'h0044, (scope << 16) | target);
    env.apb.write(16'h0044, (scope << 16) | target);
  endtask

  task keepalive();
    bit [255:0] none[$];
    forever begin
      if (keepalive_on && env.src.pending() < 4) void'(env.src.send(31, none));
      cycles(600);
    end
  endtask

  function int unsigned price_of(int unsigned i);
    if (!base_price.exists(i)) base_price[i] = 1000 + (i * 37) % 5000;
    return base_price[i];
  endfunction

  function bit [255:0] random_msg(int c);
    int unsigned i = c + 32 * $urandom_range(0, (n_cfg + 31) / 32 - 1);
    int unsigned bid = price_of(i) + $urandom_range(0, 40);
    int unsigned ask = bid + 1 + $urandom_range(0, 30);
    int r = $urandom_range(0, 99);
    bit halted = $urandom_range(0, 99) < 10;
    if (r < 4) return aw_make_msg(1, i, halted, ask, 100, bid, 100);
    if (r < 6) return aw_make_msg(1, i, halted, bid, 0, ask, 100);
    if (r < 75) return aw_make_msg(1, i, halted, bid, $urandom_range(1, 1000), ask, $urandom_range(1, 1000));
    if (r < 83) return aw_make_msg(3, i, ($urandom_range(0, 99) < 20), bid, 100, ask, 100);
    if (r < 90) return aw_make_msg(2, i, ($urandom_range(0, 99) < 25), 0, 0, 0, 0);
    return aw_make_msg(4, i, 0, 0, 0, 0, 0);
  endfunction

  task feed_load();
    forever begin
      if (load_on && env.src.pending() < 2) begin
        bit [255:0] msgs[$];
        int c = $urandom_range(0, fed_chans - 1);
        int n = $urandom_range(0, 9);
        n = (n == 0) ? 0 : (n == 9) ? 2 : 1;
        repeat (n) msgs.push_back(random_msg(c));
        void'(env.src.send(c, msgs));
      end else begin
        @(posedge ctl.clk);
      end
    end
  endtask

  function aw_frame exe_report(int c, bit [63:0] amount);
    aw_frame f = new();
    bit [7:0] b[] = new[32];
    foreach (b[i]) b[i] = 0;
    b[0] = 8'h30;
    b[1] = 8'd32;
    b[2] = c;
    aw_put(b, 8, amount, 8);
    aw_put(b, 16, {32'($urandom), 32'($urandom)}, 8);
    f.set_bytes(b);
    return f;
  endfunction

  // releases mostly within the model's exposure, some above it
  task exe_load();
    forever begin
      if (exe_on && env.exe_drv.q.size() < 2) begin
        int c = $urandom_range(0, 63);
        bit [63:0] x;
        bit [63:0] amount = $urandom_range(1, 100000);
        if (env.credit.sure(c, x) && x != 0 && $urandom_range(0, 9) != 0)
          amount = (x > 64'd10_000_000) ? 64'($urandom_range(1, 10_000_000)) : 64'($urandom_range(1, 32'(x)));
        env.exe_drv.push(exe_report(c, amount));
      end else begin
        @(posedge ctl.clk);
      end
    end
  endtask

  // quote for one instrument on its own channel
  function void quote(int i, int unsigned bid, int unsigned ask, int kind = 1, int status = 0, bit on_b = 1);
    bit [255:0] msgs[$];
    msgs.push_back(aw_make_msg(kind, i, status, bid, 100, ask, 100));
    void'(env.src.send(i % 32, msgs, 1, on_b));
  endfunction

  function aw_frame make_order(int kind, int side, bit [31:0] inst, bit [31:0] price, bit [31:0] qty, int session);
    aw_frame f = new();
    bit [7:0] b[] = new[64];
    foreach (b[i]) b[i] = $urandom;
    b[0] = kind;
    b[1] = 64;
    b[2] = side;
    b[3] = 0;
    aw_put(b, 4, inst, 4);
    aw_put(b, 8, coid_next++, 8);
    aw_put(b, 16, {32'($urandom), 32'($urandom)}, 8);
    aw_put(b, 24, price, 4);
    aw_put(b, 28, qty, 4);
    f.set_bytes(b);
    f.user = session;
    return f;
  endfunction

  // price near or on the band edges of the model's current entry
  function bit [31:0] pick_price(int unsigned inst);
    aw_entry e = env.tbl.get(inst);
    int r = $urandom_range(0, 99);
    if (!e.qvalid) return price_of(inst) + $urandom_range(0, 60);
    if (r < 70) return $urandom_range(e.low, e.high);
    if (r < 76) return e.low - 1;
    if (r < 82) return e.low;
    if (r < 88) return e.high;
    if (r < 94) return e.high + 1;
    return (r < 97) ? e.low / 2 : e.high * 2;
  endfunction

  function bit [31:0] pick_qty(int unsigned inst);
    bit [31:0] max = env.cfg.max_qty[env.tbl.get(inst).cls];
    int r = $urandom_range(0, 99);
    if (r < 85 || max == 0) return $urandom_range(1, (max == 0) ? 10 : max);
    if (r < 92) return max;
    return max + 1;
  endfunction

  function aw_frame malformed(aw_frame f);
    int r = $urandom_range(0, 9);
    case (r)
      0: f.data[0] = ($urandom_range(0, 1)) ? 8'd0 : 8'd4;
      1: f.data[1] = 63;
      2: f.data[2] = 2;
      3: f.data[3] = 1;
      4: aw_put(f.data, 4, env.n_inst + $urandom_range(0, 1000), 4);
      5: begin
        f.data[0] = 1;
        aw_put(f.data, 24, 0, 4);
      end
      6: begin
        f.data[0] = 3;
        aw_put(f.data, 28, 0, 4);
      end
      7: begin
        int n = $urandom_range(1, 7);
        f.data = new[n * 8] (f.data);
        f.keep = new[n] (f.keep);
        f.idle = 8 - n;
      end
      8: begin
        int n = $urandom_range(9, 12);
        f.data = new[n * 8] (f.data);
        f.keep = new[n] (f.keep);
        for (int b = 64; b < n * 8; b++) f.data[b] = $urandom;
        for (int b = 8; b < n; b++) f.keep[b] = 8'hFF;
      end
      default: f.keep[$urandom_range(2, 7)] = 8'h7F;
    endcase
    return f;
  endfunction

  function aw_frame random_order();
    int r = $urandom_range(0, 99);
    int session = (r < order_percent_valid) ? $urandom_range(0, 47) : $urandom_range(48, 63);
    int unsigned inst;
    int kind;
    aw_frame f;
    r = $urandom_range(0, 99);
    inst = (r < 92) ? $urandom_range(0, n_cfg - 1) : $urandom_range(n_cfg, env.n_inst - 1);
    r = $urandom_range(0, 99);
    kind = (r < 80) ? 1 : (r < 90) ? 2 : 3;
    f = make_order(kind, $urandom_range(0, 1), inst, pick_price(inst), pick_qty(inst), session);
    if ($urandom_range(0, 99) < 5) f = malformed(f);
    return f;
  endfunction

  task send_order(aw_frame f);
    while (env.ord_drv.q.size() >= 3) @(posedge ctl.clk);
    env.ord_drv.push(f);
    orders_sent++;
  endtask

  // the order that order_stream sends next
  virtual function aw_frame stream_order();
    return random_order();
  endfunction

  task order_stream();
    forever begin
      if (orders_on) send_order(stream_order());
      else @(posedge ctl.clk);
    end
  endtask

  task wait_orders();
    while (!env.idle()) @(posedge ctl.clk);
  endtask

  task wait_lines();
    while (env.line_a.q.size() != 0 || env.line_a.busy || env.line_b.q.size() != 0 || env.line_b.busy)
      @(posedge ctl.clk);
  endtask

  // One order on instrument i with its sample edge at s, given to the order driver 13 cycles ahead. A push 9
  // cycles after the previous one would meet its last beat at the same edge, so it is left out.
  task order_sampled_at(int i, longint s, int session = 1);
    aw_entry e = env.tbl.get(i);
    while (longint'(ctl.cycle) < s - 13) @(posedge ctl.clk);
    if (longint'(ctl.cycle) != s - 13 || env.ord_drv.q.size() != 0) return;
    if (env.ord_drv.busy && longint'(ctl.cycle) - timed_push != 8) return;
    env.ord_drv.push(make_order(1, 0, i, e.qvalid ? (e.low + e.high) / 2 : price_of(i), 1, session));
    timed_push = longint'(ctl.cycle);
    orders_sent++;
  endtask

  // the single outcome of the decided order with decision point d, 8'hFF when there is none
  function bit [7:0] outcome_at(longint d);
    for (int k = env.decided.size() - 1; k >= 0; k--) begin
      aw_order_rec o = env.decided[k];
      if (o.e0 + 12 == d) return (o.outcomes.size() == 1) ? o.outcomes[0] : 8'hFF;
    end
    return 8'hFF;
  endfunction

  // Three channels get one frame each, 16 cycles apart, and then an order each sampled one cycle before, at
  // and after the edge at which the channel turns dark.
  task timeout_round(int chans[$], bit on_a, bit on_b);
    bit [255:0] none[$];
    longint dark_edge[3];
    wait_lines();
    for (int k = 0; k < 3; k++) begin
      void'(env.src.send(chans[k], none, on_a, on_b));
      if (on_a) env.line_a.q[$].idle = 8;
      if (on_b) env.line_b.q[$].idle = 8;
    end
    wait_lines();
    cycles(8);
    for (int k = 0; k < 3; k++)
      dark_edge[k] = aw_chan_watch::dark_from(env.tbl.watch.last_pass(chans[k]), env.cfg.line_timeout);
    for (int k = 0; k < 3; k++) order_sampled_at(chans[k] + 32 * k, dark_edge[k] + k - 1);
    wait_orders();
  endtask

  // Three dark channels get one frame each, and an order each sampled one cycle before, at and after the edge
  // at which that frame's pass becomes visible. An idle line driver ends an 8-beat frame 9 cycles after the
  // push, and a sample point sees the pass 7 cycles later.
  task return_round(int chans[$], bit on_a, bit on_b);
    bit [255:0] none[$];
    longint pushed;
    wait_lines();
    wait_orders();
    for (int k = 0; k < 3; k++) begin
      @(posedge ctl.clk);
      pushed = longint'(ctl.cycle);
      void'(env.src.send(chans[k], none, on_a, on_b));
      order_sampled_at(chans[k] + 32 * k, aw_chan_watch::seen_from(pushed + 9) + k - 1);
      cycles(16);
    end
    wait_orders();
  endtask

  // Orders at every line-timeout crossing: a channel turning dark, and a dark channel coming back, with the last
  // frame on both feed lines, on A alone and on B alone. The instruments must be quoted and free of holes.
  task line_timeout_cases(int first_chan, longint unsigned timeout_ns);
    longint unsigned saved = env.cfg.line_timeout;
    int chans[$];
    bit [1:0] lines[3] = '{2'b11, 2'b01, 2'b10};
    for (int k = 0; k < 3; k++) chans.push_back(first_chan + k);
    env.apb.write(16'h0020, timeout_ns);
    cycles(20);
    foreach (lines[r]) begin
      int prior[2] = '{env.tbl.watch.timeout_hits.sum(), env.tbl.watch.return_hits.sum()};
      timeout_round(chans, lines[r][0], lines[r][1]);
      cycles(20);
      return_round(chans, lines[r][0], lines[r][1]);
      if (env.tbl.watch.timeout_hits.sum() - prior[0] != 3 || env.tbl.watch.return_hits.sum() - prior[1] != 3)
        aw_report::fail("coverage", $sformatf(
                        "line-timeout round %0d: %0d orders at the crossing and %0d at the return, 3 each expected",
                        r,
                        env.tbl.watch.timeout_hits.sum() - prior[0],
                        env.tbl.watch.return_hits.sum() - prior[1]
                        ));
    end
    cycles(100);
    env.apb.write(16'h0020, saved);
  endtask

  task drain();
    orders_on = 0;
    wait_orders();
    env.me_ready.percent  = 100;
    env.ses_ready.percent = 100;
    cycles(600);
  endtask

  task check_kill_regs();
    bit [31:0] v;
    bit [31:0] g = env.kill.global_latched();
    env.apb.check(16'h0050, g, 32'h1, "KILL_GLOBAL");
    env.apb.check(16'h0054, env.kill.client_bits(0), '1, "KILL_CLIENT_LO");
    env.apb.check(16'h0058, env.kill.client_bits(1), '1, "KILL_CLIENT_HI");
    env.apb.check(16'h005C, env.kill.chan_bits(), '1, "KILL_CHAN");
  endtask

  // open exposure of every client against the model, and the refused reports in counter 61
  task check_exposure();
    bit [63:0] x;
    bit [31:0] v;
    int lo;
    int hi;
    for (int c = 0; c < 64; c++) begin
      if (!env.credit.sure(c, x))
        aw_report::fail("model", $sformatf("client %0d: exposure still undecided at the end", c));
      env.apb.read(16'h3000 + 8 * c, v);
      env.apb.read(16'h3004 + 8 * c, v);
    end
    env.apb.read(16'h0100 + 4 * 61, v);
    env.credit.refused_at_read(env.apb.last_edge, lo, hi);
    if (v < lo || v > hi)
      aw_report::fail("counter", $sformatf("counter 61 (reports refused) %0d, expected %0d to %0d", v, lo, hi));
  endtask

  // orders counted by counter k (18 accepted, 19 rejected, 20 to 31 by reason) in a read completing at edge p
  function void order_counter_bounds(int k, longint p, output int lo, output int hi);
    lo = 0;
    hi = 0;
    foreach (env.decided[i]) begin
      aw_order_rec o = env.decided[i];
      longint d = o.e0 + 12;
      int hits = 0;
      foreach (o.outcomes[j]) begin
        bit [7:0] r = o.outcomes[j];
        if ((k == 18 && r == 0) || (k == 19 && r != 0) || (k >= 20 && k <= 31 && r == k - 19)) hits++;
      end
      if (d <= p && hits != 0) hi++;
      if (d + 8 <= p - 6 && hits == o.outcomes.size()) lo++;
    end
  endfunction

  // order and rearm counters against the models once the orders have drained
  task check_counters();
    bit [31:0] v;
    int lo;
    int hi;
    for (int k = 18; k <= 31; k++) begin
      env.apb.read(16'h0100 + 4 * k, v);
      order_counter_bounds(k, env.apb.last_edge, lo, hi);
      if (v < lo || v > hi)
        aw_report::fail("counter", $sformatf("counter %0d read %0d at the end, expected %0d to %0d", k, v, lo, hi));
    end
    env.apb.read(16'h0100 + 4 * 57, v);
    lo = env.kill.rearm_accepted;
    hi = env.kill.rearm_accepted + env.kill.rearm_unsure;
    if (v < lo || v > hi)
      aw_report::fail("counter", $sformatf("counter 57 (rearms accepted) %0d at the end, expected %0d to %0d", v, lo, hi));
  endtask

  task finish();
    aw_scoreboard sb = env.sb;
    sb.final_check(env.now - 300);
    if (env.init_done) check_exposure();
    if (env.init_done) check_counters();
    // every hole of these tests is filled well inside the gap timer
    aw_report::measure("rtx_frames", env.rtx_frames);
    aw_report::measure("irq_checks", env.irq_checks);
    if (env.irq_delay_max >= 0) begin
      aw_report::measure("irq_rise_after_kill_P_min", env.irq_delay_min + 2);
      aw_report::measure("irq_rise_after_kill_P_max", env.irq_delay_max + 2);
    end
    if (expect_no_rtx && env.rtx_frames != 0)
      aw_report::fail("rtx", $sformatf("%0d retransmission requests", env.rtx_frames));
    if (sb.lat_count > 0) begin
      aw_report::measure("latency_min", sb.lat_min);
      aw_report::measure("latency_max", sb.lat_max);
    end
    aw_report::measure("latency_samples", sb.lat_count);
    aw_report::measure("orders", env.orders_in);
    aw_report::measure("exe_reports", env.exe_in);
    aw_report::measure("exe_applied", env.credit.exe_applied);
    aw_report::measure("exe_refused_malformed", env.credit.exe_refused_malformed);
    aw_report::measure("exe_refused_negative", env.credit.exe_refused_negative);
    aw_report::measure("exe_refused_undecided", env.credit.exe_refused_unsure);
    aw_report::measure("release_reservation_same_edge", env.credit.same_edge_hits);
    aw_report::measure("exposure_reads", env.expo_reads);
    aw_report::measure("accepted", sb.matched[AW_ME]);
    aw_report::measure("rejected", sb.matched[AW_SES]);
    aw_report::measure("mass_cancels", sb.mass_cancels);
    if (sb.kill_time_count > 0) begin
      aw_report::measure("apb_kill_time_minus_ptp_at_P_min_ns", sb.kill_time_min);
      aw_report::measure("apb_kill_time_minus_ptp_at_P_max_ns", sb.kill_time_max);
    end
    aw_report::measure("abort_frames_me", sb.aborts[AW_ME]);
    aw_report::measure("abort_frames_ses", sb.aborts[AW_SES]);
    aw_report::measure("cut_frames_me", sb.cut_frames[AW_ME]);
    aw_report::measure("commit_records", env.tbl.records);
    aw_report::measure("table_writes", env.tbl.writes);
    aw_report::measure("unsure_orders", env.model.unsure_orders);
    aw_report::measure("watchdog_unsure", env.model.stale_unsure);
    if (env.model.stale_unsure != 0)
      aw_report::fail("model", $sformatf("%0d orders with an undecided staleness outcome", env.model.stale_unsure));
    aw_report::measure("line_timeout_cycle_before", env.tbl.watch.timeout_hits[0]);
    aw_report::measure("line_timeout_cycle_at", env.tbl.watch.timeout_hits[1]);
    aw_report::measure("line_timeout_cycle_after", env.tbl.watch.timeout_hits[2]);
    aw_report::measure("line_timeout_exact_ns", env.tbl.watch.timeout_exact);
    aw_report::measure("line_return_cycle_before", env.tbl.watch.return_hits[0]);
    aw_report::measure("line_return_cycle_at", env.tbl.watch.return_hits[1]);
    aw_report::measure("line_return_cycle_after", env.tbl.watch.return_hits[2]);
    aw_report::measure("epoch_changes", env.tbl.epoch_changes);
    aw_report::measure("heartbeat_unknown_flag_differs", env.tbl.heartbeat_unknown_differs);
    aw_report::measure("feed_frames_passed", env.feed_mon[0].passed + env.feed_mon[1].passed + env.feed_mon[2].passed);
    aw_report::measure("feed_frames_dropped",
                       env.feed_mon[0].dropped + env.feed_mon[1].dropped + env.feed_mon[2].dropped);
    for (int r = 0; r <= 12; r++) aw_report::measure($sformatf("reason_%02x", r), env.model.reason_count[r]);
    aw_report::summary();
    if (aw_report::errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d failures", aw_report::errors);
  endtask
endclass

class aw_test_smoke extends aw_test;
  function new(aw_env env);
    super.new(env);
    n_cfg = 64;
  endfunction

  virtual task body();
    bit [31:0] v;
    env.apb.check(16'h0000, 32'h4157_5054, '1, "ID");
    env.apb.check(16'h0004, 32'h0001_0000, '1, "VERSION");
    env.apb.check(16'h0008, 32'h3, 32'h7, "STATUS");
    bring_up();
    for (int i = 0; i < n_cfg; i++) quote(i, price_of(i), price_of(i) + 10);
    cycles(3000);
    check_kill_regs();
    for (int k = 0; k < 60; k++) begin
      int i = $urandom_range(0, n_cfg - 1);
      send_order(make_order(1, k % 2, i, pick_price(i), 1, $urandom_range(0, 47)));
    end
    send_order(make_order(1, 0, 3, price_of(3) + 5, 1, 50));
    send_order(make_order(1, 0, 200, 1000, 1, 1));
    send_order(make_order(1, 0, 3, 1, 1, 1));
    send_order(make_order(1, 0, 3, price_of(3) + 5, 100000, 1));
    send_order(make_order(2, 0, 3, 0, 0, 1));
    send_order(malformed(make_order(1, 0, 3, price_of(3) + 5, 1, 1)));
    wait_orders();
    cycles(200);
    kill_cmd(1, client_of(2));
    cycles(40);
    send_order(make_order(1, 0, 4, price_of(4) + 5, 1, 2));
    wait_orders();
    check_kill_regs();
    rearm_kill(1, client_of(2));
    cycles(40);
    env.apb.check(16'h0068, 32'h2, 32'h3, "REARM_STATUS");
    send_order(make_order(1, 0, 4, price_of(4) + 5, 1, 2));
  endtask
endclass

class aw_test_apb_regs extends aw_test;
  function new(aw_env env);
    super.new(env);
  endfunction

  // a further reset, so that the next access starts in initialization
  task release_reset_again();
    @(negedge ctl.clk);
    ctl.rst_n = 0;
    release_reset(4);
    cycles(4);
  endtask

  task rw(bit [15:0] a, bit [31:0] reset_value);
    bit [31:0] m = env.cfg.rw_mask(a);
    bit [31:0] p = $urandom;
    env.apb.check(a, reset_value, m, "reset value");
    env.apb.write(a, p);
    env.apb.check(a, p, m, "read-write");
    env.apb.write(a, ~p);
    env.apb.check(a, ~p, m, "read-write");
    env.apb.write(a, reset_value);
  endtask

  task ro(bit [15:0] a, bit [31:0] value, bit [31:0] mask = '1);
    env.apb.check(a, value, mask, "reset value");
    env.apb.write(a, $urandom);
    env.apb.check(a, value, mask, "read-only after write");
  endtask

  virtual task run();
    bit [31:0] v;
    bit err;
    bit [15:0] unmapped[$] = '{
        16'h0018,
        16'h001C,
        16'h0030,
        16'h003C,
        16'h0074,
        16'h007C,
        16'h00A0,
        16'h00FC,
        16'h0204,
        16'h0300,
        16'h040C,
        16'h047C,
        16'h0480,
        16'h091C,
        16'h09FC,
        16'h0A18,
        16'h0FFC,
        16'h1300,
        16'h2400,
        16'h3200,
        16'h8000,
        16'hFFFC
    };
    env.start();
    // pready held low during reset
    @(negedge ctl.clk);
    env.apb_vif.psel   = 1;
    env.apb_vif.paddr  = 0;
    env.apb_vif.pwrite = 0;
    @(negedge ctl.clk);
    env.apb_vif.penable = 1;
    repeat (4) begin
      @(posedge ctl.clk);
      if (env.apb_vif.pready) aw_report::fail("reset", "pready high during reset");
    end
    @(negedge ctl.clk);
    env.apb_vif.psel = 0;
    env.apb_vif.penable = 0;
    release_reset(4);
    // an access in the first cycle after the reset
    env.apb.check(16'h0000, 32'h4157_5054, '1, "ID in the first cycle after reset");
    cycles(4);
    // registers without side effects answer during initialization
    env.apb.check(16'h0000, 32'h4157_5054, '1, "ID in initialization");
    env.apb.read(16'h0008, v);
    if (env.init_done || v[0]) aw_report::fail("init", $sformatf("STATUS 0x%08x read in initialization", v));
    // reset values of the counters and of BUF_USED before anything can count
    env.apb.check(16'h002C, 0, '1, "BUF_USED in initialization");
    env.apb.check(16'h0010, 0, '1, "IRQ_STATUS in initialization");
    for (int k = 0; k < 64; k++) env.apb.check(16'h0100 + 4 * k, 0, '1, "COUNTER in initialization");
    if (env.init_done) aw_report::fail("tb", "initialization ended before the reset values were read");
    env.apb.write(16'h009C, 1);
    if (!env.init_done) aw_report::fail("init", "INST_CMD completed before initialization ended");
    wait_init();
    for (int i = 0; i < 5; i++) env.apb.check(16'h0084 + 4 * i, 0, '1, "INST_DATA after read of a cleared entry");
    ro(16'h0000, 32'h4157_5054);
    ro(16'h0004, 32'h0001_0000);
    ro(16'h0008, 32'h3);
    ro(16'h000C, aw_cfg_model::log2(env.n_inst) | aw_cfg_model::log2(env.buf_cells) << 8, 32'hFFFF);
    // each receiver holds one cell ahead of need once initialized
    ro(16'h002C, 3);
    ro(16'h0050, 1);
    ro(16'h0054, 0);
    ro(16'h0058, 0);
    ro(16'h005C, 0);
    ro(16'h0064, 0);
    ro(16'h0068, 0);
    for (int i = 0; i < 5; i++) ro(16'h0084 + 4 * i, 0);
    // counters may count the reset kill, so only their access type is checked here
    for (int k = 0; k < 64; k++) begin
      env.apb.read(16'h0100 + 4 * k, v);
      env.apb.write(16'h0100 + 4 * k, $urandom);
      env.apb.check(16'h0100 + 4 * k, v, '1, "read-only counter after write");
    end
    // the reset kill sets IRQ_STATUS.KILL
    env.apb.check(16'h0010, 32'h1, 32'h1, "IRQ_STATUS after initialization");
    rw(16'h0014, 0);
    rw(16'h0020, 1000000);
    rw(16'h0024, 20000);
    rw(16'h0028, 250000);
    rw(16'h0048, 0);
    rw(16'h004C, 0);
    rw(16'h0060, 0);
    rw(16'h0080, 0);
    rw(16'h0098, 0);
    for (int k = 0; k < 8; k++) begin
      rw(16'h0400 + 16 * k, 0);
      rw(16'h0404 + 16 * k, 0);
      rw(16'h0408 + 16 * k, 1000000);
    end
    for (int s = 0; s < 64; s++) rw(16'h0800 + 4 * s, 0);
    rw(16'h006C, 0);
    ro(16'h0070, 0);
    for (int a = 16'h0900; a <= 16'h0918; a += 4) rw(a, 0);
    for (int c = 0; c < 64; c++) begin
      rw(16'h2008 + 16 * c, 0);
      rw(16'h200C + 16 * c, 0);
      ro(16'h3000 + 8 * c, 0);
      ro(16'h3004 + 8 * c, 0);
    end
    // LIMIT_LO is held until the next LIMIT_HI write, which may name another client
    for (int c = 0; c < 64; c++) begin
      env.apb.check(16'h2000 + 16 * c, 0, '1, "LIMIT_LO reset value");
      env.apb.check(16'h2004 + 16 * c, 0, '1, "LIMIT_HI reset value");
    end
    for (int c = 0; c < 64; c++) begin
      bit [31:0] lo = $urandom;
      bit [31:0] hi = $urandom;
      env.apb.write(16'h2000 + 16 * ((c * 5 + 1) % 64), lo);
      env.apb.check(16'h2000 + 16 * c, env.cfg.limit[c][31:0], '1, "LIMIT_LO before LIMIT_HI");
      env.apb.write(16'h2004 + 16 * c, hi);
      env.apb.check(16'h2000 + 16 * c, lo, '1, "LIMIT_LO after LIMIT_HI");
      env.apb.check(16'h2004 + 16 * c, hi, '1, "LIMIT_HI");
    end
    env.apb.write(16'h2004 + 16 * 5, 32'h1234_5678);
    env.apb.check(16'h2000 + 16 * 5, env.cfg.limit_held, '1, "LIMIT_LO from the held value");
    // event ring: the reset kill is logged, reads have no side effect
    env.apb.read(16'h0A00, v);
    if (v == 0) aw_report::fail("register", "EVT_COUNT 0 after the reset kill");
    for (int a = 16'h0A00; a <= 16'h0A10; a += 4) begin
      bit [31:0] w;
      env.apb.read(a, w);
      env.apb.write(a, $urandom);
      env.apb.check(a, w, '1, "event register after write");
    end
    // a partial strobe refuses the write and changes nothing
    for (int k = 0; k < 24; k++) begin
      bit [15:0] a = (k % 3 == 0) ? 16'h0020 : (k % 3 == 1) ? 16'h0404 + 16 * (k % 8) : 16'h2008 + 16 * k;
      bit [31:0] w;
      env.apb.read(a, w);
      env.apb.write(a, ~w, 1, 4'($urandom_range(0, 14)));
      env.apb.check(a, w, '1, "after a partial-strobe write");
    end
    env.apb.write(16'h0040, (1 << 16) | 33, 1, 4'h3);
    env.apb.write(16'h0200, 0, 1, 4'h1);
    env.apb.write(16'h0A14, 0, 1, 4'h8);
    env.apb.write(16'h0010, 7, 1, 4'hE);
    env.apb.check(16'h0010, 1, 1, "IRQ_STATUS after a partial-strobe clear");
    env.apb.write(16'h0044, 0, 1, 4'h0);
    check_kill_regs();
    for (int r = 0; r < 3; r++)
      for (int c = 0; c < 32; c++) begin
        rw(16'h1000 + 16'h100 * r + 8 * c, 0);
        rw(16'h1004 + 16'h100 * r + 8 * c, 0);
      end
    foreach (unmapped[i]) begin
      env.apb.write(unmapped[i], $urandom, 1);
      env.apb.read(unmapped[i], v, 1);
      if (v != 0) aw_report::fail("register", $sformatf("unmapped 0x%04x read 0x%08x", unmapped[i], v));
    end
    foreach (unmapped[i]) if (env.cfg.mapped(unmapped[i])) $fatal(1, "unmapped list wrong");
    // write-only registers complete without error
    env.apb.read(16'h0040, v);
    env.apb.read(16'h0044, v);
    env.apb.read(16'h009C, v);
    env.apb.read(16'h0200, v);
    env.apb.write(16'h0200, 0);
    // write one to clear
    env.apb.write(16'h0010, 0);
    env.apb.check(16'h0010, 1, 1, "IRQ_STATUS after writing zero");
    env.apb.write(16'h0010, 1);
    env.apb.check(16'h0010, 0, 1, "IRQ_STATUS after writing one");
    env.apb.write(16'h0014, 1);
    kill_cmd(1, 9);
    cycles(10);
    env.apb.check(16'h0010, 1, 1, "IRQ_STATUS after a kill");
    env.apb.check(16'h0054, 1 << 9, '1, "KILL_CLIENT_LO");
    env.apb.write(16'h0010, 1);
    cycles(10);
    kill_cmd(3, 777);
    env.apb.write(16'h0060, 777);
    env.apb.check(16'h0064, 1, 1, "KILL_INST selected");
    env.apb.write(16'h0060, 778);
    env.apb.check(16'h0064, 0, 1, "KILL_INST other");
    kill_cmd(2, 31);
    env.apb.check(16'h005C, 1 << 31, '1, "KILL_CHAN");
    rearm_kill(2, 31);
    cycles(4);
    env.apb.check(16'h005C, 0, '1, "KILL_CHAN after rearm");
    env.apb.check(16'h0068, 2, 3, "REARM_STATUS");
    // configure and read back an entry
    env.apb.write(16'h0080, 1234);
    env.apb.write(16'h0098, 32'h0000_0512);
    env.apb.write(16'h009C, 2);
    env.apb.write(16'h009C, 1);
    for (int i = 0; i < 5; i++)
      env.apb.check(16'h0084 + 4 * i, env.inst_read_expect[32*i+:32], '1, $sformatf("INST_DATA%0d", i));
    env.apb.write(16'h009C, 3);
    env.apb.write(16'h009C, 1);
    for (int i = 0; i < 5; i++) env.apb.check(16'h0084 + 4 * i, 0, '1, "INST_DATA after remove");
    cycles(100);
    // accesses that touch a RAM, a kill or a rearm wait for the end of initialization
    release_reset_again();
    env.apb.read(16'h0064, v);
    if (!env.init_done) aw_report::fail("init", "KILL_INST read completed before initialization ended");
    release_reset_again();
    kill_cmd(1, 3);
    if (!env.init_done) aw_report::fail("init", "KILL_CMD completed before initialization ended");
    release_reset_again();
    env.apb.write(16'h0044, 0);
    if (!env.init_done) aw_report::fail("init", "REARM completed before initialization ended");
    wait_init();
    cycles(100);
    finish();
  endtask
endclass

class aw_test_order_rate extends aw_test;
  int n_orders = 5200;
  // Channels 30, 28 and 29 go dark in this order under load, each with one order of session 63 sampled one cycle
  // before, at or after its crossing. Session 63 maps to a client that the random kills never name.
  int dark_chans[3] = '{30, 28, 29};
  int dark_insts[3] = '{94, 60, 93};
  longint dark_edge[3] = '{-1, -1, -1};

  function new(aw_env env);
    super.new(env);
    void'($value$plusargs("orders=%d", n_orders));
  endfunction

  virtual task body();
    bring_up();
    // channels 28, 29 and 30 are quoted once and then go dark past the line timeout
    fed_chans = 28;
    env.apb.write(16'h0020, 20000);
    env.apb.write(16'h0800 + 4 * 63, 32'h8000_0000 | client_of(63));
    quote(94, price_of(94), price_of(94) + 10);
    for (int i = 28; i < n_cfg; i += 32) quote(i, price_of(i), price_of(i) + 10);
    for (int i = 29; i < n_cfg; i += 32) quote(i, price_of(i), price_of(i) + 10);
    // some clients near their limits or rates, so that every reason is reachable
    for (int k = 0; k < 6; k++) set_limit(client_of(k), 64'd20_000_000);
    for (int k = 6; k < 10; k++) env.apb.write(16'h2008 + 16 * client_of(k), (4 << 16) | 300);
    load_on = 1;
    exe_on = 1;
    env.src.recovery_load = 1;
    cycles(6000);
    foreach (dark_chans[k])
      dark_edge[k] = aw_chan_watch::dark_from(env.tbl.watch.last_pass(dark_chans[k]), env.cfg.line_timeout);
    send_orders();
    if (env.tbl.watch.timeout_hits.sum() < 3 || env.tbl.watch.return_hits.sum() < 3)
      aw_report::fail("coverage", $sformatf(
                      "%0d orders at the line-timeout crossings and %0d at the returns under load, 3 each expected",
                      env.tbl.watch.timeout_hits.sum(),
                      env.tbl.watch.return_hits.sum()
                      ));
    env.src.recovery_load = 0;
    load_on = 0;
    exe_on = 0;
  endtask

  // Each dark channel gets one frame on feed A, put at the head of the line's queue while a load frame is being
  // sent, so that its last beat comes 8 cycles after that frame's. An order is sampled one cycle before, at or
  // after the first sample point that sees it.
  task return_under_load();
    bit [255:0] none[$];
    for (int k = 0; k < 3; k++) begin
      int ch = dark_chans[k];
      longint last_beat;
      wait_orders();
      while (env.line_a.cur_end < longint'(ctl.cycle) + 2) @(posedge ctl.clk);
      env.store.put(ch, env.src.seq[ch], none);
      env.line_a.q.push_front(env.src.build(0, ch, env.src.session[ch], env.src.seq[ch], none));
      env.src.seq[ch] += 1;
      last_beat = env.line_a.cur_end + 8;
      order_sampled_at(dark_insts[k], aw_chan_watch::seen_from(last_beat) + k - 1, 63);
      cycles(30);
    end
  endtask

  task send_orders();
    int next = 0;
    for (int k = 0; k < n_orders; k++) begin
      while (next < 3 && dark_edge[next] >= 0 && longint'(ctl.cycle) >= dark_edge[next] - 80) begin
        wait_orders();
        order_sampled_at(dark_insts[next], dark_edge[next] + next - 1, 63);
        next++;
      end
      if (next == 3 && longint'(ctl.cycle) >= dark_edge[2] + 400) begin
        return_under_load();
        next++;
      end
      send_order(random_order());
      if (k % 700 == 100) kill_cmd(1, client_of($urandom_range(0, 47)));
      if (k % 700 == 300) kill_cmd(2, $urandom_range(0, 29));
      if (k % 700 == 400) kill_cmd(3, $urandom_range(0, n_cfg - 1));
      if (k % 700 == 600) begin
        foreach (env.kill.spans[key]) if (key != 0 && env.kill.latched(key)) rearm_kill(key >> 16, key & 16'hFFFF);
      end
    end
    wait_orders();
  endtask
endclass

// the same order load against the feed environment's corpus on all three lines
class aw_test_order_rate_feed extends aw_test_order_rate;
  function new(aw_env env);
    super.new(env);
    n_cfg = 1024;
    env.own_lines = 0;
    expect_no_rtx = 0;
  endfunction

  virtual task body();
    string dir;
    bit done;
    if (!$value$plusargs("corpus=%s", dir)) dir = "build/corpus";
    env.feed_env.corpus_path = {dir, "/msgs.txt"};
    env.feed_env.n_configured = n_cfg;
    env.feed_env.n_inst = env.n_inst;
    bring_up();
    keepalive_on = 0;
    exe_on = 1;
    fork
      begin
        env.feed_env.run();
        done = 1;
      end
    join_none
    cycles(8000);
    send_orders();
    exe_on = 0;
    while (!done) @(posedge ctl.clk);
    env.feed_env.final_check();
    env.feed_env.measure("order_rate_feed");
    if (env.feed_env.errors != 0)
      aw_report::fail("feed", $sformatf("%0d feed environment errors", env.feed_env.errors));
  endtask
endclass

class aw_test_order_gate extends aw_test;
  function new(aw_env env);
    super.new(env);
  endfunction

  task steady(int i, int n, int session = 1);
    aw_entry e;
    for (int k = 0; k < n; k++) begin
      e = env.tbl.get(i);
      send_order(make_order(1, 0, i, e.qvalid ? (e.low + e.high) / 2 : price_of(i), 1, session));
    end
  endtask

  // hole on channel 28, orders on its instrument of every class from 'start' cycles after it, filled at 'fill'
  task gap_threshold_cases();
    env.apb.write(16'h0408, 2000);
    for (int rep = 0; rep < 10; rep++) gap_case(600 + rep % 8, 1000);
    gap_case(3900, 5900);
    aw_report::measure("gap_threshold_last_cycle_before", env.gap_hits[0]);
    aw_report::measure("gap_threshold_first_cycle_at", env.gap_hits[1]);
    // every class, its own threshold, crossed at every phase of the order slot
    for (int k = 0; k < 8; k++) env.apb.write(16'h0408 + 16 * k, 1500 + 250 * k);
    for (int k = 0; k < 8; k++)
      for (int rep = 0; rep < 16; rep++) begin
        int t = (1500 + 250 * k) * 100 / 256;
        gap_case(t - 60 + rep, t + 200, 28 + 32 * k, 12);
      end
    for (int k = 0; k < 8; k++) begin
      aw_report::measure($sformatf("gap_threshold_class%0d_cycle_before", k), env.gap_hits_class[k][0]);
      aw_report::measure($sformatf("gap_threshold_class%0d_cycle_at", k), env.gap_hits_class[k][1]);
      aw_report::measure($sformatf("gap_threshold_class%0d_cycle_after", k), env.gap_hits_class[k][2]);
      for (int j = 0; j < 3; j++)
      if (env.gap_hits_class[k][j] == 0)
        aw_report::fail("coverage", $sformatf("class %0d: no order %0d cycles from its gap threshold", k, j - 1));
    end
    for (int k = 0; k < 8; k++) env.apb.write(16'h0408 + 16 * k, 1000000);
    env.apb.write(16'h0408, 300);
    gap_case(250, 650);
    env.apb.write(16'h0408, 1000000);
  endtask

  task gap_case(int start, int fill, int inst = 28, int n = 40);
    bit [255:0] msgs[$];
    bit [63:0] s = env.src.send(28, msgs, 1, 1, 1);
    fork
      begin
        cycles(start);
        steady(inst, n);
      end
      begin
        cycles(fill);
        env.src.resend(28, s - 1, msgs);
      end
    join
    wait_orders();
    cycles(100);
  endtask

  virtual task body();
    aw_entry e;
    bit [255:0] msgs[$];
    bit [63:0] s;
    bit [31:0] edges[4];
    bring_up();
    for (int i = 0; i < n_cfg; i++) if (i % 32 < 30) quote(i, price_of(i), price_of(i) + 10);
    cycles(4000);

    // quote crossing the instrument at every phase of the order slot, an instrument of each class, until each
    // class has seen a write one cycle before, at and after an order's sample edge
    for (int k = 0; k < 8; k++) begin
      int i = 5 + 32 * k;
      for (int rep = 0; rep < 48; rep++) begin
        if (rep >= 16 && env.write_hits_class[k][0] != 0 && env.write_hits_class[k][1] != 0 &&
            env.write_hits_class[k][2] != 0)
          break;
        fork
          begin
            cycles((rep / 8) % 3);
            steady(i, 14);
          end
          begin
            cycles(30 + rep % 8);
            if (rep % 2) quote(i, price_of(i), price_of(i) + 10, 1, 0, 0);
            else quote(i, price_of(i) + 10, price_of(i), 1, 0, 0);
          end
        join
        wait_orders();
      end
    end
    aw_report::measure("gate_write_at_sample_minus_1", env.write_hits[0]);
    aw_report::measure("gate_write_at_sample", env.write_hits[1]);
    aw_report::measure("gate_write_at_sample_plus_1", env.write_hits[2]);
    for (int k = 0; k < 8; k++)
      for (int j = 0; j < 3; j++)
        if (env.write_hits_class[k][j] == 0)
          aw_report::fail("coverage", $sformatf(
                          "class %0d: no quote written %0d cycles from an order's sample edge", k, j - 1));

    // halted, then trading again
    quote(6, 0, 0, 2, 1);
    cycles(300);
    steady(6, 4);
    quote(6, price_of(6), price_of(6) + 10, 3, 0);
    cycles(300);
    steady(6, 4);

    // unknown: never configured, removed, cancel on unknown
    send_order(make_order(1, 0, n_cfg + 5, 1000, 1, 1));
    env.apb.write(16'h0080, 7);
    env.apb.write(16'h009C, 3);
    cycles(20);
    steady(7, 2);
    send_order(make_order(2, 0, 7, 0, 0, 1));
    send_order(make_order(2, 1, env.n_inst - 1, 0, 0, 1));
    wait_orders();
    // a cleared entry reads channel 0, and a kill of channel 0 must not cover it
    kill_cmd(2, 0);
    cycles(20);
    send_order(make_order(1, 0, 7, 1000, 1, 1));
    send_order(make_order(2, 0, 7, 0, 0, 1));
    steady(32, 2);
    wait_orders();
    rearm_kill(2, 0);
    cycles(20);
    configure(7);
    quote(7, price_of(7), price_of(7) + 10);
    cycles(300);
    steady(7, 2);

    // collar and maximum quantity edges
    quote(9, 10000, 10100);
    cycles(300);
    e = env.tbl.get(9);
    edges = '{e.low - 1, e.low, e.high, e.high + 1};
    foreach (edges[k]) send_order(make_order(1, k % 2, 9, edges[k], 1, 2));
    send_order(make_order(3, 0, 9, e.low, env.cfg.max_qty[e.cls], 2));
    send_order(make_order(3, 0, 9, e.low, env.cfg.max_qty[e.cls] + 1, 2));
    send_order(make_order(2, 0, 9, 0, 0, 2));
    send_order(make_order(1, 0, 9, 0, 0, 2));
    wait_orders();

    // dark channel, never fed
    steady(30, 3);
    steady(31, 2);

    // channel silent past the line timeout
    env.apb.write(16'h0020, 10000);
    quote(27, price_of(27), price_of(27) + 10);
    cycles(1200);
    steady(27, 2);
    cycles(5500);
    steady(27, 2);
    wait_orders();
    quote(27, price_of(27), price_of(27) + 10);
    cycles(1200);
    steady(27, 2);
    wait_orders();
    line_timeout_cases(10, 10000);
    env.apb.write(16'h0020, 1000000);
    for (int i = 0; i < n_cfg; i++) if (i % 32 < 30) quote(i, price_of(i), price_of(i) + 10);
    cycles(3000);

    // gap threshold crossed at every phase of the order slot; run by top_gap_threshold
    if ($test$plusargs("gate_gaps")) gap_threshold_cases();

    // session change on both lines: the channel resyncs and lagging entries fail the epoch check
    env.src.session[29] = 32'h5E55_1000;
    void'(env.src.send(29, msgs, 1, 1, 5000));
    cycles(400);
    void'(env.src.send(29, msgs));
    cycles(400);
    steady(29, 3);
    steady(61, 2);
    quote(29, price_of(29), price_of(29) + 10);
    cycles(400);
    steady(29, 2);
    steady(61, 2);
  endtask
endclass

class aw_test_kills extends aw_test;
  function new(aw_env env);
    super.new(env);
    order_percent_valid = 100;
  endfunction

  // valid orders on instruments 0 to 29, at the mid price of a quoted one
  virtual function aw_frame stream_order();
    int i = $urandom_range(0, 29);
    aw_entry e = env.tbl.get(i);
    return make_order(
        $urandom_range(0, 3) == 0 ? 2 : 1, 0, i, e.qvalid ? (e.low + e.high) / 2 : 1000, 1, $urandom_range(0, 47)
    );
  endfunction

  task pin_pulse(int pin, bit [31:0] map);
    env.apb.write(pin ? 16'h004C : 16'h0048, map);
    cycles(20);
    @(negedge ctl.clk);
    ctl.kill_pin[pin] = 1;
    cycles(150);
    check_kill_regs();
    @(negedge ctl.clk);
    ctl.kill_pin[pin] = 0;
    cycles(30);
  endtask

  // pin 0 on an instrument, pin 1 on a channel and on the global scope
  task pin_other_scopes();
    pin_pulse(0, (3 << 16) | 21);
    env.apb.write(16'h0060, 21);
    env.apb.check(16'h0064, 1, 1, "KILL_INST after pin 0");
    pin_pulse(1, (2 << 16) | 8);
    rearm_kill(3, 21);
    rearm_kill(2, 8);
    cycles(50);
    check_kill_regs();
    env.apb.check(16'h0064, 0, 1, "KILL_INST after the pin 0 rearm");
    pin_pulse(1, 0);
    rearm_kill(0, 0);
    cycles(50);
    env.apb.check(16'h0068, 2, 3, "REARM_STATUS after pin 1 on the global scope");
    check_kill_regs();
    env.apb.write(16'h0048, 0);
    env.apb.write(16'h004C, 0);
  endtask

  virtual task body();
    bit [31:0] refused;
    bring_up();
    for (int i = 0; i < 32; i++) if (i < 30) quote(i, price_of(i), price_of(i) + 10);
    cycles(2000);
    fork
      order_stream();
    join_none
    orders_on = 1;

    // every scope from APB
    kill_cmd(1, client_of(4));
    cycles(200);
    check_kill_regs();
    rearm_kill(1, client_of(4));
    kill_cmd(2, 3);
    cycles(200);
    check_kill_regs();
    rearm_kill(2, 3);
    kill_cmd(3, 12);
    cycles(100);
    env.apb.write(16'h0060, 12);
    env.apb.check(16'h0064, 1, 1, "KILL_INST");
    rearm_kill(3, 12);
    cycles(100);

    // global kill against a full order stream, at every phase of the order slot
    for (int rep = 0; rep < 24; rep++) begin
      cycles(60 + rep % 8);
      kill_cmd(0, 0);
      cycles(150);
      rearm_kill(0, 0);
      cycles(100);
      env.apb.check(16'h0068, 2, 3, "REARM_STATUS");
    end
    aw_report::measure("kill_decision_at_P_plus_1", env.kill_boundary_hits[0]);
    aw_report::measure("kill_decision_at_P_plus_2", env.kill_boundary_hits[1]);

    // pin 0 on the global scope, rearm refused while held
    @(negedge ctl.clk);
    ctl.kill_pin[0] = 1;
    cycles(200);
    rearm_kill(0, 0);
    cycles(20);
    env.apb.check(16'h0068, 1, 3, "REARM_STATUS pin held at both writes");
    check_kill_regs();
    @(negedge ctl.clk);
    ctl.kill_pin[0] = 0;
    cycles(50);
    rearm_kill(0, 0);
    cycles(50);
    env.apb.check(16'h0068, 2, 3, "REARM_STATUS pin released");

    // pin 1 on a client scope, held again at the second write only
    env.apb.write(16'h004C, (1 << 16) | client_of(5));
    cycles(20);
    @(negedge ctl.clk);
    ctl.kill_pin[1] = 1;
    cycles(100);
    @(negedge ctl.clk);
    ctl.kill_pin[1] = 0;
    cycles(50);
    env.apb.write(16'h0044, (1 << 16) | client_of(5));
    @(negedge ctl.clk);
    ctl.kill_pin[1] = 1;
    cycles(50);
    env.apb.write(16'h0044, (1 << 16) | client_of(5));
    cycles(20);
    env.apb.check(16'h0068, 1, 3, "REARM_STATUS pin raised before the second write");
    check_kill_regs();
    @(negedge ctl.clk);
    ctl.kill_pin[1] = 0;
    cycles(50);
    rearm_kill(1, client_of(5));
    cycles(50);
    check_kill_regs();

    // pins on the channel and instrument scopes
    pin_pulse(0, (2 << 16) | 7);
    pin_pulse(1, (3 << 16) | 20);
    env.apb.write(16'h0060, 20);
    env.apb.check(16'h0064, 1, 1, "KILL_INST after pin 1");
    rearm_kill(2, 7);
    rearm_kill(3, 20);
    cycles(50);
    check_kill_regs();
    env.apb.check(16'h0064, 0, 1, "KILL_INST after rearm");
    env.apb.write(16'h0048, 0);
    env.apb.write(16'h004C, 0);
    pin_other_scopes();

    // broken pairs
    kill_cmd(2, 5);
    cycles(50);
    env.apb.write(16'h0044, (2 << 16) | 5);
    env.apb.write(16'h0014, 0);
    env.apb.write(16'h0044, (2 << 16) | 5);
    cycles(50);
    check_kill_regs();
    env.apb.write(16'h0044, (2 << 16) | 6);
    env.apb.write(16'h0044, (2 << 16) | 5);
    cycles(50);
    check_kill_regs();
    rearm_kill(2, 5);
    cycles(50);
    check_kill_regs();

    // kill already latched: no second mass-cancel
    kill_cmd(1, client_of(7));
    cycles(20);
    kill_cmd(1, client_of(7));
    cycles(100);
    rearm_kill(1, client_of(7));
    cycles(200);

    // rearms of a kill that is not latched and of a target outside its range are refused
    env.apb.read(16'h0100 + 4 * 58, refused);
    rearm_kill(1, client_of(7));
    cycles(20);
    env.apb.check(16'h0068, 1, 3, "REARM_STATUS of a kill not latched");
    rearm_kill(2, 40);
    cycles(20);
    env.apb.check(16'h0068, 1, 3, "REARM_STATUS of a channel outside the range");
    env.apb.check(16'h0100 + 4 * 58, refused + 2, '1, "counter 58 after two refused rearms");
    check_kill_regs();
    orders_on = 0;
  endtask
endclass

class aw_test_backpressure extends aw_test;
  function new(aw_env env);
    super.new(env);
  endfunction

  virtual task body();
    int pct[$] = '{50, 20, 90, 35, 100};
    env.sb.strict_latency = 0;
    bring_up();
    load_on = 1;
    cycles(4000);
    fork
      order_stream();
    join_none
    orders_on = 1;
    foreach (pct[i]) begin
      env.me_ready.percent  = pct[i];
      env.ses_ready.percent = pct[(i+1)%pct.size()];
      cycles(4000);
      if (i == 2) begin
        kill_cmd(0, 0);
        cycles(300);
        rearm_kill(0, 0);
      end
    end
    orders_on = 0;
    wait_orders();
    load_on = 0;
  endtask
endclass

class aw_test_reset_mid extends aw_test;
  function new(aw_env env);
    super.new(env);
  endfunction

  // registers and table are loaded with orders and feed paused, because their order against traffic is free
  task quiet_bring_up();
    orders_on = 0;
    load_on   = 0;
    wait_orders();
    while (env.src.pending() > 0) @(posedge ctl.clk);
    cycles(500);
    bring_up();
    load_on = 1;
    cycles(2000);
    orders_on = 1;
    cycles(3000);
  endtask

  virtual task body();
    bit [31:0] v;
    env.sb.strict_latency = 0;
    bring_up();
    load_on = 1;
    exe_on  = 1;
    cycles(4000);
    fork
      order_stream();
    join_none
    orders_on = 1;
    env.me_ready.percent = 60;
    cycles(3000);

    // reset while a message is cut on m_me
    while (!(env.me.tvalid && env.me_mon.beat_count >= 2 && env.me_mon.beat_count <= 5)) @(posedge ctl.clk);
    env.tbl.watch.enabled = 0;
    #(0.3);
    ctl.rst_n = 0;
    repeat (6) @(negedge ctl.clk);
    ctl.rst_n = 1;
    // every port in the first cycle after the reset: kill and order wait for initialization
    kill_cmd(1, client_of(9));
    if (!env.init_done) aw_report::fail("init", "KILL_CMD completed before initialization ended");
    while (!env.init_done) @(posedge ctl.clk);
    env.me_ready.percent = 100;
    wait_init();
    // exposure restarts at zero
    check_exposure();
    quiet_bring_up();

    // second reset, accesses in the first cycle after initialization
    env.tbl.watch.enabled = 0;
    #(0.7);
    ctl.rst_n = 0;
    repeat (4) @(negedge ctl.clk);
    ctl.rst_n = 1;
    while (!env.init_done) @(posedge ctl.clk);
    env.apb.access(1, 16'h0040, (1 << 16) | client_of(11), v, v[0], 0);
    wait_init();
    quiet_bring_up();
    orders_on = 0;
    wait_orders();
    load_on = 0;
    exe_on  = 0;
  endtask
endclass

// resets in mid-traffic, each with an access in the first cycle after its release and another in the first
// cycle after initialization
class aw_test_reset_access extends aw_test_reset_mid;
  function new(aw_env env);
    super.new(env);
  endfunction

  task reset_in_traffic(int hold);
    env.tbl.watch.enabled = 0;
    #(0.3 + 0.001 * $urandom_range(0, 900));
    ctl.rst_n = 0;
    repeat (hold) @(negedge ctl.clk);
    ctl.rst_n = 1;
  endtask

  function void check_value(string what, bit [31:0] v, bit [31:0] expected, bit [31:0] mask = '1);
    if ((v & mask) != (expected & mask))
      aw_report::fail("register", $sformatf("%s read 0x%08x, expected 0x%08x", what, v, expected & mask));
  endfunction

  // Called at the falling edge that releases the reset, so that the setup phase is the first cycle after it.
  // Registers without side effects answer during initialization; a RAM, kill or rearm access waits for its end.
  task first_access(int kind);
    bit [31:0] v;
    bit err;
    bit in_init;
    case (kind)
      0: env.apb.access(0, 16'h0000, 0, v, err, 1);
      1: env.apb.access(0, 16'h0008, 0, v, err, 1);
      2: env.apb.access(0, 16'h0100 + 4 * 17, 0, v, err, 1);
      3: env.apb.access(1, 16'h0060, 77, v, err, 1);
      4: env.apb.access(1, 16'h009C, 1, v, err, 1);
      5: env.apb.access(0, 16'h0064, 0, v, err, 1);
      6: env.apb.access(1, 16'h0040, (1 << 16) | client_of(9), v, err, 1);
      default: env.apb.access(1, 16'h0044, 0, v, err, 1);
    endcase
    in_init = !env.init_done;
    if (err) aw_report::fail("apb", $sformatf("access kind %0d in the first cycle: pslverr", kind));
    if (kind < 4 && !in_init)
      aw_report::fail("init", $sformatf("access kind %0d waited for the end of initialization", kind));
    case (kind)
      0: check_value("ID", v, 32'h4157_5054);
      1: check_value("STATUS", v, 0, 32'h1);
      2: check_value("COUNTER[17]", v, 0);
      3: env.apb.check(16'h0060, 77, '1, "KILL_INST_SEL written in the first cycle");
      4: for (int k = 0; k < 5; k++) env.apb.check(16'h0084 + 4 * k, 0, '1, "INST_DATA after reset");
      5: check_value("KILL_INST", v, 0, 32'h1);
      6: ;
      default: begin
        env.apb.write(16'h0044, 0);
        env.apb.check(16'h0068, 2, 3, "REARM_STATUS of a pair begun in the first cycle");
      end
    endcase
  endtask

  // an access whose setup phase is the first cycle after the edge at which initialization is seen to end
  task access_after_init(int kind);
    bit [31:0] v;
    bit err;
    while (!env.init_done) @(posedge ctl.clk);
    case (kind)
      0: env.apb.access(1, 16'h0040, (1 << 16) | client_of(11), v, err, 1);
      1: begin
        env.apb.access(0, 16'h0064, 0, v, err, 1);
        check_value("KILL_INST", v, 0, 32'h1);
      end
      2: begin
        env.apb.access(1, 16'h0044, 0, v, err, 1);
        env.apb.write(16'h0044, 0);
        env.apb.check(16'h0068, 2, 3, "REARM_STATUS of a pair begun after initialization");
      end
      default: begin
        env.apb.access(1, 16'h009C, 1, v, err, 1);
        for (int k = 0; k < 5; k++) env.apb.check(16'h0084 + 4 * k, 0, '1, "INST_DATA after initialization");
      end
    endcase
    if (err) aw_report::fail("apb", $sformatf("access kind %0d after initialization: pslverr", kind));
  endtask

  virtual task body();
    env.sb.strict_latency = 0;
    bring_up();
    load_on = 1;
    exe_on  = 1;
    cycles(3000);
    fork
      order_stream();
    join_none
    orders_on = 1;
    env.me_ready.percent = 70;
    cycles(2000);
    for (int kind = 0; kind < 9; kind++) begin
      // the last reset comes again during the initialization of the one before
      reset_in_traffic(4 + kind % 3);
      if (kind == 8) begin
        cycles(3000);
        reset_in_traffic(5);
      end
      first_access(kind % 8);
      access_after_init(kind % 4);
      env.me_ready.percent = 100;
      check_exposure();
      quiet_bring_up();
      env.me_ready.percent = 70;
    end
    orders_on = 0;
    wait_orders();
    load_on = 0;
    exe_on  = 0;
  endtask
endclass
