// feed message fields, byte k of a message at bits 8k+7:8k
function automatic bit [7:0] aw_msg_type(bit [255:0] m);
  return m[7:0];
endfunction

function automatic bit [15:0] aw_msg_inst(bit [255:0] m);
  return m[31:16];
endfunction

function automatic bit [255:0] aw_make_msg(bit [7:0] kind, bit [15:0] inst, bit [7:0] status, bit [31:0] bid,
                                           bit [31:0] bid_qty, bit [31:0] ask, bit [31:0] ask_qty);
  bit [255:0] m = '0;
  m[7:0] = kind;
  m[15:8] = 8'd32;
  m[31:16] = inst;
  m[39:32] = status;
  m[95:64] = bid;
  m[127:96] = bid_qty;
  m[159:128] = ask;
  m[191:160] = ask_qty;
  return m;
endfunction

class aw_entry;
  bit configured;
  bit halted;
  bit qvalid;
  bit stale;
  bit [3:0] epoch;
  bit [4:0] chan;
  bit [2:0] cls;
  bit [31:0] bid;
  bit [31:0] ask;
  bit [31:0] low;
  bit [31:0] high;

  function aw_entry copy();
    aw_entry e = new();
    e.configured = configured;
    e.halted = halted;
    e.qvalid = qvalid;
    e.stale = stale;
    e.epoch = epoch;
    e.chan = chan;
    e.cls = cls;
    e.bid = bid;
    e.ask = ask;
    e.low = low;
    e.high = high;
    return e;
  endfunction

  function bit [159:0] bits();
    bit [159:0] b = '0;
    b[0] = configured;
    b[1] = halted;
    b[2] = qvalid;
    b[3] = stale;
    b[7:4] = epoch;
    b[12:8] = chan;
    b[15:13] = cls;
    b[63:32] = bid;
    b[95:64] = ask;
    b[127:96] = low;
    b[159:128] = high;
    return b;
  endfunction
endclass

class aw_commit_rec;
  longint edge_index;
  bit [4:0] chan;
  bit [63:0] seq;
  bit [3:0] epoch;
  bit [15:0] inst;
  bit [2:0] op;
  bit unknown;
  bit last;
endclass

// message contents of every packet sent, by channel and sequence
class aw_msg_store;
  bit [255:0] packets[longint unsigned][$];

  static function longint unsigned key(bit [4:0] chan, bit [63:0] seq);
    return {chan, seq[58:0]};
  endfunction

  function void put(bit [4:0] chan, bit [63:0] seq, bit [255:0] msgs[$]);
    packets[key(chan, seq)] = msgs;
  endfunction

  function bit get(bit [4:0] chan, bit [63:0] seq, int index, output bit [255:0] m);
    longint unsigned k = key(chan, seq);
    m = '0;
    if (!packets.exists(k)) return 0;
    if (index >= packets[k].size()) return 0;
    m = packets[k][index];
    return 1;
  endfunction
endclass

// a retransmission request seen on m_rtx
class aw_rtx_req;
  int chan;
  int count;
  bit [31:0] sess;
  bit [63:0] first;
  longint e;
endclass

class aw_hole;
  // declared a gap: recovery packets fill it, in order
  bit gap;
  longint lo;
  longint hi;
  longint unsigned reveal;
  longint reveal_edge;
  longint target;
  // found every watchdog record of its channel in use
  bit unrecorded;
endclass

