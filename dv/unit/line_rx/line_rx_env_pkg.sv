package line_rx_env_pkg;
  import line_rx_pkg::*;

  localparam int BUF_CELLS = 64;

  class rx_item;
    rx_wire w;
    rx_result exp;
    kind_t kind;
    longint start_cycle;
    longint end_cycle;
    bit [63:0] end_time;
    bit strict_cells;
  endclass

  class rx_env;
    virtual line_rx_if vif;
    rx_map map;
    rx_gen gen;
    longint cycle;
    bit [63:0] ptp;

    // driver
    rx_item txq[$];
    rx_item cur;
    int beat;
    bit presented;
    int gap_pct;
    int mid_gap_pct;
    rx_item expq[$];

    // buffer model
    int pool[$];
    bit offer_valid;
    int offer_cell;
    int offer_wait;
    int offer_max_delay;
    bit starve;
    longint last_starve;
    bit owned[BUF_CELLS];
    bit written[BUF_CELLS];
    bit [511:0] mem[BUF_CELLS];
    int link[BUF_CELLS];
    int chain[$];
    int recycle_cell[$];
    longint recycle_at[$];
    int recycle_max;

    // statistics
    int n_frames;
    int n_desc;
    int n_drop;
    int n_cells_written;
    int n_takes;
    int cause_cnt[12];
    int n_errors;
    int max_latency;
    int min_latency;
    int n_ends;
    int n_resets;
    int n_tails;
    int n_nocell_free;
    longint first_end;
    longint last_end;

    function new(virtual line_rx_if v, bit with_duplicate);
      vif = v;
      map = new();
      map.randomize_map(with_duplicate);
      gen = new(map);
      gap_pct = 30;
      mid_gap_pct = 0;
      offer_max_delay = 2;
      recycle_max = 40;
      ptp = {$urandom(), $urandom()} >> 4;
      min_latency = 1000;
      last_starve = -1000;
      reset_pool();
    endfunction

    function void fail(string msg);
      n_errors++;
      $error("tb_line_rx: cycle %0d: %s", cycle, msg);
    endfunction

    function void reset_pool();
      pool.delete();
      for (int c = 0; c < BUF_CELLS; c++) begin
        pool.push_back(c);
        owned[c] = 0;
        written[c] = 0;
        link[c] = -1;
      end
      pool.shuffle();
      chain.delete();
      recycle_cell.delete();
      recycle_at.delete();
      offer_valid = 0;
      offer_wait  = 0;
    endfunction

    function int held_cells();
      int n = 0;
      for (int c = 0; c < BUF_CELLS; c++) if (owned[c] && !written[c]) n++;
      return n;
    endfunction

    function void apply_map();
      for (int c = 0; c < N_CHAN; c++) begin
        vif.map_group[32*c+:32] = map.group[c];
        vif.map_port[16*c+:16] = map.port[c];
        vif.map_en[c] = map.en[c];
      end
    endfunction

    // queue one frame with its model verdict
    function rx_item add(rx_wire w, kind_t kind, bit check_kind = 1);
      rx_item it = new();
      it.w = w;
      it.kind = kind;
      it.exp = rx_model::judge(w, map);
      if (check_kind && it.exp.cause != kind_cause(kind)) begin
        fail($sformatf(
             "generator kind %s gives model cause %0d, not %0d",
             kind.name(),
             it.exp.cause,
             kind_cause(
                 kind
             )
             ));
      end
      txq.push_back(it);
      return it;
    endfunction

    function void release_cells(int cells[$], int delay_max);
      foreach (cells[i]) begin
        owned[cells[i]] = 0;
        written[cells[i]] = 0;
        link[cells[i]] = -1;
        recycle_cell.push_back(cells[i]);
        recycle_at.push_back(cycle + $urandom_range(delay_max, 1));
      end
    endfunction

    // walk a chain through the link memory and compare it with the cells written
    function bit walk(int first, int last, int n_expect, ref int cells[$]);
      int c = first;
      cells.delete();
      for (int i = 0; i < 64; i++) begin
        cells.push_back(c);
        if (c == last) break;
        c = link[c];
        if (c < 0) break;
      end
      if (cells[$] != last) begin
        fail($sformatf("chain from %0d does not reach %0d", first, last));
        return 0;
      end
      if (n_expect >= 0 && cells.size() != n_expect) begin
        fail($sformatf("chain of %0d cells, expected %0d", cells.size(), n_expect));
        return 0;
      end
      if (cells.size() != chain.size()) begin
        fail($sformatf("chain of %0d cells, %0d written", cells.size(), chain.size()));
        return 0;
      end
      foreach (cells[i]) begin
        if (cells[i] != chain[i] || !owned[cells[i]] || !written[cells[i]]) begin
          fail($sformatf("chain cell %0d is %0d, written %0d", i, cells[i], chain[i]));
          return 0;
        end
      end
      return 1;
    endfunction

    function void check_result(rx_item it);
      int cells[$];
      int lat = int'(cycle - it.end_cycle) - 1;
      bit starved = (last_starve >= it.start_cycle - 16);
      if (lat > max_latency) max_latency = lat;
      if (lat < min_latency) min_latency = lat;
      if (lat != LATENCY) fail($sformatf("result %0d cycles after the last beat", lat));
      if (vif.desc_valid == vif.drop_valid) fail("frame end without exactly one result");
      n_frames++;
      if (vif.desc_valid) begin
        n_desc++;
        cause_cnt[0]++;
        if (it.exp.cause != C_NONE) begin
          fail($sformatf(
               "descriptor for a frame with cause %0d (kind %s)", it.exp.cause, it.kind.name()));
          return;
        end
        if (vif.desc_chan != 5'(it.exp.chan) || vif.desc_sess != it.exp.sess ||
            vif.desc_seq != it.exp.seq || vif.desc_mcnt != 6'(it.exp.mcnt)) begin
          fail($sformatf(
               "descriptor chan %0d sess %h seq %h mcnt %0d, expected %0d %h %h %0d",
               vif.desc_chan,
               vif.desc_sess,
               vif.desc_seq,
               vif.desc_mcnt,
               it.exp.chan,
               it.exp.sess,
               it.exp.seq,
               it.exp.mcnt
               ));
        end
        if (vif.desc_time != it.end_time) begin
          fail($sformatf("ingress time %0d, expected %0d", vif.desc_time, it.end_time));
        end
        if (!walk(
                vif.desc_first, vif.desc_last, (it.exp.mcnt == 0) ? 1 : (it.exp.mcnt + 1) / 2, cells
            )) begin
          return;
        end
        foreach (cells[i]) begin
          for (int j = 0; j < CELL_BYTES; j++) begin
            int m = CELL_BYTES * i + j;
            byte unsigned e = (m < it.exp.msgs.size()) ? it.exp.msgs[m] : 8'h00;
            if (mem[cells[i]][8*j+:8] != e) begin
              fail($sformatf("cell %0d byte %0d is %h, expected %h", i, j, mem[cells[i]][8*j+:8], e
                   ));
              break;
            end
          end
        end
        chain.delete();
        release_cells(cells, recycle_max);
      end else begin
        n_drop++;
        cause_cnt[vif.drop_cause]++;
        if (vif.drop_cause != 4'(it.exp.cause) &&
            !(it.exp.cause == C_NONE && vif.drop_cause == 4'(C_NO_CELL) && starved &&
              !it.strict_cells)) begin
          fail($sformatf(
               "drop cause %0d, expected %0d (kind %s, %0d beats)",
               vif.drop_cause,
               it.exp.cause,
               it.kind.name(),
               it.w.data.size()
               ));
        end
        if (vif.drop_free) begin
          if (vif.drop_cause == 4'(C_NO_CELL)) n_nocell_free++;
          if (walk(vif.drop_first, vif.drop_last, -1, cells)) begin
            chain.delete();
            release_cells(cells, 3);
          end
        end else if (chain.size() != 0) begin
          fail($sformatf("drop without free leaves %0d written cells", chain.size()));
        end
      end
    endfunction

    function void sample ();
      if (!vif.rst_n) return;

      // free-cell take and cell writes
      if (vif.cw_valid) begin
        int c = vif.cw_cell;
        n_cells_written++;
        if (!owned[c] || written[c]) fail($sformatf("write of cell %0d not held", c));
        written[c] = 1;
        mem[c] = vif.cw_data;
        if (vif.cw_link) begin
          if (chain.size() == 0 || chain[$] != vif.cw_prev) begin
            fail($sformatf(
                 "link from %0d, open chain tail %0d",
                 vif.cw_prev,
                 (chain.size() == 0) ? -1 : chain[$]
                 ));
          end
          link[vif.cw_prev] = c;
        end else if (chain.size() != 0) begin
          fail("first cell of a packet while another packet's cells are open");
        end
        chain.push_back(c);
      end
      if (vif.free_take) begin
        n_takes++;
        if (!offer_valid || vif.free_cell != offer_cell[5:0]) fail("take without an offer");
        else begin
          owned[offer_cell]   = 1;
          written[offer_cell] = 0;
        end
        offer_valid = 0;
        offer_wait  = $urandom_range(offer_max_delay, 0);
      end
      if (held_cells() > 1) fail("more than one cell held outside a packet");

      // results
      if (vif.frame || vif.desc_valid || vif.drop_valid) begin
        if (!vif.frame) fail("result without a frame pulse");
        else if (expq.size() == 0) fail("result with no frame outstanding");
        else check_result(expq.pop_front());
      end

      // beats taken
      if (vif.tvalid && vif.tready) begin
        if (beat == 0) cur.start_cycle = cycle;
        beat++;
        presented = 0;
        if (vif.tlast) begin
          if (n_ends == 0) first_end = cycle;
          last_end = cycle;
          n_ends++;
          cur.end_cycle = cycle;
          cur.end_time  = vif.ptp_time;
          expq.push_back(cur);
          cur = null;
        end
      end
    endfunction

    function void drive();
      ptp += 64'd3;
      vif.ptp_time <= ptp;

      // buffer offer
      for (int i = recycle_at.size() - 1; i >= 0; i--) begin
        if (recycle_at[i] <= cycle) begin
          pool.push_back(recycle_cell[i]);
          recycle_cell.delete(i);
          recycle_at.delete(i);
        end
      end
      if (!offer_valid) begin
        if (starve || pool.size() == 0) last_starve = cycle;
        else if (offer_wait > 0) offer_wait--;
        else begin
          offer_cell  = pool.pop_front();
          offer_valid = 1;
        end
      end
      vif.free_valid <= offer_valid;
      vif.free_cell  <= offer_cell[5:0];

      // stream
      if (cur == null && !presented && txq.size() > 0 && $urandom_range(99, 0) >= gap_pct) begin
        cur  = txq.pop_front();
        beat = 0;
      end
      if (cur != null && (presented || beat == 0 || $urandom_range(99, 0) >= mid_gap_pct)) begin
        vif.tvalid <= 1'b1;
        vif.tdata  <= cur.w.data[beat];
        vif.tkeep  <= cur.w.keep[beat];
        vif.tuser  <= cur.w.user[beat];
        vif.tlast  <= (beat == cur.w.data.size() - 1);
        presented = 1;
      end else begin
        vif.tvalid <= 1'b0;
        vif.tdata  <= {$urandom(), $urandom()};
        vif.tkeep  <= 8'($urandom());
        vif.tlast  <= 1'($urandom());
        vif.tuser  <= 1'($urandom());
      end
    endfunction

    task step();
      @(posedge vif.clk);
      cycle++;
      sample ();
      drive();
    endtask

    // reset in the middle of traffic; the frame on the wire is abandoned or its tail follows
    task reset_now(bit keep_tail);
      rx_item tail;
      int n_held;
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.sys_ready <= 1'b0;
      n_resets++;
      n_held = held_cells();
      if (n_held > 1) fail("more than one unwritten cell at reset");
      foreach (chain[i]) begin
        if (!owned[chain[i]] || !written[chain[i]]) fail("open chain cell not held at reset");
      end
      for (int c = 0; c < BUF_CELLS; c++) begin
        if (owned[c] && written[c] && !(c inside {chain})) begin
          fail($sformatf("cell %0d leaked before reset", c));
        end
      end
      expq.delete();
      if (cur != null) begin
        if (keep_tail && beat > 0) begin
          tail = new();
          tail.w = new();
          tail.kind = K_NONE;
          for (int i = beat; i < cur.w.data.size(); i++) begin
            tail.w.data.push_back(cur.w.data[i]);
            tail.w.keep.push_back(cur.w.keep[i]);
            tail.w.user.push_back(cur.w.user[i]);
          end
          tail.exp = rx_model::judge(tail.w, map);
          n_tails++;
          cur  = tail;
          beat = 0;
        end else if (!keep_tail) begin
          cur = null;
          presented = 0;
        end
      end
      reset_pool();
      vif.free_valid <= 1'b0;
      repeat ($urandom_range(4, 1)) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat ($urandom_range(12, 1)) step();
      vif.sys_ready <= 1'b1;
    endtask

    task drain();
      int idle = 0;
      int guard = 0;
      while (idle < 16) begin
        step();
        guard++;
        if (txq.size() == 0 && cur == null && expq.size() == 0) idle++;
        else idle = 0;
        if (guard > 2000000) begin
          fail("drain did not finish");
          break;
        end
      end
    endtask

    function void final_checks();
      if (chain.size() != 0) fail($sformatf("%0d written cells never reported", chain.size()));
      if (held_cells() > 1) fail($sformatf("%0d cells held at the end", held_cells()));
      for (int c = 0; c < BUF_CELLS; c++) begin
        if (owned[c] && written[c]) fail($sformatf("cell %0d leaked", c));
      end
    endfunction
  endclass
endpackage
