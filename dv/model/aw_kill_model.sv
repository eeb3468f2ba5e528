// Cycles from the kill time to the kill event of an instrument, and from its rearm's clear edge to the rearm
// event, while its map update waits behind others (Event log).
localparam int AW_INST_EVT_LAG_CYCLES = 40;

function automatic int unsigned aw_kill_key(bit [1:0] scope, bit [15:0] target);
  return (scope == 0) ? 0 : {scope, target};
endfunction

function automatic int aw_kill_evt_lag(bit [1:0] scope);
  return (scope == 3) ? AW_INST_EVT_LAG_CYCLES : 4;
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
  // edges at which the kill may latch, and its kill event
  longint time_lo_edge;
  longint time_hi_edge;
  aw_evt_exp evt;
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

// line up and down state, its observations and the all-lines-down kill
class aw_line_model;
  localparam longint unsigned TIMEOUT_RESET = 1000000;
  aw_cfg_model cfg;
  aw_evt_sink events;
  aw_kill_model kill;
  aw_feed_pkg::aw_line_turns turns;
  int state[3];
  // edges of every change, for reads that see the state a few edges back
  longint change_edge[3][$];
  bit change_to[3][$];
  longint down_edge[$];
  longint counter_cleared;
  int down_events;
  int up_events;
  // irq LINE_DOWN as the irq output shows it, with the sample edges of the sets still to come
  bit irq_line_down;
  longint irq_set_edge[$];
  bit irq_unknown;
  longint irq_unsure_until;
  longint auto_write_edge;
  int auto_holds;

  function new(aw_cfg_model cfg, aw_evt_sink events);
    this.cfg = cfg;
    this.events = events;
    turns = new(TIMEOUT_RESET);
    reset();
  endfunction

  function void reset();
    turns.reset(TIMEOUT_RESET);
    for (int l = 0; l < 3; l++) begin
      state[l] = 0;
      change_edge[l].delete();
      change_to[l].delete();
    end
    down_edge.delete();
    counter_cleared = -1;
    irq_line_down = 0;
    irq_set_edge.delete();
    irq_unknown = 0;
    irq_unsure_until = 0;
    auto_write_edge = -100;
  endfunction

  function void release_at(longint e);
    turns.release_at(e);
  endfunction

  function void frame(int l, longint e);
    turns.frame(l, e, aw_time::ptp(e));
  endfunction

  function void timeout_write(bit [31:0] value, longint p);
    turns.timeout_write(value, p);
  endfunction

  function bit both_down_after_up();
    return !turns.up[0] && !turns.up[1] && (turns.was_up[0] || turns.was_up[1]);
  endfunction

  // Cause of a lines kill for a rearm written at edge e: 0 absent, 1 present, 2 undecided. The
  // specification gives no edge at which a rearm samples the lines, so a change of feed line A or B
  // within 3 edges of the write leaves the cause undecided.
  function int both_down(longint e);
    for (int l = 0; l < 2; l++)
      foreach (change_edge[l][i]) if (change_edge[l][i] >= e - 3 && change_edge[l][i] <= e + 3) return 2;
    return both_down_after_up();
  endfunction

  // STATUS[6:4] of a read completing at APB edge p
  function bit [2:0] status_bits(longint p);
    bit [2:0] v = 0;
    for (int l = 0; l < 3; l++)
      foreach (change_edge[l][i]) if (change_edge[l][i] <= p - 3) v[l] = change_to[l][i];
    return v;
  endfunction

  // counter 60 of a read completing at APB edge p
  function int down_count(longint p);
    int n = 0;
    foreach (down_edge[i]) if (down_edge[i] + 4 > counter_cleared && down_edge[i] + 4 <= p - 3) n++;
    return n;
  endfunction

  function void counter_clear(longint p);
    foreach (down_edge[i])
      if (down_edge[i] + 4 >= p - 1 && down_edge[i] + 4 <= p + 1)
        aw_report::fail("model", $sformatf("COUNTER_CLEAR at edge %0d meets a line-down count", p));
    counter_cleared = p;
  endfunction

  // IRQ_STATUS.LINE_DOWN cleared by a write at edge p, which the specification does not time
  // against a set in the same few edges
  function void irq_clear(longint p);
    longint keep[$];
    irq_unknown = 0;
    foreach (irq_set_edge[i]) begin
      longint set_at = irq_set_edge[i] - 2;
      if (set_at > p + 1) keep.push_back(irq_set_edge[i]);
      else if (set_at >= p - 1) irq_unknown = 1;
    end
    irq_set_edge = keep;
    irq_line_down = 0;
    if (p + 3 > irq_unsure_until) irq_unsure_until = p + 3;
  endfunction

  function bit irq_known();
    return !irq_unknown;
  endfunction

  function void step(longint e);
    int l;
    turns.time_at(e, aw_time::ptp(e));
    while (irq_set_edge.size() != 0 && irq_set_edge[0] <= e) begin
      void'(irq_set_edge.pop_front());
      irq_line_down = 1;
    end
    l = turns.decide(e);
    if (l < 0) return;
    state[l] = turns.up[l];
    change_edge[l].push_back(e);
    change_to[l].push_back(turns.up[l]);
    if (turns.up[l]) begin
      up_events++;
      events.add(8'h06, l, 32'h3, e + 3, e + 3);
      return;
    end
    down_events++;
    down_edge.push_back(e);
    events.add(8'h05, l, 32'h3, e + 3, e + 3);
    // IRQ_STATUS is set at e + 3 and the registered irq rises at e + 4, seen from the next sample
    irq_set_edge.push_back(e + 5);
    if (l < 2) auto_kill(e);
  endfunction

  function void kill_auto_write(bit [31:0] value, longint p);
    auto_write_edge = p;
    if (value[0] && both_down_after_up()) latch_lines(p);
  endfunction

  // the second feed line down at edge k, with KILL_AUTO[0] set
  function void auto_kill(longint k);
    if (kill == null || !both_down_after_up()) return;
    if (k - auto_write_edge <= 2)
      aw_report::fail("model", $sformatf("KILL_AUTO written at edge %0d, as feed lines A and B go down at %0d",
                                         auto_write_edge, k));
    if (cfg.kill_auto[0]) latch_lines(k);
  endfunction

  // The kill latches at k + 2 and covers decision points from k + 3. Its event is stamped ptp(k + 4),
  // one edge later for each kill event logged ahead of it, which the model bounds by the kill
  // events expected in the 16 edges before.
  function void latch_lines(longint k);
    int ahead = 0;
    if (kill.global_latched()) return;
    foreach (kill.mc_q[i])
      if (kill.mc_q[i].cause == AW_CAUSE_LINES && !kill.mc_q[i].seen)
        aw_report::fail("model", $sformatf("all-lines-down kill at edge %0d while an earlier one is still waiting",
                                           k + 2));
    foreach (events.q[i])
      if (events.q[i].code inside {8'h01, 8'h02, 8'h03, 8'h0A} && events.q[i].time_hi >= aw_time::ptp(k - 16)) ahead++;
    void'(kill.latch(0, 0, AW_CAUSE_LINES, k + 3, k + 3, k + 2, k + 2, k + 4, k + 4 + ahead));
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
  // edges at which each kill since the last reset may latch, for counter 56
  longint count_lo_edge[$];
  longint count_hi_edge[$];
  longint count_cleared;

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
    count_lo_edge.delete();
    count_hi_edge.delete();
    count_cleared = -1;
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
                           longint time_lo_edge, longint time_hi_edge, longint event_lo_edge = -1,
                           longint event_hi_edge = -1);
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
    m.time_lo_edge = time_lo_edge;
    m.time_hi_edge = time_hi_edge;
    mc_q.push_back(m);
    count_lo_edge.push_back(time_lo_edge);
    count_hi_edge.push_back(time_hi_edge);
    if (event_lo_edge < 0) begin
      event_lo_edge = time_lo_edge;
      event_hi_edge = time_hi_edge + aw_kill_evt_lag(scope);
    end
    events.add(8'h01, {8'(cause), 6'd0, scope, target}, (scope == 0) ? 32'hFF03_0000 : 32'hFF03_FFFF, event_lo_edge,
               event_hi_edge);
    if (events.enabled) m.evt = events.q[$];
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

  // Counter 56 of a read completing at APB edge p holds every kill latched by p - 8 and may hold those
  // latched up to p. A kill that may latch within 8 edges of a COUNTER_CLEAR is left undecided.
  function void latch_count(longint p, output int lo, output int hi);
    lo = 0;
    hi = 0;
    foreach (count_lo_edge[i]) begin
      bit cleared = count_cleared >= 0 && count_hi_edge[i] < count_cleared - 8;
      bit kept = count_cleared < 0 || count_lo_edge[i] > count_cleared + 8;
      if (cleared) continue;
      if (count_lo_edge[i] <= p) hi++;
      if (kept && count_hi_edge[i] <= p - 8) lo++;
    end
  endfunction

  // The kill time of a mass-cancel gives the edge at which its kill latched, and the kill event is stamped
  // from that edge to 4 edges later, or AW_INST_EVT_LAG_CYCLES for an instrument. Each event not yet read is
  // held to that span as well as its own.
  function void exact_event_stamps();
    foreach (mc_q[i]) begin
      aw_mc_exp m = mc_q[i];
      longint at = -1;
      longint unsigned lo;
      longint unsigned hi;
      if (!m.seen || m.evt == null || m.evt.seen) continue;
      for (longint e = m.time_lo_edge; e <= m.time_hi_edge && at < 0; e++)
        if (aw_time::ptp(e) == m.seen_time) at = e;
      if (at < 0) continue;
      lo = aw_time::lowest(at, at + aw_kill_evt_lag(m.scope));
      hi = aw_time::highest(at, at + aw_kill_evt_lag(m.scope));
      if (lo > m.evt.time_lo) m.evt.time_lo = lo;
      if (hi < m.evt.time_hi) m.evt.time_hi = hi;
      if (m.evt.time_lo > m.evt.time_hi)
        aw_report::fail("model", $sformatf("kill event of scope %0d target %0d has no stamp left by its kill time %0d",
                                           m.scope, m.target, m.seen_time));
    end
  endfunction

  function void apb_write(bit [15:0] addr, bit [31:0] data, longint p);
    if (addr == 16'h0200) begin
      clear_counts();
      count_cleared = p;
    end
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
          events.add(8'h02, data[17:0], 32'h3_FFFF, p, p + 2 + aw_kill_evt_lag(data[17:16]), 1);
          events.add(8'h03, data[17:0], 32'h3_FFFF, p, p + 2 + aw_kill_evt_lag(data[17:16]), 1);
        end else if (pend_present == 1 || now == 1 || !latched(key)) begin
          rearm_refused++;
          rearm_status = 2'b01;
          events.add(8'h03, data[17:0], 32'h3_FFFF, p, p + 2 + aw_kill_evt_lag(data[17:16]));
        end else begin
          rearm_accepted++;
          rearm_status = 2'b10;
          events.add(8'h02, data[17:0], 32'h3_FFFF, p, p + 2 + aw_kill_evt_lag(data[17:16]));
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