// watchdog state per channel: line passes and open holes
class aw_chan_watch;
  // a frame's receiver result is known this many cycles after its last beat
  static int RX_LATENCY = 6;

  // last-beat edges of the frames that passed the receiver checks on feed line A or B
  longint passes[32][$];
  // the pass superseded last, to tell whether the channel was dark before the current one
  longint prior_pass[32];
  // orders sampled one cycle before, at and after a line-timeout crossing, and around a dark channel's
  // first visible pass
  int timeout_hits[3];
  int return_hits[3];
  // orders at a crossing where ptp_time minus the ingress time equals the line timeout exactly
  int timeout_exact;
  bit synced[32];
  longint highest[32];
  aw_hole open[32][$];
  aw_hole closing[32][$];
  // frames count only once the channel maps are programmed
  bit enabled;
  bit trace;
  bit [31:0] session[32];
  // overflow mark per channel, and what the block must have counted and logged
  bit mark_set[32];
  longint unsigned mark_time[32];
  longint mark_seq[32];
  int overflows;
  int resyncs;
  aw_evt_sink events;
  // set-aside time of each channel, from the records at the watchdog's hole event input
  aw_feed_pkg::aw_aside_watch aside;

  function new();
    aside = new();
    reset();
  endfunction

  function int records(int ch);
    int n = closing[ch].size();
    foreach (open[ch][i]) if (!open[ch][i].unrecorded) n++;
    return n;
  endfunction

  // the sequencer needs a 33rd hole record: the channel continues from the revealing packet
  function void hole_resync(int ch, longint seq);
    open[ch].delete();
    closing[ch].delete();
    mark_set[ch] = 0;
    highest[ch]  = seq;
    resyncs++;
  endfunction

  function void reset();
    enabled = 0;
    for (int c = 0; c < 32; c++) begin
      passes[c].delete();
      prior_pass[c] = -1;
      synced[c] = 0;
      highest[c] = 0;
      open[c].delete();
      closing[c].delete();
      mark_set[c] = 0;
    end
    overflows = 0;
    resyncs   = 0;
    aside.reset();
  endfunction

  // reveal time of the hole holding seq, zero when there is none
  function longint unsigned reveal_of(int ch, longint seq);
    foreach (open[ch][i]) if (seq >= open[ch][i].lo && seq <= open[ch][i].hi) return open[ch][i].reveal;
    foreach (closing[ch][i]) if (seq >= closing[ch][i].lo && seq <= closing[ch][i].hi) return closing[ch][i].reveal;
    return 0;
  endfunction

  // a resync the test knows has happened: the channel continues from e_new, and only holes below it go
  function void resync_at(int ch, longint e_new);
    aw_hole keep[$];
    foreach (open[ch][i]) if (open[ch][i].hi >= e_new) keep.push_back(open[ch][i]);
    open[ch] = keep;
    keep.delete();
    foreach (closing[ch][i]) if (closing[ch][i].hi >= e_new) keep.push_back(closing[ch][i]);
    closing[ch] = keep;
    if (mark_set[ch] && mark_seq[ch] < e_new) mark_set[ch] = 0;
    resyncs++;
  endfunction

  // earliest reveal edge of the open holes inside [lo, hi], or -1 when none is recorded
  function longint reveal_edge_in(int ch, longint lo, longint hi);
    longint at = -1;
    foreach (open[ch][i])
      if (open[ch][i].lo >= lo && open[ch][i].hi <= hi && (at < 0 || open[ch][i].reveal_edge < at))
        at = open[ch][i].reveal_edge;
    return at;
  endfunction

  // a request for [lo, hi] marks the holes in it as gaps
  function void declared(int ch, longint lo, longint hi);
    foreach (open[ch][i]) if (open[ch][i].lo >= lo && open[ch][i].hi <= hi) open[ch][i].gap = 1;
  endfunction

  // a recovery packet counts only as the next awaited sequence of a gap
  function void fill_in(int ch, longint seq, bit [31:0] sess, longint e);
    if (!enabled || !synced[ch] || sess != session[ch]) return;
    foreach (open[ch][i])
    if (open[ch][i].gap && open[ch][i].lo == seq) begin
      fill(ch, seq, e);
      return;
    end
  endfunction

  // a frame of channel ch with sequence seq took its last beat at edge e on line A or B
  function void frame_in(int ch, longint seq, bit [31:0] sess, longint e);
    aw_hole h;
    if (!enabled) return;
    if (!synced[ch] || sess != session[ch]) begin
      synced[ch]  = 1;
      session[ch] = sess;
      highest[ch] = seq;
      open[ch].delete();
      closing[ch].delete();
      mark_set[ch] = 0;
      return;
    end
    if (seq > highest[ch] + 1) begin
      if (open[ch].size() >= 32) begin
        hole_resync(ch, seq);
        return;
      end
      h = new();
      h.lo = highest[ch] + 1;
      h.hi = seq - 1;
      h.reveal = aw_time::ptp(e);
      h.reveal_edge = e;
      highest[ch] = seq;
      if (records(ch) >= 32) begin
        h.unrecorded = 1;
        if (!mark_set[ch]) mark_time[ch] = h.reveal;
        mark_set[ch] = 1;
        mark_seq[ch] = seq;
        overflows++;
        if (events != null) events.add(8'h0B, ch, 32'h1F, e, e + 64);
      end
      open[ch].push_back(h);
      return;
    end
    if (seq == highest[ch] + 1) begin
      highest[ch] = seq;
      return;
    end
    fill(ch, seq, e);
  endfunction

  // sequence seq of an open hole was delivered
  function void fill(int ch, longint seq, longint e);
    aw_hole h;
    for (int i = 0; i < open[ch].size(); i++) begin
      h = open[ch][i];
      if (seq < h.lo || seq > h.hi) continue;
      if (h.gap && seq != h.lo) break;
      if (h.lo == h.hi) begin
        if (h.gap && events != null) events.add(8'h08, ch, 32'h1F, e, e + 1000);
        h.target = (i + 1 < open[ch].size()) ? open[ch][i+1].lo - 1 : highest[ch];
        if (!h.unrecorded) closing[ch].push_back(h);
        open[ch].delete(i);
      end else if (seq == h.lo) begin
        h.lo++;
      end else if (seq == h.hi) begin
        h.hi--;
      end else begin
        aw_hole upper = new();
        upper.lo = seq + 1;
        upper.hi = h.hi;
        upper.reveal = h.reveal;
        upper.reveal_edge = h.reveal_edge;
        upper.unrecorded = h.unrecorded;
        upper.gap = h.gap;
        h.hi = seq - 1;
        open[ch].insert(i + 1, upper);
      end
      break;
    end
  endfunction

  function void commit(int ch, longint seq, longint e);
    for (int i = closing[ch].size() - 1; i >= 0; i--) if (seq >= closing[ch][i].target) closing[ch].delete(i);
    if (mark_set[ch] && seq >= mark_seq[ch]) mark_set[ch] = 0;
  endfunction

  // a frame of channel ch that passed the receiver checks of feed line A or B took its last beat at edge e
  function void line_pass(int ch, longint e);
    if (passes[ch].size() != 0 && passes[ch][$] == e) return;
    passes[ch].push_back(e);
  endfunction

  // The receiver's result is registered 6 edges after the last beat, so a sample point sees the pass from
  // the edge after that.
  static function longint seen_from(longint last_beat);
    return last_beat + RX_LATENCY + 1;
  endfunction

  // first edge at which a channel whose latest pass has ingress edge l reads dark
  static function longint dark_from(longint l, longint unsigned timeout_ns);
    longint c = l + longint'(timeout_ns) * 1000 / 2560 - 2;
    if (c < l) c = l;
    // a step of ptp_time can end the timeout early, so search back from the estimate
    if (aw_time::stepped(l, c) && aw_time::ptp(c) - aw_time::ptp(l) >= timeout_ns) begin
      longint lo = l;
      while (lo < c) begin
        longint mid = lo + (c - lo) / 2;
        if (aw_time::ptp(mid) - aw_time::ptp(l) >= timeout_ns) c = mid;
        else lo = mid + 1;
      end
      return c;
    end
    while (aw_time::ptp(c) - aw_time::ptp(l) < timeout_ns) c++;
    return c;
  endfunction

  // ingress edge of the latest pass of channel ch, -1 when there is none
  function longint last_pass(int ch);
    return (passes[ch].size() == 0) ? -1 : passes[ch][$];
  endfunction

  // 1 when channel ch is dark at sample edge s: no pass seen by then has an ingress time younger than the
  // line timeout
  function int dark(int ch, longint s, longint unsigned timeout_ns);
    longint l;
    longint c;
    bit is_dark;
    while (passes[ch].size() >= 2 && seen_from(passes[ch][1]) <= s) prior_pass[ch] = passes[ch].pop_front();
    if (passes[ch].size() == 0 || seen_from(passes[ch][0]) > s) begin
      if (passes[ch].size() != 0 && seen_from(passes[ch][0]) == s + 1) return_hits[0]++;
      return 1;
    end
    l = passes[ch][0];
    c = dark_from(l, timeout_ns);
    is_dark = aw_time::ptp(s) - aw_time::ptp(l) >= timeout_ns;
    if (s - c >= -1 && s - c <= 1) begin
      timeout_hits[s-c+1]++;
      if (s == c && aw_time::ptp(s) - aw_time::ptp(l) == timeout_ns) timeout_exact++;
      if (trace) $display("line timeout: chan %0d sample edge %0d, dark from edge %0d", ch, s, c);
    end
    if (is_dark && passes[ch].size() >= 2 && seen_from(passes[ch][1]) == s + 1) return_hits[0]++;
    if (!is_dark && s - seen_from(l) <= 1 &&
        (prior_pass[ch] < 0 || dark_from(prior_pass[ch], timeout_ns) < seen_from(l)))
      return_hits[s-seen_from(l)+1]++;
    return is_dark;
  endfunction

  // open time of the channel's oldest open hole
  function bit gap_open(int ch, output longint unsigned t);
    bit any = 0;
    t = '1;
    for (int i = 0; i < open[ch].size(); i++) begin
      if (open[ch][i].unrecorded) continue;
      any = 1;
      if (open[ch][i].reveal < t) t = open[ch][i].reveal;
    end
    if (mark_set[ch]) begin
      any = 1;
      if (mark_time[ch] < t) t = mark_time[ch];
    end
    for (int i = 0; i < closing[ch].size(); i++) begin
      any = 1;
      if (closing[ch][i].reveal < t) t = closing[ch][i].reveal;
    end
    return any;
  endfunction

  // open time of channel ch at sample point s, with the set-aside time added to the holes' time
  // taken at the sample point; called once the records up to s + AW_ASIDE_OPEN_LEAD are in
  function bit open_with_aside(int ch, longint s, bit hole_any, longint unsigned hole_time,
                               output longint unsigned t);
    longint unsigned since;
    t = hole_time;
    if (!aside.counts(ch, s, since)) return hole_any;
    if (!hole_any || since < t) t = since;
    return 1;
  endfunction
