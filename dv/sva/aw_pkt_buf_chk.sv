module aw_pkt_buf_chk #(
    parameter int BUF_CELLS = 4096,
    parameter int CELL_W = $clog2(BUF_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic pb_init_done,

    // receivers
    input logic [2:0] pb_rx_free_valid,
    input logic [3*CELL_W-1:0] pb_rx_free_cell,
    input logic [2:0] rx_free_take,
    input logic [2:0] rx_cw_valid,
    input logic [3*CELL_W-1:0] rx_cw_cell,
    input logic [2:0] rx_cw_link,
    input logic [3*CELL_W-1:0] rx_cw_prev,
    input logic [2:0] rx_desc_valid,
    input logic [3*6-1:0] rx_desc_mcnt,
    input logic [3*CELL_W-1:0] rx_desc_first,
    input logic [3*CELL_W-1:0] rx_desc_last,
    input logic [2:0] rx_drop_valid,
    input logic [2:0] rx_drop_free,
    input logic [3*CELL_W-1:0] rx_drop_first,
    input logic [3*CELL_W-1:0] rx_drop_last,

    // list ops
    input logic seq_lop_valid,
    input logic pb_lop_ready,
    input logic [3:0] seq_lop_code,
    input logic [CELL_W-1:0] seq_lop_pkt,
    input logic [4:0] seq_lop_chan,
    input logic [3:0] seq_lop_epoch,
    input logic [2:0] seq_lop_slot,

    // decoder
    input logic [31:0] pb_chan_ready,
    input logic dec_pop_valid,
    input logic pb_pop_ready,
    input logic [4:0] dec_pop_chan,
    input logic pb_cell_valid,
    input logic dec_cell_ready,
    input logic [511:0] pb_cell_data,
    input logic pb_cell_first,
    input logic pb_cell_last,
    input logic [4:0] pb_cell_chan,
    input logic [63:0] pb_cell_seq,
    input logic [3:0] pb_cell_epoch,
    input logic [5:0] pb_cell_mcnt,

    // occupancy
    input logic [CELL_W:0] pb_used_cells,
    input logic pb_watermark,

    // internal: the splice onto the free list
    input logic spl_fire,
    input logic [CELL_W-1:0] spl_head_first,
    input logic [CELL_W:0] spl_cells,
    input logic [2:0] cw_pending,
    input logic op_spl_push,
    input logic op_spl_in_ready,

    // internal: flags kept ahead of the compares they replace
    input logic [31:0] ap_valid_q,
    input logic [31:0] ap_pend_q,
    input logic [31:0] ap_single_q,
    input logic [32*CELL_W-1:0] ap_head_first_q,
    input logic [32*CELL_W-1:0] ap_tail_first_q,
    input logic pop_fire,
    input logic op_mapped,
    input logic [15:0] list_busy,
    input logic c_gap_open,
    input logic [4:0] pb_gap_idle,
    input logic pb_gap_opened,
    input logic c_gap_append,
    input logic c_gap_done,
    input logic wk_valid_q,
    input logic wk_wait_q,
    input logic wk_more_q,
    input logic [CELL_W-1:0] wk_seg_last_q,
    input logic [CELL_W-1:0] wk_cur_q,
    input logic [CELL_W-1:0] wk_addr_q,
    input logic [CELL_W-1:0] wk_chain_last_q,
    input logic wk_chain_end_q,
    input logic wk_seg_end_q,
    input logic [CELL_W-1:0] fl_tail_q,
    input logic wk_emit,
    input logic [2:0] pf_count
);

  localparam logic [3:0] LOP_FREE_PKT = 4'd0;
  localparam logic [3:0] LOP_HOLD = 4'd1;
  localparam logic [3:0] LOP_APPLY = 4'd2;
  localparam logic [3:0] LOP_MOVE_HELD = 4'd3;
  localparam logic [3:0] LOP_FREE_HELD = 4'd4;
  localparam logic [3:0] LOP_FREE_APPLY = 4'd5;
  localparam logic [3:0] LOP_GAP_APPEND = 4'd6;
  localparam logic [3:0] LOP_FREE_GAP = 4'd7;
  localparam logic [3:0] LOP_GAP_OPEN = 4'd8;
  localparam logic [3:0] LOP_GAP_DONE = 4'd9;
  localparam int WATERMARK = BUF_CELLS - BUF_CELLS / 8;

  // where a cid is
  typedef enum logic [2:0] {
    P_FREE,
    P_OPEN,
    P_PKT,
    P_HELD,
    P_APPLY,
    P_GAP,
    P_STREAM,
    P_FREEING
  } place_e;

  place_e place[BUF_CELLS];
  int owner[BUF_CELLS];
  int slink[BUF_CELLS];
  longint desc_cycle[BUF_CELLS];
  int pkt_cells[int][$];
  int held_q[32][$];
  int apply_q[32][$];
  // gaps by a number of their own: fills, channel, done mark and apply
  // packets ahead; a slot names its gap until GAP_DONE or FREE_GAP, and
  // each channel keeps its gaps in open order until they drain
  int gap_q[int][$];
  bit sl_done[int];
  int sl_chan[int];
  int sl_ahead[int];
  int slot_gid[8];
  int chan_slots[32][$];
  int gid_next;
  int stream_q[$];
  int freeing[int][$];
  int place_count[8];
  longint cycle;
  int errors;
  longint flush_until[32];
  int stream_pos;
  int last_write[3];
  int first_write[3][2];

  // free list hand-out: cells the walker has passed to the prefetch queue or
  // the offers and no receiver has taken yet, and cells still on the list
  logic [BUF_CELLS-1:0] emitted_v;
  int emitted_count;
  int listed_count;
  logic [2:0] take_v;
  int take_count;

  function automatic int cells_of(int mcnt);
    return (mcnt == 0) ? 1 : (mcnt + 1) / 2;
  endfunction

  function automatic void move_cell(int cid, place_e from, place_e to, int own, string what);
    if (place[cid] != from) begin
      begin
        errors++;
        $error("aw_pkt_buf_chk: %s: cell %0d is in place %s, expected %s", what, cid,
               place[cid].name(), from.name());
      end
    end
    place_count[place[cid]]--;
    place[cid] = to;
    place_count[to]++;
    owner[cid] = own;
  endfunction

  function automatic void move_pkt(int first, place_e from, place_e to, string what);
    if (!pkt_cells.exists(first)) begin
      begin
        errors++;
        $error("aw_pkt_buf_chk: %s: no delivered packet at cell %0d", what, first);
      end
      return;
    end
    foreach (pkt_cells[first][k]) move_cell(pkt_cells[first][k], from, to, -1, what);
  endfunction

  function automatic void free_list(input int q[$], input place_e from, input string what);
    int cells[$];
    if (q.size() == 0) return;
    foreach (q[k]) begin
      move_pkt(q[k], from, P_FREEING, what);
      cells = {cells, pkt_cells[q[k]]};
      pkt_cells.delete(q[k]);
    end
    freeing[q[0]] = cells;
  endfunction

  function automatic void remove_held(input int c, input int first);
    int idx[$];
    idx = held_q[c].find_first_index(x) with (x == first);
    if (idx.size() == 0) begin
      begin
        errors++;
        $error("aw_pkt_buf_chk: MOVE_HELD: packet %0d is not on held list %0d", first, c);
      end
    end else begin
      held_q[c].delete(idx[0]);
    end
  endfunction

  function automatic int head_slot(int c);
    if (chan_slots[c].size() == 0) return -1;
    if (sl_ahead[chan_slots[c][0]] != 0) return -1;
    return chan_slots[c][0];
  endfunction

  function automatic void drop_slot(int s);
    int idx[$];
    idx = chan_slots[sl_chan[s]].find_first_index(x) with (x == s);
    if (idx.size() != 0) chan_slots[sl_chan[s]].delete(idx[0]);
    gap_q.delete(s);
    sl_done.delete(s);
    sl_chan.delete(s);
    sl_ahead.delete(s);
  endfunction

  function automatic void try_lift(int s);
    if (sl_done[s] && gap_q[s].size() == 0) drop_slot(s);
  endfunction

  function automatic void reset_shadow();
    for (int c = 0; c < BUF_CELLS; c++) begin
      place[c] = P_FREE;
      owner[c] = -1;
      slink[c] = -1;
      desc_cycle[c] = -100;
    end
    foreach (place_count[k]) place_count[k] = 0;
    place_count[P_FREE] = BUF_CELLS;
    pkt_cells.delete();
    freeing.delete();
    foreach (held_q[k]) held_q[k].delete();
    foreach (apply_q[k]) apply_q[k].delete();
    gap_q.delete();
    sl_done.delete();
    sl_chan.delete();
    sl_ahead.delete();
    foreach (slot_gid[k]) slot_gid[k] = -1;
    foreach (chan_slots[k]) chan_slots[k].delete();
    gid_next = 0;
    stream_q.delete();
    stream_pos = 0;
    foreach (flush_until[k]) flush_until[k] = 0;
    for (int i = 0; i < 3; i++) begin
      last_write[i] = -1;
      first_write[i][0] = -1;
      first_write[i][1] = -1;
    end
  endfunction

  initial begin
    errors = 0;
    reset_shadow();
  end

  // shadow update, one edge at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_shadow();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // the walker hands out a cell of the free list, never one in use
      if (wk_emit) begin
        a_emit_free :
        assert (place[int'(wk_cur_q)] == P_FREE)
        else begin
          errors++;
          $error("aw_pkt_buf_chk: walker hands out cell %0d in place %s", wk_cur_q,
                 place[int'(wk_cur_q)].name());
        end
      end

      // occupancy before this edge
      a_used_matches :
      assert (int'(pb_used_cells) == BUF_CELLS - place_count[P_FREE])
      else begin
        errors++;
        $error("aw_pkt_buf_chk: used %0d, shadow holds %0d free cells", pb_used_cells,
               place_count[P_FREE]);
      end

      // channel ready is never stale-high
      for (int c = 0; c < 32; c++) begin
        int hs;
        hs = head_slot(c);
        a_chan_ready_stale :
        assert (!pb_chan_ready[c] || (hs >= 0 ? gap_q[hs].size() > 0 : apply_q[c].size() > 0) ||
                cycle < flush_until[c])
        else begin
          errors++;
          $error("aw_pkt_buf_chk: channel %0d ready with nothing to pop", c);
        end
      end

      // splice onto the free list
      if (spl_fire) begin
        if (!freeing.exists(int'(spl_head_first))) begin
          begin
            errors++;
            $error("aw_pkt_buf_chk: splice of %0d, which is not being freed", spl_head_first);
          end
        end else begin
          a_splice_cells :
          assert (freeing[int'(spl_head_first)].size() == int'(spl_cells))
          else begin
            errors++;
            $error("aw_pkt_buf_chk: splice of %0d counts %0d cells, chain has %0d", spl_head_first,
                   spl_cells, freeing[int'(spl_head_first)].size());
          end
          foreach (freeing[int'(spl_head_first)][k])
          move_cell(freeing[int'(spl_head_first)][k], P_FREEING, P_FREE, -1, "splice");
          freeing.delete(int'(spl_head_first));
        end
      end

      // offers and takes
      for (int i = 0; i < 3; i++) begin
        int cid;
        cid = int'(pb_rx_free_cell[i*CELL_W+:CELL_W]);
        if (pb_rx_free_valid[i]) begin
          a_offer_free :
          assert (place[cid] == P_FREE)
          else begin
            errors++;
            $error("aw_pkt_buf_chk: offer %0d of cell %0d in place %s", i, cid, place[cid].name());
          end
          for (int j = 0; j < i; j++) begin
            a_offer_distinct :
            assert (!(pb_rx_free_valid[j] && (pb_rx_free_cell[j*CELL_W+:CELL_W] == cid[CELL_W-1:0])))
            else begin
              errors++;
              $error("aw_pkt_buf_chk: cell %0d offered twice", cid);
            end
          end
        end
        if (pb_rx_free_valid[i] && rx_free_take[i]) begin
          move_cell(cid, P_FREE, P_OPEN, i, "take");
        end
      end

      // receiver writes, descriptors and drops
      for (int i = 0; i < 3; i++) begin
        if (rx_cw_valid[i]) begin
          int cid;
          cid = int'(rx_cw_cell[i*CELL_W+:CELL_W]);
          a_cw_owner :
          assert (place[cid] == P_OPEN && owner[cid] == i)
          else begin
            errors++;
            $error("aw_pkt_buf_chk: receiver %0d writes cell %0d it does not hold", i, cid);
          end
          if (rx_cw_link[i]) begin
            int prev;
            prev = int'(rx_cw_prev[i*CELL_W+:CELL_W]);
            a_link_owner :
            assert (place[prev] == P_OPEN && owner[prev] == i)
            else begin
              errors++;
              $error("aw_pkt_buf_chk: receiver %0d links from cell %0d it does not hold", i, prev);
            end
            slink[prev] = cid;

            // a link write continues the receiver's own last write
            a_link_follows :
            assert (prev == last_write[i])
            else begin
              errors++;
              $error("aw_pkt_buf_chk: receiver %0d links from cell %0d, last written %0d", i, prev,
                     last_write[i]);
            end
          end else begin
            first_write[i][1] = first_write[i][0];
            first_write[i][0] = cid;
          end
          last_write[i] = cid;
        end

        // the drop count is looked up among the receiver's last two chains
        if (rx_drop_valid[i] && rx_drop_free[i] &&
            (rx_drop_first[i*CELL_W+:CELL_W] != rx_drop_last[i*CELL_W+:CELL_W])) begin
          a_drop_recent :
          assert (int'(rx_drop_first[i*CELL_W+:CELL_W]) == first_write[i][0] ||
                  int'(rx_drop_first[i*CELL_W+:CELL_W]) == first_write[i][1])
          else begin
            errors++;
            $error("aw_pkt_buf_chk: receiver %0d drops chain %0d, not one of its last two", i,
                   rx_drop_first[i*CELL_W+:CELL_W]);
          end
        end
        if (rx_desc_valid[i] || (rx_drop_valid[i] && rx_drop_free[i])) begin
          int first, last, cid, n;
          int cells[$];
          first = rx_desc_valid[i] ? int'(rx_desc_first[i*CELL_W+:CELL_W]) :
              int'(rx_drop_first[i*CELL_W+:CELL_W]);
          last = rx_desc_valid[i] ? int'(rx_desc_last[i*CELL_W+:CELL_W]) :
              int'(rx_drop_last[i*CELL_W+:CELL_W]);
          cid = first;
          n = 0;
          cells.delete();
          while (1) begin
            cells.push_back(cid);
            if (place[cid] != P_OPEN || owner[cid] != i) begin
              begin
                errors++;
                $error("aw_pkt_buf_chk: receiver %0d delivers cell %0d it does not hold", i, cid);
              end
              break;
            end
            if (cid == last) break;
            cid = slink[cid];
            n++;
            if (cid < 0 || n > 64) begin
              begin
                errors++;
                $error("aw_pkt_buf_chk: receiver %0d chain from %0d does not reach %0d", i, first,
                       last);
              end
              break;
            end
          end
          if (rx_desc_valid[i]) begin
            a_desc_cells :
            assert (cells.size() == cells_of(int'(rx_desc_mcnt[i*6+:6])))
            else begin
              errors++;
              $error("aw_pkt_buf_chk: descriptor at %0d has %0d cells for %0d messages", first,
                     cells.size(), rx_desc_mcnt[i*6+:6]);
            end
            foreach (cells[k]) move_cell(cells[k], P_OPEN, P_PKT, -1, "descriptor");
            pkt_cells[first]  = cells;
            desc_cycle[first] = cycle;
          end else begin
            foreach (cells[k]) move_cell(cells[k], P_OPEN, P_FREEING, -1, "drop");
            freeing[first] = cells;
          end
        end
      end

      // pop, ahead of an op in the same cycle
      if (dec_pop_valid && pb_pop_ready && pb_chan_ready[dec_pop_chan]) begin
        a_pop_ready_chan :
        assert (pb_chan_ready[dec_pop_chan])
        else begin
          errors++;
          $error("aw_pkt_buf_chk: pop of channel %0d, which is not ready", dec_pop_chan);
        end
        // the head slot's gap list drains first, else the apply queue
        if (head_slot(dec_pop_chan) >= 0) begin
          int s;
          s = head_slot(dec_pop_chan);
          if (gap_q[s].size() == 0) begin
            errors++;
            $error("aw_pkt_buf_chk: pop of channel %0d with gap slot %0d at its head and empty",
                   dec_pop_chan, s);
          end else begin
            int p;
            p = gap_q[s].pop_front();
            move_pkt(p, P_GAP, P_STREAM, "gap pop");
            stream_q.push_back(p);
            try_lift(s);
          end
        end else if (apply_q[dec_pop_chan].size() == 0) begin
          begin
            errors++;
            $error("aw_pkt_buf_chk: pop of empty channel %0d", dec_pop_chan);
          end
        end else begin
          int p;
          p = apply_q[dec_pop_chan].pop_front();
          move_pkt(p, P_APPLY, P_STREAM, "pop");
          stream_q.push_back(p);
          foreach (chan_slots[dec_pop_chan][k]) begin
            a_pop_behind_gap :
            assert (sl_ahead[chan_slots[dec_pop_chan][k]] > 0)
            else begin
              errors++;
              $error("aw_pkt_buf_chk: apply pop of channel %0d passes gap slot %0d", dec_pop_chan,
                     chan_slots[dec_pop_chan][k]);
            end
            sl_ahead[chan_slots[dec_pop_chan][k]]--;
          end
        end
      end

      // list ops
      if (seq_lop_valid && pb_lop_ready) begin
        int p, c, s;
        p = int'(seq_lop_pkt);
        c = int'(seq_lop_chan);
        s = int'(seq_lop_slot);
        if (seq_lop_code inside {LOP_FREE_PKT, LOP_HOLD, LOP_APPLY, LOP_GAP_APPEND}) begin
          a_desc_before_op :
          assert (cycle >= desc_cycle[p] + 2)
          else begin
            errors++;
            $error("aw_pkt_buf_chk: op on packet %0d less than 2 cycles after its descriptor", p);
          end
        end
        case (seq_lop_code)
          LOP_FREE_PKT: begin
            int q[$];
            q.delete();
            q.push_back(p);
            free_list(q, P_PKT, "FREE_PKT");
          end
          LOP_HOLD: begin
            move_pkt(p, P_PKT, P_HELD, "HOLD");
            held_q[c].push_back(p);
          end
          LOP_APPLY: begin
            move_pkt(p, P_PKT, P_APPLY, "APPLY");
            apply_q[c].push_back(p);
          end
          LOP_MOVE_HELD: begin
            remove_held(c, p);
            move_pkt(p, P_HELD, P_APPLY, "MOVE_HELD");
            apply_q[c].push_back(p);
          end
          LOP_FREE_HELD: begin
            free_list(held_q[c], P_HELD, "FREE_HELD");
            held_q[c].delete();
          end
          LOP_FREE_APPLY: begin
            // the queue empties in the buffer three edges later, with pops held off
            int gone[$];
            free_list(apply_q[c], P_APPLY, "FREE_APPLY");
            apply_q[c].delete();
            // the channel's done gaps go with its queue
            foreach (chan_slots[c][k]) begin
              sl_ahead[chan_slots[c][k]] = 0;
              if (sl_done[chan_slots[c][k]]) gone.push_back(chan_slots[c][k]);
            end
            foreach (gone[k]) begin
              free_list(gap_q[gone[k]], P_GAP, "FREE_APPLY of a gap");
              drop_slot(gone[k]);
            end
            flush_until[c] = cycle + 3;
          end
          LOP_GAP_APPEND: begin
            if (slot_gid[s] >= 0) begin
              move_pkt(p, P_PKT, P_GAP, "GAP_APPEND");
              gap_q[slot_gid[s]].push_back(p);
            end else begin
              int q[$];
              q.push_back(p);
              free_list(q, P_PKT, "GAP_APPEND without a gap");
            end
          end
          LOP_GAP_OPEN: begin
            slot_gid[s] = gid_next;
            gap_q[gid_next] = {};
            sl_done[gid_next] = 1'b0;
            sl_chan[gid_next] = c;
            sl_ahead[gid_next] = apply_q[c].size();
            chan_slots[c].push_back(gid_next);
            gid_next++;
            flush_until[c] = cycle + 3;
          end
          LOP_GAP_DONE: begin
            if (slot_gid[s] >= 0) begin
              sl_done[slot_gid[s]] = 1'b1;
              try_lift(slot_gid[s]);
            end
            slot_gid[s] = -1;
          end
          LOP_FREE_GAP: begin
            if (slot_gid[s] >= 0) begin
              free_list(gap_q[slot_gid[s]], P_GAP, "FREE_GAP");
              flush_until[sl_chan[slot_gid[s]]] = cycle + 3;
              drop_slot(slot_gid[s]);
            end
            slot_gid[s] = -1;
          end
          default: begin
            errors++;
            $error("aw_pkt_buf_chk: list op code %0d is not defined", seq_lop_code);
          end
        endcase
      end

      // stream
      if (pb_cell_valid && dec_cell_ready) begin
        if (stream_q.size() == 0) begin
          begin
            errors++;
            $error("aw_pkt_buf_chk: cell streamed with no packet popped");
          end
        end else begin
          int p, n;
          p = stream_q[0];
          n = pkt_cells[p].size();
          a_cell_first :
          assert (pb_cell_first == (stream_pos == 0))
          else begin
            errors++;
            $error("aw_pkt_buf_chk: first mark wrong at cell %0d of packet %0d", stream_pos, p);
          end
          a_cell_last :
          assert (pb_cell_last == (stream_pos == n - 1))
          else begin
            errors++;
            $error("aw_pkt_buf_chk: last mark wrong at cell %0d of packet %0d", stream_pos, p);
          end
          if (stream_pos == n - 1) begin
            int q[$];
            q.delete();
            void'(stream_q.pop_front());
            q.push_back(p);
            free_list(q, P_STREAM, "stream");
            stream_pos = 0;
          end else begin
            stream_pos++;
          end
        end
      end
    end
  end

  // hand-out shadow, kept apart from the place shadow so that the concurrent
  // assertions below sample it before the edge
  always_comb begin
    take_v = 3'b000;
    take_count = 0;
    for (int i = 0; i < 3; i++) begin
      if (pb_rx_free_valid[i] && rx_free_take[i]) begin
        take_v[i] = 1'b1;
        take_count++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitted_v <= '0;
      emitted_count <= 0;
      listed_count <= BUF_CELLS;
    end else begin
      logic [BUF_CELLS-1:0] next_v;
      next_v = emitted_v;
      if (wk_emit) next_v[wk_cur_q] = 1'b1;
      for (int i = 0; i < 3; i++) begin
        if (take_v[i]) next_v[pb_rx_free_cell[i*CELL_W+:CELL_W]] = 1'b0;
      end
      emitted_v <= next_v;
      emitted_count <= emitted_count + int'(wk_emit) - take_count;
      listed_count <= listed_count - int'(wk_emit) + (spl_fire ? int'(spl_cells) : 0);
    end
  end

  // no cell is handed out twice, every offer is a handed out cell, and no
  // cell is lost between the walker and the offers
  a_emit_once :
  assert property (@(posedge clk) disable iff (!rst_n) wk_emit |-> !emitted_v[wk_cur_q]);

  for (genvar g = 0; g < 3; g++) begin : g_offer
    a_offer_emitted :
    assert property (@(posedge clk) disable iff (!rst_n) pb_rx_free_valid[g] |->
        emitted_v[pb_rx_free_cell[g*CELL_W+:CELL_W]]);
  end

  a_emitted_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      emitted_count == int'(pf_count) + $countones(pb_rx_free_valid));

  // an empty list holds no cell
  a_list_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !wk_valid_q |-> listed_count == 0);

  // stream handshake
  a_cell_held :
  assert property (@(posedge clk) disable iff (!rst_n) pb_cell_valid && !dec_cell_ready |=>
      pb_cell_valid && $stable(
      {pb_cell_data, pb_cell_first, pb_cell_last, pb_cell_chan, pb_cell_seq, pb_cell_epoch, pb_cell_mcnt}
  ));

  // a pop is taken only on a ready channel, the sequencer holds its op
  a_pop_legal :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |->
      dec_pop_valid && pb_pop_ready && pb_chan_ready[dec_pop_chan]);

  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n) seq_lop_valid && !pb_lop_ready |=>
      seq_lop_valid && $stable(
      {seq_lop_code, seq_lop_pkt, seq_lop_chan, seq_lop_epoch, seq_lop_slot}
  ));

  // receiver write rate: one pending write per receiver
  for (genvar g = 0; g < 3; g++) begin : g_rx
    a_cw_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) rx_cw_valid[g] |=> !rx_cw_valid[g] [* 3]);
    a_cw_served :
    assert property (@(posedge clk) disable iff (!rst_n) rx_cw_valid[g] |-> ##[2:4] !cw_pending[g]);
  end

  // init, watermark, op free queue
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) pb_init_done |=> pb_init_done);

  a_watermark :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> pb_watermark == ($past(
      pb_used_cells
  ) >= WATERMARK));

  // a slot opens a gap only while it names none and a gap list is idle, and
  // is filled and closed only while it names one
  a_gap_open_free :
  assert property (@(posedge clk) disable iff (!rst_n) c_gap_open |->
      !op_mapped && (list_busy != '1));

  // gap recovery counts idle lists from these two, so an open must show in
  // the pulse one cycle before the count
  a_gap_idle_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
      pb_gap_idle == 5'($countones(~$past(list_busy))));

  a_gap_opened :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
      pb_gap_opened == $past(c_gap_open));

  a_gap_append_open :
  assert property (@(posedge clk) disable iff (!rst_n) c_gap_append |-> op_mapped);

  a_gap_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) c_gap_done |-> op_mapped);

  a_free_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) op_spl_push |-> op_spl_in_ready);

  // a pop takes its empty test from the single flag, the walker its end
  // test from the segment count
  for (genvar g = 0; g < 32; g++) begin : g_chan
    a_single_flag :
    assert property (@(posedge clk) disable iff (!rst_n) !ap_pend_q[g] |->
        ap_single_q[g] == (ap_valid_q[g] &&
        (ap_head_first_q[g*CELL_W+:CELL_W] == ap_tail_first_q[g*CELL_W+:CELL_W])));
  end

  a_walk_more :
  assert property (@(posedge clk) disable iff (!rst_n) wk_valid_q && !wk_wait_q |->
      wk_more_q == (wk_seg_last_q != fl_tail_q));

  // the walker's registered end tests and its RAM address copy
  a_walk_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wk_chain_end_q == (wk_cur_q == wk_chain_last_q)) &&
      (wk_seg_end_q == (wk_cur_q == wk_seg_last_q)));

  a_walk_addr :
  assert property (@(posedge clk) disable iff (!rst_n) !wk_wait_q |-> (wk_addr_q == wk_cur_q));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pb_rx_free_valid, pb_lop_ready, pb_pop_ready, pb_chan_ready, pb_cell_valid, pb_used_cells}
  ));

endmodule
