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

  // one declared gap: its fills in order, its channel, the apply packets
  // queued ahead of it, and whether every fill has come
  class pb_gap;
    pb_pkt pkts[$];
    int chan;
    bit done;
    int ahead;
    int popped;
    bit had_before;
    bit had_after;
  endclass

  // the buffer as the specification describes it: packets on lists, in order
  class pb_model;
    int n_cells;
    pb_pkt pool[$];
    pb_pkt held[N_CHAN][$];
    pb_pkt apply[N_CHAN][$];
    pb_pkt expect_q[$];
    int stream_pos;
    int used;
    int errors;
    longint cells_streamed;
    longint pkts_streamed;
    longint ops_done;
    longint seq_next[N_CHAN];

    // a slot names its gap from GAP_OPEN to GAP_DONE or FREE_GAP; each
    // channel keeps its gaps in open order until they drain
    pb_gap slot_gap[N_GAP];
    pb_gap slot_last[N_GAP];
    bit slot_open[N_GAP];
    int slot_chan[N_GAP];
    pb_gap chan_gaps[N_CHAN][$];
    int last_lseq[N_CHAN];

    // cases reached
    longint gaps_lifted;
    longint gaps_before_after;
    longint gaps_two_on_chan;
    longint fills_while_draining;
    longint free_gap_draining;
    longint free_apply_nonempty;
    longint gaps_dropped;
    longint slot_reused_draining;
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
      expect_q.delete();
      stream_pos = 0;
      used = 0;
      foreach (slot_gap[s]) begin
        slot_gap[s]  = null;
        slot_last[s] = null;
        slot_open[s] = 1'b0;
      end
      foreach (chan_gaps[c]) chan_gaps[c].delete();
      foreach (last_lseq[c]) last_lseq[c] = -1;
    endfunction

    function void fail(string msg);
      errors++;
      $error("model: %s", msg);
    endfunction

    // gaps still holding a list in the buffer
    function int live_gaps();
      int n = 0;
      foreach (chan_gaps[c]) n += chan_gaps[c].size();
      return n;
    endfunction

    function int open_slots();
      int n = 0;
      foreach (slot_open[s]) n += slot_open[s];
      return n;
    endfunction

    function int mapped_on(int chan, output int slots[$]);
      slots.delete();
      foreach (slot_open[s]) if (slot_open[s] && slot_chan[s] == chan) slots.push_back(s);
      return slots.size();
    endfunction

    // the gap whose list the channel drains now, or null
    function pb_gap head_gap(int chan);
      if (chan_gaps[chan].size() == 0) return null;
      if (chan_gaps[chan][0].ahead != 0) return null;
      return chan_gaps[chan][0];
    endfunction

    function bit chan_ready(int chan);
      pb_gap g;
      g = head_gap(chan);
      if (g != null) return g.pkts.size() > 0;
      return apply[chan].size() > 0;
    endfunction

    function void unlist(pb_gap g);
      int idx[$];
      idx = chan_gaps[g.chan].find_first_index(x) with (x == g);
      if (idx.size() != 0) chan_gaps[g.chan].delete(idx[0]);
    endfunction

    // a done gap leaves once its list is drained
    function void try_lift(pb_gap g);
      if (g.done && g.pkts.size() == 0) begin
        if (g.had_before && g.had_after) gaps_before_after++;
        gaps_lifted++;
        unlist(g);
      end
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
      foreach (chan_gaps[c]) foreach (chan_gaps[c][k]) n += chan_gaps[c][k].pkts.size();
      return n;
    endfunction

    function int gap_cells();
      int n = 0;
      foreach (chan_gaps[c])
      foreach (chan_gaps[c][k])
      foreach (chan_gaps[c][k].pkts[j]) n += chan_gaps[c][k].pkts[j].cells.size();
      return n;
    endfunction

    function int listed_cells();
      int n = 0;
      foreach (apply[c]) foreach (apply[c][k]) n += apply[c][k].cells.size();
      return n + gap_cells();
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

    function void note_apply(int chan);
      foreach (chan_gaps[chan][k]) chan_gaps[chan][k].had_after = 1'b1;
    endfunction

    // applies an op that fires at the coming edge
    function void do_op(pb_op op, pb_pkt p);
      pb_gap g;
      ops_done++;
      g = slot_gap[op.slot];
      case (op.code)
        LOP_FREE_PKT: used -= p.cells.size();
        LOP_HOLD: held[op.chan].push_back(p);
        LOP_APPLY: begin
          p.epoch = op.epoch;
          apply[op.chan].push_back(p);
          note_apply(op.chan);
        end
        LOP_MOVE_HELD: begin
          int idx[$];
          idx = held[op.chan].find_first_index(x) with (x.first == op.pkt);
          if (idx.size() == 0) fail($sformatf("MOVE_HELD of %0d not held", op.pkt));
          else held[op.chan].delete(idx[0]);
          p.epoch = op.epoch;
          apply[op.chan].push_back(p);
          note_apply(op.chan);
        end
        LOP_FREE_HELD: begin
          free_pkts(held[op.chan]);
          held[op.chan].delete();
        end
        LOP_FREE_APPLY: begin
          pb_gap gone[$];
          if (apply[op.chan].size() > 0) free_apply_nonempty++;
          free_pkts(apply[op.chan]);
          apply[op.chan].delete();
          // done gaps still holding fills are dropped with the queue
          foreach (chan_gaps[op.chan][k]) begin
            chan_gaps[op.chan][k].ahead = 0;
            if (chan_gaps[op.chan][k].done) gone.push_back(chan_gaps[op.chan][k]);
          end
          foreach (gone[k]) begin
            if (gone[k].pkts.size() > 0) gaps_dropped++;
            free_pkts(gone[k].pkts);
            gone[k].pkts.delete();
            unlist(gone[k]);
          end
        end
        LOP_GAP_APPEND: begin
          if (g == null) fail($sformatf("test bug: append to slot %0d with no gap", op.slot));
          else begin
            if (g.popped > 0) fills_while_draining++;
            p.epoch = op.epoch;
            g.pkts.push_back(p);
          end
        end
        LOP_GAP_OPEN: begin
          if (g != null) fail($sformatf("test bug: slot %0d opened twice", op.slot));
          // the slot's last gap may still wait or drain
          if (slot_last[op.slot] != null) begin
            foreach (chan_gaps[slot_last[op.slot].chan][k]) begin
              if (chan_gaps[slot_last[op.slot].chan][k] == slot_last[op.slot])
                slot_reused_draining++;
            end
          end
          if (chan_gaps[op.chan].size() > 0) gaps_two_on_chan++;
          g = new();
          g.chan = op.chan;
          g.ahead = apply[op.chan].size();
          g.had_before = (apply[op.chan].size() > 0);
          chan_gaps[op.chan].push_back(g);
          slot_gap[op.slot]  = g;
          slot_last[op.slot] = g;
          slot_open[op.slot] = 1'b1;
          slot_chan[op.slot] = op.chan;
        end
        LOP_GAP_DONE: begin
          slot_gap[op.slot]  = null;
          slot_open[op.slot] = 1'b0;
          if (g != null) begin
            g.done = 1'b1;
            try_lift(g);
          end
        end
        default: begin
          slot_gap[op.slot]  = null;
          slot_open[op.slot] = 1'b0;
          if (g != null) begin
            if (g.popped > 0) free_gap_draining++;
            free_pkts(g.pkts);
            g.pkts.delete();
            unlist(g);
          end
        end
      endcase
    endfunction

    // a pop drains the head gap's list, else the apply queue
    function void pop(int chan);
      pb_gap g;
      g = head_gap(chan);
      if (g != null) begin
        if (g.pkts.size() == 0) begin
          fail($sformatf("pop of channel %0d with an empty gap at its head", chan));
          return;
        end
        expect_q.push_back(g.pkts.pop_front());
        g.popped++;
        gap_pops++;
        try_lift(g);
        return;
      end
      if (apply[chan].size() == 0) begin
        fail($sformatf("pop of channel %0d with an empty apply queue", chan));
        return;
      end
      expect_q.push_back(apply[chan].pop_front());
      foreach (chan_gaps[chan][k]) begin
        if (chan_gaps[chan][k].ahead == 0)
          fail($sformatf("apply pop of channel %0d passes gap %0d of its order", chan, k));
        else chan_gaps[chan][k].ahead--;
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
