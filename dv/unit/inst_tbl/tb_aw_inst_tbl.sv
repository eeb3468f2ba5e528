`timescale 1ns / 1ps

module tb_aw_inst_tbl #(
    parameter int N_INST = 64
);

  import aw_inst_tbl_tb_pkg::*;

  localparam int INST_W = $clog2(N_INST);
  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int READ_SPACING = 8;
  localparam int READ_DATA_EDGE = 2;
  localparam int N_HOT = 6;
  localparam int HOT_CHANS = 4;
  localparam int HISTORY = 12;

  typedef struct {
    int unsigned inst;
    longint unsigned edge_r;
    bit snapped;
    entry_t expected;
  } order_read_t;

  typedef enum {
    APB_IDLE,
    APB_REQ,
    APB_WAIT
  } apb_state_e;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tbl_init_done;
  logic [AW_N_CLASS*AW_BAND_W-1:0] cfg_class_band = '0;
  epochs_t seq_chan_epoch = '0;
  logic dec_op_valid = 1'b0;
  logic tbl_op_ready;
  logic [AW_OP_W-1:0] dec_op_type = '0;
  logic [AW_CHAN_W-1:0] dec_op_chan = '0;
  logic [AW_SEQ_W-1:0] dec_op_seq = '0;
  logic [AW_EPOCH_W-1:0] dec_op_epoch = '0;
  logic [AW_INST_ID_W-1:0] dec_op_inst = '0;
  logic [AW_STATUS_W-1:0] dec_op_status = '0;
  logic [AW_PRICE_W-1:0] dec_op_bid_px = '0;
  logic [AW_QTY_W-1:0] dec_op_bid_qty = '0;
  logic [AW_PRICE_W-1:0] dec_op_ask_px = '0;
  logic [AW_QTY_W-1:0] dec_op_ask_qty = '0;
  logic dec_op_last = 1'b0;
  logic rp_tbl_rd_valid = 1'b0;
  logic [INST_W-1:0] rp_tbl_rd_inst = '0;
  entry_t tbl_rp_rd_data;
  logic ctl_tbl_req_valid = 1'b0;
  logic tbl_ctl_req_ready;
  logic [1:0] ctl_tbl_cmd = '0;
  logic [INST_W-1:0] ctl_tbl_addr = '0;
  logic [AW_CHAN_W-1:0] ctl_tbl_chan = '0;
  logic [AW_CLASS_W-1:0] ctl_tbl_class = '0;
  logic tbl_ctl_rsp_valid;
  entry_t tbl_ctl_rdata;
  logic tbl_cm_valid;
  logic [AW_CHAN_W-1:0] tbl_cm_chan;
  logic [AW_SEQ_W-1:0] tbl_cm_seq;
  logic [AW_EPOCH_W-1:0] tbl_cm_epoch;
  logic [AW_INST_ID_W-1:0] tbl_cm_inst;
  logic [AW_OP_W-1:0] tbl_cm_op;
  logic tbl_cm_unknown;
  logic tbl_cm_last;
  logic tbl_sweep_pass;

  always #(HALF_PERIOD) clk = ~clk;

  aw_inst_tbl #(
      .N_INST(N_INST)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl_init_done    (tbl_init_done),
      .cfg_class_band   (cfg_class_band),
      .seq_chan_epoch   (seq_chan_epoch),
      .dec_op_valid     (dec_op_valid),
      .tbl_op_ready     (tbl_op_ready),
      .dec_op_type      (dec_op_type),
      .dec_op_chan      (dec_op_chan),
      .dec_op_seq       (dec_op_seq),
      .dec_op_epoch     (dec_op_epoch),
      .dec_op_inst      (dec_op_inst),
      .dec_op_status    (dec_op_status),
      .dec_op_bid_px    (dec_op_bid_px),
      .dec_op_bid_qty   (dec_op_bid_qty),
      .dec_op_ask_px    (dec_op_ask_px),
      .dec_op_ask_qty   (dec_op_ask_qty),
      .dec_op_last      (dec_op_last),
      .rp_tbl_rd_valid  (rp_tbl_rd_valid),
      .rp_tbl_rd_inst   (rp_tbl_rd_inst),
      .tbl_rp_rd_data   (tbl_rp_rd_data),
      .ctl_tbl_req_valid(ctl_tbl_req_valid),
      .tbl_ctl_req_ready(tbl_ctl_req_ready),
      .ctl_tbl_cmd      (ctl_tbl_cmd),
      .ctl_tbl_addr     (ctl_tbl_addr),
      .ctl_tbl_chan     (ctl_tbl_chan),
      .ctl_tbl_class    (ctl_tbl_class),
      .tbl_ctl_rsp_valid(tbl_ctl_rsp_valid),
      .tbl_ctl_rdata    (tbl_ctl_rdata),
      .tbl_cm_valid     (tbl_cm_valid),
      .tbl_cm_chan      (tbl_cm_chan),
      .tbl_cm_seq       (tbl_cm_seq),
      .tbl_cm_epoch     (tbl_cm_epoch),
      .tbl_cm_inst      (tbl_cm_inst),
      .tbl_cm_op        (tbl_cm_op),
      .tbl_cm_unknown   (tbl_cm_unknown),
      .tbl_cm_last      (tbl_cm_last),
      .tbl_sweep_pass   (tbl_sweep_pass)
  );

  // test settings
  string test_name;
  int unsigned ops_target;
  int unsigned resets_planned;
  longint unsigned max_cycles;

  // traffic knobs
  bit feed_enable = 1'b0;
  int unsigned feed_percent = 100;
  bit read_enable = 1'b0;
  bit read_every_slot = 1'b0;
  int unsigned read_percent = 30;
  bit read_hot_only = 1'b0;
  bit apb_enable = 1'b0;
  bit epoch_enable = 1'b0;
  bit readback_enable = 1'b0;
  int unsigned chain_max = 12;

  // model and scoreboard
  tbl_model model;
  feed_op_t exp_feed[$];
  apb_cmd_t exp_apb[$];
  order_read_t reads[$];
  longint unsigned write_edges[int unsigned][$];
  epochs_t epochs_last_edge;
  longint unsigned edge_count = 0;
  int unsigned errors = 0;

  // statistics
  longint unsigned commits = 0;
  longint unsigned unknowns = 0;
  longint unsigned accepted = 0;
  longint unsigned apb_done = 0;
  longint unsigned reads_checked = 0;
  longint unsigned corner_same = 0;
  longint unsigned corner_before = 0;
  longint unsigned corner_after = 0;
  longint unsigned quote_locked = 0;
  longint unsigned quote_crossed = 0;
  longint unsigned quote_zero = 0;
  longint unsigned quote_valid = 0;
  longint unsigned band_saturated = 0;
  longint unsigned stale_writes = 0;
  longint unsigned resets_done = 0;
  longint unsigned init_cycles = 0;

  // sweep: visits in order, passes, and visits that meet a feed write
  int unsigned sweep_expect = 0;
  longint unsigned sweep_visits = 0;
  longint unsigned sweep_marks = 0;
  longint unsigned sweep_passes = 0;
  longint unsigned sweep_last_edge = 0;
  longint unsigned pass_edge = 0;
  longint unsigned pass_period = 0;
  longint unsigned sweep_after_write = 0;
  longint unsigned write_after_sweep = 0;
  longint unsigned lagging_checked = 0;
  longint unsigned sweep_edges[int unsigned][$];
  bit check_lagging = 1'b0;
  bit check_sticky = 1'b0;
  bit stale_before[int unsigned];
  longint unsigned sticky_checked = 0;

  // generator state
  int unsigned hot_inst[N_HOT];
  logic [AW_CHAN_W-1:0] hot_chan[N_HOT];
  int unsigned chain_inst;
  int unsigned chain_left = 0;
  longint unsigned seq_next = 1;
  int unsigned history[$];
  longint unsigned last_read_edge = 0;
  apb_state_e apb_state = APB_IDLE;
  apb_cmd_t apb_cur;
  int unsigned apb_gap = 0;
  int unsigned config_queue[$];
  int unsigned readback_next = 0;
  bit readback_done = 1'b0;

  function automatic void fail(string text);
    errors++;
    $error("tb_aw_inst_tbl: %s", text);
  endfunction

  // feed op generation
  function automatic logic [AW_INST_ID_W-1:0] pick_inst();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 70) return AW_INST_ID_W'(hot_inst[$urandom_range(N_HOT-1)]);
    if (choice < 85) return AW_INST_ID_W'($urandom_range(N_INST - 1));
    if (choice < 95) return AW_INST_ID_W'($urandom_range(65535, N_INST));
    return AW_INST_ID_W'(N_INST);
  endfunction

  function automatic logic [AW_CHAN_W-1:0] chan_for(logic [AW_INST_ID_W-1:0] inst);
    for (int index = 0; index < N_HOT; index++) begin
      if ((hot_inst[index] == inst) && ($urandom_range(9) != 0)) return hot_chan[index];
    end
    return AW_CHAN_W'($urandom_range(HOT_CHANS - 1));
  endfunction

  function automatic feed_op_t new_op();
    feed_op_t op;
    int unsigned kind;
    if (chain_left == 0) begin
      chain_inst = pick_inst();
      chain_left = ($urandom_range(1) != 0) ? $urandom_range(chain_max, 4) : $urandom_range(3, 1);
    end
    chain_left--;
    kind = $urandom_range(99);
    op.op = (kind < 50) ? AW_OP_QUOTE : (kind < 65) ? AW_OP_STATUS : (kind < 82) ?
        AW_OP_SNAPSHOT : (kind < 94) ? AW_OP_HEARTBEAT : AW_OP_NONE;
    op.inst = AW_INST_ID_W'(chain_inst);
    op.chan = chan_for(op.inst);
    op.seq = seq_next;
    seq_next += $urandom_range(1);
    op.epoch = ($urandom_range(3) == 0) ? AW_EPOCH_W'($urandom()) :
        tbl_model::chan_epoch(seq_chan_epoch, op.chan);
    op.status = AW_STATUS_W'($urandom_range(1));
    // a quote's status byte is not checked by the receiver, so any value reaches the table
    if ((op.op == AW_OP_QUOTE) && ($urandom_range(7) == 0)) op.status = AW_STATUS_W'($urandom_range(255, 2));
    price_gen::pair(op.bid_px, op.ask_px);
    op.bid_qty = price_gen::qty();
    op.ask_qty = price_gen::qty();
    op.last = ($urandom_range(2) == 0);
    return op;
  endfunction

  function automatic void drive_op(feed_op_t op);
    dec_op_type <= op.op;
    dec_op_chan <= op.chan;
    dec_op_seq <= op.seq;
    dec_op_epoch <= op.epoch;
    dec_op_inst <= op.inst;
    dec_op_status <= op.status;
    dec_op_bid_px <= op.bid_px;
    dec_op_bid_qty <= op.bid_qty;
    dec_op_ask_px <= op.ask_px;
    dec_op_ask_qty <= op.ask_qty;
    dec_op_last <= op.last;
  endfunction

  function automatic feed_op_t driven_op();
    feed_op_t op;
    op.op = dec_op_type;
    op.chan = dec_op_chan;
    op.seq = dec_op_seq;
    op.epoch = dec_op_epoch;
    op.inst = dec_op_inst;
    op.status = dec_op_status;
    op.bid_px = dec_op_bid_px;
    op.bid_qty = dec_op_bid_qty;
    op.ask_px = dec_op_ask_px;
    op.ask_qty = dec_op_ask_qty;
    op.last = dec_op_last;
    return op;
  endfunction

  // quote cases reached, from the model's view
  function automatic void count_quote(feed_op_t op, entry_t entry);
    if ((op.op != AW_OP_QUOTE) && (op.op != AW_OP_SNAPSHOT)) return;
    if (op.bid_px == op.ask_px) quote_locked++;
    if (op.bid_px > op.ask_px) quote_crossed++;
    if ((op.bid_px == 0) || (op.ask_px == 0) || (op.bid_qty == 0) || (op.ask_qty == 0)) begin
      quote_zero++;
    end
    if (entry[AW_ENT_QUOTE_VALID]) quote_valid++;
    if (entry[AW_ENT_BAND_HI_LSB+:32] == 32'hffff_ffff) band_saturated++;
    if (entry[AW_ENT_STALE]) stale_writes++;
  endfunction

  function automatic void note_write(int unsigned inst, longint unsigned edge_w);
    write_edges[inst].push_back(edge_w);
    if (write_edges[inst].size() > 8) void'(write_edges[inst].pop_front());
  endfunction

  function automatic bit swept_near(int unsigned inst, longint unsigned edge_w);
    if (!sweep_edges.exists(inst)) return 1'b0;
    foreach (sweep_edges[inst][index]) begin
      if ((sweep_edges[inst][index] < edge_w) && (sweep_edges[inst][index] + 6 >= edge_w))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit wrote_at(int unsigned inst, longint unsigned edge_w);
    if (!write_edges.exists(inst)) return 1'b0;
    for (int index = 0; index < write_edges[inst].size(); index++) begin
      if (write_edges[inst][index] == edge_w) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic apb_cmd_t new_apb_cmd();
    apb_cmd_t cmd;
    int unsigned kind;
    int unsigned slot;
    if (readback_enable) begin
      cmd.cmd  = CMD_READ;
      cmd.addr = readback_next;
      cmd.chan = '0;
      cmd.cls  = '0;
      return cmd;
    end
    slot = $urandom_range(N_HOT - 1);
    cmd.chan = AW_CHAN_W'($urandom_range(HOT_CHANS - 1));
    cmd.cls = AW_CLASS_W'($urandom_range(AW_N_CLASS - 1));
    if (config_queue.size() != 0) begin
      cmd.cmd  = CMD_CONFIGURE;
      cmd.addr = config_queue.pop_front();
      return cmd;
    end
    kind = $urandom_range(99);
    cmd.cmd = (kind < 45) ? CMD_READ : (kind < 85) ? CMD_CONFIGURE : CMD_REMOVE;
    cmd.addr = ($urandom_range(3) == 0) ? $urandom_range(N_INST - 1) : hot_inst[slot];
    return cmd;
  endfunction

  // monitor and drivers, all on the clock edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_feed.delete();
      exp_apb.delete();
      reads.delete();
      write_edges.delete();
      sweep_edges.delete();
      sweep_expect = 0;
      pass_edge = 0;
      history.delete();
      model.clear();
      dec_op_valid <= 1'b0;
      rp_tbl_rd_valid <= 1'b0;
      ctl_tbl_req_valid <= 1'b0;
      apb_state  = APB_IDLE;
      chain_left = 0;
      config_queue.delete();
      for (int index = 0; index < N_HOT; index++) config_queue.push_back(hot_inst[index]);
    end else begin
      edge_count++;
      monitor_outputs();
      drive_inputs();
      epochs_last_edge = seq_chan_epoch;
    end
  end

  task automatic monitor_outputs();
    feed_op_t op;
    apb_cmd_t cmd;
    bit wrote;
    bit unknown;
    entry_t entry;
    longint unsigned edge_w;
    edge_w = edge_count - 1;

    // commit record of the write at the previous edge
    if (tbl_cm_valid) begin
      if (exp_feed.size() == 0) begin
        fail("commit record with no op outstanding");
      end else begin
        op = exp_feed.pop_front();
        unknown = model.apply_feed(op, epochs_last_edge, wrote);
        if (wrote) begin
          if (swept_near(op.inst, edge_w)) write_after_sweep++;
          note_write(op.inst, edge_w);
          count_quote(op, model.mem[op.inst]);
        end
        commits++;
        if (unknown) unknowns++;
        if ((tbl_cm_chan !== op.chan) || (tbl_cm_seq !== op.seq) || (tbl_cm_epoch !== op.epoch) ||
            (tbl_cm_inst !== op.inst) || (tbl_cm_op !== op.op) || (tbl_cm_unknown !== unknown) ||
            (tbl_cm_last !== op.last)) begin
          fail($sformatf(
               "commit got chan %0d seq %0d epoch %0d inst %0d op %0d unknown %0d last %0d, expected chan %0d seq %0d epoch %0d inst %0d op %0d unknown %0d last %0d",
               tbl_cm_chan,
               tbl_cm_seq,
               tbl_cm_epoch,
               tbl_cm_inst,
               tbl_cm_op,
               tbl_cm_unknown,
               tbl_cm_last,
               op.chan,
               op.seq,
               op.epoch,
               op.inst,
               op.op,
               unknown,
               op.last
               ));
        end
      end
    end

    // apb response
    if (tbl_ctl_rsp_valid) begin
      if (exp_apb.size() == 0) begin
        fail("apb response with no command outstanding");
      end else begin
        cmd = exp_apb.pop_front();
        if (cmd.cmd == CMD_READ) begin
          entry = tbl_ctl_rdata;
          if (check_sticky && stale_before.exists(cmd.addr) && stale_before[cmd.addr]) begin
            sticky_checked++;
            if (!entry[AW_ENT_STALE]) begin
              fail($sformatf(
                   "entry %0d lost its stale flag when the epochs wrapped: %s",
                   cmd.addr,
                   entry_str(
                       entry
                   )
                   ));
            end
          end
          if (check_lagging && entry[AW_ENT_CONFIGURED] &&
              (entry[AW_ENT_EPOCH_LSB+:AW_EPOCH_W] !=
               tbl_model::chan_epoch(
                  seq_chan_epoch, entry[AW_ENT_CHAN_LSB+:AW_CHAN_W]
              ))) begin
            lagging_checked++;
            if (!entry[AW_ENT_STALE]) begin
              fail($sformatf(
                   "entry %0d lags its channel's epoch after two passes and is not stale: %s",
                   cmd.addr,
                   entry_str(
                       entry
                   )
                   ));
            end
          end
          if (tbl_ctl_rdata !== model.mem[cmd.addr]) begin
            fail($sformatf(
                 "apb read of %0d got %s, expected %s",
                 cmd.addr,
                 entry_str(
                     tbl_ctl_rdata
                 ),
                 entry_str(
                     model.mem[cmd.addr]
                 )
                 ));
          end
        end else begin
          entry = model.apply_apb(cmd, epochs_last_edge);
          note_write(cmd.addr, edge_w);
        end
        apb_done++;
      end
    end

    // order reads: snapshot after the writes of edge R, compare at R + 3
    foreach (reads[index]) begin
      if (!reads[index].snapped && (reads[index].edge_r == edge_w)) begin
        reads[index].expected = model.mem[reads[index].inst];
        reads[index].snapped  = 1'b1;
      end
    end
    while ((reads.size() != 0) && (reads[0].edge_r + READ_DATA_EDGE + 1 == edge_count)) begin
      if (tbl_rp_rd_data !== reads[0].expected) begin
        fail($sformatf(
             "order read of %0d at edge %0d got %s, expected %s",
             reads[0].inst,
             reads[0].edge_r,
             entry_str(
                 tbl_rp_rd_data
             ),
             entry_str(
                 reads[0].expected
             )
             ));
      end
      if (wrote_at(reads[0].inst, reads[0].edge_r)) begin
        corner_same++;
      end else if (wrote_at(reads[0].inst, reads[0].edge_r - 1)) begin
        corner_before++;
      end
      if (wrote_at(reads[0].inst, reads[0].edge_r + 1)) corner_after++;
      reads_checked++;
      void'(reads.pop_front());
    end

    // pass pulse in the cycle after the last entry's visit
    if (tbl_sweep_pass) begin
      if ((sweep_last_edge != edge_w) || (sweep_expect != 0)) begin
        fail($sformatf(
             "sweep pass at edge %0d, last visit at %0d, next entry %0d",
             edge_count,
             sweep_last_edge,
             sweep_expect
             ));
      end
      if (pass_edge != 0) pass_period = edge_count - pass_edge;
      pass_edge = edge_count;
      sweep_passes++;
    end

    // sweep visit at its write edge, this one, with this cycle's epochs
    if (u_dut.tbl_valid_s6 && u_dut.tbl_sweep_s6) begin
      int unsigned addr;
      addr = u_dut.tbl_wr_addr;
      if (addr != sweep_expect) begin
        fail($sformatf("sweep visits %0d, expected %0d", addr, sweep_expect));
      end
      sweep_expect = (addr + 1) % N_INST;
      sweep_visits++;
      sweep_last_edge = edge_count;
      for (int back = 1; back <= 6; back++) begin
        if (wrote_at(addr, edge_count - back)) begin
          sweep_after_write++;
          break;
        end
      end
      if (model.sweep(addr, seq_chan_epoch)) sweep_marks++;
      if (u_dut.tbl_wr_en) begin
        sweep_edges[addr].push_back(edge_count);
        if (sweep_edges[addr].size() > 4) void'(sweep_edges[addr].pop_front());
      end
    end
  endtask

  task automatic drive_inputs();
    order_read_t read;
    bit op_taken;
    int unsigned recent;

    // handshakes at this edge
    op_taken = dec_op_valid && tbl_op_ready;
    if (op_taken) begin
      exp_feed.push_back(driven_op());
      history.push_back(dec_op_inst);
      if (history.size() > HISTORY) void'(history.pop_front());
      accepted++;
    end
    if (rp_tbl_rd_valid) begin
      read.inst = rp_tbl_rd_inst;
      read.edge_r = edge_count;
      read.snapped = 1'b0;
      read.expected = '0;
      reads.push_back(read);
    end

    // feed ops, held until taken
    if (!dec_op_valid || op_taken) begin
      if (feed_enable && tbl_init_done && ($urandom_range(99) < feed_percent)) begin
        drive_op(new_op());
        dec_op_valid <= 1'b1;
      end else begin
        dec_op_valid <= 1'b0;
      end
    end

    // order reads, at most one per eight edges
    rp_tbl_rd_valid <= 1'b0;
    if (read_enable && tbl_init_done && (edge_count + 1 >= last_read_edge + READ_SPACING) &&
        (read_every_slot || ($urandom_range(
            99
        ) < read_percent))) begin
      rp_tbl_rd_valid <= 1'b1;
      last_read_edge = edge_count + 1;
      if (read_hot_only) begin
        rp_tbl_rd_inst <= INST_W'(hot_inst[0]);
      end else if ((history.size() != 0) && ($urandom_range(9) < 6)) begin
        recent = history[$urandom_range(history.size()-1)];
        rp_tbl_rd_inst <= INST_W'(recent % N_INST);
      end else begin
        rp_tbl_rd_inst <= INST_W'($urandom_range(N_INST - 1));
      end
    end

    // apb commands, one outstanding
    case (apb_state)
      APB_IDLE: begin
        if (apb_gap != 0) begin
          apb_gap--;
        end else if ((apb_enable || (config_queue.size() != 0) || readback_enable) &&
                     tbl_init_done && !(readback_enable && readback_done)) begin
          apb_cur = new_apb_cmd();
          ctl_tbl_req_valid <= 1'b1;
          ctl_tbl_cmd <= apb_cur.cmd;
          ctl_tbl_addr <= INST_W'(apb_cur.addr);
          ctl_tbl_chan <= apb_cur.chan;
          ctl_tbl_class <= apb_cur.cls;
          apb_state = APB_REQ;
        end
      end
      APB_REQ: begin
        if (ctl_tbl_req_valid && tbl_ctl_req_ready) begin
          exp_apb.push_back(apb_cur);
          ctl_tbl_req_valid <= 1'b0;
          if (apb_cur.cmd == CMD_CONFIGURE) begin
            for (int index = 0; index < N_HOT; index++) begin
              if (hot_inst[index] == apb_cur.addr) hot_chan[index] = apb_cur.chan;
            end
          end
          apb_state = APB_WAIT;
        end
      end
      default: begin
        if (tbl_ctl_rsp_valid) begin
          apb_state = APB_IDLE;
          apb_gap   = readback_enable ? 0 : $urandom_range(40);
          if (readback_enable) begin
            if (readback_next == N_INST - 1) readback_done = 1'b1;
            else readback_next++;
          end
        end
      end
    endcase

    // channel epochs move now and then
    if (epoch_enable && ($urandom_range(39) == 0)) begin
      seq_chan_epoch[$urandom_range(HOT_CHANS-1)*AW_EPOCH_W+:AW_EPOCH_W] <= AW_EPOCH_W'($urandom());
    end
  endtask

  // reset with a random start, then init
  task automatic do_reset(bit in_traffic);
    longint unsigned start;
    if (in_traffic) begin
      @(negedge clk);
      #(0.3ns);
    end
    rst_n = 1'b0;
    repeat ($urandom_range(4, 2)) @(posedge clk);
    #(0.3ns);
    rst_n = 1'b1;
    start = edge_count;
    while (!tbl_init_done) @(posedge clk);
    init_cycles = edge_count - start;
    if (init_cycles < N_INST) fail($sformatf("init done after %0d cycles", init_cycles));
    resets_done++;
  endtask

  task automatic wait_config();
    while ((config_queue.size() != 0) || (apb_state != APB_IDLE)) @(posedge clk);
  endtask

  task automatic drain();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (dec_op_valid || (exp_feed.size() != 0) || (exp_apb.size() != 0) ||
          (reads.size() != 0) || (apb_state != APB_IDLE)) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  task automatic final_readback();
    readback_next   = 0;
    readback_done   = 1'b0;
    readback_enable = 1'b1;
    while (!readback_done || (apb_state != APB_IDLE)) @(posedge clk);
    readback_enable = 1'b0;
    drain();
  endtask

  // ops per cycle over a window with the feed always offering
  task automatic measure(string label, int unsigned cycles, output real rate);
    longint unsigned start_ops;
    longint unsigned start_passes;
    start_ops = accepted;
    start_passes = sweep_passes;
    repeat (cycles) @(posedge clk);
    rate = real'(accepted - start_ops) / real'(cycles);
    $display("tb_aw_inst_tbl: %s: %0d ops in %0d cycles, %0.4f ops per cycle, %0d sweep passes",
             label, accepted - start_ops, cycles, rate, sweep_passes - start_passes);
  endtask

  // cycles between two pass pulses under the present load
  task automatic measure_pass(string label, output longint unsigned period);
    longint unsigned start_passes;
    start_passes = sweep_passes;
    while (sweep_passes < start_passes + 2) @(posedge clk);
    period = pass_period;
    $display("tb_aw_inst_tbl: sweep pass, %s: %0d cycles for %0d entries", label, period, N_INST);
  endtask

  function automatic void set_bands();
    logic [AW_BAND_W-1:0] values[AW_N_CLASS];
    values[0] = 16'h0000;
    values[1] = 16'hffff;
    values[2] = 16'h8000;
    values[3] = 16'h0001;
    for (int index = 4; index < AW_N_CLASS; index++) values[index] = AW_BAND_W'($urandom());
    for (int index = 0; index < AW_N_CLASS; index++) begin
      cfg_class_band[index*AW_BAND_W+:AW_BAND_W] = values[index];
      model.band[index] = values[index];
    end
  endfunction

  task automatic run_random();
    int unsigned reset_at[$];
    for (int index = 0; index < resets_planned; index++) begin
      reset_at.push_back($urandom_range(ops_target * 3 / 4, ops_target / 8));
    end
    reset_at.sort();
    feed_enable  = 1'b1;
    read_enable  = 1'b1;
    apb_enable   = 1'b1;
    epoch_enable = 1'b1;
    while (accepted < ops_target) begin
      @(posedge clk);
      feed_percent = (edge_count % 512 < 256) ? 100 : 40;
      if ((reset_at.size() != 0) && (accepted >= reset_at[0])) begin
        void'(reset_at.pop_front());
        do_reset(1'b1);
        wait_config();
      end
    end
    feed_enable  = 1'b0;
    read_enable  = 1'b0;
    apb_enable   = 1'b0;
    epoch_enable = 1'b0;
    drain();
    final_readback();
  endtask

  task automatic run_throughput();
    real rate_plain;
    real rate_reads;
    chain_max = 20;
    feed_enable = 1'b1;
    feed_percent = 100;
    repeat (50) @(posedge clk);
    measure("feed alone", 4000, rate_plain);
    read_enable = 1'b1;
    read_every_slot = 1'b1;
    repeat (50) @(posedge clk);
    measure("feed with an order read every 8 cycles", 4000, rate_reads);
    feed_enable = 1'b0;
    read_enable = 1'b0;
    drain();
    final_readback();
    if (sweep_passes == 0) fail("no sweep pass");

    // the sweeper takes one slot after every AW_TBL_SWEEP_DUE it misses, and an
    // order read one slot in eight
    if (rate_plain < real'(AW_TBL_SWEEP_DUE) / real'(AW_TBL_SWEEP_DUE + 1) - 0.001) begin
      fail("feed alone below its share");
    end
    if (rate_reads < 7.0 / 8.0 - 1.0 / real'(AW_TBL_SWEEP_DUE + 1) - 0.001) begin
      fail("feed with order reads below its share");
    end
  endtask

  // passes under a feed backlog that never leaves a slot idle, with order
  // reads, APB commands and epoch changes, each within the sweeper's bound
  task automatic run_saturated();
    longint unsigned period;
    longint unsigned start_passes;
    longint unsigned start_edge;
    for (int index = 0; index < N_INST; index++) config_queue.push_back(index);
    wait_config();
    chain_max = 20;
    feed_percent = 100;
    feed_enable = 1'b1;
    repeat (50) @(posedge clk);

    measure_pass("feed backlog", period);
    if (period > AW_TBL_SWEEP_SHARE * N_INST) fail($sformatf("pass took %0d cycles under a backlog", period));

    read_enable = 1'b1;
    read_every_slot = 1'b1;
    apb_enable = 1'b1;
    epoch_enable = 1'b1;
    measure_pass("feed backlog, order reads and APB commands", period);
    if (period > AW_TBL_SWEEP_SHARE * N_INST) fail($sformatf("pass took %0d cycles under a backlog", period));
    apb_enable = 1'b0;
    epoch_enable = 1'b0;
    wait_config();

    // an epoch advance on every channel, then two passes under the backlog
    // must leave every configured entry of an older epoch stale
    @(posedge clk);
    for (int chan = 0; chan < AW_N_CHAN; chan++) begin
      seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] <= seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] + 1'b1;
    end
    start_passes = sweep_passes;
    start_edge = edge_count;
    while (sweep_passes < start_passes + 2) @(posedge clk);
    if (edge_count - start_edge > 2 * AW_TBL_SWEEP_SHARE * N_INST + 8) begin
      fail($sformatf("two passes took %0d cycles under a backlog", edge_count - start_edge));
    end
    $display("tb_aw_inst_tbl: two passes after an epoch advance under a backlog: %0d cycles",
             edge_count - start_edge);
    feed_enable = 1'b0;
    read_enable = 1'b0;
    drain();
    check_lagging = 1'b1;
    final_readback();
    check_lagging = 1'b0;
    if (lagging_checked == 0) fail("no lagging entry was read back");
  endtask

  // order reads of one instrument against chains on it, dense and sparse
  task automatic run_dr08();
    chain_max = 40;
    read_hot_only = 1'b1;
    read_enable = 1'b1;
    feed_enable = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      feed_percent = (phase % 2 == 0) ? 100 : 15;
      read_every_slot = (phase % 4 < 2);
      read_percent = 40;
      while (accepted < (phase + 1) * ops_target / 8) @(posedge clk);
    end
    feed_enable = 1'b0;
    read_enable = 1'b0;
    drain();
    final_readback();
    if ((corner_same == 0) || (corner_before == 0) || (corner_after == 0)) begin
      fail($sformatf(
           "read corners not reached: same %0d before %0d after %0d",
           corner_same,
           corner_before,
           corner_after
           ));
    end
  endtask

  // every entry configured, quoted at old epochs, then every channel moves
  // on and two passes must leave each lagging entry stale
  task automatic run_sweep();
    longint unsigned period;
    for (int index = 0; index < N_INST; index++) config_queue.push_back(index);
    wait_config();
    feed_enable = 1'b1;
    read_enable = 1'b1;
    read_every_slot = 1'b1;
    apb_enable = 1'b1;
    epoch_enable = 1'b1;
    chain_max = 20;
    while (accepted < ops_target) begin
      @(posedge clk);
      feed_percent = (edge_count % 256 < 128) ? 100 : 30;
    end
    apb_enable   = 1'b0;
    epoch_enable = 1'b0;

    // a pass at about one line's message rate, then at full feed load
    feed_percent = 24;
    measure_pass("feed offered in 24% of cycles, an order read every 8 cycles", period);
    feed_percent = 100;
    measure("full feed load, an order read every 8 cycles", 4 * N_INST, unused_rate);
    feed_enable = 1'b0;
    read_enable = 1'b0;
    drain();
    read_enable = 1'b1;

    @(posedge clk);
    for (int chan = 0; chan < AW_N_CHAN; chan++) begin
      seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] <= seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] + 1'b1;
    end
    measure_pass("order read every 8 cycles", period);
    if (period > N_INST * 8 / 7 + 8) fail("pass slower than the order reads allow");
    read_enable = 1'b0;
    measure_pass("idle", period);
    if (period != N_INST) fail($sformatf("idle pass took %0d cycles", period));
    drain();
    check_lagging = 1'b1;
    final_readback();
    check_lagging = 1'b0;
    if (lagging_checked == 0) fail("no lagging entry was read back");

    // DR-02: sixteen more advances, each after a pass, bring every epoch back
    // to its old value, and every entry marked stale stays stale
    foreach (model.mem[index]) stale_before[index] = model.mem[index][AW_ENT_STALE];
    for (int round = 0; round < 16; round++) begin
      @(posedge clk);
      for (int chan = 0; chan < AW_N_CHAN; chan++) begin
        seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] <= seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] + 1'b1;
      end
      measure_pass("after an epoch advance", period);
    end
    check_sticky = 1'b1;
    final_readback();
    check_sticky = 1'b0;
    if (sticky_checked == 0) fail("no stale entry was read back after the epochs wrapped");
  endtask

  real unused_rate;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ops=%d", ops_target)) ops_target = 20000;
    if (!$value$plusargs("resets=%d", resets_planned)) resets_planned = 2;
    max_cycles = 64'(ops_target) * 8 + 64'(N_INST) * 40 + 20000;
    model = new(N_INST);

    // hot instruments include the first and last ids
    hot_inst[0] = 0;
    hot_inst[1] = N_INST - 1;
    for (int index = 2; index < N_HOT; index++) begin
      hot_inst[index] = $urandom_range(N_INST - 2, 1);
    end
    for (int index = 0; index < N_HOT; index++) begin
      hot_chan[index] = AW_CHAN_W'(index % HOT_CHANS);
    end
    if (test_name == "dr08") begin
      hot_inst[2] = hot_inst[0];
      hot_inst[3] = hot_inst[0];
    end
    set_bands();

    do_reset(1'b0);
    wait_config();
    case (test_name)
      "throughput": run_throughput();
      "dr08": run_dr08();
      "sweep": run_sweep();
      "saturated": run_saturated();
      default: run_random();
    endcase

    $display(
        "tb_aw_inst_tbl: N_INST %0d test %s: %0d ops, %0d commits (%0d unknown), %0d apb, %0d order reads, %0d resets",
        N_INST, test_name, accepted, commits, unknowns, apb_done, reads_checked, resets_done);
    $display("tb_aw_inst_tbl: read corners: write at R %0d, at R-1 only %0d, at R+1 %0d",
             corner_same, corner_before, corner_after);
    $display(
        "tb_aw_inst_tbl: quotes: locked %0d crossed %0d zero %0d valid %0d band saturated %0d stale %0d",
        quote_locked, quote_crossed, quote_zero, quote_valid, band_saturated, stale_writes);
    if (test_name == "random") begin
      if ((quote_locked == 0) || (quote_crossed == 0) || (quote_zero == 0) || (quote_valid == 0) ||
          (band_saturated == 0) || (stale_writes == 0) || (unknowns == 0)) begin
        fail("a quote or unknown case was never reached");
      end
    end
    $display(
        "tb_aw_inst_tbl: sweep: %0d visits, %0d passes, %0d entries marked stale, %0d visits after a write in flight, %0d writes after a visit in flight, %0d lagging entries read back, %0d stale entries read back after the epochs wrapped",
        sweep_visits, sweep_passes, sweep_marks, sweep_after_write, write_after_sweep,
        lagging_checked, sticky_checked);
    if ((test_name == "random") || (test_name == "sweep") || (test_name == "saturated")) begin
      if ((sweep_passes == 0) || (sweep_marks == 0) || (sweep_after_write == 0) ||
          (write_after_sweep == 0)) begin
        fail("a sweep case was never reached");
      end
    end
    if (commits == 0) fail("no commits");
    if (errors != 0) $fatal(1, "tb_aw_inst_tbl: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    #1;
    while (edge_count < max_cycles) @(posedge clk);
    $fatal(1, "tb_aw_inst_tbl: watchdog after %0d cycles", edge_count);
  end

endmodule

module tb_aw_inst_tbl_1k;
  tb_aw_inst_tbl #(.N_INST(1024)) u_tb ();
endmodule
