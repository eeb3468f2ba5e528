package pb_tb_pkg;

  localparam int N_CHAN = 32;
  localparam int N_GAP = 8;

  localparam bit [3:0] LOP_FREE_PKT = 4'd0;
  localparam bit [3:0] LOP_HOLD = 4'd1;
  localparam bit [3:0] LOP_APPLY = 4'd2;
  localparam bit [3:0] LOP_MOVE_HELD = 4'd3;
  localparam bit [3:0] LOP_FREE_HELD = 4'd4;
  localparam bit [3:0] LOP_FREE_APPLY = 4'd5;
  localparam bit [3:0] LOP_GAP_APPEND = 4'd6;
  localparam bit [3:0] LOP_FREE_GAP = 4'd7;
  localparam bit [3:0] LOP_GAP_OPEN = 4'd8;
  localparam bit [3:0] LOP_GAP_DONE = 4'd9;

  function automatic int cells_of(int mcnt);
    return (mcnt == 0) ? 1 : (mcnt + 1) / 2;
  endfunction

  function automatic bit [511:0] random_cell();
    bit [511:0] d;
    for (int k = 0; k < 16; k++) d[k*32+:32] = $urandom();
    return d;
  endfunction

  // one packet as a receiver built it
  class pb_pkt;
    int first;
    int cells[$];
    bit [511:0] data[$];
    int chan;
    longint unsigned seq;
    int mcnt;
    int epoch;
    int line;
    longint dcycle;
    int lseq = -1;  // place in the channel's applied order, when the test keeps one
  endclass

  // one list op
  class pb_op;
    bit [3:0] code;
    int pkt;
    int chan;
    int epoch;
    int slot;
  endclass

  // the buffer as the specification describes it: packets on lists, in order
  class pb_model;
    int n_cells;
    pb_pkt pool[$];
    pb_pkt held[N_CHAN][$];
    pb_pkt apply[N_CHAN][$];
    pb_pkt gap[N_GAP][$];
    pb_pkt expect_q[$];
    int stream_pos;
    int used;
    int errors;
    longint cells_streamed;
    longint pkts_streamed;
    longint ops_done;
    longint seq_next[N_CHAN];

    // gap slots: channel, done mark, apply packets ahead, open order per channel
    bit slot_open[N_GAP];
    bit slot_done[N_GAP];
    int slot_chan[N_GAP];
    int slot_ahead[N_GAP];
    int slot_popped[N_GAP];
    bit slot_before[N_GAP];
    bit slot_after[N_GAP];
    int chan_slots[N_CHAN][$];
    int last_lseq[N_CHAN];

    // cases reached
    longint gaps_lifted;
    longint gaps_before_after;
    longint gaps_two_on_chan;
    longint fills_while_draining;
    longint free_gap_draining;
    longint free_apply_nonempty;
    longint gap_pops;
    longint order_checked;

    function new(int n_cells);
      this.n_cells = n_cells;
      reset();
    endfunction

    function void reset();
      pool.delete();
      foreach (held[c]) held[c].delete();
      foreach (apply[c]) apply[c].delete();
      foreach (gap[s]) gap[s].delete();
      expect_q.delete();
      stream_pos = 0;
      used = 0;
      foreach (slot_open[s]) begin
        slot_open[s]   = 1'b0;
        slot_done[s]   = 1'b0;
        slot_ahead[s]  = 0;
        slot_popped[s] = 0;
      end
      foreach (chan_slots[c]) chan_slots[c].delete();
      foreach (last_lseq[c]) last_lseq[c] = -1;
    endfunction

    function int open_slots();
      int n = 0;
      foreach (slot_open[s]) n += slot_open[s];
      return n;
    endfunction

    // the slot whose gap list the channel drains now, or -1
    function int head_slot(int chan);
      if (chan_slots[chan].size() == 0) return -1;
      if (slot_ahead[chan_slots[chan][0]] != 0) return -1;
      return chan_slots[chan][0];
    endfunction

    function bit chan_ready(int chan);
      int s;
      s = head_slot(chan);
      if (s >= 0) return gap[s].size() > 0;
      return apply[chan].size() > 0;
    endfunction

    function void drop_slot(int s);
      int idx[$];
      idx = chan_slots[slot_chan[s]].find_first_index(x) with (x == s);
      if (idx.size() != 0) chan_slots[slot_chan[s]].delete(idx[0]);
      slot_open[s] = 1'b0;
    endfunction

    // a done slot lifts once its list is drained
    function void try_lift(int s);
      if (slot_open[s] && slot_done[s] && gap[s].size() == 0) begin
        if (slot_before[s] && slot_after[s]) gaps_before_after++;
        gaps_lifted++;
        drop_slot(s);
      end
    endfunction

    function void fail(string msg);
      errors++;
      $error("model: %s", msg);
    endfunction

    function int apply_total();
      int n = 0;
      foreach (apply[c]) n += apply[c].size();
      return n;
    endfunction

    function int held_total();
      int n = 0;
      foreach (held[c]) n += held[c].size();
      return n;
    endfunction

    function int gap_total();
      int n = 0;
      foreach (gap[s]) n += gap[s].size();
      return n;
    endfunction

    function int listed_cells();
      int n = 0;
      foreach (apply[c]) foreach (apply[c][k]) n += apply[c][k].cells.size();
      foreach (gap[g]) foreach (gap[g][k]) n += gap[g][k].cells.size();
      return n;
    endfunction

    function int gap_cells();
      int n = 0;
      foreach (gap[g]) foreach (gap[g][k]) n += gap[g][k].cells.size();
      return n;
    endfunction

    function int backlog_cells();
      int n = listed_cells() - stream_pos;
      foreach (expect_q[k]) n += expect_q[k].cells.size();
      return n;
    endfunction

    function void deliver(pb_pkt p);
      pool.push_back(p);
    endfunction

    function void free_pkts(pb_pkt q[$]);
      foreach (q[k]) used -= q[k].cells.size();
    endfunction

    // the first pool packet old enough for an op in the coming cycle
    function int ready_pool_index(longint next_cycle);
      foreach (pool[k]) if (pool[k].dcycle + 2 <= next_cycle) return k;
      return -1;
    endfunction

    // applies an op that fires at the coming edge
    function void do_op(pb_op op, pb_pkt p);
      ops_done++;
      case (op.code)
        LOP_FREE_PKT: used -= p.cells.size();
        LOP_HOLD: held[op.chan].push_back(p);
        LOP_APPLY: begin
          p.epoch = op.epoch;
          apply[op.chan].push_back(p);
          foreach (chan_slots[op.chan][k]) slot_after[chan_slots[op.chan][k]] = 1'b1;
        end
        LOP_MOVE_HELD: begin
          int idx[$];
          idx = held[op.chan].find_first_index(x) with (x.first == op.pkt);
          if (idx.size() == 0) fail($sformatf("MOVE_HELD of %0d not held", op.pkt));
          else held[op.chan].delete(idx[0]);
          p.epoch = op.epoch;
          apply[op.chan].push_back(p);
          foreach (chan_slots[op.chan][k]) slot_after[chan_slots[op.chan][k]] = 1'b1;
        end
        LOP_FREE_HELD: begin
          free_pkts(held[op.chan]);
          held[op.chan].delete();
        end
        LOP_FREE_APPLY: begin
          if (apply[op.chan].size() > 0) free_apply_nonempty++;
          free_pkts(apply[op.chan]);
          apply[op.chan].delete();
          foreach (chan_slots[op.chan][k]) slot_ahead[chan_slots[op.chan][k]] = 0;
        end
        LOP_GAP_APPEND: begin
          if (!slot_open[op.slot] || slot_done[op.slot])
            fail($sformatf(
                 "test bug: append to slot %0d, open %0b done %0b",
                 op.slot,
                 slot_open[op.slot],
                 slot_done[op.slot]
                 ));
          if (slot_popped[op.slot] > 0) fills_while_draining++;
          p.epoch = op.epoch;
          gap[op.slot].push_back(p);
        end
        LOP_GAP_OPEN: begin
          if (slot_open[op.slot]) fail($sformatf("test bug: slot %0d opened twice", op.slot));
          if (chan_slots[op.chan].size() > 0) gaps_two_on_chan++;
          slot_open[op.slot]   = 1'b1;
          slot_done[op.slot]   = 1'b0;
          slot_chan[op.slot]   = op.chan;
          slot_ahead[op.slot]  = apply[op.chan].size();
          slot_popped[op.slot] = 0;
          slot_before[op.slot] = (apply[op.chan].size() > 0);
          slot_after[op.slot]  = 1'b0;
          chan_slots[op.chan].push_back(op.slot);
        end
        LOP_GAP_DONE: begin
          slot_done[op.slot] = 1'b1;
          try_lift(op.slot);
        end
        default: begin
          if (slot_open[op.slot] && slot_popped[op.slot] > 0) free_gap_draining++;
          free_pkts(gap[op.slot]);
          gap[op.slot].delete();
          if (slot_open[op.slot]) drop_slot(op.slot);
        end
      endcase
    endfunction

    // a pop drains the head slot's gap list, else the apply queue
    function void pop(int chan);
      int s;
      s = head_slot(chan);
      if (s >= 0) begin
        if (gap[s].size() == 0) begin
          fail($sformatf("pop of channel %0d with slot %0d at its head and empty", chan, s));
          return;
        end
        expect_q.push_back(gap[s].pop_front());
        slot_popped[s]++;
        gap_pops++;
        try_lift(s);
        return;
      end
      if (apply[chan].size() == 0) begin
        fail($sformatf("pop of channel %0d with an empty apply queue", chan));
        return;
      end
      expect_q.push_back(apply[chan].pop_front());
      foreach (chan_slots[chan][k]) begin
        if (slot_ahead[chan_slots[chan][k]] == 0)
          fail($sformatf("apply pop of channel %0d passes slot %0d", chan, chan_slots[chan][k]));
        else slot_ahead[chan_slots[chan][k]]--;
      end
    endfunction

    // checks one streamed cell against the head popped packet
    function void check_cell(bit [511:0] data, bit first, bit last, int chan, longint unsigned seq,
                             int epoch, int mcnt);
      pb_pkt p;
      int n;
      if (expect_q.size() == 0) begin
        fail("cell streamed with nothing popped");
        return;
      end
      p = expect_q[0];
      n = p.cells.size();
      if (data !== p.data[stream_pos])
        fail($sformatf("packet %0d cell %0d data mismatch", p.first, stream_pos));
      if (first !== (stream_pos == 0))
        fail($sformatf("packet %0d cell %0d first mark %0b", p.first, stream_pos, first));
      if (last !== (stream_pos == n - 1))
        fail($sformatf("packet %0d cell %0d last mark %0b", p.first, stream_pos, last));
      if (chan != p.chan || seq != p.seq || epoch != p.epoch || mcnt != p.mcnt)
        fail($sformatf(
             "packet %0d fields chan %0d seq %0d epoch %0d mcnt %0d, expected %0d %0d %0d %0d",
             p.first,
             chan,
             seq,
             epoch,
             mcnt,
             p.chan,
             p.seq,
             p.epoch,
             p.mcnt
             ));
      cells_streamed++;
      if (stream_pos == n - 1 && p.lseq >= 0) begin
        if (p.lseq <= last_lseq[p.chan])
          fail($sformatf(
               "channel %0d applied order %0d after %0d", p.chan, p.lseq, last_lseq[p.chan]));
        last_lseq[p.chan] = p.lseq;
        order_checked++;
      end
      if (stream_pos == n - 1) begin
        void'(expect_q.pop_front());
        used -= n;
        stream_pos = 0;
        pkts_streamed++;
      end else begin
        stream_pos++;
      end
    endfunction
  endclass

endpackage
