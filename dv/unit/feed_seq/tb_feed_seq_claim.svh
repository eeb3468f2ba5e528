  // forged packets of the claim tests, which must never be applied
  packet forged_pkts[$];
  int forged_applied = 0;

  function automatic void put_forged(int line, int chan, bit [31:0] sess, longint unsigned seq,
                                     longint unsigned at);
    packet p;
    p = new(line, chan, sess, seq, at);
    p.pcell = -1;
    forged_pkts.push_back(p);
    sched.add(p);
  endfunction

  // the tests send far fewer packets than the buffer has cells after a
  // forged one, so its cell is never reused while they run
  always @(posedge clk) begin
    if (rst_n && seq_lop_valid && pb_lop_ready &&
        (seq_lop_code == AW_LOP_APPLY || seq_lop_code == AW_LOP_MOVE_HELD)) begin
      foreach (forged_pkts[k]) begin
        if (forged_pkts[k].pcell >= 0 && forged_pkts[k].pcell == int'(seq_lop_pkt)) begin
          forged_applied++;
          $error("forged packet channel %0d seq %0d applied", forged_pkts[k].chan,
                 forged_pkts[k].seq);
        end
      end
    end
  end

  // old session 100 to 199 on both lines, one packet in 16 ns
  task automatic cr_old(int chan, bit [31:0] sess, longint unsigned t);
    for (int k = 0; k < 100; k++) begin
      put(AW_LINE_A, chan, sess, 64'd100 + k, t + 16 * k);
      put(AW_LINE_B, chan, sess, 64'd100 + k, t + 4 + 16 * k);
    end
  endtask

  // a lower packet next to a run (LOW_BREAKS): B loses the last old packets,
  // so its claim at 2 is made off level, and A, level, lost 2 and claims at
  // 3. A forged 1 on B after its 2 moves B's claim down and grows its run, so
  // B's 3 confirms A's claim with that run and the channel resyncs at the
  // forged 1, whose gap is never filled. The forged packet is never applied.
  localparam int CRL_NEW = 300;
  localparam int CRL_REC_AT = 40_000;
  task automatic sc_claim_run_low();
    longint unsigned t;
    longint unsigned new_at;
    t = cycle;
    cr_old(0, 32'h5700, t);
    t = t + 16 * 100;
    for (int k = 0; k < 3; k++) put(AW_LINE_A, 0, 32'h5700, 64'd200 + k, t + 16 * k);
    new_at = t + 1000;
    put(AW_LINE_A, 0, 32'h5701, 64'd3, new_at);
    put(AW_LINE_B, 0, 32'h5701, 64'd2, new_at + 8);
    put_forged(AW_LINE_B, 0, 32'h5701, 64'd1, new_at + 12);
    for (int k = 4; k < 3 + CRL_NEW; k++) put(AW_LINE_A, 0, 32'h5701, k, new_at + 16 * (k - 3));
    for (int k = 3; k < 3 + CRL_NEW; k++) put(AW_LINE_B, 0, 32'h5701, k, new_at + 20 + 16 * (k - 3));
    put(AW_LINE_R, 0, 32'h5701, 64'd2, new_at + CRL_REC_AT);
  endtask

  // a forged start of a run: B lost the last old packets, and a forged 2 lies
  // one below B's first genuine packet, 3, while A lost 3 and claims at 4. The
  // run from 2 reaches A's claim, so the channel resyncs at 2, a sequence that
  // no line delivers, and its gap is never filled. The forged packet itself
  // must never be applied.
  localparam int CRS_NEW = 700;
  task automatic sc_claim_run_start();
    longint unsigned t;
    longint unsigned new_at;
    t = cycle;
    cr_old(0, 32'h5800, t);
    t = t + 16 * 100;
    for (int k = 0; k < 3; k++) put(AW_LINE_A, 0, 32'h5800, 64'd200 + k, t + 16 * k);
    new_at = t + 1000;
    put(AW_LINE_A, 0, 32'h5801, 64'd4, new_at);
    put_forged(AW_LINE_B, 0, 32'h5801, 64'd2, new_at + 4);
    for (int k = 5; k < 4 + CRS_NEW; k++) put(AW_LINE_A, 0, 32'h5801, k, new_at + 16 * (k - 4));
    for (int k = 3; k < 4 + CRS_NEW; k++) put(AW_LINE_B, 0, 32'h5801, k, new_at + 8 + 16 * (k - 3));
  endtask

  // a claim made level by a forged packet (found by the message model): both
  // lines lose 200, A delivers 201, 202 and claims the new session at 3. B,
  // still level while the hole waits, carries a forged 1 of the new session.
  // The hole is declared by the timer, B loses 201 and 202, and its genuine 2
  // grows the forged claim's run. The run reaches A's claim, so B's 3
  // resyncs the channel at the forged 1, and 1 and 2 are requested and never
  // filled. The forged packet is never applied.
  localparam int CFL_NEW = 300;
  localparam int CFL_WAIT = 10_000;
  task automatic sc_claim_forged_level();
    longint unsigned t;
    longint unsigned new_at;
    t = cycle;
    cr_old(0, 32'h5b00, t);
    t = t + 16 * 100;
    put(AW_LINE_A, 0, 32'h5b00, 64'd201, t);
    put(AW_LINE_A, 0, 32'h5b00, 64'd202, t + 16);
    put(AW_LINE_A, 0, 32'h5b01, 64'd3, t + 32);
    put_forged(AW_LINE_B, 0, 32'h5b01, 64'd1, t + 40);
    new_at = t + CFL_WAIT;
    put(AW_LINE_B, 0, 32'h5b01, 64'd2, new_at);
    for (int k = 4; k < 3 + CFL_NEW; k++) put(AW_LINE_A, 0, 32'h5b01, k, new_at + 16 * (k - 3));
    for (int k = 3; k < 3 + CFL_NEW; k++) put(AW_LINE_B, 0, 32'h5b01, k, new_at + 12 + 16 * (k - 3));
  endtask

  // a jump claim keeps its first packet. Channel 0: A jumps to 100,000 and B,
  // 20 packets behind, follows, while a forged far jump lands on A after its
  // tenth jump packet. A's claim must stay at 100,000, so B's copy of it
  // confirms there and every packet is applied. Channel 1: B carries only
  // channel 12, A jumps to 50,000, and a forged far jump 10 us later must not
  // restart the claim, so it is accepted by ageing at 50,000 before the run
  // ends, 26 us after the claim.
  localparam int CJ_LAG = 20;
  localparam int CJ_NEW = 300;
  localparam int CJ_FORGE_AT = 2_000;
  localparam int CJ_RUN = 9_000;
  task automatic sc_claim_jump_keep();
    longint unsigned t;
    longint unsigned new_at;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    cr_old(0, 32'h5900, t);
    cr_old(1, 32'h5910, t + 8);
    new_at = t + 16 * 100;
    for (int k = 0; 16 * k < CJ_RUN; k++) begin
      if (k < CJ_NEW) put(AW_LINE_A, 0, 32'h5900, 64'd100_000 + k, new_at + 16 * k);
      if (k == 10) put_forged(AW_LINE_A, 0, 32'h5900, 64'd200_000_000, new_at + 16 * k + 6);
      if (k >= CJ_LAG && k < CJ_NEW + CJ_LAG)
        put(AW_LINE_B, 0, 32'h5900, 64'd100_000 + k - CJ_LAG, new_at + 4 + 16 * k);
      if (k % 4 == 0) begin
        put(AW_LINE_A, 1, 32'h5910, 64'd50_000 + k / 4, new_at + 8 + 16 * k);
        put(AW_LINE_B, 12, 32'h59c0, 64'd100 + k / 4, new_at + 12 + 16 * k);
      end
      if (16 * k == CJ_FORGE_AT)
        put_forged(AW_LINE_A, 1, 32'h5910, 64'd900_000_000, new_at + 14 + 16 * k);
    end
  endtask

  // an aged claim and forged successors: A moves channels 0 and 1 to a new
  // session at 5,000 and delivers 100 packets of each while B carries only
  // channel 12. Past the line timeout, a forged packet on channel 0 lies
  // exactly at A's next sequence, ahead of A's own copy, and a forged pair on
  // channel 1 lies far below the claim. Both claims may be accepted, at
  // 5,000, but no forged packet may be applied.
  localparam int CA_RUN = 100;
  localparam int CA_FORGE_AT = 8_600;
  localparam int CA_RESUME_AT = 9_000;
  localparam int CA_NEW = 300;
  task automatic sc_claim_aged_next();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    cr_old(0, 32'h5a00, t);
    cr_old(1, 32'h5a10, t + 8);
    t = t + 16 * 100;
    for (int k = 0; k < CA_NEW; k++) begin
      if (k == CA_RUN) begin
        put_forged(AW_LINE_A, 0, 32'h5a01, 64'd5_000 + k, t + 64 * CA_RUN + CA_FORGE_AT);
        put_forged(AW_LINE_A, 1, 32'h5a11, 64'd10, t + 64 * CA_RUN + CA_FORGE_AT + 16);
        put_forged(AW_LINE_A, 1, 32'h5a11, 64'd11, t + 64 * CA_RUN + CA_FORGE_AT + 32);
      end
      if (k < CA_RUN) begin
        put(AW_LINE_A, 0, 32'h5a01, 64'd5_000 + k, t + 64 * k);
        put(AW_LINE_A, 1, 32'h5a11, 64'd5_000 + k, t + 32 + 64 * k);
      end else begin
        put(AW_LINE_A, 0, 32'h5a01, 64'd5_000 + k, t + 64 * CA_RUN + CA_RESUME_AT + 64 * (k - CA_RUN));
        put(AW_LINE_A, 1, 32'h5a11, 64'd5_000 + k,
            t + 64 * CA_RUN + CA_RESUME_AT + 32 + 64 * (k - CA_RUN));
      end
      put(AW_LINE_B, 12, 32'h5ac0, 64'd100 + k, t + 4 + 64 * k);
    end
  endtask


  // applied and declared sequences of the new session, per channel, from the
  // channel's first resync to that session
  bit [31:0] rv_sess[NC];
  bit rv_on[NC];
  bit rv_applied[NC][longint unsigned];
  longint unsigned rv_decl_lo[NC][$];
  longint unsigned rv_decl_hi[NC][$];

  always @(posedge clk) begin
    if (rst_n && dut.arb_lop_valid && dut.rec_lop_ready) begin
      int c;
      c = dut.arb_lop_chan;
      if (dut.arb_lop_code == AW_LOP_RESYNC && dut.arb_lop_sess == rv_sess[c]) rv_on[c] = 1'b1;
      if (rv_on[c] && (dut.arb_lop_code == AW_LOP_APPLY || dut.arb_lop_code == AW_LOP_MOVE_HELD))
        rv_applied[c][dut.arb_lop_seq] = 1'b1;
      if (rv_on[c] && dut.arb_lop_code == AW_LOP_GAP_DECLARE) begin
        rv_decl_lo[c].push_back(dut.arb_lop_seq);
        rv_decl_hi[c].push_back(dut.arb_lop_seq + dut.arb_lop_count - 1);
      end
    end
  end

  // every genuine sequence from lo to hi of the new session was applied or
  // requested, so none was skipped
  function automatic void rv_check_kept(int c, longint unsigned lo, longint unsigned hi);
    int skipped;
    longint unsigned first;
    skipped = 0;
    first = 0;
    for (longint unsigned s = lo; s <= hi; s++) begin
      bit kept;
      kept = rv_applied[c].exists(s);
      foreach (rv_decl_lo[c][k]) if (s >= rv_decl_lo[c][k] && s <= rv_decl_hi[c][k]) kept = 1'b1;
      if (!kept) begin
        if (skipped == 0) first = s;
        skipped++;
      end
    end
    $display("channel %0d: %0d of sequences %0d to %0d skipped, first %0d, forged applied %0d", c,
             skipped, lo, hi, first, forged_applied);
    if (skipped != 0)
      tb_fail($sformatf("channel %0d: %0d genuine packets neither applied nor requested", c,
                        skipped));
    if (forged_applied != 0) tb_fail("a forged packet was applied");
  endfunction

  // each line sends its packets in time order, ties kept in call order
  function automatic void rv_sort();
    foreach (sched.q[l]) begin
      for (int j = 1; j < sched.q[l].size(); j++) begin
        packet p;
        int k;
        p = sched.q[l][j];
        k = j - 1;
        while (k >= 0 && sched.q[l][k].at > p.at) begin
          sched.q[l][k+1] = sched.q[l][k];
          k--;
        end
        sched.q[l][k+1] = p;
      end
    end
  endfunction

  // old session 100 to 199 on both lines, feed B four cycles behind, with
  // the listed sequences left out of one line
  task automatic rv_old(int chan, bit [31:0] sess, longint unsigned t, longint unsigned lose_a,
                        longint unsigned lose_b);
    for (int k = 0; k < 100; k++) begin
      if (100 + k != lose_a) put(AW_LINE_A, chan, sess, 64'd100 + k, t + 16 * k);
      if (100 + k != lose_b) put(AW_LINE_B, chan, sess, 64'd100 + k, t + 4 + 16 * k);
    end
  endtask

  // RV4-1a: reordering alone. A delivers 2 before 1, B delivers 1 and 2 two
  // packets later. Both lines delivered 1, so it must not be skipped.
  localparam int RV_NEW = 300;
  task automatic sc_rv4_reorder();
    longint unsigned t;
    rv_sess[0] = 32'h6101;
    t = cycle;
    rv_old(0, 32'h6100, t, 0, 0);
    t = t + 16 * 100 + 200;
    put(AW_LINE_A, 0, 32'h6101, 64'd2, t);
    put(AW_LINE_A, 0, 32'h6101, 64'd1, t + 16);
    for (int k = 3; k <= RV_NEW; k++) put(AW_LINE_A, 0, 32'h6101, k, t + 16 * (k - 1));
    for (int k = 1; k <= RV_NEW; k++) put(AW_LINE_B, 0, 32'h6101, k, t + 36 + 16 * k);
    rv_sort();
  endtask

  // RV4-1b: a forged 300 of the new session on A ahead of its 1, B one
  // packet behind A
  task automatic sc_rv4_forged_high();
    longint unsigned t;
    rv_sess[0] = 32'h6201;
    t = cycle;
    rv_old(0, 32'h6200, t, 0, 0);
    t = t + 16 * 100 + 200;
    put_forged(AW_LINE_A, 0, 32'h6201, 64'd300, t);
    for (int k = 1; k <= RV_NEW + 50; k++) put(AW_LINE_A, 0, 32'h6201, k, t + 16 * k);
    for (int k = 1; k <= RV_NEW + 50; k++) put(AW_LINE_B, 0, 32'h6201, k, t + 24 + 16 * k);
    rv_sort();
  endtask

  // RV4-2: a forged packet of a third session between A's 1 and 2 moves A's
  // claim up, and B lost 1
  task automatic sc_rv4_third_sess();
    longint unsigned t;
    rv_sess[0] = 32'h6301;
    t = cycle;
    rv_old(0, 32'h6300, t, 0, 0);
    t = t + 16 * 100 + 200;
    put(AW_LINE_A, 0, 32'h6301, 64'd1, t);
    put_forged(AW_LINE_A, 0, 32'h63ff, 64'd7, t + 8);
    for (int k = 2; k <= RV_NEW; k++) put(AW_LINE_A, 0, 32'h6301, k, t + 16 * k);
    for (int k = 2; k <= RV_NEW; k++) put(AW_LINE_B, 0, 32'h6301, k, t + 40 + 16 * k);
    rv_sort();
  endtask

  // RV4-3: a late old packet clears its line's claim. B lost 1 and claims at
  // 2. A lost 199 at first, delivers 1, then its reordered 199, then 2.
  task automatic sc_rv4_late_old();
    longint unsigned t;
    rv_sess[0] = 32'h6401;
    t = cycle;
    rv_old(0, 32'h6400, t, 199, 0);
    t = t + 16 * 100 + 200;
    for (int k = 2; k <= RV_NEW; k++) put(AW_LINE_B, 0, 32'h6401, k, t + 16 * k);
    put(AW_LINE_A, 0, 32'h6401, 64'd1, t + 60);
    put(AW_LINE_A, 0, 32'h6400, 64'd199, t + 76);
    for (int k = 2; k <= RV_NEW; k++) put(AW_LINE_A, 0, 32'h6401, k, t + 76 + 16 * k);
    rv_sort();
  endtask

  // RV4-4: the first copy does not win. B leads with 1, 2 and so on. On
  // channel 0 A lags and carries a forged 1 in place of its own, and on
  // channel 1 a forged 5 ahead of its own 1.
  task automatic sc_rv4_first_copy();
    longint unsigned t;
    rv_sess[0] = 32'h6501;
    rv_sess[1] = 32'h6511;
    t = cycle;
    rv_old(0, 32'h6500, t, 0, 0);
    rv_old(1, 32'h6510, t + 8, 0, 0);
    t = t + 16 * 100 + 200;
    for (int k = 1; k <= RV_NEW; k++) begin
      put(AW_LINE_B, 0, 32'h6501, k, t + 16 * k);
      put(AW_LINE_B, 1, 32'h6511, k, t + 8 + 16 * k);
    end
    put_forged(AW_LINE_A, 0, 32'h6501, 64'd1, t + 100);
    for (int k = 2; k <= RV_NEW; k++) put(AW_LINE_A, 0, 32'h6501, k, t + 100 + 16 * k);
    put_forged(AW_LINE_A, 1, 32'h6511, 64'd5, t + 108);
    for (int k = 1; k <= RV_NEW; k++) put(AW_LINE_A, 1, 32'h6511, k, t + 124 + 16 * k);
    rv_sort();
  endtask

  // RV4-5: a forged pair far above an aged claim. A moves to a new session
  // at 1 and delivers 100 packets while B carries only channel 12. Past the
  // line timeout a forged pair at 1,000,000 arrives, then A's own packets.
  task automatic sc_rv4_aged_pair();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    rv_sess[0] = 32'h6601;
    t = cycle;
    cr_old(0, 32'h6600, t);
    t = t + 16 * 100;
    for (int k = 0; k < RV_NEW; k++) begin
      if (k == CA_RUN) begin
        put_forged(AW_LINE_A, 0, 32'h6601, 64'd1_000_000, t + 64 * CA_RUN + CA_FORGE_AT);
        put_forged(AW_LINE_A, 0, 32'h6601, 64'd1_000_001, t + 64 * CA_RUN + CA_FORGE_AT + 16);
      end
      if (k < CA_RUN) put(AW_LINE_A, 0, 32'h6601, 64'd1 + k, t + 64 * k);
      else put(AW_LINE_A, 0, 32'h6601, 64'd1 + k, t + 64 * CA_RUN + CA_RESUME_AT + 64 * (k - CA_RUN));
      put(AW_LINE_B, 12, 32'h66c0, 64'd100 + k, t + 4 + 64 * k);
    end
    rv_sort();
  endtask

  // RV4-6: the stated given-up packets. A leads and lost 1, B delivers 1
  // one packet later while level.
  task automatic sc_rv4_lead_lost();
    longint unsigned t;
    rv_sess[0] = 32'h6701;
    t = cycle;
    rv_old(0, 32'h6700, t, 0, 0);
    t = t + 16 * 100 + 200;
    for (int k = 2; k <= RV_NEW; k++) put(AW_LINE_A, 0, 32'h6701, k, t + 16 * k);
    for (int k = 1; k <= RV_NEW; k++) put(AW_LINE_B, 0, 32'h6701, k, t + 24 + 16 * k);
    rv_sort();
  endtask

  // RV4-7: B lost 199, so its claim at 1 is made off level, and A lost 1 to
  // 2,100 and claims at 2,101 while leading B by 100 packets. B's run of
  // 2,100 must reach A's claim.
  localparam int RV_RUN_LOST = 2_100;
  localparam int RV_RUN_NEW = 2_300;
  task automatic sc_rv4_run_cap();
    longint unsigned t;
    rv_sess[0] = 32'h6801;
    t = cycle;
    rv_old(0, 32'h6800, t, 0, 199);
    t = t + 16 * 100 + 200;
    for (int k = RV_RUN_LOST + 1; k <= RV_RUN_NEW; k++) put(AW_LINE_A, 0, 32'h6801, k, t + 16 * k - 1600);
    for (int k = 1; k <= RV_RUN_NEW; k++) put(AW_LINE_B, 0, 32'h6801, k, t + 16 * k);
    rv_sort();
  endtask

  // RV4-8: a claim on a line that stops carrying the channel. On channel 0 A
  // carries a forged far jump of the old session, on channel 1 a forged
  // packet of another session, and then A carries only channel 12 while B
  // goes on. The claims must not hold the channel as gapped for more than
  // the line timeout past A's last packet of the channel.
  localparam int RV_SILENT_N = 1_500;
  task automatic sc_rv4_silent();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    cr_old(0, 32'h6900, t);
    cr_old(1, 32'h6910, t + 8);
    t = t + 16 * 100;
    put_forged(AW_LINE_A, 0, 32'h6900, 64'd1_000_000, t);
    put_forged(AW_LINE_A, 1, 32'h69ff, 64'd50, t + 8);
    for (int k = 0; k < RV_SILENT_N; k++) begin
      put(AW_LINE_B, 0, 32'h6900, 64'd200 + k, t + 20 + 16 * k);
      if (k % 2 == 0) put(AW_LINE_B, 1, 32'h6910, 64'd200 + k / 2, t + 28 + 16 * k);
      if (k % 4 == 0) put(AW_LINE_A, 12, 32'h69c0, 64'd100 + k / 4, t + 24 + 16 * k);
    end
    rv_sort();
  endtask

  function automatic void rv_check_silent();
    $display("last claim codes %0d %0d, applied up to %0d %0d", last_claim_code[0],
             last_claim_code[1], stub.next_apply[0], stub.next_apply[1]);
    if (last_claim_code[0] != AW_HEV_CLAIM_CLEAR || last_claim_code[1] != AW_HEV_CLAIM_CLEAR)
      tb_fail("a claim of a line that stopped carrying its channel still holds it as gapped");
    if (stub.next_apply[0] != 200 + RV_SILENT_N || stub.next_apply[1] != 200 + RV_SILENT_N / 2)
      tb_fail("expected every packet of feed B applied");
    if (forged_applied != 0) tb_fail("a forged packet was applied");
  endfunction

  // RV4-9: the first request of a gap declared by ptp_time on each of 8
  // channels at once. Only A carries them, and it loses 150 on every one, so
  // every hole is declared once ptp_time passes its reveal plus GAP_TIMER
  // plus 1,040 ns. No walk of these channels is queued then, so each first
  // request must start within the stated bound of that cycle, plus the
  // frames that end on m_rtx meanwhile.
  localparam int RV_DUE_CHANS = 8;
  localparam longint unsigned RV_DUE_SCAN_NS = 64'd1_040;
  localparam longint unsigned RV_DUE_CYCLES = 64'd49;
  localparam longint unsigned RV_FRAME_CYCLES = 64'd9;
  longint unsigned rv_pass[RV_DUE_CHANS];
  longint unsigned rv_start[RV_DUE_CHANS];
  bit [RV_DUE_CHANS-1:0] rv_due_seen;
  bit [RV_DUE_CHANS-1:0] rv_passed;
  bit [RV_DUE_CHANS-1:0] rv_started;
  longint unsigned rv_pass_time[RV_DUE_CHANS];
  longint unsigned rv_frame_end[$];
  int rv_frames = 0;
  bit rv_in_frame = 1'b0;

  always @(posedge clk) begin
    if (rst_n && test_name == "claim_rv4_due" && model != null) begin
      for (int c = 0; c < RV_DUE_CHANS; c++) begin
        if (!rv_due_seen[c] && model.ch[c].holes.size() > 0) begin
          rv_due_seen[c] = 1'b1;
          rv_pass_time[c] = model.ch[c].holes[0].t + cfg_gap_timer + RV_DUE_SCAN_NS;
        end
        if (rv_due_seen[c] && !rv_passed[c] && ptp_time > rv_pass_time[c]) begin
          rv_passed[c] = 1'b1;
          rv_pass[c] = cycle;
        end
      end
      if (m_rtx_tvalid) begin
        if (!rv_in_frame) begin
          rv_frames++;
          if (dut.u_rec.u_rtx.frame_chan_q < RV_DUE_CHANS &&
              !rv_started[dut.u_rec.u_rtx.frame_chan_q]) begin
            rv_started[dut.u_rec.u_rtx.frame_chan_q] = 1'b1;
            rv_start[dut.u_rec.u_rtx.frame_chan_q] = cycle;
          end
        end
        rv_in_frame = !m_rtx_tlast;
        if (m_rtx_tlast) rv_frame_end.push_back(cycle);
      end
    end
  end

  task automatic sc_rv4_due();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < 100; k++) begin
      for (int c = 0; c < RV_DUE_CHANS; c++) begin
        if (100 + k != 150) put(AW_LINE_A, c, 32'h6a00 + c, 64'd100 + k, t + 96 * k + 12 * c);
      end
      put(AW_LINE_B, 12, 32'h6ac0, 64'd100 + k, t + 4 + 96 * k);
    end
    for (int k = 100; k < 200; k++) put(AW_LINE_B, 12, 32'h6ac0, 64'd100 + k, t + 4 + 96 * k);
    rv_sort();
  endtask

  function automatic void rv_check_due();
    longint unsigned worst;
    $display("holes seen %0d, request frames %0d, declared %0d", $countones(rv_due_seen),
             rv_frames, stub.declared);
    if (rv_due_seen != '1 || rv_passed != '1 || rv_started != '1 || rv_frames != RV_DUE_CHANS ||
        stub.declared != RV_DUE_CHANS) begin
      tb_fail("expected a declaration and a first request for each of the 8 holes");
      return;
    end
    worst = 0;
    for (int c = 0; c < RV_DUE_CHANS; c++) begin
      longint unsigned ahead;
      longint unsigned wait_cycles;
      if (rv_start[c] < rv_pass[c]) begin
        tb_fail($sformatf("channel %0d: the first request started before its scan time", c));
        continue;
      end
      ahead = 0;
      foreach (rv_frame_end[k])
      if (rv_frame_end[k] >= rv_pass[c] && rv_frame_end[k] < rv_start[c]) ahead++;
      wait_cycles = rv_start[c] - rv_pass[c];
      $display("channel %0d: first request %0d cycles after the scan time, %0d frames ahead", c,
               wait_cycles, ahead);
      if (wait_cycles > RV_DUE_CYCLES + RV_FRAME_CYCLES * ahead)
        tb_fail($sformatf("channel %0d: first request %0d cycles after the scan time", c,
                          wait_cycles));
      else if (wait_cycles > worst + RV_FRAME_CYCLES * ahead)
        worst = wait_cycles - RV_FRAME_CYCLES * ahead;
    end
    $display("first requests at most %0d cycles after the scan time, less 9 per frame ahead",
             worst);
  endfunction

  // RV5-1: a forged lower packet next to the confirming line's run. A lost
  // n100 and claims at 101 while level, B lost the last old packet and
  // claims at 100. A forged 90 on B becomes the lowest packet of B's claim,
  // so B's 101 confirms through B's run and the channel resyncs at the
  // forged 90. 90 to 99 are requested and never filled, and 100 on are kept.
  localparam int RV5_N = 300;
  task automatic sc_rv5_move_run();
    longint unsigned t;
    rv_sess[0] = 32'h7101;
    t = cycle;
    rv_old(0, 32'h7100, t, 0, 199);
    t = t + 16 * 100 + 200;
    for (int k = 101; k <= 100 + RV5_N; k++) put(AW_LINE_A, 0, 32'h7101, k, t + 16 * (k - 101));
    put(AW_LINE_B, 0, 32'h7101, 64'd100, t + 8);
    put_forged(AW_LINE_B, 0, 32'h7101, 64'd90, t + 12);
    for (int k = 101; k <= 100 + RV5_N; k++) put(AW_LINE_B, 0, 32'h7101, k, t + 24 + 16 * (k - 101));
    rv_sort();
  endtask

  // RV5-2: A delivers n5 to n8, then n1 to n4 and n9 on, so its claim moves
  // from 5 to 4 and keeps 1 as its lowest packet. A forged 6 on B, ahead of
  // B's own packets, confirms that claim inside A's run, so it must be
  // dropped and 6 recovered from B's own copy. The channel resyncs at 1 and
  // declares the hole below the forged 6 at once.
  task automatic sc_rv5_move_copy();
    longint unsigned t;
    rv_sess[0] = 32'h7201;
    t = cycle;
    rv_old(0, 32'h7200, t, 0, 0);
    t = t + 16 * 100 + 200;
    for (int k = 5; k <= 8; k++) put(AW_LINE_A, 0, 32'h7201, k, t + 16 * (k - 5));
    for (int k = 1; k <= 4; k++) put(AW_LINE_A, 0, 32'h7201, k, t + 64 + 16 * (k - 1));
    for (int k = 9; k <= RV5_N; k++) put(AW_LINE_A, 0, 32'h7201, k, t + 128 + 16 * (k - 9));
    put_forged(AW_LINE_B, 0, 32'h7201, 64'd6, t + 120);
    for (int k = 1; k <= RV5_N; k++) put(AW_LINE_B, 0, 32'h7201, k, t + 120 + 16 * k);
    rv_sort();
  endtask

  // RV5-3: A is down. A forged packet of session Z on B is contradicted by
  // B's next old packet, and the venue changes to N 5 us later, well within
  // the line timeout. B's n1 must replace the contradicted claim at once, so
  // the claim is accepted at 1 by the successor count.
  task automatic sc_rv5_quiet_block();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    rv_sess[0] = 32'h7301;
    t = cycle;
    for (int k = 0; k < 100; k++) put(AW_LINE_B, 0, 32'h7300, 64'd100 + k, t + 16 * k);
    put_forged(AW_LINE_B, 0, 32'h73ff, 64'd7, t + 16 * 60 + 8);
    t = t + 16 * 100 + 2_000;
    for (int k = 1; k <= RV5_N; k++) put(AW_LINE_B, 0, 32'h7301, k, t + 16 * k);
    rv_sort();
  endtask

  // RV5-4: a forged jump on B at 1,250 is contradicted by B's next packet,
  // and the stream runs on past it to 2,250. A then carries only channel 12,
  // and B jumps to 4,250. The claim at 1,250 must not count again, so the
  // jump is accepted by ageing at 4,250 and E never moves down.
  localparam int RV5_JUMP_OLD = 2_150;
  localparam longint unsigned RV5_JUMP_AT = 64'd4_250;
  localparam int RV5_JUMP_N = 800;
  task automatic sc_rv5_stale_jump();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    rv_sess[0] = 32'h7400;
    t = cycle;
    for (int k = 0; k < RV5_JUMP_OLD; k++) begin
      put(AW_LINE_A, 0, 32'h7400, 64'd100 + k, t + 16 * k);
      put(AW_LINE_B, 0, 32'h7400, 64'd100 + k, t + 4 + 16 * k);
    end
    put_forged(AW_LINE_B, 0, 32'h7400, 64'd1_250, t + 4 + 16 * 50 + 8);
    t = t + 16 * RV5_JUMP_OLD;
    for (int k = 0; k < RV5_JUMP_N; k++) begin
      put(AW_LINE_B, 0, 32'h7400, RV5_JUMP_AT + k, t + 4 + 16 * k);
      if (k % 4 == 0) put(AW_LINE_A, 12, 32'h74c0, 64'd100 + k / 4, t + 16 * k);
    end
    rv_sort();
  endtask

  // RV5-5: a forged n3 on B while B is level, contradicted by B's next old
  // packet. At the change A delivers n1, loses n2 and delivers n3 on, and B
  // follows 40 ns behind. A's n3 must not confirm the forged claim, so the
  // channel resyncs at 1 with n2 taken from B.
  task automatic sc_rv5_predicted();
    longint unsigned t;
    rv_sess[0] = 32'h7501;
    t = cycle;
    rv_old(0, 32'h7500, t, 0, 0);
    put_forged(AW_LINE_B, 0, 32'h7501, 64'd3, t + 4 + 16 * 50 + 8);
    t = t + 16 * 100 + 200;
    for (int k = 1; k <= RV5_N; k++) if (k != 2) put(AW_LINE_A, 0, 32'h7501, k, t + 16 * k);
    for (int k = 1; k <= RV5_N; k++) put(AW_LINE_B, 0, 32'h7501, k, t + 40 + 16 * k);
    rv_sort();
  endtask

  // lowest packets of a claim: every applied sequence and declared range per
  // channel, and the claim resync events of gap recovery's event output
  int lo_applied[NC][longint unsigned];
  longint unsigned lo_decl_lo[NC][$];
  int lo_decl_count[NC][$];
  int lo_claim_events[NC];
  int lo_other_events;

  always @(posedge clk) begin
    if (rst_n && dut.arb_lop_valid && dut.rec_lop_ready) begin
      int c;
      c = dut.arb_lop_chan;
      if (dut.arb_lop_code == AW_LOP_RESYNC) lo_applied[c].delete();
      if (dut.arb_lop_code == AW_LOP_APPLY || dut.arb_lop_code == AW_LOP_MOVE_HELD)
        lo_applied[c][dut.arb_lop_seq]++;
      if (dut.arb_lop_code == AW_LOP_GAP_DECLARE) begin
        lo_decl_lo[c].push_back(dut.arb_lop_seq);
        lo_decl_count[c].push_back(int'(dut.arb_lop_count));
      end
    end
    if (rst_n && seq_evt_valid[0]) begin
      if (seq_evt_data[15:8] == 8'(AW_RSY_CLAIM)) lo_claim_events[seq_evt_data[4:0]]++;
      else lo_other_events++;
    end
  end

  // the channel's applied sequences since its last resync are exactly lo to
  // hi less the declared ones, each applied once, and its declarations
  // exactly those listed
  function automatic void lo_check(int c, longint unsigned point, int claim_events,
                                   longint unsigned lo, longint unsigned hi,
                                   longint unsigned decl_lo[$], int decl_count[$]);
    string got;
    got = "";
    foreach (lo_decl_lo[c][k]) got = {got, $sformatf(" %0d+%0d", lo_decl_lo[c][k], lo_decl_count[c][k])};
    $display("channel %0d: resync at %0d, claim resync events %0d, declared%s, applied %0d, next to apply %0d",
             c, stub.resync_seq[c], lo_claim_events[c], got, lo_applied[c].size(), stub.next_apply[c]);
    if (claim_events > 0 && stub.resync_seq[c] != point)
      tb_fail($sformatf("channel %0d resynced at %0d, expected %0d", c, stub.resync_seq[c], point));
    if (lo_claim_events[c] != claim_events)
      tb_fail($sformatf("channel %0d: %0d claim resync events, expected %0d", c, lo_claim_events[c],
                        claim_events));
    if (lo_decl_lo[c].size() != decl_lo.size())
      tb_fail($sformatf("channel %0d: %0d declarations, expected %0d", c, lo_decl_lo[c].size(),
                        decl_lo.size()));
    else
      foreach (decl_lo[k])
      if (lo_decl_lo[c][k] != decl_lo[k] || lo_decl_count[c][k] != decl_count[k])
        tb_fail($sformatf("channel %0d: declaration %0d at %0d+%0d, expected %0d+%0d", c, k,
                          lo_decl_lo[c][k], lo_decl_count[c][k], decl_lo[k], decl_count[k]));
    foreach (lo_applied[c][s]) begin
      bit declared;
      declared = 1'b0;
      foreach (decl_lo[k]) if (s >= decl_lo[k] && s < decl_lo[k] + decl_count[k]) declared = 1'b1;
      if (lo_applied[c][s] != 1 || s < lo || s > hi || declared)
        tb_fail($sformatf("channel %0d: %0d applied %0d times", c, s, lo_applied[c][s]));
    end
    for (longint unsigned s = lo; s <= hi; s++) begin
      bit declared;
      declared = 1'b0;
      foreach (decl_lo[k]) if (s >= decl_lo[k] && s < decl_lo[k] + decl_count[k]) declared = 1'b1;
      if (!declared && !lo_applied[c].exists(s))
        tb_fail($sformatf("channel %0d: %0d neither applied nor requested", c, s));
    end
    if (stub.next_apply[c] != hi + 1)
      tb_fail($sformatf("channel %0d applied up to %0d, expected %0d", c, stub.next_apply[c], hi + 1));
  endfunction

  // session 7 at 20 to 30 on both lines, then session 8 from 1 in the order
  // 3, 1, 2, 4, 5 and so on, one frame every 8 cycles. A delivers 3, 1, 2, 4,
  // 5 and 6, then B delivers its copies while A goes on to 10. A's claim
  // moves from 3 to 2 and keeps 1 as its lowest packet, so B's 3 confirms it,
  // the channel resyncs at 1 and 1 and 2 are declared at once. B's 3 lies
  // inside A's run and is dropped, so 3 is requested and recovered, and B's
  // 1 and 2 fill the first gap. With LOST, B lost 1, so its 2 comes ahead of
  // the gap's next sequence and 1 and 2 are recovered as well.
  localparam int LO_CHAN = 13;
  localparam int LO_LAST = 10;
  localparam int LO_REC_AT = 20_000;
  bit lo_lost = 1'b0;
  task automatic sc_claim_low_reorder();
    longint unsigned t;
    longint unsigned order[$];
    int b;
    t = cycle;
    for (int k = 0; k <= 10; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd7, 64'd20 + k, t + 8 * k);
      put(AW_LINE_B, LO_CHAN, 32'd7, 64'd20 + k, t + 4 + 8 * k);
    end
    t = t + 8 * 11 + 100;
    order = '{3, 1, 2};
    for (int k = 4; k <= LO_LAST; k++) order.push_back(k);
    foreach (order[k]) put(AW_LINE_A, LO_CHAN, 32'd8, order[k], t + 8 * k);
    b = 0;
    foreach (order[k]) begin
      if (lo_lost && order[k] == 1) continue;
      put(AW_LINE_B, LO_CHAN, 32'd8, order[k], t + 44 + 8 * b);
      b++;
    end
    if (lo_lost) begin
      put(AW_LINE_R, LO_CHAN, 32'd8, 64'd1, t + LO_REC_AT);
      put(AW_LINE_R, LO_CHAN, 32'd8, 64'd2, t + LO_REC_AT + 8);
    end
    put(AW_LINE_R, LO_CHAN, 32'd8, 64'd3, t + LO_REC_AT + 16);
    rv_sort();
  endtask

  // the span of 3,072. On both channels A claims a new session at 1,000 with
  // a run to 4,059, then delivers 988 (span exactly 3,072, so it becomes the
  // lowest packet), 987 (one more, left out) and 4,060, which grows the run
  // and moves the lowest packet up to 989. On channel 0 B's 1,000 confirms
  // the claim, so the channel resyncs at 989 and declares 989 to 999 at once.
  // On channel 1 B lost the last old packet and claims at 4,061 off level.
  // A's run reaches that claim, so A's 4,061 confirms it through the run and
  // the channel resyncs at 989 with 989 to 4,060 declared at once.
  localparam int LS_BASE = 1_000;
  localparam int LS_RUN = 3_060;
  localparam int LS_TAIL = 40;
  task automatic sc_claim_low_span();
    longint unsigned t;
    longint unsigned top;
    rv_old(0, 32'h7600, cycle, 0, 0);
    rv_old(1, 32'h7610, cycle + 8, 0, 199);
    t = cycle + 16 * 100 + 200;
    top = LS_BASE + LS_RUN;
    for (int k = 0; k < LS_RUN; k++) begin
      put(AW_LINE_A, 0, 32'h7601, LS_BASE + k, t + 16 * k);
      put(AW_LINE_A, 1, 32'h7611, LS_BASE + k, t + 8 + 16 * k);
    end
    t = t + 16 * LS_RUN;
    for (int c = 0; c < 2; c++) begin
      put(AW_LINE_A, c, 32'h7601 + 16 * c, 64'd988, t + 8 * c);
      put(AW_LINE_A, c, 32'h7601 + 16 * c, 64'd987, t + 16 + 8 * c);
      put(AW_LINE_A, c, 32'h7601 + 16 * c, top, t + 32 + 8 * c);
    end
    t = t + 64;
    for (int k = 0; k <= LS_TAIL; k++) put(AW_LINE_B, 0, 32'h7601, LS_BASE + k, t + 16 * k);
    put(AW_LINE_B, 1, 32'h7611, top + 1, t + 8);
    for (int k = 1; k <= LS_TAIL; k++) begin
      put(AW_LINE_A, 1, 32'h7611, top + k, t + 8 + 16 * k);
      if (k > 1) put(AW_LINE_B, 1, 32'h7611, top + k, t + 12 + 16 * k);
    end
    rv_sort();
  endtask

  // a lower claim of the confirming line whose run falls short. A claims the
  // new session at 10 and takes 5 as its lowest packet, while B claims below
  // it, takes a lowest packet two below its claim, and lost the other
  // sequences up to 10. B's 10 confirms A's claim, and the hole from the
  // resync point up to 10 is declared at once. On channel 0 B's claim at 8
  // has its lowest packet at 6, above 5, so the channel resyncs at 6. On
  // channel 1 B's claim at 4 has it at 2, below 5, so the channel resyncs at
  // 5.
  localparam int LC_LAST = 100;
  task automatic sc_claim_low_cut();
    longint unsigned t;
    rv_old(0, 32'h7700, cycle, 0, 0);
    rv_old(1, 32'h7710, cycle + 8, 0, 0);
    t = cycle + 16 * 100 + 200;
    for (int c = 0; c < 2; c++) begin
      bit [31:0] sess;
      sess = 32'h7701 + 16 * c;
      put(AW_LINE_A, c, sess, 64'd10, t + 8 * c);
      put(AW_LINE_B, c, sess, (c == 0) ? 64'd8 : 64'd4, t + 4 + 8 * c);
      put(AW_LINE_A, c, sess, 64'd5, t + 16 + 8 * c);
      put(AW_LINE_B, c, sess, (c == 0) ? 64'd6 : 64'd2, t + 20 + 8 * c);
      put(AW_LINE_B, c, sess, 64'd10, t + 36 + 8 * c);
      for (int k = 11; k <= LC_LAST; k++) begin
        put(AW_LINE_A, c, sess, k, t + 48 + 16 * (k - 11) + 8 * c);
        put(AW_LINE_B, c, sess, k, t + 52 + 16 * (k - 11) + 8 * c);
      end
    end
    rv_sort();
  endtask

  // a jump claim with a lowest packet. On both channels A jumps to 5,000 and
  // takes 4,600 as its lowest packet, B carries the stream on from 200 and
  // then jumps to 5,000 as well, having lost 4,600 to 4,999. On channel 0
  // B's 5,000 comes at E = 3,577, where the lowest packet lies below
  // E + 1,024, so it moves up to the claim and the channel resyncs at 5,000.
  // On channel 1 it comes at E = 3,576, and the channel resyncs at 4,600 and
  // declares 4,600 to 4,999 at once. E never goes below its value.
  localparam int LJ_CLAIM = 5_000;
  localparam int LJ_LOW = 4_600;
  localparam int LJ_LAST = 5_100;
  task automatic sc_claim_low_jump();
    longint unsigned t;
    int k;
    rv_old(0, 32'h7800, cycle, 0, 0);
    rv_old(1, 32'h7810, cycle + 8, 0, 0);
    t = cycle + 16 * 100 + 200;
    for (int c = 0; c < 2; c++) begin
      put(AW_LINE_A, c, 32'h7800 + 16 * c, LJ_CLAIM, t + 8 * c);
      put(AW_LINE_A, c, 32'h7800 + 16 * c, LJ_LOW, t + 16 + 8 * c);
    end
    t = t + 32;
    k = 0;
    for (longint unsigned s = 200; s < LJ_LOW - 1024; s++) begin
      put(AW_LINE_B, 0, 32'h7800, s, t + 16 * k);
      put(AW_LINE_B, 1, 32'h7810, s, t + 8 + 16 * k);
      k++;
    end
    put(AW_LINE_B, 0, 32'h7800, LJ_LOW - 1024, t + 16 * k);
    put(AW_LINE_B, 1, 32'h7810, LJ_CLAIM, t + 8 + 16 * k);
    k++;
    for (longint unsigned s = LJ_CLAIM; s <= LJ_LAST; s++) begin
      put(AW_LINE_B, 0, 32'h7800, s, t + 16 * k + 16);
      if (s > LJ_CLAIM) put(AW_LINE_B, 1, 32'h7810, s, t + 8 + 16 * k);
      k++;
    end
    rv_sort();
  endtask

  // an acceptance by the claiming line. B is down, and A jumps to 5,000,
  // takes 4,990 as its lowest packet and goes on from 5,001. Its 16th
  // consecutive successor, 5,017, accepts the claim, so the channel resyncs
  // at 4,990 and declares 4,990 to 5,016 at once. The accepting packet is
  // dropped, and the next one reveals it.
  localparam int LA_CLAIM = 5_000;
  localparam int LA_LOW = 4_990;
  localparam int LA_LAST = 5_040;
  task automatic sc_claim_low_succ();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k < 100; k++) put(AW_LINE_A, 10, 32'h7900, 64'd100 + k, t + 8 * k);
    t = t + 800;
    put(AW_LINE_A, 10, 32'h7900, LA_CLAIM, t);
    put(AW_LINE_A, 10, 32'h7900, LA_LOW, t + 8);
    for (int k = 1; k <= LA_LAST - LA_CLAIM; k++) put(AW_LINE_A, 10, 32'h7900, LA_CLAIM + k, t + 8 + 8 * k);
  endtask

  // a lower packet renews a contradicted claim. B lost the last old packet
  // and claims the new session at 21 off level. A claims it at 10 with a run
  // up to 20, its old 200 contradicts that claim, and its 5 then renews it
  // with 5 as its lowest packet and the run kept. A's 21 confirms B's claim
  // through that run, so the channel resyncs at 5 and declares 5 to 20 at
  // once.
  localparam int LR_LAST = 60;
  task automatic sc_claim_low_renew();
    longint unsigned t;
    rv_old(0, 32'h7a00, cycle, 0, 199);
    t = cycle + 16 * 100 + 200;
    put(AW_LINE_B, 0, 32'h7a01, 64'd21, t + 4);
    for (int k = 10; k <= 20; k++) put(AW_LINE_A, 0, 32'h7a01, k, t + 8 * (k - 9));
    put(AW_LINE_A, 0, 32'h7a00, 64'd200, t + 96);
    put(AW_LINE_A, 0, 32'h7a01, 64'd5, t + 104);
    for (int k = 21; k <= LR_LAST; k++) begin
      put(AW_LINE_A, 0, 32'h7a01, k, t + 112 + 8 * (k - 21));
      if (k > 21) put(AW_LINE_B, 0, 32'h7a01, k, t + 116 + 8 * (k - 21));
    end
    rv_sort();
  endtask

  // a higher claim of the confirming line lends its lowest packet. On
  // channel 0 B claims the new session at 3 while level, A lost 1 and claims
  // at 2, and B's 1 becomes the lowest packet of B's claim. B's 2 confirms
  // A's claim at the claim itself, and the channel resyncs at B's 1, the
  // lower of the two lowest packets, with 1 declared at once. On channel 1
  // the claims are at 4 (B) and 3 (A), A's 1 and B's 2 are their lowest
  // packets, and B's 3 resyncs the channel at A's 1 with 1 and 2 declared.
  // The declared packets are recovered.
  localparam int LH_LAST = 60;
  localparam int LH_REC_AT = 20_000;
  task automatic sc_claim_low_above();
    longint unsigned t;
    rv_old(0, 32'h7b00, cycle, 0, 0);
    rv_old(1, 32'h7b10, cycle + 8, 0, 0);
    t = cycle + 16 * 100 + 200;
    put(AW_LINE_B, 0, 32'h7b01, 64'd3, t);
    put(AW_LINE_A, 0, 32'h7b01, 64'd2, t + 8);
    put(AW_LINE_B, 0, 32'h7b01, 64'd1, t + 16);
    put(AW_LINE_B, 0, 32'h7b01, 64'd2, t + 24);

    put(AW_LINE_B, 1, 32'h7b11, 64'd4, t + 40);
    put(AW_LINE_A, 1, 32'h7b11, 64'd3, t + 48);
    put(AW_LINE_A, 1, 32'h7b11, 64'd1, t + 56);
    put(AW_LINE_B, 1, 32'h7b11, 64'd2, t + 64);
    put(AW_LINE_B, 1, 32'h7b11, 64'd3, t + 72);

    t = t + 120;
    for (int k = 3; k <= LH_LAST; k++) begin
      put(AW_LINE_A, 0, 32'h7b01, k, t + 16 * (k - 3));
      if (k > 3) put(AW_LINE_B, 0, 32'h7b01, k, t + 4 + 16 * (k - 4));
      if (k > 3) put(AW_LINE_A, 1, 32'h7b11, k, t + 8 + 16 * (k - 4));
      if (k > 4) put(AW_LINE_B, 1, 32'h7b11, k, t + 12 + 16 * (k - 5));
    end
    put(AW_LINE_R, 0, 32'h7b01, 64'd1, t + LH_REC_AT);
    put(AW_LINE_R, 1, 32'h7b11, 64'd1, t + LH_REC_AT + 8);
    put(AW_LINE_R, 1, 32'h7b11, 64'd2, t + LH_REC_AT + 16);
    rv_sort();
  endtask

  // an aged claim takes the other line's reaching claim. On both channels B
  // lost the last old packet, claims the new session at 1 off level and
  // delivers 2, and then carries only channel 12. A lost 1 and claims at 2.
  // On channel 1 B's late old 199 contradicts B's claim. Past the line
  // timeout A's 3, its next successor, accepts A's claim, and B's run
  // reaches it, so the channel resyncs at 1 and declares 1 and 2 at once.
  // A's 3 is dropped, revealed by its 4 and recovered with 1 and 2.
  localparam int LG_LAST = 60;
  localparam int LG_WAIT = 10_000;
  localparam int LG_REC_AT = 20_000;
  task automatic sc_claim_low_aged();
    longint unsigned t;
    longint unsigned b_at;
    int b;
    cfg_line_timeout = 32'd20_000;
    rv_old(0, 32'h7c00, cycle, 0, 199);
    rv_old(1, 32'h7c10, cycle + 8, 0, 199);
    t = cycle + 16 * 100 + 200;
    put(AW_LINE_B, 0, 32'h7c01, 64'd1, t);
    put(AW_LINE_B, 1, 32'h7c11, 64'd1, t + 8);
    put(AW_LINE_B, 0, 32'h7c01, 64'd2, t + 16);
    put(AW_LINE_B, 1, 32'h7c11, 64'd2, t + 24);
    put(AW_LINE_B, 1, 32'h7c10, 64'd199, t + 40);
    put(AW_LINE_A, 0, 32'h7c01, 64'd2, t + 48);
    put(AW_LINE_A, 1, 32'h7c11, 64'd2, t + 56);

    b_at = t + 100;
    t = t + 56 + LG_WAIT;
    for (int k = 3; k <= LG_LAST; k++) begin
      put(AW_LINE_A, 0, 32'h7c01, k, t + 16 * (k - 3));
      put(AW_LINE_A, 1, 32'h7c11, k, t + 8 + 16 * (k - 3));
    end
    for (int c = 0; c < 2; c++)
    for (int k = 1; k <= 3; k++) put(AW_LINE_R, c, 32'h7c01 + 16 * c, k, t + LG_REC_AT + 16 * c + 8 * k);
    b = 0;
    for (longint unsigned at = b_at; at < t + LG_REC_AT + 64; at += 64) begin
      put(AW_LINE_B, 12, 32'h7cc0, 64'd100 + b, at);
      b++;
    end
    rv_sort();
  endtask

  // a reaching claim and the claim it reaches resync at the lower of their
  // lowest packets. On channel 0 B lost the last old packet, claims the new
  // session at 3 off level with a run to 4, and then carries only channel 12.
  // A claims at 5 and its 1 becomes the lowest packet and the previous
  // packet. Past the line timeout A's 6 restarts the succession and A's 7
  // accepts A's claim. B's run reaches it, so the channel resyncs at A's 1
  // with 1 to 6 declared at once. A's 7 is dropped, revealed by its 8 and
  // recovered. On channel 1 A claims at 4 with its 1 as lowest packet, B
  // claims at 2 and its 4 confirms A's claim with a run that reaches it, so
  // the channel resyncs at A's 1 and declares 1 to 3.
  localparam int LM_LAST = 60;
  localparam int LM_WAIT = 10_000;
  localparam int LM_REC_AT = 20_000;
  task automatic sc_claim_low_min();
    longint unsigned t;
    longint unsigned b_at;
    int b;
    cfg_line_timeout = 32'd20_000;
    rv_old(0, 32'h7d00, cycle, 0, 199);
    rv_old(1, 32'h7d10, cycle + 8, 0, 0);
    t = cycle + 16 * 100 + 200;
    put(AW_LINE_B, 0, 32'h7d01, 64'd3, t);
    put(AW_LINE_A, 1, 32'h7d11, 64'd4, t + 8);
    put(AW_LINE_B, 0, 32'h7d01, 64'd4, t + 16);
    put(AW_LINE_A, 1, 32'h7d11, 64'd1, t + 24);
    put(AW_LINE_A, 0, 32'h7d01, 64'd5, t + 32);
    put(AW_LINE_A, 0, 32'h7d01, 64'd1, t + 40);
    put(AW_LINE_B, 1, 32'h7d11, 64'd2, t + 48);
    put(AW_LINE_B, 1, 32'h7d11, 64'd3, t + 56);
    put(AW_LINE_B, 1, 32'h7d11, 64'd4, t + 64);

    for (int k = 5; k <= LM_LAST; k++) begin
      put(AW_LINE_A, 1, 32'h7d11, k, t + 120 + 16 * (k - 5));
      put(AW_LINE_B, 1, 32'h7d11, k, t + 124 + 16 * (k - 5));
    end

    b_at = t + 100;
    t = t + 40 + LM_WAIT;
    for (int k = 6; k <= LM_LAST; k++) put(AW_LINE_A, 0, 32'h7d01, k, t + 16 * (k - 6));
    for (int k = 1; k <= 7; k++) put(AW_LINE_R, 0, 32'h7d01, k, t + LM_REC_AT + 8 * k);
    for (int k = 1; k <= 3; k++) put(AW_LINE_R, 1, 32'h7d11, k, t + LM_REC_AT + 64 + 8 * k);
    b = 0;
    for (longint unsigned at = b_at; at < t + LM_REC_AT + 128; at += 64) begin
      put(AW_LINE_B, 12, 32'h7dc0, 64'd100 + b, at);
      b++;
    end
    rv_sort();
  endtask

  // every sequence requested on the channel lies in a declared range, and
  // every declared one was requested
  bit lo_requested[NC][longint unsigned];

  always @(posedge clk) begin
    if (rst_n && dut.u_rec.u_rtx.req_valid && dut.u_rec.u_rtx.req_take)
      for (int k = 0; k < int'(dut.u_rec.u_rtx.req_count); k++)
        lo_requested[dut.u_rec.u_rtx.req_chan][dut.u_rec.u_rtx.req_first + k] = 1'b1;
  end

  function automatic void lo_check_requests(int c, longint unsigned decl_lo[$], int decl_count[$]);
    int count;
    count = 0;
    foreach (decl_count[k]) count += decl_count[k];
    $display("channel %0d: %0d sequences requested", c, lo_requested[c].size());
    foreach (lo_requested[c][s]) begin
      bit declared;
      declared = 1'b0;
      foreach (decl_lo[k]) if (s >= decl_lo[k] && s < decl_lo[k] + decl_count[k]) declared = 1'b1;
      if (!declared) tb_fail($sformatf("channel %0d: %0d requested but never declared", c, s));
    end
    if (lo_requested[c].size() != count)
      tb_fail($sformatf("channel %0d: %0d sequences requested, expected %0d", c, lo_requested[c].size(),
                        count));
  endfunction

  function automatic void lo_report();
    $display("other resync events %0d, fills %0d, requests %0d", lo_other_events, model.fills,
             rtx_frames);
    if (lo_other_events != 0) tb_fail("expected no resync but those of accepted claims");
    if (forged_applied != 0) tb_fail("a forged packet was applied");
  endfunction

  // a confirming line's claim at the claimed sequence lends its lowest
  // packet. Session 7 at 20 to 30 on both lines, then B delivers n3, n1 and
  // its old 31, which is applied at E and contradicts B's claim at 3. A
  // delivers its old 31 and n3, lost n1 and n2, and claims at 3 while level.
  // B's n4 confirms A's claim, and B's own claim at 3 reaches it, so the
  // channel resyncs at B's 1 and declares 1 to 3 at once. Both lines' copies
  // of 1 and 3 were claim packets, so all three are recovered.
  localparam int LE_LAST = 10;
  localparam int LE_REC_AT = 20_000;
  task automatic sc_claim_low_same();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k <= 10; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd7, 64'd20 + k, t + 8 * k);
      put(AW_LINE_B, LO_CHAN, 32'd7, 64'd20 + k, t + 4 + 8 * k);
    end
    t = t + 8 * 11 + 100;
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd3, t);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd1, t + 8);
    put(AW_LINE_B, LO_CHAN, 32'd7, 64'd31, t + 16);
    put(AW_LINE_A, LO_CHAN, 32'd7, 64'd31, t + 24);
    put(AW_LINE_A, LO_CHAN, 32'd8, 64'd3, t + 32);
    for (int k = 4; k <= LE_LAST; k++) put(AW_LINE_B, LO_CHAN, 32'd8, k, t + 40 + 8 * (k - 4));
    for (int k = 4; k <= LE_LAST; k++) put(AW_LINE_A, LO_CHAN, 32'd8, k, t + 100 + 8 * (k - 4));
    for (int k = 1; k <= 3; k++) put(AW_LINE_R, LO_CHAN, 32'd8, k, t + LE_REC_AT + 8 * k);
    rv_sort();
  endtask

  // a contradicted claim replaced from above keeps its lowest packet. Session
  // 7 at 20 to 30 on both lines, then A delivers its old 31, loses n2 to n4
  // and delivers n5. B lost 31 and n4, claims the new session at 2 off level
  // with a run to 3, and its late old 31 contradicts that claim. B's n5 makes
  // the claim at 5 in its place with 2 kept as its lowest packet, and A's n5
  // confirms it at the claim, so the channel resyncs at 2 and declares 2 to 4
  // at once, and they are recovered. With REACH, A first delivers n4 and n3,
  // so A's claim moves down to 3 with a run that reaches 5, and the channel
  // resyncs at the lower of the two lowest packets, 2.
  localparam int RP_LAST = 10;
  localparam int RP_REC_AT = 20_000;
  bit rp_reach = 1'b0;
  task automatic sc_claim_replaced();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k <= 10; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd7, 64'd20 + k, t + 8 * k);
      put(AW_LINE_B, LO_CHAN, 32'd7, 64'd20 + k, t + 4 + 8 * k);
    end
    t = t + 8 * 11 + 100;
    put(AW_LINE_A, LO_CHAN, 32'd7, 64'd31, t);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd2, t + 8);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd3, t + 16);
    put(AW_LINE_B, LO_CHAN, 32'd7, 64'd31, t + 24);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd5, t + 32);
    if (rp_reach) begin
      put(AW_LINE_A, LO_CHAN, 32'd8, 64'd4, t + 40);
      put(AW_LINE_A, LO_CHAN, 32'd8, 64'd3, t + 48);
    end
    put(AW_LINE_A, LO_CHAN, 32'd8, 64'd5, t + 56);
    for (int k = 6; k <= RP_LAST; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd8, k, t + 64 + 8 * (k - 6));
      put(AW_LINE_B, LO_CHAN, 32'd8, k, t + 68 + 8 * (k - 6));
    end
    for (int k = 2; k <= 4; k++) put(AW_LINE_R, LO_CHAN, 32'd8, k, t + RP_REC_AT + 8 * k);
    rv_sort();
  endtask

  // a contradicted claim replaced from below keeps its lowest packet. Session
  // 7 at 20 to 30 on both lines, then A delivers its old 31 and B, which lost
  // it, claims the new session at 5, takes n2 as its lowest packet, and its
  // late old 31 contradicts that claim. B's n3 lies between the lowest packet
  // and the claim, so it makes the claim at 3 in its place with 2 kept. A
  // lost n2, and its n3 confirms B's claim at the claim, so the channel
  // resyncs at 2 and declares 2 at once, and 2 is recovered.
  localparam int RB_LAST = 10;
  localparam int RB_REC_AT = 20_000;
  task automatic sc_claim_replaced_below();
    longint unsigned t;
    t = cycle;
    for (int k = 0; k <= 10; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd7, 64'd20 + k, t + 8 * k);
      put(AW_LINE_B, LO_CHAN, 32'd7, 64'd20 + k, t + 4 + 8 * k);
    end
    t = t + 8 * 11 + 100;
    put(AW_LINE_A, LO_CHAN, 32'd7, 64'd31, t);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd5, t + 8);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd2, t + 16);
    put(AW_LINE_B, LO_CHAN, 32'd7, 64'd31, t + 24);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd3, t + 32);
    put(AW_LINE_A, LO_CHAN, 32'd8, 64'd3, t + 40);
    for (int k = 4; k <= RB_LAST; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd8, k, t + 48 + 8 * (k - 4));
      if (k != 5) put(AW_LINE_B, LO_CHAN, 32'd8, k, t + 52 + 8 * (k - 4));
    end
    put(AW_LINE_R, LO_CHAN, 32'd8, 64'd2, t + RB_REC_AT);
    rv_sort();
  endtask

  // a contradicted claim older than the line timeout hands nothing on. A
  // forged n0 on B is contradicted by B's next old packet, and the old
  // session runs on for longer than the line timeout. At the change B loses
  // n1 and its n2 replaces the forged claim with a claim at 2 and a lowest
  // packet of its own. A's n1 claims below it, and A's n2 confirms B's claim
  // with A's run, so the channel resyncs at 1, never at the forged 0, and
  // only 1 is declared and recovered.
  localparam int RG_LAST = 10;
  localparam int RG_OLD = 400;
  localparam int RG_REC_AT = 20_000;
  task automatic sc_claim_replaced_aged();
    longint unsigned t;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    for (int k = 0; k < RG_OLD; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd7, 64'd20 + k, t + 64 * k);
      put(AW_LINE_B, LO_CHAN, 32'd7, 64'd20 + k, t + 4 + 64 * k);
    end
    put_forged(AW_LINE_B, LO_CHAN, 32'd8, 64'd0, t + 8);
    t = t + 64 * RG_OLD + 100;
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd2, t);
    put(AW_LINE_A, LO_CHAN, 32'd8, 64'd1, t + 8);
    put(AW_LINE_A, LO_CHAN, 32'd8, 64'd2, t + 16);
    for (int k = 3; k <= RG_LAST; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd8, k, t + 24 + 8 * (k - 3));
      put(AW_LINE_B, LO_CHAN, 32'd8, k, t + 28 + 8 * (k - 3));
    end
    put(AW_LINE_R, LO_CHAN, 32'd8, 64'd1, t + RG_REC_AT);
    rv_sort();
  endtask

  // an acceptance takes the lower lowest packet of the other line's claim
  // above it. Session 7 at 20 to 30 on both lines. B delivers its old 31 and
  // claims the new session at 3 while level, A claims it at 4 off level and
  // takes n2 as its lowest packet, and A's late old 31 contradicts A's claim.
  // B's n4 grows its run, and past the line timeout B's n5, its next
  // successor, accepts B's claim. A's claim lies above it with its lowest
  // packet at 2, so the channel resyncs at 2 and declares 2 to 4 at once. B's
  // n5 is dropped, A lost its own, and B's n6 reveals 5. All four are
  // recovered. A carries channel 12 meanwhile.
  localparam int RA_LAST = 10;
  localparam int RA_WAIT = 10_000;
  localparam int RA_REC_AT = 20_000;
  task automatic sc_claim_accept_above();
    longint unsigned t;
    longint unsigned a_at;
    int a;
    cfg_line_timeout = 32'd20_000;
    t = cycle;
    for (int k = 0; k <= 10; k++) begin
      put(AW_LINE_A, LO_CHAN, 32'd7, 64'd20 + k, t + 8 * k);
      put(AW_LINE_B, LO_CHAN, 32'd7, 64'd20 + k, t + 4 + 8 * k);
    end
    t = t + 8 * 11 + 100;
    put(AW_LINE_B, LO_CHAN, 32'd7, 64'd31, t);
    put(AW_LINE_A, LO_CHAN, 32'd8, 64'd4, t + 8);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd3, t + 16);
    put(AW_LINE_A, LO_CHAN, 32'd8, 64'd2, t + 24);
    put(AW_LINE_A, LO_CHAN, 32'd7, 64'd31, t + 32);
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd4, t + 40);

    a_at = t + 100;
    t = t + 40 + RA_WAIT;
    put(AW_LINE_B, LO_CHAN, 32'd8, 64'd5, t);
    for (int k = 6; k <= RA_LAST; k++) begin
      put(AW_LINE_B, LO_CHAN, 32'd8, k, t + 16 * (k - 5));
      put(AW_LINE_A, LO_CHAN, 32'd8, k, t + 8 + 16 * (k - 5));
    end
    for (int k = 2; k <= 5; k++) put(AW_LINE_R, LO_CHAN, 32'd8, k, t + RA_REC_AT + 8 * k);
    a = 0;
    for (longint unsigned at = a_at; at < t; at += 64) begin
      put(AW_LINE_A, 12, 32'h7cc0, 64'd100 + a, at);
      a++;
    end
    rv_sort();
  endtask

  // one line down and a burst loss on the other, at the default registers.
  // B carries nothing, and A carries 1 to 1,400 one frame every 8 cycles and
  // loses 101 to 164. The window overflows at 1,125 about 19.7 us after the
  // reveal, and that packet declares the hole at once and is applied behind
  // it, so nothing is dropped as a jump. The hole's one request still waits
  // for the reveal plus GAP_TIMER plus 1 us.
  localparam int DL_CHAN = 0;
  localparam bit [31:0] DL_SESS = 32'h7e01;
  localparam int DL_LAST = 1_400;
  localparam int DL_LOSS_LO = 101;
  localparam int DL_LOSS_N = 64;
  localparam int DL_ANSWER = 256;
  longint unsigned dl_rec_at = 0;

  // feed A's packets 1 to last, one every 8 cycles from t, with the burst lost
  task automatic dl_burst(longint unsigned t, int last);
    for (int k = 1; k <= last; k++)
      if (k < DL_LOSS_LO || k >= DL_LOSS_LO + DL_LOSS_N)
        put(AW_LINE_A, DL_CHAN, DL_SESS, k, t + 8 * (k - 1));
  endtask

  // the default timers; the bench ties the retry timer off, so its default
  // is forced here
  task automatic dl_defaults();
    cfg_gap_timer = 32'd20_000;
    cfg_line_timeout = 32'd1_000_000;
    force dut.cfg_retry_timer = 32'd250_000;
  endtask

  task automatic sc_claim_down_loss();
    dl_defaults();
    dl_burst(cycle, DL_LAST);
  endtask

  // the reveal, the declaration and the first request beat, in ptp_time
  longint unsigned dl_reveal = 0;
  longint unsigned dl_decl_at = 0;
  longint unsigned dl_due_cycle = 0;
  longint unsigned dl_req_cycle = 0;
  longint unsigned dl_req_at = 0;
  always @(posedge clk) begin
    if (rst_n && test_name == "claim_down_loss") begin
      if (rx_desc_valid[AW_LINE_A] && rx_desc_chan[AW_LINE_A*AW_CHAN_W+:AW_CHAN_W] == DL_CHAN &&
          rx_desc_seq[AW_LINE_A*AW_SEQ_W+:AW_SEQ_W] == DL_LOSS_LO + DL_LOSS_N && dl_reveal == 0)
        dl_reveal = rx_desc_time[AW_LINE_A*AW_TIME_W+:AW_TIME_W];
      if (dut.arb_lop_valid && dut.rec_lop_ready && dut.arb_lop_code == AW_LOP_GAP_DECLARE &&
          dut.arb_lop_chan == DL_CHAN && dl_decl_at == 0)
        dl_decl_at = ptp_time;
      if (dl_reveal != 0 && dl_due_cycle == 0 && ptp_time >= dl_reveal + cfg_gap_timer + 64'd1_000)
        dl_due_cycle = cycle;
      if (m_rtx_tvalid && dl_req_cycle == 0) begin
        dl_req_cycle = cycle;
        dl_req_at = ptp_time;
      end
    end
  end

  // the recovery line answers each request about 0.7 us after it is taken
  always @(posedge clk) begin
    if (rst_n && test_name inside {"claim_down_loss", "overflow_sustained"} &&
        dut.u_rec.u_rtx.req_valid && dut.u_rec.u_rtx.req_take) begin
      if (dl_rec_at < cycle + DL_ANSWER) dl_rec_at = cycle + DL_ANSWER;
      for (int k = 0; k < int'(dut.u_rec.u_rtx.req_count); k++) begin
        put(AW_LINE_R, dut.u_rec.u_rtx.req_chan, DL_SESS, dut.u_rec.u_rtx.req_first + k, dl_rec_at);
        dl_rec_at += 8;
      end
    end
  end

  // the burst loss of claim_down_loss under sustained traffic: A carries
  // 6,000 packets at full rate with B down, loses 101 to 164, and the
  // recovery line answers. The overflow declares the hole once, so no later
  // hole opens behind it.
  localparam int OS_LAST = 6_000;
  task automatic sc_overflow_sustained();
    dl_defaults();
    dl_burst(cycle + 8, OS_LAST);
  endtask

  // A leads B by 1,100 packets of one channel and loses 1,500. A's 2,524
  // overflows the window and declares the hole, and B's 1,500 fills the gap
  // about 1.5 us later. The gap timer is raised so that B's packets past the
  // reveal plus GAP_TIMER do not declare the hole first, and the fill then
  // comes long before the request is due.
  localparam int OL_CHAN = 3;
  localparam bit [31:0] OL_SESS = 32'h7e03;
  localparam int OL_LAST = 3_000;
  localparam int OL_LOST = 1_500;
  localparam int OL_LEAD = 1_100;
  task automatic sc_overflow_lead();
    longint unsigned t;
    cfg_gap_timer = 32'd40_000;
    t = cycle;
    for (int k = 1; k <= OL_LAST; k++)
      if (k != OL_LOST) put(AW_LINE_A, OL_CHAN, OL_SESS, k, t + 8 * k);
    for (int k = 1; k <= OL_LAST; k++) put(AW_LINE_B, OL_CHAN, OL_SESS, k, t + 4 + 8 * (k + OL_LEAD));
  endtask

  // the burst loss with no gap slot left: channels 1 to 8 each lose their
  // second packet on A, and the 8 gaps the timer declares are never answered
  // and never retried. Channel 0 then carries the burst loss with B down. Its
  // overflow finds no slot, so A's packets from 1,125 on are jumps, and the
  // 16th successor must not accept the claim while 101 is missing at E. The
  // timer declares 101 to 164, gap recovery finds no slot and resyncs, cause
  // 3, with E past the hole and the held packets kept. E then lies at the
  // claim, which A's next packet clears, and that packet reveals the jumped
  // packets, whose hole ends the same way.
  localparam int NS_HELD_GAPS = 8;
  localparam int NS_START = 4_000;
  task automatic sc_overflow_noslot();
    longint unsigned t;
    cfg_gap_timer = 32'd20_000;
    t = cycle;
    for (int c = 1; c <= NS_HELD_GAPS; c++) begin
      put(AW_LINE_A, c, DL_SESS + c, 64'd1, t + 16 * c);
      put(AW_LINE_A, c, DL_SESS + c, 64'd3, t + 200 + 16 * c);
    end
    dl_burst(t + NS_START + 8, DL_LAST);
  endtask

  // resync events by channel and cause
  int ov_resync_events[NC][8];
  always @(posedge clk) begin
    if (rst_n)
      for (int port = 0; port < 3; port++)
        if (seq_evt_valid[port] && seq_evt_code[port*8+:8] == 8'h04)
          ov_resync_events[seq_evt_data[port*32+:5]][seq_evt_data[port*32+8+:3]]++;
  end

  function automatic int ov_resyncs(int c);
    int n;
    n = 0;
    foreach (ov_resync_events[c][k]) n += ov_resync_events[c][k];
    return n;
  endfunction

  // every hole revealed by the end of the run is due and answered
  task automatic claim_finish();
    longint unsigned settle_at;
    drain(200);
    settle_at = ptp_time + cfg_gap_timer + 64'd2_000;
    while (ptp_time <= settle_at) @(posedge clk);
    drain(200);
    claim_check();
  endtask

  // claim scenarios of this file, by test name
  task automatic claim_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "claim_run_low": sc_claim_run_low();
      "claim_run_start": sc_claim_run_start();
      "claim_forged_level": sc_claim_forged_level();
      "claim_jump_keep": sc_claim_jump_keep();
      "claim_aged_next": sc_claim_aged_next();
      "claim_rv4_reorder": sc_rv4_reorder();
      "claim_rv4_forged_high": sc_rv4_forged_high();
      "claim_rv4_third_sess": sc_rv4_third_sess();
      "claim_rv4_late_old": sc_rv4_late_old();
      "claim_rv4_first_copy": sc_rv4_first_copy();
      "claim_rv4_aged_pair": sc_rv4_aged_pair();
      "claim_rv4_lead_lost": sc_rv4_lead_lost();
      "claim_rv4_run_cap": sc_rv4_run_cap();
      "claim_rv4_silent": sc_rv4_silent();
      "claim_rv4_due": sc_rv4_due();
      "claim_rv5_move_run": sc_rv5_move_run();
      "claim_rv5_move_copy": sc_rv5_move_copy();
      "claim_rv5_quiet_block": sc_rv5_quiet_block();
      "claim_rv5_stale_jump": sc_rv5_stale_jump();
      "claim_rv5_predicted": sc_rv5_predicted();
      "claim_low_reorder": sc_claim_low_reorder();
      "claim_low_lost": begin
        lo_lost = 1'b1;
        sc_claim_low_reorder();
      end
      "claim_low_span": sc_claim_low_span();
      "claim_low_cut": sc_claim_low_cut();
      "claim_low_jump": sc_claim_low_jump();
      "claim_low_succ": sc_claim_low_succ();
      "claim_low_renew": sc_claim_low_renew();
      "claim_low_above": sc_claim_low_above();
      "claim_low_aged": sc_claim_low_aged();
      "claim_low_min": sc_claim_low_min();
      "claim_low_same": begin
        sc_claim_low_same();
        claim_finish();
      end
      "claim_replaced_low", "claim_replaced_reach": begin
        rp_reach = name == "claim_replaced_reach";
        sc_claim_replaced();
        claim_finish();
      end
      "claim_accept_above": begin
        sc_claim_accept_above();
        claim_finish();
      end
      "claim_replaced_aged": begin
        sc_claim_replaced_aged();
        claim_finish();
      end
      "claim_replaced_below": begin
        sc_claim_replaced_below();
        claim_finish();
      end
      "claim_down_loss": begin
        sc_claim_down_loss();
        claim_finish();
      end
      "overflow_sustained": begin
        sc_overflow_sustained();
        claim_finish();
      end
      "overflow_lead": begin
        sc_overflow_lead();
        claim_finish();
      end
      "overflow_noslot": begin
        sc_overflow_noslot();
        claim_finish();
      end
      default: found = 1'b0;
    endcase
  endtask

  // a resync below a claim leaves a hole that only ptp_time may declare, so
  // the tests that count requested sequences run until every hole revealed
  // by then is due
  task automatic claim_settle();
    longint unsigned settle_at;
    if (!(test_name inside {"claim_rv4_reorder", "claim_rv4_forged_high", "claim_rv4_third_sess",
                            "claim_rv4_late_old", "claim_rv4_first_copy", "claim_rv4_aged_pair",
                            "claim_rv4_lead_lost", "claim_rv4_run_cap", "claim_forged_level",
                            "claim_lower", "claim_rv5_move_run", "claim_rv5_move_copy",
                            "claim_rv5_quiet_block", "claim_rv5_stale_jump", "claim_rv5_predicted",
                            "claim_low_reorder", "claim_low_lost", "claim_low_span", "claim_low_cut",
                            "claim_low_jump", "claim_low_succ", "claim_low_renew", "claim_low_above",
                            "claim_low_aged", "claim_low_min"}))
      return;
    drain(200);
    settle_at = ptp_time + cfg_gap_timer + 64'd2_000;
    while (ptp_time <= settle_at) @(posedge clk);
  endtask

  function automatic int claim_all_resyncs();
    int all_resyncs;
    all_resyncs = model.gap_resyncs;
    foreach (model.resyncs[k]) all_resyncs += model.resyncs[k];
    return all_resyncs;
  endfunction

  function automatic void claim_report();
    $display("claims accepted %0d, resyncs %0d, resync at %0d %0d, declared %0d, fills %0d, next to apply %0d %0d, forged applied %0d",
             model.resyncs[AW_RSY_CLAIM], claim_all_resyncs(), stub.resync_seq[0],
             stub.resync_seq[1], stub.declared, model.fills, stub.next_apply[0],
             stub.next_apply[1], forged_applied);
    if (forged_applied != 0) tb_fail("a forged packet was applied");
  endfunction

  function automatic void claim_check();
    case (test_name)
      "claim_run_low": begin
        claim_report();
        if (model.resyncs[AW_RSY_CLAIM] != 1 || claim_all_resyncs() != 1 ||
            stub.resync_seq[0] != 1 || stub.declared != 1 || model.fills != 0 ||
            stub.next_apply[0] != 3 + CRL_NEW)
          tb_fail("expected one claim resync at the forged 1, its gap declared and never filled");
      end
      "claim_run_start": begin
        claim_report();
        if (model.resyncs[AW_RSY_CLAIM] != 1 || claim_all_resyncs() != 1 ||
            stub.resync_seq[0] != 2 || stub.declared != 1 || model.fills != 0 ||
            stub.next_apply[0] != 4 + CRS_NEW)
          tb_fail("expected one claim resync at the forged 2, its gap declared and never filled");
      end
      "claim_forged_level": begin
        claim_report();
        if (model.resyncs[AW_RSY_CLAIM] != 1 || claim_all_resyncs() != 1 ||
            stub.resync_seq[0] != 1 || stub.declared != 2 || model.fills != 0 ||
            stub.next_apply[0] != 3 + CFL_NEW)
          tb_fail("expected one claim resync at the forged 1, its gap declared and never filled");
      end
      "claim_jump_keep": begin
        claim_report();
        if (model.resyncs[AW_RSY_CLAIM] != 2 || stub.resync_seq[0] != 100_000 ||
            stub.next_apply[0] != 100_000 + CJ_NEW || stub.resync_seq[1] != 50_000)
          tb_fail("expected claim resyncs at 100,000 and 50,000, and every packet of channel 0 applied");
      end
      "claim_aged_next": begin
        claim_report();
        if (model.resyncs[AW_RSY_CLAIM] != 2 || stub.resync_seq[0] != 5_000 ||
            stub.resync_seq[1] != 5_000)
          tb_fail("expected one claim resync at 5000 on each channel");
      end
      "claim_rv4_reorder", "claim_rv4_third_sess", "claim_rv4_late_old", "claim_rv4_lead_lost": begin
        claim_report();
        rv_check_kept(0, 1, RV_NEW);
      end
      "claim_rv4_forged_high": begin
        claim_report();
        rv_check_kept(0, 1, RV_NEW + 50);
      end
      "claim_rv4_first_copy": begin
        claim_report();
        rv_check_kept(0, 1, RV_NEW);
        rv_check_kept(1, 1, RV_NEW);
      end
      "claim_rv4_aged_pair": begin
        claim_report();
        rv_check_kept(0, 1, RV_NEW);
      end
      "claim_rv4_run_cap": begin
        claim_report();
        rv_check_kept(0, 1, RV_RUN_NEW);
      end
      "claim_rv4_silent": begin
        claim_report();
        rv_check_silent();
      end
      "claim_rv4_due": rv_check_due();
      "claim_rv5_move_run": begin
        claim_report();
        if (stub.resync_seq[0] != 90 || rv_decl_lo[0].size() != 1 || rv_decl_lo[0][0] != 90)
          tb_fail("expected the resync at the forged 90 and 90 on requested");
        rv_check_kept(0, 90, 100 + RV5_N);
      end
      "claim_rv5_move_copy": begin
        claim_report();
        if (stub.resync_seq[0] != 1) tb_fail("expected the resync at A's lowest packet, 1");
        rv_check_kept(0, 1, RV5_N);
      end
      "claim_rv5_quiet_block", "claim_rv5_predicted": begin
        claim_report();
        rv_check_kept(0, 1, RV5_N);
      end
      "claim_low_reorder": begin
        lo_report();
        lo_check(LO_CHAN, 1, 1, 1, LO_LAST, '{1, 3}, '{2, 1});
        if (model.fills != 3) tb_fail("expected 1 and 2 filled from B and 3 recovered");
      end
      "claim_low_lost": begin
        lo_report();
        lo_check(LO_CHAN, 1, 1, 1, LO_LAST, '{1, 3}, '{2, 1});
        if (model.fills != 3) tb_fail("expected 1, 2 and 3 recovered");
      end
      "claim_low_span": begin
        lo_report();
        lo_check(0, 989, 1, 989, LS_BASE + LS_TAIL, '{989}, '{LS_BASE - 989});
        lo_check(1, 989, 1, 989, LS_BASE + LS_RUN + LS_TAIL, '{989}, '{LS_BASE + LS_RUN + 1 - 989});
      end
      "claim_low_cut": begin
        lo_report();
        lo_check(0, 6, 1, 6, LC_LAST, '{6}, '{4});
        lo_check(1, 5, 1, 5, LC_LAST, '{5}, '{5});
      end
      "claim_low_jump": begin
        lo_report();
        lo_check(0, LJ_CLAIM, 1, LJ_CLAIM, LJ_LAST, '{}, '{});
        lo_check(1, LJ_LOW, 1, LJ_LOW, LJ_LAST, '{LJ_LOW}, '{LJ_CLAIM - LJ_LOW});
      end
      "claim_low_succ": begin
        lo_report();
        lo_check(10, LA_LOW, 1, LA_LOW, LA_LAST, '{LA_LOW, LA_CLAIM + 17}, '{LA_CLAIM + 17 - LA_LOW, 1});
      end
      "claim_low_renew": begin
        lo_report();
        lo_check(0, 5, 1, 5, LR_LAST, '{5}, '{16});
      end
      "claim_low_above": begin
        lo_report();
        lo_check(0, 1, 1, 1, LH_LAST, '{1}, '{1});
        lo_check_requests(0, '{1}, '{1});
        lo_check(1, 1, 1, 1, LH_LAST, '{1}, '{2});
        lo_check_requests(1, '{1}, '{2});
        if (model.fills != 3) tb_fail("expected 1 recovered on channel 0, and 1 and 2 on channel 1");
      end
      "claim_low_aged": begin
        lo_report();
        for (int c = 0; c < 2; c++) begin
          lo_check(c, 1, 1, 1, LG_LAST, '{1, 3}, '{2, 1});
          lo_check_requests(c, '{1, 3}, '{2, 1});
        end
        if (model.fills != 6) tb_fail("expected 1 to 3 recovered on both channels");
      end
      "claim_low_min": begin
        lo_report();
        lo_check(0, 1, 1, 1, LM_LAST, '{1, 7}, '{6, 1});
        lo_check_requests(0, '{1, 7}, '{6, 1});
        lo_check(1, 1, 1, 1, LM_LAST, '{1}, '{3});
        lo_check_requests(1, '{1}, '{3});
        if (model.fills != 10) tb_fail("expected 1 to 7 recovered on channel 0, and 1 to 3 on channel 1");
      end
      "claim_low_same": begin
        lo_report();
        lo_check(LO_CHAN, 1, 1, 1, LE_LAST, '{1}, '{3});
        lo_check_requests(LO_CHAN, '{1}, '{3});
        if (model.fills != 3) tb_fail("expected 1 to 3 recovered");
      end
      "claim_replaced_low", "claim_replaced_reach": begin
        lo_report();
        lo_check(LO_CHAN, 2, 1, 2, RP_LAST, '{2}, '{3});
        lo_check_requests(LO_CHAN, '{2}, '{3});
        if (model.fills != 3) tb_fail("expected 2 to 4 recovered");
      end
      "claim_replaced_below": begin
        lo_report();
        lo_check(LO_CHAN, 2, 1, 2, RB_LAST, '{2}, '{1});
        lo_check_requests(LO_CHAN, '{2}, '{1});
        if (model.fills != 1) tb_fail("expected 2 recovered");
      end
      "claim_replaced_aged": begin
        lo_report();
        lo_check(LO_CHAN, 1, 1, 1, RG_LAST, '{1}, '{1});
        lo_check_requests(LO_CHAN, '{1}, '{1});
        if (model.fills != 1) tb_fail("expected 1 recovered");
      end
      "claim_accept_above": begin
        lo_report();
        lo_check(LO_CHAN, 2, 1, 2, RA_LAST, '{2, 5}, '{3, 1});
        lo_check_requests(LO_CHAN, '{2, 5}, '{3, 1});
        if (model.fills != 4) tb_fail("expected 2 to 5 recovered");
      end
      "claim_down_loss": begin
        int jumps;
        longint unsigned due;
        jumps = model.verdicts[AW_VERDICT_JUMP];
        due = dl_reveal + cfg_gap_timer + 64'd1_000;
        lo_report();
        $display("jumps %0d, applied %0d, recovered %0d, resyncs %0d, request frames %0d", jumps,
                 stub.applied, model.fills, claim_all_resyncs(), rtx_frames);
        $display("declared %0d ns after the reveal (by overflow %0d); first request beat at %0d ns, due at %0d ns, %0d cycles after ptp_time reached it",
                 dl_decl_at - dl_reveal, model.overflow_declares, dl_req_at - dl_reveal,
                 due - dl_reveal, dl_req_cycle - dl_due_cycle);
        if (stub.applied + model.fills != DL_LAST)
          tb_fail($sformatf("%0d applied and %0d recovered, expected %0d in all", stub.applied,
                            model.fills, DL_LAST));
        // per sequence only without a resync, which restarts the applied record
        if (claim_all_resyncs() != 0 || stub.resynced != 0) begin
          tb_fail($sformatf("channel %0d resynced %0d times, the last at %0d", DL_CHAN, stub.resynced,
                            stub.resync_seq[DL_CHAN]));
        end else begin
          lo_check(DL_CHAN, 0, 0, 1, DL_LAST, '{DL_LOSS_LO}, '{DL_LOSS_N});
          lo_check_requests(DL_CHAN, '{DL_LOSS_LO}, '{DL_LOSS_N});
        end
        if (jumps != 0) tb_fail($sformatf("%0d packets dropped as forward jumps, expected none", jumps));
        if (model.fills != DL_LOSS_N) tb_fail($sformatf("%0d recovered, expected %0d", model.fills, DL_LOSS_N));
        // the overflow declares ahead of every timer rule
        if (model.overflow_declares != 1 || dl_reveal == 0 || dl_decl_at == 0 ||
            dl_decl_at - dl_reveal >= cfg_gap_timer)
          tb_fail("expected the hole declared once by the window's overflow, before the gap timer");
        // sent when ptp_time reaches the due time, its first beat within 16 cycles
        if (rtx_frames != 1) tb_fail($sformatf("%0d request frames, expected one", rtx_frames));
        if (dl_req_cycle == 0 || dl_due_cycle == 0 || dl_req_at < due || dl_req_cycle > dl_due_cycle + 16)
          tb_fail("the request did not leave within 16 cycles of the reveal plus GAP_TIMER plus 1 us");
        if (dut.cfg_retry_timer != 32'd250_000) tb_fail("the retry timer is not at its default");
      end
      "overflow_sustained": begin
        int jumps;
        jumps = model.verdicts[AW_VERDICT_JUMP];
        lo_report();
        $display("jumps %0d, declared by overflow %0d, applied %0d, recovered %0d, resyncs %0d, resync events %0d",
                 jumps, model.overflow_declares, stub.applied, model.fills, claim_all_resyncs(),
                 ov_resyncs(DL_CHAN));
        if (jumps != 0) tb_fail($sformatf("%0d packets dropped as forward jumps, expected none", jumps));
        if (claim_all_resyncs() != 0 || stub.resynced != 0 || ov_resyncs(DL_CHAN) != 0)
          tb_fail("expected no resync");
        else lo_check(DL_CHAN, 0, 0, 1, OS_LAST, '{DL_LOSS_LO}, '{DL_LOSS_N});
        if (model.overflow_declares != 1 || model.fills != DL_LOSS_N ||
            stub.applied + model.fills != OS_LAST)
          tb_fail($sformatf("expected one declaration by overflow and %0d packets applied once, %0d of them recovered",
                            OS_LAST, DL_LOSS_N));
      end
      "overflow_lead": begin
        int jumps;
        jumps = model.verdicts[AW_VERDICT_JUMP];
        lo_report();
        $display("jumps %0d, declared by overflow %0d, by evidence %0d, applied %0d, filled %0d, resyncs %0d, request frames %0d",
                 jumps, model.overflow_declares, model.evidence_declares, stub.applied, model.fills,
                 claim_all_resyncs(), rtx_frames);
        if (jumps != 0) tb_fail($sformatf("%0d packets dropped as forward jumps, expected none", jumps));
        if (claim_all_resyncs() != 0 || stub.resynced != 0 || ov_resyncs(OL_CHAN) != 0)
          tb_fail("expected no resync");
        else lo_check(OL_CHAN, 0, 0, 1, OL_LAST, '{OL_LOST}, '{1});
        if (model.overflow_declares != 1 || model.fills != 1)
          tb_fail("expected the hole declared by the overflow and filled by B's copy");
        if (rtx_frames != 0 || lo_requested[OL_CHAN].size() != 0)
          tb_fail($sformatf("%0d request frames for a gap filled before its due time", rtx_frames));
      end
      "overflow_noslot": begin
        int jumps;
        jumps = model.verdicts[AW_VERDICT_JUMP];
        $display("jumps %0d, declared by overflow %0d, gap recovery resyncs %0d, resync events of channel %0d: no slot %0d, claim %0d, all %0d; request frames %0d",
                 jumps, model.overflow_declares, model.gap_resyncs, DL_CHAN,
                 ov_resync_events[DL_CHAN][AW_RSY_NO_SLOT], ov_resync_events[DL_CHAN][AW_RSY_CLAIM],
                 ov_resyncs(DL_CHAN), rtx_frames);
        if (forged_applied != 0) tb_fail("a forged packet was applied");
        // the claim and at least its 16 successors are dropped, and none accepts
        if (jumps < 1 + AW_JUMP_SUCC)
          tb_fail($sformatf("%0d packets dropped as forward jumps, expected the claim and its %0d successors at least",
                            jumps, AW_JUMP_SUCC));
        if (model.overflow_declares != 0 || model.resyncs[AW_RSY_CLAIM] != 0 || lo_claim_events[DL_CHAN] != 0)
          tb_fail("expected no declaration by overflow and no accepted claim");
        // both holes are declared by the timer and resync for want of a slot
        if (model.gap_resyncs != 2 || ov_resync_events[DL_CHAN][AW_RSY_NO_SLOT] != 2 ||
            ov_resyncs(DL_CHAN) != 2 || stub.resynced != 0)
          tb_fail("expected two resyncs of channel 0 for want of a gap slot, cause 3, and no other");
        lo_check(DL_CHAN, 0, 0, 1, DL_LAST, '{DL_LOSS_LO, DL_LOSS_LO + 1024}, '{DL_LOSS_N, jumps});
        if (lo_requested[DL_CHAN].size() != 0)
          tb_fail($sformatf("channel %0d: %0d sequences requested without a gap slot", DL_CHAN,
                            lo_requested[DL_CHAN].size()));
        // the 8 held gaps keep their slots, each with its first request only
        for (int c = 1; c <= NS_HELD_GAPS; c++) begin
          lo_check(c, 0, 0, 1, 3, '{2}, '{1});
          lo_check_requests(c, '{2}, '{1});
          if (ov_resyncs(c) != 0) tb_fail($sformatf("channel %0d resynced", c));
        end
        if (rtx_frames != NS_HELD_GAPS)
          tb_fail($sformatf("%0d request frames, expected one for each held gap", rtx_frames));
        foreach (model.gap_v[k])
          if (!model.gap_v[k]) tb_fail($sformatf("gap slot %0d was freed", k));
      end
      "claim_rv5_stale_jump": begin
        claim_report();
        if (model.resyncs[AW_RSY_CLAIM] != 1 || claim_all_resyncs() != 1 ||
            stub.resync_seq[0] != RV5_JUMP_AT)
          tb_fail("expected one claim resync, at the jump");
        rv_check_kept(0, RV5_JUMP_AT, RV5_JUMP_AT + RV5_JUMP_N - 1);
      end
      default: ;
    endcase
  endfunction
