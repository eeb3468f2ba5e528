function automatic int unsigned aw_kill_key(bit [1:0] scope, bit [15:0] target);
  return (scope == 0) ? 0 : {scope, target};
endfunction

class aw_mc_exp;
  bit [1:0] scope;
  bit [7:0] cause;
  bit [31:0] target;
  longint unsigned time_lo;
  longint unsigned time_hi;
  // accepted orders with a decision point below this edge come first
  longint before_edge;
  longint latch_edge;
  bit seen;
  longint unsigned seen_time;
endclass

// decision points from start to end are covered, each bound known within lo..hi
class aw_kill_span;
  longint start_lo;
  longint start_hi;
  longint end_lo;
  longint end_hi;
  int cause;
endclass

// line up and down state from the frames that passed their receiver, with the timeout's slack
class aw_line_model;
  // a frame passes its receiver within UP_MAX cycles of its last beat; ptp_time rounding may end the
  // timeout up to EARLY cycles before its length in cycles
  static int UP_MAX = 64;
  static int EARLY = 2;
  static int DOWN_LAG = 4;
  aw_cfg_model cfg;
  aw_evt_sink events;
  aw_kill_model kill;
  longint frames[3][$];
  int state[3];
  bit was_up[3];
  longint pend_lo[3];
  int down_events;
  int up_events;
  bit irq_line_down;
  longint irq_unsure_until;
  bit down_armed;
  longint down_hi;

  function new(aw_cfg_model cfg, aw_evt_sink events);
    this.cfg = cfg;
    this.events = events;
    reset();
  endfunction

  function void reset();
    for (int l = 0; l < 3; l++) begin
      frames[l].delete();
      state[l]   = 0;
      was_up[l]  = 0;
      pend_lo[l] = -1;
    end
    irq_line_down = 0;
    irq_unsure_until = 0;
    down_armed = 0;
  endfunction

  function void frame(int l, longint e);
    // a frame is superseded once a later one is old enough to count on its own
    frames[l].push_back(e);
    while (frames[l].size() > 2 && frames[l][1] <= e - UP_MAX) void'(frames[l].pop_front());
  endfunction

  function longint timeout_cycles();
    return (longint'(cfg.line_timeout) * 1000 + 2559) / 2560;
  endfunction

  // Age in cycles at edge e of a frame whose last beat was at edge f. A step of ptp_time between them makes
  // the age the unsigned difference of the two times, so a backward step ages the frame past any timeout.
  static function longint age(longint e, longint f);
    longint unsigned now = aw_time::ptp(e);
    longint unsigned then = aw_time::ptp(f);
    if (!aw_time::stepped(f, e)) return e - f;
    if (now < then) return AW_NEVER;
    return longint'((now - then) * 1000 / 2560);
  endfunction

  // 0 down, 1 up, 2 undecided
  function int level(int l, longint e);
    longint t = timeout_cycles();
    bit sure_up = 0;
    bit maybe_up = 0;
    foreach (frames[l][i]) begin
      longint f = frames[l][i];
      if (f <= e - UP_MAX && age(e, f) < t - EARLY) sure_up = 1;
      if (f <= e && (e - UP_MAX - DOWN_LAG <= f || age(e - UP_MAX - DOWN_LAG, f) < t)) maybe_up = 1;
    end
    return sure_up ? 1 : (maybe_up ? 2 : 0);
  endfunction

  // both feed lines down: the lines-down cause of the global scope
  function int both_down(longint e);
    int a = level(0, e);
    int b = level(1, e);
    if (a == 1 || b == 1) return 0;
    if (a == 0 && b == 0) return 1;
    return 2;
  endfunction

  function bit pending();
    foreach (pend_lo[l]) if (pend_lo[l] >= 0) return 1;
    return 0;
  endfunction

  function void step(longint e);
    for (int l = 0; l < 3; l++) begin
      int v = level(l, e);
      if (v == state[l]) begin
        pend_lo[l] = -1;
        continue;
      end
      if (pend_lo[l] < 0) pend_lo[l] = e;
      if (v == 2) continue;
      state[l] = v;
      if (v == 1) begin
        was_up[l] = 1;
        up_events++;
        events.add(8'h06, l, 32'h3, pend_lo[l], e + 4);
      end else begin
        down_events++;
        events.add(8'h05, l, 32'h3, pend_lo[l], e + 4);
        irq_line_down = 1;
        if (e + 8 > irq_unsure_until) irq_unsure_until = e + 8;
      end
      pend_lo[l] = -1;
    end
    auto_kill_step(e);
  endfunction

  // first edge at which line l is surely down, with no further frame
  function longint up_until(int l);
    longint f;
    longint lo;
    longint hi;
    if (frames[l].size() == 0) return -1;
    f  = frames[l][$];
    lo = f;
    hi = f + timeout_cycles();
    // first edge at which the last frame has aged out; the age never falls while a test runs
    while (lo < hi) begin
      longint mid = lo + (hi - lo) / 2;
      if (age(mid, f) >= timeout_cycles()) hi = mid;
      else lo = mid + 1;
    end
    return lo + UP_MAX + DOWN_LAG;
  endfunction

  // The block may latch as soon as neither feed line is surely up, so the expectation is added then rather
  // than once both are surely down, when the mass-cancel may already have been sent.
  function void auto_kill_step(longint e);
    longint hi;
    if (both_down(e) == 0) begin
      if (down_armed && e <= down_hi)
        aw_report::fail("model", $sformatf("feed line up again at edge %0d inside the lines-down window", e));
      down_armed = 0;
      return;
    end
    if (down_armed || kill == null || !cfg.kill_auto[0] || !(was_up[0] || was_up[1])) return;
    hi = (up_until(0) > up_until(1)) ? up_until(0) : up_until(1);
    if (hi < e) hi = e;
    down_armed = 1;
    down_hi = hi;
    void'(kill.latch(0, 0, AW_CAUSE_LINES, e, hi + 6, e, hi + 4));
  endfunction
endclass

class aw_kill_model;
  aw_cfg_model cfg;
  aw_evt_sink events;
  aw_credit_model credit;
  aw_line_model lines;
  aw_kill_span spans[int unsigned][$];
  aw_mc_exp mc_q[$];
  int unsigned mc_count;

  bit pin_level[2];
  longint pin_change[2];
  // kill named by each pin's map, as the last PIN_MAP write left it
  bit [17:0] pin_target[2];

  bit pend_valid;
  bit [17:0] pend_data;
  int pend_present;
  bit [1:0] rearm_status;
  int rearm_accepted;
  int rearm_refused;
  int rearm_unsure;

  // irq KILL bit, unsure until the edge given
  bit irq_kill;
  longint irq_unsure_until;
  longint last_latch;

  function new(aw_cfg_model cfg);
    this.cfg = cfg;
    events   = new();
    reset();
  endfunction

  function void reset();
    spans.delete();
    mc_q.delete();
    pend_valid = 0;
    rearm_status = 0;
    clear_counts();
    irq_kill = 0;
    irq_unsure_until = 0;
    events.q.delete();
    for (int i = 0; i < 2; i++) begin
      pin_change[i] = -100;
      pin_target[i] = 0;
    end
  endfunction

  // rearm counts follow counters 57 and 58, which a reset or COUNTER_CLEAR zeroes
  function void clear_counts();
    rearm_accepted = 0;
    rearm_refused = 0;
    rearm_unsure = 0;
  endfunction

  function bit latched(int unsigned key);
    if (!spans.exists(key) || spans[key].size() == 0) return 0;
    return spans[key][$].end_lo == AW_NEVER;
  endfunction

  // a target outside its scope's range latches nothing
  function bit in_range(bit [1:0] scope, bit [15:0] target);
    case (scope)
      2'd1: return target < 64;
      2'd2: return target < 32;
      2'd3: return target < cfg.n_inst;
      default: return 1;
    endcase
  endfunction

  function aw_mc_exp latch(bit [1:0] scope, bit [15:0] target, int cause, longint start_lo, longint start_hi,
                           longint time_lo_edge, longint time_hi_edge);
    int unsigned key = aw_kill_key(scope, target);
    aw_kill_span s;
    aw_mc_exp m;
    if (latched(key) || !in_range(scope, target)) return null;
    s = new();
    s.start_lo = start_lo;
    s.start_hi = start_hi;
    s.end_lo = AW_NEVER;
    s.end_hi = AW_NEVER;
    s.cause = cause;
    spans[key].push_back(s);
    m = new();
    m.scope = scope;
    m.cause = cause;
    m.target = (scope == 0) ? 0 : target;
    m.time_lo = aw_time::lowest(time_lo_edge, time_hi_edge);
    m.time_hi = aw_time::highest(time_lo_edge, time_hi_edge);
    m.before_edge = start_lo;
    m.latch_edge = start_lo;
    mc_q.push_back(m);
    events.add(8'h01, {8'(cause), 6'd0, scope, target}, (scope == 0) ? 32'hFF03_0000 : 32'hFF03_FFFF, time_lo_edge,
               time_hi_edge + 4);
    mc_count++;
    irq_kill   = 1;
    last_latch = start_lo;
    if (start_hi + 8 > irq_unsure_until) irq_unsure_until = start_hi + 8;
    return m;
  endfunction

  // 0 not covered, 1 covered, 2 undecided
  function int covers(int unsigned key, longint d);
    int r = 0;
    if (!spans.exists(key)) return 0;
    for (int i = 0; i < spans[key].size(); i++) begin
      aw_kill_span s = spans[key][i];
      if (d >= s.start_hi && d < s.end_lo) return 1;
      if (d >= s.start_lo && d < s.end_hi) r = 2;
    end
    return r;
  endfunction

  // an entry that is not configured has no channel, so no channel kill covers it
  function int order_killed(bit [5:0] client, bit [4:0] chan, bit has_chan, int unsigned inst, longint d);
    int r[4];
    r[0] = covers(aw_kill_key(0, 0), d);
    r[1] = covers(aw_kill_key(1, client), d);
    r[2] = has_chan ? covers(aw_kill_key(2, chan), d) : 0;
    r[3] = covers(aw_kill_key(3, inst[15:0]), d);
    foreach (r[i]) if (r[i] == 1) return 1;
    foreach (r[i]) if (r[i] == 2) return 2;
    return 0;
  endfunction

  // synchronized level of a pin at edge e: 0, 1 or 2 when it moved too recently
  function int pin_sync(int i, longint e);
    if (e - pin_change[i] <= 8) return 2;
    return pin_level[i];
  endfunction

  // a pin's cause needs its map to name the kill as well
  function int pin_cause(int i, int unsigned key, longint e);
    if (aw_kill_key(pin_target[i][17:16], pin_target[i][15:0]) != key) return 0;
    return pin_sync(i, e);
  endfunction

  function int cause_present(int unsigned key, longint e);
    aw_kill_span s;
    if (!latched(key)) return 0;
    s = spans[key][$];
    if (s.cause == AW_CAUSE_PIN0) return pin_cause(0, key, e);
    if (s.cause == AW_CAUSE_PIN1) return pin_cause(1, key, e);
    if (s.cause == AW_CAUSE_LINES && lines != null) return cfg.kill_auto[0] ? lines.both_down(e) : 0;
    if (s.cause == AW_CAUSE_RATE && credit != null) return credit.rate_cause(key & 16'h3F, aw_time::ptp(e));
    return 0;
  endfunction

  function void pin_sample(bit [1:0] pins, longint e);
    for (int i = 0; i < 2; i++) begin
      if (pins[i] == pin_level[i]) continue;
      pin_level[i]  = pins[i];
      pin_change[i] = e;
      if (pins[i]) begin
        bit [31:0] map = cfg.pin_map[i];
        void'(latch(map[17:16], map[15:0], AW_CAUSE_PIN0 + i, e + 3, e + 7, e + 1, e + 7));
      end
    end
  endfunction

  // A write that names another kill while the pin stays high latches that kill by P + 4. A pin that moved
  // within the synchronizer's window is stimulus outside the model.
  function void pin_map_write(int i, bit [17:0] map, longint p);
    bit other = aw_kill_key(map[17:16], map[15:0]) != aw_kill_key(pin_target[i][17:16], pin_target[i][15:0]);
    pin_target[i] = map;
    if (!other || !pin_level[i]) return;
    if (pin_sync(i, p) == 2)
      aw_report::fail("model", $sformatf("PIN%0d_MAP written at edge %0d while the pin settles", i, p));
    void'(latch(map[17:16], map[15:0], AW_CAUSE_PIN0 + i, p + 1, p + 4, p, p + 4));
  endfunction

  function void apb_write(bit [15:0] addr, bit [31:0] data, longint p);
    if (addr == 16'h0200) clear_counts();
    if (addr == 16'h0040) begin
      void'(latch(data[17:16], data[15:0], AW_CAUSE_APB, p + 2, p + 2, p, p + 2));
      pend_valid = 0;
    end else if (addr == 16'h0044) begin
      int unsigned key = aw_kill_key(data[17:16], data[15:0]);
      int now = cause_present(key, p);
      if (pend_valid && pend_data == data[17:0]) begin
        pend_valid = 0;
        if (pend_present == 2 || now == 2) begin
          rearm_unsure++;
          rearm_status = 2'b11;
          events.add(8'h02, data[17:0], 32'h3_FFFF, p, p + 6, 1);
          events.add(8'h03, data[17:0], 32'h3_FFFF, p, p + 6, 1);
        end else if (pend_present == 1 || now == 1 || !latched(key)) begin
          rearm_refused++;
          rearm_status = 2'b01;
          events.add(8'h03, data[17:0], 32'h3_FFFF, p, p + 6);
        end else begin
          rearm_accepted++;
          rearm_status = 2'b10;
          events.add(8'h02, data[17:0], 32'h3_FFFF, p, p + 6);
          if (latched(key)) begin
            spans[key][$].end_lo = p + 1;
            spans[key][$].end_hi = p + 3;
          end
        end
      end else begin
        pend_valid = 1;
        pend_data = data[17:0];
        pend_present = now;
      end
    end else begin
      pend_valid = 0;
      if (addr == 16'h0048 || addr == 16'h004C) pin_map_write(addr[2], data[17:0], p);
      if (addr == 16'h0010 && data[0]) begin
        irq_kill = 0;
        if (p + 3 > irq_unsure_until) irq_unsure_until = p + 3;
      end
      if (addr == 16'h0014 && p + 3 > irq_unsure_until) irq_unsure_until = p + 3;
    end
  endfunction

  function bit global_latched();
    return latched(0);
  endfunction

  function bit [31:0] client_bits(int half);
    bit [31:0] v = '0;
    for (int i = 0; i < 32; i++) v[i] = latched(aw_kill_key(1, 16'(half * 32 + i)));
    return v;
  endfunction

  function bit [31:0] chan_bits();
    bit [31:0] v = '0;
    for (int i = 0; i < 32; i++) v[i] = latched(aw_kill_key(2, 16'(i)));
    return v;
  endfunction
endclass
