`timescale 1ns / 1ps

module tb_pkt_buf #(
    parameter int BUF_CELLS = 256
);

  import pb_tb_pkg::*;

  localparam int CW = $clog2(BUF_CELLS);
  localparam int WATERMARK = BUF_CELLS - BUF_CELLS / 8;
  localparam longint WATCHDOG = 400000;

  logic clk;
  logic rst_n;
  longint cycle;

  // receiver side
  logic [2:0] take_l;
  logic [2:0] cw_valid_l;
  logic [CW-1:0] cw_cell_l[3];
  logic [511:0] cw_data_l[3];
  logic [2:0] cw_link_l;
  logic [CW-1:0] cw_prev_l[3];
  logic [2:0] desc_valid_l;
  logic [4:0] desc_chan_l[3];
  logic [63:0] desc_seq_l[3];
  logic [5:0] desc_mcnt_l[3];
  logic [CW-1:0] desc_first_l[3];
  logic [CW-1:0] desc_last_l[3];
  logic [2:0] drop_valid_l;
  logic [2:0] drop_free_l;
  logic [CW-1:0] drop_first_l[3];
  logic [CW-1:0] drop_last_l[3];

  wire [2:0] pb_rx_free_valid;
  wire [3*CW-1:0] pb_rx_free_cell;
  wire [2:0] rx_free_take = take_l;
  wire [2:0] rx_cw_valid = cw_valid_l;
  wire [3*CW-1:0] rx_cw_cell = {cw_cell_l[2], cw_cell_l[1], cw_cell_l[0]};
  wire [3*512-1:0] rx_cw_data = {cw_data_l[2], cw_data_l[1], cw_data_l[0]};
  wire [2:0] rx_cw_link = cw_link_l;
  wire [3*CW-1:0] rx_cw_prev = {cw_prev_l[2], cw_prev_l[1], cw_prev_l[0]};
  wire [2:0] rx_desc_valid = desc_valid_l;
  wire [14:0] rx_desc_chan = {desc_chan_l[2], desc_chan_l[1], desc_chan_l[0]};
  wire [191:0] rx_desc_seq = {desc_seq_l[2], desc_seq_l[1], desc_seq_l[0]};
  wire [17:0] rx_desc_mcnt = {desc_mcnt_l[2], desc_mcnt_l[1], desc_mcnt_l[0]};
  wire [3*CW-1:0] rx_desc_first = {desc_first_l[2], desc_first_l[1], desc_first_l[0]};
  wire [3*CW-1:0] rx_desc_last = {desc_last_l[2], desc_last_l[1], desc_last_l[0]};
  wire [2:0] rx_drop_valid = drop_valid_l;
  wire [2:0] rx_drop_free = drop_free_l;
  wire [3*CW-1:0] rx_drop_first = {drop_first_l[2], drop_first_l[1], drop_first_l[0]};
  wire [3*CW-1:0] rx_drop_last = {drop_last_l[2], drop_last_l[1], drop_last_l[0]};

  // sequencer and decoder side
  logic seq_lop_valid;
  wire pb_lop_ready;
  logic [3:0] seq_lop_code;
  logic [CW-1:0] seq_lop_pkt;
  logic [4:0] seq_lop_chan;
  logic [3:0] seq_lop_epoch;
  logic [2:0] seq_lop_slot;
  wire [31:0] pb_chan_ready;
  logic dec_pop_valid;
  wire pb_pop_ready;
  logic [4:0] dec_pop_chan;
  wire pb_cell_valid;
  logic dec_cell_ready;
  wire [511:0] pb_cell_data;
  wire pb_cell_first;
  wire pb_cell_last;
  wire [4:0] pb_cell_chan;
  wire [63:0] pb_cell_seq;
  wire [3:0] pb_cell_epoch;
  wire [5:0] pb_cell_mcnt;
  wire [CW:0] pb_used_cells;
  wire pb_watermark;
  wire [4:0] pb_gap_idle;
  wire pb_gap_opened;
  wire pb_init_done;

  aw_pkt_buf #(
      .BUF_CELLS(BUF_CELLS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .pb_init_done    (pb_init_done),
      .pb_rx_free_valid(pb_rx_free_valid),
      .pb_rx_free_cell (pb_rx_free_cell),
      .rx_free_take    (rx_free_take),
      .rx_cw_valid     (rx_cw_valid),
      .rx_cw_cell      (rx_cw_cell),
      .rx_cw_data      (rx_cw_data),
      .rx_cw_link      (rx_cw_link),
      .rx_cw_prev      (rx_cw_prev),
      .rx_desc_valid   (rx_desc_valid),
      .rx_desc_chan    (rx_desc_chan),
      .rx_desc_seq     (rx_desc_seq),
      .rx_desc_mcnt    (rx_desc_mcnt),
      .rx_desc_first   (rx_desc_first),
      .rx_desc_last    (rx_desc_last),
      .rx_drop_valid   (rx_drop_valid),
      .rx_drop_free    (rx_drop_free),
      .rx_drop_first   (rx_drop_first),
      .rx_drop_last    (rx_drop_last),
      .seq_lop_valid   (seq_lop_valid),
      .pb_lop_ready    (pb_lop_ready),
      .seq_lop_code    (seq_lop_code),
      .seq_lop_pkt     (seq_lop_pkt),
      .seq_lop_chan    (seq_lop_chan),
      .seq_lop_epoch   (seq_lop_epoch),
      .seq_lop_slot    (seq_lop_slot),
      .pb_chan_ready   (pb_chan_ready),
      .dec_pop_valid   (dec_pop_valid),
      .pb_pop_ready    (pb_pop_ready),
      .dec_pop_chan    (dec_pop_chan),
      .pb_cell_valid   (pb_cell_valid),
      .dec_cell_ready  (dec_cell_ready),
      .pb_cell_data    (pb_cell_data),
      .pb_cell_first   (pb_cell_first),
      .pb_cell_last    (pb_cell_last),
      .pb_cell_chan    (pb_cell_chan),
      .pb_cell_seq     (pb_cell_seq),
      .pb_cell_epoch   (pb_cell_epoch),
      .pb_cell_mcnt    (pb_cell_mcnt),
      .pb_used_cells   (pb_used_cells),
      .pb_watermark    (pb_watermark),
      .pb_gap_idle     (pb_gap_idle),
      .pb_gap_opened   (pb_gap_opened)
  );

  pb_model model;

  // knobs
  bit [2:0] rx_en;
  int rx_gap;  // cycles between a receiver's cell writes, 8 at full rate
  int size_mode;  // 0 one cell, 1 mixed, 2 large
  int drop_pct;
  int op_mode;  // 0 off, 1 random, 2 no frees, 3 drain, 4 apply all, 5 hold all,
  // 6 gaps in applied order, 7 every packet a fill of slot 0
  int drain_free_pct;
  int chan_max;  // packets use channels 0..chan_max
  int hold_pct;  // share of HOLD among ops on new packets
  int pop_pct;
  int ready_pct;
  int rst_epoch;
  bit [2:0] rx_busy;
  bit [2:0] rx_offer_lost;
  int offer_waits;  // cycles a receiver waited for an offer below the watermark
  int fill_pct;  // share of fills among packets that could fill a gap
  int resync_pct;  // share of resyncs among other ops, in mode 6
  int gap_max;  // packets per gap, in mode 6
  int dup_pct;  // share of duplicates freed at once, in mode 6

  // sequencer state of mode 6: next place in each channel's order, and each
  // slot's range of places still to fill
  int lnext[N_CHAN];
  int gap_next[N_GAP];
  int gap_end[N_GAP];
  pb_op pending[$];

  // clock, cycle count, watchdog
  initial begin
    clk = 1'b0;
    forever #1.28 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  task automatic clear_rx(int i);
    take_l[i] = 1'b0;
    cw_valid_l[i] = 1'b0;
    cw_link_l[i] = 1'b0;
    desc_valid_l[i] = 1'b0;
    drop_valid_l[i] = 1'b0;
    drop_free_l[i] = 1'b0;
  endtask

  function automatic int pick_cells();
    case (size_mode)
      0: return 1;
      1: return ($urandom_range(3) == 0) ? $urandom_range(23, 2) : $urandom_range(2, 1);
      default: return $urandom_range(23, 8);
    endcase
  endfunction

  // one receiver: takes offers, writes cells every rx_gap cycles, then gives a
  // descriptor or a drop
  task automatic rx_agent(int i);
    forever begin
      int n, mcnt, my_epoch, prev;
      bit drop, no_cell;
      pb_pkt p;
      @(negedge clk);
      if (!rx_en[i] || !rst_n || !pb_init_done) continue;
      rx_busy[i] = 1'b1;
      my_epoch = rst_epoch;
      n = pick_cells();
      mcnt = (n == 1) ? $urandom_range(2) : 2 * n - $urandom_range(1);
      drop = ($urandom_range(99) < drop_pct);
      no_cell = 1'b0;
      p = new();
      p.line = i;
      prev = 0;
      for (int k = 0; k < n; k++) begin
        int waited;
        waited = 0;
        while (!pb_rx_free_valid[i] && waited < 12 && my_epoch == rst_epoch) begin
          if (pb_used_cells < WATERMARK) offer_waits++;
          @(negedge clk);
          waited++;
        end
        if (my_epoch != rst_epoch) break;
        if (!pb_rx_free_valid[i]) begin
          no_cell = 1'b1;
          rx_offer_lost[i] = 1'b1;
          break;
        end
        p.cells.push_back(int'(pb_rx_free_cell[i*CW+:CW]));
        p.data.push_back(random_cell());
        take_l[i] = 1'b1;
        model.used++;
        @(negedge clk);
        take_l[i] = 1'b0;
        if (my_epoch != rst_epoch) break;
        cw_valid_l[i] = 1'b1;
        cw_cell_l[i] = CW'(p.cells[k]);
        cw_data_l[i] = p.data[k];
        cw_link_l[i] = (k > 0);
        cw_prev_l[i] = CW'(prev);
        prev = p.cells[k];
        @(negedge clk);
        cw_valid_l[i] = 1'b0;
        cw_link_l[i]  = 1'b0;
        for (int w = 2; w < rx_gap && my_epoch == rst_epoch; w++) @(negedge clk);
      end
      if (my_epoch == rst_epoch) begin
        repeat ($urandom_range(6, 1)) @(negedge clk);
      end
      if (my_epoch == rst_epoch) begin
        p.first = p.cells.size() > 0 ? p.cells[0] : 0;
        if (!drop && !no_cell) begin
          p.chan = $urandom_range(chan_max);
          p.seq = model.seq_next[p.chan]++;
          p.mcnt = mcnt;
          p.dcycle = cycle + 1;
          desc_valid_l[i] = 1'b1;
          desc_chan_l[i] = 5'(p.chan);
          desc_seq_l[i] = p.seq;
          desc_mcnt_l[i] = 6'(mcnt);
          desc_first_l[i] = CW'(p.cells[0]);
          desc_last_l[i] = CW'(p.cells[n-1]);
          model.deliver(p);
        end else begin
          drop_valid_l[i] = 1'b1;
          drop_free_l[i]  = (p.cells.size() > 0);
          if (p.cells.size() > 0) begin
            drop_first_l[i] = CW'(p.cells[0]);
            drop_last_l[i]  = CW'(p.cells[p.cells.size()-1]);
            model.used -= p.cells.size();
          end
        end
        @(negedge clk);
      end
      clear_rx(i);
      rx_busy[i] = 1'b0;
    end
  endtask

  // a free slot (want_open 0) or one naming an open gap of the channel
  function automatic int pick_slot(bit want_open, int chan);
    int cand[$];
    // keep clear of the buffer's gap lists, two per slot, since dropped and
    // drained lists leave a few cycles after the model lets them go
    if (!want_open && model.live_gaps() >= 2 * N_GAP - 4) return -1;
    for (int s = 0; s < N_GAP; s++) begin
      if (model.slot_open[s] != want_open) continue;
      if (chan >= 0 && model.slot_chan[s] != chan) continue;
      cand.push_back(s);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  // a slot of the channel that still awaits its next fill
  function automatic int fill_slot(int chan);
    int cand[$];
    for (int s = 0; s < N_GAP; s++) begin
      if (model.slot_open[s] && model.slot_chan[s] == chan && gap_next[s] < gap_end[s])
        cand.push_back(s);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function automatic pb_op slot_op(bit [3:0] code, int slot, int chan);
    pb_op op;
    op = new();
    op.code = code;
    op.slot = slot;
    op.chan = chan;
    op.epoch = $urandom_range(15);
    op.pkt = 0;
    return op;
  endfunction

  // mode 6: a sequencer that declares gaps, fills them in order, closes them
  // and now and then resyncs a channel
  function automatic pb_op pick_gap_op(output pb_pkt p);
    pb_op op;
    int k, r, c, s, n;
    op = new();
    p = null;
    op.epoch = $urandom_range(15);
    k = model.ready_pool_index(cycle + 1);
    r = $urandom_range(99);
    if (k >= 0 && r < 60) begin
      p = model.pool[k];
      c = p.chan;
      op.pkt = p.first;
      op.chan = c;
      s = fill_slot(c);
      if (op_mode == 7) s = model.slot_open[0] ? 0 : -1;
      if (s >= 0 && (op_mode == 7 || $urandom_range(99) < fill_pct)) begin
        op.code = LOP_GAP_APPEND;
        op.slot = s;
        if (op_mode == 7) begin
          p.lseq = lnext[c];
          lnext[c]++;
        end else begin
          p.lseq = gap_next[s];
          gap_next[s]++;
        end
      end else if (op_mode == 7) begin
        op.code = LOP_FREE_PKT;
      end else if ($urandom_range(99) < hold_pct) begin
        op.code = LOP_HOLD;
      end else if ($urandom_range(99) < dup_pct) begin
        op.code = LOP_FREE_PKT;
      end else begin
        op.code = LOP_APPLY;
        p.lseq  = lnext[c]++;
      end
      model.pool.delete(k);
      return op;
    end
    if (op_mode == 7) return null;
    c = $urandom_range(chan_max);
    if (r < 70) begin
      s = pick_slot(1'b0, -1);
      if (s < 0) return null;
      n = $urandom_range(gap_max, 1);
      gap_next[s] = lnext[c];
      gap_end[s] = lnext[c] + n;
      lnext[c] += n;
      return slot_op(LOP_GAP_OPEN, s, c);
    end
    if (r < 82) begin
      for (int t = 0; t < N_GAP; t++) begin
        if (model.slot_open[t] && gap_next[t] == gap_end[t])
          return slot_op(LOP_GAP_DONE, t, model.slot_chan[t]);
      end
      return null;
    end
    if (r < 94) begin
      if (model.held[c].size() == 0) return null;
      p = model.held[c][$urandom_range(model.held[c].size()-1)];
      op.code = LOP_MOVE_HELD;
      op.pkt = p.first;
      op.chan = c;
      p.lseq = lnext[c]++;
      return op;
    end
    if ($urandom_range(99) < resync_pct) begin
      // resync: cancel the channel's gaps, then free its held packets and
      // its apply queue
      int slots[$];
      void'(model.mapped_on(c, slots));
      foreach (slots[t]) pending.push_back(slot_op(LOP_FREE_GAP, slots[t], c));
      pending.push_back(slot_op(LOP_FREE_HELD, 0, c));
      pending.push_back(slot_op(LOP_FREE_APPLY, 0, c));
    end
    return null;
  endfunction

  // sequencer: picks an op from the model state
  function automatic pb_op pick_op(output pb_pkt p);
    pb_op op;
    int k, r, c, s;
    p = null;
    if (pending.size() > 0) return pending.pop_front();
    if (op_mode == 6 || op_mode == 7) return pick_gap_op(p);
    op = new();
    op.epoch = $urandom_range(15);
    op.slot = $urandom_range(N_GAP - 1);
    k = model.ready_pool_index(cycle + 1);
    r = $urandom_range(99);
    if (op_mode == 3) begin
      // drain: empty the pool, the held lists and the gap lists
      if (k >= 0) begin
        p = model.pool[k];
        op.code = ($urandom_range(99) < drain_free_pct) ? LOP_FREE_PKT : LOP_APPLY;
        op.pkt = p.first;
        op.chan = p.chan;
        model.pool.delete(k);
        return op;
      end
      for (c = 0; c < N_CHAN; c++) begin
        if (model.held[c].size() > 0) begin
          op.chan = c;
          if ($urandom_range(99) >= drain_free_pct) begin
            p = model.held[c][$urandom_range(model.held[c].size()-1)];
            op.code = LOP_MOVE_HELD;
            op.pkt = p.first;
          end else begin
            op.code = LOP_FREE_HELD;
          end
          return op;
        end
      end
      // open gaps are closed or cancelled, and done ones drain by pops
      for (c = 0; c < N_GAP; c++) begin
        if (model.slot_open[c]) begin
          op.code = ($urandom_range(99) < drain_free_pct) ? LOP_FREE_GAP : LOP_GAP_DONE;
          op.slot = c;
          op.chan = model.slot_chan[c];
          return op;
        end
      end
      return null;
    end
    if (op_mode == 4 || op_mode == 5) begin
      if (k < 0) return null;
      p = model.pool[k];
      op.code = (op_mode == 4) ? LOP_APPLY : LOP_HOLD;
      op.pkt = p.first;
      op.chan = p.chan;
      model.pool.delete(k);
      return op;
    end

    // random mix; mode 2 never frees
    if (k >= 0 && r < 60) begin
      p = model.pool[k];
      op.pkt = p.first;
      op.chan = p.chan;
      r = $urandom_range(99);
      s = pick_slot(1'b1, p.chan);
      if (r < hold_pct) op.code = LOP_HOLD;
      else if (r < hold_pct + 45) op.code = LOP_APPLY;
      else if ((r < 85 || op_mode == 2) && s >= 0) op.code = LOP_GAP_APPEND;
      else if (r < 85 || op_mode == 2) op.code = LOP_APPLY;
      else op.code = LOP_FREE_PKT;
      if (op.code == LOP_GAP_APPEND) op.slot = s;
      model.pool.delete(k);
      return op;
    end
    c = $urandom_range(chan_max);
    op.chan = c;
    r = $urandom_range(99);
    if (r < 70 && model.held[c].size() > 0 && $urandom_range(99) >= hold_pct) begin
      p = model.held[c][$urandom_range(model.held[c].size()-1)];
      op.code = LOP_MOVE_HELD;
      op.pkt = p.first;
      return op;
    end
    if (op_mode == 2) return null;
    if (r < 78) op.code = LOP_FREE_HELD;
    else if (r < 84) op.code = LOP_FREE_APPLY;
    else if (r < 88) op.code = LOP_FREE_GAP;
    else if (r < 94) begin
      s = pick_slot(1'b0, -1);
      if (s < 0) return null;
      op.code = LOP_GAP_OPEN;
      op.slot = s;
    end else if (r < 98) begin
      s = pick_slot(1'b1, -1);
      if (s < 0) return null;
      op.code = LOP_GAP_DONE;
      op.slot = s;
      op.chan = model.slot_chan[s];
    end else return null;
    return op;
  endfunction

  // sequencer, decoder and cell consumer in one loop so that a pop and an
  // op of the same edge reach the model in the buffer's order
  pb_op cur_op;
  pb_pkt cur_pkt;
  longint op_cycles_valid;
  longint stale_pops;
  longint op_accepts;
  longint stream_window_cycles;
  longint stream_window_cells;
  bit measure_stream;

  task automatic ctl_agent();
    forever begin
      @(negedge clk);
      dec_pop_valid = 1'b0;
      if (!rst_n || !pb_init_done) begin
        seq_lop_valid = 1'b0;
        cur_op = null;
        dec_cell_ready = 1'b0;
        continue;
      end

      // pop
      if (pb_pop_ready && pb_chan_ready != 0 && $urandom_range(99) < pop_pct) begin
        int c;
        c = $urandom_range(N_CHAN - 1);
        while (!pb_chan_ready[c]) c = (c + 1) % N_CHAN;
        dec_pop_valid = 1'b1;
        dec_pop_chan  = 5'(c);
        model.pop(c);
      end else if (pb_chan_ready != '1 && $urandom_range(99) < 10) begin
        // a pop left over on a channel whose ready fell must not fire
        int c;
        c = $urandom_range(N_CHAN - 1);
        while (pb_chan_ready[c]) c = (c + 1) % N_CHAN;
        dec_pop_valid = 1'b1;
        dec_pop_chan  = 5'(c);
        stale_pops++;
      end

      // op
      if (cur_op == null) seq_lop_valid = 1'b0;
      if (cur_op == null && op_mode != 0) begin
        cur_op = pick_op(cur_pkt);
        if (cur_op != null) begin
          seq_lop_valid = 1'b1;
          seq_lop_code  = cur_op.code;
          seq_lop_pkt   = CW'(cur_op.pkt);
          seq_lop_chan  = 5'(cur_op.chan);
          seq_lop_epoch = 4'(cur_op.epoch);
          seq_lop_slot  = 3'(cur_op.slot);
        end else begin
          seq_lop_valid = 1'b0;
        end
      end
      if (cur_op != null) begin
        op_cycles_valid++;
        if (pb_lop_ready) begin
          model.do_op(cur_op, cur_pkt);
          op_accepts++;
          cur_op = null;
        end
      end

      // cells
      dec_cell_ready = ($urandom_range(99) < ready_pct);
      if (measure_stream && (stream_window_cells > 0 || (pb_cell_valid && dec_cell_ready))) begin
        stream_window_cycles++;
        if (pb_cell_valid && dec_cell_ready) stream_window_cells++;
      end
      if (pb_cell_valid && dec_cell_ready) begin
        model.check_cell(pb_cell_data, pb_cell_first, pb_cell_last, int'(pb_cell_chan), pb_cell_seq,
                         int'(pb_cell_epoch), int'(pb_cell_mcnt));
      end
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_rx_idle();
    rx_en = 3'b000;
    while (rx_busy != 0) @(negedge clk);
    wait_cycles(4);
  endtask

  task automatic check_quiet(string where);
    if (int'(pb_used_cells) != model.used)
      model.fail($sformatf("%s: used %0d, model %0d", where, pb_used_cells, model.used));
    if (pb_watermark !== (model.used >= WATERMARK))
      model.fail($sformatf("%s: watermark %0b with %0d used", where, pb_watermark, model.used));
  endtask

  // empties every list through ops and pops
  task automatic drain(string where);
    int guard;
    wait_rx_idle();
    drain_free_pct = 50;
    op_mode = 3;
    pop_pct = 100;
    guard = 0;
    pending.delete();
    while ((model.pool.size() + model.held_total() + model.gap_total() + model.apply_total() +
            model.expect_q.size() + model.open_slots() + model.live_gaps()) != 0 ||
           cur_op != null) begin
      @(negedge clk);
      guard++;
      if (guard > 200000) $fatal(1, "%s: drain stuck", where);
    end
    wait_cycles(30);
    check_quiet(where);
    if (model.used != 0) model.fail($sformatf("%s: %0d cells left after drain", where, model.used));
  endtask

  // takes every cell, checks they are distinct and that the offers run dry,
  // then returns them as single-cell drop chains
  task automatic take_all(string where);
    bit seen[int];
    int taken[3][$];
    int idle;
    rx_en = 3'b000;
    idle  = 0;
    while (idle < 40) begin
      @(negedge clk);
      take_l = pb_rx_free_valid;
      if (pb_rx_free_valid != 0) idle = 0;
      else idle++;
      for (int i = 0; i < 3; i++) begin
        if (pb_rx_free_valid[i]) begin
          int c;
          c = int'(pb_rx_free_cell[i*CW+:CW]);
          if (seen.exists(c)) model.fail($sformatf("%s: cell %0d handed out twice", where, c));
          seen[c] = 1'b1;
          taken[i].push_back(c);
          model.used++;
        end
      end
    end
    take_l = 3'b000;
    if (seen.num() != BUF_CELLS)
      model.fail($sformatf("%s: %0d distinct cells taken of %0d", where, seen.num(), BUF_CELLS));
    wait_cycles(2);
    check_quiet({where, " full"});
    begin
      while (taken[0].size() + taken[1].size() + taken[2].size() > 0) begin
        @(negedge clk);
        drop_valid_l = 3'b000;
        drop_free_l  = 3'b000;
        if (cycle % 4 == 0) begin
          for (int j = 0; j < 3; j++) begin
            if (taken[j].size() > 0) begin
              int c;
              c = taken[j].pop_front();
              drop_valid_l[j] = 1'b1;
              drop_free_l[j] = 1'b1;
              drop_first_l[j] = CW'(c);
              drop_last_l[j] = CW'(c);
              model.used--;
            end
          end
        end
      end
    end
    @(negedge clk);
    drop_valid_l = 3'b000;
    drop_free_l  = 3'b000;
    wait_cycles(30);
    check_quiet({where, " returned"});
  endtask

  // reset in mid-traffic
  task automatic reset_now(int cycles);
    rx_en = 3'b000;
    rst_n = 1'b0;
    rst_epoch++;
    for (int i = 0; i < 3; i++) clear_rx(i);
    seq_lop_valid = 1'b0;
    dec_pop_valid = 1'b0;
    cur_op = null;
    pending.delete();
    model.reset();
    wait_cycles(cycles);
    rst_n = 1'b1;
    while (!pb_init_done) @(negedge clk);
    while (rx_busy != 0) @(negedge clk);
    if (pb_used_cells != 0) model.fail("used cells not zero after init");
  endtask

  // directed receiver steps on one line, with the write spacing of a receiver
  task automatic line_take(int i, output int cell_id);
    while (!pb_rx_free_valid[i]) @(negedge clk);
    cell_id   = int'(pb_rx_free_cell[i*CW+:CW]);
    take_l[i] = 1'b1;
    model.used++;
    @(negedge clk);
    take_l[i] = 1'b0;
  endtask

  task automatic line_write(int i, int cell_id, bit link, int prev);
    cw_valid_l[i] = 1'b1;
    cw_cell_l[i]  = CW'(cell_id);
    cw_data_l[i]  = random_cell();
    cw_link_l[i]  = link;
    cw_prev_l[i]  = CW'(prev);
    @(negedge clk);
    cw_valid_l[i] = 1'b0;
    cw_link_l[i]  = 1'b0;
    wait_cycles(3);
  endtask

  task automatic line_drop(int i, int cells[$]);
    drop_valid_l[i] = 1'b1;
    drop_free_l[i]  = 1'b1;
    drop_first_l[i] = CW'(cells[0]);
    drop_last_l[i]  = CW'(cells[cells.size()-1]);
    model.used -= cells.size();
    @(negedge clk);
    drop_valid_l[i] = 1'b0;
    drop_free_l[i]  = 1'b0;
    wait_cycles(3);
  endtask

  // writes and drops one-cell packets on line i until its offer is the
  // given cell; the other lines keep their offers, so the cell comes here
  task automatic cycle_to(int i, int target, string where);
    int prev[$];
    int cur[$];
    int guard;
    guard = 0;
    while (1) begin
      while (!pb_rx_free_valid[i]) @(negedge clk);
      if (int'(pb_rx_free_cell[i*CW+:CW]) == target) break;
      guard++;
      if (guard > BUF_CELLS + 16)
        $fatal(1, "%s: cell %0d never offered to line %0d", where, target, i);
      cur.delete();
      cur.push_back(int'(pb_rx_free_cell[i*CW+:CW]));
      take_l[i] = 1'b1;
      model.used++;
      if (prev.size() > 0) begin
        drop_valid_l[i] = 1'b1;
        drop_free_l[i]  = 1'b1;
        drop_first_l[i] = CW'(prev[0]);
        drop_last_l[i]  = CW'(prev[0]);
        model.used--;
      end
      @(negedge clk);
      take_l[i] = 1'b0;
      drop_valid_l[i] = 1'b0;
      drop_free_l[i] = 1'b0;
      cw_valid_l[i] = 1'b1;
      cw_cell_l[i] = CW'(cur[0]);
      cw_data_l[i] = random_cell();
      cw_link_l[i] = 1'b0;
      @(negedge clk);
      cw_valid_l[i] = 1'b0;
      wait_cycles(2);
      prev = cur;
    end
    if (prev.size() > 0) line_drop(i, prev);
  endtask

  // a packet's last cell comes back to the same line as the first cell of a
  // later packet, which is dropped
  task automatic reuse_tail(int i);
    string where;
    int p[$];
    int q[$];
    int taken;
    where = $sformatf("reuse line %0d", i);
    line_take(i, taken);
    p.push_back(taken);
    line_write(i, p[0], 1'b0, 0);
    line_take(i, taken);
    p.push_back(taken);
    line_write(i, p[1], 1'b1, p[0]);
    line_drop(i, p);
    cycle_to(i, p[1], where);
    line_take(i, taken);
    q.push_back(taken);
    if (q[0] != p[1]) model.fail($sformatf("%s: took %0d, not %0d", where, q[0], p[1]));
    line_write(i, q[0], 1'b0, 0);
    line_take(i, taken);
    q.push_back(taken);
    line_write(i, q[1], 1'b1, q[0]);
    line_drop(i, q);
    wait_cycles(30);
    check_quiet(where);
  endtask

  // as above with three cells, a drop after two writes while the third cell
  // is held over, and the next packet's first write ahead of that drop
  task automatic reuse_partial(int i);
    string where;
    int p[$];
    int q[$];
    int r[$];
    int taken;
    where = $sformatf("reuse partial line %0d", i);
    for (int k = 0; k < 3; k++) begin
      line_take(i, taken);
      p.push_back(taken);
      line_write(i, p[k], k > 0, k > 0 ? p[k-1] : 0);
    end
    line_drop(i, p);
    cycle_to(i, p[2], where);
    line_take(i, taken);
    q.push_back(taken);
    if (q[0] != p[2]) model.fail($sformatf("%s: took %0d, not %0d", where, q[0], p[2]));
    line_write(i, q[0], 1'b0, 0);
    line_take(i, taken);
    q.push_back(taken);
    line_write(i, q[1], 1'b1, q[0]);
    line_take(i, taken);
    r.push_back(taken);
    line_write(i, r[0], 1'b0, 0);
    line_drop(i, q);
    line_take(i, taken);
    r.push_back(taken);
    line_write(i, r[1], 1'b1, r[0]);
    line_drop(i, r);
    wait_cycles(30);
    check_quiet(where);
  endtask

  // reset with a chain open on every line, then a dropped chain per line
  task automatic reset_open_chains();
    int open[3][$];
    int p[$];
    int taken;
    for (int i = 0; i < 3; i++) begin
      line_take(i, taken);
      open[i].push_back(taken);
      line_write(i, open[i][0], 1'b0, 0);
      line_take(i, taken);
      open[i].push_back(taken);
      line_write(i, open[i][1], 1'b1, open[i][0]);
    end
    reset_now(3);
    for (int i = 0; i < 3; i++) begin
      p.delete();
      line_take(i, taken);
      p.push_back(taken);
      line_write(i, p[0], 1'b0, 0);
      line_take(i, taken);
      p.push_back(taken);
      line_write(i, p[1], 1'b1, p[0]);
      line_drop(i, p);
    end
    wait_cycles(30);
    check_quiet("reuse reset");
  endtask

  task automatic traffic(int cycles, int mode, int sizes, int gap, int drops, int pops, int ready);
    op_mode = mode;
    size_mode = sizes;
    rx_gap = gap;
    drop_pct = drops;
    pop_pct = pops;
    ready_pct = ready;
    rx_en = 3'b111;
    wait_cycles(cycles);
  endtask

  task automatic measure_rate(string what, int sizes);
    real rate;
    int  guard;
    stream_window_cells = 0;
    stream_window_cycles = 0;
    offer_waits = 0;
    traffic(0, 4, sizes, 8, 0, 0, 100);
    guard = 0;
    while (model.listed_cells() < BUF_CELLS / 2 && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    pop_pct = 100;
    measure_stream = 1'b1;
    while (model.backlog_cells() > 24) @(negedge clk);
    measure_stream = 1'b0;
    rate = real'(stream_window_cells) / real'(stream_window_cycles);
    $display("stream rate, %s, 3 receivers at full rate: %0d cells in %0d cycles = %0.3f per cycle",
             what, stream_window_cells, stream_window_cycles, rate);
    $display("offers: receivers waited %0d cycles for a cell below the watermark", offer_waits);
    if (offer_waits != 0) model.fail("an offer was empty at full receiver rate");
    // the window holds one cycle past the last cell
    if (2 * stream_window_cells + 2 < stream_window_cycles)
      model.fail("stream slower than one cell per 2 cycles");
    drain({"stream ", what});
  endtask

  task automatic measure_gap_rate();
    real rate;
    chan_max = 0;
    stream_window_cells = 0;
    stream_window_cycles = 0;
    pending.push_back(slot_op(LOP_GAP_OPEN, 0, 0));
    traffic(0, 7, 2, 8, 0, 0, 100);
    while (model.gap_cells() < BUF_CELLS / 2) @(negedge clk);
    pop_pct = 100;
    measure_stream = 1'b1;
    while (model.backlog_cells() > 24) @(negedge clk);
    measure_stream = 1'b0;
    rate = real'(stream_window_cells) / real'(stream_window_cycles);
    $display(
        "stream rate, gap list drain, 3 receivers at full rate: %0d cells in %0d cycles = %0.3f per cycle",
        stream_window_cells, stream_window_cycles, rate);
    if (2 * stream_window_cells + 2 < stream_window_cycles)
      model.fail("gap list drain slower than one cell per 2 cycles");
    wait_rx_idle();
    pending.push_back(slot_op(LOP_GAP_DONE, 0, 0));
    drain("gap rate");
    chan_max = N_CHAN - 1;
  endtask

  initial begin
    int seed;
    model = new(BUF_CELLS);
    rst_n = 1'b0;
    cycle = 0;
    rst_epoch = 0;
    rx_en = 3'b000;
    rx_busy = 3'b000;
    rx_offer_lost = 3'b000;
    op_mode = 0;
    pop_pct = 0;
    ready_pct = 100;
    rx_gap = 8;
    drain_free_pct = 50;
    chan_max = N_CHAN - 1;
    hold_pct = 30;
    fill_pct = 70;
    resync_pct = 10;
    gap_max = 4;
    dup_pct = 8;
    foreach (lnext[c]) lnext[c] = 0;
    measure_stream = 1'b0;
    for (int i = 0; i < 3; i++) begin
      clear_rx(i);
      cw_cell_l[i] = '0;
      cw_data_l[i] = '0;
      cw_prev_l[i] = '0;
      desc_chan_l[i] = '0;
      desc_seq_l[i] = '0;
      desc_mcnt_l[i] = '0;
      desc_first_l[i] = '0;
      desc_last_l[i] = '0;
      drop_first_l[i] = '0;
      drop_last_l[i] = '0;
    end
    seq_lop_valid = 1'b0;
    seq_lop_code = '0;
    seq_lop_pkt = '0;
    seq_lop_chan = '0;
    seq_lop_epoch = '0;
    seq_lop_slot = '0;
    dec_pop_valid = 1'b0;
    dec_pop_chan = '0;
    dec_cell_ready = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!pb_init_done) @(negedge clk);
    if (pb_used_cells != 0) model.fail("used cells not zero after init");

    fork
      rx_agent(0);
      rx_agent(1);
      rx_agent(2);
      ctl_agent();
    join_none

    // every cell comes out exactly once after init
    take_all("init");

    // directed: small packets, every op, no backpressure
    traffic(600, 1, 0, 8, 0, 50, 100);
    drain("directed");

    // random traffic with drops and backpressure
    traffic(3000, 1, 1, 8, 10, 60, 70);
    drain("random");

    // long held lists on few channels, unlinked in random order
    chan_max = 2;
    hold_pct = 80;
    traffic(4000, 1, 0, 8, 5, 40, 80);
    drain("held lists");
    hold_pct = 30;

    // stream rate: build a backlog at full receiver rate, then drain it
    // while the receivers keep writing
    measure_rate("large packets", 2);
    measure_rate("one-cell packets", 0);

    // op throughput: hold packets, then move them all with ops back to back
    chan_max = 1;
    traffic(0, 5, 0, 8, 0, 0, 100);
    while (model.held_total() < BUF_CELLS / 8) @(negedge clk);
    wait_rx_idle();
    op_cycles_valid = 0;
    op_accepts = 0;
    drain_free_pct = 0;
    op_mode = 3;
    while (model.pool.size() + model.held_total() != 0) @(negedge clk);
    $display(
        "list ops, MOVE_HELD back to back: %0d accepted in %0d cycles with an op waiting = %0.3f per cycle",
        op_accepts, op_cycles_valid, real'(op_accepts) / real'(op_cycles_valid));
    if (op_accepts != op_cycles_valid) model.fail("MOVE_HELD slower than one per cycle");
    drain("ops");
    chan_max = N_CHAN - 1;
    traffic(0, 5, 0, 8, 0, 0, 100);
    while (model.held_total() < BUF_CELLS / 8) @(negedge clk);
    wait_rx_idle();
    op_cycles_valid = 0;
    op_accepts = 0;
    drain_free_pct = 50;
    op_mode = 3;
    while (model.pool.size() + model.held_total() != 0) @(negedge clk);
    $display(
        "list ops, MOVE_HELD and FREE_HELD mixed: %0d accepted in %0d cycles with an op waiting = %0.3f per cycle",
        op_accepts, op_cycles_valid, real'(op_accepts) / real'(op_cycles_valid));
    drain("ops mixed");

    // gaps in the applied order: fills, drains, two gaps on a channel,
    // resyncs, each channel's applied order checked
    chan_max = 3;
    hold_pct = 15;
    gap_max = 4;
    fill_pct = 70;
    resync_pct = 10;
    traffic(6000, 6, 1, 8, 5, 50, 80);
    drain("gaps");
    resync_pct = 60;
    gap_max = 12;
    traffic(6000, 6, 0, 8, 5, 70, 90);
    drain("gaps and resyncs");

    // resyncs back to back while stream frees and receiver drops keep the
    // free list's splice port busy, so dropped gap lists meet a full queue
    resync_pct = 100;
    gap_max = 3;
    fill_pct = 100;
    hold_pct = 5;
    dup_pct = 60;
    traffic(8000, 6, 0, 8, 60, 100, 100);
    drain("free pressure");
    hold_pct = 15;
    dup_pct = 8;

    // occupancy with gap lists: nothing popped until the watermark
    resync_pct = 0;
    gap_max = 40;
    fill_pct = 90;
    traffic(0, 6, 1, 8, 0, 0, 100);
    while (!pb_watermark || model.gap_cells() == 0) @(negedge clk);
    wait_rx_idle();
    op_mode = 0;
    wait_cycles(10);
    $display("occupancy: %0d cells used, %0d of them in gap lists, watermark %0b", pb_used_cells,
             model.gap_cells(), pb_watermark);
    check_quiet("gap occupancy");
    drain("gap occupancy");
    chan_max = N_CHAN - 1;
    hold_pct = 30;

    // gap drain rate: one channel's backlog held in a gap list, then popped
    measure_gap_rate();

    // exhaustion: nothing freed until the offers run dry, then recover
    rx_offer_lost = 3'b000;
    traffic(0, 2, 1, 8, 0, 0, 100);
    while (rx_offer_lost != 3'b111) @(negedge clk);
    if (!pb_watermark) model.fail("watermark low at exhaustion");
    $display("exhaustion: offers ran dry with %0d cells used", pb_used_cells);
    // starved: frees trickle in while the receivers want every cell
    op_mode = 1;
    pop_pct = 5;
    rx_offer_lost = 3'b000;
    wait_cycles(4000);
    pop_pct = 80;
    wait_cycles(1000);
    drain("exhaustion");

    // starved with every packet applied: single-cell frees meet an empty
    // free list
    rx_offer_lost = 3'b000;
    traffic(0, 4, 0, 8, 0, 0, 100);
    while (rx_offer_lost != 3'b111) @(negedge clk);
    traffic(4000, 4, 1, 8, 20, 40, 60);
    drain("starved");
    take_all("starved");

    // cell reuse on one line: every drop chain counted exactly
    wait_rx_idle();
    op_mode = 0;
    wait_cycles(10);
    if (pb_rx_free_valid != 3'b111) model.fail("reuse: offers not all valid");
    for (int i = 0; i < 3; i++) reuse_tail(i);
    reuse_partial(0);
    reset_open_chains();
    take_all("reuse");

    // reset in mid-traffic, then init and a full leak check
    traffic(700 + $urandom_range(300), 1, 1, 8, 10, 60, 70);
    reset_now(3);
    take_all("after reset");
    traffic(1500, 1, 1, 8, 10, 60, 70);
    drain("after reset");
    take_all("final");

    $display(
        "gaps: %0d lifted, %0d with packets before and after, %0d opened behind another, %0d opened on a slot whose last gap still drains, %0d fills while draining, %0d FREE_GAP while draining, %0d FREE_APPLY of a queue, %0d done gaps dropped, %0d gap pops, %0d packets order-checked",
        model.gaps_lifted, model.gaps_before_after, model.gaps_two_on_chan,
        model.slot_reused_draining, model.fills_while_draining, model.free_gap_draining,
        model.free_apply_nonempty, model.gaps_dropped, model.gap_pops, model.order_checked);
    if (model.gaps_before_after == 0 || model.gaps_two_on_chan == 0 ||
        model.slot_reused_draining == 0 || model.fills_while_draining == 0 ||
        model.free_gap_draining == 0 || model.free_apply_nonempty == 0 ||
        model.gaps_dropped == 0 || model.order_checked == 0)
      model.fail("a gap case was never reached");
    if (model.errors != 0) $fatal(1, "%0d model errors", model.errors);
    if (u_dut.u_aw_pkt_buf_chk.errors != 0)
      $fatal(1, "%0d checker errors", u_dut.u_aw_pkt_buf_chk.errors);
    $display("cells streamed %0d, packets %0d, ops %0d, pops on channels not ready %0d, cycles %0d",
             model.cells_streamed, model.pkts_streamed, model.ops_done, stale_pops, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
