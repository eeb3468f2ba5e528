localparam int AW_ME = 0;
localparam int AW_SES = 1;

class aw_scoreboard;
  aw_kill_model kill;
  aw_credit_model credit;
  aw_order_rec exp_q[2][$];
  bit synced[2];
  bit want_reset_mc;
  // outputs always ready: every message must start exactly 16 cycles after its order
  bit strict_latency = 1;
  longint last_done[2];
  longint lat_min = 1 << 30;
  longint lat_max = 0;
  int lat_count;
  int matched[2];
  int mass_cancels;
  int aborts[2];
  int cut_frames[2];
  int reason_seen[16];
  int unsure_resolved;
  longint kill_time_min = 1 << 30;
  longint kill_time_max = -(1 << 30);
  int kill_time_count;

  function new(aw_kill_model kill);
    this.kill = kill;
  endfunction

  function void reset();
    // orders in flight at a reset produce nothing
    for (int s = 0; s < 2; s++) begin
      exp_q[s].delete();
      synced[s] = 0;
      last_done[s] = -100;
    end
    want_reset_mc = 1;
  endfunction

  function void expect_order(aw_order_rec o);
    if (o.can_me) exp_q[AW_ME].push_back(o);
    if (o.can_ses) exp_q[AW_SES].push_back(o);
  endfunction

  static function bit same(const ref bit [7:0] a[], const ref bit [7:0] b[]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  static function bit is_abort_tail(aw_out_frame f);
    if (f.beats < 9) return 0;
    for (int b = f.beats - 9; b < f.beats; b++) if (f.keep[b] != 8'hFF) return 0;
    for (int i = (f.beats - 9) * 8; i < f.beats * 8; i++) if (f.data[i] != 8'hFF) return 0;
    return 1;
  endfunction

  function bit fits(aw_order_rec o, int s, aw_out_frame f);
    if (s == AW_ME) return o.can_me && same(o.me_msg, f.data);
    if (!o.can_ses) return 0;
    foreach (f.user[i]) if (f.user[i] != o.session) return 0;
    foreach (o.ses_msg[k]) if (same(o.ses_msg[k], f.data)) return 1;
    return 0;
  endfunction

  function string describe(aw_order_rec o);
    string s = $sformatf("order %0d (edge0 %0d, session %0d, type %0d, inst %0d, coid 0x%0x) outcomes", o.id, o.e0,
                         o.session, o.kind, o.inst, o.coid);
    foreach (o.outcomes[i]) s = {s, $sformatf(" %0d", o.outcomes[i])};
    if (o.gap_age >= 0) s = {s, $sformatf(", gap open for %0d ns", o.gap_age)};
    if (o.dark != 0) s = {s, $sformatf(", dark %0d", o.dark)};
    return s;
  endfunction

  function void frame(int s, aw_out_frame f);
    string name = (s == AW_ME) ? "m_me" : "m_ses";
    if (!synced[s]) begin
      if (!is_abort_tail(f)) begin
        aw_report::fail("abort", $sformatf("%s: first frame after reset (%0d beats) does not end with the abort frame",
                                           name, f.beats));
      end else begin
        aborts[s] += 1;
        if (f.beats > 9) cut_frames[s] += 1;
      end
      synced[s] = 1;
      last_done[s] = f.last_xfer;
      return;
    end
    if (f.beats == 9 && is_abort_tail(f)) begin
      aw_report::fail("abort", $sformatf("%s: abort frame without a reset at edge %0d", name, f.last_xfer));
      return;
    end
    if (f.beats != ((s == AW_ME) ? 8 : 4)) begin
      aw_report::fail("length", $sformatf("%s: frame of %0d beats at edge %0d", name, f.beats, f.last_xfer));
      last_done[s] = f.last_xfer;
      return;
    end
    foreach (f.keep[i])
      if (f.keep[i] != 8'hFF) aw_report::fail("keep", $sformatf("%s: tkeep 0x%02x at edge %0d", name, f.keep[i], f.last_xfer));
    if (s == AW_ME && f.data[0] == 8'h10) mass_cancel(f);
    else order_message(s, f);
    last_done[s] = f.last_xfer;
  endfunction

  function void mass_cancel(aw_out_frame f);
    bit [1:0] scope = f.data[2];
    bit [7:0] cause = f.data[3];
    bit [31:0] target = aw_get(f.data, 4, 4);
    longint unsigned t = aw_get(f.data, 8, 8);
    aw_mc_exp m = null;
    bit bad_format = f.data[1] != 64 || f.data[2] > 3;
    for (int i = 16; i < 64; i++) if (f.data[i] != 0) bad_format = 1;
    if (bad_format) aw_report::fail("masscancel", $sformatf("bad format: %s", aw_hex(f.data)));
    if (want_reset_mc && !(scope == 0 && cause == AW_CAUSE_RESET))
      aw_report::fail("masscancel", $sformatf("first message after the abort frame is not the reset mass-cancel: %s",
                                              aw_hex(f.data)));
    want_reset_mc = 0;
    foreach (kill.mc_q[i]) begin
      aw_mc_exp x = kill.mc_q[i];
      if (x.seen || x.scope != scope || x.cause != cause || x.target != target) continue;
      m = x;
      break;
    end
    if (m == null) begin
      aw_report::fail("masscancel", $sformatf("unexpected mass-cancel scope %0d cause %0d target %0d at edge %0d",
                                              scope, cause, target, f.last_xfer));
      return;
    end
    m.seen = 1;
    m.seen_time = t;
    mass_cancels++;
    kill.events.add(8'h0A, {14'd0, scope, target[15:0]}, (scope == 0) ? 32'h3_0000 : 32'h3_FFFF, f.first_valid - 8,
                    f.last_xfer + 4);
    if (cause == AW_CAUSE_APB) begin
      longint d = longint'(t) - longint'(m.time_lo);
      if (d < kill_time_min) kill_time_min = d;
      if (d > kill_time_max) kill_time_max = d;
      kill_time_count++;
    end
    if (t < m.time_lo || t > m.time_hi)
      aw_report::fail("masscancel", $sformatf("scope %0d cause %0d target %0d: kill time %0d outside %0d..%0d",
                                              scope, cause, target, t, m.time_lo, m.time_hi));
    for (int i = 0; i < exp_q[AW_ME].size(); i++) begin
      aw_order_rec o = exp_q[AW_ME][i];
      if (o.resolved == 0 && !o.can_ses && o.e0 + 12 < m.before_edge)
        aw_report::fail("placement", $sformatf("mass-cancel scope %0d target %0d (latch edge %0d) sent before %s",
                                               scope, target, m.before_edge, describe(o)));
    end
  endfunction

  function void order_message(int s, aw_out_frame f);
    string name = (s == AW_ME) ? "m_me" : "m_ses";
    int other = 1 - s;
    aw_order_rec o;
    int found = -1;
    if (s == AW_ME && want_reset_mc) begin
      aw_report::fail("masscancel", $sformatf("first message after the abort frame is not the reset mass-cancel: %s",
                                              aw_hex(f.data)));
      want_reset_mc = 0;
    end
    while (exp_q[s].size() > 0 && (exp_q[s][0].resolved != 0 || exp_q[s][0].skipped[s]))
      void'(exp_q[s].pop_front());
    for (int i = 0; i < exp_q[s].size() && i < 8; i++) begin
      o = exp_q[s][i];
      if (o.resolved != 0 || o.skipped[s]) continue;
      if (fits(o, s, f)) begin
        found = i;
        break;
      end
      if (!(o.can_me && o.can_ses)) break;
    end
    if (found < 0) begin
      mismatch(s, f);
      return;
    end
    for (int j = 0; j < found; j++) begin
      if (exp_q[s][j].resolved != 0 || exp_q[s][j].skipped[s]) continue;
      exp_q[s][j].skipped[s] = 1;
      credit.resolve(exp_q[s][j], (other == AW_ME) ? 8'h00 : 8'hFF);
    end
    o = exp_q[s][found];
    o.resolved = s + 1;
    credit.resolve(o, (s == AW_ME) ? 8'h00 : f.data[2]);
    if (o.outcomes.size() > 1) unsure_resolved++;
    reason_seen[f.data[0] == 8'h20 ? f.data[2] : 0] += 1;
    for (int j = 0; j <= found; j++) void'(exp_q[s].pop_front());
    matched[s] += 1;
    latency(s, o, f);
  endfunction

  // a message that fits no expectation: find its order by client order id to stay in step
  function void mismatch(int s, aw_out_frame f);
    string name = (s == AW_ME) ? "m_me" : "m_ses";
    bit [63:0] coid = aw_get(f.data, 8, 8);
    for (int q = 0; q < 2; q++) begin
      int k = (q == 0) ? s : 1 - s;
      int seen = 0;
      while (exp_q[k].size() > 0 && exp_q[k][0].resolved != 0) void'(exp_q[k].pop_front());
      for (int i = 0; i < exp_q[k].size() && seen < 64; i++) begin
        aw_order_rec o = exp_q[k][i];
        if (o.resolved != 0 || o.skipped[k]) continue;
        seen++;
        if (aw_get(o.data, 8, 8) != coid) continue;
        aw_report::fail((k == s) ? "content" : "outcome", $sformatf("%s at edge %0d for %s: seen %s", name,
                                                                     f.last_xfer, describe(o), aw_hex(f.data)));
        o.resolved = s + 1;
        if (k == s)
          for (int j = 0; j < i; j++) begin
            if (exp_q[s][j].can_me && exp_q[s][j].can_ses) begin
              exp_q[s][j].resolved = 1 - s + 1;
            end else begin
              aw_report::fail("lost", $sformatf("no message for %s before a later order's", describe(exp_q[s][j])));
              exp_q[s][j].resolved = -1;
            end
          end
        return;
      end
    end
    aw_report::fail("unexpected", $sformatf("%s at edge %0d: %s; next expected %s", name, f.last_xfer,
                                            aw_hex(f.data), (exp_q[s].size() > 0) ? describe(exp_q[s][0]) : "none"));
  endfunction

  function void latency(int s, aw_order_rec o, aw_out_frame f);
    longint due = o.e0 + 16;
    longint lat = f.first_xfer - o.e0;
    bit idle = last_done[s] < due;
    if (f.first_valid < due)
      aw_report::fail("latency", $sformatf("%s valid at edge %0d, before edge 16 of %s", (s == AW_ME) ? "m_me" : "m_ses",
                                           f.first_valid, describe(o)));
    if (strict_latency) begin
      if (lat != 16)
        aw_report::fail("latency", $sformatf("%s: first beat at edge %0d, latency %0d, %s", (s == AW_ME) ? "m_me" : "m_ses",
                                             f.first_xfer, lat, describe(o)));
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      lat_count++;
    end else if (idle) begin
      lat = f.first_valid - o.e0;
      if (f.first_valid != due || (f.ready_at_first && f.first_xfer != due))
        aw_report::fail("latency", $sformatf("%s idle before edge 16 but first beat valid at %0d, transferred at %0d, %s",
                                             (s == AW_ME) ? "m_me" : "m_ses", f.first_valid, f.first_xfer, describe(o)));
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      lat_count++;
    end
  endfunction

  // everything expected was seen; mass-cancels latched before edge 'settled' included
  function void final_check(longint settled);
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < exp_q[s].size(); i++)
        if (exp_q[s][i].resolved == 0 && !exp_q[s][i].skipped[s])
          aw_report::fail("lost", $sformatf("no message for %s", describe(exp_q[s][i])));
    foreach (kill.mc_q[i])
      if (!kill.mc_q[i].seen && kill.mc_q[i].latch_edge < settled)
        aw_report::fail("masscancel", $sformatf("missing mass-cancel scope %0d cause %0d target %0d latched at edge %0d",
                                                kill.mc_q[i].scope, kill.mc_q[i].cause, kill.mc_q[i].target,
                                                kill.mc_q[i].latch_edge));
  endfunction
endclass
