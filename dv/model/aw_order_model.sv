localparam int AW_CAUSE_APB = 1;
localparam int AW_CAUSE_PIN0 = 2;
localparam int AW_CAUSE_PIN1 = 3;
localparam int AW_CAUSE_LINES = 4;
localparam int AW_CAUSE_RATE = 5;
localparam int AW_CAUSE_RESET = 6;
localparam longint AW_NEVER = 64'sh3FFF_FFFF_FFFF_FFFF;

localparam bit [7:0] AW_ACCEPT = 8'h00;
localparam bit [7:0] AW_MALFORMED = 8'h01;
localparam bit [7:0] AW_SESSION = 8'h02;
localparam bit [7:0] AW_KILLED = 8'h03;
localparam bit [7:0] AW_UNKNOWN = 8'h04;
localparam bit [7:0] AW_HALTED = 8'h05;
localparam bit [7:0] AW_QUOTE = 8'h06;
localparam bit [7:0] AW_EPOCH = 8'h07;
localparam bit [7:0] AW_STALE = 8'h08;
localparam bit [7:0] AW_COLLAR = 8'h09;
localparam bit [7:0] AW_MAX_QTY = 8'h0A;
localparam bit [7:0] AW_RATE = 8'h0B;
localparam bit [7:0] AW_EXPOSURE = 8'h0C;

class aw_time;
  static longint unsigned ps_base;
  // steps of ptp_time, in increasing edge order, each taking effect at its edge
  static longint step_edge[$];
  static longint step_ps[$];

  static function void add_step(longint e, longint ps);
    if (step_edge.size() != 0 && e <= step_edge[$]) $fatal(1, "ptp_time steps must be added in edge order");
    step_edge.push_back(e);
    step_ps.push_back(ps);
  endfunction

  // the step that takes effect at edge e, zero when there is none
  static function longint step_at(longint e);
    foreach (step_edge[i]) if (step_edge[i] == e) return step_ps[i];
    return 0;
  endfunction

  static function longint unsigned ptp(longint e);
    longint unsigned ps = ps_base + longint'(e) * 2560;
    foreach (step_edge[i]) if (step_edge[i] <= e) ps += longint'(step_ps[i]);
    return ps / 1000;
  endfunction

  // 1 when a step takes effect after edge lo and at or before edge hi
  static function bit stepped(longint lo, longint hi);
    foreach (step_edge[i]) if (step_edge[i] > lo && step_edge[i] <= hi) return 1;
    return 0;
  endfunction

  // lowest and highest ptp_time from edge lo to edge hi
  static function longint unsigned lowest(longint lo, longint hi);
    longint unsigned t = ptp(lo);
    foreach (step_edge[i]) if (step_edge[i] > lo && step_edge[i] <= hi && ptp(step_edge[i]) < t) t = ptp(step_edge[i]);
    return t;
  endfunction

  static function longint unsigned highest(longint lo, longint hi);
    longint unsigned t = ptp(hi);
    foreach (step_edge[i])
    if (step_edge[i] > lo && step_edge[i] <= hi && ptp(step_edge[i] - 1) > t) t = ptp(step_edge[i] - 1);
    return t;
  endfunction
endclass

class aw_report;
  static int errors;
  static int count[string];
  static int print_limit = 12;

  static function void fail(string category, string text);
    errors++;
    if (!count.exists(category)) count[category] = 0;
    count[category] += 1;
    if (count[category] <= print_limit) $error("%s: %s", category, text);
    else if (count[category] == print_limit + 1) $error("%s: further failures counted only", category);
  endfunction

  static function void measure(string name, longint value);
    $display("MEASURE %s %0d", name, value);
  endfunction

  static function void summary();
    foreach (count[c]) $display("FAILURES %s %0d", c, count[c]);
  endfunction
endclass

function automatic void aw_put(ref bit [7:0] b[], input int offset, input bit [63:0] value, input int size);
  for (int i = 0; i < size; i++) b[offset+i] = value[8*i+:8];
endfunction

function automatic bit [63:0] aw_get(const ref bit [7:0] b[], input int offset, input int size);
  bit [63:0] v = '0;
  for (int i = 0; i < size; i++) if (offset + i < b.size()) v[8*i+:8] = b[offset+i];
  return v;
