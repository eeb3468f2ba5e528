class aw_env;
  virtual aw_axis_if #(.USER_W(1)) fa;
  virtual aw_axis_if #(.USER_W(1)) fb;
  virtual aw_axis_if #(.USER_W(1)) rr;
  virtual aw_axis_if #(.USER_W(6)) ord;
  virtual aw_axis_if #(.USER_W(1)) exe;
  virtual aw_axis_if #(.USER_W(1)) me;
  virtual aw_axis_if #(.USER_W(6)) ses;
  virtual aw_axis_if #(.USER_W(1)) rtx;
  virtual aw_apb_if apb_vif;
  virtual aw_commit_if cm;
  virtual aw_ctl_if ctl;
  virtual aw_hole_if hole;
  aw_feed_pkg::aw_feed_env feed_env;
  int unsigned n_inst;
  int unsigned buf_cells;

  aw_cfg_model cfg;
  aw_msg_store store;
  aw_tbl_model tbl;
  aw_kill_model kill;
  aw_line_model lines;
  aw_credit_model credit;
  aw_order_model model;
  aw_scoreboard sb;
  aw_apb_master apb;
  aw_stream_drv #(6) ord_drv;
  aw_stream_drv #(1) exe_drv;
  aw_stream_drv #(1) line_a;
  aw_stream_drv #(1) line_b;
  aw_stream_drv #(1) line_r;
  aw_ready_drv #(1) me_ready;
  aw_ready_drv #(6) ses_ready;
  aw_ready_drv #(1) rtx_ready;
  aw_out_mon #(1) me_mon;
  aw_out_mon #(6) ses_mon;
  aw_feed_src src;
  aw_feed_mon feed_mon[3];
  // lines driven by the testbench's own sender, or else by the feed environment
  bit own_lines = 1;

  bit in_reset = 1;
  bit init_done;
  longint release_edge;
  longint init_edge;
  event init_event;
  int resets;
  longint now;

  aw_order_rec inflight[$];
  aw_order_rec decided[$];
  bit [7:0] asm_data[];
  int asm_beats;
  bit asm_keep_bad;
  bit [7:0] exe_data[];
  int exe_beats;
  bit exe_keep_bad;
  int exe_in;
  // candidates of the last EXPOSURE_LO capture
  bit [63:0] expo_capture[$];
  int expo_reads;
  int orders_in;
  int id_next;

  // quote writes around the sample point: write edge = sample edge - 1, sample edge, sample edge + 1
  longint write_edges[int unsigned][$];
  int write_hits[3];
  int write_hits_class[8][3];
  // orders sampled in the last cycle before a gap threshold and in the first cycle at it
  int gap_hits[2];
  // per class: one cycle before the threshold, the first cycle at it, the cycle after
  int gap_hits_class[8][3];
  int kill_boundary_hits[2];
  bit [159:0] inst_read_expect;
  int rtx_beats;
  longint rtx_first;
  int rtx_frames;
  bit [7:0] rtx_data[$];
  aw_rtx_req rtx_reqs[$];
  aw_rtx_req rtx_log[$];
  int irq_checks;
  bit irq_prev;
  // rise of irq after the first decision point covered by the kill
  longint irq_delay_min = 1 << 30;
  longint irq_delay_max = -(1 << 30);
  bit trace;

  function new(virtual aw_axis_if #(.USER_W(1)) fa, virtual aw_axis_if #(.USER_W(1)) fb,
               virtual aw_axis_if #(.USER_W(1)) rr, virtual aw_axis_if #(.USER_W(6)) ord,
               virtual aw_axis_if #(.USER_W(1)) exe, virtual aw_axis_if #(.USER_W(1)) me,
               virtual aw_axis_if #(.USER_W(6)) ses, virtual aw_axis_if #(.USER_W(1)) rtx, virtual aw_apb_if apb_vif,
               virtual aw_commit_if cm, virtual aw_ctl_if ctl, int unsigned n_inst, int unsigned buf_cells);
    this.fa = fa;
    this.fb = fb;
    this.rr = rr;
    this.ord = ord;
    this.exe = exe;
    this.me = me;
    this.ses = ses;
    this.rtx = rtx;
    this.apb_vif = apb_vif;
    this.cm = cm;
    this.ctl = ctl;
    this.n_inst = n_inst;
    this.buf_cells = buf_cells;
    trace = $test$plusargs("trace");
    void'($value$plusargs("fail_print=%d", aw_report::print_limit));
    cfg = new(n_inst, buf_cells);
    store = new();
    tbl = new(n_inst, cfg, store);
    kill = new(cfg);
    tbl.watch.trace = trace;
    tbl.watch.events = kill.events;
    // at 1,024 cells or fewer the store holds every cell, so its limit cannot bind
    tbl.watch.aside.store_entries = (buf_cells > 1024) ? 1024 : 0;
    model = new(cfg, tbl, kill);
    credit = model.credit;
    lines = new(cfg, kill.events);
    lines.kill = kill;
    kill.lines = lines;
    kill.credit = credit;
    sb = new(kill);
    sb.credit = credit;
    sb.reset();
    apb = new(apb_vif, ctl);
    ord_drv = new(ord, ctl);
    exe_drv = new(exe, ctl);
    line_a = new(fa, ctl);
    line_b = new(fb, ctl);
    line_r = new(rr, ctl);
    line_a.feed_line = 1;
    line_b.feed_line = 1;
    line_a.watch = tbl.watch;
    line_b.watch = tbl.watch;
    me_ready = new(me);
    ses_ready = new(ses);
    rtx_ready = new(rtx);
    me_mon = new("m_me", me);
    ses_mon = new("m_ses", ses);
    src = new(line_a, line_b, line_r, store);
    feed_mon[0] = new(0, fa);
    feed_mon[1] = new(1, fb);
    feed_mon[2] = new(2, rr);
    rr.tvalid = 0;
    rr.tdata = 0;
    rr.tkeep = 0;
    rr.tlast = 0;
    rr.tuser = 0;
  endfunction

  task start();
    aw_time::ps_base = ctl.ps_base;
    fork
      forever begin
        @(posedge ctl.clk);
        step();
      end
      ord_drv.run();
      exe_drv.run();
      if (own_lines) line_a.run();
      if (own_lines) line_b.run();
      if (own_lines) line_r.run();
      me_ready.run();
      ses_ready.run();
      rtx_ready.run();
    join_none
  endtask

  function void enter_reset();
    resets++;
    inflight.delete();
    decided.delete();
    asm_beats = 0;
    asm_keep_bad = 0;
    asm_data = new[0];
    exe_beats = 0;
    exe_keep_bad = 0;
    exe_data = new[0];
    expo_capture.delete();
    sb.reset();
    tbl.reset();
    kill.reset();
    credit.reset();
    lines.reset();
    cfg.reset();
    me_mon.reset();
    ses_mon.reset();
    foreach (feed_mon[l]) feed_mon[l].reset();
    rtx_beats = 0;
    rtx_data.delete();
    rtx_reqs.delete();
    write_edges.delete();
    init_done = 0;
  endfunction

  function void quiet(string when);
    if (me.tvalid || ses.tvalid || rtx.tvalid)
      aw_report::fail("reset", $sformatf("output valid %s at edge %0d", when, now));
    if (ctl.irq) aw_report::fail("reset", $sformatf("irq high %s at edge %0d", when, now));
    if (fa.tready || fb.tready || rr.tready || ord.tready || exe.tready)
      aw_report::fail("reset", $sformatf("input tready high %s at edge %0d", when, now));
  endfunction

  function void step();
    aw_out_frame f;
    now = longint'(ctl.cycle);
    if (ctl.ptp_time != aw_time::ptp(now))
      aw_report::fail("tb", $sformatf("time base: ptp %0d, expected %0d", ctl.ptp_time, aw_time::ptp(now)));
    kill.pin_sample(ctl.kill_pin, now);
    if (!ctl.rst_n) begin
      if (!in_reset) enter_reset();
      in_reset = 1;
      // the random start state reaches the flops behind the reset synchronizer only at the first edge
      if (now > 0) quiet("in reset");
      if (apb_vif.psel && apb_vif.penable && apb_vif.pready)
        aw_report::fail("reset", $sformatf("pready high in reset at edge %0d", now));
      return;
    end
    if (in_reset) begin
      in_reset = 0;
      release_edge = now;
      lines.release_at(now);
    end
    if (!init_done) begin
      if (fa.tready || fb.tready || rr.tready || exe.tready) begin
        init_done = 1;
        init_edge = now;
        if (!(fa.tready && fb.tready && rr.tready && exe.tready))
          aw_report::fail("init", "input streams did not leave initialization together");
        if (now - release_edge > ((n_inst > buf_cells) ? n_inst : buf_cells) + 64 + 3)
          aw_report::fail("init", $sformatf("initialization took %0d cycles", now - release_edge));
        aw_report::measure("init_cycles", now - release_edge);
        void'(kill.latch(0, 0, AW_CAUSE_RESET, 0, 0, release_edge, now + 64));
        ->init_event;
      end else begin
        quiet("in initialization");
      end
    end else if (!(fa.tready && fb.tready && rr.tready && exe.tready)) begin
      aw_report::fail("ready", $sformatf("feed or execution-report tready low at edge %0d", now));
    end
    feed_step();
    lines.step(now);
    commit();
    hole_step();
    apb_step();
    exe_step();
    order_step();
    f = me_mon.sample(now);
    if (f != null) sb.frame(AW_ME, f);
    f = ses_mon.sample(now);
    if (f != null) sb.frame(AW_SES, f);
    if (rtx.tvalid && rtx.tready) begin
      if (rtx_beats == 0) rtx_first = now;
      rtx_beats++;
      for (int i = 0; i < 8; i++) if (rtx.tkeep[i]) rtx_data.push_back(rtx.tdata[8*i+:8]);
      if (rtx.tlast) begin
        if (rtx_beats != 8 || rtx.tkeep != 8'h0F)
          aw_report::fail("rtx", $sformatf("m_rtx frame of %0d beats, last tkeep 0x%02x", rtx_beats, rtx.tkeep));
        else rtx_request();
        rtx_frames++;
        rtx_beats = 0;
        rtx_data.delete();
      end
    end
    if (ctl.irq && !irq_prev && init_done && now - kill.last_latch < 50) begin
      if (now - kill.last_latch < irq_delay_min) irq_delay_min = now - kill.last_latch;
      if (now - kill.last_latch > irq_delay_max) irq_delay_max = now - kill.last_latch;
    end
    irq_prev = ctl.irq;
    if (init_done && now > kill.irq_unsure_until && now > lines.irq_unsure_until && lines.irq_known() &&
        cfg.irq_enable[1] == 0) begin
      bit expect_irq = (kill.irq_kill & cfg.irq_enable[0]) | (lines.irq_line_down & cfg.irq_enable[2]);
      irq_checks++;
      if (ctl.irq != expect_irq)
        aw_report::fail("irq", $sformatf(
                        "irq %0d at edge %0d, expected %0d (IRQ_STATUS KILL %0d LINE_DOWN %0d, IRQ_ENABLE 0x%0x)",
                        ctl.irq,
                        now,
                        expect_irq,
                        kill.irq_kill,
                        lines.irq_line_down,
                        cfg.irq_enable
                        ));
    end
  endfunction

  function void feed_step();
    int chan;
    bit [63:0] seq;
    bit [31:0] session;
    bit [255:0] msgs[$];
    for (int l = 0; l < 3; l++) begin
      if (!feed_mon[l].sample(cfg, chan, seq, session, msgs)) continue;
      lines.frame(l, now);
      tbl.watch.aside.frame(chan, aw_time::ptp(now));
      if (l < 2) tbl.watch.line_pass(chan, now);
      if (own_lines) begin
        if (l == 2) tbl.watch.fill_in(chan, seq, session, now);
        continue;
      end
      store.put(chan, seq, msgs);
      if (l < 2) tbl.watch.frame_in(chan, seq, session, now);
      else tbl.watch.fill_in(chan, seq, session, now);
    end
  endfunction

  function void commit();
    aw_commit_rec r;
    if (cm.valid !== 1'b1) return;
    r = new();
    r.edge_index = now;
    r.chan = cm.chan;
    r.seq = cm.seq;
    r.epoch = cm.epoch;
    r.inst = cm.inst;
    r.op = cm.op;
    r.unknown = cm.unknown;
    r.last = cm.last;
    tbl.apply(r);
    if (r.op != 0 && r.op != 4 && !r.unknown) begin
      write_edges[r.inst].push_back(now);
      if (write_edges[r.inst].size() > 8) void'(write_edges[r.inst].pop_front());
    end
  endfunction

  function void hole_step();
    if (hole == null || hole.valid !== 1'b1) return;
    tbl.watch.aside.record(now, hole.code, hole.chan, hole.stamp);
    while (tbl.watch.aside.faults.size() != 0) aw_report::fail("set-aside", tbl.watch.aside.faults.pop_front());
  endfunction

  function void apb_step();
    bit [15:0] a = apb_vif.paddr;
    bit [31:0] d = apb_vif.pwdata;
    if (!(apb_vif.psel && apb_vif.penable && apb_vif.pready)) return;
    if (!init_done && (a == 16'h0064 || (apb_vif.pwrite && (a == 16'h009C || a == 16'h0040 || a == 16'h0044))))
      aw_report::fail("init", $sformatf("access to 0x%04x completed during initialization at edge %0d", a, now));
    if (!apb_vif.pwrite) begin
      expo_read(a);
      return;
    end
    // a write with a partial strobe changes nothing
    if (apb_vif.pstrb != 4'hF) return;
    cfg.write(a, d);
    credit.apb_write(a, d);
    kill.apb_write(a, d, now);
    if (a == 16'h0010 && d[2]) lines.irq_clear(now);
    if (a == 16'h0020) lines.timeout_write(d, now);
    if (a == 16'h006C) lines.kill_auto_write(d, now);
    if (a == 16'h0200) lines.counter_clear(now);
    if (a == 16'h009C) begin
      case (d[1:0])
        2'd1: inst_read_expect = tbl.get(cfg.inst_addr).bits();
        2'd2: tbl.configure(cfg.inst_addr, cfg.inst_cfg[4:0], cfg.inst_cfg[10:8]);
        2'd3: tbl.remove(cfg.inst_addr);
        default: ;
      endcase
    end
  endfunction

  // EXPOSURE_LO captures within a few cycles before its completing edge, EXPOSURE_HI returns the capture
  function void expo_read(bit [15:0] a);
    bit [63:0] vals[$];
    bit [31:0] d = apb_vif.prdata;
    int c;
    bit [63:0] hits[$];
    if (a < 16'h3000 || a >= 16'h3200) return;
    c = a[8:3];
    expo_reads++;
    if (!a[2]) begin
      credit.expo_between(c, now - 8, now, vals);
      foreach (vals[i]) if (vals[i][31:0] == d) hits.push_back(vals[i]);
      if (hits.size() == 0)
        aw_report::fail("exposure", $sformatf(
                        "EXPOSURE_LO[%0d] read 0x%08x at edge %0d, model %s", c, d, now, expo_text(vals)));
      expo_capture = hits;
    end else begin
      foreach (expo_capture[i]) if (expo_capture[i][63:32] == d) hits.push_back(expo_capture[i]);
      if (hits.size() == 0)
        aw_report::fail("exposure", $sformatf(
                        "EXPOSURE_HI read 0x%08x at edge %0d, capture %s", d, now, expo_text(expo_capture)));
    end
  endfunction

  static function string expo_text(bit [63:0] vals[$]);
    string s = "";
    foreach (vals[i]) s = {s, $sformatf(" 0x%016x", vals[i])};
    return (s == "") ? " none" : s;
  endfunction

  static function bit [15:0] be16(const ref bit [7:0] b[$], input int o);
    return {b[o], b[o+1]};
  endfunction

  // a request frame against the Retransmission requests section and the RTX registers
  function void rtx_request();
    aw_rtx_req r = new();
    bit [31:0] sum = 0;
    bit [47:0] dst = {cfg.rtx[1][15:0], cfg.rtx[0]};
    bit [47:0] src_mac = {cfg.rtx[3][15:0], cfg.rtx[2]};
    string bad = "";
    for (int i = 0; i < 6; i++) begin
      if (rtx_data[i] != dst[8*(5-i)+:8]) bad = {bad, " dst-mac"};
      if (rtx_data[6+i] != src_mac[8*(5-i)+:8]) bad = {bad, " src-mac"};
    end
    if (be16(rtx_data, 12) != 16'h0800) bad = {bad, " ethertype"};
    if (rtx_data[14] != 8'h45) bad = {bad, " version-ihl"};
    if (be16(rtx_data, 16) != 44) bad = {bad, " total-length"};
    if (be16(rtx_data, 20) != 16'h4000) bad = {bad, " flags"};
    if (rtx_data[22] != 64 || rtx_data[23] != 17) bad = {bad, " ttl-protocol"};
    for (int i = 14; i < 34; i += 2) sum += be16(rtx_data, i);
    if (aw_feed_src::csum_add(sum) != 16'hFFFF) bad = {bad, " ip-checksum"};
    if ({rtx_data[26], rtx_data[27], rtx_data[28], rtx_data[29]} != cfg.rtx[4]) bad = {bad, " src-ip"};
    if ({rtx_data[30], rtx_data[31], rtx_data[32], rtx_data[33]} != cfg.rtx[5]) bad = {bad, " dst-ip"};
    if ({be16(rtx_data, 34), be16(rtx_data, 36)} != cfg.rtx[6]) bad = {bad, " ports"};
    if (be16(rtx_data, 38) != 24 || be16(rtx_data, 40) != 0) bad = {bad, " udp-length-checksum"};
    if (rtx_data[42] != 1 || rtx_data[43] > 31) bad = {bad, " header"};
    r.chan  = rtx_data[43];
    r.count = {rtx_data[45], rtx_data[44]};
    for (int i = 0; i < 4; i++) r.sess[8*i+:8] = rtx_data[46+i];
    for (int i = 0; i < 8; i++) r.first[8*i+:8] = rtx_data[50+i];
    r.e = rtx_first;
    if (r.count == 0 || r.count > 4096) bad = {bad, " count"};
    if (bad != "") aw_report::fail("rtx", $sformatf("request at edge %0d:%s", now, bad));
    // A hole may be declared by evidence at any edge from its reveal on, while its first request waits
    // for the gap timer, so the declaration's event is due from the reveal to the request.
    begin
      longint reveal_e = tbl.watch.reveal_edge_in(r.chan, r.first, r.first + r.count - 1);
      kill.events.add(8'h07, r.chan, 32'h1F, (reveal_e >= 0 && reveal_e < now - 200) ? reveal_e : now - 200, now + 8);
    end
    tbl.watch.declared(r.chan, r.first, r.first + r.count - 1);
    rtx_reqs.push_back(r);
    rtx_log.push_back(r);
  endfunction

  function void exe_step();
    if (exe.tvalid && exe.tready) begin
      exe_data = new[exe_data.size() + 8] (exe_data);
      for (int i = 0; i < 8; i++) exe_data[exe_data.size()-8+i] = exe.tdata[8*i+:8];
      exe_beats++;
      if (exe.tkeep != 8'hFF) exe_keep_bad = 1;
      if (exe.tlast) begin
        credit.exe_in(exe_data, exe_beats, exe_keep_bad, now);
        exe_in++;
        exe_data = new[0];
        exe_beats = 0;
        exe_keep_bad = 0;
      end
    end
    credit.exe_step(now);
  endfunction

  function void order_step();
    if (ord.tvalid && ord.tready) begin
      asm_data = new[asm_data.size() + 8] (asm_data);
      for (int i = 0; i < 8; i++) asm_data[asm_data.size()-8+i] = ord.tdata[8*i+:8];
      asm_beats++;
      if (ord.tkeep != 8'hFF) asm_keep_bad = 1;
      if (ord.tlast) begin
        aw_order_rec o = new();
        o.id = id_next++;
        o.e0 = now;
        o.data = asm_data;
        o.beats = asm_beats;
        o.keep_bad = asm_keep_bad;
        o.session = ord.tuser;
        o.t4 = aw_time::ptp(now + 4);
        model.parse(o);
        inflight.push_back(o);
        orders_in++;
        asm_data = new[0];
        asm_beats = 0;
        asm_keep_bad = 0;
      end
    end
    while (inflight.size() > 0 && now >= inflight[0].e0 + 12) decide(inflight.pop_front());
    foreach (inflight[i]) if (now == inflight[i].e0 + 5) model.sample(inflight[i]);
  endfunction

  function void decide(aw_order_rec o);
    model.decide(o);
    if (trace) $display("order %0d inst %0d edge0 %0d: %s", o.id, o.inst, o.e0, sb.describe(o));
    if (!o.malformed) count_write_hits(o);
    decided.push_back(o);
    if (o.gap_age >= 0 && o.gap_age >= o.gap_thresh - 3 && o.gap_age < o.gap_thresh + 3)
      gap_hits[o.gap_age>=o.gap_thresh] += 1;
    if (o.gap_age >= 0 && o.gap_age >= o.gap_thresh - 3 && o.gap_age < o.gap_thresh + 6)
      gap_hits_class[o.ent.cls][(o.gap_age-o.gap_thresh+3)/3] += 1;
    foreach (kill.mc_q[k]) begin
      if (kill.mc_q[k].cause != AW_CAUSE_APB || kill.mc_q[k].scope != 0) continue;
      if (o.e0 + 12 == kill.mc_q[k].latch_edge - 1) kill_boundary_hits[0] += 1;
      if (o.e0 + 12 == kill.mc_q[k].latch_edge) kill_boundary_hits[1] += 1;
    end
    sb.expect_order(o);
  endfunction

  function void count_write_hits(aw_order_rec o);
    longint d;
    if (!write_edges.exists(o.inst)) return;
    for (int k = 0; k < write_edges[o.inst].size(); k++) begin
      d = write_edges[o.inst][k] - o.e0 - 4;
      if (d >= 0 && d < 3) write_hits[d] += 1;
      if (d >= 0 && d < 3) write_hits_class[o.ent.cls][d] += 1;
      if (trace && d > -9 && d < 9) $display("write hit class %0d inst %0d offset %0d", o.ent.cls, o.inst, d);
    end
  endfunction

  function bit idle();
    return ord_drv.q.size() == 0 && !ord_drv.busy && inflight.size() == 0;
  endfunction
endclass
