// receiver drop causes in check order
typedef enum int {
  AW_RX_PASS = 0,
  AW_RX_MAC = 1,
  AW_RX_KEEP = 2,
  AW_RX_LENGTH = 3,
  AW_RX_PROTO = 4,
  AW_RX_IP_CSUM = 5,
  AW_RX_UDP_CSUM = 6,
  AW_RX_NO_MAP = 7,
  AW_RX_CHAN = 8,
  AW_RX_HEADER = 9,
  AW_RX_MSG = 10,
  AW_RX_NO_CELL = 11
} aw_rx_cause_e;

localparam int AW_RX_CAUSES = 12;
localparam int AW_FEED_CHANNELS = 32;
localparam int AW_FEED_WINDOW = 1024;
localparam longint unsigned AW_FEED_SEQ_LAST = 64'hFFFF_FFFF_FFFF_FFFF;

// sequencer outcomes, as counted per line
localparam int AW_SEQ_APPLIED = 0;
localparam int AW_SEQ_HELD = 1;
localparam int AW_SEQ_DUPLICATE = 2;
localparam int AW_SEQ_JUMP = 3;
localparam int AW_SEQ_SESSION = 4;
localparam int AW_SEQ_RECOVERY = 5;
localparam int AW_SEQ_FILL = 6;
localparam int AW_SEQ_FIRST = 7;

function automatic string aw_rx_cause_name(int cause);
  case (cause)
    AW_RX_PASS: return "PASS";
    AW_RX_MAC: return "MAC";
    AW_RX_KEEP: return "KEEP";
    AW_RX_LENGTH: return "LENGTH";
    AW_RX_PROTO: return "PROTO";
    AW_RX_IP_CSUM: return "IP_CSUM";
    AW_RX_UDP_CSUM: return "UDP_CSUM";
    AW_RX_NO_MAP: return "NO_MAP";
    AW_RX_CHAN: return "CHAN";
    AW_RX_HEADER: return "HEADER";
    AW_RX_MSG: return "MSG";
    default: return "NO_CELL";
  endcase
endfunction

typedef class aw_feed_gap;

// one table operation on the commit interface
class aw_feed_rec;
  int chan;
  longint unsigned seq;
  bit [3:0] epoch;
  bit [15:0] inst;
  bit [2:0] op;
  bit unknown;
  bit last;
  // message byte 4, trading status of a quote, status or snapshot
  bit [7:0] status;
  // epoch advances still owed to the sweep when the packet was queued; the record may carry
  // any epoch from epoch - owed to epoch
  int owed;
  longint ingress;
  // may be dropped by a resync of its channel before it is applied
  bit optional;
  // the gap whose list carries the packet, if any
  aw_feed_gap gap;

  function string text();
    return $sformatf("chan %0d seq 0x%0h epoch %0d inst %0d op %0d unknown %0d last %0d", chan, seq, epoch, inst, op,
                     unknown, last);
  endfunction
endclass

// a packet that passed the receiver checks
class aw_feed_pkt;
  int line;
  int chan;
  bit [31:0] session;
  longint unsigned seq;
  int count;
  bit [7:0] type_q[$];
  bit [15:0] inst_q[$];
  bit [7:0] status_q[$];
  // ptp_time at the edge that took the last beat, ns
  longint ingress;
  // testbench cycle of that edge, and the first edge at which the arbiter may issue its descriptor
  longint beat_edge = -1;
  longint issue_edge = -1;
  longint issue_latest = -1;
endclass