endfunction

function automatic string aw_hex(const ref bit [7:0] b[]);
  string s = "";
  for (int i = 0; i < b.size(); i++) s = {s, $sformatf("%02x", b[i]), ((i % 8) == 7) ? " " : ""};
  return s;
endfunction

// register shadow, loaded at the APB edge that completes a write
class aw_cfg_model;
  int unsigned n_inst;
  int unsigned buf_cells;
  bit [31:0] irq_enable;
  bit [31:0] line_timeout;
  bit [31:0] gap_timer;
  bit [31:0] retry_timer;
  bit [31:0] pin_map[2];
  bit [31:0] kill_inst_sel;
  bit [31:0] inst_addr;
  bit [31:0] inst_cfg;
  bit [31:0] class_band[8];
  bit [31:0] max_qty[8];
  bit [31:0] class_thresh[8];
  bit [31:0] sess_map[64];
  bit [31:0] map_group[3][32];
  bit [31:0] map_port[3][32];
  bit [31:0] kill_auto;
  bit [63:0] limit[64];
  bit [31:0] limit_held;
  bit [31:0] rate[64];
  bit [31:0] rej_rate[64];
  bit [31:0] rtx[7];

  function new(int unsigned n_inst, int unsigned buf_cells);
    this.n_inst = n_inst;
    this.buf_cells = buf_cells;
    reset();
  endfunction

  function void reset();
    irq_enable = 0;
    line_timeout = 1000000;
    gap_timer = 20000;
    retry_timer = 250000;
    pin_map = '{0, 0};
    kill_inst_sel = 0;
    inst_addr = 0;
    inst_cfg = 0;
    for (int k = 0; k < 8; k++) begin
      class_band[k] = 0;
      max_qty[k] = 0;
      class_thresh[k] = 1000000;
    end
    for (int s = 0; s < 64; s++) sess_map[s] = 0;
    kill_auto  = 0;
    limit_held = 0;
    for (int c = 0; c < 64; c++) begin
      limit[c] = 0;
      rate[c] = 0;
      rej_rate[c] = 0;
    end
    foreach (rtx[i]) rtx[i] = 0;
    for (int r = 0; r < 3; r++)
    for (int c = 0; c < 32; c++) begin
      map_group[r][c] = 0;
      map_port[r][c]  = 0;
    end
  endfunction

  static function int log2(int unsigned v);
    int n = 0;
    while ((1 << n) < v) n++;
    return n;
  endfunction

  // mask of the documented bits of a read-write register, zero for any other register
  function bit [31:0] rw_mask(bit [15:0] a);
    case (a)
      16'h0014: return 32'h7;
      16'h0020, 16'h0024, 16'h0028: return 32'hFFFF_FFFF;
      16'h0048, 16'h004C: return 32'h3_FFFF;
      16'h0060, 16'h0080: return n_inst - 1;
      16'h0098: return 32'h71F;
      16'h006C: return 32'h1;
      16'h0900, 16'h0908, 16'h0910, 16'h0914, 16'h0918: return 32'hFFFF_FFFF;
      16'h0904, 16'h090C: return 32'hFFFF;
      default: ;
    endcase
    if (a >= 16'h2000 && a < 16'h2400 && a[3]) return 32'hFFFF_FFFF;
    if (a >= 16'h0400 && a < 16'h0480) begin
      if (a[3:0] == 4'h0) return 32'hFFFF;
      if (a[3:0] == 4'h4 || a[3:0] == 4'h8) return 32'hFFFF_FFFF;
    end
    if (a >= 16'h0800 && a < 16'h0900 && a[1:0] == 0) return 32'h8000_003F;
    if (a >= 16'h1000 && a < 16'h1300 && a[1:0] == 0) return a[2] ? 32'h8000_FFFF : 32'hFFFF_FFFF;
    return 0;
  endfunction

  function bit mapped(bit [15:0] a);
    if (a[1:0] != 0) return 0;
    if (a <= 16'h0014 || (a >= 16'h0020 && a <= 16'h002C)) return 1;
    if (a >= 16'h0040 && a <= 16'h0070) return 1;
    if (a >= 16'h0080 && a <= 16'h009C) return 1;
    if (a >= 16'h0100 && a <= 16'h01FC) return 1;
    if (a == 16'h0200) return 1;
    if (a >= 16'h0400 && a < 16'h0480 && a[3:0] != 4'hC) return 1;
    if (a >= 16'h0800 && a < 16'h0900) return 1;
    if (a >= 16'h1000 && a < 16'h1300) return 1;
    if (a >= 16'h0900 && a <= 16'h0918) return 1;
    if (a >= 16'h0A00 && a <= 16'h0A14) return 1;
    if (a >= 16'h2000 && a < 16'h2400) return 1;
    if (a >= 16'h3000 && a < 16'h3200) return 1;
    return 0;
  endfunction

  function void write(bit [15:0] a, bit [31:0] d);
    case (a)
      16'h0014: irq_enable = d & 32'h7;
      16'h0020: line_timeout = d;
      16'h0024: gap_timer = d;
      16'h0028: retry_timer = d;
      16'h0048: pin_map[0] = d & 32'h3_FFFF;
      16'h004C: pin_map[1] = d & 32'h3_FFFF;
      16'h0060: kill_inst_sel = d & (n_inst - 1);
      16'h0080: inst_addr = d & (n_inst - 1);
      16'h0098: inst_cfg = d & 32'h71F;
      16'h006C: kill_auto = d & 32'h1;
      default:  ;
    endcase
    if (a >= 16'h0900 && a <= 16'h0918) rtx[(a-16'h0900)>>2] = d & rw_mask(a);
    if (a >= 16'h2000 && a < 16'h2400) begin
      case (a[3:0])
        4'h0: limit_held = d;
        4'h4: limit[a[9:4]] = {d, limit_held};
        4'h8: rate[a[9:4]] = d;
        4'hC: rej_rate[a[9:4]] = d;
        default: ;
      endcase
    end
    if (a >= 16'h0400 && a < 16'h0480) begin
      if (a[3:0] == 4'h0) class_band[a[6:4]] = d & 32'hFFFF;
      if (a[3:0] == 4'h4) max_qty[a[6:4]] = d;
      if (a[3:0] == 4'h8) class_thresh[a[6:4]] = d;
    end
    if (a >= 16'h0800 && a < 16'h0900) sess_map[a[7:2]] = d & 32'h8000_003F;
    if (a >= 16'h1000 && a < 16'h1300) begin
      if (a[2]) map_port[a[9:8]][a[7:3]] = d & 32'h8000_FFFF;
      else map_group[a[9:8]][a[7:3]] = d;
    end
  endfunction
endclass

class aw_order_rec;
  int id;
  longint e0;
  bit [7:0] data[];
  int beats;
  bit keep_bad;
  bit [5:0] session;

  bit [7:0] kind;
  bit [31:0] inst;
  bit [63:0] coid;
  bit [31:0] price;
  bit [31:0] qty;
  bit malformed;

  longint unsigned t4;
  aw_entry ent;
  bit [3:0] chan_epoch;
  int dark;
  int gap_stale;
  longint gap_age;
  longint gap_thresh;
  // open time of the channel's holes and overflow mark at the sample point
  bit hole_any;
  longint unsigned hole_time;
  int killed;
  bit [5:0] client;
  bit sess_en;
  bit [63:0] notional;
  // outcomes decided before the rate check, and whether the order may reach it
  bit [7:0] pre_outcomes[$];
  bit reach;

  // possible outcomes, accept and reject reasons
  bit [7:0] outcomes[$];
  bit [7:0] me_msg[];
  bit [7:0] ses_msg[][];
  bit can_me;
  bit can_ses;
  int resolved;
  // passed over on one stream, so it must appear on the other
  bit skipped[2];
  int out_stream;
  longint out_edge;
endclass

// credit and rate state of one client under one set of assumed outcomes of undecided orders
class aw_credit_state;
  bit [63:0] expo;
  longint unsigned level;
  longint unsigned tick;
  bit tick_set;
  longint unsigned rej;
  longint unsigned rej_tick;
  bit rej_tick_set;
  int refused;
  bit [7:0] assumed[int];

  function aw_credit_state copy();
    aw_credit_state c = new();
    c.expo = expo;
    c.level = level;
    c.tick = tick;
    c.tick_set = tick_set;
    c.rej = rej;
    c.rej_tick = rej_tick;
    c.rej_tick_set = rej_tick_set;
    c.refused = refused;
    c.assumed = assumed;
    return c;
  endfunction
endclass

class aw_expo_point;
  longint at;
  bit [63:0] values[$];
endclass

// counter 61 as the model sees it from one edge on
class aw_refused_point;
  longint at;
  int lo;
  int hi;
endclass

// an execution report waiting for its apply edge
class aw_exe_rec;
  longint apply_edge;
  longint last_edge;
  bit malformed;
  bit [7:0] client_byte;
  bit [63:0] amount;
endclass

// an event the control unit must log, stamped in the window given
class aw_evt_exp;
  bit [7:0] code;
  bit [31:0] data;
  bit [31:0] data_mask = 32'hFFFF_FFFF;
  longint unsigned time_lo;
  longint unsigned time_hi;
  bit optional;
  bit seen;
endclass

// events the control unit must log; each source adds its own
class aw_evt_sink;
  aw_evt_exp q[$];
  bit enabled = 1;

  function void add(bit [7:0] code, bit [31:0] data, bit [31:0] mask, longint lo_edge, longint hi_edge,
                    bit optional = 0);
    aw_evt_exp e;
    if (!enabled) return;
    e = new();
    e.code = code;
    e.data = data;
    e.data_mask = mask;
    e.time_lo = aw_time::lowest(lo_edge, hi_edge);
    e.time_hi = aw_time::highest(lo_edge, hi_edge);
    e.optional = optional;
    q.push_back(e);
  endfunction
endclass

// exposure, token buckets and reject buckets of every client
class aw_credit_model;
  localparam int MAX_WORLDS = 16;
  localparam int REFUSED_LAG = 8;
  aw_cfg_model cfg;
  aw_kill_model kill;
  aw_credit_state worlds[64][$];
  aw_expo_point history[64][$];
  aw_exe_rec exe_q[$];
  aw_evt_sink events;
  int exe_applied;
  int exe_refused_malformed;
  int exe_refused_negative;
  int exe_refused_unsure;
  int malformed_base;
  aw_refused_point refused_hist[$];
  longint exe_edge;
  int rate_rejects;
  int expo_rejects;
  int rate_kills;
  int same_edge_hits;
  longint last_release_edge[64];

  function new(aw_cfg_model cfg, aw_kill_model kill);
    this.cfg = cfg;
    this.kill = kill;
    events = kill.events;
    reset();
  endfunction

  function void reset();
    exe_q.delete();
    exe_applied = 0;
    exe_refused_malformed = 0;
    exe_refused_negative = 0;
    exe_refused_unsure = 0;
    malformed_base = 0;
    for (int c = 0; c < 64; c++) begin
      aw_credit_state w = new();
      worlds[c].delete();
      worlds[c].push_back(w);
      history[c].delete();
      last_release_edge[c] = -100;
      note(c, 0);
    end
    refused_hist.delete();
    refused_note(0);
  endfunction

  function void note(int c, longint at);
    aw_expo_point p = new();
    p.at = at;
    foreach (worlds[c][i]) if (!(worlds[c][i].expo inside {p.values})) p.values.push_back(worlds[c][i].expo);
    history[c].push_back(p);
    while (history[c].size() > 2 && history[c][1].at < at - 64) void'(history[c].pop_front());
  endfunction

  // exposure values the block may hold for client c at some edge from lo to hi
  function void expo_between(int c, longint lo, longint hi, ref bit [63:0] vals[$]);
    vals.delete();
    for (int i = 0; i < history[c].size(); i++) begin
      bit live = history[c][i].at <= hi && (i + 1 == history[c].size() || history[c][i+1].at > lo);
      if (!live) continue;
      foreach (history[c][i].values[k]) vals.push_back(history[c][i].values[k]);
    end
  endfunction

  function bit sure(int c, output bit [63:0] expo);
    expo = worlds[c][0].expo;
    foreach (worlds[c][i]) if (worlds[c][i].expo != expo) return 0;
    return 1;
  endfunction

  // register writes at APB edge p
  function void apb_write(bit [15:0] a, bit [31:0] d);
    int c;
    if (a == 16'h0200) clear_refused();
    if (a < 16'h2000 || a >= 16'h2400) return;
    c = a[9:4];
    if (a[3:0] == 4'h8)
      foreach (worlds[c][i]) begin
        worlds[c][i].level = 256 * longint'(d[31:16]);
        worlds[c][i].tick_set = 0;
      end
    if (a[3:0] == 4'hC)
      foreach (worlds[c][i]) begin
        worlds[c][i].rej = 0;
        worlds[c][i].rej_tick_set = 0;
      end
  endfunction

  static function longint unsigned leaked(aw_credit_state w, bit [31:0] rr, longint unsigned u);
    longint unsigned drop;
    if (!w.rej_tick_set || u < w.rej_tick) return w.rej;
    drop = longint'(rr[15:0]) * ((u - w.rej_tick > 65535) ? 65535 : u - w.rej_tick);
    return (drop >= w.rej) ? 0 : w.rej - drop;
  endfunction

  // reject-rate cause of client c at an edge with time t: 0 absent, 1 present, 2 undecided
  function int rate_cause(int c, longint unsigned t);
    int present = 0;
    int absent = 0;
    bit [31:0] rr = cfg.rej_rate[c];
    foreach (worlds[c][i]) begin
      if (leaked(worlds[c][i], rr, t >> 20) > rr[31:16]) present++;
      else absent++;
    end
    return (present != 0 && absent != 0) ? 2 : (present != 0);
  endfunction

  // a reject that counts: leak, grow, and report whether the kill threshold is crossed
  function bit count_reject(aw_credit_state w, int c, longint unsigned t);
    bit [31:0] rr = cfg.rej_rate[c];
    longint unsigned u = t >> 20;
    w.rej = leaked(w, rr, u);
    w.rej_tick = u;
    w.rej_tick_set = 1;
    if (w.rej < 65536) w.rej++;
    return rr != 0 && w.rej > rr[31:16];
  endfunction

  // outcome of an order in one world; the world is updated
  function bit [7:0] judge(aw_credit_state w, aw_order_rec o, bit [7:0] pre, output bit trigger);
    bit [31:0] r = cfg.rate[o.client];
    trigger = 0;
    if (pre == 8'hFF) begin
      if (r != 0) begin
        longint unsigned k = o.t4 >> 10;
        longint unsigned cap = 256 * longint'(r[31:16]);
        if (w.tick_set && k >= w.tick) begin
          longint unsigned n = (k - w.tick > 65535) ? 65535 : k - w.tick;
          w.level += longint'(r[15:0]) * n;
          if (w.level > cap) w.level = cap;
        end
        w.tick = k;
        w.tick_set = 1;
        if (w.level < 256) pre = AW_RATE;
      end
      if (pre == 8'hFF && {1'b0, w.expo} + {1'b0, o.notional} > {1'b0, cfg.limit[o.client]}) pre = AW_EXPOSURE;
      if (pre == 8'hFF) begin
        if (r != 0) w.level -= 256;
        w.expo += o.notional;
        return AW_ACCEPT;
      end
    end
    if (pre != AW_ACCEPT && pre != AW_KILLED && o.sess_en) trigger = count_reject(w, o.client, o.t4);
    return pre;
  endfunction

  // every outcome the order may have; branches the client's worlds on undecided ones
  function void decide(aw_order_rec o, longint d);
    aw_credit_state next[$];
    int c = o.client;
    int triggers = 0;
    int quiet = 0;
    bit [7:0] found[$];
    bit [7:0] pres[$] = o.pre_outcomes;
    if (o.reach) pres.push_back(8'hFF);
    foreach (worlds[c][i]) begin
      foreach (pres[k]) begin
        aw_credit_state w = worlds[c][i].copy();
        bit trigger;
        bit [7:0] out = judge(w, o, pres[k], trigger);
        if (trigger) triggers++;
        else quiet++;
        w.assumed[o.id] = out;
        next.push_back(w);
        if (!(out inside {found})) found.push_back(out);
      end
    end
    if (found.size() == 1) foreach (next[i]) next[i].assumed.delete(o.id);
    worlds[c] = next;
    prune(c);
    if (triggers != 0 && quiet != 0)
      aw_report::fail("model", $sformatf("reject-rate kill of client %0d undecided at decision point %0d", c, d));
    if (triggers != 0 && quiet == 0) begin
      rate_kills++;
      void'(kill.latch(1, 16'(c), AW_CAUSE_RATE, d + 1, d + 8, d, d + 8));
    end
    if (AW_RATE inside {found}) rate_rejects++;
    if (AW_EXPOSURE inside {found}) expo_rejects++;
    if (last_release_edge[c] == d && o.reach) same_edge_hits++;
    o.outcomes = found;
    note(c, d);
  endfunction

  function void prune(int c);
    aw_credit_state keep[$];
    foreach (worlds[c][i]) begin
      bit dup = 0;
      foreach (keep[j])
      if (keep[j].expo == worlds[c][i].expo && keep[j].level == worlds[c][i].level &&
            keep[j].tick == worlds[c][i].tick && keep[j].tick_set == worlds[c][i].tick_set &&
            keep[j].rej == worlds[c][i].rej && keep[j].rej_tick == worlds[c][i].rej_tick &&
            keep[j].rej_tick_set == worlds[c][i].rej_tick_set && keep[j].refused == worlds[c][i].refused &&
            keep[j].assumed == worlds[c][i].assumed)
        dup = 1;
      if (!dup) keep.push_back(worlds[c][i]);
    end
    if (keep.size() > MAX_WORLDS) begin
      aw_report::fail("model", $sformatf("client %0d: more than %0d undecided credit states", c, MAX_WORLDS));
      keep = keep[0:MAX_WORLDS-1];
    end
    worlds[c] = keep;
  endfunction

  // the order's message was seen: outcome is the accept (0), a reject reason, or 8'hFF for any reject
  function void resolve(aw_order_rec o, bit [7:0] outcome);
    aw_credit_state keep[$];
    int c = o.client;
    foreach (worlds[c][i]) begin
      aw_credit_state w = worlds[c][i];
      if (w.assumed.exists(o.id)) begin
        bit [7:0] a = w.assumed[o.id];
        if (outcome == 8'hFF ? a == AW_ACCEPT : a != outcome) continue;
        if (outcome != 8'hFF) w.assumed.delete(o.id);
      end
      keep.push_back(w);
    end
    if (keep.size() == 0) return;
    worlds[c] = keep;
    prune(c);
  endfunction

  // execution reports
  function void exe_in(bit [7:0] b[], int beats, bit keep_bad, longint r);
    aw_exe_rec x = new();
    x.last_edge = r;
    x.apply_edge = r + 6;
    x.client_byte = (b.size() > 2) ? b[2] : 0;
    x.amount = aw_get(b, 8, 8);
    x.malformed = beats != 4 || keep_bad || b[0] != 8'h30 || b[1] != 8'd32 || b[2] > 63;
    for (int i = 3; i < 8; i++) if (b[i] != 0) x.malformed = 1;
    exe_q.push_back(x);
  endfunction

  function void exe_event(aw_exe_rec x, bit [7:0] reason, bit optional);
    events.add(8'h09, {16'd0, reason, 2'd0, x.client_byte[5:0]}, (reason == 1) ? 32'h0000_FF00 : 32'h0000_FF3F,
               x.last_edge, x.apply_edge + 4, optional);
  endfunction

  // releases applied at edge e, before the reservations of the same edge
  function void exe_step(longint e);
    exe_edge = e;
    while (exe_q.size() > 0 && exe_q[0].apply_edge <= e) begin
      aw_exe_rec x = exe_q.pop_front();
      int c = x.client_byte[5:0];
      int applied = 0;
      int refused = 0;
      if (x.malformed) begin
        exe_refused_malformed++;
        exe_event(x, 1, 0);
        continue;
      end
      foreach (worlds[c][i]) begin
        if (x.amount > worlds[c][i].expo) begin
          worlds[c][i].refused++;
          refused++;
        end else begin
          worlds[c][i].expo -= x.amount;
          applied++;
        end
      end
      if (refused != 0 && applied != 0) exe_refused_unsure++;
      else if (refused != 0) exe_refused_negative++;
      else exe_applied++;
      if (refused != 0) exe_event(x, 2, applied != 0);
      last_release_edge[c] = e;
      note(c, e);
    end
    refused_note(e);
  endfunction

  // COUNTER_CLEAR restarts counter 61. A report still waiting for its apply edge could be counted on
  // either side of the clear, so the tests clear only while no report is in flight.
  function void clear_refused();
    if (exe_q.size() != 0 || refused_hist[$].at > exe_edge - REFUSED_LAG)
      aw_report::fail("model", "COUNTER_CLEAR written while an execution report may still be counted");
    malformed_base = exe_refused_malformed;
    for (int c = 0; c < 64; c++) foreach (worlds[c][i]) worlds[c][i].refused = 0;
    refused_hist.delete();
    refused_note(exe_edge);
  endfunction

  function void refused_note(longint e);
    aw_refused_point p;
    int lo;
    int hi;
    refused_range(lo, hi);
    if (refused_hist.size() != 0 && refused_hist[$].lo == lo && refused_hist[$].hi == hi) return;
    p = new();
    p.at = e;
    p.lo = lo;
    p.hi = hi;
    refused_hist.push_back(p);
    while (refused_hist.size() > 2 && refused_hist[1].at < e - 4 * REFUSED_LAG) void'(refused_hist.pop_front());
  endfunction

  // The specification gives no latency from a report's apply edge to counter 61, so a read completing at
  // edge p may miss the refusals of the last REFUSED_LAG edges.
  function void refused_at_read(longint p, output int lo, output int hi);
    lo = refused_hist[0].lo;
    hi = refused_hist[0].hi;
    foreach (refused_hist[i]) begin
      if (refused_hist[i].at <= p - REFUSED_LAG) lo = refused_hist[i].lo;
      if (refused_hist[i].at <= p) hi = refused_hist[i].hi;
    end
  endfunction

  // refused reports counted in counter 61: the lowest and highest the worlds allow
  function void refused_range(output int lo, output int hi);
    lo = exe_refused_malformed - malformed_base;
    hi = exe_refused_malformed - malformed_base;
    for (int c = 0; c < 64; c++) begin
      int mn = 1 << 30;
      int mx = 0;
      foreach (worlds[c][i]) begin
        if (worlds[c][i].refused < mn) mn = worlds[c][i].refused;
        if (worlds[c][i].refused > mx) mx = worlds[c][i].refused;
      end
      lo += mn;
      hi += mx;
    end
  endfunction
endclass

class aw_order_model;
  aw_cfg_model cfg;
  aw_tbl_model tbl;
  aw_kill_model kill;
  aw_credit_model credit;
  int reason_count[16];
  int unsure_orders;
  // orders whose staleness the model could not decide; every test requires none
  int stale_unsure;

  function new(aw_cfg_model cfg, aw_tbl_model tbl, aw_kill_model kill);
    this.cfg = cfg;
    this.tbl = tbl;
    this.kill = kill;
    credit = new(cfg, kill);
  endfunction

  function void parse(aw_order_rec o);
    bit [7:0] kind = aw_get(o.data, 0, 1);
    o.kind = kind;
    o.inst = aw_get(o.data, 4, 4);
    o.coid = aw_get(o.data, 8, 8);
    o.price = aw_get(o.data, 24, 4);
    o.qty = aw_get(o.data, 28, 4);
    o.malformed = o.beats != 8 || o.keep_bad || kind < 1 || kind > 3 || o.data[1] != 64 || o.data[2] > 1 ||
        o.data[3] != 0 || o.inst >= cfg.n_inst || (kind != 2 && (o.price == 0 || o.qty == 0));
  endfunction

  // table and watchdog view at the sample point, taken after the records of the cycle ending at edge 5
  function void sample (aw_order_rec o);
    o.ent = tbl.get(o.malformed ? 0 : o.inst);
    o.chan_epoch = tbl.chan_epoch[o.ent.chan];
    o.dark = 0;
    o.gap_stale = 0;
    o.gap_age = -1;
    if (o.malformed || o.kind == 2 || !o.ent.configured) return;
    o.dark = tbl.watch.dark(o.ent.chan, o.e0 + 4, cfg.line_timeout);
    o.hole_any = tbl.watch.gap_open(o.ent.chan, o.hole_time);
  endfunction

  // A set-aside record counts from two edges before it is presented, so the gap part of the STALE
  // check is completed at the decision, once those records are in.
  function void gap_check(aw_order_rec o);
    longint unsigned open_time;
    longint unsigned thresh;
    if (o.malformed || o.kind == 2 || !o.ent.configured) return;
    thresh = cfg.class_thresh[o.ent.cls];
    if (thresh < 1000) thresh = 1000;
    if (tbl.watch.open_with_aside(o.ent.chan, o.e0 + 4, o.hole_any, o.hole_time, open_time) &&
        o.t4 >= open_time) begin
      o.gap_age = o.t4 - open_time;
      o.gap_thresh = thresh;
      if (o.t4 - open_time >= thresh) o.gap_stale = 1;
    end
  endfunction

  // each check 0 pass, 1 fail, 2 undecided
  function void decide(aw_order_rec o);
    int checks[13];
    bit [31:0] sess = cfg.sess_map[o.session];
    bit [5:0] client = sess[5:0];
    aw_entry e = o.ent;
    bit stop = 0;
    foreach (checks[i]) checks[i] = 0;
    gap_check(o);
    o.client   = client;
    o.sess_en  = sess[31];
    o.notional = (o.kind == 2) ? 64'd0 : 64'(o.price) * 64'(o.qty);
    o.killed   = kill.order_killed(client, e.chan, e.configured, o.inst, o.e0 + 12);
    checks[1]  = o.malformed;
    checks[2]  = !sess[31];
    checks[3]  = o.killed;
    if (o.kind != 2) begin
      checks[4]  = !e.configured;
      checks[5]  = e.halted;
      checks[6]  = !e.qvalid;
      checks[7]  = e.epoch != o.chan_epoch || e.stale;
      checks[8]  = (o.dark == 1 || o.gap_stale == 1) ? 1 : ((o.dark == 0 && o.gap_stale == 0) ? 0 : 2);
      checks[9]  = o.price < e.low || o.price > e.high;
      checks[10] = o.qty > cfg.max_qty[e.cls];
    end
    if (checks[8] == 2) stale_unsure++;
    o.pre_outcomes.delete();
    for (int i = 1; i <= 10 && !stop; i++) begin
      if (checks[i] == 0) continue;
      o.pre_outcomes.push_back(8'(i));
      if (checks[i] == 1) stop = 1;
    end
    o.reach = 0;
    if (!stop && o.kind == 2) o.pre_outcomes.push_back(AW_ACCEPT);
    else if (!stop) o.reach = 1;
    credit.decide(o, o.e0 + 12);
    if (o.outcomes.size() > 1) unsure_orders++;
    else reason_count[o.outcomes[0]] += 1;
    build(o, client);
  endfunction

  function void build(aw_order_rec o, bit [5:0] client);
    o.can_me  = 0;
    o.can_ses = 0;
    o.ses_msg = new[0];
    foreach (o.outcomes[i]) begin
      if (o.outcomes[i] == AW_ACCEPT) begin
        o.can_me = 1;
        o.me_msg = new[64];
        foreach (o.me_msg[j]) o.me_msg[j] = 0;
        for (int j = 0; j < 32; j++) o.me_msg[j] = o.data[j];
        o.me_msg[3]  = o.session;
        o.me_msg[32] = client;
        aw_put(o.me_msg, 40, o.t4, 8);
        aw_put(o.me_msg, 48, (o.kind == 2) ? 64'd0 : 64'(o.price) * 64'(o.qty), 8);
      end else begin
        bit [7:0] m[] = new[32];
        foreach (m[j]) m[j] = 0;
        m[0] = 8'h20;
        m[1] = 8'd32;
        m[2] = o.outcomes[i];
        m[3] = o.data[0];
        for (int j = 4; j < 16; j++) if (j < o.data.size()) m[j] = o.data[j];
        aw_put(m, 16, o.t4, 8);
        o.can_ses = 1;
        o.ses_msg = new[o.ses_msg.size() + 1] (o.ses_msg);
        o.ses_msg[o.ses_msg.size()-1] = m;
      end
    end
  endfunction
endclass
