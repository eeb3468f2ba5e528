// watchdog holes, close sequences, the record limit and dark channels, with orders reading them throughout
class aw_test_stale extends aw_test_credit_base;
  bit [255:0] none[$];

  function new(aw_env env);
    super.new(env);
  endfunction

  // one order every 8 cycles on each given instrument in turn
  task order_train(int inst[$], int n);
    for (int k = 0; k < n; k++) begin
      int i = inst[k%inst.size()];
      send_order(make_order(1, 0, i, mid_price(i), 1, 1 + k % 40));
    end
  endtask

  // feed B loses 1 and 3 and delivers 2 and 4; feed A delivers 1 and 3 late
  task close_sequence(int ch);
    bit [63:0] s = env.src.seq[ch];
    int inst[$] = '{ch, ch + 32, ch + 64};
    fork
      order_train(inst, 160);
      begin
        env.src.seq[ch] = s + 1;
        void'(env.src.send(ch, none, 0, 1));
        cycles(40);
        env.src.seq[ch] = s + 3;
        void'(env.src.send(ch, none, 0, 1));
        cycles(500);
        env.src.resend(ch, s, none, 1, 0);
        cycles(300);
        env.src.resend(ch, s + 2, none, 1, 0);
        env.src.resend(ch, s + 1, none, 1, 0);
        env.src.resend(ch, s + 3, none, 1, 0);
        env.src.seq[ch] = s + 4;
      end
    join
    wait_idle();
  endtask

  // 'holes' holes on feed A, feed B delivering the missing sequences after 'late' cycles
  task holes_on(int ch, int holes, int late);
    bit [63:0] s = env.src.seq[ch];
    int inst[$] = '{ch, ch + 96};
    fork
      order_train(inst, (holes * 16 + late) / 8 + 60);
      begin
        for (int k = 0; k <= holes; k++) begin
          env.src.seq[ch] = s + 2 * k;
          void'(env.src.send(ch, none, 1, 0));
        end
        cycles(late);
        for (int k = 0; k < holes; k++) env.src.resend(ch, s + 2 * k + 1, none, 0, 1);
        for (int k = 0; k <= holes; k++) env.src.resend(ch, s + 2 * k, none, 0, 1);
      end
    join
    wait_idle();
  endtask

  virtual task body();
    int inst[$];
    bring_up();
    quote_all();
    for (int k = 0; k < 8; k++) env.apb.write(16'h0408 + 16 * k, 1200 + 300 * k);
    cycles(100);

    // SR-5: the first hole closes at the commit of 2, the sequence before the next open hole
    for (int rep = 0; rep < 3; rep++) close_sequence(26);

    // DR-13: 32 holes open on one channel, filled by the other line inside the gap timer
    holes_on(24, 32, 2500);
    cycles(500);
    holes_on(24, 8, 1200);
    cycles(500);
    aw_report::measure("watchdog_overflow_expected", env.tbl.watch.overflows);

    // a dark channel comes back
    env.apb.write(16'h0020, 20000);
    fed_chans = 20;
    inst = '{25, 57};
    cycles(9000);
    order_train(inst, 10);
    void'(env.src.send(25, none));
    cycles(1200);
    order_train(inst, 10);
    quote(25, price_of(25), price_of(25) + 10);
    cycles(1200);
    order_train(inst, 10);
    env.apb.write(16'h0020, 1000000);
    wait_idle();
    aw_report::measure("stale_rejects", env.model.reason_count[8]);

    // a 33rd hole resyncs the channel from the revealing packet; no orders while its epoch moves
    begin
      bit [63:0] s = env.src.seq[23];
      for (int k = 0; k <= 33; k++) begin
        env.src.seq[23] = s + 2 * k;
        void'(env.src.send(23, none, 1, 0));
      end
      cycles(1500);
      for (int k = 0; k < 33; k++) env.src.resend(23, s + 2 * k + 1, none, 0, 1);
      cycles(1500);
      quote(23, price_of(23), price_of(23) + 10);
      cycles(600);
      inst = '{23};
      order_train(inst, 10);
      wait_idle();
    end
    aw_report::measure("hole_record_resyncs", env.tbl.watch.resyncs);
  endtask
endclass