class aw_feed_rx_model;
  bit [31:0] group[3][AW_FEED_CHANNELS];
  bit [15:0] port[3][AW_FEED_CHANNELS];
  bit enable[3][AW_FEED_CHANNELS];

  static function int be16(const ref bit [7:0] d[], input int at);
    return {d[at], d[at+1]};
  endfunction

  static function bit [15:0] sum16(bit [31:0] sum);
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return sum[15:0];
  endfunction

  // map of the network convention: line r, channel c at 239.100.r.c, port 30000 + c
  function void set_default_maps();
    for (int r = 0; r < 3; r++)
      for (int c = 0; c < AW_FEED_CHANNELS; c++) begin
        group[r][c] = {8'd239, 8'd100, 8'(r), 8'(c)};
        port[r][c] = 16'(30000 + c);
        enable[r][c] = 1;
      end
  endfunction

  // judges a frame by the receiver checks; bytes beyond the frame length are ignored
  function int judge(int line, const ref bit [7:0] d[], const ref bit [7:0] keep[], const ref bit user[],
                     output aw_feed_pkt p);
    int beats = keep.size();
    int len;
    int ip;
    int total;
    int udp_len;
    int hdr;
    int chan;
    int count;
    bit has_tag;
    bit [31:0] sum;
    bit [31:0] dst;
    bit [15:0] dport;
    p = null;

    foreach (user[b]) if (user[b]) return AW_RX_MAC;

    if (beats == 0) return AW_RX_KEEP;
    for (int b = 0; b < beats - 1; b++) if (keep[b] != 8'hFF) return AW_RX_KEEP;
    case (keep[beats-1])
      8'h01, 8'h03, 8'h07, 8'h0F, 8'h1F, 8'h3F, 8'h7F, 8'hFF: ;
      default: return AW_RX_KEEP;
    endcase
    len = 8 * (beats - 1) + $countones(keep[beats-1]);

    // length
    has_tag = len >= 14 && be16(d, 12) == 16'h8100;
    ip = has_tag ? 18 : 14;
    if (len < 60 || len > (has_tag ? 1518 : 1514)) return AW_RX_LENGTH;
    total = be16(d, ip + 2);
    if (total < 28 || len < ip + total) return AW_RX_LENGTH;
    // padding is allowed only up to the minimum frame, 60 bytes, or 64 bytes when a tag was inserted after it
    if (len > ip + total && len != 60 && !(has_tag && len == 64)) return AW_RX_LENGTH;
    udp_len = be16(d, ip + 24);
    if (udp_len != total - 20) return AW_RX_LENGTH;

    // protocol
    if (be16(d, has_tag ? 16 : 12) != 16'h0800) return AW_RX_PROTO;
    if (d[ip][7:4] != 4 || d[ip][3:0] != 5) return AW_RX_PROTO;
    if (d[ip+6][5] || {d[ip+6][4:0], d[ip+7]} != 0) return AW_RX_PROTO;
    if (d[ip+9] != 17) return AW_RX_PROTO;

    // checksums
    sum = 0;
    for (int i = 0; i < 20; i += 2) sum += be16(d, ip + i);
    if (sum16(sum) != 16'hFFFF) return AW_RX_IP_CSUM;
    if (be16(d, ip + 26) == 0) return AW_RX_UDP_CSUM;
    sum = 17 + udp_len;
    for (int i = 12; i < 20; i += 2) sum += be16(d, ip + i);
    for (int i = 0; i < udp_len; i += 2) sum += {d[ip+20+i], (i + 1 < udp_len) ? d[ip+21+i] : 8'h00};
    if (sum16(sum) != 16'hFFFF) return AW_RX_UDP_CSUM;

    // channel map
    dst = {d[ip+16], d[ip+17], d[ip+18], d[ip+19]};
    dport = 16'(be16(d, ip + 22));
    chan = -1;
    for (int c = 0; c < AW_FEED_CHANNELS; c++)
      if (chan < 0 && enable[line][c] && group[line][c] == dst && port[line][c] == dport) chan = c;
    if (chan < 0) return AW_RX_NO_MAP;

    // feed header
    hdr = ip + 28;
    if (d[hdr+1] != chan) return AW_RX_CHAN;
    count = {d[hdr+3], d[hdr+2]};
    if (d[hdr] != 1 || udp_len - 8 != 16 + 32 * count) return AW_RX_HEADER;

    // messages
    for (int k = 0; k < count; k++) begin
      int m = hdr + 16 + 32 * k;
      if (d[m] < 1 || d[m] > 4 || d[m+1] != 32) return AW_RX_MSG;
      if (d[m] >= 1 && d[m] <= 3 && d[m+4] > 1) return AW_RX_MSG;
    end

    p = new();
    p.line = line;
    p.chan = chan;
    p.count = count;
    p.session = {d[hdr+7], d[hdr+6], d[hdr+5], d[hdr+4]};
    p.seq = {d[hdr+15], d[hdr+14], d[hdr+13], d[hdr+12], d[hdr+11], d[hdr+10], d[hdr+9], d[hdr+8]};
    for (int k = 0; k < count; k++) begin
      int m = hdr + 16 + 32 * k;
      p.type_q.push_back(d[m]);
      p.inst_q.push_back({d[m+3], d[m+2]});
      p.status_q.push_back(d[m+4]);
    end
    return AW_RX_PASS;
  endfunction
endclass

// Line up and down decisions. Edges are numbered from the reset release (edge 1), and line l is
// decided at every edge k >= 3 with k mod 3 = l, from the frames whose last beat is at k - 10 or
// earlier and ptp_time at k - 3.
class aw_line_turns;
  localparam int TIME_KEEP = 8;
  longint first_edge;
  longint frame_edge[3][$];
  longint unsigned frame_time[3][$];
  bit has_frame[3];
  longint unsigned last_time[3];
  longint timeout_from[$];
  longint unsigned timeout_ns[$];
  longint time_edge[TIME_KEEP];
  longint unsigned time_value[TIME_KEEP];
  bit up[3];
  bit was_up[3];

  function new(longint unsigned timeout);
    reset(timeout);
  endfunction

  function void reset(longint unsigned timeout);
    first_edge = -1;
    for (int l = 0; l < 3; l++) begin
      frame_edge[l].delete();
      frame_time[l].delete();
      has_frame[l] = 0;
      up[l] = 0;
      was_up[l] = 0;
    end
    timeout_from = '{-1};
    timeout_ns = '{timeout};
    foreach (time_edge[i]) time_edge[i] = -1;
  endfunction

  function void release_at(longint e);
    first_edge = e;
  endfunction

  function longint turn(longint e);
    return e - first_edge + 1;
  endfunction

  function void frame(int l, longint e, longint unsigned ingress);
    frame_edge[l].push_back(e);
    frame_time[l].push_back(ingress);
  endfunction

  // a write completing at APB edge p is used from edge p + 2
  function void timeout_write(longint unsigned value, longint p);
    timeout_from.push_back(p + 2);
    timeout_ns.push_back(value);
  endfunction

  function void time_at(longint e, longint unsigned t);
    time_edge[e%TIME_KEEP]  = e;
    time_value[e%TIME_KEEP] = t;
  endfunction

  function longint unsigned time_of(longint e);
    if (e < 0 || time_edge[e%TIME_KEEP] != e) $fatal(1, "line model: no ptp_time kept for edge %0d", e);
    return time_value[e%TIME_KEEP];
  endfunction

  function longint unsigned timeout_for(longint e);
    while (timeout_from.size() > 1 && timeout_from[1] <= e) begin
      void'(timeout_from.pop_front());
      void'(timeout_ns.pop_front());
    end
    return timeout_ns[0];
  endfunction

  // the line decided at edge e when its state changes there, or -1
  function int decide(longint e);
    longint k = turn(e);
    int l;
    bit v;
    if (first_edge < 0 || k < 3) return -1;
    l = int'(k % 3);
    while (frame_edge[l].size() != 0 && frame_edge[l][0] <= e - 10) begin
      void'(frame_edge[l].pop_front());
      last_time[l] = frame_time[l].pop_front();
      has_frame[l] = 1;
    end
    // the age is an unsigned difference, so a step of ptp_time to before the frame ends the line
    v = has_frame[l] && time_of(e - 3) - last_time[l] < timeout_for(e);
    if (v == up[l]) return -1;
    up[l] = v;
    if (v) was_up[l] = 1;
    return l;
  endfunction
endclass

// sequencer constants of the specification
localparam int AW_FEED_GAP_SLOTS = 8;
localparam int AW_FEED_GAP_LISTS = 16;
localparam int AW_FEED_GAP_MAX = 4096;
localparam int AW_FEED_HOLE_RECORDS = 32;
localparam int AW_FEED_RETRY_MAX = 3;
localparam int AW_FEED_CLAIM_SUCCESSORS = 16;
localparam longint unsigned AW_FEED_RUN_MAX = 3072;
// advances allowed since the start of the last completed sweep pass
localparam int AW_FEED_EPOCH_BUDGET = 15;
localparam longint AW_FEED_PTP_GRACE_NS = 1000;
// a declared gap's first request waits until reveal + GAP_TIMER + this
localparam longint AW_FEED_DECLARE_SLACK_NS = 1000;
// how long a gap list may stay in use after its last record is committed or its gap is dropped
localparam longint AW_FEED_LIST_DRAIN_NS = 2000;

// how a gap left its slot, and an issue edge later than any other
localparam int AW_SLOT_COMPLETE = 0;
localparam int AW_SLOT_RESYNC = 1;
localparam int AW_SLOT_WATERMARK = 2;
localparam longint AW_SLOT_EDGE_LAST = 64'h7FFF_FFFF_FFFF_FFFF;
// A set-aside descriptor may wait up to 2W + 8(Q + A) + 224 cycles, so the descriptor of a channel that
// declared or resynced this recently may be issued late.
localparam longint AW_SLOT_ASIDE_EDGES = 512;

// resync causes as logged in event 0x04
localparam int AW_RSY_RETRIES = 1;
localparam int AW_RSY_GAP_LARGE = 2;
localparam int AW_RSY_NO_SLOT = 3;
localparam int AW_RSY_HOLES = 4;
localparam int AW_RSY_CLAIM = 5;
localparam int AW_RSY_WATERMARK = 6;
localparam int AW_RSY_BELOW_E = 7;

// event codes of the feed half
localparam bit [7:0] AW_EVT_RESYNC = 8'h04;
localparam bit [7:0] AW_EVT_LINE_DOWN = 8'h05;
localparam bit [7:0] AW_EVT_LINE_UP = 8'h06;
localparam bit [7:0] AW_EVT_GAP_DECLARED = 8'h07;
localparam bit [7:0] AW_EVT_GAP_CLOSED = 8'h08;

// a claim recorded by one feed line
class aw_feed_claim;
  int line;
  bit session_change;
  bit [31:0] session;
  longint unsigned seq;
  longint unsigned last;
  int successors;
  longint ingress;
  // the claiming line was level with E when the claim was made
  bit level;
  // the line has delivered every sequence from the claim up to run
  longint unsigned run;
  // lowest packet of the claim, at or below seq, from which the claim resyncs the channel
  longint unsigned lowest;
  // contradicted by the line's own packet: still standing and lending its run, but quiet, never
  // confirmed and never accepted alone
  bit contradicted;
endclass

// missing sequences lo to hi above E
class aw_feed_hole;
  longint unsigned lo;
  longint unsigned hi;
  longint reveal;
  int line;
endclass

// a declared gap in one of the gap slots
class aw_feed_gap;
  int id;
  int chan;
  bit [31:0] session;
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned next;
  longint declared;
  longint reveal;
  // declared by the ptp_time rule, which the block may act on a little later
  bit by_time;
  longint requested;
  // first beat of the latest request taken on m_rtx, -1 while it waits
  longint departed = -1;
  int requests;
  bit complete;
  bit cancelled;
  aw_feed_pkt fills[$];
  bit [3:0] fill_epoch[$];
  int released;
  // list bookkeeping: records not yet committed, and when the list left the apply order
  int pending;
  longint left_at = -1;
  // slot bookkeeping: declaration order, the slot reported by event 0x07, and the edge that freed it
  int order;
  int slot = -1;
  bit freed;
  int free_kind;
  longint free_from = -1;
  longint free_edge = -1;
  int resync_index = -1;
endclass

// a declaration by evidence that waits for the edges its slot count depends on
class aw_feed_park;
  aw_feed_pkt pkts[$];
  longint issue_edge;
  int order;
  int declared;
  bit fired;
endclass

// one declaration by evidence as the arbiter counts it
class aw_feed_slot_decision;
  int chan;
  longint issue_edge;
  int count;
  bit declared;
  // the observed free nearest to the edge from which it would count
  longint nearest_free = -1;
endclass

// a request frame the block owes on m_rtx
class aw_feed_request;
  int chan;
  bit [31:0] session;
  longint unsigned first;
  int count;
  longint due;
  bit retry;
  bit seen;
  // a retry whose gap completed within the timer slack after it was due may be left out
  bit optional;
  aw_feed_gap gap;

  function string text();
    return $sformatf("channel %0d session 0x%08h first 0x%0h count %0d%s due %0d ns", chan, session, first, count,
                     retry ? " (retry)" : "", due);
  endfunction
endclass

// one step of a channel's apply order: a queued packet or a gap
class aw_feed_item;
  aw_feed_pkt pkt;
  aw_feed_gap gap;
  bit [3:0] epoch;
  int owed;

  function longint unsigned first_seq();
    return pkt != null ? pkt.seq : gap.lo;
  endfunction
endclass

class aw_feed_event;
  bit [7:0] code;
  bit [31:0] data;
  longint at;
endclass

// sequencing state of one channel
class aw_feed_chan;
  int index;
  bit synced;
  longint unsigned expect_seq;
  bit [31:0] session;
  bit [3:0] epoch;
  int advances;
  // advances that wait for a sweep pass, and the ptp time of the first of them
  int owed;
  longint owed_since = -1;
  longint advanced_at = -1;
  longint unsigned highest;
  aw_feed_pkt held[longint unsigned];
  aw_feed_hole holes[$];
  aw_feed_item order[$];
  aw_feed_gap gaps[$];
  // by slot: 2 * session_change + line, so each line keeps a jump claim and a session claim apart
  aw_feed_claim claim[4];
  // highest current-session sequence below E + 1024 that each feed line delivered
  longint unsigned line_seq[2];
  bit line_seq_valid[2];
  longint below_since = -1;
  longint unsigned below_lowest;
  longint last_fill_ns = -1;
  longint timer_resync_ns = -1;
  aw_feed_park park;
  // last edge at which the model declared a gap or resynced the channel
  longint advance_edge = -1;
endclass

// Sequencing and gap recovery of the packets that passed the receivers, judged in ingress
// order. Timer rules act in tick(); the block may act on them up to timer_slack_ns later, and
// a packet of the channel judged inside that slack is counted as an undecided outcome.
class aw_feed_seq_model;
  aw_feed_chan ch[AW_FEED_CHANNELS];
  aw_feed_rec expected[AW_FEED_CHANNELS][$];
  // halted flag of each instrument after the last quote, status or snapshot committed to it
  bit halted[int];
  int n_inst = 16384;
  int n_configured = 0;
  // the instrument id of a heartbeat is judged like any other message's
  bit heartbeat_id_checked = 0;

  // registers
  longint gap_timer_ns = 20000;
  longint retry_timer_ns = 250000;
  longint line_timeout_ns = 1000000;
  longint timer_slack_ns = 1000;
  // how long after its ingress time the block may judge a packet
  longint judge_slack_ns = 100;

  // a watermark resync is taken from the record stream when the test allows it
  bit watermark_allowed = 0;
  // Advances beyond the budget wait for a sweep pass. The test must make every advance of the
  // channel within one pass, because the model does not know where passes start.
  bit epoch_budget = 0;

  // line state, decided at the edges the testbench reports
  aw_line_turns turns;
  bit line_up[3];
  longint line_down_edge[$];

  int slots_used;
  int next_gap_id;
  int next_order;
  // edges whose sequencer events have been observed, and the latest edge seen
  longint observed_edge = -1;
  longint now_edge = -1;
  aw_feed_park parks[$];
  aw_feed_slot_decision decisions[$];
  // descriptors per edge of their last beat, and the latest issue edge given out
  int intake_count[longint];
  longint intake_last = -1;
  longint timer_declared_ns = -1000000;
  // gap events observed per channel: gaps and slots not yet paired, and the edges of each kind
  aw_feed_gap unpaired_gaps[AW_FEED_CHANNELS][$];
  int unpaired_slots[AW_FEED_CHANNELS][$];
  longint declared_seen[AW_FEED_CHANNELS][$];
  longint closed_seen[AW_FEED_CHANNELS][$];
  longint resync_seen[AW_FEED_CHANNELS][$];
  int model_resyncs[AW_FEED_CHANNELS];
  int unsigned unpaired_closes;
  int unsigned parked;
  bit events_unknown;
  // ptp time of the rule or packet being judged
  longint now_ns;
  aw_feed_request requests[$];
  aw_feed_event events[$];
  aw_feed_gap all_gaps[$];

  // counts
  int unsigned applied;
  int unsigned records;
  int unsigned duplicates;
  int unsigned held_count;
  int unsigned jumps;
  int unsigned session_claims;
  int unsigned recovery_drops;
  int unsigned fills;
  int unsigned unknown_msgs;
  int unsigned table_msgs;
  int unsigned heartbeats;
  int unsigned outcome[3][8];
  int unsigned undecided[3];
  int unsigned resyncs;
  int unsigned resync_cause[8];
  int unsigned line_downs;
  int unsigned gaps_declared;
  int unsigned gaps_completed;
  int unsigned request_frames;
  int unsigned optional_requests;
  int unsigned withdrawn_requests;
  int unsigned evidence_declarations;
  int unsigned outside;
  int unsigned late_fill_max;
  int unsigned claims_accepted;
  int unsigned watermark_resyncs;
  int unsigned watermark_dropped;
  int unsigned gap_lists_max;
  int unsigned last_seq_drops;
  // packets of the other line's claim kind within 1,024 of it that did not confirm it
  int unsigned refused_confirms;
  // confirming packets dropped because they lay inside the claiming line's run
  int unsigned inside_run_drops;
  // resync point of each accepted claim, by channel, and the line of the packet that accepted it
  longint unsigned claim_points[AW_FEED_CHANNELS][$];
  int claim_lines[AW_FEED_CHANNELS][$];

  function new();
    reset();
  endfunction

  // state after a reset of the block: every channel unsynchronized at epoch 0, every line down
  function void reset();
    applied = 0;
    records = 0;
    duplicates = 0;
    held_count = 0;
    jumps = 0;
    session_claims = 0;
    recovery_drops = 0;
    fills = 0;
    unknown_msgs = 0;
    table_msgs = 0;
    heartbeats = 0;
    resyncs = 0;
    line_downs = 0;
    gaps_declared = 0;
    gaps_completed = 0;
    request_frames = 0;
    optional_requests = 0;
    withdrawn_requests = 0;
    evidence_declarations = 0;
    claims_accepted = 0;
    watermark_resyncs = 0;
    watermark_dropped = 0;
    gap_lists_max = 0;
    last_seq_drops = 0;
    refused_confirms = 0;
    inside_run_drops = 0;
    foreach (claim_points[c]) claim_points[c].delete();
    foreach (claim_lines[c]) claim_lines[c].delete();
    now_ns = 0;
    halted.delete();
    foreach (outcome[l, o]) outcome[l][o] = 0;
    foreach (undecided[l]) undecided[l] = 0;
    foreach (resync_cause[k]) resync_cause[k] = 0;
    for (int c = 0; c < AW_FEED_CHANNELS; c++) begin
      ch[c] = new();
      ch[c].index = c;
      expected[c].delete();
    end
    turns = new(line_timeout_ns);
    foreach (line_up[l]) line_up[l] = 0;
    line_down_edge.delete();
    slots_used = 0;
    slot_reset();
    requests.delete();
    events.delete();
    all_gaps.delete();
  endfunction

  function int held_total();
    int n = 0;
    foreach (ch[c]) n += ch[c].held.num();
    return n;
  endfunction

  function int open_gaps();
    int n = 0;
    foreach (all_gaps[i]) if (!all_gaps[i].complete && !all_gaps[i].cancelled) n++;
    return n;
  endfunction

  function bit is_unknown(int chan, bit [15:0] inst);
    return inst >= n_inst || inst >= n_configured || (inst % AW_FEED_CHANNELS) != chan;
  endfunction

  function void outside_model(string what);
    outside++;
    $error("feed model: stimulus outside the model: %s", what);
  endfunction

  function void log_event(bit [7:0] code, bit [31:0] data, longint now);
    aw_feed_event e = new();
    e.code = code;
    e.data = data;
    e.at = now;
    events.push_back(e);
    if (code == AW_EVT_RESYNC) begin
      model_resyncs[data[4:0]]++;
      ch[data[4:0]].advance_edge = now_edge;
    end
  endfunction

  // records of one packet, in the epoch it was queued with
  function void emit(aw_feed_pkt p, bit [3:0] epoch, aw_feed_gap g = null, int owed = 0);
    aw_feed_rec r;
    if (p.count == 0) begin
      r = new();
      r.chan = p.chan;
      r.seq = p.seq;
      r.epoch = epoch;
      r.owed = owed;
      r.ingress = p.ingress;
      r.op = 0;
      r.last = 1;
      r.gap = g;
      if (g != null) g.pending++;
      expected[p.chan].push_back(r);
      records++;
      return;
    end
    for (int k = 0; k < p.count; k++) begin
      r = new();
      r.chan = p.chan;
      r.seq = p.seq;
      r.epoch = epoch;
      r.owed = owed;
      r.ingress = p.ingress;
      r.inst = p.inst_q[k];
      r.status = k < p.status_q.size() ? p.status_q[k] : 8'd0;
      r.op = 3'(p.type_q[k]);
      r.unknown = is_unknown(p.chan, p.inst_q[k]) && (heartbeat_id_checked || r.op != 4);
      r.last = k == p.count - 1;
      r.gap = g;
      if (g != null) g.pending++;
      expected[p.chan].push_back(r);
      records++;
    end
  endfunction

  // a record left the expected stream, committed or cut by a resync
  function void record_done(aw_feed_rec r);
    if (r.gap != null && r.gap.pending > 0) r.gap.pending--;
  endfunction

  // moves the head of the apply order to the expected stream as far as no open gap blocks it
  function void release_order(aw_feed_chan st);
    while (st.order.size() != 0) begin
      aw_feed_item it = st.order[0];
      if (it.pkt != null) begin
        emit(it.pkt, it.epoch, null, it.owed);
        void'(st.order.pop_front());
        continue;
      end
      while (it.gap.released < it.gap.fills.size()) begin
        emit(it.gap.fills[it.gap.released], it.gap.fill_epoch[it.gap.released], it.gap);
        it.gap.released++;
      end
      if (!it.gap.complete) break;
      it.gap.left_at = now_ns;
      void'(st.order.pop_front());
    end
  endfunction

  function void queue(aw_feed_chan st, aw_feed_pkt p);
    aw_feed_item it = new();
    it.pkt = p;
    it.epoch = st.epoch;
    it.owed = st.owed;
    st.order.push_back(it);
    release_order(st);
  endfunction

  // E moves over every held successor, each queued in turn
  function void advance(aw_feed_chan st);
    while (st.held.exists(st.expect_seq)) begin
      queue(st, st.held[st.expect_seq]);
      st.held.delete(st.expect_seq);
      st.expect_seq++;
    end
  endfunction

  // the pending records of a channel may be cut short by a resync
  function void mark_optional(int chan);
    foreach (expected[chan][i]) expected[chan][i].optional = 1;
  endfunction

  function void resync(aw_feed_chan st, int cause, longint unsigned new_e, bit drop_held, longint now,
                       bit new_session = 0);
    st.advances++;
    if (epoch_budget && st.advances > AW_FEED_EPOCH_BUDGET) begin
      st.owed++;
      if (st.owed_since < 0) st.owed_since = now;
    end else if (!epoch_budget && st.advances >= AW_FEED_EPOCH_BUDGET)
      outside_model($sformatf("channel %0d: %0d resyncs, the epoch may wait for a sweep pass (DR-02)", st.index,
                              st.advances));
    st.epoch++;
    resyncs++;
    resync_cause[cause]++;
    log_event(AW_EVT_RESYNC, {16'd0, 8'(cause), 3'd0, 5'(st.index)}, now);
    foreach (st.gaps[i])
      if (!st.gaps[i].complete && !st.gaps[i].cancelled) begin
        withdraw_first(st.gaps[i], now);
        st.gaps[i].cancelled = 1;
        free_slot(st.gaps[i], AW_SLOT_RESYNC);
      end
    foreach (st.order[i]) if (st.order[i].gap != null) st.order[i].gap.left_at = now;
    st.gaps.delete();
    st.order.delete();
    mark_optional(st.index);
    // The arbiter's own resyncs clear the jump claims, and those of gap recovery and the watermark
    // change no claim. The session claims are cleared only by the resync that changes the session,
    // because the new-session packets they dropped are still owed.
    if (cause == AW_RSY_CLAIM || cause == AW_RSY_HOLES || cause == AW_RSY_GAP_LARGE || cause == AW_RSY_BELOW_E) begin
      st.claim[0] = null;
      st.claim[1] = null;
    end
    if (new_session) begin
      st.claim[2] = null;
      st.claim[3] = null;
    end
    st.line_seq_valid[0] = 0;
    st.line_seq_valid[1] = 0;
    st.below_since = -1;
    st.expect_seq = new_e;
    if (drop_held) begin
      st.held.delete();
      st.holes.delete();
      st.highest = new_e - 1;
    end else begin
      while (st.holes.size() != 0 && st.holes[0].hi < new_e) void'(st.holes.pop_front());
      if (st.holes.size() != 0 && st.holes[0].lo < new_e) st.holes[0].lo = new_e;
      if (st.highest < new_e - 1) st.highest = new_e - 1;
    end
  endfunction

  // a retry leaves when it is due; the first request waits for reveal + GAP_TIMER + 1 us
  function aw_feed_request request(aw_feed_gap g, longint due, bit retry);
    aw_feed_request q = new();
    q.chan = g.chan;
    q.session = g.session;
    q.first = g.next;
    q.count = int'(g.hi - g.next + 1);
    q.due = due;
    q.retry = retry;
    q.gap = g;
    g.requested = due;
    g.departed = -1;
    g.requests++;
    request_frames++;
    requests.push_back(q);
    return q;
  endfunction

  // The first request of a gap that completes or is cancelled before it is due is never sent. One
  // due within the judge slack of that moment may go either way.
  function void withdraw_first(aw_feed_gap g, longint now);
    for (int i = requests.size() - 1; i >= 0; i--) begin
      aw_feed_request q = requests[i];
      if (q.gap != g || q.retry || q.seen) continue;
      if (now + judge_slack_ns < q.due) begin
        requests.delete(i);
        request_frames--;
        withdrawn_requests++;
      end else if (now <= q.due + timer_slack_ns && !q.optional) begin
        q.optional = 1;
        optional_requests++;
      end
    end
  endfunction

  // arbiter's count of free gap slots
  function void slot_reset();
    next_order = 0;
    observed_edge = -1;
    now_edge = -1;
    parks.delete();
    decisions.delete();
    intake_count.delete();
    intake_last = -1;
    timer_declared_ns = -1000000;
    foreach (unpaired_gaps[c]) begin
      unpaired_gaps[c].delete();
      unpaired_slots[c].delete();
      declared_seen[c].delete();
      closed_seen[c].delete();
      resync_seen[c].delete();
      model_resyncs[c] = 0;
    end
    unpaired_closes = 0;
    parked = 0;
    events_unknown = 0;
  endfunction

  function void free_slot(aw_feed_gap g, int kind);
    slots_used--;
    g.freed = 1;
    g.free_kind = kind;
    g.free_from = now_edge;
    if (kind == AW_SLOT_RESYNC) g.resync_index = model_resyncs[g.chan] - 1;
    if (kind == AW_SLOT_WATERMARK) g.resync_index = model_resyncs[g.chan];
  endfunction

  static function longint odd_from(longint e);
    return e % 2 == 1 ? e : e + 1;
  endfunction

  // The arbiter issues at odd edges only, one descriptor every two edges at most. The model takes the frames
  // of one edge in line order, but the intake may take them in another order, so the latest issue edge
  // allows for every frame of the same edge.
  function void intake(aw_feed_pkt p);
    longint b;
    longint first;
    longint old;
    if (p.issue_edge >= 0) return;
    if (p.beat_edge < 0) $fatal(1, "feed model: channel %0d sequence 0x%0h judged without its edge", p.chan, p.seq);
    b = turns.turn(p.beat_edge);
    first = odd_from(b + 8);
    p.issue_edge = first;
    if (intake_last + 2 > first) first = intake_last + 2;
    intake_last = first;
    p.issue_latest = first + 2 * (intake_count.exists(b) ? intake_count[b] - 1 : 0);
    while (intake_count.first(old) && old < b - 64) intake_count.delete(old);
  endfunction

  // 1 when gap g's slot counts for a descriptor issued at edge j, 0 when it does not, -1 while undecided
  function int slot_counted(aw_feed_gap g, longint j);
    longint bound;
    if (!g.freed) return 0;
    if (g.free_edge >= 0) return g.free_edge + 3 <= j;
    if (j == AW_SLOT_EDGE_LAST) return 1;
    if (g.free_kind == AW_SLOT_COMPLETE) begin
      if (j - 3 < g.free_from || (!events_unknown && observed_edge >= j - 3)) return 0;
      return -1;
    end
    // a resync frees its slots by R - 1, and the model learns of a watermark resync only after it
    bound = -1;
    if (g.resync_index >= 0 && g.resync_index < resync_seen[g.chan].size()) bound = resync_seen[g.chan][g.resync_index] - 1;
    if (bound >= 0 && bound + 3 <= j) return 1;
    if (g.free_kind == AW_SLOT_RESYNC && j - 3 < g.free_from) return 0;
    return -1;
  endfunction

  // free slots less the declarations not yet taken, for a descriptor issued at edge j after the
  // declarations ordered before 'order'; lowest and highest while some frees are undecided
  function void slot_count(longint j, int order, output int lowest, output int highest, output longint nearest);
    lowest = AW_FEED_GAP_SLOTS;
    highest = AW_FEED_GAP_SLOTS;
    nearest = -1;
    foreach (all_gaps[i]) begin
      aw_feed_gap g = all_gaps[i];
      int counted;
      if (g.order >= order) continue;
      counted = slot_counted(g, j);
      if (counted == 0) begin
        lowest--;
        highest--;
      end else if (counted < 0) lowest--;
      if (g.free_edge >= 0 && j != AW_SLOT_EDGE_LAST &&
          (nearest < 0 || (g.free_edge + 3 - j) * (g.free_edge + 3 - j) < (nearest + 3 - j) * (nearest + 3 - j)))
        nearest = g.free_edge;
    end
  endfunction

  // Verdict on a declaration by evidence: 1 declare, 0 leave the hole to the timer rules, -1 wait until
  // the events of the edges the count depends on have been observed.
  function int slot_verdict(aw_feed_chan st, aw_feed_pkt p, aw_feed_park resumed);
    int order = resumed != null ? resumed.order + resumed.declared : next_order;
    int lowest;
    int highest;
    int late_lowest;
    int late_highest;
    longint nearest;
    longint ignored;
    bit verdict;
    bit unbounded = 0;
    aw_feed_slot_decision d;
    if (resumed == null && parks.size() != 0) return -1;
    slot_count(p.issue_latest, order, late_lowest, late_highest, ignored);
    slot_count(p.issue_edge, order, lowest, highest, nearest);
    if ((lowest <= 0 && highest > 0) || (late_lowest <= 0 && late_highest > 0)) begin
      if (resumed == null) return -1;
      outside_model($sformatf("channel %0d: a declaration by evidence at edge %0d counts a slot freed at an edge not observed",
                              st.index, p.issue_edge));
    end
    verdict = lowest > 0;
    if ((late_lowest > 0) != verdict)
      outside_model($sformatf("channel %0d: a declaration by evidence at edge %0d or, behind a frame of the same edge, at %0d finds a slot only at the later edge",
                              st.index, p.issue_edge, p.issue_latest));

    // a set-aside descriptor or a timer declaration at its edge can delay the descriptor without a stated bound
    if (st.advance_edge >= 0 && st.advance_edge < turns.turn(p.beat_edge) &&
        turns.turn(p.beat_edge) - st.advance_edge < AW_SLOT_ASIDE_EDGES)
      unbounded = 1;
    if (p.ingress - timer_declared_ns <= timer_slack_ns) unbounded = 1;
    if (unbounded) begin
      slot_count(AW_SLOT_EDGE_LAST, order, late_lowest, late_highest, ignored);
      if ((late_lowest > 0) != verdict)
        outside_model($sformatf("channel %0d: a declaration by evidence whose descriptor may be issued after edge %0d finds a slot only then",
                                st.index, p.issue_edge));
    end

    d = new();
    d.chan = st.index;
    d.issue_edge = p.issue_edge;
    d.count = lowest;
    d.declared = verdict;
    d.nearest_free = nearest;
    decisions.push_back(d);
    return verdict;
  endfunction

  // the channel's judging waits until the slot count of its descriptor is known
  function void park(aw_feed_chan st, aw_feed_pkt p, bit fired);
    aw_feed_park k = new();
    k.pkts.push_back(p);
    k.issue_edge = p.issue_latest;
    k.order = next_order;
    k.fired = fired;
    next_order += 64;
    st.park = k;
    parks.push_back(k);
    parked++;
  endfunction

  // Parks are released in order once the events up to three edges before their descriptor's issue edge
  // have been observed. The packets of the channel that came meanwhile are judged after the first.
  function void release_parks();
    while (parks.size() != 0 && observed_edge >= parks[0].issue_edge - 3) begin
      aw_feed_park k = parks.pop_front();
      aw_feed_pkt p = k.pkts.pop_front();
      aw_feed_chan st = ch[p.chan];
      longint saved = now_ns;
      st.park = null;
      now_ns = p.ingress;
      void'(declare_by_evidence(st, p, k));
      classify(st, p);
      for (int i = 0; i < k.pkts.size();) begin
        int same = i;
        while (same < k.pkts.size() && k.pkts[same].ingress == k.pkts[i].ingress) same++;
        for (int n = i; n < same; n++) declare_by_other(k.pkts[n]);
        for (int n = i; n < same; n++) packet(k.pkts[n]);
        i = same;
      end
      now_ns = saved;
    end
  endfunction

  // A timer declaration shortly after a slot frees may find no slot in the block. The spec gives no edge
  // for it, so the case is reported when the count depends on it.
  function void timer_slot_check(aw_feed_chan st, longint now);
    int lowest;
    int highest;
    longint nearest;
    timer_declared_ns = now;
    if (slots_used >= AW_FEED_GAP_SLOTS) return;
    slot_count(now_edge + 1, next_order, lowest, highest, nearest);
    if (lowest <= 0)
      outside_model($sformatf("channel %0d: a declaration by time at edge %0d shortly after a gap slot was freed",
                              st.index, now_edge));
  endfunction

  // sequencer events as presented on the observation nets in the cycle after edge e - 1
  function void observe(longint e, logic [2:0] valid, logic [23:0] code, logic [95:0] data);
    longint x = turns.turn(e) - 1;
    observed_edge = x;
    // a netlist without the nets: no free is ever known
    if ($isunknown(valid)) begin
      events_unknown = 1;
      return;
    end
    for (int b = 0; b < 3; b++) begin
      bit [7:0] c = code[8*b+:8];
      bit [31:0] v = data[32*b+:32];
      int chan = int'(v[4:0]);
      if (!valid[b]) continue;
      if (c == AW_EVT_RESYNC) resync_seen[chan].push_back(x);
      if (b != 2) continue;
      if (c == AW_EVT_GAP_DECLARED) begin
        declared_seen[chan].push_back(x);
        unpaired_slots[chan].push_back(int'(v[10:8]));
        pair_slots(chan);
      end else if (c == AW_EVT_GAP_CLOSED) begin
        bit found = 0;
        closed_seen[chan].push_back(x);
        // the latest gap of that slot, because a cancelled gap may leave no event
        for (int i = all_gaps.size() - 1; i >= 0 && !found; i--)
          if (all_gaps[i].chan == chan && all_gaps[i].slot == int'(v[10:8])) begin
            if (all_gaps[i].free_edge < 0) all_gaps[i].free_edge = x;
            found = 1;
          end
        if (!found) unpaired_closes++;
      end
    end
  endfunction

  function void pair_slots(int chan);
    while (unpaired_gaps[chan].size() != 0 && unpaired_slots[chan].size() != 0) begin
      aw_feed_gap g = unpaired_gaps[chan].pop_front();
      g.slot = unpaired_slots[chan].pop_front();
    end
  endfunction

  // the hole at E becomes a gap, or the channel resyncs past it
  function void declare(aw_feed_chan st, longint now, bit by_time);
    aw_feed_hole h = st.holes.pop_front();
    longint unsigned count = h.hi - h.lo + 1;
    if (count > AW_FEED_GAP_MAX) begin
      resync(st, AW_RSY_GAP_LARGE, h.hi + 1, 0, now);
    end else if (slots_used >= AW_FEED_GAP_SLOTS || !gap_list_idle(st, now)) begin
      resync(st, AW_RSY_NO_SLOT, h.hi + 1, 0, now);
    end else begin
      aw_feed_gap g = new();
      aw_feed_item it = new();
      g.id = next_gap_id++;
      g.chan = st.index;
      g.session = st.session;
      g.lo = h.lo;
      g.hi = h.hi;
      g.next = h.lo;
      g.declared = now;
      g.reveal = h.reveal;
      g.by_time = by_time;
      g.order = next_order++;
      unpaired_gaps[st.index].push_back(g);
      pair_slots(st.index);
      st.advance_edge = now_edge;
      slots_used++;
      gaps_declared++;
      st.gaps.push_back(g);
      all_gaps.push_back(g);
      log_event(AW_EVT_GAP_DECLARED, {27'd0, 5'(st.index)}, now);
      begin
        longint due = h.reveal + gap_timer_ns + AW_FEED_DECLARE_SLACK_NS;
        void'(request(g, due > now ? due : now, 0));
      end
      it.gap = g;
      it.epoch = st.epoch;
      st.order.push_back(it);
      st.expect_seq = h.hi + 1;
    end
    advance(st);
    release_order(st);
  endfunction

  // A slot is free only while the buffer also has an idle gap list. A list is surely in use while
  // its gap is in an apply order (open, or done behind an earlier gap of its channel). A list that
  // left the order may still drain, so a declaration that only such lists could block is
  // reported as stimulus outside the model.
  function bit gap_list_idle(aw_feed_chan st, longint now);
    int sure = 0;
    int draining = 0;
    foreach (ch[c]) foreach (ch[c].order[i]) if (ch[c].order[i].gap != null) sure++;
    foreach (all_gaps[i]) begin
      aw_feed_gap g = all_gaps[i];
      if (g.left_at >= 0 && (g.pending > 0 || now < g.left_at + AW_FEED_LIST_DRAIN_NS)) draining++;
    end
    if (sure > gap_lists_max) gap_lists_max = sure;
    if (sure >= AW_FEED_GAP_LISTS) return 0;
    if (sure + draining >= AW_FEED_GAP_LISTS)
      outside_model($sformatf("channel %0d: a gap declared while %0d gap lists are in use and %0d may still drain",
                              st.index, sure, draining));
    return 1;
  endfunction

  function aw_feed_gap awaiting(aw_feed_chan st, aw_feed_pkt p);
    foreach (st.gaps[i])
      if (!st.gaps[i].complete && !st.gaps[i].cancelled && st.gaps[i].session == p.session &&
          st.gaps[i].next == p.seq && p.seq <= st.gaps[i].hi)
        return st.gaps[i];
    return null;
  endfunction

  function void append(aw_feed_chan st, aw_feed_gap g, aw_feed_pkt p, longint now);
    g.fills.push_back(p);
    g.fill_epoch.push_back(st.epoch);
    g.next++;
    fills++;
    st.last_fill_ns = now;
    outcome[p.line][AW_SEQ_FILL]++;
    if (g.next > g.hi) begin
      foreach (requests[i])
        if (requests[i].gap == g && requests[i].retry && !requests[i].seen && !requests[i].optional &&
            now <= requests[i].due + timer_slack_ns) begin
          requests[i].optional = 1;
          optional_requests++;
        end
      withdraw_first(g, now);
      g.complete = 1;
      free_slot(g, AW_SLOT_COMPLETE);
      gaps_completed++;
      log_event(AW_EVT_GAP_CLOSED, {27'd0, 5'(st.index)}, now);
    end
    release_order(st);
  endfunction

  // hole bookkeeping for a packet above E that is held
  function void hole_fill(aw_feed_chan st, longint unsigned s);
    foreach (st.holes[i]) begin
      aw_feed_hole h = st.holes[i];
      if (s < h.lo || s > h.hi) continue;
      if (h.lo == h.hi) st.holes.delete(i);
      else if (s == h.lo) h.lo++;
      else if (s == h.hi) h.hi--;
      else begin
        aw_feed_hole upper = new();
        upper.lo = s + 1;
        upper.hi = h.hi;
        upper.reveal = h.reveal;
        upper.line = h.line;
        h.hi = s - 1;
        st.holes.insert(i + 1, upper);
        if (st.holes.size() > AW_FEED_HOLE_RECORDS)
          outside_model($sformatf("channel %0d: a split needs hole record %0d", st.index, st.holes.size()));
      end
      return;
    end
  endfunction

  // E goes back to the resync point, and the sequences from there up to the accepting packet are
  // declared at once, so that the packet can be judged at the new E. The line that revealed them could
  // never declare them, and the leading line would run beyond the window meanwhile.
  function void accept_claim(aw_feed_chan st, aw_feed_claim c, aw_feed_pkt p, longint unsigned start);
    claims_accepted++;
    claim_points[st.index].push_back(start);
    claim_lines[st.index].push_back(p.line);
    if (c.session_change) st.session = c.session;
    resync(st, AW_RSY_CLAIM, start, 1, p.ingress, c.session_change);
    if (p.seq > start) begin
      aw_feed_hole h = new();
      h.lo = start;
      h.hi = p.seq - 1;
      h.reveal = p.ingress;
      h.line = p.line;
      st.holes.push_back(h);
      st.highest = p.seq - 1;
      declare(st, p.ingress, 0);
    end
  endfunction

  // E + 1024, saturated at the last sequence
  static function longint unsigned window_end(longint unsigned e);
    return e > AW_FEED_SEQ_LAST - AW_FEED_WINDOW ? AW_FEED_SEQ_LAST : e + AW_FEED_WINDOW;
  endfunction

  // A line is level with E when its highest current-session packet since the last resync is at least
  // E - 1, or when it has delivered none.
  function bit level(aw_feed_chan st, int line);
    return !st.line_seq_valid[line] || st.line_seq[line] + 1 >= st.expect_seq;
  endfunction

  // sequences from the claim to the top of its run, and from its lowest packet to that top; both stop
  // at 3,072
  static function longint unsigned run_length(aw_feed_claim c);
    return c.run - c.seq + 1;
  endfunction

  static function longint unsigned span(aw_feed_claim c);
    return c.run - c.lowest + 1;
  endfunction

  // p, of the claim's kind, session and line, lies more than one and less than 1,024 below claim c and
  // below its lowest packet, within the span
  static function bit lowers(aw_feed_claim c, aw_feed_pkt p);
    return p.seq + 1 < c.seq && c.seq - p.seq < AW_FEED_WINDOW && p.seq < c.lowest &&
           c.run - p.seq < AW_FEED_RUN_MAX;
  endfunction

  // Resync point when p, of the other feed line, confirms claim c, or -1. The packet must lie at or
  // above the claim and within 1,024 of it, and c must not be contradicted. The confirming line's own
  // claim at or below c, contradicted or not, run up to one below c, sets the point at the lower of
  // the two lowest packets; that case is tested first, so it wins over the other two. Otherwise the
  // point is c's lowest packet, or the lowest packet of a lower claim of the confirming line whose run
  // falls short of c when that is higher, or that of a higher claim of the confirming line when that
  // is lower. The claims are taken as they stood before p.
  function longint confirm_point(aw_feed_claim c, aw_feed_claim own, aw_feed_pkt p, bit session_change);
    bit own_same;
    bit own_below;
    bit own_above;
    longint unsigned point;
    if (c == null || c.contradicted || c.session_change != session_change || c.session != p.session) return -1;
    if (p.seq < c.seq || p.seq - c.seq >= AW_FEED_WINDOW) return -1;
    own_same = own != null && own.session_change == session_change && own.session == p.session;
    own_below = own_same && own.seq < c.seq;
    own_above = own_same && own.seq > c.seq;
    // a claim at the claimed sequence reaches it and counts as the lower claim
    if (own_same && own.seq <= c.seq && own.run + 1 >= c.seq)
      return longint'(own.lowest < c.lowest ? own.lowest : c.lowest);
    if (p.seq != c.seq && !(c.level && !own_above)) return -1;
    point = c.lowest;
    if (own_below && own.lowest > point) point = own.lowest;
    if (own_above && own.lowest < point) point = own.lowest;
    return longint'(point);
  endfunction

  // Outcomes of a forward jump or session change: judged again in the new epoch after it confirmed the
  // other line's claim, dropped as a claim packet, or dropped as a duplicate after it accepted its
  // own line's claim or confirmed the other line's claim inside that line's run
  localparam int AW_CLAIM_CONFIRMED = 0;
  localparam int AW_CLAIM_DROPPED = 1;
  localparam int AW_CLAIM_ACCEPTED = 2;

  // A packet that does not confirm the other line's claim makes, moves down by one, extends or lowers
  // its own line's claim, which may then be accepted without the other line, at the claim's lowest
  // packet, or at the lower of that and the lowest packet of the other line's claim, contradicted or
  // not, when that claim lies above it or at or below it with a run that reaches it. With the other
  // line down, the successor count accepts a jump claim only while no packet is missing at E.
  // Only that line delivered the accepting packet, so it is dropped above the hole that
  // the acceptance declares, and the line's next packet reveals its sequence on its own. A packet
  // that extends, moves or lowers a contradicted claim renews it, as if it had made the claim, and
  // accepts nothing. Any other packet of the claim's kind replaces a contradicted claim. The new
  // claim keeps the old one's lowest packet when the packet is of the old claim's session, lies above
  // that lowest packet and less than 1,024 from the claim (between the lowest packet and the claim,
  // inside the run or above it), arrives no later than the line timeout after the old claim's ingress
  // time, and the span from that lowest packet stays within 3,072. An older contradicted claim
  // may be a forged one planted long before, so it hands nothing on.
  function int claim(aw_feed_chan st, aw_feed_pkt p, bit session_change);
    int slot = 2 * session_change + p.line;
    aw_feed_claim mine = st.claim[slot];
    aw_feed_claim other = st.claim[slot ^ 1];
    longint point = confirm_point(other, mine, p, session_change);
    longint unsigned kept = p.seq;
    bit below;
    if (point >= 0) begin
      // the claiming line delivered this sequence first, so the later copy is not applied in its place
      bit in_run = p.seq > other.seq && p.seq <= other.run;
      accept_claim(st, other, p, longint'(point));
      if (in_run) inside_run_drops++;
      return in_run ? AW_CLAIM_ACCEPTED : AW_CLAIM_CONFIRMED;
    end
    if (other != null && other.session_change == session_change && other.session == p.session &&
        (p.seq >= other.seq ? p.seq - other.seq : other.seq - p.seq) < AW_FEED_WINDOW)
      refused_confirms++;
    if (mine != null && mine.contradicted &&
        !(mine.session == p.session && (p.seq == mine.run + 1 || p.seq + 1 == mine.seq || lowers(mine, p)))) begin
      if (mine.session == p.session && p.ingress - mine.ingress <= line_timeout_ns && p.seq > mine.lowest &&
          (p.seq >= mine.seq ? p.seq - mine.seq : mine.seq - p.seq) < AW_FEED_WINDOW &&
          p.seq - mine.lowest < AW_FEED_RUN_MAX)
        kept = mine.lowest;
      mine = null;
    end

    // a claim of another session younger than the line timeout stands, and the packet only counts
    if (mine != null && mine.session != p.session && p.ingress - mine.ingress <= line_timeout_ns)
      return AW_CLAIM_DROPPED;
    if (mine == null || mine.session != p.session || mine.session_change != session_change) begin
      mine = new();
      mine.line = p.line;
      mine.session_change = session_change;
      mine.session = p.session;
      mine.seq = p.seq;
      mine.last = p.seq;
      mine.ingress = p.ingress;
      mine.level = level(st, p.line);
      mine.run = p.seq;
      mine.lowest = kept;
      st.claim[slot] = mine;
      return AW_CLAIM_DROPPED;
    end
    below = p.seq < mine.seq;

    // The run takes precedence over the lowest packet: a run that grows in a full span moves the
    // lowest packet up by one.
    if (p.seq == mine.run + 1 && run_length(mine) < AW_FEED_RUN_MAX) begin
      if (span(mine) >= AW_FEED_RUN_MAX) mine.lowest++;
      mine.run = p.seq;
    end

    // moving down by one adds the claim's old start to the run, and a full run gives up its top
    if (p.seq + 1 == mine.seq) begin
      if (run_length(mine) >= AW_FEED_RUN_MAX) mine.run--;
      if (mine.lowest == mine.seq) mine.lowest = p.seq;
      mine.seq = p.seq;
    end else if (lowers(mine, p)) mine.lowest = p.seq;
    if (p.seq == mine.last + 1) mine.successors++;
    else mine.successors = 0;
    mine.last = p.seq;
    if (mine.contradicted) begin
      mine.contradicted = 0;
      mine.ingress = p.ingress;
      mine.successors = 0;
      return AW_CLAIM_DROPPED;
    end
    if (below) return AW_CLAIM_DROPPED;
    // ageing accepts only at the successor of the line's previous packet of the claim, so a forged
    // packet far above the claim never moves E up to itself
    // The successor count accepts a jump claim only while no packet is missing at E.
    if ((mine.successors != 0 && p.ingress > mine.ingress + line_timeout_ns) ||
        (!line_up[1-p.line] && mine.successors >= AW_FEED_CLAIM_SUCCESSORS &&
         (session_change || st.highest < st.expect_seq))) begin
      if (other != null && other.session_change == session_change && other.session == mine.session &&
          (other.seq > mine.seq || other.run + 1 >= mine.seq) && other.lowest < mine.lowest)
        accept_claim(st, mine, p, other.lowest);
      else accept_claim(st, mine, p, mine.lowest);
      return AW_CLAIM_ACCEPTED;
    end
    return AW_CLAIM_DROPPED;
  endfunction

  // timer rules up to ptp time 'now'
  function void tick(longint now);
    release_parks();
    now_ns = now;
    foreach (ch[c]) begin
      aw_feed_chan st = ch[c];
      if (!st.synced || st.park != null) continue;
      while (st.holes.size() != 0 && st.holes[0].lo == st.expect_seq &&
             now > st.holes[0].reveal + gap_timer_ns + AW_FEED_PTP_GRACE_NS) begin
        timer_slot_check(st, now);
        declare(st, now, 1);
      end
      for (int i = 0; i < st.gaps.size(); i++) begin
        aw_feed_gap g = st.gaps[i];
        if (g.complete || g.cancelled || g.departed < 0 || now < g.departed + retry_timer_ns) continue;
        if (g.requests <= AW_FEED_RETRY_MAX) void'(request(g, now, 1));
        else begin
          resync(st, AW_RSY_RETRIES, st.expect_seq, 0, now);
          st.timer_resync_ns = now;
          break;
        end
      end
    end
  endfunction

  // A packet judged within the slack of a timer rule of its channel may see either side of it.
  // The block judges a packet some cycles after its ingress time, so one that arrives just before
  // the declaration by time of the hole at E may already find the hole declared.
  function void check_undecided(aw_feed_chan st, aw_feed_pkt p);
    bit near = 0;
    if (st.holes.size() != 0 && st.holes[0].lo == st.expect_seq) begin
      longint deadline = st.holes[0].reveal + gap_timer_ns + AW_FEED_PTP_GRACE_NS;
      if (p.ingress <= deadline && p.ingress + judge_slack_ns > deadline) near = 1;
    end
    if (st.timer_resync_ns >= 0 && p.ingress >= st.timer_resync_ns && p.ingress <= st.timer_resync_ns + timer_slack_ns)
      outside_model($sformatf("channel %0d sequence 0x%0h judged at a timed resync of its channel", p.chan, p.seq));
    foreach (st.gaps[i]) begin
      aw_feed_gap g = st.gaps[i];
      if (g.complete || g.cancelled) continue;
      if (g.by_time && p.ingress >= g.declared && p.ingress <= g.declared + timer_slack_ns) near = 1;
      if (g.requests > AW_FEED_RETRY_MAX && g.departed >= 0 && p.ingress > g.departed + retry_timer_ns - 64 &&
          p.ingress <= g.departed + retry_timer_ns + timer_slack_ns)
        outside_model($sformatf("channel %0d sequence 0x%0h judged at the last retry deadline of gap 0x%0h", p.chan,
                                p.seq, g.lo));
    end
    if (near) undecided[p.line]++;
  endfunction

  // the first edge at which the block samples rst_n high
  function void line_release(longint e);
    turns.reset(line_timeout_ns);
    turns.release_at(e);
    foreach (line_up[l]) line_up[l] = 0;
  endfunction

  // a frame that passed its receiver, with the edge of its last beat
  function void line_frame(int line, longint e, longint ingress);
    turns.frame(line, e, longint'(ingress));
    intake_count[turns.turn(e)]++;
  endfunction

  // Line decisions at edge e. The claim rule reads the other line's state as decided up to the
  // edge of a packet's last beat, because the specification gives no edge at which the arbiter
  // samples it.
  function void line_edge(longint e, longint unsigned t);
    int l;
    turns.time_at(e, t);
    now_edge = turns.turn(e);
    l = turns.decide(e);
    if (l < 0) return;
    line_up[l] = turns.up[l];
    if (line_up[l]) begin
      log_event(AW_EVT_LINE_UP, 32'(l), longint'(t));
      return;
    end
    line_downs++;
    line_down_edge.push_back(e);
    log_event(AW_EVT_LINE_DOWN, 32'(l), longint'(t));
  endfunction

  // down changes made at edge e or before
  function int line_downs_by(longint e);
    int n = 0;
    foreach (line_down_edge[i]) if (line_down_edge[i] <= e) n++;
    return n;
  endfunction

  // a packet from the recovery line: a gap fill or nothing
  function void recovery(aw_feed_pkt p);
    aw_feed_chan st = ch[p.chan];
    aw_feed_gap g;
    if (st.synced && p.session == st.session) begin
      check_undecided(st, p);
      g = awaiting(st, p);
      if (g != null) begin
        append(st, g, p, p.ingress);
        return;
      end
    end
    recovery_drops++;
    outcome[2][AW_SEQ_RECOVERY]++;
  endfunction

  // a packet that passed a receiver, in ingress order
  function void packet(aw_feed_pkt p);
    aw_feed_chan st = ch[p.chan];
    now_ns = p.ingress;
    intake(p);
    if (st.park != null) begin
      st.park.pkts.push_back(p);
      return;
    end
    if (p.line == 2) begin
      recovery(p);
      return;
    end

    if (p.seq == AW_FEED_SEQ_LAST) begin
      if (st.synced) begin
        check_undecided(st, p);
        declare_by_other(p);
      end
      last_seq(st, p);
      return;
    end

    if (!st.synced) begin
      st.synced = 1;
      st.session = p.session;
      st.expect_seq = p.seq + 1;
      st.highest = p.seq;
      outcome[p.line][AW_SEQ_FIRST]++;
      own_line(st, p);
      queue(st, p);
      return;
    end
    check_undecided(st, p);
    declare_by_other(p);
    if (declare_by_evidence(st, p)) return;
    classify(st, p);
  endfunction

  // A current-session packet on the other feed line above the last sequence of the hole at E, inside
  // the window and at or below the highest sequence seen, shows that line lost the hole too, so the
  // hole is declared before the packet is judged, when the arbiter's count at the descriptor's issue edge
  // leaves a slot and an idle gap list is left. Otherwise the hole waits for the timer rules. The block
  // may judge the packet on either side of the declaration, which changes only whether it counts as
  // applied or held. A packet of either feed line beyond the window and less than 1,024 above the
  // highest sequence seen plus one shows the window overflowing behind the hole, which is declared in
  // the same way. Returns 1 when the channel waits for its slot count.
  function bit declare_by_evidence(aw_feed_chan st, aw_feed_pkt p, aw_feed_park resumed = null);
    bit fired = resumed != null && resumed.fired;
    if (p.line == 2 || !st.synced || p.session != st.session) return 0;
    while (st.holes.size() != 0 && st.holes[0].lo == st.expect_seq &&
           ((st.holes[0].line != p.line && p.seq > st.holes[0].hi && p.seq < window_end(st.expect_seq) &&
             p.seq <= st.highest) ||
            (p.seq >= window_end(st.expect_seq) && p.seq - st.highest <= AW_FEED_WINDOW))) begin
      if (st.holes[0].hi - st.holes[0].lo + 1 <= AW_FEED_GAP_MAX) begin
        int verdict = slot_verdict(st, p, resumed);
        if (verdict < 0) begin
          park(st, p, fired);
          return 1;
        end
        if (verdict == 0 || !gap_list_idle(st, p.ingress)) break;
      end
      evidence_declarations++;
      fired = 1;
      begin
        int gaps_before = all_gaps.size();
        declare(st, p.ingress, 0);
        if (resumed != null && all_gaps.size() > gaps_before) begin
          all_gaps[$].order = resumed.order + resumed.declared;
          resumed.declared++;
        end
      end
    end
    if (fired) undecided[p.line]++;
    return 0;
  endfunction

  // The last sequence is never applied or held and records no claim. It neither confirms nor
  // accepts the other line's claim, and counts as a forward jump whatever its session.
  function void last_seq(aw_feed_chan st, aw_feed_pkt p);
    if (st.synced && p.session == st.session) st.below_since = -1;
    jumps++;
    last_seq_drops++;
    outcome[p.line][AW_SEQ_JUMP]++;
  endfunction

  // The other feed line's packet declares the hole at E before any packet of its ingress time is
  // judged, so the caller offers every packet of one edge here before it judges the first of them.
  function void declare_by_other(aw_feed_pkt p);
    aw_feed_chan st = ch[p.chan];
    if (p.line == 2 || !st.synced || st.park != null) return;
    while (st.holes.size() != 0 && st.holes[0].lo == st.expect_seq && st.holes[0].line != p.line &&
           p.ingress > st.holes[0].reveal + gap_timer_ns)
      declare(st, p.ingress, 0);
  endfunction

  // A confirmed claim resyncs the channel, and the confirming packet is judged again in the new epoch.
  // A jump claim that E + 1024 has passed is no longer a jump, and goes before the packet meets it. One
  // whose lowest packet alone it has passed takes its lowest packet up to the claim.
  function void classify(aw_feed_chan st, aw_feed_pkt p);
    int kind;
    for (int l = 0; l < 2; l++)
      if (st.claim[l] != null) begin
        if (st.claim[l].seq < window_end(st.expect_seq)) st.claim[l] = null;
        else if (st.claim[l].lowest < window_end(st.expect_seq)) st.claim[l].lowest = st.claim[l].seq;
      end
    if (p.session != st.session) begin
      kind = claim(st, p, 1);
      if (kind == AW_CLAIM_DROPPED) begin
        session_claims++;
        outcome[p.line][AW_SEQ_SESSION]++;
      end else if (kind == AW_CLAIM_ACCEPTED) accepting_drop(p);
      else classify(st, p);
      return;
    end
    if (p.seq >= window_end(st.expect_seq)) begin
      st.below_since = -1;
      kind = claim(st, p, 0);
      if (kind == AW_CLAIM_DROPPED) begin
        jumps++;
        outcome[p.line][AW_SEQ_JUMP]++;
      end else if (kind == AW_CLAIM_ACCEPTED) accepting_drop(p);
      else classify(st, p);
      return;
    end
    own_line(st, p);
    judge_in_session(st, p);
  endfunction

  function void accepting_drop(aw_feed_pkt p);
    duplicates++;
    outcome[p.line][AW_SEQ_DUPLICATE]++;
  endfunction

  // A current-session packet below E + 1024 contradicts its own line's claims when it lies above the
  // highest such sequence that line delivered, so replayed old packets and the other line never do.
  // The claims still stand.
  function void own_line(aw_feed_chan st, aw_feed_pkt p);
    if (!st.line_seq_valid[p.line] || p.seq > st.line_seq[p.line]) begin
      if (st.claim[p.line] != null) st.claim[p.line].contradicted = 1;
      if (st.claim[2 + p.line] != null) st.claim[2 + p.line].contradicted = 1;
      st.line_seq[p.line] = p.seq;
      st.line_seq_valid[p.line] = 1;
    end
  endfunction

  // first beat of a gap's latest request taken on m_rtx; its next retry counts from here
  function void departed(aw_feed_request q, longint at);
    if (q.gap != null && q.gap.departed < 0) q.gap.departed = at;
  endfunction

  // a packet of the channel's session below E + 1024
  function void judge_in_session(aw_feed_chan st, aw_feed_pkt p);
    aw_feed_gap g;

    // a duplicate below E leaves the claims standing, so replayed packets cannot keep them young
    if (p.seq < st.expect_seq) begin
      if (st.below_since < 0 || p.seq < st.below_lowest) st.below_lowest = p.seq;
      if (st.below_since < 0) st.below_since = p.ingress;
      else if (p.ingress - st.below_since >= line_timeout_ns) begin
        resync(st, AW_RSY_BELOW_E, st.below_lowest, 1, p.ingress);
        own_line(st, p);
        judge_in_session(st, p);
        return;
      end
      g = awaiting(st, p);
      if (g != null) begin
        append(st, g, p, p.ingress);
        return;
      end
      duplicates++;
      outcome[p.line][AW_SEQ_DUPLICATE]++;
      return;
    end
    st.below_since = -1;

    if (p.seq == st.expect_seq) begin
      outcome[p.line][AW_SEQ_APPLIED]++;
      hole_fill(st, p.seq);
      if (p.seq > st.highest) st.highest = p.seq;
      queue(st, p);
      st.expect_seq++;
      advance(st);
      return;
    end

    if (st.held.exists(p.seq)) begin
      duplicates++;
      outcome[p.line][AW_SEQ_DUPLICATE]++;
      return;
    end
    if (p.seq <= st.highest) begin
      hole_fill(st, p.seq);
    end else begin
      if (p.seq > st.highest + 1) begin
        aw_feed_hole h;
        if (st.holes.size() >= AW_FEED_HOLE_RECORDS) begin
          resync(st, AW_RSY_HOLES, p.seq, 1, p.ingress);
          judge_in_session(st, p);
          return;
        end
        h = new();
        h.lo = st.highest + 1;
        h.hi = p.seq - 1;
        h.reveal = p.ingress;
        h.line = p.line;
        st.holes.push_back(h);
      end
      st.highest = p.seq;
    end
    st.held[p.seq] = p;
    held_count++;
    outcome[p.line][AW_SEQ_HELD]++;
  endfunction

  function longint oldest_gap(aw_feed_chan st);
    longint at = -1;
    foreach (st.gaps[i])
      if (!st.gaps[i].complete && !st.gaps[i].cancelled && (at < 0 || st.gaps[i].declared < at))
        at = st.gaps[i].declared;
    return at;
  endfunction

  // A watermark resync is not predicted: it is taken from the first record of the channel in
  // the next epoch, which shows the first packet queued after it. Returns 0 when the record
  // cannot be explained that way.
  function bit watermark_resync(int chan, aw_feed_rec r, longint now);
    aw_feed_chan st = ch[chan];
    aw_feed_item keep[$];
    longint mine;
    if (!watermark_allowed || r.epoch != 4'(st.epoch + 1)) return 0;
    mine = oldest_gap(st);
    if (mine < 0) return 0;
    // channels with an older open gap were resynced first, one at a time
    foreach (ch[c]) begin
      longint theirs = oldest_gap(ch[c]);
      if (c == chan || theirs < 0 || theirs >= mine) continue;
      foreach (ch[c].gaps[i])
        if (!ch[c].gaps[i].complete && !ch[c].gaps[i].cancelled)
          foreach (ch[c].gaps[i].fills[k]) undecided[ch[c].gaps[i].fills[k].line]++;
      foreach (ch[c].order[i]) if (ch[c].order[i].pkt != null) watermark_dropped++;
      watermark_resyncs++;
      resync(ch[c], AW_RSY_WATERMARK, ch[c].expect_seq, 0, now);
    end
    watermark_resyncs++;
    foreach (st.order[i]) begin
      if (st.order[i].first_seq() >= r.seq) keep.push_back(st.order[i]);
      else if (st.order[i].pkt != null) watermark_dropped++;
      else begin
        watermark_dropped += st.order[i].gap.fills.size() - st.order[i].gap.released;
        st.order[i].gap.left_at = now;
      end
    end
    // gaps declared after the resync stay open and keep their place
    begin
      aw_feed_gap later[$];
      foreach (keep[i]) if (keep[i].gap != null) later.push_back(keep[i].gap);
      foreach (st.gaps[i]) begin
        bit stays = 0;
        foreach (later[k]) if (later[k] == st.gaps[i]) stays = 1;
        if (!stays && !st.gaps[i].complete && !st.gaps[i].cancelled) begin
          withdraw_first(st.gaps[i], now);
          st.gaps[i].cancelled = 1;
          free_slot(st.gaps[i], AW_SLOT_WATERMARK);
          foreach (st.gaps[i].fills[k]) undecided[st.gaps[i].fills[k].line]++;
        end
      end
      st.gaps = later;
    end
    st.advances++;
    st.epoch++;
    st.line_seq_valid[0] = 0;
    st.line_seq_valid[1] = 0;
    resyncs++;
    resync_cause[AW_RSY_WATERMARK]++;
    log_event(AW_EVT_RESYNC, {16'd0, 8'(AW_RSY_WATERMARK), 3'd0, 5'(chan)}, now);
    mark_optional(chan);
    foreach (keep[i]) begin
      keep[i].epoch = st.epoch;
      if (keep[i].gap != null) foreach (keep[i].gap.fill_epoch[k]) keep[i].gap.fill_epoch[k] = st.epoch;
    end
    st.order = keep;
    release_order(st);
    return 1;
  endfunction
endclass

// set-aside records on the watchdog's hole event input (codes 6 and 7 of seq_hole_code)
localparam bit [2:0] AW_HEV_ASIDE_OPEN = 3'd6;
localparam bit [2:0] AW_HEV_ASIDE_CLEAR = 3'd7;
// An open record presented at edge R counts from sample point R - AW_ASIDE_OPEN_LEAD, and a clear
// record ends the count at sample point R + AW_ASIDE_CLEAR_DELAY. An open record up to
// R + AW_ASIDE_CLEAR_DELAY + AW_ASIDE_OPEN_LEAD voids that clear.
localparam int AW_ASIDE_OPEN_LEAD = 2;
localparam int AW_ASIDE_CLEAR_DELAY = 256;

class aw_aside_rec;
  longint at;
  bit [2:0] code;
  bit open;
  int chan;
  longint unsigned since;
endclass

// one stretch in which a channel counts as set aside
class aw_aside_span;
  longint open_at;
  longint clear_at = -1;
  longint unsigned since;
endclass

// Set-aside time of every channel as the watchdog counts it, taken from the records. A sample point
// depends on records presented up to AW_ASIDE_OPEN_LEAD edges after it, so the queries must come
// at least that late and in increasing sample order.
class aw_aside_watch;
  aw_aside_rec pending[$];
  aw_aside_span spans[AW_FEED_CHANNELS][$];
  aw_aside_rec log[$];
  // hole, resync and claim events of the same nets, and the set-aside time that each sample point
  // counted, kept while logging
  aw_aside_rec others[$];
  longint unsigned counted_since[AW_FEED_CHANNELS][longint];
  bit logging;
  bit last_open[AW_FEED_CHANNELS];
  int opens[AW_FEED_CHANNELS];
  int clears[AW_FEED_CHANNELS];
  int voided[AW_FEED_CHANNELS];
  // sample points that counted a channel as set aside
  int counted[AW_FEED_CHANNELS];
  longint applied_to = -1;
  string faults[$];

  // The store's limit is not followed. Frames that pass a receiver while their channel counts as set
  // aside bound its entries from above, and a run whose bound passes the store's size is outside the
  // model unless the test expects it.
  int store_entries;
  bit full_expected;
  int full_hits;
  int bound_max;
  int entries_bound[AW_FEED_CHANNELS];
  bit aside_now[AW_FEED_CHANNELS];
  longint unsigned recent[AW_FEED_CHANNELS][$];

  function new();
    reset();
  endfunction

  function void reset();
    pending.delete();
    log.delete();
    others.delete();
    faults.delete();
    applied_to = -1;
    foreach (spans[c]) begin
      spans[c].delete();
      last_open[c] = 0;
      opens[c] = 0;
      clears[c] = 0;
      voided[c] = 0;
      counted[c] = 0;
      counted_since[c].delete();
      entries_bound[c] = 0;
      aside_now[c] = 0;
      recent[c].delete();
    end
    full_hits = 0;
    bound_max = 0;
  endfunction

  // a frame of channel ch with the given ingress time passed a receiver
  function void frame(int ch, longint unsigned ingress);
    int total = 0;
    recent[ch].push_back(ingress);
    if (recent[ch].size() > 16) void'(recent[ch].pop_front());
    if (!aside_now[ch]) return;
    entries_bound[ch]++;
    foreach (entries_bound[c]) total += entries_bound[c];
    if (total > bound_max) bound_max = total;
    if (store_entries == 0 || total <= store_entries) return;
    full_hits++;
    if (!full_expected)
      faults.push_back($sformatf("channel %0d: %0d descriptors may stand in the set-aside store of %0d entries", ch,
                                 total, store_entries));
  endfunction

  // a record presented in the cycle ending at edge 'at'; other codes are only logged, and are left to
  // the hole model
  function void record(longint at, bit [2:0] code, int chan, longint unsigned since);
    aw_aside_rec r;
    r = new();
    r.at = at;
    r.code = code;
    if (code != AW_HEV_ASIDE_OPEN && code != AW_HEV_ASIDE_CLEAR) begin
      r.chan = chan;
      r.since = since;
      if (logging) others.push_back(r);
      return;
    end
    r.open = code == AW_HEV_ASIDE_OPEN;
    r.chan = chan;
    r.since = since;
    if (r.open == last_open[chan])
      faults.push_back($sformatf("channel %0d: %s record at edge %0d follows another one", chan,
                                 r.open ? "open" : "clear", at));
    else if (at - AW_ASIDE_OPEN_LEAD <= applied_to)
      faults.push_back($sformatf("channel %0d: record at edge %0d after sample point %0d was decided", chan, at,
                                 applied_to));
    last_open[chan] = r.open;
    aside_now[chan] = r.open;
    entries_bound[chan] = 0;
    if (r.open) foreach (recent[chan][i]) if (recent[chan][i] >= since) entries_bound[chan]++;
    if (r.open) opens[chan]++;
    else clears[chan]++;
    pending.push_back(r);
    if (logging) log.push_back(r);
  endfunction

  function void apply(aw_aside_rec r);
    aw_aside_span last;
    if (spans[r.chan].size() != 0) last = spans[r.chan][$];
    if (r.open) begin
      if (last != null && last.clear_at < 0) return;
      if (last != null && r.at <= last.clear_at + AW_ASIDE_CLEAR_DELAY + AW_ASIDE_OPEN_LEAD) begin
        last.clear_at = -1;
        voided[r.chan]++;
        return;
      end
      last = new();
      last.open_at = r.at;
      last.since = r.since;
      spans[r.chan].push_back(last);
      if (spans[r.chan].size() > 4) void'(spans[r.chan].pop_front());
    end else if (last != null && last.clear_at < 0) begin
      last.clear_at = r.at;
    end
  endfunction

  // edge of the first logged hole, resync or claim event of channel ch that carries time t, -1 when none
  function longint event_with_time(int ch, longint unsigned t);
    foreach (others[i]) if (others[i].chan == ch && others[i].since == t) return others[i].at;
    return -1;
  endfunction

  // 1 when channel ch counts as set aside at sample point s, with its time in since
  function bit counts(int ch, longint s, output longint unsigned since);
    aw_aside_span last;
    since = 0;
    while (pending.size() != 0 && pending[0].at <= s + AW_ASIDE_OPEN_LEAD) apply(pending.pop_front());
    if (s > applied_to) applied_to = s;
    if (spans[ch].size() == 0) return 0;
    last = spans[ch][$];
    if (last.clear_at >= 0 && s >= last.clear_at + AW_ASIDE_CLEAR_DELAY) return 0;
    since = last.since;
    counted[ch]++;
    if (logging) counted_since[ch][s] = since;
    return 1;
  endfunction
endclass
