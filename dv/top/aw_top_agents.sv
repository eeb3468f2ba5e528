// apb4 requester
class aw_apb_master;
  virtual aw_apb_if vif;
  virtual aw_ctl_if ctl;
  semaphore lock;
  longint last_edge;
  int unsigned accesses;

  function new(virtual aw_apb_if vif, virtual aw_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
    lock = new(1);
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 4'hF;
    vif.pprot = 0;
  endfunction

  task access (bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit err,
               input bit at_posedge = 0, input bit [3:0] strb = 4'hF);
    lock.get();
    if (!at_posedge) @(negedge vif.clk);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    // reads ignore the strobe
    vif.pstrb = write ? strb : 4'($urandom);
    vif.pprot = $urandom;
    @(negedge vif.clk);
    vif.penable = 1;
    do @(posedge vif.clk); while (!vif.pready);
    last_edge = ctl.cycle;
    rdata = vif.prdata;
    err = vif.pslverr;
    accesses++;
    @(negedge vif.clk);
    vif.psel = 0;
    vif.penable = 0;
    lock.put();
  endtask

  task write(bit [15:0] addr, bit [31:0] data, bit expect_err = 0, bit [3:0] strb = 4'hF);
    bit [31:0] r;
    bit err;
    access (1, addr, data, r, err, 0, strb);
    if (err != expect_err)
      aw_report::fail("apb", $sformatf("write 0x%04x: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit err;
    access (0, addr, 0, data, err);
    if (err != expect_err)
      aw_report::fail("apb", $sformatf("read 0x%04x: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task check(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF, string what = "");
    bit [31:0] v;
    read(addr, v);
    if ((v & mask) != (expected & mask))
      aw_report::fail("register", $sformatf(
                      "%s 0x%04x read 0x%08x, expected 0x%08x (mask 0x%08x)", what, addr, v, expected, mask));
  endtask
endclass

// frame for an input stream
class aw_frame;
  bit [7:0] data[];
  bit [7:0] keep[];
  bit [5:0] user;
  int idle;
  int chan;
  longint seq;
  bit [31:0] session;

  function int beats();
    return keep.size();
  endfunction

  function void set_bytes(bit [7:0] bytes[]);
    int n = (bytes.size() + 7) / 8;
    int rest = bytes.size() % 8;
    data = new[n * 8];
    foreach (data[i]) data[i] = (i < bytes.size()) ? bytes[i] : 8'h00;
    keep = new[n];
    foreach (keep[i]) keep[i] = 8'hFF;
    if (rest != 0) keep[n-1] = 8'((1 << rest) - 1);
  endfunction

  function bit [63:0] beat(int b);
    bit [63:0] v;
    for (int i = 0; i < 8; i++) v[8*i+:8] = data[8*b+i];
    return v;
  endfunction
endclass

// input stream driver, drives at the falling edge and holds a beat until it transfers
class aw_stream_drv #(
    int W = 1
);
  virtual aw_axis_if #(.USER_W(W)) vif;
  virtual aw_ctl_if ctl;
  aw_frame q[$];
  aw_chan_watch watch;
  bit feed_line;
  bit busy;
  int unsigned frames;
  longint last_edge;
  // edge of the last beat of the frame being sent, known from its first beat on while tready stays high
  longint cur_end = -1;

  function new(virtual aw_axis_if #(.USER_W(W)) vif, virtual aw_ctl_if ctl);
    this.vif   = vif;
    this.ctl   = ctl;
    vif.tvalid = 0;
    vif.tdata  = 0;
    vif.tkeep  = 0;
    vif.tlast  = 0;
    vif.tuser  = 0;
  endfunction

  function void push(aw_frame f);
    q.push_back(f);
  endfunction

  function void flush();
    q.delete();
  endfunction

  task run();
    forever begin
      aw_frame f;
      if (q.size() == 0) begin
        busy = 0;
        @(negedge vif.clk);
        vif.tvalid = 0;
        continue;
      end
      busy = 1;
      f = q.pop_front();
      repeat (f.idle) begin
        @(negedge vif.clk);
        vif.tvalid = 0;
      end
      for (int b = 0; b < f.beats(); b++) begin
        @(negedge vif.clk);
        vif.tvalid = 1;
        vif.tdata  = f.beat(b);
        vif.tkeep  = f.keep[b];
        vif.tlast  = b == f.beats() - 1;
        vif.tuser  = f.user;
        if (b == 0) cur_end = longint'(ctl.cycle) + f.beats() - 1;
        do @(posedge vif.clk); while (!vif.tready);
      end
      frames++;
      last_edge = ctl.cycle;
      if (feed_line && watch != null) watch.frame_in(f.chan, f.seq, f.session, ctl.cycle);
    end
  endtask
endclass

// ready of an output: always high, or high with a probability in percent
class aw_ready_drv #(
    int W = 1
);
  virtual aw_axis_if #(.USER_W(W)) vif;
  int percent = 100;

  function new(virtual aw_axis_if #(.USER_W(W)) vif);
    this.vif   = vif;
    vif.tready = 1;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      vif.tready = (percent >= 100) ? 1'b1 : ($urandom_range(0, 99) < percent);
    end
  endtask
endclass

// one message seen on an output
class aw_out_frame;
  bit [7:0] data[];
  bit [7:0] keep[$];
  bit [5:0] user[$];
  int beats;
  longint first_valid;
  longint first_xfer;
  longint last_xfer;
  bit ready_at_first;
endclass

class aw_out_mon #(
    int W = 1
);
  virtual aw_axis_if #(.USER_W(W)) vif;
  string name;
  aw_out_frame cur;
  bit valid_seen;
  bit prev_stall;
  bit [63:0] prev_data;
  bit [7:0] prev_keep;
  bit prev_last;
  bit [W-1:0] prev_user;
  int beat_count;

  function new(string name, virtual aw_axis_if #(.USER_W(W)) vif);
    this.name = name;
    this.vif = vif;
    cur = new();
  endfunction

  // called at every rising edge; returns a frame when its last beat transferred
  function aw_out_frame sample (longint e);
    aw_out_frame done = null;
    if (prev_stall && (!vif.tvalid || vif.tdata != prev_data || vif.tkeep != prev_keep ||
                       vif.tlast != prev_last || vif.tuser != prev_user))
      aw_report::fail("axis", $sformatf("%s payload changed while stalled at edge %0d", name, e));
    prev_stall = vif.tvalid && !vif.tready;
    prev_data  = vif.tdata;
    prev_keep  = vif.tkeep;
    prev_last  = vif.tlast;
    prev_user  = vif.tuser;
    if (!vif.tvalid) return null;
    if (!valid_seen) begin
      valid_seen = 1;
      cur.first_valid = e;
      cur.ready_at_first = vif.tready;
    end
    if (!vif.tready) return null;
    if (cur.beats == 0) cur.first_xfer = e;
    cur.data = new[cur.data.size() + 8] (cur.data);
    for (int i = 0; i < 8; i++) cur.data[cur.data.size()-8+i] = vif.tdata[8*i+:8];
    cur.keep.push_back(vif.tkeep);
    cur.user.push_back(6'(vif.tuser));
    cur.beats++;
    beat_count = cur.beats;
    if (vif.tlast) begin
      cur.last_xfer = e;
      done = cur;
      cur = new();
      valid_seen = 0;
      beat_count = 0;
    end
    return done;
  endfunction

  function void reset();
    prev_stall = 0;
    valid_seen = 0;
  endfunction
endclass

// feed frames of the network convention, built with their checksums
class aw_feed_src;
  aw_stream_drv #(1) line[3];
  aw_msg_store store;
  bit [63:0] seq[32];
  bit [31:0] session[32];
  int unsigned packets;
  bit recovery_load;

  function new(aw_stream_drv#(1) a, aw_stream_drv#(1) b, aw_stream_drv#(1) r, aw_msg_store store);
    line[0] = a;
    line[1] = b;
    line[2] = r;
    this.store = store;
    for (int c = 0; c < 32; c++) begin
      seq[c] = 64'd1000 + c * 64'd17;
      session[c] = 32'h5E55_0000 + c;
    end
  endfunction

  static function bit [15:0] csum_add(bit [31:0] sum);
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return sum[15:0];
  endfunction

  static function void put_be(ref bit [7:0] b[], input int offset, input bit [31:0] v, input int size);
    for (int i = 0; i < size; i++) b[offset+i] = v[8*(size-1-i)+:8];
  endfunction

  function aw_frame build(int r, int c, bit [31:0] sess, bit [63:0] s, bit [255:0] msgs[$]);
    aw_frame f = new();
    int n = msgs.size();
    int total = 20 + 8 + 16 + 32 * n;
    int len = 14 + total;
    bit [7:0] b[];
    bit [31:0] sum;
    bit [15:0] cs;
    b = new[(len < 60) ? 60 : len];
    foreach (b[i]) b[i] = 0;
    put_be(b, 0, 32'h0100_5e64, 4);
    b[4] = 8'(r);
    b[5] = 8'(c);
    put_be(b, 6, 32'h0200_0000, 4);
    b[10] = 0;
    b[11] = 8'(r);
    put_be(b, 12, 16'h0800, 2);
    b[14] = 8'h45;
    put_be(b, 16, total, 2);
    put_be(b, 20, 16'h4000, 2);
    b[22] = 64;
    b[23] = 17;
    put_be(b, 26, {8'd10, 8'd0, 8'(r), 8'd1}, 4);
    put_be(b, 30, {8'd239, 8'd100, 8'(r), 8'(c)}, 4);
    sum = 0;
    for (int i = 14; i < 34; i += 2) sum += {b[i], b[i+1]};
    put_be(b, 24, ~csum_add(sum), 2);
    put_be(b, 34, 40000, 2);
    put_be(b, 36, 30000 + c, 2);
    put_be(b, 38, total - 20, 2);
    b[42] = 1;
    b[43] = 8'(c);
    aw_put(b, 44, n, 2);
    aw_put(b, 46, sess, 4);
    aw_put(b, 50, s, 8);
    for (int k = 0; k < n; k++) for (int j = 0; j < 32; j++) b[58+32*k+j] = msgs[k][8*j+:8];
    sum = 0;
    for (int i = 26; i < 34; i += 2) sum += {b[i], b[i+1]};
    sum += 17 + (total - 20);
    for (int i = 34; i < 14 + total; i += 2) sum += {b[i], (i + 1 < 14 + total) ? b[i+1] : 8'h00};
    cs = ~csum_add(sum);
    if (cs == 0) cs = 16'hFFFF;
    put_be(b, 40, cs, 2);
    f.set_bytes(b);
    f.chan = c;
    f.seq = s;
    f.session = sess;
    return f;
  endfunction

  // one packet of channel c, on line A and/or B
  function bit [63:0] send(int c, bit [255:0] msgs[$], bit on_a = 1, bit on_b = 1, int skip = 0);
    bit [63:0] s;
    seq[c] += skip;
    s = seq[c];
    seq[c] += 1;
    store.put(c, s, msgs);
    if (on_a) line[0].push(build(0, c, session[c], s, msgs));
    if (on_b) line[1].push(build(1, c, session[c], s, msgs));
    // recovery copies of packets already sent on the feed lines are load only, and are dropped
    if (recovery_load && line[2].q.size() < 2) line[2].push(build(2, c, session[c], s, msgs));
    packets++;
    return s;
  endfunction

  // resend an earlier sequence
  function void resend(int c, bit [63:0] s, bit [255:0] msgs[$], bit on_a = 1, bit on_b = 1);
    store.put(c, s, msgs);
    if (on_a) line[0].push(build(0, c, session[c], s, msgs));
    if (on_b) line[1].push(build(1, c, session[c], s, msgs));
  endfunction

  function int pending();
    return line[0].q.size() > line[1].q.size() ? line[0].q.size() : line[1].q.size();
  endfunction
endclass

// passive view of a feed line: frames that pass the receiver checks, with their messages
class aw_feed_mon;
  virtual aw_axis_if #(.USER_W(1)) vif;
  int line;
  bit [7:0] data[$];
  bit keep_bad;
  bit user_err;
  int unsigned passed;
  int unsigned dropped;

  function new(int line, virtual aw_axis_if #(.USER_W(1)) vif);
    this.line = line;
    this.vif  = vif;
  endfunction

  function void reset();
    data.delete();
    keep_bad = 0;
    user_err = 0;
  endfunction

  static function bit [15:0] be16(const ref bit [7:0] b[$], input int o);
    return {b[o], b[o+1]};
  endfunction

  // returns 1 at the last beat of a frame that passes; fields of the packet in the outputs
  function bit sample (aw_cfg_model cfg, output int chan, output bit [63:0] seq, output bit [31:0] session,
                       output bit [255:0] msgs[$]);
    bit [7:0] k;
    int n;
    bit ok;
    chan = 0;
    seq = 0;
    session = 0;
    msgs.delete();
    if (!(vif.tvalid && vif.tready)) return 0;
    k = vif.tkeep;
    if (vif.tuser[0]) user_err = 1;
    for (int i = 0; i < 8; i++) if (k[i]) data.push_back(vif.tdata[8*i+:8]);
    if (!vif.tlast) begin
      if (k != 8'hFF) keep_bad = 1;
    end else if (!(k inside {8'h01, 8'h03, 8'h07, 8'h0F, 8'h1F, 8'h3F, 8'h7F, 8'hFF})) begin
      keep_bad = 1;
    end
    if (!vif.tlast) return 0;
    ok = judge(cfg, chan, seq, session, msgs);
    if (ok) passed++;
    else dropped++;
    reset();
    return ok;
  endfunction

  function bit judge(aw_cfg_model cfg, output int chan, output bit [63:0] seq, output bit [31:0] session,
                     output bit [255:0] msgs[$]);
    int len = data.size();
    int ip;
    int total;
    int n;
    int found = -1;
    bit [31:0] sum;
    bit [31:0] dst;
    bit [15:0] port;
    msgs.delete();
    chan = 0;
    seq = 0;
    session = 0;
    if (user_err || keep_bad || len < 60) return 0;
    ip = 14;
    if (be16(data, 12) == 16'h8100) ip = 18;
    if (len > ((ip == 18) ? 1518 : 1514)) return 0;
    if (be16(data, ip - 2) != 16'h0800) return 0;
    total = be16(data, ip + 2);
    if (total < 28 || len < ip + total) return 0;
    if (len > ip + total && len != 60 && !(ip == 18 && len == 64)) return 0;
    if (be16(data, ip + 24) != total - 20) return 0;
    if (data[ip] != 8'h45 || data[ip+6][5] || {data[ip+6][4:0], data[ip+7]} != 0 || data[ip+9] != 17) return 0;
    sum = 0;
    for (int i = 0; i < 20; i += 2) sum += be16(data, ip + i);
    if (aw_feed_src::csum_add(sum) != 16'hFFFF) return 0;
    if (be16(data, ip + 26) == 0) return 0;
    sum = 0;
    for (int i = ip + 12; i < ip + 20; i += 2) sum += be16(data, i);
    sum += 17 + (total - 20);
    for (int i = ip + 20; i < ip + total; i += 2) sum += {data[i], (i + 1 < ip + total) ? data[i+1] : 8'h00};
    if (aw_feed_src::csum_add(sum) != 16'hFFFF) return 0;
    dst  = {data[ip+16], data[ip+17], data[ip+18], data[ip+19]};
    port = be16(data, ip + 22);
    for (int c = 0; c < 32 && found < 0; c++)
    if (cfg.map_port[line][c][31] && cfg.map_port[line][c][15:0] == port && cfg.map_group[line][c] == dst) found = c;
    if (found < 0) return 0;
    if (total - 28 < 16) return 0;
    if (data[ip+29] != found) return 0;
    n = {data[ip+31], data[ip+30]};
    if (data[ip+28] != 1 || total - 28 != 16 + 32 * n) return 0;
    for (int m = 0; m < n; m++) begin
      bit [255:0] v;
      for (int j = 0; j < 32; j++) v[8*j+:8] = data[ip+44+32*m+j];
      if (v[7:0] < 1 || v[7:0] > 4 || v[15:8] != 32) return 0;
      if (v[7:0] >= 1 && v[7:0] <= 3 && v[39:32] > 1) return 0;
      msgs.push_back(v);
    end
    chan = found;
    for (int i = 0; i < 4; i++) session[8*i+:8] = data[ip+32+i];
    for (int i = 0; i < 8; i++) seq[8*i+:8] = data[ip+36+i];
    return 1;
  endfunction
endclass
