`timescale 1ns / 1ps

module tb_gap_rec;

  `include "aw_defs.vh"

  localparam int BUF_CELLS = 4096;
  localparam int CELL_W = $clog2(BUF_CELLS);
  localparam int NC = 32;
  localparam int NG = 8;
  localparam longint unsigned SLACK_NS = 200;
  localparam int WM_GAP_CYCLES = 16;
  // A fill or resync the model has taken reaches the slots a few cycles later,
  // or much later when the list port stalls, so a first request that falls due
  // within this time of the gap's end may still be sent.
  longint unsigned first_race_ns = 40;

  // 16 cycles from the due time, or from the declaration when that is later,
  // to the first beat of the request
  localparam longint unsigned FIRST_LATENCY_NS = 41;

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  logic [63:0] ptp_time = 64'd7_000_000;

  always #1.28 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ptp_time <= ptp_time + ((cycle % 25 < 14) ? 64'd3 : 64'd2);
  end

  // configuration
  logic [31:0] cfg_retry_timer = 32'd250_000;
  logic [47:0] cfg_rtx_dst_mac = 48'h01_00_5e_7f_00_01;
  logic [47:0] cfg_rtx_src_mac = 48'h02_aa_bb_cc_dd_ee;
  logic [31:0] cfg_rtx_src_ip = 32'hc0a8_0a05;
  logic [31:0] cfg_rtx_dst_ip = 32'h0a00_00fe;
  logic [15:0] cfg_rtx_src_port = 16'd40001;
  logic [15:0] cfg_rtx_dst_port = 16'd9100;

  // arbiter side
  logic arb_lop_valid = 1'b0;
  logic rec_lop_ready;
  logic [3:0] arb_lop_code = '0;
  logic [CELL_W-1:0] arb_lop_pkt = '0;
  logic [4:0] arb_lop_chan = '0;
  logic [63:0] arb_lop_seq = '0;
  logic [1:0] arb_lop_line = '0;
  logic [63:0] arb_lop_time = '0;
  logic [31:0] arb_lop_sess = '0;
  logic [63:0] arb_lop_high = '0;
  logic [12:0] arb_lop_count = '0;
  logic [2:0] arb_lop_cause = '0;
  logic arb_hole_valid = 1'b0;
  logic [2:0] arb_hole_code = '0;
  logic [4:0] arb_hole_chan = '0;
  logic [63:0] arb_hole_lo = '0;
  logic [63:0] arb_hole_hi = '0;
  logic [63:0] arb_hole_time = '0;
  logic [63:0] arb_hole_high = '0;
  logic [2:0] arb_line_down_pulse = '0;
  logic [2:0] arb_line_up_pulse = '0;

  // packet buffer, table and control side
  logic seq_lop_valid;
  logic pb_lop_ready = 1'b1;
  logic [3:0] seq_lop_code;
  logic [CELL_W-1:0] seq_lop_pkt;
  logic [4:0] seq_lop_chan;
  logic [3:0] seq_lop_epoch;
  logic [2:0] seq_lop_slot;
  logic pb_watermark = 1'b0;
  logic [4:0] pb_gap_idle = 5'd16;
  logic pb_gap_opened = 1'b0;
  logic tbl_sweep_pass = 1'b0;
  logic [127:0] seq_chan_epoch;
  logic [31:0] seq_rsy_pend;
  logic seq_hole_valid;
  logic [2:0] seq_hole_code;
  logic [4:0] seq_hole_chan;
  logic [63:0] seq_hole_lo;
  logic [63:0] seq_hole_hi;
  logic [63:0] seq_hole_time;
  logic [63:0] seq_hole_high;
  logic rec_ev_valid;
  logic [2:0] rec_ev_code;
  logic [1:0] rec_ev_line;
  logic [4:0] rec_ev_chan;
  logic [2:0] seq_evt_valid;
  logic [23:0] seq_evt_code;
  logic [95:0] seq_evt_data;
  logic seq_rtx_sent;
  logic [63:0] m_rtx_tdata;
  logic [7:0] m_rtx_tkeep;
  logic m_rtx_tlast;
  logic m_rtx_tvalid;
  logic m_rtx_tready = 1'b1;

  aw_gap_rec #(
      .BUF_CELLS(BUF_CELLS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ptp_time(ptp_time),
      .cfg_retry_timer(cfg_retry_timer),
      .cfg_rtx_dst_mac(cfg_rtx_dst_mac),
      .cfg_rtx_src_mac(cfg_rtx_src_mac),
      .cfg_rtx_src_ip(cfg_rtx_src_ip),
      .cfg_rtx_dst_ip(cfg_rtx_dst_ip),
      .cfg_rtx_src_port(cfg_rtx_src_port),
      .cfg_rtx_dst_port(cfg_rtx_dst_port),
      .arb_lop_valid(arb_lop_valid),
      .rec_lop_ready(rec_lop_ready),
      .arb_lop_code(arb_lop_code),
      .arb_lop_pkt(arb_lop_pkt),
      .arb_lop_chan(arb_lop_chan),
      .arb_lop_seq(arb_lop_seq),
      .arb_lop_line(arb_lop_line),
      .arb_lop_time(arb_lop_time),
      .arb_lop_sess(arb_lop_sess),
      .arb_lop_high(arb_lop_high),
      .arb_lop_count(arb_lop_count),
      .arb_lop_cause(arb_lop_cause),
      .arb_hole_valid(arb_hole_valid),
      .arb_hole_code(arb_hole_code),
      .arb_hole_chan(arb_hole_chan),
      .arb_hole_lo(arb_hole_lo),
      .arb_hole_hi(arb_hole_hi),
      .arb_hole_time(arb_hole_time),
      .arb_hole_high(arb_hole_high),
      .arb_line_down_pulse(arb_line_down_pulse),
      .arb_line_up_pulse(arb_line_up_pulse),
      .seq_lop_valid(seq_lop_valid),
      .pb_lop_ready(pb_lop_ready),
      .seq_lop_code(seq_lop_code),
      .seq_lop_pkt(seq_lop_pkt),
      .seq_lop_chan(seq_lop_chan),
      .seq_lop_epoch(seq_lop_epoch),
      .seq_lop_slot(seq_lop_slot),
      .pb_watermark(pb_watermark),
      .pb_gap_idle(pb_gap_idle),
      .pb_gap_opened(pb_gap_opened),
      .tbl_sweep_pass(tbl_sweep_pass),
      .seq_chan_epoch(seq_chan_epoch),
      .seq_rsy_pend(seq_rsy_pend),
      .seq_hole_valid(seq_hole_valid),
      .seq_hole_code(seq_hole_code),
      .seq_hole_chan(seq_hole_chan),
      .seq_hole_lo(seq_hole_lo),
      .seq_hole_hi(seq_hole_hi),
      .seq_hole_time(seq_hole_time),
      .seq_hole_high(seq_hole_high),
      .rec_ev_valid(rec_ev_valid),
      .rec_ev_code(rec_ev_code),
      .rec_ev_line(rec_ev_line),
      .rec_ev_chan(rec_ev_chan),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt_code(seq_evt_code),
      .seq_evt_data(seq_evt_data),
      .seq_rtx_sent(seq_rtx_sent),
      .m_rtx_tdata(m_rtx_tdata),
      .m_rtx_tkeep(m_rtx_tkeep),
      .m_rtx_tlast(m_rtx_tlast),
      .m_rtx_tvalid(m_rtx_tvalid),
      .m_rtx_tready(m_rtx_tready)
  );

  // one operation from the arbiter
  typedef struct {
    bit [3:0] code;
    int pkt;
    int chan;
    longint unsigned seq;
    int line;
    longint unsigned at;
    bit [31:0] sess;
    longint unsigned high;
    int count;
    int cause;
  } op_t;

  // one list operation to the packet buffer
  typedef struct {
    bit [3:0] code;
    int pkt;
    int chan;
    int epoch;
    int slot;
  } lop_t;

  typedef struct {
    int code;
    int line;
    int chan;
  } outcome_t;

  typedef struct {
    bit [7:0]  code;
    bit [31:0] data;
  } evt_t;

  typedef struct {
    int code;
    int chan;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned at;
    // 0: any time, 1: exactly at, 2: from at to ptp_time when the event leaves
    int check_time;
    longint unsigned high;
  } hole_t;

  typedef struct {
    int chan;
    bit [31:0] sess;
    longint unsigned first;
    int count;
    int slot;
    bit optional;
    bit first_req;
    longint unsigned due;
    longint unsigned gap_first;
  } req_t;

  // gap lists of the packet buffer: 16, one per gap from GAP_OPEN until it has
  // drained. A done list drains once no list of its channel opened before it
  // is still there, or at once when the order is not kept.
  localparam int N_LISTS = 16;

  typedef struct {
    int chan;
    int slot;
    bit done;
  } glist_t;

  bit lists_ordered = 1'b0;

  function automatic void lists_op(ref glist_t q[$], input int code, input int chan,
                                   input int slot);
    int k;
    case (code)
      AW_LOP_GAP_OPEN: q.push_back('{chan, slot, 1'b0});
      AW_LOP_GAP_DONE: begin
        foreach (q[i]) if (q[i].slot == slot && !q[i].done) q[i].done = 1'b1;
      end
      AW_LOP_FREE_GAP: begin
        foreach (q[i]) begin
          if (q[i].slot == slot && !q[i].done) begin
            q.delete(i);
            break;
          end
        end
      end
      AW_LOP_FREE_APPLY: begin
        for (int i = q.size() - 1; i >= 0; i--) if (q[i].chan == chan && q[i].done) q.delete(i);
      end
      default: ;
    endcase
    k = 0;
    while (k < q.size()) begin
      bit first;
      first = 1'b1;
      for (int j = 0; j < k; j++) if (q[j].chan == q[k].chan) first = 1'b0;
      if (q[k].done && (first || !lists_ordered)) begin
        q.delete(k);
        k = 0;
      end else begin
        k++;
      end
    end
  endfunction

  // reference model, written from the specification
  class gap_model;
    bit slot_valid[NG];
    int slot_chan[NG];
    bit [31:0] slot_sess[NG];
    longint unsigned slot_next[NG];
    longint unsigned slot_last[NG];
    int slot_retries[NG];
    longint unsigned slot_req_at[NG];
    bit slot_first[NG];
    longint unsigned slot_due[NG];
    longint unsigned slot_gap_first[NG];
    int age[$];

    int epoch[NC];
    int pass_cnt[NC];
    int since_cnt[NC];
    int owed[NC];
    longint unsigned e_seq[NC];

    lop_t lops[NC][$];
    outcome_t outcomes[$];
    evt_t evts[3][$];
    hole_t holes[$];
    hole_t arb_holes[$];
    req_t reqs[$];
    int resyncs_by_cause[8];
    glist_t lists[$];

    function void clear();
      foreach (slot_valid[k]) slot_valid[k] = 0;
      foreach (slot_first[k]) slot_first[k] = 0;
      age.delete();
      for (int c = 0; c < NC; c++) begin
        epoch[c] = 0;
        pass_cnt[c] = 0;
        since_cnt[c] = 0;
        owed[c] = 0;
        e_seq[c] = 0;
        lops[c].delete();
      end
      outcomes.delete();
      for (int p = 0; p < 3; p++) evts[p].delete();
      holes.delete();
      arb_holes.delete();
      reqs.delete();
      lists.delete();
    endfunction

    function void exp_lop(bit [3:0] code, int pkt, int chan, int ep, int slot);
      lop_t l;
      l.code  = code;
      l.pkt   = pkt;
      l.chan  = chan;
      l.epoch = ep;
      l.slot  = slot;
      lops[chan].push_back(l);
      lists_op(lists, code, chan, slot);
    endfunction

    function void exp_evt(int port, bit [7:0] code, bit [31:0] data);
      evt_t e;
      e.code = code;
      e.data = data;
      evts[port].push_back(e);
    endfunction

    function void exp_hole(int code, int chan, longint unsigned lo, longint unsigned at,
                           int check_time, longint unsigned high);
      hole_t h;
      h.code = code;
      h.chan = chan;
      h.lo = lo;
      h.hi = lo;
      h.at = at;
      h.check_time = check_time;
      h.high = high;
      holes.push_back(h);
    endfunction

    // first requests that fall due now, for the part of the gap still missing
    function void first_due(longint unsigned now);
      for (int k = 0; k < NG; k++) begin
        if (slot_valid[k] && slot_first[k] && (now >= slot_due[k])) begin
          reqs.push_back('{slot_chan[k], slot_sess[k], slot_next[k], int'(slot_last[k] - slot_next[k] + 1), k, 0,
                           1, slot_due[k], slot_gap_first[k]});
          slot_first[k] = 0;
          slot_req_at[k] = now;
        end
      end
    endfunction

    function bit first_pending();
      foreach (slot_first[k]) if (slot_valid[k] && slot_first[k]) return 1;
      return 0;
    endfunction

    function int slots_open();
      int n = 0;
      foreach (slot_valid[k]) n += slot_valid[k];
      return n;
    endfunction

    // a request not yet sent for a freed slot is dropped, unless its frame has started
    function void free_slot(int k);
      slot_valid[k] = 0;
      foreach (reqs[i]) begin
        if (reqs[i].slot == k) reqs[i].optional = 1;
      end
      // the block sees a fill or a resync a few cycles after the model, so a
      // first request that falls due just before may still be sent
      if (slot_first[k] && (ptp_time + first_race_ns >= slot_due[k])) begin
        reqs.push_back('{slot_chan[k], slot_sess[k], slot_gap_first[k],
                         int'(slot_last[k] - slot_gap_first[k] + 1), k, 1, 1, slot_due[k],
                         slot_gap_first[k]});
      end
      slot_first[k] = 0;
      foreach (age[i]) begin
        if (age[i] == k) begin
          age.delete(i);
          break;
        end
      end
    endfunction

    // DR-02: an advance waits while 15 were made since the last completed pass began
    function void advance(int chan);
      if (owed[chan] == 0 && pass_cnt[chan] < AW_EPOCH_ADV_MAX) begin
        epoch[chan] = (epoch[chan] + 1) % 16;
        pass_cnt[chan]++;
        since_cnt[chan]++;
      end else if (owed[chan] < AW_EPOCH_ADV_MAX) begin
        owed[chan]++;
      end
    endfunction

    function void sweep_pass();
      for (int c = 0; c < NC; c++) begin
        pass_cnt[c]  = since_cnt[c];
        since_cnt[c] = 0;
        while (owed[c] > 0 && pass_cnt[c] < AW_EPOCH_ADV_MAX) begin
          epoch[c] = (epoch[c] + 1) % 16;
          pass_cnt[c]++;
          since_cnt[c]++;
          owed[c]--;
        end
      end
    endfunction

    function void resync(int chan, int cause, longint unsigned e, longint unsigned at,
                         int check_time, bit arb_cause = 1'b0);
      for (int k = 0; k < NG; k++) begin
        if (slot_valid[k] && slot_chan[k] == chan) begin
          exp_lop(AW_LOP_FREE_GAP, 0, chan, 0, k);
          free_slot(k);
        end
      end
      exp_lop(AW_LOP_FREE_APPLY, 0, chan, 0, 0);
      exp_evt(0, AW_EVT_RESYNC, {16'd0, 5'd0, 3'(cause), 3'd0, 5'(chan)});
      // the arbiter sends the hole event of its own resyncs
      if (!arb_cause) exp_hole(AW_HEV_RESYNC, chan, e, at, check_time, 0);
      advance(chan);
      e_seq[chan] = e;
      resyncs_by_cause[cause]++;
    endfunction

    function void op(op_t o, longint unsigned now);
      int hit;
      int free;
      case (o.code)
        AW_LOP_APPLY, AW_LOP_MOVE_HELD: begin
          exp_lop(o.code, o.pkt, o.chan, epoch[o.chan], 0);
          e_seq[o.chan] = o.seq + 1;
        end
        AW_LOP_FILL_CAND: begin
          hit = -1;
          for (int k = 0; k < NG; k++) begin
            if (slot_valid[k] && slot_chan[k] == o.chan && slot_sess[k] == o.sess &&
                slot_next[k] == o.seq && o.seq <= slot_last[k]) begin
              hit = k;
            end
          end
          if (hit >= 0) begin
            exp_lop(AW_LOP_GAP_APPEND, o.pkt, o.chan, epoch[o.chan], hit);
            outcomes.push_back('{AW_VERDICT_FILL, o.line, o.chan});
            exp_hole(AW_HEV_FILL, o.chan, o.seq, o.at, 1, o.high);
            slot_next[hit]++;
            if (slot_next[hit] > slot_last[hit]) begin
              exp_lop(AW_LOP_GAP_DONE, 0, o.chan, 0, hit);
              exp_evt(2, AW_EVT_GAP_CLOSED, {16'd0, 5'd0, 3'(hit), 3'd0, 5'(o.chan)});
              free_slot(hit);
            end
          end else begin
            exp_lop(AW_LOP_FREE_PKT, o.pkt, o.chan, 0, 0);
            outcomes.push_back('{(o.line == AW_LINE_R) ? AW_VERDICT_REC_DROP : AW_VERDICT_DUP,
                               o.line, o.chan});
          end
        end
        AW_LOP_GAP_DECLARE: begin
          free = -1;
          for (int k = NG - 1; k >= 0; k--) begin
            if (!slot_valid[k]) free = k;
          end
          if (o.count > AW_GAP_MAX) begin
            // o.at is the first request's due time, so the resync takes the time it is made
            resync(o.chan, AW_RSY_GAP_LARGE, o.seq + o.count, now, 2);
          end else if (free < 0 || lists.size() >= N_LISTS) begin
            // a slot counts as free only while the buffer has an idle list
            resync(o.chan, AW_RSY_NO_SLOT, o.seq + o.count, now, 2);
          end else begin
            slot_valid[free] = 1;
            slot_chan[free] = o.chan;
            slot_sess[free] = o.sess;
            slot_next[free] = o.seq;
            slot_last[free] = o.seq + o.count - 1;
            slot_retries[free] = 0;
            slot_req_at[free] = o.at;
            // the first request falls due at the time the declaration carries,
            // or at once when that has passed
            slot_first[free] = 1;
            slot_due[free] = (o.at > now) ? o.at : now;
            slot_gap_first[free] = o.seq;
            age.push_back(free);
            exp_lop(AW_LOP_GAP_OPEN, 0, o.chan, 0, free);
            exp_evt(2, AW_EVT_GAP_DECLARED, {16'd0, 5'd0, 3'(free), 3'd0, 5'(o.chan)});
            e_seq[o.chan] = o.seq + o.count;
          end
        end
        AW_LOP_RESYNC: begin
          resync(o.chan, o.cause, o.seq, o.at, 1, 1);
        end
        default: begin
          exp_lop(o.code, o.pkt, o.chan, 0, 0);
        end
      endcase
    endfunction
  endclass

  gap_model model = new();

  // checking state
  int errors = 0;
  int n_lops = 0;
  int n_frames = 0;
  int n_sent = 0;
  int n_retries = 0;
  int n_outcomes = 0;
  int n_holes = 0;
  int n_evts[3] = '{0, 0, 0};
  int n_ops_in = 0;
  longint unsigned wm_last_apply_cycle = 0;
  longint unsigned wm_high_cycle = 0;
  bit wm_seen = 0;
  bit rtx_ready_always = 1;
  bit check_on = 1;
  bit debug = 0;
  byte frame_bytes[$];
  longint unsigned frame_start_ns;
  longint unsigned first_latency[$];
  int n_first_exact = 0;
  // request frames and resync events, kept for the timing tests
  int frame_log_chan[$];
  longint unsigned frame_log_at[$];
  int resync_log_chan[$];
  int resync_log_cause[$];
  longint unsigned resync_log_at[$];
  bit debug_first = 0;
  int quiet_chan[$];

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // the expected request frame, with the header checksum computed here
  function automatic void build_frame(req_t r, output byte b[60]);
    int unsigned sum;
    foreach (b[i]) b[i] = 0;
    for (int i = 0; i < 6; i++) begin
      b[i]   = cfg_rtx_dst_mac[47-8*i-:8];
      b[6+i] = cfg_rtx_src_mac[47-8*i-:8];
    end
    b[12] = 8'h08;
    b[13] = 8'h00;
    b[14] = 8'h45;
    b[16] = 8'h00;
    b[17] = 8'd44;
    b[20] = 8'h40;
    b[22] = 8'd64;
    b[23] = 8'd17;
    for (int i = 0; i < 4; i++) begin
      b[26+i] = cfg_rtx_src_ip[31-8*i-:8];
      b[30+i] = cfg_rtx_dst_ip[31-8*i-:8];
    end
    sum = 0;
    for (int i = 14; i < 34; i += 2) sum += {b[i], b[i+1]};
    while (sum > 16'hffff) sum = (sum & 16'hffff) + (sum >> 16);
    sum   = ~sum & 16'hffff;
    b[24] = sum[15:8];
    b[25] = sum[7:0];
    b[34] = cfg_rtx_src_port[15:8];
    b[35] = cfg_rtx_src_port[7:0];
    b[36] = cfg_rtx_dst_port[15:8];
    b[37] = cfg_rtx_dst_port[7:0];
    b[38] = 8'd0;
    b[39] = 8'd24;
    b[42] = 8'd1;
    b[43] = r.chan;
    b[44] = r.count[7:0];
    b[45] = r.count[15:8];
    for (int i = 0; i < 4; i++) b[46+i] = r.sess[8*i+:8];
    for (int i = 0; i < 8; i++) b[50+i] = r.first[8*i+:8];
  endfunction

  function automatic req_t frame_req(byte b[$]);
    req_t r;
    r.chan  = b[43];
    r.count = {b[45], b[44]};
    for (int i = 0; i < 4; i++) r.sess[8*i+:8] = b[46+i];
    for (int i = 0; i < 8; i++) r.first[8*i+:8] = b[50+i];
    return r;
  endfunction

  function automatic bit frame_equal(req_t r, byte got[$]);
    byte want[60];
    build_frame(r, want);
    if (got.size() != 60) return 0;
    for (int i = 0; i < 60; i++) begin
      if (got[i] != want[i]) return 0;
    end
    return 1;
  endfunction

  // a frame that is no declaration's request must be a due retry
  function automatic void check_frame(longint unsigned now);
    req_t r;
    byte want[60];
    bit matched = 0;
    r = frame_req(frame_bytes);
    frame_log_chan.push_back(r.chan);
    frame_log_at.push_back(now);
    foreach (model.reqs[i]) begin
      if (frame_equal(model.reqs[i], frame_bytes)) begin
        if (model.reqs[i].first_req && (now < model.reqs[i].due)) begin
          fail($sformatf("first request of slot %0d at %0d ns, due at %0d ns", model.reqs[i].slot, now,
                         model.reqs[i].due));
        end
        if (model.reqs[i].first_req) begin
          first_latency.push_back(now - model.reqs[i].due);
          if (debug_first) $display("first request slot %0d chan %0d: due %0d, frame at %0d", model.reqs[i].slot, model.reqs[i].chan, model.reqs[i].due, now);
          n_first_exact++;
        end
        if (!model.reqs[i].optional) begin
          model.slot_req_at[model.reqs[i].slot] = now;
        end
        model.reqs.delete(i);
        return;
      end
    end
    // a first request whose gap took fills in the cycles around its due time
    // may start further in, but it always ends at the gap's last sequence
    foreach (model.reqs[i]) begin
      if (model.reqs[i].first_req && (r.chan == model.reqs[i].chan) && (r.sess == model.reqs[i].sess) &&
          (r.first >= model.reqs[i].gap_first) && (r.count > 0) &&
          (r.first + 64'(r.count) == model.reqs[i].first + 64'(model.reqs[i].count)) &&
          (now + first_race_ns >= model.reqs[i].due) && frame_equal(r, frame_bytes)) begin
        if (!model.reqs[i].optional) begin
          model.slot_req_at[model.reqs[i].slot] = now;
        end
        model.reqs.delete(i);
        return;
      end
    end
    for (int k = 0; k < NG && !matched; k++) begin
      if (model.slot_valid[k] && model.slot_chan[k] == r.chan && model.slot_sess[k] == r.sess &&
          model.slot_next[k] == r.first && r.count == model.slot_last[k] - model.slot_next[k] + 1 &&
          model.slot_retries[k] < AW_RETRY_MAX) begin
        matched = 1;
        if (now + SLACK_NS < model.slot_req_at[k] + cfg_retry_timer) begin
          fail($sformatf(
               "retry of slot %0d after %0d ns, timer %0d",
               k,
               now - model.slot_req_at[k],
               cfg_retry_timer
               ));
        end
        if (rtx_ready_always && now > model.slot_req_at[k] + cfg_retry_timer + SLACK_NS) begin
          fail($sformatf("retry of slot %0d late, after %0d ns", k, now - model.slot_req_at[k]));
        end
        if (!frame_equal(r, frame_bytes)) begin
          fail("retry frame bytes differ from the expected frame");
        end
        model.slot_retries[k]++;
        model.slot_req_at[k] = now;
        n_retries++;
      end
    end
    if (!matched) begin
      build_frame(r, want);
      fail($sformatf(
           "unexpected request frame: chan %0d sess %h first %0d count %0d",
           r.chan,
           r.sess,
           r.first,
           r.count
           ));
      for (int i = 0; i < frame_bytes.size(); i++) begin
        if (frame_bytes[i] != want[i]) begin
          $display("  byte %0d: got %h, built %h", i, frame_bytes[i], want[i]);
        end
      end
    end
  endfunction

  // a resync the block makes on its own: retries exhausted or the watermark
  function automatic bit own_resync(int chan, longint unsigned now);
    int k_due;
    if (model.lops[chan].size() != 0) return 0;
    k_due = -1;
    for (int k = 0; k < NG; k++) begin
      if (model.slot_valid[k] && model.slot_chan[k] == chan && model.slot_retries[k] == AW_RETRY_MAX &&
          now + SLACK_NS >= model.slot_req_at[k] + cfg_retry_timer) begin
        k_due = k;
      end
    end
    if (k_due >= 0) begin
      model.resync(chan, AW_RSY_RETRIES, model.e_seq[chan], 0, 2);
      return 1;
    end
    if ((pb_watermark || cycle < wm_high_cycle + 32) && model.age.size() > 0 && model.slot_chan[model.age[0]] == chan) begin
      if (wm_seen && cycle < wm_last_apply_cycle + WM_GAP_CYCLES) begin
        fail($sformatf("watermark resync of channel %0d too soon after the last", chan));
      end
      model.resync(chan, AW_RSY_WATERMARK, model.e_seq[chan], 0, 2);
      wm_seen = 1;
      return 1;
    end
    return 0;
  endfunction

  // first requests fall due by ptp_time
  always @(posedge clk) begin
    if (rst_n && check_on) model.first_due(ptp_time);
  end

  // the buffer's gap lists: the idle count follows an open one cycle after
  // its pulse, as in the buffer
  glist_t pb_lists[$];
  always @(posedge clk) begin
    bit open_now;
    open_now = 1'b0;
    if (!rst_n) begin
      pb_lists.delete();
    end else if (seq_lop_valid && pb_lop_ready) begin
      lists_op(pb_lists, seq_lop_code, seq_lop_chan, seq_lop_slot);
      open_now = (seq_lop_code == AW_LOP_GAP_OPEN);
    end
    pb_gap_opened <= open_now;
    pb_gap_idle <= 5'(N_LISTS - pb_lists.size() + open_now);
  end

  // monitors
  always @(posedge clk) begin
    if (pb_watermark) wm_high_cycle = cycle;
    if (rst_n && check_on) begin
      if (seq_lop_valid && pb_lop_ready) begin
        automatic lop_t want;
        automatic int   c = seq_lop_chan;
        n_lops++;
        if (model.lops[c].size() == 0 &&
            (seq_lop_code == AW_LOP_FREE_GAP || seq_lop_code == AW_LOP_FREE_APPLY)) begin
          if (!own_resync(c, ptp_time)) begin
            fail($sformatf("unexpected resync op %0d on channel %0d", seq_lop_code, c));
          end
        end
        if (model.lops[c].size() == 0) begin
          fail($sformatf(
               "unexpected list op %0d pkt %0d chan %0d slot %0d",
               seq_lop_code,
               seq_lop_pkt,
               c,
               seq_lop_slot
               ));
        end else begin
          want = model.lops[c].pop_front();
          if (seq_lop_code != want.code || seq_lop_pkt != CELL_W'(want.pkt) ||
              seq_lop_epoch != 4'(want.epoch) || seq_lop_slot != 3'(want.slot)) begin
            fail($sformatf(
                 "chan %0d list op %0d pkt %0d epoch %0d slot %0d, expected %0d %0d %0d %0d",
                 c,
                 seq_lop_code,
                 seq_lop_pkt,
                 seq_lop_epoch,
                 seq_lop_slot,
                 want.code,
                 want.pkt,
                 want.epoch,
                 want.slot
                 ));
          end
          if (seq_lop_code == AW_LOP_FREE_APPLY) begin
            wm_last_apply_cycle = cycle;
          end
        end
      end

      if (rec_ev_valid) begin
        n_outcomes++;
        if (model.outcomes.size() == 0) begin
          fail("unexpected outcome");
        end else begin
          automatic outcome_t o = model.outcomes.pop_front();
          if (rec_ev_code != 3'(o.code) || rec_ev_line != 2'(o.line) || rec_ev_chan != 5'(o.chan)) begin
            fail($sformatf(
                 "outcome %0d line %0d chan %0d, expected %0d %0d %0d",
                 rec_ev_code,
                 rec_ev_line,
                 rec_ev_chan,
                 o.code,
                 o.line,
                 o.chan
                 ));
          end
        end
      end

      for (int p = 0; p < 3; p++) begin
        if (seq_evt_valid[p]) begin
          n_evts[p]++;
          if (p == 0) begin
            resync_log_chan.push_back(int'(seq_evt_data[4:0]));
            resync_log_cause.push_back(int'(seq_evt_data[10:8]));
            resync_log_at.push_back(ptp_time);
          end
          if (model.evts[p].size() == 0) begin
            fail($sformatf(
                 "unexpected event on port %0d: code %h data %h",
                 p,
                 seq_evt_code[8*p+:8],
                 seq_evt_data[32*p+:32]
                 ));
          end else begin
            automatic evt_t e = model.evts[p].pop_front();
            if (seq_evt_code[8*p+:8] != e.code || seq_evt_data[32*p+:32] != e.data) begin
              fail($sformatf(
                   "event port %0d code %h data %h, expected %h %h",
                   p,
                   seq_evt_code[8*p+:8],
                   seq_evt_data[32*p+:32],
                   e.code,
                   e.data
                   ));
            end
          end
        end
      end

      if (seq_hole_valid) begin
        automatic hole_t h;
        automatic bit from_arb = 0;
        n_holes++;
        if (model.arb_holes.size() > 0 && model.arb_holes[0].code == seq_hole_code &&
            model.arb_holes[0].chan == seq_hole_chan && model.arb_holes[0].lo == seq_hole_lo) begin
          h = model.arb_holes.pop_front();
          from_arb = 1;
        end else if (model.holes.size() > 0) begin
          h = model.holes.pop_front();
        end else begin
          fail(
              $sformatf(
              "unexpected hole event %0d chan %0d lo %0d", seq_hole_code, seq_hole_chan, seq_hole_lo
              ));
          h.code = -1;
        end
        if (h.code >= 0) begin
          if (seq_hole_code != 3'(h.code) || seq_hole_chan != 5'(h.chan) || seq_hole_lo != h.lo ||
              seq_hole_hi != h.hi || ((h.check_time == 1) && seq_hole_time != h.at) ||
              ((h.check_time == 2) && (seq_hole_time < h.at || seq_hole_time > ptp_time)) ||
              seq_hole_high != h.high) begin
            fail($sformatf(
                 "hole event %0d chan %0d lo %0d hi %0d time %0d high %0d, expected %0d %0d %0d %0d %0d %0d%s",
                 seq_hole_code,
                 seq_hole_chan,
                 seq_hole_lo,
                 seq_hole_hi,
                 seq_hole_time,
                 seq_hole_high,
                 h.code,
                 h.chan,
                 h.lo,
                 h.hi,
                 h.at,
                 h.high,
                 from_arb ? " (arbiter)" : ""
                 ));
          end
        end
      end

      if (seq_rtx_sent) begin
        n_sent++;
      end

      if (m_rtx_tvalid && m_rtx_tready) begin
        if (frame_bytes.size() == 0) begin
          frame_start_ns = ptp_time;
        end
        for (int i = 0; i < 8; i++) begin
          if (m_rtx_tkeep[i]) frame_bytes.push_back(m_rtx_tdata[8*i+:8]);
        end
        if (m_rtx_tlast) begin
          n_frames++;
          check_frame(frame_start_ns);
          frame_bytes.delete();
        end
      end
    end
  end

  // stimulus
  bit op_taken = 0;
  op_t send_q[$];
  int op_gap = 0;
  int pb_ready_pct = 100;
  int rtx_ready_pct = 100;

  always @(negedge clk) begin
    if (rst_n) begin
      pb_lop_ready <= ($urandom_range(99) < pb_ready_pct);
      m_rtx_tready <= ($urandom_range(99) < rtx_ready_pct);
    end
  end

  task automatic drive_ops();
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        arb_lop_valid <= 1'b0;
        continue;
      end
      if (arb_lop_valid && !op_taken) continue;
      op_taken = 0;
      arb_lop_valid <= 1'b0;
      if (send_q.size() > 0 && (op_gap == 0 || $urandom_range(op_gap) == 0)) begin
        op_t o = send_q.pop_front();
        arb_lop_valid <= 1'b1;
        arb_lop_code  <= o.code;
        arb_lop_pkt   <= CELL_W'(o.pkt);
        arb_lop_chan  <= 5'(o.chan);
        arb_lop_seq   <= o.seq;
        arb_lop_line  <= 2'(o.line);
        arb_lop_time  <= o.at;
        arb_lop_sess  <= o.sess;
        arb_lop_high  <= o.high;
        arb_lop_count <= 13'(o.count);
        arb_lop_cause <= 3'(o.cause);
      end
    end
  endtask

  // the model takes each operation as it is accepted

  always @(posedge clk) begin
    if (rst_n && arb_lop_valid && rec_lop_ready) begin
      op_t o;
      op_taken = 1;
      o.code = arb_lop_code;
      o.pkt = arb_lop_pkt;
      o.chan = arb_lop_chan;
      o.seq = arb_lop_seq;
      o.line = arb_lop_line;
      o.at = arb_lop_time;
      o.sess = arb_lop_sess;
      o.high = arb_lop_high;
      o.count = arb_lop_count;
      o.cause = arb_lop_cause;
      n_ops_in++;
      if (debug)
        $display(
            "cycle %0d: op %0d chan %0d seq %0d count %0d", cycle, o.code, o.chan, o.seq, o.count
        );
      model.op(o, ptp_time);
    end
  end

  function automatic op_t mk(bit [3:0] code, int chan, longint unsigned seq,
                             bit [31:0] sess = 32'h5e55_0001, int line = 0, int count = 0,
                             int cause = 0);
    op_t o;
    o.code = code;
    o.pkt = $urandom_range(BUF_CELLS - 1);
    o.chan = chan;
    o.seq = seq;
    o.line = line;
    o.at = ptp_time + $urandom_range(1000);
    o.sess = sess;
    o.high = seq + $urandom_range(50);
    o.count = count;
    o.cause = cause;
    return o;
  endfunction

  task automatic send(op_t o);
    send_q.push_back(o);
  endtask

  task automatic wait_idle(int extra = 40);
    int quiet = 0;
    while (quiet < extra) begin
      @(posedge clk);
      if (send_q.size() == 0 && !arb_lop_valid && !seq_lop_valid && !m_rtx_tvalid && !seq_hole_valid &&
          !model.first_pending())
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic wait_ns(longint unsigned ns);
    longint unsigned deadline = ptp_time + ns;
    while (ptp_time < deadline) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    model.clear();
    send_q.delete();
    frame_bytes.delete();
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic sweep();
    @(negedge clk);
    tbl_sweep_pass <= 1'b1;
    @(negedge clk);
    tbl_sweep_pass <= 1'b0;
    model.sweep_pass();
  endtask

  task automatic check_epochs();
    for (int c = 0; c < NC; c++) begin
      if (seq_chan_epoch[4*c+:4] != 4'(model.epoch[c])) begin
        fail($sformatf(
             "channel %0d epoch %0d, expected %0d", c, seq_chan_epoch[4*c+:4], model.epoch[c]));
      end
      if (seq_rsy_pend[c] != (model.owed[c] != 0)) begin
        fail($sformatf(
             "channel %0d rsy_pend %0d, expected %0d", c, seq_rsy_pend[c], model.owed[c] != 0));
      end
    end
  endtask

  task automatic check_drained(string where);
    for (int c = 0; c < NC; c++) begin
      if (model.lops[c].size() != 0) begin
        fail($sformatf(
             "%s: %0d list ops of channel %0d missing, first code %0d",
             where,
             model.lops[c].size(),
             c,
             model.lops[c][0].code
             ));
      end
    end
    if (model.outcomes.size() != 0)
      fail($sformatf("%s: %0d outcomes missing", where, model.outcomes.size()));
    for (int p = 0; p < 3; p++) begin
      if (model.evts[p].size() != 0)
        fail($sformatf("%s: %0d events of port %0d missing", where, model.evts[p].size(), p));
    end
    if (model.holes.size() != 0)
      fail($sformatf("%s: %0d hole events missing", where, model.holes.size()));
    if (model.arb_holes.size() != 0)
      fail($sformatf("%s: %0d arbiter hole events missing", where, model.arb_holes.size()));
    foreach (model.reqs[i]) begin
      if (!model.reqs[i].optional) begin
        fail($sformatf(
             "%s: request of channel %0d first %0d missing",
             where,
             model.reqs[i].chan,
             model.reqs[i].first
             ));
      end
    end
    model.reqs.delete();
    if (n_sent != n_frames)
      fail($sformatf("%s: %0d sent pulses for %0d frames", where, n_sent, n_frames));
    check_epochs();
  endtask

  // tests
  task automatic test_declare();
    bit [31:0] sess = 32'ha1b2_c3d4;
    // pass-through operations carry the epoch on APPLY and MOVE_HELD only
    send(mk(AW_LOP_APPLY, 3, 100, sess));
    send(mk(AW_LOP_HOLD, 3, 105, sess));
    send(mk(AW_LOP_MOVE_HELD, 3, 101, sess));
    send(mk(AW_LOP_FREE_PKT, 3, 90, sess));
    send(mk(AW_LOP_FREE_HELD, 3, 0, sess));
    // eight gaps on four channels, then a ninth finds no slot
    for (int i = 0; i < 8; i++) begin
      send(mk(AW_LOP_GAP_DECLARE, i % 4, 1000 * (i + 1), sess, 0, i + 1));
    end
    wait_idle();
    if (model.slots_open() != 8) fail("eight slots expected open");
    send(mk(AW_LOP_GAP_DECLARE, 9, 64'h0000_0001_ffff_fff0, sess, 0, 20));
    wait_idle();
    // a gap of 4,096 opens once a slot is free, one larger resyncs
    send(mk(AW_LOP_RESYNC, 0, 7777, sess, 0, 0, AW_RSY_HOLES));
    send(mk(AW_LOP_GAP_DECLARE, 5, 50_000, sess, 1, 4096));
    send(mk(AW_LOP_GAP_DECLARE, 6, 90_000, sess, 1, 4097));
    send(mk(AW_LOP_APPLY, 6, 94_098, sess));
    wait_idle();
    // addresses and ports change between requests
    cfg_rtx_src_ip   = 32'hffff_fffe;
    cfg_rtx_dst_ip   = 32'hffff_ff00;
    cfg_rtx_dst_port = 16'hffff;
    cfg_rtx_dst_mac  = 48'hffff_ffff_fffe;
    repeat (10) @(posedge clk);
    send(mk(AW_LOP_RESYNC, 1, 8888, sess, 0, 0, AW_RSY_CLAIM));
    send(mk(AW_LOP_GAP_DECLARE, 7, 64'hffff_ffff_ffff_f000, sess, 0, 3));
    wait_idle();
    $display("MEASURE declare frames %0d", n_frames);
  endtask

  // gap g1 of channel 3 waits for its retry, nine later single-packet gaps of
  // channel 3 complete and wait behind it, six gaps of other channels are
  // open, and the next declaration finds a slot but no idle list
  task automatic test_lists();
    bit [31:0] sess = 32'h600d_0003;
    lists_ordered = 1'b1;
    cfg_retry_timer = 32'd5_000_000;
    send(mk(AW_LOP_GAP_DECLARE, 3, 1000, sess, 0, 10));
    for (int i = 0; i < 9; i++) begin
      send(mk(AW_LOP_GAP_DECLARE, 3, 2000 + 10 * i, sess, 0, 1));
      send(mk(AW_LOP_FILL_CAND, 3, 2000 + 10 * i, sess, AW_LINE_R));
    end
    for (int c = 4; c < 10; c++) send(mk(AW_LOP_GAP_DECLARE, c, 500 * c, sess, 0, 5));
    wait_idle();
    $display("slots open %0d, lists in use %0d, idle %0d", model.slots_open(), model.lists.size(),
             pb_gap_idle);
    if (model.slots_open() != 7 || pb_gap_idle != 0) fail("expected 7 slots and no idle list");
    send(mk(AW_LOP_GAP_DECLARE, 10, 9000, sess, 0, 3));
    wait_idle();
    if (model.resyncs_by_cause[AW_RSY_NO_SLOT] != 1) fail("expected a resync for no free slot");
    // g1 completes, the ten lists of channel 3 drain, and a gap opens again
    for (int i = 0; i < 10; i++) send(mk(AW_LOP_FILL_CAND, 3, 1000 + i, sess, AW_LINE_R));
    wait_idle();
    send(mk(AW_LOP_GAP_DECLARE, 10, 9100, sess, 0, 3));
    wait_idle();
    $display("slots open %0d, lists in use %0d, resyncs for no free slot %0d",
             model.slots_open(), model.lists.size(), model.resyncs_by_cause[AW_RSY_NO_SLOT]);
    if (model.slots_open() != 7 || model.resyncs_by_cause[AW_RSY_NO_SLOT] != 1)
      fail("expected the last declaration to open");
    cfg_retry_timer = 32'd250_000;
    lists_ordered = 1'b0;
  endtask

  task automatic test_fill();
    bit [31:0] sess = 32'h0bad_cafe;
    longint unsigned base = 64'h0000_0002_ffff_fffd;
    send(mk(AW_LOP_GAP_DECLARE, 12, base, sess, 0, 6));
    send(mk(AW_LOP_GAP_DECLARE, 12, base + 20, sess, 1, 2));
    send(mk(AW_LOP_GAP_DECLARE, 13, 500, sess, 0, 1));
    wait_idle();
    // hostile candidates: other session, other channel, ahead, behind
    send(mk(AW_LOP_FILL_CAND, 12, base, sess ^ 1, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 14, base, sess, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 12, base + 1, sess, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 12, base - 1, sess, AW_LINE_A));
    // in order across the 32-bit boundary, from every line
    for (int i = 0; i < 6; i++) begin
      send(mk(AW_LOP_FILL_CAND, 12, base + i, sess, i % 3));
      send(mk(AW_LOP_FILL_CAND, 12, base + i, sess, AW_LINE_R));
    end
    // beyond the last, after the gap is closed
    send(mk(AW_LOP_FILL_CAND, 12, base + 6, sess, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 12, base + 3, sess, AW_LINE_B));
    // the second gap of the channel, interleaved with applies
    send(mk(AW_LOP_APPLY, 12, base + 30, sess));
    send(mk(AW_LOP_FILL_CAND, 12, base + 20, sess, AW_LINE_R));
    send(mk(AW_LOP_MOVE_HELD, 12, base + 31, sess));
    send(mk(AW_LOP_FILL_CAND, 12, base + 21, sess, AW_LINE_B));
    send(mk(AW_LOP_FILL_CAND, 13, 500, sess, AW_LINE_A));
    wait_idle();
    // a resynced channel's old gap takes nothing
    send(mk(AW_LOP_GAP_DECLARE, 20, 1000, sess, 0, 10));
    send(mk(AW_LOP_FILL_CAND, 20, 1000, sess, AW_LINE_R));
    send(mk(AW_LOP_RESYNC, 20, 3000, sess, 0, 0, AW_RSY_BELOW_E));
    send(mk(AW_LOP_FILL_CAND, 20, 1001, sess, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 20, 1001, sess, AW_LINE_A));
    send(mk(AW_LOP_APPLY, 20, 3000, sess));
    wait_idle();
    for (int k = 0; k < NG; k++) begin
      if (model.slot_valid[k] && model.slot_chan[k] inside {12, 13, 20})
        fail("the fill test's gaps should be closed");
    end
  endtask

  task automatic test_retry();
    bit [31:0] sess = 32'h1234_5678;
    cfg_retry_timer = 32'd3_000;
    send(mk(AW_LOP_APPLY, 4, 99, sess));
    send(mk(AW_LOP_GAP_DECLARE, 4, 100, sess, 0, 10));
    send(mk(AW_LOP_GAP_DECLARE, 8, 7000, sess, 0, 3));
    wait_idle(10);
    // fills between retries shrink the range requested again
    wait_ns(3_400);
    send(mk(AW_LOP_FILL_CAND, 4, 100, sess, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 4, 101, sess, AW_LINE_R));
    wait_ns(3_000);
    send(mk(AW_LOP_FILL_CAND, 4, 102, sess, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 8, 7000, sess, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 8, 7001, sess, AW_LINE_R));
    send(mk(AW_LOP_FILL_CAND, 8, 7002, sess, AW_LINE_R));
    wait_ns(12_000);
    wait_idle();
    if (model.resyncs_by_cause[AW_RSY_RETRIES] != 1) begin
      fail($sformatf("%0d retry resyncs, expected 1", model.resyncs_by_cause[AW_RSY_RETRIES]));
    end
    if (n_retries != 5) fail($sformatf("%0d retries, expected 5", n_retries));
    cfg_retry_timer = 32'd250_000;
    $display("MEASURE retry frames %0d retries %0d", n_frames, n_retries);
  endtask

  // first requests: each falls due at the time its declaration carries, and
  // none is sent for a gap that is complete or cancelled by then
  task automatic test_first();
    bit [31:0] sess = 32'h0f1f_2f3f;
    op_t o;
    longint unsigned worst;
    cfg_retry_timer = 32'd4_000;

    // filled before the due time
    o = mk(AW_LOP_GAP_DECLARE, 1, 100, sess, 0, 4);
    o.at = ptp_time + 5_000;
    send(o);
    for (int i = 0; i < 4; i++) send(mk(AW_LOP_FILL_CAND, 1, 100 + i, sess, AW_LINE_A));

    // partly filled before the due time, so the rest is asked for
    o = mk(AW_LOP_GAP_DECLARE, 2, 200, sess, 0, 5);
    o.at = ptp_time + 5_000;
    send(o);
    send(mk(AW_LOP_FILL_CAND, 2, 200, sess, AW_LINE_B));
    send(mk(AW_LOP_FILL_CAND, 2, 201, sess, AW_LINE_R));

    // due already when the gap opens
    o = mk(AW_LOP_GAP_DECLARE, 3, 64'h0000_0004_ffff_fffe, sess, 0, 3);
    o.at = ptp_time - 1;
    send(o);

    // cancelled by a resync before the due time
    o = mk(AW_LOP_GAP_DECLARE, 4, 400, sess, 0, 3);
    o.at = ptp_time + 5_000;
    send(o);
    send(mk(AW_LOP_RESYNC, 4, 900, sess, 0, 0, AW_RSY_HOLES));
    send(mk(AW_LOP_APPLY, 4, 900, sess));
    wait_idle();

    // the first request counts as no retry: three retries follow each
    wait_ns(20_000);
    wait_idle();
    worst = 0;
    foreach (first_latency[i]) if (first_latency[i] > worst) worst = first_latency[i];
    $display("MEASURE first requests %0d exact %0d, latest %0d ns after the due time, retries %0d",
             first_latency.size(), n_first_exact, worst, n_retries);
    if (n_first_exact != 2) fail($sformatf("%0d first requests, expected 2", n_first_exact));
    if (worst > FIRST_LATENCY_NS) fail($sformatf("first request %0d ns after its due time", worst));
    if (n_retries != 6) fail($sformatf("%0d retries, expected 6", n_retries));
    if (model.resyncs_by_cause[AW_RSY_RETRIES] != 2) begin
      fail($sformatf("%0d retry resyncs, expected 2", model.resyncs_by_cause[AW_RSY_RETRIES]));
    end
    if (n_frames != 8) fail($sformatf("%0d request frames, expected 8", n_frames));
    cfg_retry_timer = 32'd250_000;
  endtask

  // request times of one channel's gap whose first request leaves at or after
  // start: that one, three retries RETRY_TIMER apart, and the resync after
  // the third, each within 16 cycles of the step before
  task automatic check_request_times(string where, int chan, longint unsigned start);
    longint unsigned want;
    longint unsigned prev;
    int n;
    n = 0;
    prev = start;
    foreach (frame_log_chan[i]) begin
      if (frame_log_chan[i] != chan) continue;
      want = (n == 0) ? start : prev + cfg_retry_timer;
      $display("MEASURE %s request %0d at %0d ns from the start, wanted %0d", where, n,
               frame_log_at[i] - start, want - start);
      if (frame_log_at[i] + 10 < want || frame_log_at[i] > want + FIRST_LATENCY_NS) begin
        fail($sformatf(
             "%s: request %0d of channel %0d at %0d ns, expected %0d ns",
             where,
             n,
             chan,
             frame_log_at[i] - start,
             want - start
             ));
      end
      prev = frame_log_at[i];
      n++;
    end
    if (n != 1 + AW_RETRY_MAX)
      fail($sformatf(
           "%s: %0d requests of channel %0d, expected %0d", where, n, chan, 1 + AW_RETRY_MAX));
    n = 0;
    foreach (resync_log_chan[i]) begin
      if (resync_log_chan[i] != chan) continue;
      n++;
      want = prev + cfg_retry_timer;
      $display("MEASURE %s resync at %0d ns from the start, wanted %0d", where,
               resync_log_at[i] - start, want - start);
      if (resync_log_cause[i] != AW_RSY_RETRIES)
        fail($sformatf("%s: resync cause %0d", where, resync_log_cause[i]));
      if (resync_log_at[i] + 10 < want || resync_log_at[i] > want + 2 * FIRST_LATENCY_NS) begin
        fail($sformatf(
             "%s: resync of channel %0d at %0d ns, expected %0d ns",
             where,
             chan,
             resync_log_at[i] - start,
             want - start
             ));
      end
    end
    if (n != 1) fail($sformatf("%s: %0d resyncs of channel %0d, expected 1", where, n, chan));
  endtask

  // a joint loss declared by evidence at t0 carries the due time t0 + 21 us
  // (GAP_TIMER 20 us), and RETRY_TIMER is 10 us: nothing goes out at t0 + 10 us,
  // the retries follow at 31, 41 and 51 us and the resync at 61 us. A second
  // gap's first request then waits on m_rtx until 25 us past its due time,
  // and its retries count from the time it leaves.
  task automatic test_retry_due();
    bit [31:0] sess = 32'h2100_0a0a;
    op_t o;
    longint unsigned due;
    longint unsigned released;
    cfg_retry_timer = 32'd10_000;

    due = ptp_time + 21_000;
    o = mk(AW_LOP_GAP_DECLARE, 5, 300, sess, 0, 4);
    o.at = due;
    send(o);
    wait_ns(70_000);
    wait_idle();
    check_request_times("in step", 5, due);

    due = ptp_time + 21_000;
    o = mk(AW_LOP_GAP_DECLARE, 6, 700, sess, 1, 3);
    o.at = due;
    send(o);
    wait_ns(15_000);
    @(negedge clk);
    rtx_ready_pct = 0;
    rtx_ready_always = 0;
    wait_ns(31_000);
    @(negedge clk);
    rtx_ready_pct = 100;
    released = ptp_time;
    wait_ns(60_000);
    wait_idle();
    rtx_ready_always = 1;
    check_request_times("m_rtx held", 6, released);
    if (n_frames != 8) fail($sformatf("%0d request frames, expected 8", n_frames));
    cfg_retry_timer = 32'd250_000;
  endtask

  // declarations that turn into resyncs (too large, no free slot) carry a due
  // time 21 us ahead, while their RESYNC hole events carry the resync's time
  task automatic test_resync_time();
    bit [31:0] sess = 32'h7173_0021;
    op_t o;
    o = mk(AW_LOP_GAP_DECLARE, 2, 5000, sess, 0, 4097);
    o.at = ptp_time + 21_000;
    send(o);
    for (int i = 0; i < NG; i++) begin
      o = mk(AW_LOP_GAP_DECLARE, 8 + i, 100, sess, 0, 2);
      o.at = ptp_time + 21_000;
      send(o);
    end
    o = mk(AW_LOP_GAP_DECLARE, 20, 900, sess, 1, 3);
    o.at = ptp_time + 21_000;
    send(o);
    // the same with the list port ready a third of the time
    pb_ready_pct = 30;
    o = mk(AW_LOP_GAP_DECLARE, 21, 64'h0000_0003_ffff_ff00, sess, 1, 4097);
    o.at = ptp_time + 21_000;
    send(o);
    o = mk(AW_LOP_GAP_DECLARE, 22, 70, sess, 0, 1);
    o.at = ptp_time + 21_000;
    send(o);
    wait_idle();
    pb_ready_pct = 100;
    if (model.resyncs_by_cause[AW_RSY_GAP_LARGE] != 2 || model.resyncs_by_cause[AW_RSY_NO_SLOT] != 2) begin
      fail($sformatf(
           "%0d resyncs for a large gap and %0d for no free slot, expected 2 and 2",
           model.resyncs_by_cause[AW_RSY_GAP_LARGE],
           model.resyncs_by_cause[AW_RSY_NO_SLOT]
           ));
    end
    for (int i = 0; i < NG; i++) begin
      send(mk(AW_LOP_FILL_CAND, 8 + i, 100, sess, AW_LINE_R));
      send(mk(AW_LOP_FILL_CAND, 8 + i, 101, sess, AW_LINE_R));
    end
    wait_idle();
  endtask

  task automatic test_resync();
    bit [31:0] sess = 32'h0000_beef;
    // every cause with gaps open
    send(mk(AW_LOP_GAP_DECLARE, 2, 10, sess, 0, 5));
    send(mk(AW_LOP_GAP_DECLARE, 2, 20, sess, 0, 5));
    send(mk(AW_LOP_GAP_DECLARE, 3, 10, sess, 0, 5));
    send(mk(AW_LOP_RESYNC, 2, 400, sess, 0, 0, AW_RSY_HOLES));
    send(mk(AW_LOP_APPLY, 2, 400, sess));
    send(mk(AW_LOP_RESYNC, 3, 1_000_000, sess + 1, 0, 0, AW_RSY_CLAIM));
    send(mk(AW_LOP_APPLY, 3, 1_000_000, sess + 1));
    send(mk(AW_LOP_RESYNC, 4, 77, sess, 0, 0, AW_RSY_BELOW_E));
    send(mk(AW_LOP_GAP_DECLARE, 5, 10, sess, 0, 4097));
    wait_idle();
    // DR-02: 15 advances in one pass, then the 16th waits for a sweep pass
    for (int i = 0; i < 17; i++) begin
      send(mk(AW_LOP_RESYNC, 30, 1000 + i, sess, 0, 0, AW_RSY_HOLES));
      send(mk(AW_LOP_APPLY, 30, 1000 + i, sess));
    end
    wait_idle();
    check_epochs();
    if (!seq_rsy_pend[30]) fail("channel 30 should wait for a sweep pass");
    $display("MEASURE dr02 epoch %0d owed %0d pend %0d", seq_chan_epoch[4*30+:4], model.owed[30],
             seq_rsy_pend[30]);
    // the pass that ends now holds all 15 advances, so only the next one releases the owed two
    sweep();
    repeat (4) @(posedge clk);
    check_epochs();
    sweep();
    repeat (4) @(posedge clk);
    check_epochs();
    if (seq_rsy_pend[30]) fail("channel 30 should be advanced after two sweep passes");
    send(mk(AW_LOP_APPLY, 30, 2000, sess));
    wait_idle();
  endtask

  task automatic test_watermark();
    bit [31:0] sess = 32'h7777_0000;
    // gaps opened in a known order; traffic continues on other channels
    send(mk(AW_LOP_GAP_DECLARE, 21, 100, sess, 0, 5));
    wait_idle(5);
    send(mk(AW_LOP_GAP_DECLARE, 22, 100, sess, 0, 5));
    send(mk(AW_LOP_GAP_DECLARE, 21, 200, sess, 0, 5));
    send(mk(AW_LOP_GAP_DECLARE, 23, 100, sess, 0, 5));
    send(mk(AW_LOP_APPLY, 21, 205, sess));
    wait_idle();
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          send(mk(AW_LOP_APPLY, 0, 5000 + i, sess));
          send(mk(AW_LOP_FILL_CAND, 1, 10 + i, sess, AW_LINE_A));
        end
      end
      begin
        repeat (20) @(posedge clk);
        @(negedge clk);
        pb_watermark <= 1'b1;
        // the watermark stays high while the first resync's frees settle
        repeat (60) @(posedge clk);
        @(negedge clk);
        pb_watermark <= 1'b0;
      end
    join
    wait_idle();
    if (model.resyncs_by_cause[AW_RSY_WATERMARK] < 2) begin
      fail($sformatf(
           "%0d watermark resyncs, expected at least 2", model.resyncs_by_cause[AW_RSY_WATERMARK]));
    end
    $display("MEASURE watermark resyncs %0d", model.resyncs_by_cause[AW_RSY_WATERMARK]);
    @(negedge clk);
    pb_watermark <= 1'b1;
    repeat (200) @(posedge clk);
    @(negedge clk);
    pb_watermark <= 1'b0;
    wait_idle();
    if (model.slots_open() != 0) fail("the watermark should have resynced every gapped channel");
  endtask

  task automatic test_events();
    bit [31:0] sess = 32'h4444_0000;
    // line changes: three in one cycle, then one of each kind
    for (int l = 0; l < 3; l++) model.exp_evt(1, AW_EVT_LINE_DOWN, 32'(l));
    for (int l = 0; l < 3; l++) model.exp_evt(1, AW_EVT_LINE_UP, 32'(l));
    @(negedge clk);
    arb_line_down_pulse <= 3'b111;
    @(negedge clk);
    arb_line_down_pulse <= 3'b000;
    arb_line_up_pulse   <= 3'b010;
    @(negedge clk);
    arb_line_up_pulse <= 3'b101;
    @(negedge clk);
    arb_line_up_pulse   <= 3'b000;
    arb_line_down_pulse <= 3'b000;
    // arbiter hole events every cycle while fills make events of their own
    send(mk(AW_LOP_GAP_DECLARE, 9, 1, sess, 0, 300));
    wait_idle();
    fork
      for (int i = 0; i < 300; i++) send(mk(AW_LOP_FILL_CAND, 9, 1 + i, sess, AW_LINE_R));
      for (int i = 0; i < 500; i++) begin
        hole_t h;
        @(negedge clk);
        arb_hole_valid <= ($urandom_range(9) != 0);
        arb_hole_code <= 3'(AW_HEV_OPEN);
        arb_hole_chan <= 5'(i % 32);
        arb_hole_lo <= 64'(i * 3 + 1_000_000);
        arb_hole_hi <= 64'(i * 3 + 1_000_001);
        arb_hole_time <= ptp_time;
        arb_hole_high <= 64'(i * 3 + 1_000_002);
        @(posedge clk);
        if (arb_hole_valid) begin
          h.code = AW_HEV_OPEN;
          h.chan = i % 32;
          h.lo = i * 3 + 1_000_000;
          h.hi = i * 3 + 1_000_001;
          h.at = arb_hole_time;
          h.check_time = 1;
          h.high = i * 3 + 1_000_002;
          model.arb_holes.push_back(h);
        end
      end
    join
    @(negedge clk);
    arb_hole_valid <= 1'b0;
    wait_idle();
  endtask

  task automatic test_random(int n);
    bit [31:0] sess[NC];
    longint unsigned e[NC];
    for (int c = 0; c < NC; c++) begin
      sess[c] = $urandom();
      e[c] = {$urandom_range(3), $urandom()};
    end
    for (int i = 0; i < n; i++) begin
      int c = $urandom_range(NC - 1);
      int pick = $urandom_range(99);
      if (pick < 30) begin
        send(mk(AW_LOP_APPLY, c, e[c], sess[c]));
        e[c]++;
      end else if (pick < 40) begin
        send(mk(($urandom_range(2) == 0) ? AW_LOP_HOLD : AW_LOP_FREE_PKT, c, e[c] + 5, sess[c]));
      end else if (pick < 47) begin
        int cnt = ($urandom_range(20) == 0) ? 4097 : $urandom_range(1, 12);
        send(mk(AW_LOP_GAP_DECLARE, c, e[c], sess[c], 0, cnt));
        e[c] += cnt;
      end else if (pick < 90) begin
        // a fill candidate: usually an open gap's next sequence, sometimes a near miss
        int k = $urandom_range(NG - 1);
        if (model.slot_valid[k]) begin
          int cc = model.slot_chan[k];
          longint unsigned s = model.slot_next[k] + (($urandom_range(5) == 0) ? 1 : 0);
          send(mk(
               AW_LOP_FILL_CAND,
               cc,
               s,
               ($urandom_range(
                   10
               ) == 0) ? sess[cc] + 1 : sess[cc],
               $urandom_range(
                   2)
               ));
        end else begin
          send(mk(AW_LOP_FILL_CAND, c, e[c] - 1, sess[c], $urandom_range(2)));
        end
      end else begin
        int cause = (pick < 94) ? AW_RSY_HOLES : (pick < 97) ? AW_RSY_CLAIM : AW_RSY_BELOW_E;
        e[c] += $urandom_range(2000);
        if (cause == AW_RSY_CLAIM) sess[c] = $urandom();
        send(mk(AW_LOP_RESYNC, c, e[c], sess[c], 0, 0, cause));
      end
      // the model's slot view must follow the sends for fills to hit
      while (send_q.size() > 4) @(posedge clk);
      if ($urandom_range(200) == 0) begin
        wait_idle(8);
        sweep();
      end
    end
    wait_idle(60);
  endtask

  task automatic test_rate();
    bit [31:0] sess = 32'h5a5a_0000;
    longint unsigned start_cycle;
    longint unsigned fills0;
    int n_fill = 0;
    // every slot holds a large gap, then feed ops and fills arrive back to back
    for (int k = 0; k < NG; k++) send(mk(AW_LOP_GAP_DECLARE, k, 1000, sess, 0, 4000));
    wait_idle();
    start_cycle = cycle;
    fills0 = n_ops_in;
    for (int i = 0; i < 4000; i++) begin
      if (i % 4 == 3) begin
        send(mk(AW_LOP_FILL_CAND, (i / 4) % NG, 1000 + i / 32, sess, AW_LINE_R));
        n_fill++;
      end else begin
        send(mk(AW_LOP_APPLY, 16 + i % 8, 100_000 + i, sess));
      end
    end
    while (send_q.size() > 0) @(posedge clk);
    $display("MEASURE rate %0d ops (%0d fills) in %0d cycles, %0.3f ops per cycle",
             n_ops_in - fills0, n_fill, cycle - start_cycle,
             real'(n_ops_in - fills0) / real'(cycle - start_cycle));
    if (real'(n_ops_in - fills0) / real'(cycle - start_cycle) < 0.9) begin
      fail("the operation stream was not taken at one per cycle");
    end
    wait_idle();
  endtask

  task automatic test_rtx_stall();
    bit [31:0] sess = 32'h0057_a11e;
    int quiet = 0;
    int sent = 0;
    // m_rtx refuses everything while gaps open, fill, close and resync
    @(negedge clk);
    rtx_ready_pct = 0;
    rtx_ready_always = 0;
    for (int i = 0; i < 6; i++) send(mk(AW_LOP_GAP_DECLARE, 10 + i, 100, sess, 0, 3));
    for (int i = 0; i < 3; i++) send(mk(AW_LOP_FILL_CAND, 10, 100 + i, sess, AW_LINE_R));
    send(mk(AW_LOP_RESYNC, 11, 500, sess, 0, 0, AW_RSY_HOLES));
    for (int i = 0; i < 4; i++) send(mk(AW_LOP_GAP_DECLARE, 20 + i, 100, sess, 0, 2));
    for (int i = 0; i < 200; i++) send(mk(AW_LOP_APPLY, 30, 1000 + i, sess));
    sent = send_q.size();
    while (quiet < 40) begin
      @(posedge clk);
      if (send_q.size() == 0 && !arb_lop_valid && !seq_lop_valid) quiet++;
      else quiet = 0;
    end
    if (n_ops_in != sent)
      fail($sformatf("%0d of %0d operations taken while m_rtx is stalled", n_ops_in, sent));
    if (n_frames != 0) fail("no frame can complete while m_rtx is stalled");
    $display("MEASURE rtx_stall ops taken %0d of %0d with m_rtx stalled", n_ops_in, sent);
    @(negedge clk);
    rtx_ready_pct = 100;
    wait_idle();
    // the channel 10 gap was filled and channel 11 resynced before their frames: at most one of them
    // went out, the one that had started
    if (n_frames < 8 || n_frames > 9)
      fail($sformatf("%0d frames after the stall, expected 8 or 9", n_frames));
    $display("MEASURE rtx_stall frames %0d", n_frames);
  endtask

  task automatic test_reset();
    bit [31:0] sess = 32'h0dd0_0000;
    cfg_retry_timer = 32'd2_000;
    send(mk(AW_LOP_GAP_DECLARE, 6, 100, sess, 0, 40));
    send(mk(AW_LOP_RESYNC, 7, 100, sess, 0, 0, AW_RSY_HOLES));
    for (int i = 0; i < 20; i++) send(mk(AW_LOP_FILL_CAND, 6, 100 + i, sess, AW_LINE_R));
    // reset while a request frame is on its way and fills are in flight
    while (!m_rtx_tvalid) @(posedge clk);
    repeat (3) @(posedge clk);
    check_on = 0;
    do_reset();
    n_sent   = 0;
    n_frames = 0;
    if (m_rtx_tvalid || seq_lop_valid || seq_hole_valid || (seq_evt_valid != 0) || rec_ev_valid) begin
      fail("outputs must be idle after reset");
    end
    if (seq_chan_epoch != '0 || seq_rsy_pend != '0) fail("epochs must be zero after reset");
    check_on = 1;
    // the same gap again starts from slot 0 with a fresh request
    send(mk(AW_LOP_GAP_DECLARE, 6, 100, sess, 0, 40));
    for (int i = 0; i < 40; i++) send(mk(AW_LOP_FILL_CAND, 6, 100 + i, sess, AW_LINE_R));
    wait_idle();
    cfg_retry_timer = 32'd250_000;
  endtask

  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "declare";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    debug = $test$plusargs("DEBUG");
    model.clear();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fork
      drive_ops();
    join_none

    case (test_name)
      "declare": test_declare();
      "fill": test_fill();
      "lists": test_lists();
      "retry": test_retry();
      "first": test_first();
      "retry_due": test_retry_due();
      "resync_time": test_resync_time();
      "resync": test_resync();
      "watermark": test_watermark();
      "events": test_events();
      "backpressure": begin
        first_race_ns = 1_000_000;
        pb_ready_pct = 60;
        rtx_ready_pct = 30;
        rtx_ready_always = 0;
        op_gap = 1;
        test_declare();
        test_fill();
        test_random(3000);
      end
      "random": begin
        op_gap = 2;
        test_random(6000);
      end
      "rate": test_rate();
      "rtx_stall": test_rtx_stall();
      "reset": test_reset();
      default: fail($sformatf("no test %s", test_name));
    endcase

    wait_idle(60);
    check_drained("end");
    $display("MEASURE ops %0d list ops %0d outcomes %0d holes %0d frames %0d events %0d/%0d/%0d",
             n_ops_in, n_lops, n_outcomes, n_holes, n_frames, n_evts[0], n_evts[1], n_evts[2]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(10ms);
    $error("cycle limit");
    $finish;
  end

endmodule
