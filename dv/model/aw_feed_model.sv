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

// one table operation on the commit interface
class aw_feed_rec;
  int chan;
  longint unsigned seq;
  bit [3:0] epoch;
  bit [15:0] inst;
  bit [2:0] op;
  bit unknown;
  bit last;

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
  longint ingress;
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
    if (len > ip + total && len != 60) return AW_RX_LENGTH;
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
      if ((d[m] == 2 || d[m] == 3) && d[m+4] > 1) return AW_RX_MSG;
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
    end
    return AW_RX_PASS;
  endfunction
endclass

// a claim recorded by one feed line
class aw_feed_claim;
  bit session_change;
  bit [31:0] session;
  longint unsigned seq;
  longint ingress;
endclass

// sequencing state of one channel
class aw_feed_chan;
  bit synced;
  longint unsigned expect_seq;
  bit [31:0] session;
  bit [3:0] epoch;
  longint unsigned highest;
  aw_feed_pkt held[longint unsigned];
  longint reveal[longint unsigned];
  aw_feed_claim claim[2];
endclass

// Sequencing of the packets that passed the receivers, for traffic in which every packet
// reaches the block on a feed line before the gap timer runs out. Anything that would need
// gap recovery, a resync or an accepted claim is reported as outside the model.
class aw_feed_seq_model;
  aw_feed_chan ch[AW_FEED_CHANNELS];
  aw_feed_rec expected[AW_FEED_CHANNELS][$];
  int n_inst = 16384;
  int n_configured = 0;
  // the instrument id of a heartbeat is judged like any other message's
  bit heartbeat_id_checked = 0;
  real cycle_ns = 2.56;
  longint gap_timer_ns = 20000;
  bit line_seen[2];

  // counts
  int unsigned applied;
  int unsigned records;
  int unsigned duplicates;
  int unsigned held_count;
  int unsigned jumps;
  int unsigned session_claims;
  int unsigned recovery_drops;
  int unsigned unknown_msgs;
  int unsigned table_msgs;
  int unsigned heartbeats;
  int unsigned outcome[3][8];
  int unsigned outside;
  int unsigned late_fill_max;

  function new();
    reset();
  endfunction

  // state after a reset of the block: every channel unsynchronized at epoch 0
  function void reset();
    applied = 0;
    records = 0;
    duplicates = 0;
    held_count = 0;
    jumps = 0;
    session_claims = 0;
    recovery_drops = 0;
    unknown_msgs = 0;
    table_msgs = 0;
    heartbeats = 0;
    foreach (outcome[l, o]) outcome[l][o] = 0;
    for (int c = 0; c < AW_FEED_CHANNELS; c++) begin
      ch[c] = new();
      expected[c].delete();
    end
    line_seen = '{0, 0};
  endfunction

  function int held_total();
    int n = 0;
    foreach (ch[c]) n += ch[c].held.num();
    return n;
  endfunction

  function bit is_unknown(int chan, bit [15:0] inst);
    return inst >= n_inst || inst >= n_configured || (inst % AW_FEED_CHANNELS) != chan;
  endfunction

  function void outside_model(string what);
    outside++;
    $error("feed model: stimulus outside the model: %s", what);
  endfunction

  function void apply(aw_feed_chan st, aw_feed_pkt p);
    aw_feed_rec r;
    applied++;
    if (p.count == 0) begin
      r = new();
      r.chan = p.chan;
      r.seq = p.seq;
      r.epoch = st.epoch;
      r.op = 0;
      r.last = 1;
      expected[p.chan].push_back(r);
      records++;
      return;
    end
    for (int k = 0; k < p.count; k++) begin
      r = new();
      r.chan = p.chan;
      r.seq = p.seq;
      r.epoch = st.epoch;
      r.inst = p.inst_q[k];
      r.op = 3'(p.type_q[k]);
      r.unknown = is_unknown(p.chan, p.inst_q[k]) && (heartbeat_id_checked || r.op != 4);
      r.last = k == p.count - 1;
      if (r.unknown) unknown_msgs++;
      else if (r.op == 4) heartbeats++;
      else table_msgs++;
      expected[p.chan].push_back(r);
      records++;
    end
  endfunction

  // the fill of a missing sequence must come before the gap timer could declare it
  function void filled(aw_feed_chan st, aw_feed_pkt p);
    longint unsigned late;
    if (!st.reveal.exists(p.seq)) return;
    late = longint'(real'(p.ingress - st.reveal[p.seq]) * cycle_ns);
    if (late > late_fill_max) late_fill_max = late;
    if (late >= gap_timer_ns)
      outside_model($sformatf("channel %0d sequence 0x%0h filled %0d ns after its hole was revealed", p.chan, p.seq,
                              late));
    st.reveal.delete(p.seq);
  endfunction

  function void reveal(aw_feed_chan st, aw_feed_pkt p);
    if (p.seq <= st.highest) return;
    for (longint unsigned s = st.highest + 1; s < p.seq; s++) st.reveal[s] = p.ingress;
    st.highest = p.seq;
  endfunction

  function void clear_claims(aw_feed_chan st);
    st.claim[0] = null;
    st.claim[1] = null;
  endfunction

  function void record_claim(aw_feed_chan st, aw_feed_pkt p, bit session_change);
    aw_feed_claim c = new();
    aw_feed_claim other = st.claim[1-p.line];
    c.session_change = session_change;
    c.session = p.session;
    c.seq = p.seq;
    c.ingress = p.ingress;
    st.claim[p.line] = c;
    if (!line_seen[1-p.line])
      outside_model($sformatf("claim on channel %0d while the other line has delivered nothing", p.chan));
    if (other != null && other.session == p.session &&
        (p.seq >= other.seq ? p.seq - other.seq : other.seq - p.seq) < AW_FEED_WINDOW)
      outside_model($sformatf("claim on channel %0d (session 0x%0h sequence 0x%0h) confirmed by the other line",
                              p.chan, p.session, p.seq));
  endfunction

  // a packet that passed a receiver, in ingress order
  function void packet(aw_feed_pkt p);
    aw_feed_chan st = ch[p.chan];
    if (p.line == 2) begin
      recovery_drops++;
      outcome[2][AW_SEQ_RECOVERY]++;
      return;
    end
    line_seen[p.line] = 1;

    if (!st.synced) begin
      st.synced = 1;
      st.session = p.session;
      st.expect_seq = p.seq + 1;
      st.highest = p.seq;
      outcome[p.line][AW_SEQ_FIRST]++;
      apply(st, p);
      return;
    end

    if (p.session != st.session) begin
      session_claims++;
      outcome[p.line][AW_SEQ_SESSION]++;
      record_claim(st, p, 1);
      return;
    end

    if (p.seq >= st.expect_seq && p.seq - st.expect_seq >= AW_FEED_WINDOW) begin
      jumps++;
      outcome[p.line][AW_SEQ_JUMP]++;
      record_claim(st, p, 0);
      return;
    end

    // a packet of the session below E + 1024 contradicts any claim
    clear_claims(st);
    filled(st, p);
    if (p.seq < st.expect_seq) begin
      duplicates++;
      outcome[p.line][AW_SEQ_DUPLICATE]++;
      return;
    end
    reveal(st, p);
    if (p.seq != st.expect_seq) begin
      if (st.held.exists(p.seq)) begin
        duplicates++;
        outcome[p.line][AW_SEQ_DUPLICATE]++;
      end else begin
        st.held[p.seq] = p;
        held_count++;
        outcome[p.line][AW_SEQ_HELD]++;
      end
      return;
    end
    outcome[p.line][AW_SEQ_APPLIED]++;
    apply(st, p);
    st.expect_seq++;
    while (st.held.exists(st.expect_seq)) begin
      apply(st, st.held[st.expect_seq]);
      st.held.delete(st.expect_seq);
      st.expect_seq++;
    end
  endfunction
endclass
