package pb_tb_pkg;

  localparam int N_CHAN = 32;
  localparam int N_GAP = 8;

  localparam bit [2:0] LOP_FREE_PKT = 3'd0;
  localparam bit [2:0] LOP_HOLD = 3'd1;
  localparam bit [2:0] LOP_APPLY = 3'd2;
  localparam bit [2:0] LOP_MOVE_HELD = 3'd3;
  localparam bit [2:0] LOP_FREE_HELD = 3'd4;
  localparam bit [2:0] LOP_FREE_APPLY = 3'd5;
  localparam bit [2:0] LOP_GAP_APPEND = 3'd6;
  localparam bit [2:0] LOP_FREE_GAP = 3'd7;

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
        end
        LOP_MOVE_HELD: begin
          int idx[$];
          idx = held[op.chan].find_first_index(x) with (x.first == op.pkt);
          if (idx.size() == 0) fail($sformatf("MOVE_HELD of %0d not held", op.pkt));
          else held[op.chan].delete(idx[0]);
          p.epoch = op.epoch;
          apply[op.chan].push_back(p);
        end
        LOP_FREE_HELD: begin
          free_pkts(held[op.chan]);
          held[op.chan].delete();
        end
        LOP_FREE_APPLY: begin
          free_pkts(apply[op.chan]);
          apply[op.chan].delete();
        end
        LOP_GAP_APPEND: begin
          p.epoch = op.epoch;
          gap[op.slot].push_back(p);
        end
        default: begin
          free_pkts(gap[op.slot]);
          gap[op.slot].delete();
        end
      endcase
    endfunction

    function void pop(int chan);
      if (apply[chan].size() == 0) begin
        fail($sformatf("pop of channel %0d with an empty apply queue", chan));
        return;
      end
      expect_q.push_back(apply[chan].pop_front());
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
