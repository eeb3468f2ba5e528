// feed frames built in the testbench, with their checksums
class aw_feed_build;
  static function int be16(const ref bit [7:0] d[], input int at);
    return {d[at], d[at+1]};
  endfunction

  static function bit [15:0] fold(bit [31:0] sum);
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return sum[15:0];
  endfunction

  static function int ip_offset(const ref bit [7:0] d[]);
    return (d[12] == 8'h81 && d[13] == 8'h00) ? 18 : 14;
  endfunction

  static function void ip_checksum(ref bit [7:0] d[]);
    int ip = ip_offset(d);
    bit [31:0] sum = 0;
    bit [15:0] c;
    d[ip+10] = 0;
    d[ip+11] = 0;
    for (int i = 0; i < 20; i += 2) sum += be16(d, ip + i);
    c = ~fold(sum);
    d[ip+10] = c[15:8];
    d[ip+11] = c[7:0];
  endfunction

  static function void udp_checksum(ref bit [7:0] d[]);
    int ip = ip_offset(d);
    int udp_len = be16(d, ip + 24);
    bit [31:0] sum = 17 + udp_len;
    bit [15:0] c;
    d[ip+26] = 0;
    d[ip+27] = 0;
    for (int i = 12; i < 20; i += 2) sum += be16(d, ip + i);
    for (int i = 0; i < udp_len; i += 2) sum += {d[ip+20+i], (i + 1 < udp_len) ? d[ip+21+i] : 8'h00};
    c = ~fold(sum);
    if (c == 0) c = 16'hFFFF;
    d[ip+26] = c[15:8];
    d[ip+27] = c[7:0];
  endfunction

  // a good frame of one packet for a line, addressed by the default channel map
  static function aw_feed_frame make(int line, int chan, bit [31:0] session, longint unsigned seq,
                                     const ref bit [7:0] msgs[$]);
    aw_feed_frame f = new();
    int count = msgs.size() / 32;
    int udp_len = 8 + 16 + msgs.size();
    int total = 20 + udp_len;
    int len = 14 + total < 60 ? 60 : 14 + total;
    bit [7:0] d[] = new[len];
    foreach (d[i]) d[i] = 0;
    d[0] = 8'h01;
    d[2] = 8'h5E;
    d[3] = 8'h64;
    d[4] = 8'(line);
    d[5] = 8'(chan);
    d[6] = 8'h02;
    d[11] = 8'(line);
    d[12] = 8'h08;
    d[13] = 8'h00;
    d[14] = 8'h45;
    {d[16], d[17]} = 16'(total);
    {d[18], d[19]} = 16'(seq);
    d[20] = 8'h40;
    d[22] = 64;
    d[23] = 17;
    {d[26], d[27], d[28], d[29]} = {8'd10, 8'd0, 8'(line), 8'd1};
    {d[30], d[31], d[32], d[33]} = {8'd239, 8'd100, 8'(line), 8'(chan)};
    {d[34], d[35]} = 16'd40000;
    {d[36], d[37]} = 16'(30000 + chan);
    {d[38], d[39]} = 16'(udp_len);
    d[42] = 1;
    d[43] = 8'(chan);
    {d[45], d[44]} = 16'(count);
    {d[49], d[48], d[47], d[46]} = session;
    for (int i = 0; i < 8; i++) d[50+i] = seq[8*i+:8];
    foreach (msgs[i]) d[58+i] = msgs[i];
    ip_checksum(d);
    udp_checksum(d);
    f.set_bytes(d);
    f.line = line;
    f.kind = "good";
    f.chan = chan;
    f.seq = seq;
    return f;
  endfunction

  // the same packet addressed to another line's map entry
  static function aw_feed_frame retarget(aw_feed_frame src, int line);
    aw_feed_frame f = src.copy();
    int ip = ip_offset(f.data);
    f.data[ip+18] = 8'(line);
    ip_checksum(f.data);
    udp_checksum(f.data);
    f.line = line;
    f.kind = "good";
    return f;
  endfunction

  static function void set_session(aw_feed_frame f, bit [31:0] session);
    int hdr = ip_offset(f.data) + 28;
    {f.data[hdr+7], f.data[hdr+6], f.data[hdr+5], f.data[hdr+4]} = session;
    udp_checksum(f.data);
  endfunction

  static function void break_udp(aw_feed_frame f);
    int ip = ip_offset(f.data);
    f.data[ip+26] = f.data[ip+26] ^ 8'h5A;
    if (f.data[ip+26] == 0 && f.data[ip+27] == 0) f.data[ip+27] = 8'h01;
    f.kind = "udp_csum";
  endfunction
endclass

// request frame fields of the RTX registers
class aw_feed_rtx_regs;
  bit [47:0] dst_mac;
  bit [47:0] src_mac;
  bit [31:0] src_ip;
  bit [31:0] dst_ip;
  bit [15:0] src_port;
  bit [15:0] dst_port;

  function void randomize_fields();
    dst_mac = {16'h0200 | 16'($urandom_range(0, 255)), 32'($urandom)};
    src_mac = {16'h0200 | 16'($urandom_range(0, 255)), 32'($urandom)};
    src_ip = {8'd10, 24'($urandom)};
    dst_ip = {8'd172, 8'd16, 16'($urandom)};
    src_port = 16'($urandom_range(1024, 65535));
    dst_port = 16'($urandom_range(1024, 65535));
  endfunction

  // the 60 bytes of a request, checksum computed here
  function void frame(int chan, int count, bit [31:0] session, longint unsigned first, output bit [7:0] d[60]);
    bit [31:0] sum = 0;
    bit [15:0] c;
    foreach (d[i]) d[i] = 0;
    for (int i = 0; i < 6; i++) begin
      d[i] = dst_mac[8*(5-i)+:8];
      d[6+i] = src_mac[8*(5-i)+:8];
    end
    d[12] = 8'h08;
    d[14] = 8'h45;
    d[17] = 8'd44;
    d[20] = 8'h40;
    d[22] = 8'd64;
    d[23] = 8'd17;
    for (int i = 0; i < 4; i++) begin
      d[26+i] = src_ip[8*(3-i)+:8];
      d[30+i] = dst_ip[8*(3-i)+:8];
    end
    for (int i = 0; i < 20; i += 2) sum += {d[14+i], d[15+i]};
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    c = ~sum[15:0];
    d[24] = c[15:8];
    d[25] = c[7:0];
    {d[34], d[35]} = src_port;
    {d[36], d[37]} = dst_port;
    d[39] = 8'd24;
    d[42] = 8'd1;
    d[43] = 8'(chan);
    {d[45], d[44]} = 16'(count);
    {d[49], d[48], d[47], d[46]} = session;
    for (int i = 0; i < 8; i++) d[50+i] = first[8*i+:8];
  endfunction
endclass

typedef class aw_feed_env;

// m_rtx monitor and recovery-line responder
class aw_feed_rtx;
  aw_feed_env env;
  virtual aw_axis_if #(1) vif;
  aw_feed_rtx_regs regs;

  // responder knobs
  bit respond = 0;
  int ready_percent = 100;
  int rtt_cycles = 12000;
  int rtt_jitter = 0;
  int pace_cycles = 8;
  int partial = 0;
  real drop_rate = 0.0;
  real dup_rate = 0.0;
  real delay_rate = 0.0;
  int delay_cycles = 8000;
  real corrupt_rate = 0.0;
  real wrong_session_rate = 0.0;
  real unrequested_rate = 0.0;
  longint slack_ns = 4000;
  bit selfcheck = 0;

  // packets the exchange sent, by channel, session and sequence
  aw_feed_frame archive[bit [127:0]];
  longint unsigned lib_first[AW_FEED_CHANNELS];

  int unsigned frames;
  int unsigned chan_frames[AW_FEED_CHANNELS];
  int unsigned matched;
  int unsigned retries_seen;
  int unsigned sent_back;
  int unsigned dropped;
  int unsigned hostile;
  int unsigned errors_reported;
  longint max_delay_ns;

  function new(aw_feed_env env, virtual aw_axis_if #(1) vif);
    this.env = env;
    this.vif = vif;
    regs = new();
  endfunction

  static function bit [127:0] key(int chan, bit [31:0] session, longint unsigned seq);
    return {27'd0, 5'(chan), session, seq};
  endfunction

  function void remember(int chan, bit [31:0] session, longint unsigned seq, aw_feed_frame f);
    if (f == null) return;
    archive[key(chan, session, seq)] = f;
  endfunction

  function void place(aw_feed_frame f, longint due);
    aw_feed_frame c = aw_feed_build::retarget(f, 2);
    int at = env.drv[2].q.size();
    c.due = due;
    while (at > 0 && env.drv[2].q[at-1].due > due) at--;
    env.drv[2].q.insert(at, c);
  endfunction

  // answers one request after the round trip
  function void answer(int chan, bit [31:0] session, longint unsigned first, int count);
    longint due = env.cycle + rtt_cycles + (rtt_jitter > 0 ? $urandom_range(0, rtt_jitter) : 0);
    int n = partial > 0 && partial < count ? partial : count;
    for (int k = 0; k < n; k++) begin
      bit [127:0] id = key(chan, session, first + k);
      aw_feed_frame f;
      longint at = due + k * pace_cycles;
      if (!archive.exists(id)) begin
        env.fail($sformatf("request for channel %0d session 0x%08h sequence 0x%0h, which was never sent", chan,
                           session, first + k));
        return;
      end
      f = archive[id];
      if ($urandom_range(0, 99999) < int'(drop_rate * 100000)) begin
        dropped++;
        continue;
      end
      if ($urandom_range(0, 99999) < int'(delay_rate * 100000)) at += $urandom_range(1, delay_cycles);
      if ($urandom_range(0, 99999) < int'(corrupt_rate * 100000)) begin
        aw_feed_frame bad = aw_feed_build::retarget(f, 2);
        aw_feed_build::break_udp(bad);
        bad.due = at;
        insert_ready(bad);
        hostile++;
        at += pace_cycles;
      end
      if ($urandom_range(0, 99999) < int'(wrong_session_rate * 100000)) begin
        aw_feed_frame other = aw_feed_build::retarget(f, 2);
        aw_feed_build::set_session(other, session ^ 32'h0000_0100);
        other.due = at;
        insert_ready(other);
        hostile++;
        at += pace_cycles;
      end
      place(f, at);
      sent_back++;
      if ($urandom_range(0, 99999) < int'(dup_rate * 100000)) begin
        place(f, at + pace_cycles * $urandom_range(1, 20));
        hostile++;
      end
      if ($urandom_range(0, 99999) < int'(unrequested_rate * 100000) && first > lib_first[chan] + 2) begin
        longint unsigned old = lib_first[chan] + $urandom_range(0, int'(first - lib_first[chan] - 1));
        bit [127:0] old_id = key(chan, session, old);
        if (archive.exists(old_id)) begin
          place(archive[old_id], at + pace_cycles);
          hostile++;
        end
      end
    end
  endfunction

  // a frame already addressed to the recovery line
  function void insert_ready(aw_feed_frame f);
    int at = env.drv[2].q.size();
    while (at > 0 && env.drv[2].q[at-1].due > f.due) at--;
    env.drv[2].q.insert(at, f);
  endfunction

  function void report(string what);
    errors_reported++;
    env.fail(what);
  endfunction

  // a whole frame seen on m_rtx
  function void frame_seen(bit [7:0] d[$], bit [7:0] keep[$], bit last_ok, longint start_ns, longint taken_ns);
    int chan;
    int count;
    bit [31:0] session;
    longint unsigned first;
    aw_feed_request q = null;
    bit [7:0] want[60];
    frames++;
    if (keep.size() != 8 || !last_ok) begin
      report($sformatf("m_rtx frame of %0d beats, tlast misplaced %0d", keep.size(), !last_ok));
      return;
    end
    for (int b = 0; b < 8; b++)
      if (keep[b] != (b == 7 ? 8'h0F : 8'hFF)) begin
        report($sformatf("m_rtx frame beat %0d tkeep 0x%02h", b, keep[b]));
        return;
      end
    chan = d[43];
    count = {d[45], d[44]};
    session = {d[49], d[48], d[47], d[46]};
    for (int i = 0; i < 8; i++) first[8*i+:8] = d[50+i];
    if (chan < AW_FEED_CHANNELS) chan_frames[chan]++;

    foreach (env.seq.requests[i]) begin
      aw_feed_request r = env.seq.requests[i];
      if (r.seen || r.chan != chan || r.session != session) continue;
      if (r.first == first && r.count == count) begin
        q = r;
        break;
      end
      // a request asks for what is still missing when it leaves, which fills judged near its
      // due time may move
      if (r.gap != null && first >= r.gap.lo && first <= r.gap.next && first + count - 1 == r.gap.hi &&
          q == null)
        q = r;
    end
    if (q == null) begin
      report($sformatf("m_rtx request not owed: channel %0d session 0x%08h first 0x%0h count %0d at %0d ns", chan,
                       session, first, count, start_ns));
      return;
    end
    q.seen = 1;
    env.seq.departed(q, taken_ns);
    matched++;
    if (q.retry) retries_seen++;
    regs.frame(chan, count, session, first, want);
    for (int i = 0; i < 60; i++)
      if (d[i] !== want[i]) begin
        report($sformatf("m_rtx request %s: byte %0d is 0x%02h, expected 0x%02h", q.text(), i, d[i], want[i]));
        break;
      end
    if (start_ns < q.due - 64 || start_ns > q.due + slack_ns)
      report($sformatf("m_rtx request %s: first beat at %0d ns", q.text(), start_ns));
    if (start_ns - q.due > max_delay_ns) max_delay_ns = start_ns - q.due;
    if (respond && !env.in_reset) answer(chan, session, first, count);
  endfunction

  // requests that the model owes and the block never sent
  function void check_owed(longint now);
    foreach (env.seq.requests[i]) begin
      aw_feed_request r = env.seq.requests[i];
      // environment check without a block that sends requests: the model's own requests are answered
      if (selfcheck && !r.seen && now > r.due + 200) begin
        bit [7:0] want[60];
        string hex = "";
        regs.frame(r.chan, r.count, r.session, r.first, want);
        foreach (want[k]) hex = {hex, $sformatf("%02x", want[k])};
        $display("feed selfcheck: request %s frame %s", r.text(), hex);
        r.seen = 1;
        env.seq.departed(r, now);
        if (respond) answer(r.chan, r.session, r.first, r.count);
        continue;
      end
      if (!r.seen && !r.optional && now > r.due + slack_ns) begin
        r.seen = 1;
        report($sformatf("m_rtx request never sent: %s", r.text()));
      end
    end
  endfunction

  task drive_ready();
    forever begin
      @(negedge vif.clk);
      vif.tready = $urandom_range(1, 100) <= ready_percent;
    end
  endtask

  task monitor();
    bit [7:0] d[$];
    bit [7:0] keep[$];
    longint start_ns = -1;
    longint taken_ns = -1;
    forever begin
      @(posedge vif.clk);
      if (env.in_reset) begin
        d.delete();
        keep.delete();
        start_ns = -1;
        continue;
      end
      if (vif.tvalid !== 1'b1) continue;
      if (start_ns < 0) start_ns = longint'(env.ctl.ptp_time);
      if (vif.tready !== 1'b1) continue;
      if (keep.size() == 0) taken_ns = longint'(env.ctl.ptp_time);
      for (int i = 0; i < 8; i++) d.push_back(vif.tdata[8*i+:8]);
      keep.push_back(vif.tkeep);
      if (vif.tlast === 1'b1 || keep.size() >= 8) begin
        frame_seen(d, keep, vif.tlast === 1'b1 && keep.size() == 8, start_ns, taken_ns);
        d.delete();
        keep.delete();
        start_ns = -1;
      end
    end
  endtask
endclass
