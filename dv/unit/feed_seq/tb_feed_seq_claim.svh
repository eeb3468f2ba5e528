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

  // a lower packet inside a run (LOW_BREAKS): B loses the last old packets, so
  // its claim at 2 is made off level, and A, level, lost 2 and claims at 3. A
  // forged 1 on B after its 2 must not break B's run, so B's 3 confirms A's
  // claim with that run and the channel resyncs at 2, which is recovered.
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
  // arrives off level but only grows the forged claim's run. A claim made
  // level never lends its run, so B's 3 confirms A's claim at 3, and 2 is
  // given up.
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

  // claim scenarios of this file, by test name
  task automatic claim_scenario(string name, output bit found);
    found = 1'b1;
    case (name)
      "claim_run_low": sc_claim_run_low();
      "claim_run_start": sc_claim_run_start();
      "claim_forged_level": sc_claim_forged_level();
      "claim_jump_keep": sc_claim_jump_keep();
      "claim_aged_next": sc_claim_aged_next();
      default: found = 1'b0;
    endcase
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
            stub.resync_seq[0] != 2 || model.fills != 1 || stub.next_apply[0] != 3 + CRL_NEW)
          tb_fail("expected one claim resync at 2, with 2 recovered and every later packet applied");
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
            stub.resync_seq[0] != 3 || stub.declared != 1 || stub.next_apply[0] != 3 + CFL_NEW)
          tb_fail("expected one claim resync at 3, with 2 given up and every later packet applied");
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
      default: ;
    endcase
  endfunction
