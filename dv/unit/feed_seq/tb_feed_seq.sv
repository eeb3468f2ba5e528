`timescale 1ns / 1ps

module tb_feed_seq;

  `include "aw_defs.vh"

  localparam int BUF_CELLS = 4096;
  localparam int CELL_W = $clog2(BUF_CELLS);
  localparam int NL = 3;
  localparam int NC = 32;
  localparam int RELEASE_DELAY = 40;
  localparam int RX_DELAY = 4;
  // scan margin and a round of 32 channels, a slot, and the walk that issues
  // a marked declaration
  localparam int DECLARE_LATENCY = 96;
  localparam int NG = AW_N_GAP;
  localparam int unsigned CLAIM_RUN_MAX = AW_CLAIM_RUN_MAX;

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  logic [63:0] ptp_time = 64'd5_000_000;
  logic [31:0] cfg_line_timeout = 32'd1_000_000;
  logic [31:0] cfg_gap_timer = 32'd20_000;

  always #1.28 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ptp_time <= ptp_time + ((cycle % 25 < 14) ? 64'd3 : 64'd2);
  end

  // receiver side
  logic [NL-1:0] rx_desc_valid = '0;
  logic [NL*AW_CHAN_W-1:0] rx_desc_chan = '0;
  logic [NL*AW_FSESS_W-1:0] rx_desc_sess = '0;
  logic [NL*AW_SEQ_W-1:0] rx_desc_seq = '0;
  logic [NL*AW_MCNT_W-1:0] rx_desc_mcnt = '0;
  logic [NL*CELL_W-1:0] rx_desc_first = '0;
  logic [NL*CELL_W-1:0] rx_desc_last = '0;
  logic [NL*AW_TIME_W-1:0] rx_desc_time = '0;
  logic [NL-1:0] seq_rx_room;

  // packet buffer side
  logic pb_lop_ready = 1'b0;
  logic seq_init_done;
  logic seq_lop_valid;
  logic [4:0] pb_gap_idle = 5'd16;
  logic pb_gap_opened = 1'b0;
  logic [3:0] seq_lop_code;
  logic [CELL_W-1:0] seq_lop_pkt;
  logic [4:0] seq_lop_chan;
  logic [3:0] seq_lop_epoch;
  logic [2:0] seq_lop_slot;
  logic [127:0] seq_chan_epoch;
  logic [31:0] seq_rsy_pend;
  logic [2:0] seq_line_up;
  logic [1:0] seq_ev_valid;
  logic [5:0] seq_ev_code;
  logic [3:0] seq_ev_line;
  logic [9:0] seq_ev_chan;
  logic seq_hole_valid;
  logic [2:0] seq_hole_code;
  logic [4:0] seq_hole_chan;
  logic [63:0] seq_hole_lo;
  logic [63:0] seq_hole_hi;
  logic [63:0] seq_hole_time;
  logic [63:0] seq_hole_high;
  logic [2:0] seq_evt_valid;
  logic [23:0] seq_evt_code;
  logic [95:0] seq_evt_data;
  logic seq_rtx_sent;
  logic [63:0] m_rtx_tdata;
  logic [7:0] m_rtx_tkeep;
  logic m_rtx_tlast;
  logic m_rtx_tvalid;

  aw_feed_seq #(
      .BUF_CELLS(BUF_CELLS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_init_done(seq_init_done),
      .ptp_time(ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .cfg_gap_timer(cfg_gap_timer),
      // gaps are never retried, so the fill outcomes follow the op order alone
      .cfg_retry_timer(32'hffff_ffff),
      .cfg_rtx_dst_mac(48'd0),
      .cfg_rtx_src_mac(48'd0),
      .cfg_rtx_src_ip(32'd0),
      .cfg_rtx_dst_ip(32'd0),
      .cfg_rtx_src_port(16'd0),
      .cfg_rtx_dst_port(16'd0),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_chan(rx_desc_chan),
      .rx_desc_sess(rx_desc_sess),
      .rx_desc_seq(rx_desc_seq),
      .rx_desc_mcnt(rx_desc_mcnt),
      .rx_desc_first(rx_desc_first),
      .rx_desc_last(rx_desc_last),
      .rx_desc_time(rx_desc_time),
      .seq_rx_room(seq_rx_room),
      .seq_lop_valid(seq_lop_valid),
      .pb_lop_ready(pb_lop_ready),
      .seq_lop_code(seq_lop_code),
      .seq_lop_pkt(seq_lop_pkt),
      .seq_lop_chan(seq_lop_chan),
      .seq_lop_epoch(seq_lop_epoch),
      .seq_lop_slot(seq_lop_slot),
      .pb_watermark(1'b0),
      .pb_gap_idle(pb_gap_idle),
      .pb_gap_opened(pb_gap_opened),
      .tbl_cm_valid(1'b0),
      .tbl_cm_chan(5'd0),
      .tbl_cm_seq(64'd0),
      .tbl_cm_last(1'b0),
      .tbl_sweep_pass(1'b0),
      .seq_chan_epoch(seq_chan_epoch),
      .seq_rsy_pend(seq_rsy_pend),
      .seq_line_up(seq_line_up),
      .seq_ev_valid(seq_ev_valid),
      .seq_ev_code(seq_ev_code),
      .seq_ev_line(seq_ev_line),
      .seq_ev_chan(seq_ev_chan),
      .seq_hole_valid(seq_hole_valid),
      .seq_hole_code(seq_hole_code),
      .seq_hole_chan(seq_hole_chan),
      .seq_hole_lo(seq_hole_lo),
      .seq_hole_hi(seq_hole_hi),
      .seq_hole_time(seq_hole_time),
      .seq_hole_high(seq_hole_high),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt_code(seq_evt_code),
      .seq_evt_data(seq_evt_data),
      .seq_rtx_sent(seq_rtx_sent),
      .m_rtx_tdata(m_rtx_tdata),
      .m_rtx_tkeep(m_rtx_tkeep),
      .m_rtx_tlast(m_rtx_tlast),
      .m_rtx_tvalid(m_rtx_tvalid),
      .m_rtx_tready(1'b1)
  );

  // one packet as a receiver delivers it
  class packet;
    int line;
    int chan;
    bit [31:0] sess;
    longint unsigned seq;
    longint unsigned at;
    int pcell;
    bit [63:0] time_ns;
    longint unsigned delivered_at;

    function new(int line, int chan, bit [31:0] sess, longint unsigned seq, longint unsigned at);
      this.line = line;
      this.chan = chan;
      this.sess = sess;
      this.seq  = seq;
      this.at   = at;
    endfunction
  endclass

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned t;
    bit line_b;
  } hole_t;

  typedef struct {
    int code;
    int pcell;
    longint unsigned seq;
    int count;
    int cause;
    bit [31:0] sess;
    longint unsigned req_time;
  } exp_op_t;

  typedef struct {
    int code;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned t;
    longint unsigned high;
  } exp_hev_t;

  typedef struct {
    bit v;
    longint unsigned seq;
    bit [31:0] sess;
    longint unsigned t;
    longint unsigned next;
    int cnt;
    bit level;
    int unsigned run;
    int unsigned depth;
    longint unsigned made;
    bit quiet;
    bit contra;
  } claim_t;

  // sequencing rules of the specification, one descriptor at a time, every
  // advance and declaration taken whole
  class chan_ref;
    bit synced;
    bit [31:0] sess;
    longint unsigned e;
    longint unsigned hp;
    int held[longint unsigned];
    hole_t holes[$];
    // claims by slot: kind * 2 + line, kind 0 a jump and 1 a session change
    claim_t cl[4];
    bit lv[2];
    longint unsigned lseq[2];
    bit bv;
    bit accepted;
    bit aged;
    // each line's last packet of the channel, and a clear of a silent line's
    // claims whose event is still owed in this slot
    longint unsigned ltime[2];
    bit stale_ev;
    longint unsigned btime;
    longint unsigned blow;
    exp_op_t ops[$];
    exp_hev_t hev[$];
  endclass

  class seq_model;
    chan_ref ch[NC];
    bit exp_hold[int];
    bit exp_free[int];
    bit exp_fill[int];
    int out0[NL][$];
    int out1[NL][$];
    int verdicts[8];
    int outcomes[NL][8];
    int resyncs[8];
    int declares;
    int far_declares;
    int evidence_declares;
    int overflow_declares;
    int below_with_holes;
    int errors;
    longint unsigned gap_timer;
    longint unsigned line_timeout;
    bit [2:0] line_up;

    // gap slots of gap recovery, as the declarations reach it
    bit gap_v[NG];
    int gap_chan[NG];
    bit [31:0] gap_sess[NG];
    longint unsigned gap_next[NG];
    longint unsigned gap_last[NG];
    int fills;
    int gap_resyncs;
    int reached;

    function new();
      foreach (ch[c]) ch[c] = new();
      gap_timer = 20_000;
      line_timeout = 1_000_000;
    endfunction

    function void fail(string msg);
      errors++;
      $error("model: %s", msg);
    endfunction

    function void push_op(int c, int code, int pc, longint unsigned seq, int count, int cause,
                          bit [31:0] sess);
      exp_op_t o;
      o.code  = code;
      o.pcell = pc;
      o.seq   = seq;
      o.count = count;
      o.cause = cause;
      o.sess  = sess;
      o.req_time = 0;
      ch[c].ops.push_back(o);
    endfunction

    function void hev(int c, int code, longint unsigned lo, longint unsigned hi, longint unsigned t,
                      longint unsigned high);
      exp_hev_t h;
      h.code = code;
      h.lo = lo;
      h.hi = hi;
      h.t = t;
      h.high = high;
      ch[c].hev.push_back(h);
    endfunction

    function void outcome(int port, int line, int code, int c);
      if (port == 0) out0[line].push_back((code << 8) | c);
      else out1[line].push_back((code << 8) | c);
      outcomes[line][code]++;
      verdicts[code]++;
    endfunction

    // E moves over held successors
    function void advance(int c);
      chan_ref r;
      r = ch[c];
      while (r.held.exists(
          r.e
      )) begin
        push_op(c, AW_LOP_MOVE_HELD, r.held[r.e], r.e, 0, 0, r.sess);
        r.held.delete(r.e);
        r.e++;
      end
      if (r.e != ((r.holes.size() > 0) ? r.holes[0].lo : r.hp))
        fail($sformatf("channel %0d: E %0d stops short of the next hole", c, r.e));
    endfunction

    function void mark(int c);
      chan_ref r;
      hole_t   f;
      r = ch[c];
      f = r.holes.pop_front();
      if (f.lo != r.e) fail($sformatf("channel %0d: front hole at %0d, E %0d", c, f.lo, r.e));
      push_op(c, AW_LOP_GAP_DECLARE, 0, r.e, int'(f.hi - r.e + 1), 0, r.sess);
      r.ops[$].req_time = f.t + gap_timer + 1000;
      declares++;
      r.e = f.hi + 1;
      advance(c);
    endfunction

    function void resync(int c, int cause, longint unsigned s, bit [31:0] sess, longint unsigned t);
      chan_ref r;
      r = ch[c];
      push_op(c, AW_LOP_FREE_HELD, 0, 0, r.held.size(), 0, 0);
      push_op(c, AW_LOP_RESYNC, 0, s, 0, cause, sess);
      if (cause == AW_RSY_BELOW_E && r.holes.size() > 0) below_with_holes++;
      r.held.delete();
      r.holes.delete();
      // a new session or a resync below E clears every watchdog record
      if (sess != r.sess || cause == AW_RSY_BELOW_E) hev(c, AW_HEV_RESYNC, '1, '1, t, 0);
      else hev(c, AW_HEV_RESYNC, s, s, t, 0);
      // every resync clears the jump claims, and only a change of session
      // clears the session claims
      begin
        bit any;
        bit keep;
        int f;
        any = 1'b0;
        foreach (r.cl[k]) if (r.cl[k].v && !r.cl[k].quiet) any = 1'b1;
        keep = (sess == r.sess);
        r.cl[0].v = 1'b0;
        r.cl[1].v = 1'b0;
        if (!keep) begin
          r.cl[2].v = 1'b0;
          r.cl[3].v = 1'b0;
        end
        f = first_claim(r, -1, -1);
        if (any && f >= 0) hev(c, AW_HEV_CLAIM_OPEN, 0, 0, r.cl[f].t, 0);
        else if (any) hev(c, AW_HEV_CLAIM_CLEAR, 0, 0, t, 0);
      end
      r.lv[0] = 1'b0;
      r.lv[1] = 1'b0;
      r.bv = 1'b0;
      r.accepted = (cause == AW_RSY_CLAIM);
      r.e = s;
      r.hp = s;
      r.sess = sess;
      resyncs[cause]++;
    endfunction

    function void cancel_gaps(int c);
      for (int k = 0; k < NG; k++) if (gap_v[k] && gap_chan[k] == c) gap_v[k] = 1'b0;
    endfunction

    // a declaration as gap recovery takes it: a slot, or a resync of its own
    function void gap_declared(int c, bit [31:0] sess, longint unsigned seq, int count);
      int free;
      reached++;
      free = -1;
      for (int k = NG - 1; k >= 0; k--) if (!gap_v[k]) free = k;
      if (count > AW_GAP_MAX || free < 0) begin
        cancel_gaps(c);
        gap_resyncs++;
        return;
      end
      gap_v[free] = 1'b1;
      gap_chan[free] = c;
      gap_sess[free] = sess;
      gap_next[free] = seq;
      gap_last[free] = seq + count - 1;
    endfunction

    // the outcome of a fill candidate as gap recovery takes it
    function void fill_cand(int c, int line, bit [31:0] sess, longint unsigned seq);
      for (int k = 0; k < NG; k++) begin
        if (gap_v[k] && gap_chan[k] == c && gap_sess[k] == sess && gap_next[k] == seq &&
            seq <= gap_last[k]) begin
          outcome(1, line, AW_VERDICT_FILL, c);
          fills++;
          gap_next[k]++;
          if (gap_next[k] > gap_last[k]) gap_v[k] = 1'b0;
          return;
        end
      end
      outcome(1, line, (line == AW_LINE_R) ? AW_VERDICT_REC_DROP : AW_VERDICT_DUP, c);
    endfunction

    // slots left for a declaration by evidence: the free slots less the
    // declarations made and not yet at gap recovery. The arbiter learns of a
    // freed slot only when gap recovery has executed the operation that freed
    // it, which can be much later under list port stalls, so this is an upper
    // bound on what the arbiter sees.
    function int slots_left();
      int n;
      n = 0;
      foreach (gap_v[k]) if (!gap_v[k]) n++;
      return n - (declares - reached);
    endfunction

    function int in_hole(chan_ref r, longint unsigned s);
      foreach (r.holes[k]) if (s >= r.holes[k].lo && s <= r.holes[k].hi) return k;
      return -1;
    endfunction

    // a line is level with E when its highest packet of the current session
    // since the last resync is at least E - 1, or it has delivered none
    function bit level(chan_ref r, int line);
      return !r.lv[line] || r.lseq[line] + 1 >= r.e;
    endfunction

    longint unsigned made_count;

    // a jump claim whose lowest packet lies below E + 1024 has it at the
    // claim, as it moves up at the next judged feed packet
    function int unsigned depth(chan_ref r, int k);
      return (k < 2 && r.cl[k].seq - r.cl[k].depth < r.e + 1024) ? 0 : r.cl[k].depth;
    endfunction

    // the claim's lowest packet
    function longint unsigned lowest(chan_ref r, int k);
      return r.cl[k].seq - depth(r, k);
    endfunction

    // a jump claim below E + 1024 is no longer a jump
    function bit passed(chan_ref r, int k);
      return k < 2 && r.cl[k].v && r.cl[k].seq < r.e + 1024;
    endfunction

    function bit stands(chan_ref r, int k);
      return r.cl[k].v && !passed(r, k);
    endfunction

    // passed jump claims fall at a judged feed packet, and the watchdog hears
    // of it when one of them counted
    function void clear_passed(chan_ref r);
      for (int k = 0; k < 2; k++) begin
        r.cl[k].depth = depth(r, k);
        if (passed(r, k)) begin
          if (!r.cl[k].quiet) r.stale_ev = 1'b1;
          r.cl[k].v = 1'b0;
        end
      end
    endfunction

    // the standing claim made first, leaving out one slot and one line's slots
    function int first_claim(chan_ref r, int skip_slot, int skip_line);
      int f;
      f = -1;
      for (int k = 0; k < 4; k++)
      if (stands(r, k) && !r.cl[k].quiet && k != skip_slot && (k % 2) != skip_line)
        if (f < 0 || r.cl[k].made < r.cl[f].made) f = k;
      return f;
    endfunction

    function bit claim_accept(chan_ref r, packet p, output longint unsigned cs,
                              output bit [31:0] csess, output bit own_line);
      int own;
      int oth;
      bit own_claim;
      bit near;
      bit run_low;
      bit confirm;
      bit succ;
      own = ((p.sess != r.sess) ? 2 : 0) + p.line;
      oth = ((p.sess != r.sess) ? 2 : 0) + 1 - p.line;
      own_claim = stands(r, own) && r.cl[own].sess == p.sess;
      // only a packet at or above the other line's claim confirms it
      near = p.seq >= r.cl[oth].seq && p.seq - r.cl[oth].seq < 1024;
      // an own claim at or below the other claim whose run reaches it
      run_low = own_claim && r.cl[own].seq <= r.cl[oth].seq &&
          r.cl[oth].seq - r.cl[own].seq <= r.cl[own].run;
      // a contradicted claim is never confirmed, but still lends its run
      confirm = stands(r, oth) && !r.cl[oth].contra && r.cl[oth].sess == p.sess && near &&
          (p.seq == r.cl[oth].seq ||
           (r.cl[oth].level && !(own_claim && r.cl[own].seq > r.cl[oth].seq)) || run_low);
      succ = own_claim && p.seq == r.cl[own].next;
      cs = 0;
      csess = 0;
      // the accepting packet is dropped when its own line accepts alone, or
      // when it confirms from inside the claiming line's run above the claim
      own_line = !confirm || (p.seq != r.cl[oth].seq && p.seq - r.cl[oth].seq < r.cl[oth].run);
      // the point is a lowest packet, never below the lowest packet of a
      // lower claim of the confirming line whose run falls short, and the
      // lower of the two when that run reaches or the confirming line's
      // claim lies above
      if (confirm) begin
        if (run_low) cs = (lowest(r, own) < lowest(r, oth)) ? lowest(r, own) : lowest(r, oth);
        else if (own_claim && r.cl[own].seq < r.cl[oth].seq && lowest(r, own) > lowest(r, oth))
          cs = lowest(r, own);
        else if (own_claim && r.cl[own].seq > r.cl[oth].seq && lowest(r, own) < lowest(r, oth))
          cs = lowest(r, own);
        else cs = lowest(r, oth);
        csess = r.cl[oth].sess;
      end else if (succ && p.seq >= r.cl[own].seq && !r.cl[own].contra &&
                   ((r.cl[own].cnt == AW_JUMP_SUCC - 1 && !line_up[1-p.line] && (r.hp == r.e || p.sess != r.sess)) ||
                    p.time_ns - r.cl[own].t > line_timeout)) begin
        // the other line's claim above this one, or at or below it with a run
        // that reaches it, lends its lowest packet when that lies lower,
        // contradicted or not
        if (stands(r, oth) && r.cl[oth].sess == p.sess &&
            (r.cl[oth].seq > r.cl[own].seq || r.cl[own].seq - r.cl[oth].seq <= r.cl[oth].run) &&
            lowest(r, oth) < lowest(r, own))
          cs = lowest(r, oth);
        else cs = lowest(r, own);
        csess = r.cl[own].sess;
      end else begin
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void claim_update(int c, packet p);
      chan_ref r;
      int own;
      bit extend;
      bit one_below;
      bit low;
      r   = ch[c];
      own = ((p.sess != r.sess) ? 2 : 0) + p.line;
      extend = p.seq == r.cl[own].seq + r.cl[own].run && r.cl[own].run != CLAIM_RUN_MAX;
      one_below = p.seq + 1 == r.cl[own].seq;
      // 2 to 1023 below the claim, below its lowest packet, within the span
      low = p.seq + 1 < r.cl[own].seq && r.cl[own].seq - p.seq < 1024 && p.seq < lowest(r, own) &&
          r.cl[own].seq - p.seq + r.cl[own].run <= CLAIM_RUN_MAX;
      // a claim younger than the line timeout keeps its session, unless it is
      // contradicted
      if (stands(r, own) && r.cl[own].sess != p.sess && !r.cl[own].contra &&
          p.time_ns - r.cl[own].t <= line_timeout)
        return;
      if (stands(r, own) && r.cl[own].sess == p.sess &&
          !(r.cl[own].contra && !extend && !one_below && !low)) begin
        // a claim keeps its first time, and moves down by one only
        if (p.seq != r.cl[own].next || r.cl[own].contra) r.cl[own].cnt = 0;
        else if (r.cl[own].cnt != AW_JUMP_SUCC - 1) r.cl[own].cnt++;
        // the run takes precedence over the lowest packet in a full span
        r.cl[own].depth = depth(r, own);
        if (one_below) begin
          if (r.cl[own].run != CLAIM_RUN_MAX) r.cl[own].run++;
          if (r.cl[own].depth != 0) r.cl[own].depth--;
          r.cl[own].seq = p.seq;
        end else if (extend) begin
          if (r.cl[own].depth + r.cl[own].run == CLAIM_RUN_MAX) r.cl[own].depth--;
          r.cl[own].run++;
        end else if (low) begin
          r.cl[own].depth = int'(r.cl[own].seq - p.seq);
        end
        r.cl[own].next = p.seq + 1;
        // a contradicted claim counts again from this packet, as the newest
        if (r.cl[own].contra) begin
          int f;
          f = first_claim(r, own, -1);
          if (f >= 0) hev(c, AW_HEV_CLAIM_OPEN, p.seq, p.seq, r.cl[f].t, 0);
          else hev(c, AW_HEV_CLAIM_OPEN, p.seq, p.seq, p.time_ns, 0);
          r.stale_ev = 1'b0;
          r.cl[own].contra = 1'b0;
          r.cl[own].quiet = 1'b0;
          r.cl[own].t = p.time_ns;
          r.cl[own].made = made_count++;
        end
      end else begin
        int f;
        int unsigned keep;
        // a contradicted claim younger than the line timeout, replaced by a
        // packet above its lowest packet and less than 1024 from the claim,
        // hands that lowest packet on while the span allows
        keep = 0;
        if (stands(r, own) && r.cl[own].sess == p.sess && r.cl[own].contra &&
            p.time_ns - r.cl[own].t <= line_timeout &&
            ((p.seq >= r.cl[own].seq) ? (p.seq - r.cl[own].seq < 1024) : (r.cl[own].seq - p.seq < 1024)) &&
            p.seq > lowest(r, own) && p.seq - lowest(r, own) < CLAIM_RUN_MAX)
          keep = int'(p.seq - lowest(r, own));
        // the watchdog hears the oldest claim still standing, the one made first
        f = first_claim(r, own, -1);
        if (f >= 0) hev(c, AW_HEV_CLAIM_OPEN, p.seq, p.seq, r.cl[f].t, 0);
        else hev(c, AW_HEV_CLAIM_OPEN, p.seq, p.seq, p.time_ns, 0);
        r.stale_ev = 1'b0;
        r.cl[own].v = 1'b1;
        r.cl[own].level = level(r, p.line);
        r.cl[own].run = 1;
        r.cl[own].depth = keep;
        r.cl[own].seq = p.seq;
        r.cl[own].sess = p.sess;
        r.cl[own].t = p.time_ns;
        r.cl[own].next = p.seq + 1;
        r.cl[own].cnt = 0;
        r.cl[own].made = made_count++;
        r.cl[own].quiet = 1'b0;
        r.cl[own].contra = 1'b0;
      end
    endfunction

    // only the claiming line's own packets contradict its claims, and only one
    // above every earlier packet of that line below E + 1024
    function void contra(int c, int line, longint unsigned s, longint unsigned t);
      chan_ref r;
      r = ch[c];
      if (r.lv[line] && s <= r.lseq[line]) return;
      // both claims of the line stand, quiet and contradicted
      if ((stands(r, line) && !r.cl[line].quiet) || (stands(r, 2 + line) && !r.cl[2+line].quiet)) begin
        int f;
        f = first_claim(r, -1, line);
        if (f >= 0) hev(c, AW_HEV_CLAIM_OPEN, s, s, r.cl[f].t, 0);
        else hev(c, AW_HEV_CLAIM_CLEAR, 0, 0, t, 0);
        r.stale_ev = 1'b0;
      end
      r.cl[line].quiet = 1'b1;
      r.cl[2+line].quiet = 1'b1;
      r.cl[line].contra = 1'b1;
      r.cl[2+line].contra = 1'b1;
      r.lv[line] = 1'b1;
      r.lseq[line] = s;
    endfunction

    bit debug;

    // a feed packet judged in a verdict slot quiets the other line's claims
    // once that line has carried nothing of the channel for the line timeout:
    // they stand, but no longer count for the watchdog
    function void stale_check(int c, packet p);
      chan_ref r;
      int other;
      r = ch[c];
      other = 1 - p.line;
      r.stale_ev = 1'b0;
      if (((stands(r, other) && !r.cl[other].quiet) || (stands(r, 2 + other) && !r.cl[2+other].quiet)) &&
          p.time_ns >= r.ltime[other] && p.time_ns - r.ltime[other] > line_timeout) begin
        r.cl[other].quiet = 1'b1;
        r.cl[2+other].quiet = 1'b1;
        r.stale_ev = 1'b1;
      end
      r.ltime[p.line] = p.time_ns;
      clear_passed(r);
    endfunction

    // the slot's one claim event, when nothing else in it sent one
    function void stale_flush(int c, packet p);
      chan_ref r;
      int f;
      r = ch[c];
      if (!r.stale_ev) return;
      r.stale_ev = 1'b0;
      f = first_claim(r, -1, -1);
      if (f >= 0) hev(c, AW_HEV_CLAIM_OPEN, p.seq, p.seq, r.cl[f].t, 0);
      else hev(c, AW_HEV_CLAIM_CLEAR, 0, 0, p.time_ns, 0);
    endfunction

    function void decl_slot(int c, longint unsigned now);
      chan_ref r;
      r = ch[c];
      if (r.synced && r.holes.size() > 0 && now - r.holes[0].t > gap_timer + 1000) mark(c);
      else fail($sformatf("channel %0d: declaration by ptp_time with no hole due", c));
    endfunction

    // one slot of the arbiter: an action, or the verdict (1)
    function int step(packet p, longint unsigned now, bit other_up, bit twin, int dut_act);
      chan_ref r;
      int c;
      bit cur;
      bit below;
      bit inwin;
      bit eq;
      bit line_b;
      bit top;
      bit accepted;
      bit aged;
      bit own_line;
      bit evidence;
      longint unsigned cs;
      bit [31:0] csess;
      int k;
      c = p.chan;
      top = 1'b0;
      r = ch[c];
      line_b = (p.line == AW_LINE_B);
      if (debug)
        $display(
            "model: line %0d chan %0d seq %0d E %0d HP %0d holes %0d",
            p.line,
            c,
            p.seq,
            r.e,
            r.hp,
            r.holes.size()
        );
      if (p.line != AW_LINE_R) line_up[1-p.line] = other_up;
      if (p.line == AW_LINE_R) begin
        if (r.synced && r.sess == p.sess) begin
          exp_fill[p.pcell] = 1'b1;
        end else begin
          exp_free[p.pcell] = 1'b1;
          outcome(0, p.line, AW_VERDICT_REC_DROP, c);
        end
        return 1;
      end
      if (p.seq == '1) begin
        // checked ahead of the claims so that it accepts none, and ahead of the
        // start so that it never starts a channel
        top = 1'b1;
      end
      if (!r.synced && !top) begin
        stale_check(c, p);
        r.synced = 1'b1;
        r.sess = p.sess;
        r.e = p.seq + 1;
        r.hp = p.seq + 1;
        push_op(c, AW_LOP_APPLY, p.pcell, p.seq, 0, 0, p.sess);
        outcome(0, p.line, AW_VERDICT_START, c);
        stale_flush(c, p);
        return 1;
      end
      cur = (p.sess == r.sess);
      below = p.seq < r.e;
      inwin = !below && (p.seq - r.e < AW_WINDOW);
      eq = (p.seq == r.e);
      if (!r.synced) begin
        stale_check(c, p);
        exp_free[p.pcell] = 1'b1;
        outcome(0, p.line, AW_VERDICT_JUMP, c);
        stale_flush(c, p);
        return 1;
      end
      accepted   = r.accepted;
      r.accepted = 1'b0;
      aged       = r.aged;
      r.aged     = 1'b0;
      // the packet that accepted a claim lies above the resync point: the
      // hole up to it is declared at once, or resyncs when too large
      if (accepted && cur && !below && !eq && !top) begin
        if (p.seq - r.e > AW_GAP_MAX) begin
          resync(c, AW_RSY_GAP_LARGE, p.seq, r.sess, p.time_ns);
          r.aged = aged;
          return 2;
        end
        push_op(c, AW_LOP_GAP_DECLARE, 0, r.e, int'(p.seq - r.e), 0, r.sess);
        r.ops[$].req_time = p.time_ns + gap_timer + 1000;
        declares++;
        far_declares++;
        hev(c, AW_HEV_OPEN, r.hp, p.seq - 1, p.time_ns, r.hp - 1);
        r.e  = p.seq;
        r.hp = p.seq;
        r.aged = aged;
        return 4;
      end
      // a packet beyond the window that would lie in it with E at HP declares
      // the hole at E at once while a gap slot is left, from either line, and
      // is judged again. The arbiter's choice is followed where its count lags.
      if (r.holes.size() > 0 && cur && !top && !below && !inwin && p.seq - r.hp < AW_WINDOW &&
          slots_left() > 0 && dut_act == 3) begin
        overflow_declares++;
        mark(c);
        return 3;
      end
      if (!top && (!cur || (!below && !inwin)) && claim_accept(r, p, cs, csess, own_line)) begin
        resync(c, AW_RSY_CLAIM, cs, csess, p.time_ns);
        r.aged = own_line;
        return 2;
      end
      // a packet of the other line above the hole's last sequence and below
      // HP declares it at once while a gap slot is left for it; the other two
      // rules are measured at the packet's ingress time. With no slot left the
      // declaration must not be made. With one left it may still be put off,
      // because the arbiter's count lags, so the arbiter's choice is followed
      // there and the directed tests check the declarations that must happen.
      evidence = r.holes.size() > 0 && cur && !top && line_b != r.holes[0].line_b &&
          p.seq > r.holes[0].hi && p.seq < r.hp && slots_left() > 0 && dut_act == 3;
      if (r.holes.size() > 0 && (evidence ||
            ((line_b != r.holes[0].line_b || twin) && p.time_ns - r.holes[0].t > gap_timer) ||
            p.time_ns - r.holes[0].t > gap_timer + 1000)) begin
        if (evidence && p.time_ns - r.holes[0].t <= gap_timer) evidence_declares++;
        mark(c);
        return 3;
      end
      if (cur && below && r.bv && p.time_ns - r.btime > line_timeout) begin
        resync(c, AW_RSY_BELOW_E, (p.seq < r.blow) ? p.seq : r.blow, r.sess, p.time_ns);
        return 2;
      end
      if (top) begin
        stale_check(c, p);
        if (cur) r.bv = 1'b0;
        exp_free[p.pcell] = 1'b1;
        outcome(0, p.line, AW_VERDICT_JUMP, c);
        stale_flush(c, p);
        return 1;
      end
      if (cur && inwin && !eq && r.holes.size() == AW_HOLE_PER_CHAN) begin
        k = in_hole(r, p.seq);
        if (p.seq > r.hp || (p.seq < r.hp && k >= 0 && p.seq != r.holes[k].lo &&
                               p.seq != r.holes[k].hi)) begin
          resync(c, AW_RSY_HOLES, p.seq, r.sess, p.time_ns);
          return 2;
        end
      end

      // verdict
      stale_check(c, p);
      if (!cur) begin
        exp_free[p.pcell] = 1'b1;
        outcome(0, p.line, AW_VERDICT_SESSION, c);
        claim_update(c, p);
        stale_flush(c, p);
        return 1;
      end
      if (below) begin
        exp_fill[p.pcell] = 1'b1;
        if (!r.bv) begin
          r.bv = 1'b1;
          r.btime = p.time_ns;
          r.blow = p.seq;
        end else if (p.seq < r.blow) begin
          r.blow = p.seq;
        end
        contra(c, p.line, p.seq, p.time_ns);
        stale_flush(c, p);
        return 1;
      end
      r.bv = 1'b0;
      if (!inwin) begin
        exp_free[p.pcell] = 1'b1;
        outcome(0, p.line, AW_VERDICT_JUMP, c);
        claim_update(c, p);
        stale_flush(c, p);
        return 1;
      end
      if (aged) begin
        // the packet that accepted its own line's claim, or confirmed one
        // inside the claiming line's run, is dropped, and the next packet
        // reveals it with the claim's sequences
        exp_free[p.pcell] = 1'b1;
        outcome(0, p.line, AW_VERDICT_DUP, c);
        contra(c, p.line, p.seq, p.time_ns);
        stale_flush(c, p);
        return 1;
      end
      verdict_inwin(c, p);
      // a slot's claim event follows its hole event
      contra(c, p.line, p.seq, p.time_ns);
      stale_flush(c, p);
      return 1;
    endfunction

    function void verdict_inwin(int c, packet p);
      chan_ref r;
      int k;
      bit eq;
      bit line_b;
      r = ch[c];
      eq = (p.seq == r.e);
      line_b = (p.line == AW_LINE_B);
      if (eq) begin
        push_op(c, AW_LOP_APPLY, p.pcell, p.seq, 0, 0, p.sess);
        outcome(0, p.line, AW_VERDICT_APPLY, c);
        if (r.holes.size() > 0) begin
          hev(c, AW_HEV_FILL, p.seq, p.seq, p.time_ns, r.hp - 1);
          if (r.holes[0].lo == r.holes[0].hi) void'(r.holes.pop_front());
          else r.holes[0].lo++;
        end else begin
          r.hp = p.seq + 1;
        end
        r.e = p.seq + 1;
        advance(c);
        return;
      end
      if (p.seq < r.hp) begin
        hole_t h;
        k = in_hole(r, p.seq);
        if (k < 0) begin
          exp_free[p.pcell] = 1'b1;
          outcome(0, p.line, AW_VERDICT_DUP, c);
          return;
        end
        hev(c, AW_HEV_FILL, p.seq, p.seq, p.time_ns, r.hp - 1);
        h = r.holes[k];
        if (h.lo == p.seq && h.hi == p.seq) begin
          r.holes.delete(k);
        end else if (h.lo == p.seq) begin
          r.holes[k].lo++;
        end else if (h.hi == p.seq) begin
          r.holes[k].hi--;
        end else begin
          hole_t u;
          u = h;
          u.lo = p.seq + 1;
          r.holes[k].hi = p.seq - 1;
          r.holes.insert(k + 1, u);
        end
      end else if (p.seq > r.hp) begin
        hole_t h;
        h.lo = r.hp;
        h.hi = p.seq - 1;
        h.t = p.time_ns;
        h.line_b = line_b;
        r.holes.push_back(h);
        hev(c, AW_HEV_OPEN, r.hp, p.seq - 1, p.time_ns, r.hp - 1);
        r.hp = p.seq + 1;
      end else begin
        r.hp = p.seq + 1;
      end
      r.held[p.seq] = p.pcell;
      exp_hold[p.pcell] = 1'b1;
      outcome(0, p.line, AW_VERDICT_HOLD, c);
    endfunction
  endclass

  // packet buffer stub: takes the arbiter's ops and checks them against the model
  class pb_stub;
    seq_model model;
    int free_pool[$];
    bit in_held[int];
    int held_chan[int];
    longint unsigned cell_seq[int];
    int release_cell[$];
    longint unsigned release_at[$];
    longint unsigned ops;
    longint unsigned applied;
    longint unsigned next_apply[NC];
    bit started[NC];
    int errors;
    bit late[int];
    int late_holds;
    bit old_cell[int];
    int declared;
    int resynced;
    longint unsigned resync_seq[NC];

    function void reset(int order[$]);
      free_pool = order;
      in_held.delete();
      held_chan.delete();
      cell_seq.delete();
      release_cell.delete();
      release_at.delete();
      late.delete();
      foreach (started[c]) started[c] = 1'b0;
    endfunction

    function void fail(string msg);
      errors++;
      $error("pb_stub: %s", msg);
    endfunction

    function bit head_is(int chan, int code);
      return model.ch[chan].ops.size() > 0 && model.ch[chan].ops[0].code == code;
    endfunction

    function void take(int code, int pcell, int chan, longint unsigned seq, int count, int cause,
                       bit [31:0] sess, int line, longint unsigned op_time);
      chan_ref r;
      exp_op_t o;
      ops++;
      r = model.ch[chan];
      if (r.ops.size() > 0) o = r.ops[0];
      case (code)
        AW_LOP_FREE_PKT, AW_LOP_FILL_CAND: begin
          if (old_cell.exists(pcell))
            fail($sformatf("op %0d names pcell %0d, handed out before the reset", code, pcell));
          if (code == AW_LOP_FREE_PKT && model.exp_free.exists(pcell)) begin
            model.exp_free.delete(pcell);
          end else if (code == AW_LOP_FILL_CAND && model.exp_fill.exists(pcell)) begin
            model.exp_fill.delete(pcell);
            model.fill_cand(chan, line, sess, seq);
          end else begin
            fail($sformatf("unexpected op %0d pcell %0d", code, pcell));
          end
          free_pool.push_back(pcell);
        end
        AW_LOP_HOLD: begin
          // a packet at E behind a running walk is held and moved by it
          if (model.exp_hold.exists(pcell)) begin
            model.exp_hold.delete(pcell);
          end else begin
            bit found;
            found = 1'b0;
            foreach (r.ops[i])
            if (r.ops[i].code == AW_LOP_APPLY && r.ops[i].pcell == pcell) found = 1'b1;
            if (found && !late.exists(pcell)) begin
              late[pcell] = 1'b1;
              late_holds++;
            end else fail($sformatf("unexpected HOLD pcell %0d", pcell));
          end
          in_held[pcell]   = 1'b1;
          held_chan[pcell] = chan;
        end
        AW_LOP_APPLY, AW_LOP_MOVE_HELD: begin
          if (r.ops.size() == 0 || !(o.code == AW_LOP_APPLY || o.code == AW_LOP_MOVE_HELD)) begin
            fail($sformatf("unexpected apply op %0d pcell %0d channel %0d", code, pcell, chan));
          end else begin
            if (o.pcell != pcell || (o.code != code && !(o.code == AW_LOP_APPLY &&
                                                        code == AW_LOP_MOVE_HELD && late.exists(
                    pcell
                ))))
              fail($sformatf(
                   "channel %0d apply op %0d pcell %0d, expected op %0d pcell %0d",
                   chan,
                   code,
                   pcell,
                   o.code,
                   o.pcell
                   ));
            void'(r.ops.pop_front());
          end
          if (late.exists(pcell)) late.delete(pcell);
          if (code == AW_LOP_MOVE_HELD) begin
            if (!in_held.exists(pcell) || held_chan[pcell] != chan)
              fail($sformatf("MOVE_HELD of pcell %0d not held on channel %0d", pcell, chan));
            in_held.delete(pcell);
          end
          if (cell_seq[pcell] != seq)
            fail(
                $sformatf(
                "channel %0d op seq %0d for pcell %0d of seq %0d", chan, seq, pcell, cell_seq[pcell]
                ));
          if (started[chan] && cell_seq[pcell] != next_apply[chan])
            fail($sformatf(
                 "channel %0d applied %0d, expected %0d", chan, cell_seq[pcell], next_apply[chan]));
          started[chan] = 1'b1;
          next_apply[chan] = cell_seq[pcell] + 1;
          applied++;
          release_cell.push_back(pcell);
          release_at.push_back(cycle + RELEASE_DELAY);
        end
        AW_LOP_GAP_DECLARE: begin
          if (!head_is(chan, code) || o.seq != seq || o.count != count || o.sess != sess)
            fail($sformatf(
                 "channel %0d GAP_DECLARE seq %0d count %0d, expected code %0d seq %0d count %0d",
                 chan,
                 seq,
                 count,
                 o.code,
                 o.seq,
                 o.count
                 ));
          else begin
            if (op_time != o.req_time)
              fail($sformatf(
                   "channel %0d GAP_DECLARE at %0d: request time %0d, expected %0d",
                   chan,
                   seq,
                   op_time,
                   o.req_time
                   ));
            void'(r.ops.pop_front());
          end
          declared++;
          model.gap_declared(chan, sess, seq, count);
          if (count > AW_GAP_MAX) started[chan] = 1'b0;
          next_apply[chan] = seq + count;
        end
        AW_LOP_FREE_HELD: begin
          int n;
          n = 0;
          foreach (in_held[hc]) begin
            if (held_chan[hc] == chan) begin
              n++;
              in_held.delete(hc);
              free_pool.push_back(hc);
            end
          end
          if (!head_is(chan, code) || o.count != n)
            fail($sformatf(
                 "channel %0d FREE_HELD of %0d packets, expected code %0d count %0d",
                 chan,
                 n,
                 o.code,
                 o.count
                 ));
          else void'(r.ops.pop_front());
        end
        AW_LOP_RESYNC: begin
          if (!head_is(chan, code) || o.seq != seq || o.cause != cause || o.sess != sess)
            fail($sformatf(
                 "channel %0d RESYNC seq %0d cause %0d, expected code %0d seq %0d cause %0d",
                 chan,
                 seq,
                 cause,
                 o.code,
                 o.seq,
                 o.cause
                 ));
          else void'(r.ops.pop_front());
          model.cancel_gaps(chan);
          resynced++;
          resync_seq[chan] = seq;
          started[chan] = 1'b1;
          next_apply[chan] = seq;
        end
        default: fail($sformatf("op code %0d not used by the arbiter", code));
      endcase
    endfunction

    function void tick();
      while (release_at.size() > 0 && release_at[0] <= cycle) begin
        free_pool.push_back(release_cell.pop_front());
        void'(release_at.pop_front());
      end
    endfunction
  endclass

  // line drivers: at most one descriptor per line per gap cycles
  class line_sched;
    packet q[NL][$];
    longint unsigned last_send[NL];
    int gap[NL];
    longint unsigned sent[NL];
    longint unsigned dropped[NL];
    packet pipe[NL][$];
    packet delivered[NL][$];
    longint unsigned pipe_at[NL][$];

    function new();
      foreach (gap[l]) begin
        gap[l] = 8;
        last_send[l] = 0;
      end
    endfunction

    function void add(packet p);
      q[p.line].push_back(p);
    endfunction

    function bit empty();
      foreach (q[l])
      if (q[l].size() != 0 || pipe[l].size() != 0 || delivered[l].size() != 0) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  seq_model model;
  bit debug_model;
  pb_stub stub;
  line_sched sched;
  int init_order[$];
  string test_name;
  int ready_pct = 100;
  bit drive_on = 1'b0;
  int ev_errors = 0;
  int tb_errors = 0;
  longint unsigned ev_count = 0;
  longint unsigned hev_count = 0;
  int hev_all_seen = 0;
  int claim_open_seen = 0;
  int last_claim_code[NC];
  longint unsigned last_claim_time[NC];
  int up_events[NL];
  int down_events[NL];
  longint unsigned last_send_cycle = 0;
  longint unsigned late_sends = 0;
  longint unsigned stall_until = 0;
  longint unsigned declare_cycle[$];
  int rtx_frames = 0;
  bit no_request_check = 1'b0;
  always @(posedge clk) if (rst_n && m_rtx_tvalid && m_rtx_tlast) rtx_frames++;

  // measurement of the walk
  longint unsigned total_intake = 0;
  longint unsigned busy_cycles = 0;
  int max_fill[NL];

  // receivers: a frame is judged when its slot comes and dropped under
  // NO_CELL when its line has no room; its descriptor follows RX_DELAY
  // cycles later. Lines are judged in the order A, B, R.
  always @(negedge clk) begin
    rx_desc_valid <= '0;
    if (stub != null) stub.tick();
    if (rst_n && seq_init_done && drive_on) begin
      for (int l = 0; l < NL; l++) begin
        if (sched.q[l].size() > 0 && sched.q[l][0].at <= cycle &&
            cycle >= sched.last_send[l] + sched.gap[l] && stub.free_pool.size() > 0) begin
          packet p;
          p = sched.q[l].pop_front();
          if (cycle > p.at) begin
            late_sends++;
            if (late_sends <= 4)
              $display(
                  "line %0d frame for %0d sent at %0d, pool %0d",
                  l,
                  p.at,
                  cycle,
                  stub.free_pool.size()
              );
          end
          sched.last_send[l] = cycle;
          if (!seq_rx_room[l]) begin
            sched.dropped[l]++;
          end else begin
            p.pcell = stub.free_pool.pop_front();
            p.time_ns = ptp_time - 64'd15;
            stub.cell_seq[p.pcell] = p.seq;
            sched.pipe[l].push_back(p);
            sched.pipe_at[l].push_back(cycle + RX_DELAY);
            sched.sent[l]++;
          end
        end
        if (sched.pipe[l].size() > 0 && sched.pipe_at[l][0] <= cycle) begin
          packet p;
          p = sched.pipe[l].pop_front();
          void'(sched.pipe_at[l].pop_front());
          p.delivered_at = cycle;
          sched.delivered[l].push_back(p);
          rx_desc_valid[l] <= 1'b1;
          rx_desc_chan[l*AW_CHAN_W+:AW_CHAN_W] <= p.chan[4:0];
          rx_desc_sess[l*AW_FSESS_W+:AW_FSESS_W] <= p.sess;
          rx_desc_seq[l*AW_SEQ_W+:AW_SEQ_W] <= p.seq;
          rx_desc_first[l*CELL_W+:CELL_W] <= p.pcell[CELL_W-1:0];
          rx_desc_last[l*CELL_W+:CELL_W] <= p.pcell[CELL_W-1:0];
          rx_desc_time[l*AW_TIME_W+:AW_TIME_W] <= p.time_ns;
          last_send_cycle = cycle;
        end
      end
    end
    pb_lop_ready <= seq_init_done && (cycle >= stall_until) && ($urandom_range(99) < ready_pct);
  end

  // the buffer's gap lists, each free again at its GAP_DONE or FREE_GAP; the
  // idle count follows an open one cycle after its pulse
  int lists_used = 0;
  always @(posedge clk) begin
    bit open_now;
    open_now = 1'b0;
    if (!rst_n) begin
      lists_used = 0;
    end else if (seq_lop_valid && pb_lop_ready) begin
      if (seq_lop_code == AW_LOP_GAP_OPEN) lists_used++;
      if (seq_lop_code == AW_LOP_GAP_DONE || seq_lop_code == AW_LOP_FREE_GAP) lists_used--;
      open_now = (seq_lop_code == AW_LOP_GAP_OPEN);
    end
    pb_gap_opened <= open_now;
    pb_gap_idle <= 5'(16 - lists_used + open_now);
  end

  int park_freed[NL] = '{0, 0, 0};
  int park_peak = 0;

  // the model judges each descriptor in the arbiter's verdict slot, with the
  // slot's ptp_time, and follows its declaration slots
  always @(posedge clk) begin
    if (rst_n && model != null && sched != null) begin
      if (dut.u_arb.u_judge.v_s2 && !dut.u_arb.u_judge.decl_s2 && dut.u_arb.u_judge.u_act.act != 3'd0) begin
        int l;
        packet p;
        int c;
        int pos[NL];
        int first_line;
        l = dut.u_arb.u_judge.line_s2;
        c = dut.u_arb.u_judge.c_s2;
        // channels are judged in any order against each other, and each
        // channel in delivery order with lines A, B, recovery at one cycle
        first_line = -1;
        for (int k = 0; k < NL; k++) begin
          pos[k] = -1;
          foreach (sched.delivered[k][j]) begin
            if (sched.delivered[k][j].chan == c) begin
              pos[k] = j;
              break;
            end
          end
          if (pos[k] >= 0 && (first_line < 0 ||
              sched.delivered[k][pos[k]].delivered_at < sched.delivered[first_line][pos[first_line]].delivered_at))
            first_line = k;
        end
        if (pos[l] < 0) begin
          tb_fail($sformatf("line %0d channel %0d judged with nothing delivered", l, c));
        end else begin
          int act;
          bit twin;
          p = sched.delivered[l][pos[l]];
          if (p.seq != dut.u_arb.u_judge.s_s2 || first_line != l)
            tb_fail($sformatf(
                    "line %0d channel %0d judged seq %0d, first delivered seq %0d on line %0d",
                    l, c, dut.u_arb.u_judge.s_s2, p.seq, first_line
                    ));
          model.line_timeout = cfg_line_timeout;
          model.gap_timer = cfg_gap_timer;
          // a B packet of the same channel and ingress time declares ahead of A's
          twin = 1'b0;
          if (l == AW_LINE_A && pos[AW_LINE_B] >= 0)
            twin = sched.delivered[AW_LINE_B][pos[AW_LINE_B]].delivered_at == p.delivered_at;
          act = model.step(p, dut.u_arb.u_judge.now_s2, dut.u_arb.u_judge.other_up_s2, twin,
                           dut.u_arb.u_judge.u_act.act);
          if (act != dut.u_arb.u_judge.u_act.act)
            tb_fail($sformatf(
                    "line %0d channel %0d seq %0d: slot action %0d, model %0d",
                    l,
                    p.chan,
                    p.seq,
                    dut.u_arb.u_judge.u_act.act,
                    act
                    ));
          if (act == 1) sched.delivered[l].delete(pos[l]);
        end
      end
      if (dut.u_arb.u_judge.v_s2 && dut.u_arb.u_judge.decl_s2 && dut.u_arb.u_judge.u_act.act == 3'd3)
        model.decl_slot(dut.u_arb.u_judge.c_s2, dut.u_arb.u_judge.now_s2);
      // a descriptor freed because the deferred store is full is lost to the
      // model as if its line had dropped it; its cell comes back freed
      if (dut.u_arb.u_judge.freed) begin
        int l;
        int c;
        int j;
        l = dut.u_arb.u_judge.line_s2;
        c = dut.u_arb.u_judge.c_s2;
        j = -1;
        // it may pass deferred descriptors of its channel, since it is lost
        foreach (sched.delivered[l][i]) begin
          if (sched.delivered[l][i].chan == c && sched.delivered[l][i].seq == dut.u_arb.u_judge.s_s2 &&
              sched.delivered[l][i].pcell == dut.u_arb.u_judge.cell_s2) begin
            j = i;
            break;
          end
        end
        if (j < 0) begin
          tb_fail($sformatf("line %0d channel %0d freed seq %0d never delivered", l, c,
                            dut.u_arb.u_judge.s_s2));
        end else begin
          model.exp_free[sched.delivered[l][j].pcell] = 1'b1;
          sched.delivered[l].delete(j);
          park_freed[l]++;
        end
      end
    end
  end

  // arbiter ops, outcomes and hole events
  always @(posedge clk) begin
    if (rst_n && stub != null) begin
      if (dut.arb_lop_valid && dut.rec_lop_ready) begin
        stub.take(dut.arb_lop_code, dut.arb_lop_pkt, dut.arb_lop_chan, dut.arb_lop_seq,
                  dut.arb_lop_count, dut.arb_lop_cause, dut.arb_lop_sess, dut.arb_lop_line,
                  dut.arb_lop_time);
        if (dut.arb_lop_code == AW_LOP_GAP_DECLARE) declare_cycle.push_back(cycle);
      end
      for (int port = 0; port < 2; port++) begin
        if (seq_ev_valid[port]) begin
          int line;
          int got;
          int want;
          line = seq_ev_line[port*2+:2];
          got  = (seq_ev_code[port*3+:3] << 8) | seq_ev_chan[port*5+:5];
          ev_count++;
          if ((port == 0 ? model.out0[line].size() : model.out1[line].size()) == 0) begin
            ev_errors++;
            $error("outcome port %0d line %0d code %0d channel %0d not expected", port, line,
                   got >> 8, got & 31);
          end else begin
            want = (port == 0) ? model.out0[line].pop_front() : model.out1[line].pop_front();
            if (want != got) begin
              ev_errors++;
              $error(
                  "outcome port %0d line %0d: code %0d channel %0d, expected code %0d channel %0d",
                  port, line, got >> 8, got & 31, want >> 8, want & 31);
            end
          end
        end
      end
      if (dut.arb_hole_valid && dut.arb_hole_code < AW_HEV_PARK_OPEN) begin
        chan_ref  r;
        exp_hev_t h;
        r = model.ch[dut.arb_hole_chan];
        hev_count++;
        if (dut.arb_hole_code == AW_HEV_RESYNC && dut.arb_hole_lo == '1 && dut.arb_hole_hi == '1)
          hev_all_seen++;
        if (dut.arb_hole_code == AW_HEV_CLAIM_OPEN) claim_open_seen++;
        if (dut.arb_hole_code == AW_HEV_CLAIM_OPEN || dut.arb_hole_code == AW_HEV_CLAIM_CLEAR) begin
          last_claim_code[dut.arb_hole_chan] = dut.arb_hole_code;
          last_claim_time[dut.arb_hole_chan] = dut.arb_hole_time;
        end
        if (r.hev.size() == 0) begin
          ev_errors++;
          $error("hole event %0d channel %0d not expected", dut.arb_hole_code, dut.arb_hole_chan);
        end else begin
          bit ok;
          h  = r.hev.pop_front();
          ok = (h.code == dut.arb_hole_code);
          if (h.code == AW_HEV_OPEN)
            ok = ok && h.lo == dut.arb_hole_lo && h.hi == dut.arb_hole_hi && h.t == dut.arb_hole_time;
          if (h.code == AW_HEV_FILL)
            ok = ok && h.lo == dut.arb_hole_lo && h.high == dut.arb_hole_high;
          if (h.code == AW_HEV_CLAIM_OPEN) ok = ok && h.t == dut.arb_hole_time;
          if (h.code == AW_HEV_RESYNC)
            ok = ok && h.lo == dut.arb_hole_lo && h.hi == dut.arb_hole_hi && h.t == dut.arb_hole_time &&
                dut.arb_hole_high == 0;
          if (!ok) begin
            ev_errors++;
            $error(
                "hole event channel %0d: code %0d lo %0d hi %0d time %0d high %0d, expected code %0d lo %0d hi %0d time %0d high %0d",
                dut.arb_hole_chan, dut.arb_hole_code, dut.arb_hole_lo, dut.arb_hole_hi,
                dut.arb_hole_time, dut.arb_hole_high, h.code, h.lo, h.hi, h.t, h.high);
          end
        end
      end
      for (int l = 0; l < NL; l++) begin
        if (dut.arb_line_up_pulse[l]) up_events[l]++;
        if (dut.arb_line_down_pulse[l]) down_events[l]++;
      end
    end
  end

  // throughput probes
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_arb.u_judge.head_take) total_intake++;
      if (dut.u_arb.u_walk.wk_busy) busy_cycles++;
      for (int l = 0; l < NL; l++) begin
        int fill;
        fill = dut.u_arb.u_in.in_count[l*4+:4];
        if (fill > max_fill[l]) max_fill[l] = fill;
      end
    end
  end

  // watchdog
  longint unsigned watchdog_limit = 2_000_000;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // helpers
  function automatic void tb_fail(string msg);
    tb_errors++;
    $error("%s", msg);
  endfunction

  task automatic do_reset();
    rst_n <= 1'b0;
    drive_on = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    model = new();
    model.debug = debug_model;
    stub.model = model;
    stub.reset(init_order);
    sched = new();
    wait (seq_init_done === 1'b1);
    @(posedge clk);
    drive_on = 1'b1;
  endtask

  task automatic drain(int quiet);
    int idle;
    idle = 0;
    while (!sched.empty()) @(posedge clk);
    while (idle < quiet) begin
      @(posedge clk);
      if (seq_lop_valid || dut.arb_lop_valid || dut.u_arb.u_judge.v_s2 || dut.u_arb.u_walk.wk_busy ||
          (|dut.u_arb.u_in.in_head_valid))
        idle = 0;
      else idle++;
    end
  endtask

  // every hole due by ptp_time has been declared without a descriptor
  function automatic void ptp_settle();
    foreach (model.ch[c]) begin
      if (model.ch[c].synced && model.ch[c].holes.size() > 0 &&
          ptp_time - 64'd400 - model.ch[c].holes[0].t > model.gap_timer + 1000)
        tb_fail(
            $sformatf(
            "channel %0d: hole at %0d due by ptp_time but not declared", c, model.ch[c].holes[0].lo
            ));
    end
  endfunction

  function automatic void check_done();
    int left;
    left = 0;
    foreach (model.ch[c]) begin
      if (model.ch[c].ops.size() != 0) begin
        $error("channel %0d: %0d ops never seen, first code %0d pcell %0d seq %0d", c,
               model.ch[c].ops.size(), model.ch[c].ops[0].code, model.ch[c].ops[0].pcell,
               model.ch[c].ops[0].seq);
        left++;
      end
      if (model.ch[c].hev.size() != 0) begin
        $error("channel %0d: %0d hole events never seen, first code %0d", c,
               model.ch[c].hev.size(), model.ch[c].hev[0].code);
        left++;
      end
      foreach (model.ch[c].held[s]) begin
        if (!stub.in_held.exists(model.ch[c].held[s])) begin
          $error("channel %0d: sequence %0d should be held", c, s);
          left++;
        end
      end
    end
    for (int l = 0; l < NL; l++) begin
      if (model.out0[l].size() != 0 || model.out1[l].size() != 0) begin
        $error("line %0d: %0d and %0d outcomes never seen", l, model.out0[l].size(),
               model.out1[l].size());
        left++;
      end
    end
    if (model.exp_hold.size() != 0) begin
      $error("%0d HOLD ops never seen", model.exp_hold.size());
      left++;
    end
    if (model.exp_free.size() != 0) begin
      $error("%0d FREE_PKT ops never seen", model.exp_free.size());
      left++;
    end
    if (model.exp_fill.size() != 0) begin
      $error("%0d FILL_CAND ops never seen", model.exp_fill.size());
      left++;
    end
    if (stub.late.size() != 0) begin
      $error("%0d packets held behind a walk but never moved", stub.late.size());
      left++;
    end
    if (left != 0 || stub.errors != 0 || ev_errors != 0 || tb_errors != 0 || model.errors != 0) begin
      $fatal(1, "check failed: %0d leftovers, %0d op errors, %0d event errors, %0d model errors",
             left, stub.errors, ev_errors, model.errors);
    end
  endfunction

  // counts that show each rule's case was reached
  function automatic void check_rules();
    case (test_name)
      "claim_far": begin
        $display("claims accepted %0d, declared at once %0d, gap-too-large resyncs %0d",
                 model.resyncs[AW_RSY_CLAIM], model.far_declares,
                 model.resyncs[AW_RSY_GAP_LARGE]);
        if (model.resyncs[AW_RSY_CLAIM] != 3 || model.far_declares != 2 ||
            model.resyncs[AW_RSY_GAP_LARGE] != 1)
          tb_fail("expected 3 accepted claims, 2 declarations at once and 1 cause 2 resync");
      end
      "claim_kinds": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display("claims accepted %0d at %0d, resyncs %0d, declared %0d, fills %0d, next to apply %0d",
                 model.resyncs[AW_RSY_CLAIM], stub.resync_seq[0], all_resyncs, stub.declared,
                 model.fills, stub.next_apply[0]);
        if (model.resyncs[AW_RSY_CLAIM] != 1 || stub.resync_seq[0] != 1 || all_resyncs != 1 ||
            model.fills != CK_LOST || stub.next_apply[0] != 1 + CK_NEW)
          tb_fail("expected one claim resync at 1 and every new packet applied");
      end
      "claim_aged_forged": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display("claims accepted %0d at %0d, resyncs %0d, gap-too-large resyncs %0d, jumps %0d",
                 model.resyncs[AW_RSY_CLAIM], stub.resync_seq[0], all_resyncs,
                 model.resyncs[AW_RSY_GAP_LARGE], model.verdicts[AW_VERDICT_JUMP]);
        if (model.resyncs[AW_RSY_CLAIM] != 1 || stub.resync_seq[0] != 5_000 || all_resyncs != 1 ||
            model.resyncs[AW_RSY_GAP_LARGE] != 0)
          tb_fail("expected one claim resync at 5000 and none at the forged sequence");
      end
      "claim_dup": begin
        $display("claims accepted %0d, resyncs below E %0d", model.resyncs[AW_RSY_CLAIM],
                 model.resyncs[AW_RSY_BELOW_E]);
        if (model.resyncs[AW_RSY_CLAIM] != 1 || model.resyncs[AW_RSY_BELOW_E] != 0)
          tb_fail("expected the claim accepted through the replays below E");
      end
      "below_records": begin
        $display("resyncs below E %0d, with hole records %0d, all-records events seen %0d",
                 model.resyncs[AW_RSY_BELOW_E], model.below_with_holes, hev_all_seen);
        if (model.resyncs[AW_RSY_BELOW_E] != 1 || model.below_with_holes != 1 ||
            hev_all_seen != 1)
          tb_fail("expected one resync below E with hole records, removing every record");
      end
      "session_skew": begin
        $display(
            "claims accepted %0d at %0d, next to apply %0d, declared %0d, old retransmissions dropped %0d",
            model.resyncs[AW_RSY_CLAIM], stub.resync_seq[SKEW_CHAN], stub.next_apply[SKEW_CHAN],
            stub.declared, model.outcomes[AW_LINE_R][AW_VERDICT_REC_DROP]);
        if (model.resyncs[AW_RSY_CLAIM] != 1 || stub.resync_seq[SKEW_CHAN] != SKEW_NEW_FIRST ||
            stub.next_apply[SKEW_CHAN] != SKEW_NEW_FIRST + SKEW_NEW || stub.declared != 2 || model.fills != 1 ||
            model.outcomes[AW_LINE_R][AW_VERDICT_REC_DROP] != 1)
          tb_fail(
              "expected one claim resync at B's first new packet, its hole declared at once and filled, every later new sequence applied once, and the old gap cancelled");
        foreach (model.gap_v[k])
        if (model.gap_v[k]) tb_fail($sformatf("gap slot %0d still open", k));
      end
      "both_lose": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display(
            "declared %0d (by evidence %0d) %0d cycles after the evidence, fills %0d, resyncs %0d, requests %0d, next to apply %0d",
            stub.declared, model.evidence_declares,
            (declare_cycle.size() > 0) ? declare_cycle[0] - lose_evidence_at : -1, model.fills,
            all_resyncs, rtx_frames, stub.next_apply[LOSE_CHAN]);
        if (stub.declared != 1 || model.evidence_declares != 1 || declare_cycle.size() != 1 ||
            declare_cycle[0] > lose_evidence_at + 200 || model.fills != LOSE_LEN || all_resyncs != 0 ||
            stub.next_apply[LOSE_CHAN] != 100 + LOSE_N)
          tb_fail(
              "expected one declaration by evidence, every lost packet recovered and no resync");
        // the fills end before the first request is due, so none is sent
        if (no_request_check && rtx_frames != 0)
          tb_fail(
              $sformatf(
              "%0d retransmission requests sent for a gap filled before its due time", rtx_frames));
      end
      "stall_free": begin
        longint unsigned bound;
        bound = 2 * STALL_HELD + 8 * (stall_parked + stall_actions) + PARK_BOUND_SLACK;
        $display(
            "refused for room A %0d B %0d R %0d; walk to resync %0d cycles, bound %0d (%0d descriptors of the channel and %0d actions meanwhile); hole resyncs %0d",
            sched.dropped[0], sched.dropped[1], sched.dropped[2], stall_resync_at - stall_walk_at,
            bound, stall_parked, stall_actions, model.resyncs[AW_RSY_HOLES]);
        if (sched.dropped[0] + sched.dropped[1] + sched.dropped[2] != 0)
          tb_fail("descriptors were refused for intake room");
        if (stall_walk_at == 0 || stall_resync_at == 0 || model.resyncs[AW_RSY_HOLES] != 1 ||
            stall_resync_at - stall_walk_at > bound)
          tb_fail("the stalled channel did not resync once within its bound");
        for (int c = 0; c < NC - 1; c++)
        if (stub.next_apply[c] != stall_bg_seq[c])
          tb_fail($sformatf(
                  "channel %0d applied up to %0d, sent up to %0d",
                  c,
                  stub.next_apply[c],
                  stall_bg_seq[c]
                  ));
      end
      "park_worst": park_worst_check();
      "park_race": park_race_check();
      "declare_due": declare_due_check();
      "park_full": park_full_check();
      "walk_ahead": begin
        $display("walk counts changed by a slot that read them at a walk step: %0d", race_r_folded);
        $display(
            "jumps %0d, declared %0d, slots held back for the ring %0d, channel %0d applied up to %0d of %0d",
            model.verdicts[AW_VERDICT_JUMP], stub.declared, ahead_far_stalls, AHEAD_CHAN,
            stub.next_apply[AHEAD_CHAN], ahead_next[AHEAD_CHAN]);
        if (model.verdicts[AW_VERDICT_JUMP] != 0 || stub.declared != 0 || ahead_far_stalls == 0)
          tb_fail("expected no jump, no declaration and a packet held back until the walk caught up");
        for (int c = 0; c < NC; c++)
        if (stub.next_apply[c] != ahead_next[c])
          tb_fail(
              $sformatf(
              "channel %0d applied up to %0d, sent up to %0d", c, stub.next_apply[c], ahead_next[c]
              ));
      end
      "claim_lower": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display("claims accepted %0d of %0d resyncs, declared %0d, resync at %0d %0d %0d %0d",
                 model.resyncs[AW_RSY_CLAIM], all_resyncs, stub.declared, stub.resync_seq[0],
                 stub.resync_seq[1], stub.resync_seq[2], stub.resync_seq[3]);
        if (model.resyncs[AW_RSY_CLAIM] != 4 || all_resyncs != 4 || stub.declared != 4)
          tb_fail("expected one claim resync and one declaration per channel");
        for (int c = 0; c < 4; c++) begin
          longint unsigned claim;
          longint unsigned last;
          claim = (c < 2) ? 64'd100_000 : 64'd1;
          last = ((c < 2) ? 64'd100_000 : 64'd1) + CL_NEW;
          if (stub.resync_seq[c] != claim || stub.next_apply[c] != last)
            tb_fail($sformatf("channel %0d resynced at %0d and applied up to %0d, expected %0d and %0d",
                              c, stub.resync_seq[c], stub.next_apply[c], claim, last));
        end
      end
      "claim_lag": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display("jumps %0d, session changes %0d, resyncs %0d, claim events %0d, B claims standing %b",
                 model.verdicts[AW_VERDICT_JUMP], model.verdicts[AW_VERDICT_SESSION], all_resyncs,
                 claim_open_seen, {dut.u_arb.u_judge.u_claim.cv_q[3][1],
                                   dut.u_arb.u_judge.u_claim.cv_q[1][0]});
        if (model.verdicts[AW_VERDICT_JUMP] != 1 || model.verdicts[AW_VERDICT_SESSION] != 1 ||
            all_resyncs != 0 || claim_open_seen != 2)
          tb_fail("expected one jump, one session change, two claims and no resync");
        for (int c = 0; c < 2; c++) begin
          if ((model.ch[c].cl[AW_LINE_B].v && !model.ch[c].cl[AW_LINE_B].contra) ||
              (model.ch[c].cl[2+AW_LINE_B].v && !model.ch[c].cl[2+AW_LINE_B].contra) ||
              (dut.u_arb.u_judge.u_claim.cv_q[1][c] && !dut.u_arb.u_judge.u_claim.cx_q[1][c]) ||
              (dut.u_arb.u_judge.u_claim.cv_q[3][c] && !dut.u_arb.u_judge.u_claim.cx_q[3][c]))
            tb_fail($sformatf("channel %0d: feed B's claim was never contradicted", c));
          if (stub.next_apply[c] != 100 + LC_N)
            tb_fail($sformatf("channel %0d applied up to %0d, sent up to %0d", c,
                              stub.next_apply[c], 100 + LC_N));
        end
      end
      "claim_resync": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display("claims accepted %0d, cause 2 resyncs %0d, holes %0d, below E %0d, resyncs %0d, last at %0d, fills %0d, next to apply %0d",
                 model.resyncs[AW_RSY_CLAIM], model.resyncs[AW_RSY_GAP_LARGE], model.resyncs[AW_RSY_HOLES],
                 model.resyncs[AW_RSY_BELOW_E], all_resyncs,
                 stub.resync_seq[0], model.fills, stub.next_apply[0]);
        if ((claim_resync_holes ? (model.resyncs[AW_RSY_CLAIM] != 1 ||
             model.resyncs[AW_RSY_HOLES] != 1 || all_resyncs != 2) : claim_resync_low ? (model.resyncs[AW_RSY_CLAIM] != 1 || model.resyncs[AW_RSY_BELOW_E] == 0 ||
             all_resyncs != 1 + model.resyncs[AW_RSY_BELOW_E]) : (model.resyncs[AW_RSY_CLAIM] != 2 ||
             model.resyncs[AW_RSY_GAP_LARGE] != 1 || all_resyncs != 3)) ||
            stub.resync_seq[0] != 2 || model.fills != 1 ||
            stub.next_apply[0] != 3 + CR_NEW)
          tb_fail("expected the old session's resync, then a session resync at 2 and every new packet applied");
      end
      "claim_level_forged": begin
        $display("claims accepted %0d at %0d, next to apply %0d", model.resyncs[AW_RSY_CLAIM],
                 stub.resync_seq[0], stub.next_apply[0]);
        if (model.resyncs[AW_RSY_CLAIM] != 1 || stub.resync_seq[0] != 1 ||
            stub.next_apply[0] != 2 + LF_NEW || forged_applied != 0)
          tb_fail("expected one claim resync at the forged 1, that packet never applied and every later packet applied");
      end
      "claim_level_loss": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display("claims accepted %0d at %0d, resyncs %0d, declared %0d, fills %0d, next to apply %0d",
                 model.resyncs[AW_RSY_CLAIM], stub.resync_seq[0], all_resyncs, stub.declared,
                 model.fills, stub.next_apply[0]);
        if (model.resyncs[AW_RSY_CLAIM] != 1 || all_resyncs != 1 || stub.resync_seq[0] != ll_base() + 2 ||
            model.fills != 3 || stub.next_apply[0] != ll_base() + 3 + LL_NEW)
          tb_fail("expected one claim resync at the line's lower claim and every later packet applied");
      end
      "claim_down": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display("claims accepted %0d at %0d, resyncs %0d, declared %0d, requests %0d, next to apply %0d",
                 model.resyncs[AW_RSY_CLAIM], stub.resync_seq[0], all_resyncs, stub.declared,
                 rtx_frames, stub.next_apply[0]);
        if (claim_down_b) begin
          if (model.resyncs[AW_RSY_CLAIM] != 1 || all_resyncs != 1 || stub.resync_seq[0] != 100 ||
              stub.declared != 0 || rtx_frames != 0 || stub.next_apply[0] != 100 + CD_NEW ||
              forged_applied != 0)
            tb_fail("expected one claim resync at 100, no declaration, no request, the forged packet never applied and every new packet applied");
        end else begin
          if (model.resyncs[AW_RSY_CLAIM] != 1 || all_resyncs != 1 || stub.resync_seq[0] != 0 ||
              stub.declared != 1 || lo_decl_lo[0].size() != 1 || lo_decl_lo[0][0] != 0 ||
              lo_decl_count[0][0] != 100 || rtx_frames == 0 || stub.next_apply[0] != 100 + CD_NEW ||
              forged_applied != 0)
            tb_fail("expected one claim resync at the forged 0, 0 to 99 declared and requested, the forged packet never applied and every new packet applied");
        end
      end
      "claim_oldest": begin
        $display("claim events %0d, last code %0d time %0d, claim of A at %0d (standing %0d), of B counting %0d",
                 claim_open_seen, last_claim_code[0], last_claim_time[0],
                 model.ch[0].cl[2+AW_LINE_A].t, model.ch[0].cl[2+AW_LINE_A].v,
                 (model.ch[0].cl[AW_LINE_B].v && !model.ch[0].cl[AW_LINE_B].quiet) ||
                 (model.ch[0].cl[2+AW_LINE_B].v && !model.ch[0].cl[2+AW_LINE_B].quiet));
        if (!model.ch[0].cl[2+AW_LINE_A].v ||
            (model.ch[0].cl[AW_LINE_B].v && !model.ch[0].cl[AW_LINE_B].quiet) ||
            (model.ch[0].cl[2+AW_LINE_B].v && !model.ch[0].cl[2+AW_LINE_B].quiet) || claim_open_seen != 3 ||
            last_claim_code[0] != AW_HEV_CLAIM_OPEN ||
            last_claim_time[0] != model.ch[0].cl[2+AW_LINE_A].t)
          tb_fail("expected the last claim event to carry the time of A's standing claim");
      end
      "claim_run_low", "claim_run_start", "claim_forged_level", "claim_jump_keep", "claim_aged_next",
          "claim_rv4_reorder", "claim_rv4_forged_high", "claim_rv4_third_sess", "claim_rv4_late_old",
          "claim_rv4_first_copy", "claim_rv4_aged_pair", "claim_rv4_lead_lost", "claim_rv4_run_cap",
          "claim_rv4_silent", "claim_rv4_due", "claim_rv5_move_run", "claim_rv5_move_copy",
          "claim_rv5_quiet_block", "claim_rv5_stale_jump", "claim_rv5_predicted",
          "claim_low_reorder", "claim_low_lost", "claim_low_span", "claim_low_cut", "claim_low_jump",
          "claim_low_succ", "claim_low_renew", "claim_low_above", "claim_low_aged",
          "claim_low_min":
      claim_check();
      "forged_evidence": begin
        int all_resyncs;
        all_resyncs = model.gap_resyncs;
        foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
        $display("declared %0d (by evidence %0d), fills %0d, resyncs %0d, jumps %0d, requests %0d",
                 stub.declared, model.evidence_declares, model.fills, all_resyncs,
                 model.verdicts[AW_VERDICT_JUMP], rtx_frames);
        if (forged_below) begin
          // the holes below the forged frame may be declared, but only while
          // gap slots are free
          if (all_resyncs != 0) tb_fail("a forged frame below HP resynced a channel");
        end else if (stub.declared != 1 || model.evidence_declares != 1 || model.fills != 5 ||
                     all_resyncs != 0 || model.verdicts[AW_VERDICT_JUMP] != 2) begin
          tb_fail("expected only the joint loss declared and filled, and no resync");
        end
        for (int c = 0; c < 4; c++)
        if (stub.next_apply[c] != 100 + FE_N)
          tb_fail($sformatf("channel %0d applied up to %0d, sent up to %0d", c,
                            stub.next_apply[c], 100 + FE_N));
      end
      "top_seq": begin
        $display("jumps %0d, starts %0d, claim events %0d", model.verdicts[AW_VERDICT_JUMP],
                 model.verdicts[AW_VERDICT_START], claim_open_seen);
        if (model.verdicts[AW_VERDICT_JUMP] != 2407 || model.verdicts[AW_VERDICT_START] != 3 ||
            claim_open_seen != 1)
          tb_fail("expected 2407 jumps, 3 starts and only the session change's claim");
      end
      default: ;
    endcase
  endfunction

  function automatic void report_counts();
    $display("sent A %0d B %0d R %0d, dropped for room A %0d B %0d R %0d", sched.sent[0],
             sched.sent[1], sched.sent[2], sched.dropped[0], sched.dropped[1], sched.dropped[2]);
    $display("ops %0d, applied %0d, outcomes %0d, hole events %0d, declared %0d, resyncs %0d",
             stub.ops, stub.applied, ev_count, hev_count, stub.declared, stub.resynced);
    $display("outcomes: apply %0d hold %0d dup %0d jump %0d session %0d rec_drop %0d start %0d",
             model.verdicts[AW_VERDICT_APPLY], model.verdicts[AW_VERDICT_HOLD],
             model.verdicts[AW_VERDICT_DUP], model.verdicts[AW_VERDICT_JUMP],
             model.verdicts[AW_VERDICT_SESSION], model.verdicts[AW_VERDICT_REC_DROP],
             model.verdicts[AW_VERDICT_START]);
    $display("resyncs: holes %0d claim %0d below E %0d", model.resyncs[AW_RSY_HOLES],
             model.resyncs[AW_RSY_CLAIM], model.resyncs[AW_RSY_BELOW_E]);
    $display("gap fills %0d, resyncs by gap recovery at a declaration %0d", model.fills,
             model.gap_resyncs);
    $display("input fifo peak fill A %0d B %0d R %0d", max_fill[0], max_fill[1], max_fill[2]);
    $display("freed for a full deferred store A %0d B %0d R %0d, store peak %0d", park_freed[0],
             park_freed[1], park_freed[2], park_peak);
    $display("store replays %0d, kept at the head %0d, of them parked again %0d", park_replays,
             park_kept, park_reparked);
    for (int l = 0; l < NL; l++)
    if (park_drop_pulses[l] != park_freed[l])
      tb_fail($sformatf("line %0d: %0d freed descriptors reported, %0d freed", l,
                        park_drop_pulses[l], park_freed[l]));
    $display("packets at E held behind a running walk and moved by it: %0d", stub.late_holds);
  endfunction

  // scenarios
  longint unsigned inorder_seq[NC];
  task automatic sc_inorder(int n, int nchan);
    for (int k = 0; k < n; k++) begin
      int c;
      packet p;
      c = $urandom_range(nchan - 1);
      p = new(AW_LINE_A, c, 32'h5e55_0000 + c, inorder_seq[c]++, 0);
      sched.add(p);
    end
  endtask

  // both feed lines, B late by skew packets, independent loss never on both lines.
  // The lead line keeps every channel's first packet. Were it lost, the lead's
  // next packet would start the channel one higher and the lag's copy would be
  // a duplicate, which the count of sequences sent does not allow for.
  longint unsigned dual_seq[NC];
  longint unsigned dual_unique = 0;
  bit dual_begun[NC];
  task automatic sc_dual(int n, int skew, int loss_ppm, int nchan, bit b_leads);
    longint unsigned t;
    int lead;
    int lag;
    lead = b_leads ? AW_LINE_B : AW_LINE_A;
    lag = b_leads ? AW_LINE_A : AW_LINE_B;
    t = cycle;
    for (int k = 0; k < n; k++) begin
      int c;
      bit draw_lead;
      bit lose_lead;
      bit lose_lag;
      packet p;
      c = $urandom_range(nchan - 1);
      draw_lead = (k > 0) && ($urandom_range(999_999) < loss_ppm);
      lose_lag = (k > 0) && !draw_lead && ($urandom_range(999_999) < loss_ppm);
      lose_lead = draw_lead && dual_begun[c];
      dual_begun[c] = 1'b1;
      if (!lose_lead) begin
        p = new(lead, c, 32'hab00 + c, dual_seq[c], t + 8 * k);
        sched.add(p);
      end
      if (!lose_lag) begin
        p = new(lag, c, 32'hab00 + c, dual_seq[c], t + 8 * (k + skew));
        sched.add(p);
      end
      dual_seq[c]++;
      dual_unique++;
    end
  endtask

  // one line, packets displaced within the window
  longint unsigned reorder_seq[NC];
  task automatic sc_reorder(int n, int max_disp, int nchan, int first_chan);
    packet pk[$];
    for (int k = 0; k < n; k++) begin
      int c;
      packet p;
      c = first_chan + $urandom_range(nchan - 1);
      p = new(AW_LINE_A, c, 32'h7, reorder_seq[c]++, 0);
      pk.push_back(p);
    end
    for (int k = 1; k + 1 < n; k++) begin
      if ($urandom_range(99) < 10) begin
        int j;
        packet tmp;
        j = k + $urandom_range(max_disp);
        if (j >= n) j = n - 1;
        tmp   = pk[k];
        pk[k] = pk[j];
        pk[j] = tmp;
      end
    end
    foreach (pk[k]) sched.add(pk[k]);
  endtask

  // a long run held on A, one hole filled by B, lines faster than the
  // receivers can be, to measure intake during the advance
  task automatic sc_rate(int run);
    longint unsigned t;
    t = cycle;
    foreach (sched.gap[l]) sched.gap[l] = 6;
    for (int k = 0; k < run + 900; k++) begin
      packet p;
      if (k != 1) begin
        p = new(AW_LINE_A, 3, 32'h99, 64'd500 + k, t + 6 * k);
        sched.add(p);
      end
      p = new(AW_LINE_B, 3, 32'h99, 64'd500 + k, t + 6 * (k + run));
      sched.add(p);
      p = new(AW_LINE_R, 5, 32'h99, 64'd9000 + k, t + 6 * k);
      sched.add(p);
    end
  endtask

  task automatic sc_special();
    longint unsigned t;
    packet p;
    t = cycle;
    for (int k = 0; k < 300; k++) begin
      p = new(AW_LINE_A, 2, 32'h1234, 64'd50 + k, t + 8 * k);
      sched.add(p);
      if (k == 40) begin
        p = new(AW_LINE_B, 2, 32'h1234, 64'd50 + k + 64'd5000, t + 8 * k);
        sched.add(p);
      end
      if (k == 41) begin
        p = new(AW_LINE_B, 2, 32'h1234, 64'd50 + k + 64'd1024, t + 8 * k);
        sched.add(p);
      end
      if (k == 42) begin
        p = new(AW_LINE_B, 2, 32'h1234, 64'd50 + k + 64'd1023, t + 8 * k);
        sched.add(p);
      end
      if (k == 60) begin
        p = new(AW_LINE_B, 2, 32'h4321, 64'd50 + k + 1, t + 8 * k);
        sched.add(p);
      end
      if (k == 61) begin
        p = new(AW_LINE_B, 2, 32'h1234, 64'hffff_ffff_0000_0000, t + 8 * k);
        sched.add(p);
      end
      if (k % 3 == 0) begin
        p = new(AW_LINE_R, 2, 32'h1234, 64'd50 + k + 1, t + 8 * k);
        sched.add(p);
      end
    end
  endtask

  // held packets, reset, then the same sequences again on the same cells
  task automatic sc_reset_mid();
    longint unsigned t;
    packet p;
    t = cycle;
    for (int k = 0; k < 400; k++) begin
      if (k % 50 != 7) begin
        p = new(AW_LINE_A, k % 4, 32'hd0, 64'd3000 + k / 4, t + 8 * k);
        sched.add(p);
      end
    end
    while (!sched.empty()) @(posedge clk);
    repeat (3) @(posedge clk);
    $display("reset with %0d packets held, ops in flight",
             model.exp_hold.size() + stub.in_held.size());
    do_reset();
    t = cycle;
    for (int k = 0; k < 400; k++) begin
      if (k % 37 != 11) begin
        p = new(AW_LINE_A, k % 4, 32'hd0, 64'd3000 + k / 4, t + 8 * k);
        sched.add(p);
      end
      if (k >= 30) begin
        p = new(AW_LINE_B, (k - 30) % 4, 32'hd0, 64'd3000 + (k - 30) / 4, t + 8 * k);
        sched.add(p);
      end
    end
  endtask

  // sequences first to last in order on line B, one per 16 cycles from t
  task automatic stale_run(int chan, longint unsigned first, longint unsigned last, bit keep,
                           inout longint unsigned t, inout packet kept[$]);
    packet p;
    for (longint unsigned s = first; s <= last; s++) begin
      p = new(AW_LINE_B, chan, 32'hd0 + chan, s, t);
      sched.add(p);
      if (keep) kept.push_back(p);
      t = t + 16;
    end
  endtask

  // held packets left in the ring by a reset in mid traffic: after it, the
  // same channels sync just below them and walk across their ring slots, on
  // cells never used before the reset
  task automatic sc_reset_stale();
    longint unsigned t;
    longint unsigned limit;
    packet p;
    packet stale[$];
    packet none[$];
    bit used[int];
    int pool[$];
    int queued;
    bit all_held;
    t = cycle;
    for (int k = 0; k < 1200; k++) begin
      p = new(AW_LINE_A, k % 4, 32'hd0, 64'd3000 + k / 4, t + 8 * k);
      sched.add(p);
    end
    for (int s = 7000; s <= 7016; s++) begin
      for (int c = 9; c <= 10; c++) begin
        if (s != 7010) begin
          p = new(AW_LINE_B, c, 32'hd0 + c, s, t + 16 * (s - 7000) + 8 * (c - 9));
          sched.add(p);
          if (s > 7010) stale.push_back(p);
        end
      end
    end
    // channels 11 to 13: a sync, then holds above a hole
    t = t + 300;
    stale_run(11, 8000, 8000, 0, t, stale);
    stale_run(11, 8011, 8016, 1, t, stale);
    stale_run(12, 9000, 9000, 0, t, stale);
    stale_run(12, 9005, 9008, 1, t, stale);
    stale_run(13, 9500, 9500, 0, t, stale);
    stale_run(13, 9503, 9503, 1, t, stale);
    stale_run(13, 9505, 9505, 1, t, stale);

    // reset once every stale packet is held, line A still busy
    limit = cycle + 20_000;
    do begin
      @(posedge clk);
      all_held = sched.q[AW_LINE_B].size() == 0;
      foreach (stale[i]) if (all_held && !stub.in_held.exists(stale[i].pcell)) all_held = 1'b0;
    end while (!all_held && cycle < limit);
    if (!all_held) tb_fail("stale packets never held before the reset");
    queued = sched.q[AW_LINE_A].size();
    if (queued == 0) tb_fail("line A idle at the reset");
    foreach (stub.cell_seq[i]) used[i] = 1'b1;
    $display("reset with %0d packets held on channels 9 to 13, %0d queued on line A", stale.size(),
             queued);
    do_reset();

    // cells used before the reset stay out of use, so a stale slot shows
    stub.old_cell = used;
    foreach (stub.free_pool[i]) begin
      if (!used.exists(stub.free_pool[i])) pool.push_back(stub.free_pool[i]);
    end
    stub.free_pool = pool;

    t = cycle;
    for (int k = 0; k < 400; k++) begin
      p = new(AW_LINE_A, k % 4, 32'hd0, 64'd5000 + k / 4, t + 8 * k);
      sched.add(p);
    end
    // channel 9: sync at 7009, hold 7020, then 7010 (lost before the reset)
    // makes E reach 7011 with 7012..7019 still missing
    // channel 10: the same, then 7011..7019 in order on new cells, so E
    // passes every stale slot and moves 7020
    for (int c = 9; c <= 10; c++) begin
      p = new(AW_LINE_B, c, 32'hd0 + c, 64'd7009, t + 8 * (c - 9));
      sched.add(p);
      p = new(AW_LINE_B, c, 32'hd0 + c, 64'd7020, t + 16 + 8 * (c - 9));
      sched.add(p);
      p = new(AW_LINE_B, c, 32'hd0 + c, 64'd7010, t + 32 + 8 * (c - 9));
      sched.add(p);
    end
    for (int s = 7011; s <= 7019; s++) begin
      p = new(AW_LINE_B, 10, 32'hda, s, t + 48 + 8 * (s - 7011));
      sched.add(p);
    end

    // the stale slots again, on new cells: each packet is held normally and
    // applied when E reaches it. A stale slot would make a hold a duplicate
    // or a walk move a cell handed out before the reset.
    t = t + 200;
    // channel 11: holds between E and H at stale sequences, then the fill,
    // whose walks run into stale slots
    stale_run(11, 8005, 8005, 0, t, none);
    stale_run(11, 8030, 8030, 0, t, none);
    stale_run(11, 8012, 8012, 0, t, none);
    stale_run(11, 8014, 8014, 0, t, none);
    stale_run(11, 8020, 8020, 0, t, none);
    stale_run(11, 8006, 8011, 0, t, none);
    stale_run(11, 8013, 8013, 0, t, none);
    stale_run(11, 8015, 8019, 0, t, none);
    stale_run(11, 8021, 8029, 0, t, none);
    // channel 12: a walk over 9003 and 9004 stops before the stale 9005 and
    // 9006
    stale_run(12, 9001, 9001, 0, t, none);
    stale_run(12, 9003, 9004, 0, t, none);
    stale_run(12, 9020, 9020, 0, t, none);
    stale_run(12, 9002, 9002, 0, t, none);
    stale_run(12, 9005, 9019, 0, t, none);
    // channel 13: new holds and stale slots alternate, then an APPLY at the
    // stale 9503 advances over 9504 into the stale 9505
    stale_run(13, 9501, 9501, 0, t, none);
    stale_run(13, 9504, 9504, 0, t, none);
    stale_run(13, 9506, 9507, 0, t, none);
    stale_run(13, 9530, 9530, 0, t, none);
    stale_run(13, 9502, 9503, 0, t, none);
    stale_run(13, 9505, 9505, 0, t, none);
    stale_run(13, 9508, 9529, 0, t, none);
  endtask

  // two channels with a hole at E on both lines. The leader's copies are
  // held, then the lagging copies (held duplicates) come on A and B at full
  // rate while the recovery line also runs at full rate.
  task automatic sc_starve(int n);
    longint unsigned t;
    packet p;
    t = cycle + 4;
    p = new(AW_LINE_A, 1, 32'hab01, 64'd100, t);
    sched.add(p);
    p = new(AW_LINE_B, 2, 32'hab02, 64'd100, t);
    sched.add(p);
    for (int k = 0; k < n; k++) begin
      p = new(AW_LINE_B, 1, 32'hab01, 64'd102 + k, t + 16 + 8 * k);
      sched.add(p);
      p = new(AW_LINE_A, 2, 32'hab02, 64'd102 + k, t + 16 + 8 * k);
      sched.add(p);
    end
    t = t + 16 + 8 * n + 200;
    for (int k = 0; k < n; k++) begin
      p = new(AW_LINE_A, 1, 32'hab01, 64'd102 + k, t + 8 * k);
      sched.add(p);
      p = new(AW_LINE_B, 2, 32'hab02, 64'd102 + k, t + 8 * k);
      sched.add(p);
      p = new(AW_LINE_R, 5, 32'hab05, 64'd7 + k, t + 8 * k);
      sched.add(p);
    end
  endtask

  // every line at one frame per 8 cycles with B four cycles behind A: holds
  // inside holes (A on channel 1, B on channel 2) and held duplicates (A on
  // channel 2) beside holds above H (A on 8, B on 7) and recovery drops, all
  // while a long walk runs on channel 3. The holes are filled at the end.
  task automatic sc_worst(int n, int run);
    longint unsigned t;
    longint unsigned a1;
    longint unsigned a8;
    longint unsigned b2;
    longint unsigned b7;
    packet p;
    t = cycle + 4;
    p = new(AW_LINE_A, 3, 32'hc3, 64'd10, t);
    sched.add(p);
    for (int k = 0; k < run; k++) begin
      p = new(AW_LINE_A, 3, 32'hc3, 64'd12 + k, t + 8 + 8 * k);
      sched.add(p);
    end
    p = new(AW_LINE_A, 8, 32'hc8, 64'd50, t + 8 + 8 * run);
    sched.add(p);
    p = new(AW_LINE_B, 1, 32'hc1, 64'd100, t);
    sched.add(p);
    p = new(AW_LINE_B, 1, 32'hc1, 64'd1000, t + 8);
    sched.add(p);
    p = new(AW_LINE_B, 2, 32'hc2, 64'd100, t + 16);
    sched.add(p);
    p = new(AW_LINE_B, 2, 32'hc2, 64'd1000, t + 24);
    sched.add(p);
    p = new(AW_LINE_B, 7, 32'hc7, 64'd50, t + 32);
    sched.add(p);

    t  = t + 8 * run + 64;
    a1 = 102;
    a8 = 52;
    b2 = 102;
    b7 = 52;
    for (int k = 0; k < n; k++) begin
      if (k == 0) begin
        p = new(AW_LINE_A, 3, 32'hc3, 64'd11, t);
      end else if (k % 3 == 0) begin
        p = new(AW_LINE_A, 1, 32'hc1, a1++, t + 8 * k);
      end else if (k % 3 == 1 && b2 > 104) begin
        p = new(AW_LINE_A, 2, 32'hc2, b2 - 2 - $urandom_range(1), t + 8 * k);
      end else begin
        p = new(AW_LINE_A, 8, 32'hc8, a8++, t + 8 * k);
      end
      sched.add(p);
      if (k % 2 == 0) p = new(AW_LINE_B, 2, 32'hc2, b2++, t + 4 + 8 * k);
      else p = new(AW_LINE_B, 7, 32'hc7, b7++, t + 4 + 8 * k);
      sched.add(p);
      p = new(AW_LINE_R, 9, 32'hc9, 64'd5 + k, t + 2 + 8 * k);
      sched.add(p);
    end
    t = t + 8 * n;
    p = new(AW_LINE_A, 1, 32'hc1, 64'd101, t);
    sched.add(p);
    p = new(AW_LINE_A, 8, 32'hc8, 64'd51, t + 8);
    sched.add(p);
    p = new(AW_LINE_B, 2, 32'hc2, 64'd101, t + 4);
    sched.add(p);
    p = new(AW_LINE_B, 7, 32'hc7, 64'd51, t + 12);
    sched.add(p);
  endtask

  // E stays behind a hole at 101 with H at 1000, and A and B fill distinct
  // sequences of the hole on channel 1. In two frames of four B repeats A's
  // sequence of that frame, four or two cycles behind. R runs alongside. The
  // hole is filled at the end and the walk moves over every hold.
  task automatic sc_same(int n);
    longint unsigned t;
    packet p;
    t = cycle + 4;
    p = new(AW_LINE_A, 1, 32'h11, 64'd100, t);
    sched.add(p);
    p = new(AW_LINE_A, 1, 32'h11, 64'd1000, t + 8);
    sched.add(p);
    t = t + 64;
    for (int k = 0; k < n; k++) begin
      p = new(AW_LINE_A, 1, 32'h11, 64'd102 + 2 * k, t + 8 * k);
      sched.add(p);
      if (k % 4 == 0) begin
        p = new(AW_LINE_B, 1, 32'h11, 64'd103 + 2 * k, t + 4 + 8 * k);
        sched.add(p);
      end else if (k % 4 == 1) begin
        p = new(AW_LINE_B, 1, 32'h11, 64'd102 + 2 * k, t + 4 + 8 * k);
        sched.add(p);
      end else if (k % 4 == 3) begin
        p = new(AW_LINE_B, 1, 32'h11, 64'd102 + 2 * k, t + 2 + 8 * k);
        sched.add(p);
      end
      p = new(AW_LINE_R, 6, 32'h66, 64'd20 + k, t + 6 + 8 * k);
      sched.add(p);
    end
    t = t + 8 * n + 8;
    p = new(AW_LINE_A, 1, 32'h11, 64'd101, t);
    sched.add(p);
  endtask

  // offsets of A, B and R in the 8-cycle frame, one row of the table drawn
  // from the seed; +OFFS=abr (three digits 0..7) overrides it
  task automatic frame_offsets(int table_a[3], int table_b[3], int table_r[3], output int off_a,
                               output int off_b, output int off_r);
    int offs;
    int pick;
    pick  = $urandom_range(2);
    off_a = table_a[pick];
    off_b = table_b[pick];
    off_r = table_r[pick];
    if ($value$plusargs("OFFS=%d", offs)) begin
      off_a = (offs / 100) % 10;
      off_b = (offs / 10) % 10;
      off_r = offs % 10;
    end
    $display("frame offsets A %0d B %0d R %0d", off_a, off_b, off_r);
  endtask

  // sequencing as the lines deliver it, for choosing the next sequences
  longint unsigned gen_e;
  longint unsigned gen_h;
  bit gen_held[longint unsigned];

  function automatic void gen_apply();
    gen_e++;
    while (gen_held.exists(
        gen_e
    )) begin
      gen_held.delete(gen_e);
      gen_e++;
    end
  endfunction

  // A sends the channel's E in every frame, an APPLY with holds above E. B
  // sends a sequence between E and H in every frame, a fill of a hole or a
  // repeat of a held one, and every 16th frame it is E+1. R sends a frame
  // every 8 cycles. Every 100 frames B raises H instead, so the window keeps
  // room. The holes are filled at the end.
  task automatic sc_apply_checks(int n);
    longint unsigned t;
    packet p;
    int ta[3] = '{2, 4, 0};
    int tb[3] = '{0, 0, 0};
    int tr[3] = '{4, 2, 6};
    int off_a;
    int off_b;
    int off_r;
    frame_offsets(ta, tb, tr, off_a, off_b, off_r);
    gen_held.delete();
    t = cycle + 4;
    p = new(AW_LINE_A, 1, 32'ha1, 64'd100, t);
    sched.add(p);
    gen_e = 101;
    p = new(AW_LINE_B, 1, 32'ha1, 64'd1100, t + 8);
    sched.add(p);
    gen_h = 1100;
    gen_held[gen_h] = 1'b1;
    t = t + 64;
    for (int k = 0; k < n; k++) begin
      longint unsigned s_b;
      // B's sequence, chosen against E as it stands when B's frame comes
      for (int turn = 0; turn < 2; turn++) begin
        bit a_turn;
        a_turn = (turn == 0) ? (off_a <= off_b) : (off_a > off_b);
        if (a_turn) begin
          p = new(AW_LINE_A, 1, 32'ha1, gen_e, t + 8 * k + off_a);
          sched.add(p);
          gen_apply();
        end else begin
          if (k % 100 == 99 && gen_e + 1000 > gen_h) begin
            s_b   = gen_e + 1000;
            gen_h = s_b;
          end else if (k % 16 == 5 && off_b <= off_a) begin
            // the successor of A's next packet
            s_b = gen_e + 1;
          end else begin
            s_b = gen_e + 1 + $urandom_range(int'(gen_h - gen_e - 2));
          end
          p = new(AW_LINE_B, 1, 32'ha1, s_b, t + 8 * k + off_b);
          sched.add(p);
          gen_held[s_b] = 1'b1;
        end
      end
      p = new(AW_LINE_R, 4, 32'ha4, 64'd30 + k, t + 8 * k + off_r);
      sched.add(p);
    end
    // fill every hole up to H in order, so the last advance moves every hold
    t = t + 8 * n + 16;
    for (longint unsigned s = gen_e; s < gen_h; s++) begin
      if (!gen_held.exists(s)) begin
        p = new(AW_LINE_A, 1, 32'ha1, s, t);
        sched.add(p);
        t = t + 8;
      end
    end
  endtask

  // A and B send consecutive sequences in turn on one channel whose H is far
  // above E, so every APPLY leaves holes above it. R runs alongside.
  // Once E has passed H, one B frame holds a new far H instead. +MIDHOLD=1
  // holds the new H while the old one is still ahead, so a second hold sits
  // between E and H for a third of the run. +MIDHOLD=2 adds, every 40th B
  // frame, a hold 500 above E, so several holds lie between E and H.
  task automatic sc_probe(int n);
    longint unsigned t;
    packet p;
    int ta[3] = '{0, 0, 0};
    int tb[3] = '{4, 2, 6};
    int tr[3] = '{2, 4, 3};
    int off_a;
    int off_b;
    int off_r;
    int midhold;
    frame_offsets(ta, tb, tr, off_a, off_b, off_r);
    if (!$value$plusargs("MIDHOLD=%d", midhold)) midhold = 0;
    gen_held.delete();
    t = cycle + 4;
    p = new(AW_LINE_A, 2, 32'hb2, 64'd500, t);
    sched.add(p);
    gen_e = 501;
    p = new(AW_LINE_B, 2, 32'hb2, 64'd1400, t + 8);
    sched.add(p);
    gen_h = 1400;
    gen_held[gen_h] = 1'b1;
    t = t + 64;
    for (int k = 0; k < n; k++) begin
      for (int turn = 0; turn < 2; turn++) begin
        bit a_turn;
        a_turn = (turn == 0) ? (off_a <= off_b) : (off_a > off_b);
        if (a_turn) begin
          p = new(AW_LINE_A, 2, 32'hb2, gen_e, t + 8 * k + off_a);
          sched.add(p);
          gen_apply();
        end else if (midhold == 2 && k % 40 == 7) begin
          gen_h = (gen_h > gen_e + 500) ? gen_h : gen_e + 500;
          gen_held[gen_e+500] = 1'b1;
          p = new(AW_LINE_B, 2, 32'hb2, gen_e + 500, t + 8 * k + off_b);
          sched.add(p);
        end else if (midhold ? (gen_h < gen_e + 300) : (gen_h < gen_e)) begin
          gen_h = gen_e + 900;
          gen_held[gen_h] = 1'b1;
          p = new(AW_LINE_B, 2, 32'hb2, gen_h, t + 8 * k + off_b);
          sched.add(p);
        end else begin
          p = new(AW_LINE_B, 2, 32'hb2, gen_e, t + 8 * k + off_b);
          sched.add(p);
          gen_apply();
        end
      end
      p = new(AW_LINE_R, 5, 32'hb5, 64'd40 + k, t + 8 * k + off_r);
      sched.add(p);
    end
  endtask

  task automatic sc_silence();
    longint unsigned t;
    packet p;
    cfg_line_timeout = 32'd2_000;
    t = cycle;
    for (int k = 0; k < 40; k++) begin
      p = new(AW_LINE_A, 1, 32'h5, 64'd10 + k, t + 8 * k);
      sched.add(p);
      if (k < 10) begin
        p = new(AW_LINE_B, 1, 32'h5, 64'd10 + k, t + 8 * k);
        sched.add(p);
      end
    end
    p = new(AW_LINE_A, 1, 32'h5, 64'd50, t + 8 * 40 + 2000);
    sched.add(p);
    p = new(AW_LINE_R, 1, 32'h5, 64'd50, t + 8 * 40 + 2000);
    sched.add(p);
  endtask

  // line state against the last delivery, away from the edges
  longint unsigned last_ns[NL];
  bit seen_line[NL];
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (seen_line[l]) seen_line[l] = 1'b0;
    end else begin
      for (int l = 0; l < NL; l++) begin
        if (rx_desc_valid[l]) begin
          seen_line[l] = 1'b1;
          last_ns[l]   = rx_desc_time[l*AW_TIME_W+:AW_TIME_W];
        end
        if (seq_init_done) begin
          longint unsigned age;
          age = ptp_time - last_ns[l];
          if (seen_line[l] && age + 30 < cfg_line_timeout && age > 60 && !seq_line_up[l]) begin
            tb_errors++;
            $error("line %0d down at age %0d ns", l, age);
          end
          if ((!seen_line[l] || age > cfg_line_timeout + 30) && seq_line_up[l]) begin
            tb_errors++;
            $error("line %0d up at age %0d ns", l, age);
          end
        end
      end
    end
  end


  function automatic void put(int line, int chan, bit [31:0] sess, longint unsigned seq,
                              longint unsigned at);
    packet p;
    p = new(line, chan, sess, seq, at);
    sched.add(p);
  endfunction

  // longest walk: steps, cycles and intake while it ran
  bit was_busy = 1'b0;
  longint unsigned wp_start = 0;
  longint unsigned wp_intake = 0;
  longint unsigned wp_steps = 0;
  longint unsigned best_steps = 0;
  longint unsigned best_cycles = 0;
  longint unsigned best_intake = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_arb.u_walk.wk_busy) begin
        if (!was_busy) begin
          wp_start  = cycle;
          wp_intake = 0;
          wp_steps  = 0;
        end
        if (dut.u_arb.u_judge.head_take) wp_intake++;
        if (dut.u_arb.wk_emit) wp_steps++;
      end else if (was_busy && wp_steps > best_steps) begin
        best_steps  = wp_steps;
        best_cycles = cycle - wp_start;
        best_intake = wp_intake;
      end
      was_busy = dut.u_arb.u_walk.wk_busy;
    end
  end

  // hole records: reveals, fills at both edges, splits and removals on one
  // line, then 32 records and a 33rd reveal, then 32 records and a split
  task automatic sc_holes();
    longint unsigned t;
    packet p;
    longint unsigned s;
    longint unsigned order[$];
    t = cycle;
    p = new(AW_LINE_A, 4, 32'h44, 64'd100, t);
    sched.add(p);
    for (s = 102; s <= 140; s += 2) order.push_back(s);
    order.push_back(200);
    foreach (order[i]) put(AW_LINE_A, 4, 32'h44, order[i], t + 8 * i);
    order.delete();
    order = '{180, 170, 190, 161, 199, 175, 165, 171, 189, 101, 103, 121, 185};
    foreach (order[i]) put(AW_LINE_A, 4, 32'h44, order[i], t + 400 + 8 * i);
    order.delete();
    for (s = 105; s < 200; s++) order.push_back(s);
    order.shuffle();
    foreach (order[i]) put(AW_LINE_A, 4, 32'h44, order[i], t + 600 + 8 * i);
    put(AW_LINE_A, 4, 32'h44, 64'd104, t + 1500);

    // 32 records, then a 33rd reveal resyncs the channel at the revealing packet
    put(AW_LINE_B, 5, 32'h55, 64'd1000, t);
    for (s = 1002; s <= 1064; s += 2) put(AW_LINE_B, 5, 32'h55, s, t);
    put(AW_LINE_B, 5, 32'h55, 64'd1066, t);
    for (s = 1067; s <= 1080; s++) put(AW_LINE_B, 5, 32'h55, s, t);
    put(AW_LINE_B, 5, 32'h55, 64'd1010, t);

    // 31 small records and a large one, then a split of the large one
    put(AW_LINE_R, 6, 32'h66, 64'd3000, t);
    put(AW_LINE_A, 6, 32'h66, 64'd2000, t + 2000);
    for (s = 2002; s <= 2062; s += 2) put(AW_LINE_A, 6, 32'h66, s, t + 2000);
    put(AW_LINE_A, 6, 32'h66, 64'd2200, t + 2000);
    put(AW_LINE_A, 6, 32'h66, 64'd2100, t + 2000);
    for (s = 2101; s <= 2110; s++) put(AW_LINE_A, 6, 32'h66, s, t + 2000);
    put(AW_LINE_R, 6, 32'h66, 64'd2105, t + 2000);
  endtask

  // A loses three packets and B runs a whole gap timer behind, so a B packet
  // later than the reveal time plus the gap timer declares the hole
  task automatic sc_declare_other();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < 1000; k++) begin
      if (k < 50 || k > 52) put(AW_LINE_A, 7, 32'h77, 64'd10_000 + k, t + 8 * k);
      put(AW_LINE_B, 7, 32'h77, 64'd10_000 + k, t + 8 * (k + 1000));
    end
  endtask

  // B never runs and A loses five packets, pauses past the reveal time plus the
  // gap timer plus 1 us, then runs on: ptp_time declares the hole (SR-4).
  // Then the same with A running throughout on another channel.
  longint unsigned ptp_deadline;
  task automatic sc_declare_ptp();
    longint unsigned t;
    longint unsigned deadline_cycle;
    int decl_before;
    t = cycle;
    for (int k = 0; k < 300; k++) begin
      if (k < 100 || k > 104) put(AW_LINE_A, 8, 32'h88, 64'd500 + k, t + 8 * k);
    end
    while (model.ch[8].holes.size() == 0) @(posedge clk);
    ptp_deadline = model.ch[8].holes[0].t + model.gap_timer + 64'd1_000;
    decl_before  = stub.declared;
    while (ptp_time <= ptp_deadline) @(posedge clk);
    deadline_cycle = cycle;
    while (stub.declared == decl_before && cycle < deadline_cycle + 200) @(posedge clk);
    if (stub.declared != decl_before + 1 || declare_cycle[$] > deadline_cycle + DECLARE_LATENCY)
      tb_fail($sformatf(
              "%0d declarations, the last %0d cycles past the deadline",
              stub.declared - decl_before,
              declare_cycle[$] - deadline_cycle
              ));
    else $display("hole declared %0d cycles after the deadline", declare_cycle[$] - deadline_cycle);
    t = cycle;
    for (int k = 300; k < 400; k++) put(AW_LINE_A, 8, 32'h88, 64'd500 + k, t + 8 * (k - 300));

    // A runs on without a pause, one frame of channel 18 per 16 cycles: its
    // own packets later than the gap timer do not declare, and the first one
    // that arrives after the deadline does
    t = cycle + 8 * 100;
    for (int k = 0; k < 700; k++) begin
      if (k < 100 || k > 104) put(AW_LINE_A, 18, 32'h18, 64'd900 + k, t + 16 * k);
    end
  endtask

  // the first request of a gap declared by ptp_time, over every phase of the
  // scan. 320 holes come one at a time, on the 32 channels in turn. A loses
  // one packet and holds the next, and the recovery line fills the gap soon
  // after its request, so no advance of the channel is queued or running when
  // the hole falls due. Every declaration must be taken and every first
  // request must start within the stated bounds of ptp_time passing the
  // reveal time plus GAP_TIMER plus 1,040 ns, and the spread of the waits
  // must cover a whole round of the scan.
  localparam int DUE_HOLES = 320;
  localparam int DUE_SPACING = 131;
  localparam int DUE_FILL = 1300;
  localparam longint unsigned DUE_TAKE_CYCLES = 64'd42;
  localparam longint unsigned DUE_BEAT_CYCLES = 64'd49;
  longint unsigned due_pass_time[NC];
  longint unsigned due_pass[NC];
  bit due_open[NC];
  bit due_passed[NC];
  longint unsigned due_taken_at = 0;
  longint unsigned due_take_max = 0;
  longint unsigned due_beat_min = '1;
  longint unsigned due_beat_max = 0;
  int due_requests = 0;
  int due_stray = 0;
  bit due_in_frame = 1'b0;
  longint unsigned due_last[NC];

  always @(posedge clk) begin
    if (rst_n && test_name == "declare_due" && model != null) begin
      for (int c = 0; c < NC; c++) begin
        if (!due_open[c] && model.ch[c].holes.size() > 0) begin
          due_open[c] = 1'b1;
          due_passed[c] = 1'b0;
          due_pass_time[c] = model.ch[c].holes[0].t + cfg_gap_timer + 64'd1_040;
        end
        if (due_open[c] && !due_passed[c] && ptp_time > due_pass_time[c]) begin
          due_passed[c] = 1'b1;
          due_pass[c] = cycle;
        end
      end
      if (dut.u_rec.decl_taken) due_taken_at = cycle;
      if (m_rtx_tvalid) begin
        if (!due_in_frame) begin
          int c;
          c = dut.u_rec.u_rtx.frame_chan_q;
          if (due_open[c] && due_passed[c] && due_taken_at >= due_pass[c]) begin
            due_requests++;
            if (due_taken_at - due_pass[c] > due_take_max) due_take_max = due_taken_at - due_pass[c];
            if (cycle - due_pass[c] > due_beat_max) due_beat_max = cycle - due_pass[c];
            if (cycle - due_pass[c] < due_beat_min) due_beat_min = cycle - due_pass[c];
          end else due_stray++;
          due_open[c] = 1'b0;
        end
        due_in_frame = !m_rtx_tlast;
      end
    end
  end

  task automatic sc_declare_due();
    longint unsigned t;
    cfg_gap_timer = 32'd2_000;
    t = cycle;
    for (int k = 0; k < DUE_HOLES; k++) begin
      int c;
      bit [31:0] sess;
      longint unsigned s;
      longint unsigned at;
      c = k % NC;
      sess = 32'hd0e0_0000 + c;
      s = 64'd100 + 64'd10 * (k / NC);
      at = t + 2000 + DUE_SPACING * k;
      put(AW_LINE_A, c, sess, s, at - 40);
      put(AW_LINE_A, c, sess, s + 2, at);
      put(AW_LINE_R, c, sess, s + 1, at + DUE_FILL);
      for (int j = 3; j < 10; j++) put(AW_LINE_A, c, sess, s + j, at + DUE_FILL + 100 + 8 * j);
      due_last[c] = s + 10;
    end
    rv_sort();
  endtask

  function automatic void declare_due_check();
    int all_resyncs;
    all_resyncs = model.gap_resyncs;
    foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
    $display(
        "requests %0d of %0d holes, stray frames %0d, declared %0d, fills %0d, resyncs %0d; declarations taken at most %0d cycles and first beats %0d to %0d cycles after the scan time",
        due_requests, DUE_HOLES, due_stray, stub.declared, model.fills, all_resyncs, due_take_max,
        due_beat_min, due_beat_max);
    if (due_requests != DUE_HOLES || due_stray != 0 || stub.declared != DUE_HOLES ||
        model.fills != DUE_HOLES || all_resyncs != 0)
      tb_fail("expected one declaration, one first request and one fill for every hole");
    if (due_take_max > DUE_TAKE_CYCLES || due_beat_max > DUE_BEAT_CYCLES)
      tb_fail("a declaration or a first request came after its bound");
    if (due_beat_max - due_beat_min < 64'd31)
      tb_fail("the holes did not fall due at every phase of the scan");
    for (int c = 0; c < NC; c++)
    if (stub.next_apply[c] != due_last[c])
      tb_fail($sformatf(
              "channel %0d applied up to %0d, sent up to %0d", c, stub.next_apply[c], due_last[c]
              ));
  endfunction

  // a jump claim on A confirmed by B beyond the window and within 1,024 of it
  task automatic sc_claim_confirm();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < 200; k++) begin
      put(AW_LINE_A, 9, 32'h99, 64'd100 + k, t + 8 * k);
      put(AW_LINE_B, 9, 32'h99, 64'd100 + k, t + 4 + 8 * k);
    end
    t = t + 8 * 200;
    put(AW_LINE_A, 9, 32'h99, 64'd5300, t);
    put(AW_LINE_B, 9, 32'h99, 64'd5310, t + 4);
    for (int k = 1; k < 100; k++) begin
      put(AW_LINE_A, 9, 32'h99, 64'd5310 + k, t + 8 * k);
      put(AW_LINE_B, 9, 32'h99, 64'd5310 + k, t + 4 + 8 * k);
    end
    // both lines lose 5410, so 5411 to 5430 are held in the old session
    t = t + 8 * 100;
    for (int k = 0; k < 20; k++) begin
      put(AW_LINE_A, 9, 32'h99, 64'd5411 + k, t + 8 * k);
      put(AW_LINE_B, 9, 32'h99, 64'd5411 + k, t + 4 + 8 * k);
    end
    // a session claim on B confirmed by A drops them, and the new session
    // holds the same sequences on the same ring slots before its hole fills
    t = t + 8 * 20;
    put(AW_LINE_B, 9, 32'h9a, 64'd5405, t);
    put(AW_LINE_A, 9, 32'h9a, 64'd5407, t + 8);
    for (int k = 5408; k <= 5440; k++) begin
      if (k != 5411) begin
        put(AW_LINE_A, 9, 32'h9a, k, t + 8 * (k - 5406));
        put(AW_LINE_B, 9, 32'h9a, k, t + 4 + 8 * (k - 5406));
      end
    end
    put(AW_LINE_A, 9, 32'h9a, 64'd5411, t + 8 * 40);
  endtask

  // a session change under skew (VF-2): A moves to the new session 300 packets
  // ahead of B. A loses the last old-session packets and the first new one, so
  // B delivers old packets at E while A's claim ages, and B's first new packet
  // is below A's claim. That packet alone cannot move the resync point below
  // A's claim, but it makes B's own claim, whose run reaches A's claim when B's
  // copy of it confirms, so the channel resyncs at B's first new packet and its
  // hole is declared at once. Both lines lose three old packets early, and
  // their gap is still open at the change.
  localparam int SKEW_CHAN = 20;
  localparam int SKEW_LAG = 300;
  localparam int SKEW_OLD = 1500;
  localparam int SKEW_NEW = 1200;
  localparam longint unsigned SKEW_NEW_FIRST = 64'd40;
  task automatic sc_session_skew();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < SKEW_OLD + SKEW_NEW; k++) begin
      bit [31:0] sess;
      longint unsigned s;
      bit both_lose;
      bit a_loses;
      sess = (k < SKEW_OLD) ? 32'h2000 : 32'h2001;
      s = (k < SKEW_OLD) ? 64'd100 + k : SKEW_NEW_FIRST + (k - SKEW_OLD);
      both_lose = (k >= 50 && k <= 52);
      a_loses = (k >= SKEW_OLD - 3 && k <= SKEW_OLD);
      if (!both_lose && !a_loses) put(AW_LINE_A, SKEW_CHAN, sess, s, t + 8 * k);
      if (!both_lose) put(AW_LINE_B, SKEW_CHAN, sess, s, t + 4 + 8 * (k + SKEW_LAG));
    end
    // a late retransmission of the cancelled gap
    put(AW_LINE_R, SKEW_CHAN, 32'h2000, 64'd150, t + 8 * (SKEW_OLD + SKEW_NEW + SKEW_LAG) + 16);
    // the retransmission of B's first new packet, which only B delivered
    put(AW_LINE_R, SKEW_CHAN, 32'h2001, SKEW_NEW_FIRST, t + 8 * (SKEW_OLD + SKEW_LAG) + 2_000);
  endtask

  // both lines lose the same 500 packets of a channel at full line rate
  // (VF-1). B lags by 20 packets, and its first packet above the loss declares
  // the hole at once, long before a window's worth of A's packets could turn
  // into a jump. The recovery line then delivers the 500 packets.
  localparam int LOSE_CHAN = 21;
  localparam int LOSE_N = 3000;
  localparam int LOSE_FIRST = 900;
  localparam int LOSE_LEN = 500;
  localparam int LOSE_LAG = 20;
  longint unsigned lose_evidence_at;
  task automatic sc_both_lose();
    longint unsigned t;
    longint unsigned t_rec;
    t = cycle;
    for (int k = 0; k < LOSE_N; k++) begin
      if (k < LOSE_FIRST || k >= LOSE_FIRST + LOSE_LEN) begin
        put(AW_LINE_A, LOSE_CHAN, 32'h2100, 64'd100 + k, t + 8 * k);
        put(AW_LINE_B, LOSE_CHAN, 32'h2100, 64'd100 + k, t + 4 + 8 * (k + LOSE_LAG));
      end
    end
    lose_evidence_at = t + 4 + 8 * (LOSE_FIRST + LOSE_LEN + LOSE_LAG);
    t_rec = lose_evidence_at + 200;
    for (int j = 0; j < LOSE_LEN; j++)
      put(AW_LINE_R, LOSE_CHAN, 32'h2100, 64'd100 + LOSE_FIRST + j, t_rec + 8 * j);
  endtask

  // the intake under one stalled channel (RV-11): feed A, feed B and the
  // recovery line at one frame per 8 cycles over 32 channels. Channel 31 holds
  // 1,023 packets above a hole that A lost, B fills it 42 us later, and the
  // channel advances over all of them. During that walk A reveals a 33rd hole
  // on the channel, whose resync waits for the walk, and B carries a forged
  // far-future packet of it. No frame may be refused for intake room, the
  // other channels must be applied in full, and the channel must resync
  // within 2W + 8(Q + A) + 224 cycles of its walk's first move, with Q taken
  // as every descriptor of the channel delivered meanwhile.
  localparam int STALL_CHAN = 31;
  localparam int STALL_HELD = 1023;
  localparam int STALL_HOLES = 33;
  localparam longint unsigned STALL_BASE = 64'd5000;
  localparam int STALL_LAG = 16 * STALL_HELD + 64;
  longint unsigned stall_bg_seq[NC];
  longint unsigned stall_walk_at = 0;
  longint unsigned stall_resync_at = 0;
  int stall_parked = 0;
  int stall_actions = 0;
  // a descriptor that parks is judged within 2W + 8(Q + A) + 224 cycles
  localparam int PARK_BOUND_SLACK = 224;
  task automatic sc_stall_free();
    longint unsigned t;
    longint unsigned x_seq;
    int n_slots;
    int k_walk;
    int x_left;
    cfg_gap_timer = 32'd200_000;
    foreach (stall_bg_seq[c]) stall_bg_seq[c] = 64'd1000;
    t = cycle;
    k_walk = STALL_LAG / 8 + 4;
    n_slots = k_walk + 600;
    x_seq = STALL_BASE;
    x_left = 0;
    for (int k = 0; k < n_slots; k++) begin
      int c;
      bit [31:0] sess;
      longint unsigned s;
      bit a_sends;
      a_sends = 1'b1;
      // channel 31: its start, the lost packet and 1,023 held behind it on
      // even slots, then 33 packets two apart from the fill's slot on
      if (k < 2 * (STALL_HELD + 2) && k % 2 == 0) begin
        c = STALL_CHAN;
        s = x_seq;
        a_sends = (x_seq != STALL_BASE + 1);
        x_seq++;
      end else if (k >= k_walk && k < k_walk + 2 * STALL_HOLES && k % 2 == 0) begin
        if (k == k_walk) x_seq = STALL_BASE + STALL_HELD + 2;
        c = STALL_CHAN;
        s = x_seq + 1;
        x_seq += 2;
      end else begin
        c = k % (NC - 1);
        s = stall_bg_seq[c];
        stall_bg_seq[c]++;
      end
      sess = 32'h3100 + c;
      if (a_sends) put(AW_LINE_A, c, sess, s, t + 8 * k);
      put(AW_LINE_B, c, sess, s, t + 4 + STALL_LAG + 8 * k);
      // recovery copies of packets applied long ago, dropped as duplicates
      if (k >= 64) put(AW_LINE_R, k % (NC - 1), 32'h3100 + k % (NC - 1), 64'd1000, t + 2 + 8 * k);
    end
    // the forged packet rides on B during the walk
    put(AW_LINE_B, STALL_CHAN, 32'h3100 + STALL_CHAN, 64'd1_000_000_000_000,
        t + 6 + STALL_LAG + 8 * 40);
  endtask

  // the walk's first move and the resync of the stalled channel, and the
  // descriptors of that channel that arrive between them
  always @(posedge clk) begin
    if (rst_n && test_name == "stall_free") begin
      if (dut.arb_lop_valid && dut.rec_lop_ready && dut.arb_lop_chan == STALL_CHAN) begin
        if (dut.arb_lop_code == AW_LOP_MOVE_HELD && stall_walk_at == 0) stall_walk_at = cycle;
        if (dut.arb_lop_code == AW_LOP_RESYNC && stall_resync_at == 0) stall_resync_at = cycle;
      end
      if (stall_walk_at != 0 && stall_resync_at == 0) begin
        for (int l = 0; l < NL; l++)
        if (rx_desc_valid[l] && rx_desc_chan[l*AW_CHAN_W+:AW_CHAN_W] == STALL_CHAN) stall_parked++;
        if (slot_acted_other()) stall_actions++;
      end
    end
  end

  // a slot that declares or resyncs, and so leaves its descriptor to be
  // looked at again
  function automatic bit slot_acted_other();
    return dut.u_arb.u_judge.v_s2 &&
        (dut.u_arb.u_judge.u_act.act >= 3'd2 || (dut.u_arb.u_judge.decl_s2 && dut.u_arb.u_judge.u_act.act != 3'd0));
  endfunction

  // the deferred intake at its worst: feed A, feed B and the recovery line at
  // one frame per 8 cycles over all 32 channels. Channels 31 and 30 each hold
  // 1,023 packets above a packet that A lost, and B fills both 16 cycles
  // apart, so the walk of channel 30 queues behind that of channel 31. Each
  // channel then reveals a 33rd hole during the walks and resyncs, and B
  // carries a forged far-future packet of channel 30 meanwhile. No frame may
  // be refused, no request sent, every other channel must be applied in full,
  // and each walking channel must resync within 2W + 8(Q + A) + 224 cycles of
  // the first walk's first move, where W counts both walks for channel 30.
  localparam int PW_HELD = 1023;
  localparam int PW_HOLES = 33;
  localparam longint unsigned PW_BASE = 64'd7000;
  localparam int PW_LAG = 32 * PW_HELD + 96;
  localparam int PW_FIRST = 31;
  localparam int PW_SECOND = 30;
  longint unsigned pw_bg_seq[NC];
  longint unsigned pw_walk_at = 0;
  longint unsigned pw_resync_at[2] = '{0, 0};
  int pw_parked[2] = '{0, 0};
  int pw_actions[2] = '{0, 0};
  task automatic sc_park_worst();
    longint unsigned t;
    longint unsigned x_seq[2];
    int k_walk;
    int n_slots;
    cfg_gap_timer = 32'd400_000;
    foreach (pw_bg_seq[c]) pw_bg_seq[c] = 64'd1000;
    t = cycle;
    k_walk = PW_LAG / 8 + 8;
    n_slots = k_walk + 4 * PW_HOLES + 800;
    x_seq[0] = PW_BASE;
    x_seq[1] = PW_BASE;
    for (int k = 0; k < n_slots; k++) begin
      int c;
      int w;
      bit [31:0] sess;
      longint unsigned s;
      bit a_sends;
      a_sends = 1'b1;
      w = -1;
      if (k % 4 == 0) w = 0;
      if (k % 4 == 2) w = 1;
      if (w >= 0 && k < 4 * (PW_HELD + 2)) begin
        // the start, the lost packet and 1,023 held behind it
        c = (w == 0) ? PW_FIRST : PW_SECOND;
        s = x_seq[w];
        a_sends = (x_seq[w] != PW_BASE + 1);
        x_seq[w]++;
      end else if (w >= 0 && k >= k_walk && k < k_walk + 4 * PW_HOLES) begin
        // one packet two above the last, so each reveals a hole
        if (k < k_walk + 4) x_seq[w] = PW_BASE + PW_HELD + 2;
        c = (w == 0) ? PW_FIRST : PW_SECOND;
        s = x_seq[w] + 1;
        x_seq[w] += 2;
      end else begin
        c = k % (NC - 2);
        s = pw_bg_seq[c];
        pw_bg_seq[c]++;
      end
      sess = 32'h7700 + c;
      if (a_sends) put(AW_LINE_A, c, sess, s, t + 8 * k);
      put(AW_LINE_B, c, sess, s, t + 4 + PW_LAG + 8 * k);
      if (k >= 64) put(AW_LINE_R, k % (NC - 2), 32'h7700 + k % (NC - 2), 64'd1000, t + 2 + 8 * k);
    end
    put(AW_LINE_B, PW_SECOND, 32'h7700 + PW_SECOND, 64'd2_000_000_000_000,
        t + 6 + PW_LAG + 8 * 60);
  endtask

  always @(posedge clk) begin
    if (rst_n && test_name == "park_worst") begin
      if (dut.arb_lop_valid && dut.rec_lop_ready) begin
        if (dut.arb_lop_code == AW_LOP_MOVE_HELD && pw_walk_at == 0) pw_walk_at = cycle;
        if (dut.arb_lop_code == AW_LOP_RESYNC && dut.arb_lop_chan == PW_FIRST && pw_resync_at[0] == 0)
          pw_resync_at[0] = cycle;
        if (dut.arb_lop_code == AW_LOP_RESYNC && dut.arb_lop_chan == PW_SECOND && pw_resync_at[1] == 0)
          pw_resync_at[1] = cycle;
      end
      for (int w = 0; w < 2; w++) begin
        if (pw_walk_at != 0 && pw_resync_at[w] == 0) begin
          // entries that can stand ahead: both walking channels' descriptors
          for (int l = 0; l < NL; l++)
          if (rx_desc_valid[l] && (rx_desc_chan[l*AW_CHAN_W+:AW_CHAN_W] == PW_FIRST ||
                                   rx_desc_chan[l*AW_CHAN_W+:AW_CHAN_W] == PW_SECOND))
            pw_parked[w]++;
          if (slot_acted_other()) pw_actions[w]++;
        end
      end
    end
  end

  function automatic void park_worst_check();
    longint unsigned bound[2];
    // channel 30's entries stand blocked ahead of channel 31's in the store,
    // so both walks count for each
    bound[0] = 2 * 2 * PW_HELD + 8 * (pw_parked[0] + pw_actions[0]) + PARK_BOUND_SLACK;
    bound[1] = 2 * 2 * PW_HELD + 8 * (pw_parked[1] + pw_actions[1]) + PARK_BOUND_SLACK;
    $display(
        "refused for room A %0d B %0d R %0d; requests %0d; store peak %0d; hole resyncs %0d",
        sched.dropped[0], sched.dropped[1], sched.dropped[2], rtx_frames, park_peak,
        model.resyncs[AW_RSY_HOLES]);
    for (int w = 0; w < 2; w++)
    $display("walking channel %0d: resync %0d cycles after the first walk's start, bound %0d (Q %0d, A %0d)",
             w == 0 ? PW_FIRST : PW_SECOND, pw_resync_at[w] - pw_walk_at, bound[w], pw_parked[w],
             pw_actions[w]);
    if (sched.dropped[0] + sched.dropped[1] + sched.dropped[2] != 0)
      tb_fail("descriptors were refused for intake room");
    if (rtx_frames != 0) tb_fail("a retransmission request was sent");
    if (model.resyncs[AW_RSY_HOLES] != 2) tb_fail("expected one hole resync of each walking channel");
    for (int w = 0; w < 2; w++)
    if (pw_walk_at == 0 || pw_resync_at[w] == 0 || pw_resync_at[w] - pw_walk_at > bound[w])
      tb_fail($sformatf("walking channel %0d did not resync within its bound", w == 0 ? PW_FIRST : PW_SECOND));
    for (int c = 0; c < NC - 2; c++)
    if (stub.next_apply[c] != pw_bg_seq[c])
      tb_fail($sformatf("channel %0d applied up to %0d, sent up to %0d", c, stub.next_apply[c],
                        pw_bg_seq[c]));
  endfunction

  // the deferred store's peak fill, its replays, the replays that stay at the
  // head (an action or a new wait), and the freed descriptors it reports
  int park_replays = 0;
  int park_kept = 0;
  int park_reparked = 0;
  int park_drop_pulses[NL] = '{0, 0, 0};
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_arb.u_park.fill_q > park_peak) park_peak = dut.u_arb.u_park.fill_q;
      if (dut.u_arb.u_park.odd && dut.u_arb.u_park.src_rep_s2) begin
        park_replays++;
        if (!dut.u_arb.u_park.slot_take) park_kept++;
        if (dut.u_arb.u_park.slot_park) park_reparked++;
      end
      for (int l = 0; l < NL; l++) if (dut.seq_park_drop[l]) park_drop_pulses[l]++;
    end
  end

  // an advance with live packets ahead of it: both lines warm up over 32
  // channels, then A loses the packet at E of channel 5 and sends the next
  // 1,023 in a burst, then the live packets of all channels, and B sends the
  // same stream later. A also loses its first live packets of the channel, so
  // none of them lies beyond the window, where it would declare the hole at
  // E. B's fill starts the advance, and A's next packet of the channel lies
  // just above the new E and would write the ring a window ahead of the walk.
  localparam int AHEAD_CHAN = 5;
  localparam int AHEAD_HELD = 1023;
  localparam int AHEAD_LOST = 1;
  localparam int AHEAD_WARM = 64;
  localparam longint unsigned AHEAD_BASE = 64'h0123_4567_0050_0585;
  localparam int AHEAD_LIVE = AHEAD_HELD + 1 + AHEAD_WARM;
  // B's fill comes 4 cycles ahead of A's next packet of the channel
  localparam int AHEAD_LAG = AHEAD_HELD + AHEAD_CHAN + 32 * AHEAD_LOST;
  localparam int AHEAD_SLOTS = AHEAD_LIVE + 32 * 80;
  longint unsigned ahead_next[NC];
  int ahead_far_stalls = 0;
  task automatic sc_walk_ahead();
    longint unsigned t;
    cfg_gap_timer = 32'd60_000;
    foreach (ahead_next[c])
      ahead_next[c] = (c == AHEAD_CHAN) ? AHEAD_BASE - AHEAD_WARM / 32 : 64'd1000 + c;
    t = cycle;
    for (int k = 0; k < AHEAD_SLOTS; k++) begin
      int c;
      bit [31:0] sess;
      longint unsigned s;
      bit lag;
      if (k < AHEAD_WARM) begin
        c   = k % NC;
        lag = 1'b0;
      end else if (k < AHEAD_LIVE) begin
        c   = AHEAD_CHAN;
        lag = 1'b1;
      end else begin
        c   = (k - AHEAD_LIVE) % NC;
        lag = 1'b1;
      end
      s = ahead_next[c];
      ahead_next[c]++;
      sess = 32'h5E55_0000 + c;
      if (c != AHEAD_CHAN || (s != AHEAD_BASE && (s < AHEAD_BASE + AHEAD_HELD + 1 ||
                                                  s > AHEAD_BASE + AHEAD_HELD + AHEAD_LOST)))
        put(AW_LINE_A, c, sess, s, t + 8 * k);
      put(AW_LINE_B, c, sess, s, t + 4 + 8 * (k + (lag ? AHEAD_LAG : 0)));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && test_name == "walk_ahead" && dut.u_arb.u_judge.v_s2 &&
        dut.u_arb.u_judge.c_s2 == AHEAD_CHAN && dut.u_arb.u_judge.u_act.ring_far_s2 &&
        dut.u_arb.u_judge.u_act.act == 3'd0)
      ahead_far_stalls++;
  end

  // a wait decided in the cycle of the walk's last step. Each episode gives
  // one channel a short walk: A loses one packet and holds six above it, and
  // B fills the hole. Then either A sends a packet exactly a window ahead of
  // the new E, which waits for the walk's last step, and a later jump on both
  // lines resyncs the channel, or the jump comes at once, so its accepted
  // claim resyncs while the walk runs. In the third kind A also loses the
  // packet after the held run and holds six more above it, and B's packet
  // just above that second hole declares it by evidence while the walk runs.
  // A hole with no walk queued or running is declared at once, so only this
  // order marks it in the ring. The recovery line sends the lost packet as a
  // fill candidate that waits for the walk to issue the mark. B's own copy
  // follows later, so the gap is filled whichever copy comes first. The
  // packet's offset is swept over every cycle of the walk's end or of the
  // mark. The store must drain, no channel may stay blocked, and every
  // channel must go on.
  localparam int RACE_HELD = 6;
  localparam int RACE_SWEEP = 48;
  localparam longint unsigned RACE_JUMP = 64'd100_000;
  longint unsigned race_next[NC];
  int race_episodes = 0;
  int race_s1_last = 0;
  int race_park_last = 0;
  int race_s1_mark = 0;
  int race_park_mark = 0;
  int race_marks = 0;
  int race_ring_marks = 0;
  task automatic sc_park_race();
    longint unsigned t;
    longint unsigned tf;
    cfg_gap_timer = 32'd600;
    foreach (race_next[c]) race_next[c] = 64'd500 + 64'd10 * c;
    t = cycle;
    for (int variant = 0; variant < 3; variant++) begin
      for (int d = 0; d < RACE_SWEEP; d++) begin
        int c;
        bit [31:0] sess;
        longint unsigned s0;
        longint unsigned e;
        longint unsigned j;
        c = race_episodes % NC;
        sess = 32'h7ace_0000 + c;
        s0 = race_next[c];
        e = s0 + 2 + RACE_HELD;
        j = e + RACE_JUMP;
        put(AW_LINE_A, c, sess, s0, t);
        put(AW_LINE_B, c, sess, s0, t + 4);
        for (int k = 1; k <= RACE_HELD; k++) put(AW_LINE_A, c, sess, s0 + 1 + k, t + 8 + 8 * k);
        if (variant == 2) begin
          for (int k = 1; k <= RACE_HELD; k++)
          put(AW_LINE_A, c, sess, e + k, t + 8 * (RACE_HELD + 2) + 8 * k);
          tf = t + 8 * (2 * RACE_HELD + 2) + 4;
          put(AW_LINE_B, c, sess, s0 + 1, tf);
          put(AW_LINE_B, c, sess, e + 1, tf + 4);
          put(AW_LINE_R, c, sess, e, tf - 4 + d);
          put(AW_LINE_B, c, sess, e, tf + 104);
          race_next[c] = e + RACE_HELD + 1;
          race_episodes++;
          race_marks++;
          t = tf + 400;
          continue;
        end
        tf = t + 8 * (RACE_HELD + 2) + 4;
        put(AW_LINE_B, c, sess, s0 + 1, tf);
        if (variant == 0) begin
          put(AW_LINE_A, c, sess, e + 1023, tf + 4 + d);
          put(AW_LINE_A, c, sess, j, tf + 200);
          put(AW_LINE_B, c, sess, j, tf + 204);
        end else begin
          put(AW_LINE_A, c, sess, j, tf + d);
          put(AW_LINE_B, c, sess, j, tf + 8 + d);
        end
        put(AW_LINE_A, c, sess, j + 1, tf + 216);
        put(AW_LINE_B, c, sess, j + 1, tf + 220);
        race_next[c] = j + 2;
        race_episodes++;
        t = tf + 400;
      end
    end
  endtask

  // a slot whose s1 falls in the cycle of its channel's last walk step or
  // mark, a slot that parks just before its channel's last step or mark, and
  // a slot that changes its channel's walk count after reading it in the
  // cycle of a walk step
  bit race_park_q = 1'b0;
  bit race_step_q = 1'b0;
  int race_step_chan = 0;
  int race_r_folded = 0;
  int race_park_chan = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_arb.u_judge.head_issue && dut.u_arb.u_judge.c_s1 == dut.u_arb.wk_chan) begin
        if (dut.u_arb.wk_done) race_s1_last++;
        if (dut.u_arb.u_judge.wk_mark_done) race_s1_mark++;
      end
      if (dut.u_arb.u_judge.mark_set) race_ring_marks++;
      if (race_park_q && dut.u_arb.wk_chan == race_park_chan) begin
        if (dut.u_arb.wk_done) race_park_last++;
        if (dut.u_arb.u_judge.wk_mark_done) race_park_mark++;
      end
      if (race_step_q && dut.u_arb.u_judge.v_s2 && dut.u_arb.u_judge.upd_r &&
          dut.u_arb.u_judge.c_s2 == race_step_chan)
        race_r_folded++;
      race_step_q = dut.u_arb.u_judge.head_issue && dut.u_arb.wk_emit &&
          dut.u_arb.u_judge.c_s1 == dut.u_arb.wk_chan;
      race_step_chan = dut.u_arb.wk_chan;
      race_park_q = dut.u_arb.u_judge.v_s2 && !dut.u_arb.u_judge.decl_s2 && dut.u_arb.u_judge.park;
      race_park_chan = dut.u_arb.u_judge.c_s2;
    end
  end

  function automatic void park_race_check();
    $display(
        "episodes %0d, claim resyncs %0d, declared %0d, marked in the ring %0d, fills %0d; slots at a last step %0d, parked just before one %0d, at a mark %0d, parked just before one %0d; walk counts changed after a step %0d; store %0d, blocked %h",
        race_episodes, model.resyncs[AW_RSY_CLAIM], stub.declared, race_ring_marks, model.fills,
        race_s1_last, race_park_last, race_s1_mark, race_park_mark, race_r_folded,
        dut.u_arb.u_park.fill_q, dut.u_arb.u_park.blocked_q);
    if (race_s1_last == 0 || race_park_last == 0 || race_s1_mark == 0 || race_park_mark == 0 ||
        race_r_folded == 0)
      tb_fail("the sweep never met the walk's last step, a mark or a walk count read at a step");
    if (stub.declared != race_marks || race_ring_marks != race_marks || model.fills != race_marks)
      tb_fail("expected one declaration marked in the ring and one fill per marked episode");
    if (dut.u_arb.u_park.fill_q != 0 || dut.u_arb.u_park.blocked_q != '0)
      tb_fail("the store did not drain or a channel stayed blocked");
    if (model.resyncs[AW_RSY_CLAIM] != race_episodes - race_marks)
      tb_fail("expected one claim resync per jump episode");
    for (int c = 0; c < NC; c++)
    if (stub.next_apply[c] != race_next[c])
      tb_fail($sformatf(
              "channel %0d applied up to %0d, sent up to %0d", c, stub.next_apply[c], race_next[c]
              ));
  endfunction

  // the deferred store filled past its last entry by one waiting channel.
  // Channels 31 and 30 each hold 1,023 packets on A above a packet that B
  // fills, and channel 29 holds eight, so its walk queues behind both. A jump
  // of channel 29 on A and B then waits for that walk, and the channel's
  // later packets come on A and B with equal ingress times (twins) and on
  // the recovery line, until the store is full. Two recovery packets go
  // first, so that a feed A twin meets the store with one entry free. It
  // must be freed there rather than its feed B twin, so a twin flag in the
  // store always has its twin behind it.
  localparam int FULL_HELD = 1023;
  localparam int FULL_CHAN = 29;
  localparam int FULL_TWINS = 343;
  localparam longint unsigned FULL_BASE = 64'd9000;
  localparam longint unsigned FULL_JUMP = 64'd500_000;
  int full_twin_freed = 0;
  int full_twin_refused = 0;
  bit full_twin_pending[NC];
  task automatic sc_park_full();
    longint unsigned t;
    longint unsigned t0;
    longint unsigned j;
    bit [31:0] sess[3];
    int walker[2] = '{31, 30};
    cfg_gap_timer = 32'd400_000;
    t = cycle;
    for (int w = 0; w < 3; w++) sess[w] = 32'h0f11_0000 + w;
    for (int w = 0; w < 2; w++) begin
      for (int k = 0; k <= FULL_HELD + 1; k++) begin
        if (k != 1) put(AW_LINE_A, walker[w], sess[w], FULL_BASE + k, t);
        if (k != 1) t += 8;
      end
    end
    put(AW_LINE_A, FULL_CHAN, sess[2], FULL_BASE, t);
    t += 8;
    for (int k = 2; k <= 9; k++) begin
      put(AW_LINE_A, FULL_CHAN, sess[2], FULL_BASE + k, t);
      t += 8;
    end
    t0 = t + 64;
    j = FULL_BASE + 10 + FULL_JUMP;
    put(AW_LINE_B, walker[0], sess[0], FULL_BASE + 1, t0);
    put(AW_LINE_B, walker[1], sess[1], FULL_BASE + 1, t0 + 8);
    put(AW_LINE_B, FULL_CHAN, sess[2], FULL_BASE + 1, t0 + 16);
    put(AW_LINE_A, FULL_CHAN, sess[2], j, t0 + 24);
    put(AW_LINE_B, FULL_CHAN, sess[2], j, t0 + 32);
    put(AW_LINE_R, FULL_CHAN, sess[2], j - 1, t0 + 48);
    put(AW_LINE_R, FULL_CHAN, sess[2], j - 2, t0 + 56);
    for (int k = 1; k <= FULL_TWINS; k++) begin
      put(AW_LINE_A, FULL_CHAN, sess[2], j + k, t0 + 96 + 8 * k);
      put(AW_LINE_B, FULL_CHAN, sess[2], j + k, t0 + 96 + 8 * k);
      put(AW_LINE_R, FULL_CHAN, sess[2], j + k, t0 + 98 + 8 * k);
    end
  endtask

  // a feed A intake head appended with its twin flag, then its feed B twin
  // appended or freed
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_arb.u_park.append && dut.u_arb.u_park.in_line == AW_LINE_A)
        full_twin_pending[dut.u_arb.u_park.in_chan] = dut.u_arb.u_park.in_twin;
      if (dut.u_arb.u_park.append && dut.u_arb.u_park.in_line == AW_LINE_B)
        full_twin_pending[dut.u_arb.u_park.in_chan] = 1'b0;
      if (dut.u_arb.u_park.dropped && dut.u_arb.u_park.in_line == AW_LINE_B &&
          full_twin_pending[dut.u_arb.u_park.in_chan]) begin
        full_twin_freed++;
        full_twin_pending[dut.u_arb.u_park.in_chan] = 1'b0;
      end
      if (dut.u_arb.u_park.dropped && dut.u_arb.u_park.in_line == AW_LINE_A &&
          dut.u_arb.u_park.in_twin && !dut.u_arb.u_park.full)
        full_twin_refused++;
    end
  end

  function automatic void park_full_check();
    $display("store peak %0d; freed A %0d B %0d R %0d; feed A twins refused with one entry free %0d, feed B twins freed behind a stored one %0d; channel %0d applied up to %0d",
             park_peak, park_freed[0], park_freed[1], park_freed[2], full_twin_refused,
             full_twin_freed, FULL_CHAN, stub.next_apply[FULL_CHAN]);
    if (full_twin_freed != 0) tb_fail("a feed B twin was freed behind its stored feed A twin");
    if (full_twin_refused == 0 || park_freed[1] == 0)
      tb_fail("the store never met a twin with one entry free, or never filled");
  endfunction

  // forged evidence (RV2-1): B lags A by 15 us and A loses ten single
  // packets on channels 0 to 2. While their holes are open, one forged B frame
  // of the current session arrives on each: E + 10^9, the last sequence, and
  // E + 1,000 (in the window, above HP). Both lines lose five packets of
  // channel 3 in the same interval, and B's next packet declares them.
  localparam int FE_STEP = 32;
  localparam int FE_LAG = 184;
  localparam int FE_N = 1300;
  localparam int FE_FIRST = 200;
  localparam int FE_JOINT = 250;
  localparam int FE_FORGE = 300;
  bit forged_below = 1'b0;
  task automatic sc_forged_evidence();
    longint unsigned t;
    longint unsigned e;
    longint unsigned forged[3];
    cfg_gap_timer = 32'd100_000;
    e = 64'd100 + FE_FIRST;
    forged = '{e + 64'd1_000_000_000, '1, e + 64'd1000};
    // the variant whose third frame lies below HP, above every hole
    if (forged_below) forged[2] = e + 64'd95;
    t = cycle;
    for (int k = 0; k < FE_N + FE_LAG; k++) begin
      for (int c = 0; c < 4; c++) begin
        int kb;
        bit a_loses;
        bit both_lose;
        a_loses = (c < 3) && (k >= FE_FIRST) && (k < FE_FIRST + 100) && (k % 10 == 0);
        both_lose = (c == 3) && (k >= FE_JOINT) && (k < FE_JOINT + 5);
        if (k < FE_N && !a_loses && !both_lose)
          put(AW_LINE_A, c, 32'h4e00 + c, 64'd100 + k, t + FE_STEP * k + 8 * c);
        kb = k - FE_LAG;
        both_lose = (c == 3) && (kb >= FE_JOINT) && (kb < FE_JOINT + 5);
        if (kb >= 0 && !both_lose)
          put(AW_LINE_B, c, 32'h4e00 + c, 64'd100 + kb, t + 4 + FE_STEP * k + 8 * c);
      end
      if (k == FE_FORGE) begin
        for (int c = 0; c < 3; c++) put(AW_LINE_B, c, 32'h4e00 + c, forged[c], t + FE_STEP * k + 30);
      end
      if (k == FE_JOINT + 5 + FE_LAG + 8) begin
        for (int j = 0; j < 5; j++)
          put(AW_LINE_R, 3, 32'h4e03, 64'd100 + FE_JOINT + j, t + FE_STEP * k + 8 * j);
      end
    end
  endtask

  // packets below a level claim (RV2-4): the venue jumps from 5,000 to
  // 100,000 (channels 0 and 1) or starts a new session at 1 (channels 2 and
  // 3). A loses the first one or the first three packets after the change, so
  // its claim lies above them. B, 20 packets behind and level, delivers them
  // after A's claim, and its own claim's run reaches A's claim, so B's copy of
  // A's claim resyncs the channel at B's first packet. The packets only B
  // delivered are requested, and every later packet must be applied in order.
  localparam int CL_LAG = 20;
  localparam int CL_OLD = 100;
  localparam int CL_NEW = 200;
  task automatic sc_claim_lower();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < CL_OLD + CL_NEW + CL_LAG; k++) begin
      for (int c = 0; c < 4; c++) begin
        int j;
        int lost;
        bit [31:0] sess;
        longint unsigned s;
        lost = (c % 2) ? 3 : 1;
        j = k;
        if (j < CL_OLD + CL_NEW) begin
          sess = (c >= 2 && j >= CL_OLD) ? 32'h4c10 + c : 32'h4c00 + c;
          s = (j < CL_OLD) ? 64'd4901 + j : ((c < 2) ? 64'd100_000 : 64'd1) + (j - CL_OLD);
          if (j < CL_OLD || j >= CL_OLD + lost) put(AW_LINE_A, c, sess, s, t + 32 * k + 8 * c);
        end
        j = k - CL_LAG;
        if (j >= 0) begin
          sess = (c >= 2 && j >= CL_OLD) ? 32'h4c10 + c : 32'h4c00 + c;
          s = (j < CL_OLD) ? 64'd4901 + j : ((c < 2) ? 64'd100_000 : 64'd1) + (j - CL_OLD);
          put(AW_LINE_B, c, sess, s, t + 4 + 32 * k + 8 * c);
        end
      end
    end
  endtask

  // a forged claim on the lagging line (RV2-2): B lags A by 15 us, so every
  // genuine B packet lies below E. One forged B frame makes a jump claim on
  // channel 0 and a session claim on channel 1, and B's next genuine packet,
  // above every earlier one of B, must contradict it, so it never ages and no
  // longer holds the channel gapped. The run lasts well past the line timeout.
  localparam int LC_LAG = 184;
  localparam int LC_N = 1000;
  localparam int LC_FORGE = 300;
  task automatic sc_claim_lag();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    for (int k = 0; k < LC_N + LC_LAG; k++) begin
      for (int c = 0; c < 2; c++) begin
        if (k < LC_N) put(AW_LINE_A, c, 32'h4d00 + c, 64'd100 + k, t + 32 * k + 8 * c);
        if (k >= LC_LAG)
          put(AW_LINE_B, c, 32'h4d00 + c, 64'd100 + k - LC_LAG, t + 4 + 32 * k + 8 * c);
      end
      if (k == LC_FORGE) begin
        put(AW_LINE_B, 0, 32'h4d00, 64'd100 + k + 64'd1_000_000_000, t + 32 * k + 20);
        put(AW_LINE_B, 1, 32'h4d11, 64'd100 + k, t + 32 * k + 28);
      end
    end
  endtask

  // a forged packet below a session claim (RV2-10): the venue starts a new
  // session at 100, A leads B by 20 packets, and a forged packet of the new
  // session with sequence 0 follows A's first few. It lies 100 below A's
  // claim, so it becomes the claim's lowest packet. B confirms A's claim with
  // its first new packet, and the channel resyncs at the forged 0 and
  // declares 0 to 99 at once, which no line delivers. With FORGE_B the forged packet
  // is on B, where it makes B's own claim below A's, whose run does not reach
  // A's claim, so the channel resyncs at 100 with nothing to request. The
  // forged packet is never applied.
  localparam int CD_LAG = 20;
  localparam int CD_OLD = 100;
  localparam int CD_NEW = 1500;
  bit claim_down_b = 1'b0;
  task automatic sc_claim_down();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < CD_OLD + CD_NEW + CD_LAG; k++) begin
      int j;
      j = k;
      if (j < CD_OLD + CD_NEW)
        put(AW_LINE_A, 0, (j < CD_OLD) ? 32'h4f00 : 32'h4f01,
            (j < CD_OLD) ? 64'd4901 + j : 64'd100 + j - CD_OLD, t + 16 * k);
      if (k == CD_OLD + 5)
        put_forged(claim_down_b ? AW_LINE_B : AW_LINE_A, 0, 32'h4f01, 64'd0, t + 16 * k + 8);
      j = k - CD_LAG;
      if (j >= 0)
        put(AW_LINE_B, 0, (j < CD_OLD) ? 32'h4f00 : 32'h4f01,
            (j < CD_OLD) ? 64'd4901 + j : 64'd100 + j - CD_OLD, t + 4 + 16 * k);
    end
  endtask

  // the watchdog's claim time under per-line contradiction (RV2-3): A loses
  // p, and B, 26 packets behind, carries a forged jump 24 packets (about 1 us)
  // before A moves to a new session, then pauses. B's copy of p quiets B's
  // claim while A's session claim stands, so the last claim event must report
  // A's claim time.
  localparam int CO_LAG = 26;
  localparam int CO_P = 150;
  localparam int CO_SWITCH = 200;
  localparam int CO_RESUME = 210;
  localparam int CO_N = 300;
  task automatic sc_claim_oldest();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < CO_N + CO_LAG; k++) begin
      int j;
      if (k < CO_N && k != CO_P) begin
        if (k < CO_SWITCH) put(AW_LINE_A, 0, 32'h5000, 64'd100 + k, t + 16 * k);
        else put(AW_LINE_A, 0, 32'h5001, 64'd1 + k - CO_SWITCH, t + 16 * k);
      end
      j = k - CO_LAG;
      if (k == CO_SWITCH - 24) put(AW_LINE_B, 0, 32'h5000, 64'd1_000_000, t + 4 + 16 * k);
      else if (j >= 0 && j < CO_P) put(AW_LINE_B, 0, 32'h5000, 64'd100 + j, t + 4 + 16 * k);
      else if (k >= CO_RESUME)
        put(AW_LINE_B, 0, 32'h5000, 64'd100 + CO_P + k - CO_RESUME, t + 4 + 16 * k);
    end
  endtask

  // B down: A's jump is accepted after 16 consecutive successors
  task automatic sc_claim_succ();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < 100; k++) put(AW_LINE_A, 10, 32'haa, 64'd100 + k, t + 8 * k);
    t = t + 800;
    for (int k = 0; k < 60; k++) begin
      // one broken run first: its count starts again
      if (k != 5) put(AW_LINE_A, 10, 32'haa, 64'd9000 + k, t + 8 * k);
    end
    t = t + 8 * 60;
    for (int k = 0; k < 40; k++) put(AW_LINE_A, 10, 32'haa, 64'd20_000 + k, t + 8 * k);
  endtask

  // B stays up on channel 12 but stops carrying channel 11; A loses 1,100
  // packets, and its claim is accepted at its first packet after the line
  // timeout (SR-1)
  task automatic sc_claim_timeout();
    longint unsigned t;
    int n;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    n = 1400;
    for (int k = 0; k < n; k++) begin
      if (k < 100 || k >= 1200) put(AW_LINE_A, 11, 32'hbb, 64'd100 + k, t + 8 * k);
      put(AW_LINE_B, 12, 32'hbc, 64'd100 + k, t + 4 + 8 * k);
      if (k < 100) put(AW_LINE_B, 11, 32'hbb, 64'd100 + k, t + 4 + 8 * k);
    end
    t = t + 8 * n;
    for (int k = 0; k < 1100; k++) begin
      put(AW_LINE_A, 11, 32'hbb, 64'd100 + n + k, t + 8 * k);
      put(AW_LINE_B, 12, 32'hbc, 64'd100 + n + k, t + 4 + 8 * k);
    end
  endtask

  // forged far-future packets and a forged session, contradicted by the next
  // in-window packet, with the other line up and with it down (DR-03)
  task automatic sc_forged();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < 300; k++) begin
      put(AW_LINE_A, 13, 32'hdd, 64'd100 + k, t + 8 * k);
      put(AW_LINE_B, 13, 32'hdd, 64'd100 + k, t + 4 + 8 * k);
      put(AW_LINE_A, 14, 32'hee, 64'd100 + k, t + 2 + 8 * k);
      if (k == 50) put(AW_LINE_B, 13, 32'hdd, 64'd10_000_000, t + 6 + 8 * k);
      if (k == 60) put(AW_LINE_A, 13, 32'hde, 64'd155, t + 6 + 8 * k);
      if (k == 70) put(AW_LINE_R, 14, 32'hee, 64'd10_000_000, t + 6 + 8 * k);
      if (k == 80) begin
        // a forged run on A with B silent: fewer than 16 successors
        for (int j = 0; j < 10; j++) put(AW_LINE_A, 14, 32'hee, 64'd50_000_000 + j, t + 3 + 8 * k);
      end
      if (k == 90) put(AW_LINE_A, 14, 32'hef, 64'd1, t + 3 + 8 * k);
    end

    // a session claim on A and a jump on B next to it do not confirm each
    // other, since their sessions differ
    while (!sched.empty()) @(posedge clk);
    t = cycle + 8;
    for (int k = 0; k < 100; k++) begin
      if (k == 50) begin
        put(AW_LINE_A, 19, 32'h1a, 64'd1700, t + 8 * k);
        put(AW_LINE_B, 19, 32'h19, 64'd1800, t + 4 + 8 * k);
      end else begin
        put(AW_LINE_A, 19, 32'h19, 64'd100 + k, t + 8 * k);
        put(AW_LINE_B, 19, 32'h19, 64'd100 + k, t + 4 + 8 * k);
      end
    end

    // B up on channel 13 only: a forged run of 20 successors on channel 14
    // is never accepted, and A's next in-window packet clears it
    cfg_line_timeout = 32'd20_000;
    t = t + 8 * 300;
    for (int k = 0; k < 100; k++) put(AW_LINE_B, 13, 32'hdd, 64'd400 + k, t + 4 + 8 * k);
    for (int k = 0; k < 120; k++) begin
      if (k >= 20 && k < 40) put(AW_LINE_A, 14, 32'hee, 64'd70_000_000 + k, t + 8 * k);
      else put(AW_LINE_A, 14, 32'hee, 64'd400 + k - ((k >= 40) ? 20 : 0), t + 8 * k);
    end

    // B silent past the line timeout: one forged packet and a short run on A
    t = t + 8 * 120;
    for (int k = 0; k < 1400; k++) begin
      if (k == 1200) put(AW_LINE_A, 14, 32'hee, 64'd90_000_000, t + 8 * k);
      else if (k > 1300 && k < 1312) put(AW_LINE_A, 14, 32'hee, 64'd91_000_000 + k, t + 8 * k);
      else put(AW_LINE_A, 14, 32'hee, 64'd500 + k, t + 8 * k);
    end
  endtask

  // the source restarts lower without a session change: every packet is
  // below E for the line timeout, and the channel resyncs to the lowest
  task automatic sc_below_e();
    longint unsigned t;
    int n;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    for (int k = 0; k < 200; k++) begin
      put(AW_LINE_A, 15, 32'hff, 64'd5000 + k, t + 8 * k);
      put(AW_LINE_B, 15, 32'hff, 64'd5000 + k, t + 4 + 8 * k);
    end
    t = t + 8 * 200;
    n = 1000;
    for (int k = 0; k < n; k++) begin
      put(AW_LINE_A, 15, 32'hff, 64'd20 + k, t + 8 * k);
      put(AW_LINE_B, 15, 32'hff, 64'd20 + k, t + 4 + 8 * k);
    end
  endtask

  // B stays up on channel 12 only. A's claims on channels 23 to 25 are
  // accepted at the line timeout by packets 2,000, 10,000 and 500 past them:
  // the first and the third declare their holes at once, and the second
  // resyncs (gap too large)
  task automatic sc_claim_far();
    longint unsigned t;
    longint unsigned first[3];
    longint unsigned accept[3];
    int n;
    cfg_line_timeout = 32'd20_000;
    first  = '{64'd10_000, 64'd10_000, 64'd10_000};
    accept = '{64'd12_000, 64'd20_000, 64'd10_500};
    t = cycle;
    for (int k = 0; k < 100; k++) begin
      for (int c = 0; c < 3; c++) begin
        put(AW_LINE_A, 23 + c, 32'h23 + c, 64'd100 + k, t + 24 * k + 8 * c);
        put(AW_LINE_B, 23 + c, 32'h23 + c, 64'd100 + k, t + 4 + 24 * k + 8 * c);
      end
    end
    t = t + 24 * 100;
    n = 1500;
    // A moves each channel to a new session at 10,000 and, past the line
    // timeout, delivers a later packet of it and that packet's successor,
    // which accepts the claim by ageing
    for (int k = 0; k < n; k++) begin
      put(AW_LINE_B, 12, 32'hbc, 64'd100 + k, t + 4 + 8 * k);
      if (k < 3) put(AW_LINE_A, 23 + k, 32'h33 + k, first[k], t + 8 * k);
      else if (k >= 1300 && k < 1303)
        put(AW_LINE_A, 23 + k - 1300, 32'h33 + k - 1300, accept[k-1300] - 1, t + 8 * k);
      else if (k >= 1303 && k < 1453)
        put(AW_LINE_A, 23 + (k % 3), 32'h33 + (k % 3), accept[k%3] + (k - 1303) / 3, t + 8 * k);
      else put(AW_LINE_A, 26, 32'h26, 64'd100 + k, t + 8 * k);
    end
  endtask

  // a claim on channel 27 ages while A replays old packets below E: the
  // replays clear nothing, and the claim is accepted at the line timeout
  // an aged claim and a forged packet: A moves channel 0 to a new session at
  // 5,000, delivers 100 packets of it, one in 64 cycles, and pauses, while B,
  // up on another channel, never confirms. Past the line timeout a forged
  // packet of the new session lies 1,000,000 above the claim, and then A
  // resumes. Only a successor of A's own last packet may accept the claim, so
  // the channel resyncs at the claim and never at the forged sequence.
  localparam int AF_OLD = 100;
  localparam int AF_RUN = 100;
  localparam int AF_FORGE_AT = 8_600;
  localparam int AF_RESUME_AT = 9_000;
  localparam int AF_NEW = 300;
  task automatic sc_claim_aged_forged();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    for (int k = 0; k < AF_OLD; k++) begin
      put(AW_LINE_A, 0, 32'h5100, 64'd100 + k, t + 16 * k);
      put(AW_LINE_B, 0, 32'h5100, 64'd100 + k, t + 4 + 16 * k);
    end
    t = t + 16 * AF_OLD;
    for (int k = 0; k < AF_NEW; k++) begin
      if (k == AF_RUN) put(AW_LINE_A, 0, 32'h5101, 64'd1_005_000, t + AF_FORGE_AT);
      if (k < AF_RUN) put(AW_LINE_A, 0, 32'h5101, 64'd5_000 + k, t + 64 * k);
      else put(AW_LINE_A, 0, 32'h5101, 64'd5_000 + k, t + AF_RESUME_AT + 64 * (k - AF_RUN));
      put(AW_LINE_B, 12, 32'hbc, 64'd100 + k, t + 4 + 64 * k);
    end
  endtask

  // a jump claim beside a session claim: A leads B by 20 packets and moves
  // channel 0 to a new session at 1. After A's third new packet a forged
  // packet of the old session far ahead lands on A, and B lost the new
  // session's first three packets. A's session claim must stand beside the
  // forged jump claim, so B's first new packet confirms it at 1 and the three
  // packets are requested and recovered.
  localparam int CK_LAG = 20;
  localparam int CK_OLD = 100;
  localparam int CK_NEW = 600;
  localparam int CK_LOST = 3;
  localparam int CK_REC_AT = 12_000;
  task automatic sc_claim_kinds();
    longint unsigned t;
    longint unsigned b_first_at;
    t = cycle;
    for (int k = 0; k < CK_OLD + CK_NEW + CK_LAG; k++) begin
      int j;
      j = k;
      if (j < CK_OLD + CK_NEW)
        put(AW_LINE_A, 0, (j < CK_OLD) ? 32'h5200 : 32'h5201,
            (j < CK_OLD) ? 64'd100 + j : 64'd1 + j - CK_OLD, t + 16 * k);
      if (k == CK_OLD + CK_LOST - 1)
        put(AW_LINE_A, 0, 32'h5200, 64'd10_000_000, t + 16 * k + 8);
      j = k - CK_LAG;
      if (j >= 0 && !(j >= CK_OLD && j < CK_OLD + CK_LOST))
        put(AW_LINE_B, 0, (j < CK_OLD) ? 32'h5200 : 32'h5201,
            (j < CK_OLD) ? 64'd100 + j : 64'd1 + j - CK_OLD, t + 4 + 16 * k);
    end
    b_first_at = t + 4 + 16 * (CK_OLD + CK_LOST + CK_LAG);
    for (int k = 0; k < CK_LOST; k++)
      put(AW_LINE_R, 0, 32'h5201, 64'd1 + k, b_first_at + CK_REC_AT + 16 * k);
  endtask

  // a resync of the arbiter's own beside a session claim (MF-6): B loses the
  // last old packets' successors and delivers the new session from 2, so it
  // holds a session claim. Meanwhile A delivers a run of 4,200 old-session
  // packets far ahead, and past the line timeout its successor accepts that
  // jump claim by ageing and then resyncs with cause 2. B's session claim must
  // survive it, so A's first new packet, 3, confirms it at 2, and 2 is
  // requested and recovered. With RESYNC_LOW, A replays old packets below E
  // instead, and the channel resyncs for lines below E, once or more. With
  // RESYNC_HOLES, A reveals 33 holes at once, and the new session follows
  // soon after.
  localparam int CR_RUN = 4200;
  localparam int CR_NEW = 300;
  localparam int CR_REC_AT = 12_000;
  bit claim_resync_low = 1'b0;
  bit claim_resync_holes = 1'b0;
  task automatic sc_claim_resync();
    longint unsigned t;
    longint unsigned run_at;
    longint unsigned new_at;
    int n;
    cfg_line_timeout = 32'd100_000;
    t = cycle;
    for (int k = 0; k < 100; k++) begin
      put(AW_LINE_A, 0, 32'h5300, 64'd100 + k, t + 16 * k);
      put(AW_LINE_B, 0, 32'h5300, 64'd100 + k, t + 4 + 16 * k);
    end
    run_at = t + 16 * 100;
    new_at = run_at + (claim_resync_holes ? 64'd5_000 : 64'd101_000);
    if (claim_resync_holes) begin
      for (int k = 0; k <= AW_HOLE_PER_CHAN + 1; k++)
        put(AW_LINE_A, 0, 32'h5300, 64'd200 + 2 * k, run_at + 1000 + 16 * k);
    end else if (claim_resync_low) begin
      for (int k = 0; k * 64 <= 100_000; k++)
        put(AW_LINE_A, 0, 32'h5300, 64'd151 + (k % 40), run_at + 64 * k);
    end else begin
      for (int k = 0; k < CR_RUN; k++) put(AW_LINE_A, 0, 32'h5300, 64'd10_000 + k, run_at + 8 * k);
    end
    put(AW_LINE_B, 0, 32'h5301, 64'd2, run_at + 100);

    // B stays up on channel 12 throughout
    n = int'((new_at + 16 * CR_NEW - run_at) / 64);
    for (int k = 0; k < n; k++) put(AW_LINE_B, 12, 32'hbc, 64'd100 + k, run_at + 6 + 64 * k);

    if (claim_resync_low) put(AW_LINE_A, 0, 32'h5300, 64'd150, new_at - 500);
    else if (!claim_resync_holes) put(AW_LINE_A, 0, 32'h5300, 64'd10_000 + CR_RUN, new_at - 500);
    for (int k = 0; k < CR_NEW; k++) begin
      put(AW_LINE_A, 0, 32'h5301, 64'd3 + k, new_at + 16 * k);
      put(AW_LINE_B, 0, 32'h5301, 64'd3 + k, new_at + 4 + 16 * k);
    end
    put(AW_LINE_R, 0, 32'h5301, 64'd2, new_at + CR_REC_AT);
  endtask

  // a loss on both lines around a session change (MF-5): B loses 200 and 201
  // and delivers 202, and that hole is declared and recovered, so E is 203.
  // A loses 200 to 202 and delivers the new session from 2, which is a claim
  // made off level. B lost 2 and makes its own claim at 3, which A's 3 then
  // confirms. A's claim at 2 with its successor 3 sets the resync point, so 2
  // is requested and recovered. With LEVEL_JUMP, the old session jumps to
  // 10,000 instead of changing, and the same holds for the jump claims.
  localparam int LL_NEW = 300;
  localparam int LL_REC_AT = 12_000;
  bit level_jump = 1'b0;
  function automatic longint unsigned ll_base();
    return level_jump ? 64'd9_998 : 64'd0;
  endfunction
  task automatic sc_claim_level_loss();
    longint unsigned t;
    longint unsigned hole_at;
    longint unsigned new_at;
    bit [31:0] sess;
    longint unsigned base;
    sess = level_jump ? 32'h5500 : 32'h5501;
    base = ll_base();
    t = cycle;
    for (int k = 0; k < 100; k++) begin
      put(AW_LINE_A, 0, 32'h5500, 64'd100 + k, t + 16 * k);
      put(AW_LINE_B, 0, 32'h5500, 64'd100 + k, t + 4 + 16 * k);
    end
    hole_at = t + 16 * 100;
    put(AW_LINE_B, 0, 32'h5500, 64'd202, hole_at);
    put(AW_LINE_R, 0, 32'h5500, 64'd200, hole_at + 21_000 + LL_REC_AT);
    put(AW_LINE_R, 0, 32'h5500, 64'd201, hole_at + 21_000 + LL_REC_AT + 16);

    new_at = hole_at + 40_000;
    put(AW_LINE_A, 0, sess, base + 2, new_at);
    put(AW_LINE_B, 0, sess, base + 3, new_at + 8);
    put(AW_LINE_A, 0, sess, base + 3, new_at + 16);
    for (int k = 4; k < 3 + LL_NEW; k++) begin
      put(AW_LINE_A, 0, sess, base + k, new_at + 16 * (k - 2));
      put(AW_LINE_B, 0, sess, base + k, new_at + 8 + 16 * (k - 2));
    end
    put(AW_LINE_R, 0, sess, base + 2, new_at + LL_REC_AT);
  endtask

  // a forged packet below a session claim on a line that is level (MF-5):
  // B moves to a new session at 2 while A, in step, has lost nothing. A
  // forged packet of the new session at 1 on A never confirms B's claim below
  // it, but it makes A's claim, whose run reaches B's claim when A delivers
  // 2. The channel resyncs at 1, which is requested and never applied.
  localparam int LF_NEW = 300;
  task automatic sc_claim_level_forged();
    longint unsigned t;
    longint unsigned new_at;
    t = cycle;
    for (int k = 0; k < 100; k++) begin
      put(AW_LINE_A, 0, 32'h5600, 64'd100 + k, t + 16 * k);
      put(AW_LINE_B, 0, 32'h5600, 64'd100 + k, t + 4 + 16 * k);
    end
    new_at = t + 16 * 100;
    put(AW_LINE_B, 0, 32'h5601, 64'd2, new_at);
    put_forged(AW_LINE_A, 0, 32'h5601, 64'd1, new_at + 4);
    for (int k = 2; k < 2 + LF_NEW; k++) begin
      put(AW_LINE_A, 0, 32'h5601, k, new_at + 8 + 16 * (k - 2));
      if (k > 2) put(AW_LINE_B, 0, 32'h5601, k, new_at + 12 + 16 * (k - 2));
    end
  endtask

  task automatic sc_claim_dup();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    for (int k = 0; k < 100; k++) begin
      put(AW_LINE_A, 27, 32'h27, 64'd100 + k, t + 8 * k);
      put(AW_LINE_B, 27, 32'h27, 64'd100 + k, t + 4 + 8 * k);
    end
    t = t + 8 * 100;
    for (int k = 0; k < 1300; k++) begin
      put(AW_LINE_B, 12, 32'hbc, 64'd100 + k, t + 4 + 8 * k);
      // the successor at 600 ends the run below E before the line timeout
      if (k == 0 || k == 600 || k == 1200)
        put(AW_LINE_A, 27, 32'h27, 64'd50_000 + k / 600, t + 8 * k);
      else if (k % 2) put(AW_LINE_A, 27, 32'h27, 64'd150 + (k % 50), t + 8 * k);
      else if (k > 1200) put(AW_LINE_A, 27, 32'h27, 64'd50_003 + (k - 1200) / 2, t + 8 * k);
      else put(AW_LINE_A, 26, 32'h26, 64'd100 + k, t + 8 * k);
    end
  endtask

  // channel 28 holds hole records when its source restarts lower on both
  // lines: the resync to the lowest removes every watchdog record, and the
  // restarted stream is applied from there
  task automatic sc_below_records();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    cfg_gap_timer = 32'd200_000;
    t = cycle;
    // B stops before the holes, so no packet of its own above them declares
    // them, and the records are still open at the resync
    for (int k = 0; k < 200; k++) begin
      if (!((k >= 100 && k < 105) || k == 110 || k == 150)) begin
        put(AW_LINE_A, 28, 32'h28, 64'd1000 + k, t + 8 * k);
        if (k < 100) put(AW_LINE_B, 28, 32'h28, 64'd1000 + k, t + 4 + 8 * k);
      end
    end
    t = t + 8 * 200;
    for (int k = 0; k < 1500; k++) begin
      put(AW_LINE_A, 28, 32'h28, 64'd20 + k, t + 8 * k);
      put(AW_LINE_B, 28, 32'h28, 64'd20 + k, t + 4 + 8 * k);
    end
  endtask

  // the last sequence: channel 29 reaches it and continues only through a
  // session change, channels 30 and 31 are offered it before their first
  // packet
  task automatic sc_top_seq();
    longint unsigned t;
    longint unsigned top;
    cfg_line_timeout = 32'd20_000;
    top = '1;
    t = cycle;
    for (int k = 0; k < 4; k++) begin
      put(AW_LINE_A, 29, 32'h29, top - 3 + k, t + 8 * k);
      put(AW_LINE_B, 29, 32'h29, top - 3 + k, t + 4 + 8 * k);
    end
    put(AW_LINE_A, 30, 32'h30, top, t + 32);
    put(AW_LINE_B, 30, 32'h30, top, t + 36);
    put(AW_LINE_A, 30, 32'h30, top - 1, t + 40);
    put(AW_LINE_B, 30, 32'h30, top - 1, t + 44);
    put(AW_LINE_A, 30, 32'h30, top, t + 48);
    put(AW_LINE_B, 31, 32'h31, top, t + 52);
    put(AW_LINE_B, 31, 32'h31, 64'd5, t + 60);
    put(AW_LINE_A, 31, 32'h31, 64'd6, t + 64);
    put(AW_LINE_A, 31, 32'h31, top, t + 72);
    t = t + 80;
    // past the line timeout: still no claim to accept
    for (int k = 0; k < 1200; k++) begin
      put(AW_LINE_A, 29, 32'h29, top, t + 8 * k);
      put(AW_LINE_B, 29, 32'h29, top, t + 4 + 8 * k);
    end
    t = t + 8 * 1200;
    for (int k = 0; k < 40; k++) begin
      put(AW_LINE_A, 29, 32'h2a, 64'd7 + k, t + 8 * k);
      put(AW_LINE_B, 29, 32'h2a, 64'd7 + k, t + 4 + 8 * k);
    end
  endtask

  // long stretches with the packet buffer stalled: the receivers drop at
  // their judge cycle and no descriptor is lost
  task automatic sc_backpressure_long(int stall);
    longint unsigned t;
    cfg_gap_timer = 32'd10_000_000;
    t = cycle;
    sc_dual(3000, 200, 10_000, 4, 1'b0);
    for (int k = 0; k < 3000; k++) put(AW_LINE_R, 20, 32'h20, k, t + 8 * k);
    repeat (2000) @(posedge clk);
    stall_until = cycle + stall;
    $display("list ops stalled for %0d cycles", stall);
    repeat (stall + 2000) @(posedge clk);
    stall_until = cycle + stall / 3;
  endtask

  // packets met by a long walk: at E (applied), above it (held), held
  // already (duplicate) and below it (fill candidates), on both lines
  task automatic sc_advance_meet();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < 950; k++) begin
      if (k != 1) put(AW_LINE_A, 3, 32'h33, 64'd500 + k, t + 8 * k);
    end
    t = t + 8 * 950;
    put(AW_LINE_B, 3, 32'h33, 64'd501, t);
    for (int k = 0; k < 200; k++) begin
      put(AW_LINE_A, 3, 32'h33, 64'd1450 + k, t + 8 + 8 * k);
      put(AW_LINE_B, 3, 32'h33, (k % 2) ? 64'd1460 + k : 64'd600 + k, t + 12 + 8 * k);
    end
  endtask

  // everything at once: both lines with independent and joint losses,
  // displacement, forged jumps and sessions, recovery copies, a short gap
  // timer and line timeout, and a stalling list port
  task automatic sc_chaos(int n, int nchan);
    longint unsigned t;
    longint unsigned next_seq[NC];
    bit [31:0] sess[NC];
    packet pa[$];
    packet pb[$];
    int loss;
    int gap_ns;
    if (!$value$plusargs("LOSS=%d", loss)) loss = 3;
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 85;
    if (!$value$plusargs("GAP=%d", gap_ns)) gap_ns = 3_000;
    cfg_gap_timer = gap_ns;
    cfg_line_timeout = 32'd30_000;
    foreach (next_seq[c]) begin
      next_seq[c] = 64'd1000 * (c + 1);
      sess[c] = 32'hc0 + c;
    end
    t = cycle + 8;
    for (int k = 0; k < n; k++) begin
      int c;
      int r;
      packet p;
      c = $urandom_range(nchan - 1);
      r = $urandom_range(999);
      if (r < 3) begin
        // forged far jump on one line
        p = new($urandom_range(1), c, sess[c], next_seq[c] + 2000 + $urandom_range(100_000), 0);
        pa.push_back(p);
      end else if (r < 5) begin
        // forged session on one line
        p = new($urandom_range(1), c, sess[c] + 32'h100, $urandom_range(5000), 0);
        pa.push_back(p);
      end else if (r < 6 && k > n / 2) begin
        // the source changes session on both lines
        sess[c] = sess[c] + 32'h1000;
        next_seq[c] = $urandom_range(10_000);
      end else if (r < 7) begin
        // the source jumps forward on both lines
        next_seq[c] += 1500 + $urandom_range(3000);
      end else begin
        bit lose_a;
        bit lose_b;
        lose_a = ($urandom_range(99) < loss);
        lose_b = ($urandom_range(99) < loss);
        if (!lose_a) begin
          p = new(AW_LINE_A, c, sess[c], next_seq[c], 0);
          pa.push_back(p);
        end
        if (!lose_b) begin
          p = new(AW_LINE_B, c, sess[c], next_seq[c], 0);
          pb.push_back(p);
        end
        if ($urandom_range(99) < 2) begin
          p = new(AW_LINE_R, c, sess[c], next_seq[c] - $urandom_range(20), 0);
          sched.add(p);
        end
        next_seq[c]++;
      end
    end
    // local displacement on each line, and B behind A by up to 300 frames
    for (int k = 1; k + 1 < pa.size(); k++) begin
      if ($urandom_range(99) < 5) begin
        int j;
        packet tmp;
        j = k + $urandom_range(30);
        if (j >= pa.size()) j = pa.size() - 1;
        tmp   = pa[k];
        pa[k] = pa[j];
        pa[j] = tmp;
      end
    end
    foreach (pa[k]) begin
      pa[k].at = t + 8 * k;
      sched.add(pa[k]);
    end
    foreach (pb[k]) begin
      pb[k].at = t + 8 * (k + $urandom_range(300));
      sched.add(pb[k]);
    end
  endtask

  `include "tb_feed_seq_park.svh"
  `include "tb_feed_seq_claim.svh"

  initial begin
    int seed;
    int skew;
    int stall;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "inorder";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    debug_model = $test$plusargs("DEBUG");
    no_request_check = $test$plusargs("NOREQ");
    forged_below = $test$plusargs("BELOW");
    claim_down_b = $test$plusargs("FORGE_B");
    claim_resync_low = $test$plusargs("RESYNC_LOW");
    claim_resync_holes = $test$plusargs("RESYNC_HOLES");
    level_jump = $test$plusargs("LEVEL_JUMP");
    for (int c = 0; c < BUF_CELLS; c++) init_order.push_back(c);
    init_order.shuffle();
    stub = new();
    model = new();
    model.debug = debug_model;
    stub.model = model;
    stub.reset(init_order);
    sched = new();
    foreach (max_fill[l]) max_fill[l] = 0;
    foreach (reorder_seq[c]) reorder_seq[c] = 64'd77 + 64'd3 * c;
    foreach (dual_seq[c]) dual_seq[c] = 64'd1000 + 64'd7 * c;
    $display("test %s", test_name);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (seq_init_done === 1'b1);
    $display("init done at cycle %0d", cycle);
    @(posedge clk);
    drive_on = 1'b1;

    case (test_name)
      "inorder": begin
        foreach (inorder_seq[c]) inorder_seq[c] = 64'h1_0000_0000 - 64'd40 + c;
        sc_inorder(3000, 1);
        drain(100);
        check_done();
        sc_inorder(3000, 8);
      end
      "dual_skew": begin
        skew = 977;
        sc_dual(24000, skew, 10_000, 1, 1'b0);
      end
      "dual_random": begin
        skew = $urandom_range(977);
        $display("skew %0d packets, 8 channels", skew);
        sc_dual(12000, skew, 10_000, 8, 1'b0);
        drain(100);
        check_done();
        skew = $urandom_range(977);
        $display("skew %0d packets, B leads, 1 channel", skew);
        sc_dual(12000, skew, 10_000, 1, 1'b1);
      end
      "reorder": begin
        sc_reorder(4000, 20, 1, 0);
        drain(100);
        check_done();
        sc_reorder(4000, 300, 2, 0);
      end
      "rate": sc_rate(977);
      "special": sc_special();
      "reset_mid": sc_reset_mid();
      "reset_stale": sc_reset_stale();
      "starve": sc_starve(600);
      "same": sc_same(300);
      "worst": sc_worst(1200, 980);
      "apply_checks": sc_apply_checks(2400);
      "probe": sc_probe(2400);
      "holes": sc_holes();
      "declare_other": sc_declare_other();
      "declare_ptp": sc_declare_ptp();
      "declare_due": sc_declare_due();
      "claim_confirm": sc_claim_confirm();
      "claim_succ": sc_claim_succ();
      "session_skew": sc_session_skew();
      "both_lose": sc_both_lose();
      "stall_free": sc_stall_free();
      "park_worst": sc_park_worst();
      "walk_ahead": sc_walk_ahead();
      "park_race": sc_park_race();
      "park_full": sc_park_full();
      "park_records": sc_park_records();
      "claim_timeout": sc_claim_timeout();
      "forged": sc_forged();
      "claim_oldest": sc_claim_oldest();
      "claim_down": sc_claim_down();
      "claim_lag": sc_claim_lag();
      "claim_lower": begin
        sc_claim_lower();
        claim_settle();
      end
      "forged_evidence": sc_forged_evidence();
      "below_e": sc_below_e();
      "claim_far": sc_claim_far();
      "claim_aged_forged": sc_claim_aged_forged();
      "claim_kinds": sc_claim_kinds();
      "claim_dup": sc_claim_dup();
      "claim_resync": sc_claim_resync();
      "claim_level_loss": sc_claim_level_loss();
      "claim_level_forged": sc_claim_level_forged();
      "below_records": sc_below_records();
      "top_seq": sc_top_seq();
      "advance_meet": sc_advance_meet();
      "chaos": sc_chaos(20_000, 6);
      "backpressure_long": begin
        if (!$value$plusargs("STALL=%d", stall)) stall = 5000;
        sc_backpressure_long(stall);
      end
      "silence": begin
        sc_silence();
        drain(100);
        repeat (1200) @(posedge clk);
        if (up_events[0] != 2 || down_events[0] != 2 || up_events[1] != 1 || down_events[1] != 1 ||
            up_events[2] != 1 || down_events[2] != 1 || seq_line_up != 3'b000)
          tb_fail($sformatf(
                  "line events: up %0d %0d %0d down %0d %0d %0d, now %b",
                  up_events[0],
                  up_events[1],
                  up_events[2],
                  down_events[0],
                  down_events[1],
                  down_events[2],
                  seq_line_up
                  ));
        $display("line events: up %0d %0d %0d down %0d %0d %0d", up_events[0], up_events[1],
                 up_events[2], down_events[0], down_events[1], down_events[2]);
      end
      "backpressure": begin
        ready_pct = 55;
        skew = $urandom_range(200);
        foreach (sched.gap[l]) sched.gap[l] = 12;
        sc_dual(6000, skew, 10_000, 4, 1'b0);
        drain(200);
        check_done();
        ready_pct = 80;
        sched.gap[0] = 8;
        sc_reorder(3000, 60, 3, 8);
      end
      default: begin
        bit found;
        claim_scenario(test_name, found);
        if (!found) $fatal(1, "unknown test %s", test_name);
        claim_settle();
      end
    endcase

    drain(200);
    ptp_settle();
    if (test_name == "starve" || test_name == "worst" || test_name == "same" ||
        test_name == "apply_checks" || test_name == "probe") begin
      $display("frames sent after their slot: %0d", late_sends);
      if (late_sends != 0) tb_fail("a line was held back from one frame per 8 cycles");
    end
    check_done();
    report_counts();
    check_rules();
    park_records_final();
    if (test_name == "park_records") park_records_check();
    if (pk_errors != 0) $fatal(1, "%0d set-aside record errors", pk_errors);
    if (test_name == "dual_skew" || test_name == "dual_random") begin
      if (stub.applied != dual_unique)
        tb_fail($sformatf("%0d sequences sent, %0d applied", dual_unique, stub.applied));
      else $display("all %0d sequences applied once, in order", dual_unique);
    end
    if (test_name == "backpressure_long" && sched.dropped[0] + sched.dropped[1] == 0)
      tb_fail("the stall never filled an intake queue");
    $display("intake %0d descriptors; walk busy %0d cycles", total_intake, busy_cycles);
    if (best_cycles > 0)
      $display(
          "longest walk: %0d steps in %0d cycles, %0.3f steps/cycle, intake %0.3f descriptors/cycle",
          best_steps,
          best_cycles,
          real'(best_steps) / best_cycles,
          real'(best_intake) / best_cycles
      );
    if (test_name == "rate" && (best_steps < 900 || real'(best_steps) / best_cycles < 0.45 ||
                                real'(best_intake) / best_cycles < 0.45))
      tb_fail("walk or intake below one per two cycles");
    $display("TEST PASSED");
    $finish;
  end

endmodule
