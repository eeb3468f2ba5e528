module tb_line_rx;
  import line_rx_pkg::*;
  import line_rx_env_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  line_rx_if vif (.clk(clk));

  aw_line_rx #(
      .LINE     (0),
      .BUF_CELLS(BUF_CELLS)
  ) dut (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .sys_ready       (vif.sys_ready),
      .seq_rx_room     (1'b1),
      .ptp_time        (vif.ptp_time),
      .s_tdata         (vif.tdata),
      .s_tkeep         (vif.tkeep),
      .s_tlast         (vif.tlast),
      .s_tuser         (vif.tuser),
      .s_tvalid        (vif.tvalid),
      .s_tready        (vif.tready),
      .cfg_map_group   (vif.map_group),
      .cfg_map_port    (vif.map_port),
      .cfg_map_en      (vif.map_en),
      .pb_rx_free_valid(vif.free_valid),
      .pb_rx_free_cell (vif.free_cell),
      .rx_free_take    (vif.free_take),
      .rx_cw_valid     (vif.cw_valid),
      .rx_cw_cell      (vif.cw_cell),
      .rx_cw_data      (vif.cw_data),
      .rx_cw_link      (vif.cw_link),
      .rx_cw_prev      (vif.cw_prev),
      .rx_desc_valid   (vif.desc_valid),
      .rx_desc_chan    (vif.desc_chan),
      .rx_desc_sess    (vif.desc_sess),
      .rx_desc_seq     (vif.desc_seq),
      .rx_desc_mcnt    (vif.desc_mcnt),
      .rx_desc_first   (vif.desc_first),
      .rx_desc_last    (vif.desc_last),
      .rx_desc_time    (vif.desc_time),
      .rx_drop_valid   (vif.drop_valid),
      .rx_drop_cause   (vif.drop_cause),
      .rx_drop_free    (vif.drop_free),
      .rx_drop_first   (vif.drop_first),
      .rx_drop_last    (vif.drop_last),
      .rx_frame        (vif.frame)
  );

  rx_env  env;
  string  test;
  longint watchdog_limit = 3_000_000;

  // cycle watchdog
  initial begin
    repeat (watchdog_limit) @(posedge clk);
    $fatal(1, "tb_line_rx: watchdog expired");
  end

  // every kind alone, tagged and untagged, with a spread of message counts
  task automatic t_causes();
    int counts[] = '{0, 1, 2, 7, 45};
    for (int rep = 0; rep < 3; rep++) begin
      for (int k = 0; k < K_COUNT; k++) begin
        for (int tag = 0; tag < 2; tag++) begin
          foreach (counts[i]) begin
            int n = counts[i];
            if (kind_t'(k) inside {K_MSG_TYPE, K_MSG_LEN, K_MSG_STATUS} && n == 0) n = 1;
            if (kind_t'(k) == K_LONG && n > 44) n = 44;
            void'(env.add(env.gen.build(kind_t'(k), tag[0], n), kind_t'(k)));
          end
        end
      end
    end
  endtask

  // two faults in one frame: the earlier check is reported
  function automatic void overlay(rx_wire w, kind_t k);
    bytes_t b;
    int len, l2;
    len = 8 * (w.data.size() - 1) + rx_model::keep_bytes(w.keep[w.data.size()-1]);
    for (int i = 0; i < len; i++) b.push_back(w.data[i/8][8*(i%8)+:8]);
    l2 = (b[12] == 8'h81 && b[13] == 8'h00) ? 18 : 14;
    case (k)
      K_PAD: begin
        int n = 1 + $urandom_range(6, 0);
        if (l2 == 18 && b.size() + n == 64) n++;
        for (int i = 0; i < n; i++) b.push_back(8'h5a);
      end
      K_TRUNC: void'(b.pop_back());
      K_ETYPE: b[l2-1] = 8'h06;
      K_PROTO: b[l2+9] = 8'd6;
      K_IP_CSUM: b[l2+11] = b[l2+11] ^ 8'h10;
      K_UDP_CSUM: b[l2+27] = b[l2+27] ^ 8'h01;
      default: ;
    endcase
    if (!(k inside {K_MAC, K_KEEP_MID, K_KEEP_LAST})) begin
      w.from_bytes(b);
    end else if (k == K_MAC) begin
      w.user[$urandom_range(w.user.size()-1, 0)] = 1'b1;
    end else if (k == K_KEEP_MID && w.keep.size() > 1) begin
      w.keep[0] = 8'h7f;
    end else begin
      w.keep[w.keep.size()-1] = 8'h02;
    end
  endfunction

  task automatic t_priority();
    kind_t early[] = '{
        K_MAC,
        K_KEEP_MID,
        K_KEEP_LAST,
        K_PAD,
        K_TRUNC,
        K_ETYPE,
        K_PROTO,
        K_IP_CSUM,
        K_UDP_CSUM
    };
    for (int rep = 0; rep < 600; rep++) begin
      kind_t  e = early[$urandom_range(early.size()-1, 0)];
      kind_t  l;
      rx_wire w;
      rx_item it;
      do l = kind_t'($urandom_range(K_COUNT - 1, 1)); while (kind_cause(l) <= kind_cause(e));
      w = env.gen.build(
          l,
          1'($urandom()),
          (l inside {K_MSG_TYPE, K_MSG_LEN, K_MSG_STATUS}) ? $urandom_range(
              45, 1
          ) : $urandom_range(
              45, 0)
      );
      overlay(w, e);
      it = env.add(w, e, 0);
      if (it.exp.cause != kind_cause(e)) begin
        env.fail($sformatf(
                 "overlay %s on %s gives model cause %0d", e.name(), l.name(), it.exp.cause));
      end
    end
  endtask

  // message counts at the limits, and every frame length near both length limits
  task automatic t_lengths();
    int counts[] = '{0, 1, 2, 3, 44, 45, 46};
    foreach (counts[i]) begin
      for (int tag = 0; tag < 2; tag++) begin
        void'(env.add(
            env.gen.build(
                K_NONE, tag[0], counts[i]
            ),
            (counts[i] > 45) ? K_LONG : K_NONE,
            counts[i] <= 44
        ));
      end
    end
    for (int tag = 0; tag < 2; tag++) begin
      int base = tag ? 62 : 58;
      for (int extra = 0; extra <= 12; extra++) begin
        for (int pad = 0; pad <= 3; pad++) begin
          void'(env.add(env.gen.build(K_NONE, tag[0], 0, extra, pad), K_NONE, 0));
          void'(env.add(env.gen.build(K_NONE, tag[0], 0, extra, pad, 0), K_NONE, 0));
        end
      end
      for (int len = 1500; len <= 1526; len++) begin
        int extra = len - base - 32 * 45;
        if (extra >= 0) begin
          void'(env.add(env.gen.build(K_NONE, tag[0], 45, extra), K_NONE, 0));
          void'(env.add(env.gen.build(K_NONE, tag[0], 45, extra, 1), K_NONE, 0));
        end
      end
      for (int len = 50; len <= 70; len++) begin
        rx_wire w = env.gen.build(K_NONE, tag[0], 0);
        bytes_t b;
        for (int i = 0; i < len; i++) begin
          b.push_back((i < 8 * w.data.size()) ? w.data[i/8][8*(i%8)+:8] : 8'h00);
        end
        w.from_bytes(b);
        void'(env.add(w, K_NONE, 0));
      end
    end
  endtask

  // a header-only datagram cut to a total length, with both checksums made again
  function automatic bytes_t datagram(bit tag, int totlen);
    rx_wire w = env.gen.build(K_NONE, tag, 0, 0, 0, 0);
    bytes_t b;
    int l2 = tag ? 18 : 14;
    int ulen = totlen - 20;
    bit [31:0] seed;
    bit [15:0] csum;
    for (int i = 0; i < l2 + totlen; i++) b.push_back(w.data[i/8][8*(i%8)+:8]);
    b[l2+2] = 8'(totlen >> 8);
    b[l2+3] = 8'(totlen);
    b[l2+10] = 8'h00;
    b[l2+11] = 8'h00;
    csum = ~ones_sum(b, l2, 20, 0);
    b[l2+10] = csum[15:8];
    b[l2+11] = csum[7:0];
    b[l2+24] = 8'(ulen >> 8);
    b[l2+25] = 8'(ulen);
    b[l2+26] = 8'h00;
    b[l2+27] = 8'h00;
    seed = 32'(ones_sum(b, l2 + 12, 8, 0)) + 17 + ulen;
    csum = ~ones_sum(b, l2 + 20, ulen, seed);
    if (csum == 16'h0000) csum = 16'hffff;
    b[l2+26] = csum[15:8];
    b[l2+27] = csum[7:0];
    return b;
  endfunction

  // pad a datagram to a frame length; the cause is the specification's
  function automatic void pad_case(bytes_t b, int len, bit zeros, int cause);
    rx_wire w = new();
    rx_item it;
    while (b.size() < len) b.push_back(zeros ? 8'h00 : 8'($urandom()));
    w.from_bytes(b);
    it = env.add(w, K_NONE, 0);
    if (it.exp.cause != cause) begin
      env.fail($sformatf("%0d-byte frame has model cause %0d, not %0d", len, it.exp.cause, cause));
    end
  endfunction

  // minimum-size padding, untagged and tagged, with a byte less and a byte more
  task automatic t_padding();
    for (int rep = 0; rep < 24; rep++) begin
      bit zeros = rep[0];
      for (int tag = 0; tag < 2; tag++) begin
        int padded = tag ? 64 : 60;
        for (int len = padded - 1; len <= padded + 1; len++) begin
          pad_case(datagram(tag[0], 44), len, zeros, (len == padded) ? C_NONE : C_LENGTH);
        end
      end
      pad_case(datagram(1'b0, 44), 64, zeros, C_LENGTH);

      // a short tagged datagram padded to 60 passes the length check and fails the feed header
      for (int len = 59; len <= 61; len++) begin
        pad_case(datagram(1'b1, 40), len, zeros, (len == 60) ? C_HEADER : C_LENGTH);
      end
      pad_case(datagram(1'b1, 40), 64, zeros, C_HEADER);
    end
  endtask

  // back-to-back minimum frames, one every 8 cycles
  task automatic t_b2b(int cycles);
    longint first_cycle, last_cycle;
    int frames_in;
    env.gap_pct = 0;
    env.offer_max_delay = 3;
    env.recycle_max = 60;
    while (env.n_ends < cycles / 8) begin
      while (env.txq.size() < 4) begin
        void'(env.add(env.gen.build(K_NONE, 1'($urandom()), 0), K_NONE));
      end
      env.step();
    end
    frames_in   = env.n_ends;
    first_cycle = env.first_end;
    last_cycle  = env.last_end;
    env.drain();
    $display("tb_line_rx: b2b %0d frames taken in %0d cycles: %0.4f frames per 8 cycles",
             frames_in - 1, last_cycle - first_cycle,
             8.0 * (frames_in - 1) / real'(last_cycle - first_cycle));
    if (last_cycle - first_cycle != 8 * (frames_in - 1)) env.fail("b2b frames not every 8 cycles");
    if (env.n_desc < frames_in) env.fail("b2b frames lost");
  endtask

  // no free cell: starved buffer, mid-packet and at the first cell
  task automatic t_nocell();
    rx_item it;
    env.gap_pct = 0;
    for (int rep = 0; rep < 40; rep++) begin
      int held;
      int n = $urandom_range(45, 0);
      int need = (n == 0) ? 1 : (n + 1) / 2;
      env.drain();
      env.starve = 1;
      repeat (6) env.step();
      held = env.held_cells() + (env.offer_valid ? 1 : 0);
      it = env.add(env.gen.build(K_NONE, 1'($urandom()), n), K_NONE);
      it.strict_cells = 1;
      if (need > held) it.exp.cause = C_NO_CELL;
      // a corrupt frame keeps its own cause
      it = env.add(env.gen.build(K_UDP_CSUM, 1'($urandom()), $urandom_range(45, 0)), K_UDP_CSUM);
      env.drain();
      env.starve = 0;
      repeat (8) env.step();
      void'(env.add(env.gen.build(K_NONE, 1'($urandom()), $urandom_range(45, 0)), K_NONE));
      // a short starvation inside a long packet
      void'(env.add(env.gen.build(K_NONE, 1'($urandom()), 45), K_NONE));
      repeat ($urandom_range(80, 20)) env.step();
      env.starve = 1;
      repeat ($urandom_range(40, 8)) env.step();
      env.starve = 0;
    end
    env.drain();
    if (env.cause_cnt[C_NO_CELL] == 0) env.fail("no NO_CELL drop seen");
  endtask

  // random traffic with random resets in mid-frame
  task automatic t_random(int frames, bit with_resets);
    env.mid_gap_pct = 5;
    for (int i = 0; i < frames; i++) begin
      kind_t k = ($urandom_range(99, 0) < 70) ? K_NONE : kind_t'($urandom_range(K_COUNT - 1, 1));
      int n = $urandom_range(45, 0);
      if ($urandom_range(3, 0) == 0) n = $urandom_range(3, 0);
      if (k inside {K_MSG_TYPE, K_MSG_LEN, K_MSG_STATUS} && n == 0) n = 1;
      void'(env.add(env.gen.build(k, 1'($urandom()), n), k));
      env.gap_pct = ($urandom_range(3, 0) == 0) ? 0 : 30;
      while (env.txq.size() > 2) begin
        env.step();
        if (with_resets && env.cur != null && env.beat > 0 && $urandom_range(2999, 0) == 0) begin
          env.reset_now(1'($urandom()));
        end
        if ($urandom_range(env.starve ? 30 : 3000, 0) == 0) env.starve = ~env.starve;
      end
    end
    env.starve = 0;
    env.drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    env = new(vif, test == "random");
    vif.rst_n = 1'b0;
    vif.sys_ready = 1'b0;
    vif.tvalid = 1'b0;
    vif.tdata = '0;
    vif.tkeep = '0;
    vif.tlast = 1'b0;
    vif.tuser = '0;
    vif.free_valid = 1'b0;
    vif.free_cell = '0;
    vif.ptp_time = '0;
    env.apply_map();
    repeat (3) @(negedge clk);
    vif.rst_n = 1'b1;
    repeat (5) env.step();
    vif.sys_ready <= 1'b1;

    case (test)
      "causes": t_causes();
      "priority": t_priority();
      "lengths": t_lengths();
      "padding": t_padding();
      "b2b": t_b2b(100_000);
      "nocell": t_nocell();
      "reset": t_random(1500, 1);
      default: t_random(1500, 0);
    endcase
    env.drain();
    env.final_checks();

    $display("tb_line_rx: test %s: %0d frames, %0d descriptors, %0d drops, %0d cells written",
             test, env.n_frames, env.n_desc, env.n_drop, env.n_cells_written);
    for (int c = 1; c < 12; c++) begin
      if (env.cause_cnt[c] != 0) $display("tb_line_rx:   cause %0d: %0d", c, env.cause_cnt[c]);
    end
    $display("tb_line_rx: latency %0d..%0d cycles after the last-beat edge", env.min_latency,
             env.max_latency);
    $display(
        "tb_line_rx: %0d resets in mid-frame (%0d with the tail sent), %0d NO_CELL drops freeing cells",
        env.n_resets, env.n_tails, env.n_nocell_free);
    if (test == "reset" && env.n_resets == 0) env.fail("no reset happened");
    if (test == "nocell" && env.n_nocell_free == 0) env.fail("no NO_CELL drop in mid-packet");
    if (env.n_errors != 0 || env.n_frames == 0) begin
      $fatal(1, "tb_line_rx: %0d errors", env.n_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
