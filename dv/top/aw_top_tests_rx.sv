// header-only packets of one channel on feed A, tagged and padded to lengths around the minimum frame
class aw_test_rx_tagged_min extends aw_test;
  localparam int CHAN = 12;
  localparam int SETTLE = 300;
  aw_feed_pkg::aw_feed_rx_model rx;
  bit [63:0] committed[$];
  int frames_checked;

  function new(aw_env env);
    super.new(env);
    rx = new();
    rx.set_default_maps();
  endfunction

  // last commit record of every packet of the channel
  task watch_commits();
    forever begin
      @(posedge ctl.clk);
      if (env.cm.valid === 1'b1 && env.cm.chan == CHAN && env.cm.last === 1'b1) committed.push_back(env.cm.seq);
    end
  endtask

  function bit was_committed(bit [63:0] s);
    foreach (committed[i]) if (committed[i] == s) return 1;
    return 0;
  endfunction

  static function void put_be(ref bit [7:0] b[], input int at, input bit [15:0] v);
    b[at]   = v[15:8];
    b[at+1] = v[7:0];
  endfunction

  // The header-only packet of sequence s with the IPv4 total length given, both checksums computed, a tag
  // inserted after the source address when asked, and zero padding up to len bytes.
  function aw_frame header_only(bit [63:0] s, int total, bit with_tag, int len);
    bit [255:0] none[$];
    aw_frame base = env.src.build(0, CHAN, env.src.session[CHAN], s, none);
    aw_frame f = new();
    bit [7:0] b[] = new[14 + total];
    bit [7:0] out[];
    bit [31:0] sum;
    bit [15:0] cs;
    int at = 0;
    foreach (b[i]) b[i] = base.data[i];
    put_be(b, 16, 16'(total));
    put_be(b, 24, 0);
    sum = 0;
    for (int i = 14; i < 34; i += 2) sum += {b[i], b[i+1]};
    put_be(b, 24, ~aw_feed_src::csum_add(sum));
    put_be(b, 38, 16'(total - 20));
    put_be(b, 40, 0);
    sum = 17 + (total - 20);
    for (int i = 26; i < 34; i += 2) sum += {b[i], b[i+1]};
    for (int i = 34; i < 14 + total; i += 2) sum += {b[i], (i + 1 < 14 + total) ? b[i+1] : 8'h00};
    cs = ~aw_feed_src::csum_add(sum);
    put_be(b, 40, (cs == 0) ? 16'hFFFF : cs);

    if (len < b.size() + (with_tag ? 4 : 0)) begin
      aw_report::fail("tb", $sformatf("frame of %0d bytes asked padded to %0d", b.size() + (with_tag ? 4 : 0), len));
      len = b.size() + (with_tag ? 4 : 0);
    end
    out = new[len];
    foreach (out[i]) out[i] = 0;
    for (int i = 0; i < 12; i++) out[at++] = b[i];
    if (with_tag) begin
      out[at++] = 8'h81;
      out[at++] = 8'h00;
      out[at++] = 8'h20;
      out[at++] = 8'(100 + CHAN);
    end
    for (int i = 12; i < b.size(); i++) out[at++] = b[i];
    f.set_bytes(out);
    f.chan = CHAN;
    f.seq = s;
    f.session = env.src.session[CHAN];
    return f;
  endfunction

  task read_counters(output bit [31:0] v[14]);
    for (int k = 0; k <= 13; k++) env.apb.read(16'h0100 + 4 * k, v[k]);
  endtask

  task read_applied(output bit [31:0] v);
    env.apb.read(16'h0100 + 4 * (32 + 0), v);
  endtask

  // One frame on feed A alone. The receiver model gives its cause, and the channel's sequence advances
  // only when it passes. Every receiver counter moves by the model's count.
  task one_frame(string what, aw_frame f, output bit accepted);
    bit [31:0] counts_start[14];
    bit [31:0] counts_end[14];
    bit [31:0] applied_start;
    bit [31:0] applied_end;
    bit user[];
    aw_feed_pkg::aw_feed_pkt p;
    int unsigned passed = env.feed_mon[0].passed;
    int cause;
    int length = 8 * (f.beats() - 1) + $countones(f.keep[f.beats()-1]);
    user = new[f.beats()];
    foreach (user[i]) user[i] = 0;
    cause = rx.judge(0, f.data, f.keep, user, p);
    accepted = cause == aw_feed_pkg::AW_RX_PASS;
    read_counters(counts_start);
    read_applied(applied_start);
    env.line_a.push(f);
    wait_lines();
    cycles(SETTLE);
    read_counters(counts_end);
    read_applied(applied_end);
    frames_checked++;

    if (counts_end[0] - counts_start[0] != 1)
      aw_report::fail("counter", $sformatf("%s: counter 0 (frames on feed A) grew by %0d", what,
                                           counts_end[0] - counts_start[0]));
    for (int k = 3; k <= 13; k++) begin
      int expected = (cause == k - 2) ? 1 : 0;
      if (counts_end[k] - counts_start[k] != expected)
        aw_report::fail("counter", $sformatf(
                        "%s (%0d bytes): counter %0d (%s) grew by %0d, expected %0d, model cause %s", what, length, k,
                        aw_feed_pkg::aw_rx_cause_name(k - 2), counts_end[k] - counts_start[k], expected,
                        aw_feed_pkg::aw_rx_cause_name(cause)));
    end
    if ((env.feed_mon[0].passed - passed == 1) != accepted)
      aw_report::fail("model", $sformatf("%s: the top-level receiver check and the receiver model differ", what));
    if (applied_end - applied_start != (accepted ? 1 : 0))
      aw_report::fail("sequence", $sformatf("%s: counter 32 (applied on feed A) grew by %0d, expected %0d", what,
                                            applied_end - applied_start, accepted ? 1 : 0));
    if (was_committed(f.seq) != accepted)
      aw_report::fail("sequence", $sformatf("%s: sequence %0d %s, the model %s it", what, f.seq,
                                            was_committed(f.seq) ? "committed" : "not committed",
                                            accepted ? "applies" : "drops"));
    aw_report::measure($sformatf("cause_%s", what), cause);
  endtask

  // the next sequence of the channel, taken only by a frame that passes
  task header_only_frame(string what, int total, bit with_tag, int len);
    aw_frame f = header_only(env.src.seq[CHAN], total, with_tag, len);
    bit accepted;
    bit [255:0] none[$];
    env.store.put(CHAN, f.seq, none);
    one_frame(what, f, accepted);
    if (accepted) env.src.seq[CHAN] += 1;
  endtask

  task message_frame(string what);
    bit [255:0] msgs[$];
    bit accepted;
    aw_frame f;
    msgs.push_back(aw_make_msg(4, CHAN, 0, 0, 0, 0, 0));
    f = env.src.build(0, CHAN, env.src.session[CHAN], env.src.seq[CHAN], msgs);
    env.store.put(CHAN, f.seq, msgs);
    one_frame(what, f, accepted);
    if (accepted) env.src.seq[CHAN] += 1;
  endtask

  virtual task body();
    bit [255:0] none[$];
    bring_up();
    fork
      watch_commits();
    join_none

    // the channel's first packet, then only feed A and no other traffic
    void'(env.src.send(CHAN, none, 1, 0));
    wait_lines();
    cycles(SETTLE);
    keepalive_on = 0;
    wait_lines();
    cycles(SETTLE);

    header_only_frame("untagged_60", 44, 0, 60);
    header_only_frame("tagged_64", 44, 1, 64);
    header_only_frame("tagged_63", 44, 1, 63);
    header_only_frame("tagged_65", 44, 1, 65);
    header_only_frame("untagged_64", 44, 0, 64);
    header_only_frame("tagged_60", 40, 1, 60);
    message_frame("heartbeat_after");
    header_only_frame("tagged_64_again", 44, 1, 64);
    message_frame("heartbeat_last");
    aw_report::measure("frames_checked", frames_checked);
    keepalive_on = 1;
    cycles(SETTLE);
  endtask
endclass
