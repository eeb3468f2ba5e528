package aw_feed_pkg;

  `include "aw_feed_model.sv"

  // register addresses used by the feed tests
  localparam bit [15:0] AW_FEED_STATUS = 16'h0008;
  localparam bit [15:0] AW_FEED_INST_ADDR = 16'h0080;
  localparam bit [15:0] AW_FEED_INST_CFG = 16'h0098;
  localparam bit [15:0] AW_FEED_INST_CMD = 16'h009C;
  localparam bit [15:0] AW_FEED_INST_DATA0 = 16'h0084;
  localparam bit [15:0] AW_FEED_MAP_GROUP = 16'h1000;
  localparam bit [15:0] AW_FEED_MAP_PORT = 16'h1004;
  localparam bit [15:0] AW_FEED_COUNTER = 16'h0100;
  localparam bit [15:0] AW_FEED_IRQ_STATUS = 16'h0010;
  localparam bit [15:0] AW_FEED_LINE_TIMEOUT = 16'h0020;
  localparam bit [15:0] AW_FEED_GAP_TIMER = 16'h0024;
  localparam bit [15:0] AW_FEED_RETRY_TIMER = 16'h0028;
  localparam bit [15:0] AW_FEED_RTX_DST_MAC_LO = 16'h0900;
  localparam bit [15:0] AW_FEED_RTX_DST_MAC_HI = 16'h0904;
  localparam bit [15:0] AW_FEED_RTX_SRC_MAC_LO = 16'h0908;
  localparam bit [15:0] AW_FEED_RTX_SRC_MAC_HI = 16'h090C;
  localparam bit [15:0] AW_FEED_RTX_SRC_IP = 16'h0910;
  localparam bit [15:0] AW_FEED_RTX_DST_IP = 16'h0914;
  localparam bit [15:0] AW_FEED_RTX_PORTS = 16'h0918;
  localparam bit [15:0] AW_FEED_EVT_COUNT = 16'h0A00;
  localparam bit [15:0] AW_FEED_EVT_TIME_LO = 16'h0A04;
  localparam bit [15:0] AW_FEED_EVT_TIME_HI = 16'h0A08;
  localparam bit [15:0] AW_FEED_EVT_CODE = 16'h0A0C;
  localparam bit [15:0] AW_FEED_EVT_DATA = 16'h0A10;
  localparam bit [15:0] AW_FEED_EVT_POP = 16'h0A14;

  // counter indices
  localparam int AW_CNT_RX_FRAMES = 0;
  localparam int AW_CNT_RX_DROP = 2;
  localparam int AW_CNT_TABLE_MSGS = 14;
  localparam int AW_CNT_UNKNOWN = 15;
  localparam int AW_CNT_HEARTBEATS = 16;
  localparam int AW_CNT_APPLIED = 17;
  localparam int AW_CNT_SEQ = 32;
  localparam int AW_CNT_KILLS = 56;
  localparam int AW_CNT_REARMS = 57;
  localparam int AW_CNT_REARMS_REFUSED = 58;
  localparam int AW_CNT_RESYNCS = 59;
  localparam int AW_CNT_LINE_DOWN = 60;
  localparam int AW_CNT_EXE_REFUSED = 61;
  localparam int AW_CNT_RTX = 62;
  localparam int AW_CNT_EVT_LOST = 63;
  // events of a reset that the feed tests see: the reset kill and its mass-cancel
  localparam int AW_FEED_RESET_EVENTS = 2;

  // cause that the receiver must give each corpus kind
  function automatic int aw_kind_cause(string kind);
    case (kind)
      "good", "forged", "forged_edge", "session": return AW_RX_PASS;
      "mac": return AW_RX_MAC;
      "keep_mid", "keep_last": return AW_RX_KEEP;
      "trunc", "extra", "ip_len", "udp_len", "short_ip", "oversize": return AW_RX_LENGTH;
      "ethertype", "ip_version", "ihl", "mf", "frag", "proto": return AW_RX_PROTO;
      "ip_csum": return AW_RX_IP_CSUM;
      "udp_csum", "udp_zero": return AW_RX_UDP_CSUM;
      "no_map_group", "no_map_port", "cross_line": return AW_RX_NO_MAP;
      "chan": return AW_RX_CHAN;
      "version", "count", "count_max": return AW_RX_HEADER;
      "msg_type", "msg_len", "msg_status": return AW_RX_MSG;
      default: return -1;
    endcase
  endfunction

  function automatic bit aw_kind_is_claim(string kind);
    return kind == "forged" || kind == "forged_edge" || kind == "session";
  endfunction

  // one frame on a feed line
  class aw_feed_frame;
    static bit junk_lanes = 1;
    bit [7:0] data[];
    bit [7:0] keep[];
    bit user[];
    int line;
    string kind;
    int chan;
    longint unsigned seq;
    longint due;

    static function bit [3:0] nibble(byte c);
      if (c >= "a") return 4'(c - "a" + 10);
      if (c >= "A") return 4'(c - "A" + 10);
      return 4'(c - "0");
    endfunction

    function void set_hex(string hex);
      int n = hex.len() / 2;
      int beats = (n + 7) / 8;
      data = new[n];
      for (int i = 0; i < n; i++) data[i] = {nibble(hex[2*i]), nibble(hex[2*i+1])};
      keep = new[beats];
      user = new[beats];
      foreach (keep[b]) begin
        keep[b] = 8'hFF;
        user[b] = 0;
      end
      if (n % 8 != 0) keep[beats-1] = 8'((1 << (n % 8)) - 1);
    endfunction

    function void set_bytes(const ref bit [7:0] d[]);
      int n = d.size();
      int beats = (n + 7) / 8;
      data = d;
      keep = new[beats];
      user = new[beats];
      foreach (keep[b]) begin
        keep[b] = 8'hFF;
        user[b] = 0;
      end
      if (n % 8 != 0) keep[beats-1] = 8'((1 << (n % 8)) - 1);
    endfunction

    function aw_feed_frame copy();
      aw_feed_frame f = new();
      f.data = data;
      f.keep = keep;
      f.user = user;
      f.line = line;
      f.kind = kind;
      f.chan = chan;
      f.seq = seq;
      f.due = due;
      return f;
    endfunction

    function int beats();
      return keep.size();
    endfunction

    // lanes past the frame carry junk, which the receiver must ignore
    function bit [63:0] beat(int b);
      bit [63:0] v = junk_lanes ? {$urandom, $urandom} : 64'd0;
      for (int i = 0; i < 8; i++) if (8 * b + i < data.size()) v[8*i+:8] = data[8*b+i];
      return v;
    endfunction

    // sideband corruptions of the corpus kinds mac, keep_mid and keep_last
    function void apply_sideband();
      bit [7:0] bad_last[7] = '{8'h00, 8'h02, 8'h05, 8'h0E, 8'h80, 8'hFE, 8'h55};
      case (kind)
        "mac": user[$urandom_range(0, beats() - 1)] = 1;
        "keep_mid": keep[$urandom_range(0, beats() - 2)] = 8'($urandom_range(0, 254));
        "keep_last": keep[beats()-1] = bad_last[$urandom_range(0, 6)];
        default: ;
      endcase
    endfunction
  endclass

  // one packet of the corpus with its copies
  class aw_feed_packet;
    int chan;
    longint unsigned seq;
    bit [31:0] session;
    aw_feed_frame good[3];
    aw_feed_frame variant[$];

    function int slot();
      int n = 0;
      for (int l = 0; l < 2; l++) if (good[l] != null && good[l].beats() > n) n = good[l].beats();
      return n;
    endfunction
  endclass

  // corpus file of gen_corpus.py, one queue of packets per phase
  class aw_feed_corpus;
    aw_feed_packet phase[$][$];

    function bit load(string path);
      int fd;
      string text;
      aw_feed_packet pkt;
      aw_feed_packet cur[$];
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $error("feed corpus: cannot open %s (built by dv/scripts/gen_corpus.py)", path);
        return 0;
      end
      while ($fgets(text, fd) > 0) begin
        string tag;
        int chan;
        int line;
        longint unsigned seq;
        bit [31:0] session;
        string kind;
        string hex;
        aw_feed_frame f;
        if (text.len() < 1 || text[0] == "#" || text[0] == "\n") continue;
        case (text[0])
          "r": begin
            phase.push_back(cur);
            cur.delete();
            pkt = null;
          end
          "p": begin
            if ($sscanf(text, "%s %d %h %h", tag, chan, seq, session) != 4) begin
              $error("feed corpus: bad line in %s: %s", path, text);
              return 0;
            end
            pkt = new();
            pkt.chan = chan;
            pkt.seq = seq;
            pkt.session = session;
            cur.push_back(pkt);
          end
          "g", "v": begin
            if (pkt == null || $sscanf(text, "%s %d %s %s", tag, line, kind, hex) != 4) begin
              $error("feed corpus: bad line in %s: %s", path, text.substr(0, 40));
              return 0;
            end
            f = new();
            f.set_hex(hex);
            f.line = line;
            f.kind = kind;
            f.chan = pkt.chan;
            f.seq = pkt.seq;
            if (aw_kind_cause(kind) < 0) begin
              $error("feed corpus: unknown kind %s", kind);
              return 0;
            end
            if (tag == "g") pkt.good[line] = f;
            else pkt.variant.push_back(f);
          end
          default: begin
            $error("feed corpus: bad line in %s: %s", path, text.substr(0, 40));
            return 0;
          end
        endcase
      end
      $fclose(fd);
      phase.push_back(cur);
      return 1;
    endfunction
  endclass

  typedef class aw_feed_env;

  // one line: sends each frame at its due cycle or as soon as the line is free
  class aw_feed_line_drv;
    virtual aw_axis_if #(1) vif;
    aw_feed_env env;
    int line;
    aw_feed_frame q[$];
    bit busy;
    int unsigned frames;
    int unsigned beats;
    int unsigned aborted;

    function new(int line, virtual aw_axis_if #(1) vif, aw_feed_env env);
      this.line = line;
      this.vif = vif;
      this.env = env;
    endfunction

    function void idle();
      vif.tvalid = 0;
      vif.tlast = 0;
      vif.tuser = 0;
      vif.tkeep = 0;
    endfunction

    task run();
      idle();
      forever begin
        aw_feed_frame f;
        bit cut;
        @(negedge vif.clk);
        if (env.in_reset) q.delete();
        if (q.size() == 0 || q[0].due > env.cycle) begin
          busy = q.size() != 0;
          idle();
          continue;
        end
        busy = 1;
        f = q.pop_front();
        cut = 0;
        for (int b = 0; b < f.beats(); b++) begin
          if (b != 0) @(negedge vif.clk);
          if (env.in_reset) begin
            cut = 1;
            break;
          end
          vif.tvalid = 1;
          vif.tdata = f.beat(b);
          vif.tkeep = f.keep[b];
          vif.tlast = b == f.beats() - 1;
          vif.tuser = f.user[b];
          do @(posedge vif.clk); while (!vif.tready && !env.in_reset);
          if (env.in_reset) begin
            cut = 1;
            break;
          end
          beats++;
        end
        if (cut) begin
          aborted++;
          idle();
          continue;
        end
        frames++;
        env.arrive(line, f, env.ctl != null ? longint'(env.ctl.ptp_time) : longint'(env.cycle * 2.56));
      end
    endtask
  endclass

  // apb4 requester for the feed tests
  class aw_feed_apb;
    virtual aw_apb_if vif;

    function new(virtual aw_apb_if vif);
      this.vif = vif;
    endfunction

    task access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = 4'hF;
      vif.pprot = 0;
      @(negedge vif.clk);
      vif.penable = 1;
      do @(posedge vif.clk); while (!vif.pready);
      rdata = vif.prdata;
      if (vif.pslverr) $error("feed apb: pslverr on %s 0x%04x", write ? "write" : "read", addr);
      @(negedge vif.clk);
      vif.psel = 0;
      vif.penable = 0;
    endtask

    task write(bit [15:0] addr, bit [31:0] data);
      bit [31:0] unused;
      access(1, addr, data, unused);
    endtask

    task read(bit [15:0] addr, output bit [31:0] data);
      access(0, addr, 0, data);
    endtask
  endclass

  class aw_feed_arrival;
    int line;
    longint cycle;
    longint ingress;
    aw_feed_frame f;
  endclass

  `include "aw_feed_rtx.sv"

  class aw_feed_env;
    virtual aw_axis_if #(1) vif[3];
    virtual aw_commit_if cm;
    // set by the testbench for the feed tests and for the m_rtx check
    virtual aw_apb_if apb_vif;
    virtual aw_ctl_if ctl;
    virtual aw_axis_if #(1) rtx;
    aw_feed_rtx rtx_agent;

    // knobs
    string corpus_path = "build/corpus/msgs.txt";
    int max_packets = 0;
    real loss[2] = '{0.01, 0.01};
    bit independent_loss = 0;
    int skew_cycles = 0;
    int lead = 0;
    int load_percent = 100;
    real corrupt_use = 0.5;
    real dup_rate = 0.0;
    int dup_slots = 64;
    real reorder_rate = 0.0;
    int reorder_span = 16;
    real recovery_rate = 0.0;
    int claim_after_cycles = 0;
    int drain_cycles = 40000;
    int n_inst = 16384;
    int n_configured = 1024;
    longint line_timeout_ns = 1000000;
    longint gap_timer_ns = 20000;
    longint retry_timer_ns = 250000;

    aw_feed_corpus corpus;
    aw_feed_rx_model rx;
    aw_feed_seq_model seq;
    aw_feed_line_drv drv[3];
    aw_feed_arrival arrivals[$];

    longint cycle;
    longint edge_ptp;
    // edge at which the last APB access completed
    longint apb_edge;
    longint phase_start;
    bit in_reset;
    bit started;
    bit trace;

    // counts
    int unsigned sent[3];
    longint first_seen[3] = '{-1, -1, -1};
    longint last_seen[3];
    int unsigned lost[2];
    int unsigned joint_lost;
    int unsigned dups_sent[2];
    int unsigned swaps[3];
    int unsigned variants_sent[string];
    int unsigned rx_drops[3][AW_RX_CAUSES];
    int unsigned passed[3];
    int unsigned seen_records;
    int unsigned mismatches;
    int unsigned heartbeat_unknown_mismatches;
    int unsigned unexpected;
    // records of each channel that differ from the model's stream or are not in it
    int unsigned chan_errors[AW_FEED_CHANNELS];
    int unsigned rtx_beats;
    int unsigned errors;
    bit mid_packet[AW_FEED_CHANNELS];
    int unsigned optional_dropped;
    // packets committed whole, in commit order, with their epoch
    longint unsigned committed_seq[AW_FEED_CHANNELS][$];
    bit [3:0] committed_epoch[AW_FEED_CHANNELS][$];
    longint committed_cycle[AW_FEED_CHANNELS][$];
    // one frame a test follows: its last beat's cycle and ingress time, and the frames of its channel
    // that passed the receivers from 'mark_from' until it arrived
    int mark_line = -1;
    int mark_chan;
    bit [31:0] mark_session;
    longint unsigned mark_seq;
    longint mark_from = -1;
    longint mark_cycle = -1;
    longint mark_ingress = -1;
    int unsigned mark_before;
    // ptp_time stamp of each channel's first resync event in the event log, -1 while none is read
    longint resync_stamp[AW_FEED_CHANNELS];
    // longest run of cycles without a commit record between these cycles
    longint idle_from = -1;
    longint idle_to = -1;
    longint idle_run;
    longint idle_run_max;

    function new(virtual aw_axis_if #(1) vif_a, virtual aw_axis_if #(1) vif_b, virtual aw_axis_if #(1) vif_r,
                 virtual aw_commit_if cm);
      vif[0] = vif_a;
      vif[1] = vif_b;
      vif[2] = vif_r;
      this.cm = cm;
      rx = new();
      rx.set_default_maps();
      seq = new();
      for (int l = 0; l < 3; l++) drv[l] = new(l, vif[l], this);
      foreach (resync_stamp[c]) resync_stamp[c] = -1;
      for (int l = 0; l < 3; l++) begin
        vif[l].tvalid = 0;
        vif[l].tlast = 0;
        vif[l].tkeep = 0;
        vif[l].tuser = 0;
        vif[l].tdata = 0;
      end
    endfunction

    // counts restart with the block's counters at a reset
    function void clear_counts();
      foreach (sent[l]) sent[l] = 0;
      foreach (rx_drops[l, c]) rx_drops[l][c] = 0;
      foreach (passed[l]) passed[l] = 0;
      foreach (first_seen[l]) first_seen[l] = -1;
      foreach (mid_packet[c]) mid_packet[c] = 0;
      foreach (chan_errors[c]) chan_errors[c] = 0;
      foreach (resync_stamp[c]) resync_stamp[c] = -1;
      foreach (committed_seq[c]) begin
        committed_seq[c].delete();
        committed_epoch[c].delete();
        committed_cycle[c].delete();
      end
      seq.reset();
    endfunction

    // counter values that the model predicts, and how far each may stray from them
    function void expected_counters(ref longint unsigned value[int], ref int unsigned slack[int]);
      int unsigned events = AW_FEED_RESET_EVENTS + seq.events.size();
      value.delete();
      slack.delete();
      for (int l = 0; l < 3; l++) value[AW_CNT_RX_FRAMES+l] = sent[l];
      for (int c = 1; c < AW_RX_CAUSES; c++) value[AW_CNT_RX_DROP+c] = rx_drops[0][c] + rx_drops[1][c] + rx_drops[2][c];
      value[AW_CNT_TABLE_MSGS] = seq.table_msgs;
      value[AW_CNT_UNKNOWN] = seq.unknown_msgs;
      value[AW_CNT_HEARTBEATS] = seq.heartbeats;
      value[AW_CNT_APPLIED] = seq.applied;
      for (int k = 18; k < 32; k++) value[k] = 0;
      for (int l = 0; l < 3; l++)
        for (int o = 0; o < 8; o++) begin
          value[AW_CNT_SEQ+8*l+o] = seq.outcome[l][o];
          slack[AW_CNT_SEQ+8*l+o] = seq.undecided[l];
        end
      value[AW_CNT_KILLS] = 1;
      value[AW_CNT_REARMS] = 0;
      value[AW_CNT_REARMS_REFUSED] = 0;
      value[AW_CNT_RESYNCS] = seq.resyncs;
      value[AW_CNT_LINE_DOWN] = seq.line_downs;
      value[AW_CNT_EXE_REFUSED] = 0;
      value[AW_CNT_RTX] = seq.request_frames;
      slack[AW_CNT_RTX] = seq.optional_requests;
      value[AW_CNT_EVT_LOST] = events > 1024 ? events - 1024 : 0;
    endfunction

    function void fail(string what);
      errors++;
      $error("feed: %s", what);
    endfunction

    // the last beat of a frame transferred at this edge
    function void arrive(int line, aw_feed_frame f, longint ingress);
      aw_feed_arrival a = new();
      a.line = line;
      a.cycle = cycle;
      a.ingress = ingress;
      a.f = f;
      arrivals.push_back(a);
      sent[line]++;
      if (first_seen[line] < 0) first_seen[line] = cycle;
      last_seen[line] = cycle;
    endfunction

    // judges arrivals in ingress order, A before B before recovery within one edge
    function void judge_arrivals();
      aw_feed_pkt passing[$];
      arrivals.sort() with (item.cycle * 4 + item.line);
      foreach (arrivals[i]) begin
        aw_feed_arrival a = arrivals[i];
        aw_feed_pkt p;
        int cause = rx.judge(a.line, a.f.data, a.f.keep, a.f.user, p);
        if (trace)
          $display("feed trace: cycle %0d ingress %0d ns line %0d frame %s chan %0d seq 0x%0h beats %0d: %s", a.cycle,
                   a.ingress, a.line, a.f.kind, a.f.chan, a.f.seq, a.f.beats(), aw_rx_cause_name(cause));
        if (cause != aw_kind_cause(a.f.kind))
          fail($sformatf("corpus frame of kind %s judged %s by the model (line %0d channel %0d)", a.f.kind,
                         aw_rx_cause_name(cause), a.line, a.f.chan));
        if (cause != AW_RX_PASS) begin
          rx_drops[a.line][cause]++;
          continue;
        end
        passed[a.line]++;
        seq.line_frame(a.line, a.cycle, a.ingress);
        p.ingress = a.ingress;
        p.beat_edge = a.cycle;
        passing.push_back(p);
        if (mark_line >= 0 && p.chan == mark_chan) begin
          if (mark_cycle < 0 && p.line == mark_line && p.session == mark_session && p.seq == mark_seq) begin
            mark_cycle = a.cycle;
            mark_ingress = a.ingress;
          end else if (mark_cycle < 0 && mark_from >= 0 && a.cycle > mark_from) mark_before++;
        end
      end
      arrivals.delete();
      for (int i = 0; i < passing.size();) begin
        int same = i;
        while (same < passing.size() && passing[same].ingress == passing[i].ingress) same++;
        for (int k = i; k < same; k++) seq.declare_by_other(passing[k]);
        for (int k = i; k < same; k++) seq.packet(passing[k]);
        i = same;
      end
    endfunction

    static function bit same_rec(aw_feed_rec e, aw_feed_rec r);
      bit epoch_ok = e.epoch == r.epoch || (e.owed != 0 && int'(4'(e.epoch - r.epoch)) <= e.owed);
      bit same = e.seq == r.seq && epoch_ok && e.op == r.op && e.last == r.last;
      if (e.op != 0) same = same && e.inst == r.inst && e.unknown == r.unknown;
      return same;
    endfunction

    function void count_record(aw_feed_rec r);
      if (r.op == 0) ;
      else if (r.unknown) seq.unknown_msgs++;
      else if (r.op == 4) seq.heartbeats++;
      else seq.table_msgs++;
      if (r.op >= 1 && r.op <= 3 && !r.unknown) seq.halted[r.inst] = r.status == 1;
      if (r.last) seq.applied++;
    endfunction

    function void compare(aw_feed_rec r);
      aw_feed_rec e;
      seen_records++;
      if (trace) $display("feed trace: cycle %0d commit %s", cycle, r.text());
      if (r.last) begin
        committed_seq[r.chan].push_back(r.seq);
        committed_epoch[r.chan].push_back(r.epoch);
        committed_cycle[r.chan].push_back(cycle);
      end
      forever begin
        if (seq.expected[r.chan].size() != 0 && same_rec(seq.expected[r.chan][0], r)) begin
          r.status = seq.expected[r.chan][0].status;
          owed_seen(seq.expected[r.chan][0], r);
          seq.record_done(seq.expected[r.chan].pop_front());
          count_record(r);
          mid_packet[r.chan] = !r.last;
          return;
        end
        // The rest of a stream that a resync cut short is dropped, never inside a packet. After several
        // resyncs in a row, whole packets of a later cut stream may still be applied, so the records are
        // dropped up to the first one that matches.
        if (seq.expected[r.chan].size() != 0 && seq.expected[r.chan][0].optional && !mid_packet[r.chan]) begin
          int upto = -1;
          foreach (seq.expected[r.chan][i]) begin
            if (!seq.expected[r.chan][i].optional) break;
            if ((i == 0 || seq.expected[r.chan][i-1].last) && same_rec(seq.expected[r.chan][i], r)) begin
              upto = i;
              break;
            end
          end
          if (upto > 0) begin
            repeat (upto) begin
              seq.record_done(seq.expected[r.chan].pop_front());
              optional_dropped++;
            end
            continue;
          end
          while (seq.expected[r.chan].size() != 0 && seq.expected[r.chan][0].optional) begin
            seq.record_done(seq.expected[r.chan].pop_front());
            optional_dropped++;
          end
          continue;
        end
        if (seq.watermark_resync(r.chan, r, edge_ptp)) continue;
        break;
      end
      if (seq.expected[r.chan].size() == 0) begin
        unexpected++;
        chan_errors[r.chan]++;
        if (unexpected <= 10) fail($sformatf("applied record not in the model's stream: %s", r.text()));
        else errors++;
        return;
      end
      e = seq.expected[r.chan].pop_front();
      seq.record_done(e);
      chan_errors[r.chan]++;
      begin
        // a heartbeat whose only difference is its unknown flag is counted apart, so that
        // other mismatches stay visible past the first few
        bit heartbeat_only = e.op == 4 && r.op == 4 && e.seq == r.seq && e.epoch == r.epoch && e.inst == r.inst &&
            e.last == r.last && e.unknown != r.unknown;
        if (heartbeat_only) begin
          heartbeat_unknown_mismatches++;
          if (heartbeat_unknown_mismatches <= 3) fail($sformatf("applied %s, model %s", r.text(), e.text()));
          else errors++;
        end else begin
          mismatches++;
          if (mismatches <= 10) fail($sformatf("applied %s, model %s", r.text(), e.text()));
          else errors++;
        end
      end
    endfunction

    // The first record that shows every owed advance made ends the channel's owed state. A later
    // record of a packet queued while advances were owed must show them too.
    function void owed_seen(aw_feed_rec e, aw_feed_rec r);
      aw_feed_chan st = seq.ch[r.chan];
      if (e.owed == 0) return;
      if (r.epoch == e.epoch) begin
        if (st.owed != 0) begin
          st.owed = 0;
          st.advanced_at = e.ingress;
        end
      end else if (st.owed == 0)
        fail($sformatf("record with epoch %0d after the owed advances to %0d were seen: %s", r.epoch, e.epoch, r.text()));
    endfunction

    task watch();
      forever begin
        @(negedge vif[0].clk);
        if (!in_reset) seq.tick(edge_ptp);
        judge_arrivals();
        if (cm.valid === 1'b1) begin
          aw_feed_rec r = new();
          r.chan = cm.chan;
          r.seq = cm.seq;
          r.epoch = cm.epoch;
          r.inst = cm.inst;
          r.op = cm.op;
          r.unknown = cm.unknown;
          r.last = cm.last;
          if (in_reset) begin
            fail($sformatf("commit during reset or initialization: %s", r.text()));
          end else compare(r);
        end
        if (idle_from >= 0 && cycle >= idle_from && cycle < idle_to) begin
          if (cm.valid === 1'b1) idle_run = 0;
          else idle_run++;
          if (idle_run > idle_run_max) idle_run_max = idle_run;
        end
        if (rtx != null && rtx.tvalid === 1'b1 && rtx.tready === 1'b1) rtx_beats++;
        if (rtx_agent != null && !in_reset) rtx_agent.check_owed(edge_ptp);
      end
    endtask

    // Counted at the falling edge, so every driver that sees a transfer at a rising edge reads
    // the same cycle number.
    // beat log of line A for short cases
    task trace_beats();
      forever begin
        @(posedge vif[0].clk);
        if (vif[0].tvalid === 1'b1)
          $display("feed beat: cycle %0d line 0 tready %b tdata %016h tkeep %02h tlast %b tuser %b", cycle,
                   vif[0].tready, vif[0].tdata, vif[0].tkeep, vif[0].tlast, vif[0].tuser);
      end
    endtask

    task count_cycles();
      forever begin
        @(negedge vif[0].clk);
        cycle++;
      end
    endtask

    // ptp_time as the block samples it at each rising edge
    task sample_ptp();
      bit held = 1;
      forever begin
        @(posedge vif[0].clk);
        if (ctl != null) edge_ptp = longint'(ctl.ptp_time);
        else edge_ptp = longint'(cycle * 2.56);
        if (apb_vif != null && apb_vif.psel && apb_vif.penable && apb_vif.pready) apb_edge = cycle;
        if (ctl == null) continue;
        // line decisions count their edges from the release of rst_n
        if (ctl.rst_n !== 1'b1) begin
          held = 1;
          continue;
        end
        if (held) seq.line_release(cycle);
        held = 0;
        seq.line_edge(cycle, edge_ptp);
        seq.observe(cycle, ctl.seq_evt_valid, ctl.seq_evt_code, ctl.seq_evt_data);
      end
    endtask

    // for a testbench that resets the block itself: call at the assertion and after initialization
    task enter_reset();
      in_reset = 1;
      repeat (2) @(negedge vif[0].clk);
      clear_counts();
    endtask

    function void leave_reset();
      in_reset = 0;
    endfunction

    task start();
      if (started) return;
      started = 1;
      if (rtx != null) rtx.tready = 1;
      seq.n_inst = n_inst;
      seq.n_configured = n_configured;
      seq.line_timeout_ns = line_timeout_ns;
      seq.gap_timer_ns = gap_timer_ns;
      seq.retry_timer_ns = retry_timer_ns;
      if (rtx != null && rtx_agent == null) rtx_agent = new(this, rtx);
      if ($test$plusargs("feed_beats"))
        fork
          trace_beats();
        join_none
      fork
        count_cycles();
        sample_ptp();
        if (rtx_agent != null) rtx_agent.monitor();
        if (rtx_agent != null && rtx_agent.respond) rtx_agent.drive_ready();
        watch();
        drv[0].run();
        drv[1].run();
        drv[2].run();
      join_none
    endtask

    function bit load();
      corpus = new();
      return corpus.load(corpus_path);
    endfunction

    function void place(int line, aw_feed_frame f, longint due);
      aw_feed_frame c;
      c = f.copy();
      c.due = due;
      c.apply_sideband();
      drv[line].q.push_back(c);
    endfunction

    // lays one phase of the corpus onto the lines, starting at cycle 'start'
    function void schedule(int phase, longint start);
      longint t = start;
      int lag = 1 - lead;
      int base[2];
      int n = corpus.phase[phase].size();
      base[lead] = 0;
      base[lag] = skew_cycles;
      if (max_packets > 0 && max_packets < n) n = max_packets;
      seq.n_inst = n_inst;
      seq.n_configured = n_configured;
      for (int i = 0; i < n; i++) begin
        aw_feed_packet p = corpus.phase[phase][i];
        aw_feed_frame chosen = null;
        bit gone[2];
        int slot = p.slot();
        if (rtx_agent != null) rtx_agent.remember(p.chan, p.session, p.seq, p.good[0]);

        foreach (p.variant[k]) begin
          aw_feed_frame v = p.variant[k];
          if (chosen != null || v.line > 1) continue;
          if (aw_kind_is_claim(v.kind)) begin
            if (t - start >= claim_after_cycles && (v.kind != "forged_edge" || v.line == lead)) chosen = v;
          end else if ($urandom_range(0, 9999) < int'(corrupt_use * 10000)) chosen = v;
        end

        for (int l = 0; l < 2; l++) gone[l] = $urandom_range(0, 99999) < int'(loss[l] * 100000);
        if (gone[0] && gone[1] && !independent_loss) gone[$urandom_range(0, 1)] = 0;
        if (chosen != null) begin
          gone[0] = 0;
          gone[1] = 0;
        end
        if (gone[0] && gone[1]) joint_lost++;

        for (int l = 0; l < 2; l++) begin
          if (gone[l]) begin
            lost[l]++;
            continue;
          end
          if (chosen != null && chosen.line == l) begin
            place(l, chosen, t + base[l]);
            if (!variants_sent.exists(chosen.kind)) variants_sent[chosen.kind] = 0;
            variants_sent[chosen.kind]++;
          end else place(l, p.good[l], t + base[l]);
        end

        if (dup_rate > 0 && $urandom_range(0, 99999) < int'(dup_rate * 100000)) begin
          int l = $urandom_range(0, 1);
          if (!gone[l]) begin
            place(l, p.good[l], t + base[l] + slot * $urandom_range(1, dup_slots));
            dups_sent[l]++;
          end
        end

        if (p.good[2] != null && $urandom_range(0, 99999) < int'(recovery_rate * 100000))
          place(2, p.good[2], t + $urandom_range(0, 4 * skew_cycles + 4000));

        t += slot;
        if (load_percent < 100) t += $urandom_range(0, 2 * slot * (100 - load_percent) / load_percent);
      end

      for (int l = 0; l < 3; l++) begin
        drv[l].q.sort() with (item.due);
        if (reorder_rate > 0 && l < 2)
          for (int i = 0; i + 1 < drv[l].q.size(); i++)
            if ($urandom_range(0, 99999) < int'(reorder_rate * 100000)) begin
              int j = i + $urandom_range(1, reorder_span);
              aw_feed_frame f;
              longint due;
              if (j >= drv[l].q.size()) continue;
              due = drv[l].q[i].due;
              drv[l].q[i].due = drv[l].q[j].due;
              drv[l].q[j].due = due;
              f = drv[l].q[i];
              drv[l].q[i] = drv[l].q[j];
              drv[l].q[j] = f;
              swaps[l]++;
            end
      end
    endfunction

    function void sort_lines();
      for (int l = 0; l < 3; l++) drv[l].q.sort() with (item.due);
    endfunction

    function bit lines_busy();
      for (int l = 0; l < 3; l++) if (drv[l].q.size() != 0 || drv[l].busy) return 1;
      return 0;
    endfunction

    function int pending_records();
      int n = 0;
      for (int c = 0; c < AW_FEED_CHANNELS; c++) n += seq.expected[c].size();
      return n;
    endfunction

    // sends one phase and waits until the model's records are all seen
    task run_phase(int phase);
      start();
      phase_start = cycle + 16;
      schedule(phase, phase_start);
      do @(negedge vif[0].clk); while (lines_busy());
      drain();
    endtask

    // Held packets and open gaps also wait out the declaration by time and every retry, so a
    // hole revealed by the last packets of a run is still recovered. The wait stops short of the
    // run's cycle limit so that the final checks can report what is left.
    task drain();
      longint waited = 0;
      longint applying = 0;
      longint settle = longint'(real'(gap_timer_ns + AW_FEED_PTP_GRACE_NS +
                                      (AW_FEED_RETRY_MAX + 1) * (retry_timer_ns + seq.timer_slack_ns)) / 2.56);
      longint limit = 0;
      if ($value$plusargs("max_cycles=%d", limit)) limit -= cycle + 30000;
      else limit = drain_cycles + settle;
      if (limit > drain_cycles + settle) limit = drain_cycles + settle;
      forever begin
        bit recovering = seq.held_total() != 0 || seq.open_gaps() != 0;
        if (!recovering && (pending_records() == 0 || applying >= drain_cycles)) break;
        if (recovering && waited >= limit) break;
        if (!recovering) applying++;
        @(negedge vif[0].clk);
        waited++;
      end
      // late extra records show up here
      repeat (200) @(negedge vif[0].clk);
    endtask

    task run();
      if (corpus == null && !load()) begin
        errors++;
        return;
      end
      run_phase(0);
    endtask

    // the model's stream is fully seen, with nothing left held
    function void final_check();
      for (int c = 0; c < AW_FEED_CHANNELS; c++) begin
        int owed = 0;
        foreach (seq.expected[c][i]) if (!seq.expected[c][i].optional) owed++;
        if (owed != 0)
          fail($sformatf("channel %0d: %0d records of the model never applied, first %s", c, owed,
                         seq.expected[c][0].text()));
      end
      if (seq.held_total() != 0) begin
        fail($sformatf("model still holds %0d packets: a hole was never filled", seq.held_total()));
        foreach (seq.ch[c]) begin
          aw_feed_chan st = seq.ch[c];
          longint unsigned lowest;
          if (st.held.num() == 0) continue;
          void'(st.held.first(lowest));
          $display("feed: channel %0d E 0x%0h epoch %0d highest 0x%0h, %0d held from 0x%0h, %0d holes", c,
                   st.expect_seq, st.epoch, st.highest, st.held.num(), lowest, st.holes.size());
          foreach (st.holes[i])
            $display("feed: channel %0d hole 0x%0h to 0x%0h revealed at %0d ns on line %0d", c, st.holes[i].lo,
                     st.holes[i].hi, st.holes[i].reveal, st.holes[i].line);
        end
      end
      if (seq.open_gaps() != 0) fail($sformatf("model still has %0d gaps open", seq.open_gaps()));
      if (rtx_agent != null) rtx_agent.check_owed(edge_ptp + rtx_agent.slack_ns + 1);
      if (seq.outside != 0) fail($sformatf("%0d stimulus events outside the model", seq.outside));
    endfunction

    function void measure(string prefix);
      int unsigned drops[3];
      $display("MEASURE %s_packets_a %0d", prefix, sent[0]);
      $display("MEASURE %s_packets_b %0d", prefix, sent[1]);
      $display("MEASURE %s_packets_recovery %0d", prefix, sent[2]);
      for (int l = 0; l < 2; l++)
        $display("MEASURE %s_traffic_ns_%s %0d", prefix, l == 0 ? "a" : "b",
                 longint'((last_seen[l] - first_seen[l]) * 2.56));
      $display("MEASURE %s_losses_a %0d", prefix, lost[0]);
      $display("MEASURE %s_losses_b %0d", prefix, lost[1]);
      $display("MEASURE %s_skew_ns %0d", prefix, longint'(skew_cycles * 2.56));
      $display("MEASURE %s_duplicates_sent %0d", prefix, dups_sent[0] + dups_sent[1]);
      $display("MEASURE %s_reorders_sent %0d", prefix, swaps[0] + swaps[1]);
      $display("MEASURE %s_frames_cut_by_reset %0d", prefix, drv[0].aborted + drv[1].aborted + drv[2].aborted);
      $display("MEASURE %s_applied %0d", prefix, seq.applied);
      $display("MEASURE %s_records %0d", prefix, seen_records);
      $display("MEASURE %s_duplicates %0d", prefix, seq.duplicates);
      $display("MEASURE %s_held %0d", prefix, seq.held_count);
      $display("MEASURE %s_fill_latest_ns %0d", prefix, seq.late_fill_max);
      for (int l = 0; l < 3; l++)
        for (int c = 1; c < AW_RX_CAUSES; c++) drops[l] += rx_drops[l][c];
      $display("MEASURE %s_rx_drops_a %0d", prefix, drops[0]);
      $display("MEASURE %s_rx_drops_b %0d", prefix, drops[1]);
      $display("MEASURE %s_rtx_beats %0d", prefix, rtx_beats);
      $display("MEASURE %s_record_mismatches %0d", prefix, mismatches);
      $display("MEASURE %s_heartbeat_unknown_mismatches %0d", prefix, heartbeat_unknown_mismatches);
      $display("MEASURE %s_unexpected_records %0d", prefix, unexpected);
    endfunction
  endclass

  typedef class aw_feed_tests;

  `include "aw_feed_plan.sv"

  // top-level feed tests; the testbench hands over the environment with apb_vif, ctl and rtx set
  class aw_feed_tests;
    static aw_feed_apb apb;

    static task wait_cycles(aw_feed_env env, int n);
      repeat (n) @(negedge env.vif[0].clk);
    endtask

    // releases the reset, waits for initialization and programs maps and instruments
    static task bring_up(aw_feed_env env);
      bit [31:0] status;
      int polls = 0;
      env.in_reset = 1;
      wait_cycles(env, 20);
      for (int l = 0; l < 3; l++)
        if (env.vif[l].tready !== 1'b0) env.fail($sformatf("line %0d tready high during reset", l));
      env.ctl.rst_n = 1;
      do begin
        wait_cycles(env, 64);
        apb.read(AW_FEED_STATUS, status);
        polls++;
      end while (!status[0] && polls < 2000);
      if (!status[0]) begin
        env.fail("STATUS.INIT_DONE never set");
        return;
      end
      wait_cycles(env, 2);
      if (env.vif[0].tready !== 1'b1 || env.vif[1].tready !== 1'b1 || env.vif[2].tready !== 1'b1)
        env.fail("feed tready low after initialization");
      env.in_reset = 0;
      apb.write(AW_FEED_LINE_TIMEOUT, 32'(env.line_timeout_ns));
      apb.write(AW_FEED_GAP_TIMER, 32'(env.gap_timer_ns));
      apb.write(AW_FEED_RETRY_TIMER, 32'(env.retry_timer_ns));
      // only tests that expect requests program the request registers
      if (env.rtx_agent != null && env.rtx_agent.respond) begin
        aw_feed_rtx_regs g = env.rtx_agent.regs;
        apb.write(AW_FEED_RTX_DST_MAC_LO, g.dst_mac[31:0]);
        apb.write(AW_FEED_RTX_DST_MAC_HI, {16'd0, g.dst_mac[47:32]});
        apb.write(AW_FEED_RTX_SRC_MAC_LO, g.src_mac[31:0]);
        apb.write(AW_FEED_RTX_SRC_MAC_HI, {16'd0, g.src_mac[47:32]});
        apb.write(AW_FEED_RTX_SRC_IP, g.src_ip);
        apb.write(AW_FEED_RTX_DST_IP, g.dst_ip);
        apb.write(AW_FEED_RTX_PORTS, {g.src_port, g.dst_port});
      end
      for (int r = 0; r < 3; r++)
        for (int c = 0; c < AW_FEED_CHANNELS; c++) begin
          apb.write(AW_FEED_MAP_GROUP + 16'(256 * r + 8 * c), env.rx.group[r][c]);
          apb.write(AW_FEED_MAP_PORT + 16'(256 * r + 8 * c), {env.rx.enable[r][c], 15'd0, env.rx.port[r][c]});
        end
      for (int i = 0; i < env.n_configured; i++) begin
        apb.write(AW_FEED_INST_ADDR, i);
        apb.write(AW_FEED_INST_CFG, {21'd0, 3'((i / 32) % 8), 3'd0, 5'(i % 32)});
        apb.write(AW_FEED_INST_CMD, 2);
      end
    endtask

    // The agents of a top-level test that builds its own traffic, with every request answered, and the
    // block's bring-up. Any other knob, such as the line timeout, must be set before the call, because the
    // bring-up programs the timers.
    static task start_directed(aw_feed_env env, int n_configured, int ready_percent, int rtt_cycles);
      apb = new(env.apb_vif);
      if (env.rtx_agent == null) env.rtx_agent = new(env, env.rtx);
      env.rtx_agent.regs.randomize_fields();
      env.n_configured = n_configured;
      env.rtx_agent.respond = 1;
      env.rtx_agent.ready_percent = ready_percent;
      env.rtx_agent.rtt_cycles = rtt_cycles;
      env.start();
      bring_up(env);
    endtask

    // asserts the reset in mid-traffic and brings the block up again
    // The reset is asserted 1 ns after a rising edge, so the sample at the following falling edge
    // already sees the block in reset.
    static task reset_block(aw_feed_env env, int cycles);
      @(posedge env.vif[0].clk);
      #1;
      env.ctl.rst_n = 0;
      env.enter_reset();
      wait_cycles(env, cycles);
      bring_up(env);
    endtask

    static function string corpus_dir();
      string dir;
      if (!$value$plusargs("corpus=%s", dir)) dir = "build/corpus";
      return dir;
    endfunction

    static task run(string name, aw_feed_env env);
      int packets;
      apb = new(env.apb_vif);
      if (env.ctl == null || env.apb_vif == null) begin
        env.fail("feed tests need ctl and apb_vif in the environment");
        return;
      end
      if ($value$plusargs("feed_packets=%d", packets)) env.max_packets = packets;
      env.trace = $test$plusargs("feed_trace");
      if (env.rtx != null && env.rtx_agent == null) env.rtx_agent = new(env, env.rtx);
      env.rtx_agent.regs.randomize_fields();
      env.rtx_agent.selfcheck = $test$plusargs("feed_rtx_selfcheck");
      if (aw_feed_rec_tests::setup(name, env)) begin
        run_directed(name, env);
        return;
      end
      case (name)
        "feed_arb_joint": begin
          // DR-10: independent losses, so some packets are lost on both lines and recovered
          env.corpus_path = {corpus_dir(), "/arb.txt"};
          env.lead = $urandom_range(0, 1);
          env.skew_cycles = $urandom_range(0, 7812);
          env.loss = '{0.01, 0.01};
          env.independent_loss = 1;
          env.load_percent = 100;
          env.rtx_agent.respond = 1;
          env.rtx_agent.ready_percent = 70;
          env.rtx_agent.rtt_cycles = aw_feed_plan::us(20);
          env.rtx_agent.rtt_jitter = aw_feed_plan::us(10);
        end
        "feed_arb_target": begin
          env.corpus_path = {corpus_dir(), "/arb.txt"};
          env.lead = $urandom_range(0, 1);
          // 7,812 cycles is 19.999 us, the largest skew the gap timer allows
          env.skew_cycles = $urandom_range(0, 1) ? 7812 : $urandom_range(5000, 7812);
          env.loss = '{0.01, 0.01};
          env.load_percent = 100;
        end
        "feed_msgs": begin
          env.corpus_path = {corpus_dir(), "/msgs.txt"};
          env.lead = $urandom_range(0, 1);
          env.skew_cycles = $urandom_range(0, 3900);
          env.dup_rate = 0.005;
          env.reorder_rate = 0.005;
          env.recovery_rate = 1.0;
          env.load_percent = 90;
        end
        "feed_corrupt": begin
          env.corpus_path = {corpus_dir(), "/corrupt.txt"};
          env.lead = $urandom_range(0, 1);
          env.skew_cycles = $urandom_range(0, 3900);
          env.corrupt_use = 0.5;
          env.dup_rate = 0.005;
          env.recovery_rate = 1.0;
          env.load_percent = 85;
        end
        "feed_forged": begin
          env.corpus_path = {corpus_dir(), "/forged.txt"};
          env.lead = $urandom_range(0, 1);
          env.skew_cycles = $urandom_range(0, 3900);
          env.load_percent = 90;
        end
        "feed_session": begin
          env.corpus_path = {corpus_dir(), "/session.txt"};
          env.lead = $urandom_range(0, 1);
          env.skew_cycles = $urandom_range(0, 3900);
          env.load_percent = 90;
        end
        "feed_dr01": begin
          env.corpus_path = {corpus_dir(), "/dr01.txt"};
          env.lead = $urandom_range(0, 1);
          env.skew_cycles = $urandom_range(2000, 3900);
          env.loss[env.lead] = 0.03;
          env.loss[1-env.lead] = 0.01;
          env.load_percent = 95;
        end
        default: begin
          env.fail($sformatf("no feed test %s", name));
          return;
        end
      endcase
      if ($value$plusargs("feed_corrupt_use=%f", env.corrupt_use)) $display("feed: corrupt_use %f", env.corrupt_use);
      void'($value$plusargs("feed_load=%d", env.load_percent));
      if ($value$plusargs("feed_skew_cycles=%d", env.skew_cycles)) $display("feed: skew %0d cycles", env.skew_cycles);
      if ($test$plusargs("feed_zero_lanes")) aw_feed_frame::junk_lanes = 0;
      void'($value$plusargs("feed_configured=%d", env.n_configured));
      if ($test$plusargs("feed_heartbeat_id_checked")) env.seq.heartbeat_id_checked = 1;
      if ($test$plusargs("feed_only_a")) env.loss = '{0.0, 1.0};
      if ($test$plusargs("feed_clean")) begin
        env.loss = '{0.0, 0.0};
        env.skew_cycles = 0;
        env.dup_rate = 0;
        env.reorder_rate = 0;
        env.recovery_rate = 0;
        env.corrupt_use = 0;
        if ($test$plusargs("feed_only_a")) env.loss = '{0.0, 1.0};
      end
      // claims only once both lines have delivered
      if (name == "feed_forged" || name == "feed_session") env.claim_after_cycles = env.skew_cycles + 2000;
      if (!env.load()) begin
        env.errors++;
        return;
      end
      env.start();
      bring_up(env);

      if (env.trace) begin
        bit [31:0] v;
        apb.read(AW_FEED_MAP_GROUP + 16'(8 * 2), v);
        $display("feed trace: MAP_GROUP[0][2] 0x%08h", v);
        apb.read(AW_FEED_MAP_PORT + 16'(8 * 2), v);
        $display("feed trace: MAP_PORT[0][2] 0x%08h", v);
        apb.read(AW_FEED_STATUS, v);
        $display("feed trace: STATUS 0x%08h", v);
      end
      if (name == "feed_dr01") run_dr01(env);
      else env.run_phase(0);

      if (env.trace) begin
        bit [31:0] v;
        apb.read(AW_FEED_STATUS, v);
        $display("feed trace: STATUS 0x%08h", v);
      end
      env.final_check();
      check_counters(env, name);
      env.measure(name);
      if (name == "feed_corrupt") measure_corrupt(env);
      if (name == "feed_msgs") check_halted(env, name);
      if (name == "feed_forged") begin
        $display("MEASURE %s_jumps %0d", name, env.seq.jumps);
        if (env.variants_sent.exists("forged_edge"))
          $display("MEASURE %s_jumps_at_window_edge %0d", name, env.variants_sent["forged_edge"]);
      end
      if (name == "feed_session")
        $display("MEASURE %s_session_claims %0d", name, env.seq.session_claims);
      if (name == "feed_arb_joint") begin
        $display("MEASURE %s_joint_losses %0d", name, env.joint_lost);
        check_joint(env);
      end
      if (env.errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d feed errors", env.errors);
    endtask

    static task check_counters(aw_feed_env env, string name);
      longint unsigned value[int];
      int unsigned slack[int];
      bit [31:0] seen[int];
      int wrong = 0;
      env.expected_counters(value, slack);
      // counter 60 counts a down change at edge k from edge k + 4, and a read returns the value
      // held three edges before it completes
      foreach (value[k]) begin
        apb.read(AW_FEED_COUNTER + 16'(4 * k), seen[k]);
        if (k == AW_CNT_LINE_DOWN) value[k] = env.seq.line_downs_by(env.apb_edge - 7);
      end
      foreach (value[k]) begin
        longint diff = longint'(seen[k]) - longint'(32'(value[k]));
        longint allowed = slack.exists(k) ? longint'(slack[k]) : 0;
        if (diff > allowed || -diff > allowed) begin
          wrong++;
          env.fail($sformatf("COUNTER[%0d] reads %0d, model %0d%s", k, seen[k], value[k],
                             allowed != 0 ? $sformatf(" (%0d undecided)", allowed) : ""));
        end
      end
      // undecided outcomes move between outcomes of one line, never out of it
      for (int l = 0; l < 3; l++) begin
        longint unsigned total_seen = 0;
        longint unsigned total_model = 0;
        for (int o = 0; o < 8; o++) begin
          total_seen += seen[AW_CNT_SEQ+8*l+o];
          total_model += value[AW_CNT_SEQ+8*l+o];
        end
        if (total_seen != total_model) begin
          wrong++;
          env.fail($sformatf("line %0d: %0d packets judged by the sequencer, model %0d", l, total_seen, total_model));
        end
      end
      $display("MEASURE %s_counters_checked %0d", name, value.num());
      $display("MEASURE %s_counters_wrong %0d", name, wrong);
      $display("MEASURE %s_outcomes_undecided %0d", name,
               env.seq.undecided[0] + env.seq.undecided[1] + env.seq.undecided[2]);
    endtask

    // every configured entry's halted flag against the last quote, status or snapshot committed to it
    static task check_halted(aw_feed_env env, string name);
      int unsigned wrong = 0;
      int unsigned halted = 0;
      for (int i = 0; i < env.n_configured; i++) begin
        bit [31:0] word;
        bit want = env.seq.halted.exists(i) ? env.seq.halted[i] : 1'b0;
        apb.write(AW_FEED_INST_ADDR, i);
        apb.write(AW_FEED_INST_CMD, 1);
        apb.read(AW_FEED_INST_DATA0, word);
        if (want) halted++;
        if (word[1] != want) begin
          wrong++;
          if (wrong <= 10)
            env.fail($sformatf("instrument %0d: halted flag %0d, model %0d (last write %s)", i, word[1], want,
                               env.seq.halted.exists(i) ? "committed" : "none"));
        end
      end
      $display("MEASURE %s_entries_halted %0d", name, halted);
      $display("MEASURE %s_halted_flags_wrong %0d", name, wrong);
    endtask

    // DR-10: the first requests ask for exactly the packets lost on both lines
    static function void check_joint(aw_feed_env env);
      int unsigned asked = 0;
      foreach (env.seq.requests[i]) if (!env.seq.requests[i].retry) asked += env.seq.requests[i].count;
      $display("MEASURE feed_arb_joint_packets_requested %0d", asked);
      $display("MEASURE feed_arb_joint_request_frames %0d", env.rtx_agent.frames);
      if (env.joint_lost == 0) env.fail("no packet lost on both lines; the test did not reach its case");
      if (asked != env.joint_lost)
        env.fail($sformatf("%0d packets requested, %0d lost on both lines", asked, env.joint_lost));
    endfunction

    // the feed events in the event log against the model's; gap slots are not compared
    static task check_events(aw_feed_env env, string name);
      bit [31:0] count;
      int unsigned seen[string];
      int unsigned want[string];
      int unsigned closed_seen = 0;
      int unsigned popped = 0;
      apb.read(AW_FEED_EVT_COUNT, count);
      if (AW_FEED_RESET_EVENTS + env.seq.events.size() > 1000) begin
        $display("MEASURE %s_events_not_compared %0d", name, env.seq.events.size());
        return;
      end
      repeat (count) begin
        bit [31:0] code;
        bit [31:0] data;
        bit [31:0] time_lo;
        bit [31:0] time_hi;
        string k;
        apb.read(AW_FEED_EVT_CODE, code);
        apb.read(AW_FEED_EVT_DATA, data);
        if (code[7:0] == AW_EVT_RESYNC) begin
          apb.read(AW_FEED_EVT_TIME_LO, time_lo);
          apb.read(AW_FEED_EVT_TIME_HI, time_hi);
        end
        apb.write(AW_FEED_EVT_POP, 0);
        popped++;
        case (code[7:0])
          AW_EVT_RESYNC: begin
            k = $sformatf("resync cause %0d channel %0d", data[15:8], data[4:0]);
            if (env.resync_stamp[data[4:0]] < 0) env.resync_stamp[data[4:0]] = longint'({time_hi, time_lo});
          end
          AW_EVT_LINE_DOWN: k = $sformatf("line %0d down", data[1:0]);
          AW_EVT_LINE_UP: k = $sformatf("line %0d up", data[1:0]);
          AW_EVT_GAP_DECLARED: k = $sformatf("gap declared channel %0d", data[4:0]);
          AW_EVT_GAP_CLOSED: begin
            closed_seen++;
            continue;
          end
          default: continue;
        endcase
        seen[k] = seen.exists(k) ? seen[k] + 1 : 1;
      end
      foreach (env.seq.events[i]) begin
        aw_feed_event e = env.seq.events[i];
        string k;
        case (e.code)
          AW_EVT_RESYNC: k = $sformatf("resync cause %0d channel %0d", e.data[15:8], e.data[4:0]);
          AW_EVT_LINE_DOWN: k = $sformatf("line %0d down", e.data[1:0]);
          AW_EVT_LINE_UP: k = $sformatf("line %0d up", e.data[1:0]);
          AW_EVT_GAP_DECLARED: k = $sformatf("gap declared channel %0d", e.data[4:0]);
          default: continue;
        endcase
        want[k] = want.exists(k) ? want[k] + 1 : 1;
      end
      foreach (want[k])
        if (!seen.exists(k) || seen[k] != want[k])
          env.fail($sformatf("event log: %0d of '%s', model %0d", seen.exists(k) ? seen[k] : 0, k, want[k]));
      foreach (seen[k]) if (!want.exists(k)) env.fail($sformatf("event log: %0d of '%s', model none", seen[k], k));
      if (closed_seen < env.seq.gaps_completed || closed_seen > env.seq.gaps_declared)
        env.fail($sformatf("event log: %0d gaps closed, model %0d completed of %0d declared", closed_seen,
                           env.seq.gaps_completed, env.seq.gaps_declared));
      $display("MEASURE %s_events_read %0d", name, popped);
      begin
        bit [31:0] irq_status;
        bit [2:0] want_irq;
        apb.read(AW_FEED_IRQ_STATUS, irq_status);
        want_irq = {env.seq.line_downs_by(env.apb_edge - 6) != 0, env.seq.resyncs != 0, 1'b1};
        if (irq_status[2:0] != want_irq)
          env.fail($sformatf("IRQ_STATUS reads 0x%0h, model KILL 1, RESYNC %0d, LINE_DOWN %0d", irq_status[2:0],
                             want_irq[1], want_irq[2]));
      end
    endtask

    // a test that builds its own traffic
    static task run_directed(string name, aw_feed_env env);
      env.start();
      bring_up(env);
      aw_feed_rec_tests::run(name, env);
      end_checks(env, name);
      aw_feed_rec_tests::after_events(name, env);
      verdict(env, name);
    endtask

    // the closing checks of a test that builds its own traffic
    static task end_checks(aw_feed_env env, string name);
      env.final_check();
      check_counters(env, name);
      check_events(env, name);
    endtask

    // measures and the verdict line
    static function void verdict(aw_feed_env env, string name);
      env.measure(name);
      measure_recovery(env, name);
      if (env.errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d feed errors", env.errors);
    endfunction

    static function void measure_recovery(aw_feed_env env, string name);
      $display("MEASURE %s_gaps_declared %0d", name, env.seq.gaps_declared);
      $display("MEASURE %s_gaps_completed %0d", name, env.seq.gaps_completed);
      $display("MEASURE %s_requests_owed %0d", name, env.seq.request_frames);
      $display("MEASURE %s_requests_withdrawn %0d", name, env.seq.withdrawn_requests);
      $display("MEASURE %s_declared_by_evidence %0d", name, env.seq.evidence_declarations);
      $display("MEASURE %s_requests_seen %0d", name, env.rtx_agent.frames);
      $display("MEASURE %s_retries_seen %0d", name, env.rtx_agent.retries_seen);
      $display("MEASURE %s_request_delay_max_ns %0d", name, env.rtx_agent.max_delay_ns);
      $display("MEASURE %s_recovery_sent %0d", name, env.rtx_agent.sent_back);
      $display("MEASURE %s_recovery_hostile %0d", name, env.rtx_agent.hostile);
      $display("MEASURE %s_fills %0d", name, env.seq.fills);
      $display("MEASURE %s_resyncs %0d", name, env.seq.resyncs);
      for (int k = 1; k < 8; k++)
        if (env.seq.resync_cause[k] != 0) $display("MEASURE %s_resync_cause_%0d %0d", name, k, env.seq.resync_cause[k]);
      $display("MEASURE %s_claims_accepted %0d", name, env.seq.claims_accepted);
      $display("MEASURE %s_watermark_resyncs %0d", name, env.seq.watermark_resyncs);
      $display("MEASURE %s_watermark_packets_dropped %0d", name, env.seq.watermark_dropped);
      $display("MEASURE %s_gap_lists_max %0d", name, env.seq.gap_lists_max);
      $display("MEASURE %s_last_sequence_drops %0d", name, env.seq.last_seq_drops);
      $display("MEASURE %s_confirmations_refused %0d", name, env.seq.refused_confirms);
      $display("MEASURE %s_records_cut_by_resync %0d", name, env.optional_dropped);
    endfunction

    static function void measure_corrupt(aw_feed_env env);
      foreach (env.variants_sent[kind]) $display("MEASURE feed_corrupt_kind_%s %0d", kind, env.variants_sent[kind]);
      for (int c = 1; c < AW_RX_CAUSES; c++)
        $display("MEASURE feed_corrupt_cause_%s %0d", aw_rx_cause_name(c),
                 env.rx_drops[0][c] + env.rx_drops[1][c] + env.rx_drops[2][c]);
    endfunction

    // traffic with held packets, a reset, then traffic whose sequences recur
    static task run_dr01(aw_feed_env env);
      int held;
      longint reset_at;
      env.start();
      env.phase_start = env.cycle + 16;
      env.schedule(0, env.phase_start);
      reset_at = env.phase_start + env.skew_cycles + $urandom_range(8000, 14000);
      while (env.cycle < reset_at) @(negedge env.vif[0].clk);
      held = env.seq.held_total();
      $display("MEASURE feed_dr01_held_at_reset %0d", held);
      $display("MEASURE feed_dr01_applied_before_reset %0d", env.seq.applied);
      if (held == 0) env.fail("no packet held at the reset; the test did not reach its case");
      // records already due before the reset may appear or not; the rest must never appear
      reset_block(env, $urandom_range(4, 40));
      env.run_phase(1);
    endtask
  endclass

endpackage