endclass

class aw_tbl_model;
  int unsigned n_inst;
  aw_entry entry[int unsigned];
  bit [3:0] chan_epoch[32];
  int rec_index[32];
  aw_msg_store store;
  aw_cfg_model cfg;
  aw_chan_watch watch;
  bit need_content = 1;
  int unsigned records;
  int unsigned writes;
  int unsigned unknowns;
  int unsigned epoch_changes;
  int unsigned heartbeat_unknown_differs;

  function new(int unsigned n_inst, aw_cfg_model cfg, aw_msg_store store);
    this.n_inst = n_inst;
    this.cfg = cfg;
    this.store = store;
    watch = new();
    reset();
  endfunction

  function void reset();
    entry.delete();
    for (int c = 0; c < 32; c++) begin
      chan_epoch[c] = 0;
      rec_index[c]  = 0;
    end
    watch.reset();
  endfunction

  function aw_entry get(int unsigned inst);
    aw_entry e;
    if (entry.exists(inst)) return entry[inst].copy();
    e = new();
    return e;
  endfunction

  function void configure(int unsigned inst, bit [4:0] chan, bit [2:0] cls);
    aw_entry e = new();
    if (inst >= n_inst) return;
    e.configured = 1;
    e.chan = chan;
    e.cls = cls;
    e.epoch = chan_epoch[chan];
    entry[inst] = e;
  endfunction

  function void remove(int unsigned inst);
    if (entry.exists(inst)) entry.delete(inst);
  endfunction

  function void apply(aw_commit_rec r);
    int k;
    bit [255:0] m;
    bit expect_unknown;
    aw_entry e;
    bit [32:0] sum;
    bit [31:0] mid;
    bit [63:0] product;
    bit [31:0] band;
    bit [32:0] top;

    records++;
    k = rec_index[r.chan];
    rec_index[r.chan] = r.last ? 0 : k + 1;
    watch.commit(r.chan, r.seq, r.edge_index);
    if (r.epoch != chan_epoch[r.chan]) begin
      epoch_changes++;
      chan_epoch[r.chan] = r.epoch;
    end
    if (r.op == 0) begin
      if (!r.last) aw_report::fail("commit", $sformatf("op NONE without last, chan %0d seq %0d", r.chan, r.seq));
      return;
    end
    if (!store.get(r.chan, r.seq, k, m)) begin
      if (need_content)
        aw_report::fail("commit", $sformatf("no sent message for chan %0d seq %0d index %0d", r.chan, r.seq, k));
      return;
    end
    if (aw_msg_type(m) != r.op || aw_msg_inst(m) != r.inst)
      aw_report::fail("commit", $sformatf(
                      "chan %0d seq %0d index %0d: record op %0d inst %0d, sent type %0d inst %0d",
                      r.chan,
                      r.seq,
                      k,
                      r.op,
                      r.inst,
                      aw_msg_type(
                          m
                      ),
                      aw_msg_inst(
                          m
                      )
                      ));
    expect_unknown = r.inst >= n_inst || !entry.exists(r.inst);
    if (!expect_unknown) expect_unknown = entry[r.inst].chan != r.chan;
    // a heartbeat writes nothing, so a difference in its unknown flag is only counted
    if (r.op == 4 && expect_unknown != r.unknown) heartbeat_unknown_differs++;
    else if (expect_unknown != r.unknown)
      aw_report::fail("commit", $sformatf(
                      "chan %0d seq %0d op %0d inst %0d: unknown flag %0d, expected %0d",
                      r.chan,
                      r.seq,
                      r.op,
                      r.inst,
                      r.unknown,
                      expect_unknown
                      ));
    if (expect_unknown) begin
      unknowns++;
      return;
    end
    e = entry[r.inst];
    if (r.op == 1 || r.op == 3) begin
      e.bid = m[95:64];
      e.ask = m[159:128];
      e.qvalid = m[95:64] != 0 && m[127:96] != 0 && m[159:128] != 0 && m[191:160] != 0 && m[95:64] < m[159:128];
      sum = {1'b0, e.bid} + {1'b0, e.ask};
      mid = sum[32:1];
      product = mid * cfg.class_band[e.cls][15:0];
      band = product[47:16];
      e.low = (mid > band) ? mid - band : 32'd0;
      top = {1'b0, mid} + {1'b0, band};
      e.high = top[32] ? 32'hFFFF_FFFF : top[31:0];
      e.epoch = r.epoch;
      e.stale = r.epoch != chan_epoch[r.chan];
      writes++;
    end
    // quote, status and snapshot all carry the trading status
    if (r.op == 1 || r.op == 2 || r.op == 3) e.halted = m[32];
    if (r.op == 2) writes++;
  endfunction
endclass
