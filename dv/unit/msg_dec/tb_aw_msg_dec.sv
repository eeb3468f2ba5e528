`timescale 1ns / 1ps

module tb_aw_msg_dec;

  `include "aw_defs.vh"

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int QUEUE_CAP = 6;
  localparam int IDLE_LIMIT = 16;

  typedef struct {
    logic [AW_CHAN_W-1:0] chan;
    logic [AW_SEQ_W-1:0] seq;
    logic [AW_EPOCH_W-1:0] epoch;
    logic [AW_MCNT_W-1:0] mcnt;
    logic [AW_MSG_BITS-1:0] msgs[$];
  } packet_t;

  typedef struct {
    logic [AW_OP_W-1:0] op;
    logic [AW_CHAN_W-1:0] chan;
    logic [AW_SEQ_W-1:0] seq;
    logic [AW_EPOCH_W-1:0] epoch;
    logic [AW_INST_ID_W-1:0] inst;
    logic [AW_STATUS_W-1:0] status;
    logic [AW_PRICE_W-1:0] bid_px;
    logic [AW_QTY_W-1:0] bid_qty;
    logic [AW_PRICE_W-1:0] ask_px;
    logic [AW_QTY_W-1:0] ask_qty;
    logic last;
  } op_t;

  // packets and their expected ops, from the message format
  class packet_gen;
    int unsigned max_mcnt = AW_MSG_MAX;
    int unsigned empty_percent = 10;
    bit full_only = 1'b0;

    function automatic logic [AW_MSG_BITS-1:0] message();
      logic [AW_MSG_BITS-1:0] msg;
      logic [7:0] msg_type;
      for (int word = 0; word < AW_MSG_BITS / 32; word++) msg[word*32+:32] = $urandom();
      msg_type = 8'($urandom_range(4, 1));
      msg[AW_MSG_TYPE_LSB+:8] = msg_type;
      msg[AW_MSG_LEN_LSB+:8] = AW_MSG_BYTES;
      if (msg_type != AW_MSG_HEARTBEAT) begin
        msg[AW_MSG_STATUS_LSB+:8] = 8'($urandom_range(1));
      end
      return msg;
    endfunction

    function automatic packet_t make(logic [AW_CHAN_W-1:0] chan, logic [AW_SEQ_W-1:0] seq);
      packet_t pkt;
      pkt.chan  = chan;
      pkt.seq   = seq;
      pkt.epoch = AW_EPOCH_W'($urandom());
      if (full_only) begin
        pkt.mcnt = AW_MCNT_W'(max_mcnt);
      end else if ($urandom_range(99) < empty_percent) begin
        pkt.mcnt = '0;
      end else if ($urandom_range(3) == 0) begin
        pkt.mcnt = AW_MCNT_W'(max_mcnt);
      end else begin
        pkt.mcnt = AW_MCNT_W'($urandom_range(max_mcnt, 1));
      end
      for (int index = 0; index < pkt.mcnt; index++) pkt.msgs.push_back(message());
      return pkt;
    endfunction

    static function automatic logic [AW_OP_W-1:0] op_of(logic [7:0] msg_type);
      case (msg_type)
        AW_MSG_QUOTE: return AW_OP_QUOTE;
        AW_MSG_STATUS: return AW_OP_STATUS;
        AW_MSG_SNAPSHOT: return AW_OP_SNAPSHOT;
        default: return AW_OP_HEARTBEAT;
      endcase
    endfunction

    static function automatic void expected(packet_t pkt, ref op_t ops[$]);
      op_t op;
      op = '{default: '0};
      op.chan = pkt.chan;
      op.seq = pkt.seq;
      op.epoch = pkt.epoch;
      if (pkt.mcnt == 0) begin
        op.op   = AW_OP_NONE;
        op.last = 1'b1;
        ops.push_back(op);
        return;
      end
      foreach (pkt.msgs[index]) begin
        op.op = op_of(pkt.msgs[index][AW_MSG_TYPE_LSB+:8]);
        op.inst = pkt.msgs[index][AW_MSG_INST_LSB+:AW_INST_ID_W];
        op.status = pkt.msgs[index][AW_MSG_STATUS_LSB+:AW_STATUS_W];
        op.bid_px = pkt.msgs[index][AW_MSG_BID_PX_LSB+:AW_PRICE_W];
        op.bid_qty = pkt.msgs[index][AW_MSG_BID_QTY_LSB+:AW_QTY_W];
        op.ask_px = pkt.msgs[index][AW_MSG_ASK_PX_LSB+:AW_PRICE_W];
        op.ask_qty = pkt.msgs[index][AW_MSG_ASK_QTY_LSB+:AW_QTY_W];
        op.last = (index == pkt.mcnt - 1);
        ops.push_back(op);
      end
    endfunction
  endclass

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [AW_N_CHAN-1:0] pb_chan_ready = '0;
  logic dec_pop_valid;
  logic pb_pop_ready = 1'b0;
  logic [AW_CHAN_W-1:0] dec_pop_chan;
  logic pb_cell_valid = 1'b0;
  logic dec_cell_ready;
  logic [AW_CELL_BITS-1:0] pb_cell_data = '0;
  logic pb_cell_first = 1'b0;
  logic pb_cell_last = 1'b0;
  logic [AW_CHAN_W-1:0] pb_cell_chan = '0;
  logic [AW_SEQ_W-1:0] pb_cell_seq = '0;
  logic [AW_EPOCH_W-1:0] pb_cell_epoch = '0;
  logic [AW_MCNT_W-1:0] pb_cell_mcnt = '0;
  logic dec_op_valid;
  logic tbl_op_ready = 1'b0;
  logic [AW_OP_W-1:0] dec_op_type;
  logic [AW_CHAN_W-1:0] dec_op_chan;
  logic [AW_SEQ_W-1:0] dec_op_seq;
  logic [AW_EPOCH_W-1:0] dec_op_epoch;
  logic [AW_INST_ID_W-1:0] dec_op_inst;
  logic [AW_STATUS_W-1:0] dec_op_status;
  logic [AW_PRICE_W-1:0] dec_op_bid_px;
  logic [AW_QTY_W-1:0] dec_op_bid_qty;
  logic [AW_PRICE_W-1:0] dec_op_ask_px;
  logic [AW_QTY_W-1:0] dec_op_ask_qty;
  logic dec_op_last;

  always #(HALF_PERIOD) clk = ~clk;

  aw_msg_dec u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .pb_chan_ready (pb_chan_ready),
      .dec_pop_valid (dec_pop_valid),
      .pb_pop_ready  (pb_pop_ready),
      .dec_pop_chan  (dec_pop_chan),
      .pb_cell_valid (pb_cell_valid),
      .dec_cell_ready(dec_cell_ready),
      .pb_cell_data  (pb_cell_data),
      .pb_cell_first (pb_cell_first),
      .pb_cell_last  (pb_cell_last),
      .pb_cell_chan  (pb_cell_chan),
      .pb_cell_seq   (pb_cell_seq),
      .pb_cell_epoch (pb_cell_epoch),
      .pb_cell_mcnt  (pb_cell_mcnt),
      .dec_op_valid  (dec_op_valid),
      .tbl_op_ready  (tbl_op_ready),
      .dec_op_type   (dec_op_type),
      .dec_op_chan   (dec_op_chan),
      .dec_op_seq    (dec_op_seq),
      .dec_op_epoch  (dec_op_epoch),
      .dec_op_inst   (dec_op_inst),
      .dec_op_status (dec_op_status),
      .dec_op_bid_px (dec_op_bid_px),
      .dec_op_bid_qty(dec_op_bid_qty),
      .dec_op_ask_px (dec_op_ask_px),
      .dec_op_ask_qty(dec_op_ask_qty),
      .dec_op_last   (dec_op_last)
  );

  // settings
  string test_name;
  int unsigned packets_target;
  longint unsigned max_cycles;
  int unsigned arrive_percent = 20;
  int unsigned pop_ready_percent = 75;
  int unsigned op_ready_percent = 100;
  int unsigned cell_gap_min = 1;
  int unsigned cell_gap_max = 1;
  int unsigned pop_latency_min = 1;
  int unsigned pop_latency_max = 4;
  bit source_enable = 1'b1;
  int unsigned revoke_percent = 0;
  int unsigned arrive_chans = AW_N_CHAN;
  int unsigned pop_credit = 4;
  bit ram_shared = 1'b0;

  // buffer-like source state
  packet_gen gen;
  packet_t chan_q[AW_N_CHAN][$];
  logic [AW_SEQ_W-1:0] chan_seq[AW_N_CHAN];
  bit streaming = 1'b0;
  packet_t flight_pkt[$];
  longint unsigned flight_due[$];
  packet_t stream_pkt;
  int unsigned stream_cell = 0;
  int unsigned stream_cells = 0;
  int unsigned stream_wait = 0;

  // scoreboard
  op_t exp_ops[$];
  logic [AW_N_CHAN-1:0] ready_last_edge = '0;
  logic pop_valid_last_edge = 1'b0;
  logic pop_fire_last_edge = 1'b0;
  logic pop_lost_last_edge = 1'b0;
  logic [AW_CHAN_W-1:0] pop_chan_last_edge = '0;
  logic [AW_CHAN_W-1:0] rr_next = '0;
  longint unsigned edge_count = 0;
  int unsigned errors = 0;
  longint unsigned packets_popped = 0;
  longint unsigned ops_seen = 0;
  longint unsigned packets_done = 0;
  longint unsigned cells_taken = 0;
  longint unsigned resets_done = 0;
  longint unsigned withdrawn = 0;
  int unsigned idle_cycles = 0;

  function automatic void fail(string text);
    errors++;
    $error("tb_aw_msg_dec: %s", text);
  endfunction

  function automatic logic [AW_CELL_BITS-1:0] cell_data(packet_t pkt, int unsigned cell_index);
    logic [AW_CELL_BITS-1:0] data;
    for (int word = 0; word < AW_CELL_BITS / 32; word++) data[word*32+:32] = $urandom();
    for (int half = 0; half < 2; half++) begin
      if (2 * cell_index + half < pkt.mcnt)
        data[half*AW_MSG_BITS+:AW_MSG_BITS] = pkt.msgs[2*cell_index+half];
    end
    return data;
  endfunction

  function automatic void present_cell();
    pb_cell_valid <= 1'b1;
    pb_cell_data  <= cell_data(stream_pkt, stream_cell);
    pb_cell_first <= (stream_cell == 0);
    pb_cell_last  <= (stream_cell == stream_cells - 1);
    pb_cell_chan  <= stream_pkt.chan;
    pb_cell_seq   <= stream_pkt.seq;
    pb_cell_epoch <= stream_pkt.epoch;
    pb_cell_mcnt  <= stream_pkt.mcnt;
  endfunction

  function automatic void check_op();
    op_t exp;
    if (exp_ops.size() == 0) begin
      fail("op with none expected");
      return;
    end
    exp = exp_ops.pop_front();
    ops_seen++;
    if (exp.last) packets_done++;
    if ((dec_op_type !== exp.op) || (dec_op_chan !== exp.chan) || (dec_op_seq !== exp.seq) ||
        (dec_op_epoch !== exp.epoch) || (dec_op_last !== exp.last)) begin
      fail($sformatf(
           "op got type %0d chan %0d seq %0d epoch %0d last %0d, expected %0d %0d %0d %0d %0d",
           dec_op_type,
           dec_op_chan,
           dec_op_seq,
           dec_op_epoch,
           dec_op_last,
           exp.op,
           exp.chan,
           exp.seq,
           exp.epoch,
           exp.last
           ));
    end
    if ((exp.op != AW_OP_NONE) && ((dec_op_inst !== exp.inst) || (dec_op_status !== exp.status) ||
        (dec_op_bid_px !== exp.bid_px) || (dec_op_bid_qty !== exp.bid_qty) ||
        (dec_op_ask_px !== exp.ask_px) || (dec_op_ask_qty !== exp.ask_qty))) begin
      fail($sformatf(
           "op fields of seq %0d: inst %h/%h status %h/%h bid %h/%h %h/%h ask %h/%h %h/%h",
           exp.seq,
           dec_op_inst,
           exp.inst,
           dec_op_status,
           exp.status,
           dec_op_bid_px,
           exp.bid_px,
           dec_op_bid_qty,
           exp.bid_qty,
           dec_op_ask_px,
           exp.ask_px,
           dec_op_ask_qty,
           exp.ask_qty
           ));
    end
  endfunction

  // round robin: first ready channel at or after the one after the last pop
  function automatic logic [AW_CHAN_W-1:0] rr_pick(logic [AW_N_CHAN-1:0] ready);
    for (int offset = 0; offset < AW_N_CHAN; offset++) begin
      if (ready[AW_CHAN_W'(rr_next+offset)]) return AW_CHAN_W'(rr_next + offset);
    end
    return '0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_ops.delete();
      streaming = 1'b0;
      flight_pkt.delete();
      flight_due.delete();
      stream_wait = 0;
      pb_cell_valid <= 1'b0;
      pb_pop_ready  <= 1'b0;
      tbl_op_ready  <= 1'b0;
      rr_next = '0;
      pop_valid_last_edge = 1'b0;
      pop_fire_last_edge = 1'b0;
      pop_lost_last_edge = 1'b0;
      idle_cycles = 0;
    end else begin
      edge_count++;
      step();
    end
  end

  // cell ram slots left by receiver writes, three in every eight cycles
  function automatic bit ram_free();
    return !ram_shared || ((edge_count % 8) >= 3);
  endfunction

  task automatic step();
    packet_t pkt;
    logic [AW_CHAN_W-1:0] chan;
    logic [AW_N_CHAN-1:0] pick_ready;
    bit pop_fire;
    bit pop_lost;

    // op handshake
    if (dec_op_valid && tbl_op_ready) check_op();

    // a new pop request shows the round robin pick of the cycle before,
    // leaving out a channel popped in that cycle
    pick_ready = ready_last_edge;
    if (pop_fire_last_edge) pick_ready[pop_chan_last_edge] = 1'b0;
    if (dec_pop_valid && (!pop_valid_last_edge || pop_fire_last_edge || pop_lost_last_edge)) begin
      if (dec_pop_chan !== rr_pick(pick_ready)) begin
        fail($sformatf(
             "pop of channel %0d, round robin gives %0d (ready %h)",
             dec_pop_chan,
             rr_pick(
                 pick_ready
             ),
             pick_ready
             ));
      end
    end

    // cell handshake
    if (pb_cell_valid && dec_cell_ready) begin
      cells_taken++;
      stream_cell++;
      pb_cell_valid <= 1'b0;
      if (stream_cell == stream_cells) streaming = 1'b0;
      stream_wait = $urandom_range(cell_gap_max, cell_gap_min);
    end

    // a pop on a channel whose ready fell is withdrawn, not taken
    pop_lost = dec_pop_valid && !pb_chan_ready[dec_pop_chan];
    if (pop_lost) withdrawn++;

    // pop handshake: packets stream in pop order after the pop latency
    pop_fire = dec_pop_valid && pb_pop_ready && pb_chan_ready[dec_pop_chan];
    if (pop_fire) begin
      if (chan_q[dec_pop_chan].size() == 0) begin
        fail($sformatf("pop of empty channel %0d", dec_pop_chan));
      end else begin
        pkt = chan_q[dec_pop_chan].pop_front();
        packet_gen::expected(pkt, exp_ops);
        flight_pkt.push_back(pkt);
        flight_due.push_back(edge_count + $urandom_range(pop_latency_max, pop_latency_min));
        packets_popped++;
        rr_next = dec_pop_chan + 1'b1;
      end
    end

    // next packet
    if (!streaming && (flight_pkt.size() != 0) && (edge_count >= flight_due[0])) begin
      stream_pkt = flight_pkt.pop_front();
      void'(flight_due.pop_front());
      streaming = 1'b1;
      stream_cell = 0;
      stream_cells = (stream_pkt.mcnt == 0) ? 1 : (stream_pkt.mcnt + 1) / 2;
      if (stream_wait == 0) stream_wait = 1;
    end

    // next cell after its gap
    if (streaming && (!pb_cell_valid || dec_cell_ready)) begin
      if (stream_wait > 1) begin
        stream_wait--;
      end else if ((stream_wait == 1) && ram_free()) begin
        stream_wait = 0;
        present_cell();
      end
    end

    // a ready channel is popped once the previous packet has streamed
    if ((pb_chan_ready != 0) && !streaming && (flight_pkt.size() == 0) && !dec_pop_valid) begin
      idle_cycles++;
      if (idle_cycles == IDLE_LIMIT) begin
        fail($sformatf("no pop for %0d cycles with channels ready (%h)", IDLE_LIMIT, pb_chan_ready
             ));
        $fatal(1, "tb_aw_msg_dec: decoder stalled");
      end
    end else begin
      idle_cycles = 0;
    end

    // arrivals
    if (source_enable && ($urandom_range(99) < arrive_percent)) begin
      chan = AW_CHAN_W'($urandom_range(arrive_chans - 1));
      if (chan_q[chan].size() < QUEUE_CAP) begin
        pkt = gen.make(chan, chan_seq[chan]);
        chan_seq[chan]++;
        chan_q[chan].push_back(pkt);
      end
    end

    ready_last_edge = pb_chan_ready;
    pop_valid_last_edge = dec_pop_valid;
    pop_fire_last_edge = pop_fire;
    pop_lost_last_edge = pop_lost;
    pop_chan_last_edge = dec_pop_chan;
    for (int index = 0; index < AW_N_CHAN; index++) begin
      pb_chan_ready[index] <= (chan_q[index].size() != 0);
    end

    // the buffer's ready is registered, and a popped channel is not ready
    // again until its next head is read
    if (pop_fire) pb_chan_ready[dec_pop_chan] <= 1'b0;

    // the buffer takes a channel's ready away when a gap opens ahead of its
    // queued packets or the queue is freed
    if ((revoke_percent != 0) && dec_pop_valid && ($urandom_range(99) < revoke_percent)) begin
      pb_chan_ready[dec_pop_chan] <= 1'b0;
    end
    // pop ready falls for a cycle after each pop, and the job queue gives a
    // credit per packet popped and not yet streamed
    pb_pop_ready <= ($urandom_range(
        99
    ) < pop_ready_percent) && !pop_fire && ((flight_pkt.size() + int'(streaming)) < pop_credit);
    tbl_op_ready <= ($urandom_range(99) < op_ready_percent);
  endtask

  task automatic do_reset(bit in_traffic);
    if (in_traffic) begin
      @(negedge clk);
      #(0.4ns);
    end
    rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #(0.4ns);
    rst_n = 1'b1;
    resets_done++;
  endtask

  task automatic drain();
    source_enable = 1'b0;
    while ((pb_chan_ready != 0) || streaming || (flight_pkt.size() != 0) || (exp_ops.size() != 0) ||
           dec_op_valid) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    source_enable = 1'b1;
  endtask

  // ops per cycle with every channel backlogged and the table always ready
  task automatic measure(string label, output real rate);
    longint unsigned start_ops;
    longint unsigned start_edge;
    source_enable = 1'b1;
    arrive_percent = 100;
    op_ready_percent = 100;
    pop_ready_percent = 100;
    repeat (400) @(posedge clk);
    start_ops  = ops_seen;
    start_edge = edge_count;
    repeat (8000) @(posedge clk);
    rate = real'(ops_seen - start_ops) / real'(edge_count - start_edge);
    $display("tb_aw_msg_dec: %s: %0d ops in %0d cycles, %0.4f ops per cycle", label,
             ops_seen - start_ops, edge_count - start_edge, rate);
  endtask

  task automatic run_random();
    int unsigned phase;
    int unsigned reset_at;
    reset_at = packets_target / 2;
    phase = 0;
    while (packets_popped < packets_target) begin
      repeat (300) @(posedge clk);
      phase++;
      // every third phase starts empty and stays sparse, so the decoder often
      // waits with no channel ready before the next arrival
      if (phase % 3 == 0) begin
        drain();
        arrive_percent = 1;
      end else begin
        arrive_percent = $urandom_range(60, 5);
      end
      op_ready_percent = (phase % 4 == 0) ? 100 : $urandom_range(100, 20);
      pop_ready_percent = $urandom_range(100, 30);
      cell_gap_min = 1;
      cell_gap_max = $urandom_range(4, 1);
      pop_latency_max = $urandom_range(6, 1);
      if ((reset_at != 0) && (packets_popped >= reset_at)) begin
        reset_at = 0;
        do_reset(1'b1);
      end
    end
    drain();
  endtask

  task automatic run_throughput();
    real rate_full;
    real rate_half;
    real rate_long;
    gen.empty_percent = 0;
    gen.max_mcnt = AW_MSG_MAX;
    pop_latency_max = 2;
    cell_gap_min = 1;
    cell_gap_max = 1;
    measure("cells back to back", rate_full);
    cell_gap_min = 2;
    cell_gap_max = 2;
    measure("one cell per 2 cycles", rate_half);
    gen.full_only = 1'b1;
    gen.max_mcnt  = AW_MSG_MAX - 1;
    measure("one cell per 2 cycles, 44 messages a packet", rate_long);
    drain();
    if (rate_half < 0.9) fail("below 0.9 ops per cycle at one cell per 2 cycles");
  endtask

  // single-cell packets per cycle, with the table always ready
  task automatic measure_packets(string label, int unsigned chans, output real rate);
    longint unsigned start_packets;
    longint unsigned start_edge;
    arrive_chans = chans;
    source_enable = 1'b1;
    arrive_percent = 100;
    op_ready_percent = 100;
    pop_ready_percent = 100;
    repeat (400) @(posedge clk);
    start_packets = packets_done;
    start_edge = edge_count;
    repeat (8000) @(posedge clk);
    rate = real'(packets_done - start_packets) / real'(edge_count - start_edge);
    $display("tb_aw_msg_dec: %s: %0d packets in %0d cycles, %0.4f packets per cycle", label,
             packets_done - start_packets, edge_count - start_edge, rate);
    drain();
  endtask

  // pop latency and cell ram sharing as in the packet buffer
  task automatic run_packet_rate();
    real rate_one;
    real rate_many;
    gen.empty_percent = 0;
    gen.max_mcnt = 2;
    pop_latency_min = 5;
    pop_latency_max = 5;
    cell_gap_min = 1;
    cell_gap_max = 1;
    ram_shared = 1'b1;
    measure_packets("one channel", 1, rate_one);
    measure_packets("32 channels", AW_N_CHAN, rate_many);
    if (rate_one < 0.25) fail("one channel below one single-cell packet per 4 cycles");
    if (rate_many < 0.25) fail("32 channels below one single-cell packet per 4 cycles");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("packets=%d", packets_target)) packets_target = 3000;
    if (!$value$plusargs("revoke=%d", revoke_percent)) revoke_percent = 0;
    max_cycles = 64'(packets_target) * 200 + 40000;
    gen = new();
    foreach (chan_seq[index]) chan_seq[index] = 64'(index) << 32;
    do_reset(1'b0);
    case (test_name)
      "throughput": run_throughput();
      "packet_rate": run_packet_rate();
      default: run_random();
    endcase
    $display(
        "tb_aw_msg_dec: test %s: %0d packets, %0d cells, %0d ops, %0d resets, %0d pops withdrawn",
        test_name, packets_popped, cells_taken, ops_seen, resets_done, withdrawn);
    if ((revoke_percent != 0) && (withdrawn == 0)) fail("no pop was withdrawn");
    if (ops_seen == 0) fail("no ops");
    if (errors != 0) $fatal(1, "tb_aw_msg_dec: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #1;
    while (edge_count < max_cycles) @(posedge clk);
    $fatal(1, "tb_aw_msg_dec: watchdog after %0d cycles", edge_count);
  end

endmodule
