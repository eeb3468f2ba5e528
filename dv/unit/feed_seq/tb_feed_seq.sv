`timescale 1ns / 1ps

module tb_feed_seq;

  `include "aw_defs.vh"

  localparam int BUF_CELLS = 4096;
  localparam int CELL_W = $clog2(BUF_CELLS);
  localparam int NL = 3;
  localparam int NC = 32;
  localparam int RELEASE_DELAY = 40;

  // clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  logic [63:0] ptp_time = 64'd5_000_000;
  logic [31:0] cfg_line_timeout = 32'd1_000_000;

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

  // packet buffer side
  logic pb_lop_ready = 1'b0;
  logic seq_init_done;
  logic seq_lop_valid;
  logic [3:0] seq_lop_code;
  logic [CELL_W-1:0] seq_lop_pkt;
  logic [4:0] seq_lop_chan;
  logic [3:0] seq_lop_epoch;
  logic [2:0] seq_lop_slot;
  logic [127:0] seq_chan_epoch;
  logic [2:0] seq_line_up;
  logic seq_ev_valid;
  logic [2:0] seq_ev_code;
  logic [1:0] seq_ev_line;
  logic [4:0] seq_ev_chan;
  logic [63:0] seq_ev_time;
  logic seq_line_down_evt;
  logic seq_line_up_evt;
  logic seq_resync_evt;
  logic [4:0] seq_resync_chan;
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
      .cfg_gap_timer(32'd20_000),
      .cfg_retry_timer(32'd250_000),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_chan(rx_desc_chan),
      .rx_desc_sess(rx_desc_sess),
      .rx_desc_seq(rx_desc_seq),
      .rx_desc_mcnt(rx_desc_mcnt),
      .rx_desc_first(rx_desc_first),
      .rx_desc_last(rx_desc_last),
      .rx_desc_time(rx_desc_time),
      .seq_lop_valid(seq_lop_valid),
      .pb_lop_ready(pb_lop_ready),
      .seq_lop_code(seq_lop_code),
      .seq_lop_pkt(seq_lop_pkt),
      .seq_lop_chan(seq_lop_chan),
      .seq_lop_epoch(seq_lop_epoch),
      .seq_lop_slot(seq_lop_slot),
      .pb_watermark(1'b0),
      .tbl_cm_valid(1'b0),
      .tbl_cm_chan(5'd0),
      .tbl_cm_seq(64'd0),
      .tbl_cm_last(1'b0),
      .tbl_sweep_pass(1'b0),
      .seq_chan_epoch(seq_chan_epoch),
      .seq_line_up(seq_line_up),
      .seq_ev_valid(seq_ev_valid),
      .seq_ev_code(seq_ev_code),
      .seq_ev_line(seq_ev_line),
      .seq_ev_chan(seq_ev_chan),
      .seq_ev_time(seq_ev_time),
      .seq_line_down_evt(seq_line_down_evt),
      .seq_line_up_evt(seq_line_up_evt),
      .seq_resync_evt(seq_resync_evt),
      .seq_resync_chan(seq_resync_chan),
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

    function new(int line, int chan, bit [31:0] sess, longint unsigned seq, longint unsigned at);
      this.line = line;
      this.chan = chan;
      this.sess = sess;
      this.seq  = seq;
      this.at   = at;
    endfunction
  endclass

  // sequencing rules, one descriptor at a time, advance taken whole
  class chan_ref;
    bit synced;
    bit [31:0] sess;
    longint unsigned e;
    int held[longint unsigned];
    int apply_code[$];
    int apply_cell[$];
  endclass

  class seq_model;
    chan_ref ch[NC];
    bit exp_hold[int];
    bit exp_free[int];
    int exp_ev_code[longint unsigned];
    int exp_ev_chan[longint unsigned];
    int verdicts[8];
    int exp_verdict[int];

    function new();
      foreach (ch[c]) ch[c] = new();
    endfunction

    static function longint unsigned ev_key(int line, bit [63:0] t);
      return (t << 2) | line;
    endfunction

    function int classify(packet p);
      chan_ref r;
      int v;
      r = ch[p.chan];
      if (p.line == AW_LINE_R) begin
        v = AW_VERDICT_REC_DROP;
      end else if (!r.synced) begin
        v = AW_VERDICT_START;
        r.synced = 1'b1;
        r.sess = p.sess;
        r.e = p.seq;
      end else if (p.sess != r.sess) begin
        v = AW_VERDICT_SESSION;
      end else if (p.seq < r.e) begin
        v = AW_VERDICT_DUP;
      end else if (p.seq - r.e >= AW_WINDOW) begin
        v = AW_VERDICT_JUMP;
      end else if (p.seq == r.e) begin
        v = AW_VERDICT_APPLY;
      end else if (r.held.exists(p.seq)) begin
        v = AW_VERDICT_DUP;
      end else begin
        v = AW_VERDICT_HOLD;
      end

      case (v)
        AW_VERDICT_START, AW_VERDICT_APPLY: begin
          r.apply_code.push_back(AW_LOP_APPLY);
          r.apply_cell.push_back(p.pcell);
          r.e++;
          while (r.held.exists(
              r.e
          )) begin
            r.apply_code.push_back(AW_LOP_MOVE_HELD);
            r.apply_cell.push_back(r.held[r.e]);
            r.held.delete(r.e);
            r.e++;
          end
        end
        AW_VERDICT_HOLD: begin
          r.held[p.seq] = p.pcell;
          exp_hold[p.pcell] = 1'b1;
        end
        default: begin
          exp_free[p.pcell] = 1'b1;
        end
      endcase
      exp_verdict[p.pcell] = v;
      exp_ev_code[ev_key(p.line, p.time_ns)] = v;
      exp_ev_chan[ev_key(p.line, p.time_ns)] = p.chan;
      verdicts[v]++;
      return v;
    endfunction
  endclass

  // packet buffer stub: takes list ops and checks them against the model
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
    longint unsigned last_apply[NC];
    bit started[NC];
    int errors;
    bit late[int];
    int late_holds;
    bit old_cell[int];

    function void reset(int order[$]);
      free_pool = order;
      in_held.delete();
      held_chan.delete();
      cell_seq.delete();
      release_cell.delete();
      release_at.delete();
      foreach (started[c]) started[c] = 1'b0;
    endfunction

    function void fail(string msg);
      errors++;
      $error("pb_stub: %s", msg);
    endfunction

    function void take(int code, int pcell, int chan, int epoch, int slot);
      chan_ref r;
      ops++;
      r = model.ch[chan];
      if (old_cell.exists(pcell))
        fail($sformatf("op %0d names pcell %0d, handed out before the reset", code, pcell));
      if (slot != 0) fail($sformatf("slot %0d on op %0d", slot, code));
      case (code)
        AW_LOP_FREE_PKT: begin
          if (!model.exp_free.exists(pcell))
            fail($sformatf("unexpected FREE_PKT pcell %0d", pcell));
          else model.exp_free.delete(pcell);
          if (epoch != 0) fail("epoch on FREE_PKT");
          free_pool.push_back(pcell);
        end
        AW_LOP_HOLD: begin
          // a fill that the running advance will reach may be held and moved
          if (model.exp_hold.exists(pcell)) model.exp_hold.delete(pcell);
          else if (model.exp_verdict.exists(
                  pcell
              ) && model.exp_verdict[pcell] == AW_VERDICT_APPLY && !late.exists(
                  pcell
              )) begin
            late[pcell] = 1'b1;
            late_holds++;
          end else fail($sformatf("unexpected HOLD pcell %0d", pcell));
          in_held[pcell]   = 1'b1;
          held_chan[pcell] = chan;
        end
        AW_LOP_APPLY, AW_LOP_MOVE_HELD: begin
          if (r.apply_code.size() == 0) begin
            fail($sformatf("unexpected apply op %0d pcell %0d channel %0d", code, pcell, chan));
          end else begin
            if (r.apply_cell[0] != pcell || (r.apply_code[0] != code &&
                !(r.apply_code[0] == AW_LOP_APPLY && code == AW_LOP_MOVE_HELD && late.exists(
                    pcell
                ))))
              fail($sformatf(
                   "channel %0d apply op %0d pcell %0d, expected op %0d pcell %0d",
                   chan,
                   code,
                   pcell,
                   r.apply_code[0],
                   r.apply_cell[0]
                   ));
            void'(r.apply_code.pop_front());
            void'(r.apply_cell.pop_front());
          end
          if (epoch != 0) fail($sformatf("epoch %0d, channel epochs are 0", epoch));
          if (late.exists(pcell)) late.delete(pcell);
          if (code == AW_LOP_MOVE_HELD) begin
            if (!in_held.exists(pcell) || held_chan[pcell] != chan)
              fail($sformatf("MOVE_HELD of pcell %0d not held on channel %0d", pcell, chan));
            in_held.delete(pcell);
          end
          if (started[chan] && cell_seq[pcell] != last_apply[chan] + 1)
            fail($sformatf(
                 "channel %0d applied %0d after %0d", chan, cell_seq[pcell], last_apply[chan]));
          started[chan] = 1'b1;
          last_apply[chan] = cell_seq[pcell];
          applied++;
          release_cell.push_back(pcell);
          release_at.push_back(cycle + RELEASE_DELAY);
        end
        default: fail($sformatf("op code %0d not used in this build", code));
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
      return q[0].size() == 0 && q[1].size() == 0 && q[2].size() == 0;
    endfunction
  endclass

  seq_model model;
  pb_stub stub;
  line_sched sched;
  int init_order[$];
  string test_name;
  int ready_pct = 100;
  bit drive_on = 1'b0;
  int ev_errors = 0;
  int late_events = 0;
  int tb_errors = 0;
  longint unsigned ev_count = 0;
  int up_events[NL];
  int down_events[NL];
  longint unsigned last_send_cycle = 0;
  longint unsigned late_sends = 0;
  logic [NL-1:0] line_up_prev = '0;

  // measurement of the advance
  longint unsigned walk_cycles = 0;
  longint unsigned walk_intake = 0;
  longint unsigned walk_steps = 0;
  longint unsigned total_intake = 0;
  longint unsigned busy_cycles = 0;
  longint unsigned paired_ops = 0;
  int max_fill[NL];
  longint unsigned near_waits = 0;

  // drive receivers on the falling edge, in line order A, B, R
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
          p.pcell = stub.free_pool.pop_front();
          p.time_ns = ptp_time - 64'd15;
          stub.cell_seq[p.pcell] = p.seq;
          void'(model.classify(p));
          rx_desc_valid[l] <= 1'b1;
          rx_desc_chan[l*AW_CHAN_W+:AW_CHAN_W] <= p.chan[4:0];
          rx_desc_sess[l*AW_FSESS_W+:AW_FSESS_W] <= p.sess;
          rx_desc_seq[l*AW_SEQ_W+:AW_SEQ_W] <= p.seq;
          rx_desc_first[l*CELL_W+:CELL_W] <= p.pcell[CELL_W-1:0];
          rx_desc_last[l*CELL_W+:CELL_W] <= p.pcell[CELL_W-1:0];
          rx_desc_time[l*AW_TIME_W+:AW_TIME_W] <= p.time_ns;
          sched.last_send[l] = cycle;
          sched.sent[l]++;
          last_send_cycle = cycle;
        end
      end
    end
    pb_lop_ready <= seq_init_done && ($urandom_range(99) < ready_pct);
  end

  // list ops and events
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_lop_valid && pb_lop_ready) begin
        stub.take(seq_lop_code, seq_lop_pkt, seq_lop_chan, seq_lop_epoch, seq_lop_slot);
      end
      if (seq_ev_valid) begin
        longint unsigned key;
        key = seq_model::ev_key(seq_ev_line, seq_ev_time);
        ev_count++;
        if (!model.exp_ev_code.exists(key)) begin
          ev_errors++;
          $error("event line %0d time %0d not expected", seq_ev_line, seq_ev_time);
        end else begin
          if (model.exp_ev_code[key] == AW_VERDICT_APPLY && seq_ev_code == AW_VERDICT_HOLD)
            late_events++;
          else if (model.exp_ev_code[key] != seq_ev_code || model.exp_ev_chan[key] != seq_ev_chan) begin
            ev_errors++;
            $error("event line %0d time %0d: code %0d channel %0d, expected code %0d channel %0d",
                   seq_ev_line, seq_ev_time, seq_ev_code, seq_ev_chan, model.exp_ev_code[key],
                   model.exp_ev_chan[key]);
          end
          model.exp_ev_code.delete(key);
          model.exp_ev_chan.delete(key);
        end
      end
      if (seq_line_up_evt) up_events[$clog2(seq_line_up^line_up_prev)]++;
      if (seq_line_down_evt) down_events[$clog2(seq_line_up^line_up_prev)]++;
    end
    line_up_prev <= seq_line_up;
  end

  // throughput probes, and the longest advance
  bit was_busy = 1'b0;
  longint unsigned wp_start = 0;
  longint unsigned wp_intake = 0;
  longint unsigned wp_steps = 0;
  longint unsigned best_steps = 0;
  longint unsigned best_cycles = 0;
  longint unsigned best_intake = 0;
  longint unsigned first977_cycles = 0;
  longint unsigned first977_intake = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_arb.acc_s2) total_intake++;
      if (dut.u_arb.op_push_two) paired_ops++;
      if (dut.u_arb.v_s2 && dut.u_arb.stall_s2 && dut.u_arb.near_s2 && !dut.u_arb.unknown_s2)
        near_waits++;
      if (dut.u_arb.u_walk.wk_busy) begin
        busy_cycles++;
        if (!was_busy) begin
          wp_start  = cycle;
          wp_intake = 0;
          wp_steps  = 0;
        end
        if (dut.u_arb.acc_s2) wp_intake++;
        if (dut.u_arb.wk_hit) wp_steps++;
        if (dut.u_arb.wk_hit && wp_steps == 977 && first977_cycles == 0) begin
          first977_cycles = cycle - wp_start + 1;
          first977_intake = wp_intake;
        end
      end else if (was_busy && wp_steps > best_steps) begin
        best_steps  = wp_steps;
        best_cycles = cycle - wp_start;
        best_intake = wp_intake;
      end
      was_busy = dut.u_arb.u_walk.wk_busy;
      for (int l = 0; l < NL; l++) begin
        int fill;
        fill = dut.u_arb.in_count[l*4+:4];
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
      if (seq_lop_valid || dut.u_arb.v_s2 || dut.u_arb.u_walk.wk_busy) idle = 0;
      else idle++;
    end
  endtask

  function automatic void check_done();
    int left;
    left = 0;
    foreach (model.ch[c]) begin
      if (model.ch[c].apply_code.size() != 0) begin
        $error("channel %0d: %0d apply ops never seen, first pcell %0d", c,
               model.ch[c].apply_code.size(), model.ch[c].apply_cell[0]);
        left++;
      end
      foreach (model.ch[c].held[s]) begin
        if (!stub.in_held.exists(model.ch[c].held[s])) begin
          $error("channel %0d: sequence %0d should be held", c, s);
          left++;
        end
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
    if (model.exp_ev_code.size() != 0) begin
      $error("%0d events never seen", model.exp_ev_code.size());
      left++;
    end
    if (stub.late.size() != 0) begin
      $error("%0d late fills held but never moved", stub.late.size());
      left++;
    end
    if (left != 0 || stub.errors != 0 || ev_errors != 0 || tb_errors != 0) begin
      $fatal(1, "check failed: %0d leftovers, %0d op errors, %0d event errors", left, stub.errors,
             ev_errors);
    end
  endfunction

  function automatic void report_counts();
    $display("sent A %0d B %0d R %0d, ops %0d, applied %0d, events %0d", sched.sent[0],
             sched.sent[1], sched.sent[2], stub.ops, stub.applied, ev_count);
    $display("verdicts: apply %0d hold %0d dup %0d jump %0d session %0d rec_drop %0d start %0d",
             model.verdicts[AW_VERDICT_APPLY], model.verdicts[AW_VERDICT_HOLD],
             model.verdicts[AW_VERDICT_DUP], model.verdicts[AW_VERDICT_JUMP],
             model.verdicts[AW_VERDICT_SESSION], model.verdicts[AW_VERDICT_REC_DROP],
             model.verdicts[AW_VERDICT_START]);
    $display("input fifo peak fill A %0d B %0d R %0d", max_fill[0], max_fill[1], max_fill[2]);
    $display("fills held during an advance of unknown end and moved by it: %0d (events %0d)",
             stub.late_holds, late_events);
    $display("APPLY waits for an open check of S or S+1: %0d", near_waits);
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

  // both feed lines, B late by skew packets, independent loss never on both lines
  longint unsigned dual_seq[NC];
  longint unsigned dual_unique = 0;
  task automatic sc_dual(int n, int skew, int loss_ppm, int nchan, bit b_leads);
    longint unsigned t;
    int lead;
    int lag;
    lead = b_leads ? AW_LINE_B : AW_LINE_A;
    lag = b_leads ? AW_LINE_A : AW_LINE_B;
    t = cycle;
    for (int k = 0; k < n; k++) begin
      int c;
      bit lose_lead;
      bit lose_lag;
      packet p;
      c = $urandom_range(nchan - 1);
      lose_lead = (k > 0) && ($urandom_range(999_999) < loss_ppm);
      lose_lag = (k > 0) && !lose_lead && ($urandom_range(999_999) < loss_ppm);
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

  // held packets left in the ring and meta by a reset in mid traffic: after
  // it, the same channels sync just below them and advance across their ring
  // slots, on cells never used before the reset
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

    // cells used before the reset stay out of use, so their stale meta is kept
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
    // applied when E reaches it. A stale meta entry would make a check a DUP
    // or an advance move a cell handed out before the reset.
    t = t + 200;
    // channel 11: checks between E and H at stale sequences, then the fill,
    // whose advances run into stale slots
    stale_run(11, 8005, 8005, 0, t, none);
    stale_run(11, 8030, 8030, 0, t, none);
    stale_run(11, 8012, 8012, 0, t, none);
    stale_run(11, 8014, 8014, 0, t, none);
    stale_run(11, 8020, 8020, 0, t, none);
    stale_run(11, 8006, 8011, 0, t, none);
    stale_run(11, 8013, 8013, 0, t, none);
    stale_run(11, 8015, 8019, 0, t, none);
    stale_run(11, 8021, 8029, 0, t, none);
    // channel 12: an advance of unknown length over 9003 and 9004 reaches
    // the stale 9005, then a probe of the stale 9006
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

  // two channels with a hole at E on both lines; the leader's copies are held,
  // then the lagging copies (checks that find a held duplicate) come on A and
  // B at full rate while the recovery line also runs at full rate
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

  // every line at one frame per 8 cycles with B four cycles behind A, so each
  // lookup ends in the cycle of the next line's s4: checks that hold (A on
  // channel 1, B on channel 2) and checks that find a duplicate (A on channel
  // 2) against holds above H (A on 8, B on 7) and recovery drops, all while a
  // long advance runs on channel 3. The holes are filled at the end.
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

  // E stays behind a hole at 101 with H at 1000, and A and B send checks of
  // distinct sequences on channel 1, so a lookup of that channel is nearly
  // always open. In two frames of four B repeats A's sequence of that frame,
  // four or two cycles behind, while the first check is still open. R runs
  // alongside.
  // The hole is filled at the end and the advance moves over every hold.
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

  // A sends the channel's E in every frame, an APPLY with holds above E
  // (before the fix it waited while any lookup of its channel was open). B
  // sends a check in every frame: a sequence between E and H, a fill of a
  // hole or a repeat of a held one, so its lookup is open when A's APPLY
  // comes; every 16th frame it is E+1, which A's probe must wait for. R
  // sends a frame every 8 cycles. Every 100 frames B raises H instead, so
  // the window keeps room. The holes are filled at the end.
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
            // the check that A's probe must wait for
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
  // above E, so every APPLY leaves holes above it (before the fix each
  // started a probe of S+1 that the next APPLY waited for). R runs alongside.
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
          if (seen_line[l] && age + 30 < cfg_line_timeout && age > 40 && !seq_line_up[l]) begin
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

  initial begin
    int seed;
    int skew;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "inorder";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    for (int c = 0; c < BUF_CELLS; c++) init_order.push_back(c);
    init_order.shuffle();
    stub = new();
    model = new();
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
      "rate": begin
        sc_rate(977);
      end
      "special": begin
        sc_special();
      end
      "reset_mid": begin
        sc_reset_mid();
      end
      "reset_stale": begin
        sc_reset_stale();
      end
      "starve": begin
        sc_starve(600);
      end
      "same": begin
        sc_same(300);
      end
      "worst": begin
        sc_worst(1200, 980);
      end
      "apply_checks": begin
        sc_apply_checks(2400);
      end
      "probe": begin
        sc_probe(2400);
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
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    drain(200);
    if (test_name == "starve" || test_name == "worst" || test_name == "same" ||
        test_name == "apply_checks" || test_name == "probe") begin
      $display("frames sent after their slot: %0d", late_sends);
      if (late_sends != 0) tb_fail("a line was held back from one frame per 8 cycles");
    end
    check_done();
    report_counts();
    if (test_name == "dual_skew" || test_name == "dual_random") begin
      if (stub.applied != dual_unique)
        tb_fail($sformatf("%0d sequences sent, %0d applied", dual_unique, stub.applied));
      else $display("all %0d sequences applied once, in order", dual_unique);
    end
    $display("intake %0d descriptors; advance engine busy %0d cycles; %0d cycles with two list ops",
             total_intake, busy_cycles, paired_ops);
    if (best_cycles > 0)
      $display(
          "longest advance: %0d steps in %0d cycles, %0.3f steps/cycle, intake %0.3f descriptors/cycle",
          best_steps,
          best_cycles,
          real'(best_steps) / best_cycles,
          real'(best_intake) / best_cycles
      );
    if (first977_cycles > 0)
      $display(
          "first 977 steps of an advance: %0d cycles, %0.3f steps/cycle, intake %0.3f descriptors/cycle",
          first977_cycles,
          977.0 / first977_cycles,
          real'(first977_intake) / first977_cycles
      );
    if (test_name == "rate") begin
      if (first977_cycles == 0 || real'(first977_intake) / first977_cycles < 0.49 ||
          977.0 / first977_cycles < 0.49)
      begin
        tb_errors++;
        $error("advance or intake below one per two cycles");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
