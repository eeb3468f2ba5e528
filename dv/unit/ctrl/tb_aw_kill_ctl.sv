`timescale 1ns / 1ps

module tb_aw_kill_ctl;

  import aw_common_tb_pkg::*;
  import aw_kill_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int N_INST = 16384;
  localparam int INST_W = $clog2(N_INST);
  // a pin's kill latches 3 to 7 edges after the pin rises. The window opens
  // when the synchronized level is seen (edge 3), so the kill must be loaded
  // by the fourth edge after that.
  localparam int PIN_SLACK = 4;
  localparam int MC_THROTTLE = 10;
  localparam int CMD_GAP = 4;
  localparam int RP_GAP = 8;
  // a rearm write waits at most this many cycles for kc_kill_room, whatever
  // the reject traffic of its client
  localparam int REARM_WAIT_MAX = 16;

  localparam int CMD_KILL = 0;
  localparam int CMD_REARM = 1;
  localparam int CMD_OTHER = 2;
  localparam int CMD_QUERY = 3;
  localparam int CMD_IDLE = 4;

  typedef longint unsigned edge_t;

  typedef struct {
    int kind;
    bit [1:0] scope;
    bit [15:0] target;
  } apb_cmd_t;

  typedef struct {
    int pin;
    bit [1:0] scope;
    bit [15:0] target;
    longint unsigned close_edge;
  } pin_window_t;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sys_ready = 1'b0;
  logic kc_init_done;
  logic [63:0] ptp_time = '0;
  logic [1:0] kill_pin = '0;
  logic [3:0] cfg_pin_scope = '0;
  logic [31:0] cfg_pin_target = '0;
  logic [2:0] seq_line_up = '0;
  logic ctl_kill_valid = 1'b0;
  logic [1:0] ctl_kill_scope = '0;
  logic [15:0] ctl_kill_target = '0;
  logic ctl_rearm_valid = 1'b0;
  logic [1:0] ctl_rearm_scope = '0;
  logic [15:0] ctl_rearm_target = '0;
  logic ctl_apb_write = 1'b0;
  logic ctl_kq_req = 1'b0;
  logic [INST_W-1:0] ctl_kq_inst = '0;
  logic kc_kq_valid;
  logic kc_kq_hit;
  logic kc_kill_global;
  logic [63:0] kc_kill_client;
  logic [31:0] kc_kill_chan;
  logic rp_kc_rd_valid = 1'b0;
  logic [INST_W-1:0] rp_kc_rd_inst = '0;
  logic kc_rp_inst_kill;
  logic kc_mc_valid;
  logic rp_mc_ready = 1'b0;
  logic [1:0] kc_mc_scope;
  logic [15:0] kc_mc_target;
  logic [7:0] kc_mc_cause;
  logic [63:0] kc_mc_time;
  logic [3:0] kc_evt_valid;
  logic [31:0] kc_evt_code;
  logic [127:0] kc_evt_data;
  logic kc_kill_evt;
  logic kc_rearm_ok;
  logic kc_rearm_refused;
  logic kc_kill_room;
  logic kc_pin_room;
  logic cfg_kill_auto = 1'b0;
  logic [2047:0] cfg_rej_rate = '0;
  logic [63:0] cfg_rej_wr = '0;
  logic rp_dec_valid = 1'b0;
  logic rp_dec_accept = 1'b0;
  logic [7:0] rp_dec_reason = '0;
  logic [5:0] rp_dec_client = '0;
  logic rp_dec_sess_en = 1'b0;
  logic [63:0] rp_dec_time = '0;

  assign kc_kill_evt = kc_evt_valid[0];
  assign kc_rearm_ok = kc_evt_valid[1];
  assign kc_rearm_refused = kc_evt_valid[2];

  // bench state
  kill_model model;
  aw_flow_gate mc_gate;
  longint unsigned edge_count = 0;
  int unsigned errors = 0;
  apb_cmd_t apb_q[$];
  apb_cmd_t apb_sched[longint unsigned];
  bit [INST_W-1:0] rp_sched[longint unsigned];
  int cmd_gap = 100;
  int cmd_gap_min = CMD_GAP;
  int rp_gap = 100;
  bit random_rp = 0;
  bit kq_wait = 0;
  bit [15:0] hot_inst[32];
  bit [15:0] last_inst = '0;
  bit hold_reset = 1'b1;
  int mc_percent = 100;
  // cycles the control unit takes from kc_kill_room to the write
  int cmd_delay = 0;
  int rearm_wait = 0;
  int rearm_wait_max = 0;
  int rearms_ok = 0;
  int rearms_refused = 0;
  int rearms_late = 0;

  // reject-rate buckets, written from the Credit and rate section
  typedef struct {
    bit valid;
    bit [5:0] client;
    bit counts;
    bit [63:0] stamp;
  } dec_t;

  bit [63:0] rej_wr_req = '0;
  // REJECT_RATE write pulses in step with dec_q, one entry per cycle
  bit [63:0] rej_wr_lane[$];
  longint unsigned ptp_jump = 0;

  dec_t dec_q[$];
  int rej_level[64];
  longint unsigned rej_tick[64];
  bit rej_set[64];
  longint rej_last_start = -100;
  longint rej_slow_start = -100;
  longint rej_start[64];
  bit rej_slow[64];
  longint unsigned rej_due[$];
  bit [5:0] rej_due_client[$];
  int rej_kills = 0;

  // all-lines-down trigger
  bit seen_up = 0;
  bit lines_pend = 0;
  int lines_kills = 0;

  // output stage ahead of m_me while m_me is held: it takes a mass-cancel
  // only every out_gap cycles and only out_room in all
  bit out_hold = 0;
  int out_room = 0;
  int out_gap = 0;
  int out_wait = 0;

  // kill latches seen on the kill state and their kill events
  typedef struct {
    bit [1:0] scope;
    bit [15:0] target;
    longint unsigned latch_edge;
    bit late;
  } latch_t;

  bit late_watch = 0;
  longint unsigned late_edge = 0;
  latch_t late_latches[$];
  longint unsigned late_evt_edges[$];
  bit [31:0] late_evt_data[$];
  // instrument kill events, matched by the test that makes the latches
  longint unsigned late_inst_edges[$];
  bit [15:0] late_inst_targets[$];
  int unsigned late_latch_count = 0;
  int late_worst = 0;
  bit late_global_q = 0;
  bit [63:0] late_client_q = '0;
  bit [31:0] late_chan_q = '0;

  // event ports
  bit mc_evt_due = 0;
  bit [31:0] mc_evt_data;
  int unsigned checked_events = 0;

  // monitor state
  bit ready_seen = 0;
  bit first_mc_pending = 0;
  bit [1:0] sync_hist1 = '0;
  bit [1:0] sync_hist2 = '0;
  pin_window_t windows[$];
  bit [INST_W-1:0] rp_pend[longint unsigned];
  bit rp_expect[longint unsigned];
  bit rp_skip[longint unsigned];
  bit kq_expect;
  bit kq_skip;
  bit [15:0] kq_target;
  int unsigned kill_evt_count = 0;
  int unsigned checked_reads = 0;
  int unsigned checked_mcs = 0;
  int unsigned checked_results = 0;
  int unsigned checked_queries = 0;

  always #(HALF_PERIOD) clk = ~clk;

  aw_kill_ctl #(
      .N_INST(N_INST)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sys_ready       (sys_ready),
      .kc_init_done    (kc_init_done),
      .ptp_time        (ptp_time),
      .kill_pin        (kill_pin),
      .cfg_pin_scope   (cfg_pin_scope),
      .cfg_pin_target  (cfg_pin_target),
      .seq_line_up     (seq_line_up),
      .cfg_kill_auto   (cfg_kill_auto),
      .cfg_rej_rate    (cfg_rej_rate),
      .cfg_rej_wr      (cfg_rej_wr),
      .ctl_kill_valid  (ctl_kill_valid),
      .ctl_kill_scope  (ctl_kill_scope),
      .ctl_kill_target (ctl_kill_target),
      .ctl_rearm_valid (ctl_rearm_valid),
      .ctl_rearm_scope (ctl_rearm_scope),
      .ctl_rearm_target(ctl_rearm_target),
      .ctl_apb_write   (ctl_apb_write),
      .ctl_kq_req      (ctl_kq_req),
      .ctl_kq_inst     (ctl_kq_inst),
      .kc_kq_valid     (kc_kq_valid),
      .kc_kq_hit       (kc_kq_hit),
      .kc_kill_global  (kc_kill_global),
      .kc_kill_client  (kc_kill_client),
      .kc_kill_chan    (kc_kill_chan),
      .rp_kc_rd_valid  (rp_kc_rd_valid),
      .rp_kc_rd_inst   (rp_kc_rd_inst),
      .kc_rp_inst_kill (kc_rp_inst_kill),
      .kc_mc_valid     (kc_mc_valid),
      .rp_mc_ready     (rp_mc_ready),
      .kc_mc_scope     (kc_mc_scope),
      .kc_mc_target    (kc_mc_target),
      .kc_mc_cause     (kc_mc_cause),
      .kc_mc_time      (kc_mc_time),
      .rp_dec_valid    (rp_dec_valid),
      .rp_dec_accept   (rp_dec_accept),
      .rp_dec_reason   (rp_dec_reason),
      .rp_dec_client   (rp_dec_client),
      .rp_dec_sess_en  (rp_dec_sess_en),
      .rp_dec_time     (rp_dec_time),
      .kc_evt_valid    (kc_evt_valid),
      .kc_evt_code     (kc_evt_code),
      .kc_evt_data     (kc_evt_data),
      .kc_kill_room    (kc_kill_room),
      .kc_pin_room     (kc_pin_room)
  );

  function automatic void fail(string text);
    errors++;
    $error("tb_aw_kill_ctl: edge %0d: %s", edge_count, text);
  endfunction

  function automatic bit [1:0] pin_scope(int pin);
    return cfg_pin_scope[pin*2+:2];
  endfunction

  function automatic bit [15:0] pin_target(int pin);
    return cfg_pin_target[pin*16+:16];
  endfunction

  function automatic bit window_open(bit [1:0] scope, bit [15:0] target);
    foreach (windows[index]) begin
      if ((windows[index].scope == scope) &&
          ((scope == SCOPE_GLOBAL) || (windows[index].target == target))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // reject level of a client leaked to a tick, above its bucket size
  function automatic bit rej_present(bit [15:0] target, longint unsigned stamp);
    longint unsigned u;
    longint unsigned span;
    longint level;
    bit [31:0] cfg;
    if (target > 63) return 0;
    cfg = cfg_rej_rate[32*target+:32];
    if (cfg == 0) return 0;
    level = rej_level[target];
    u = stamp >> 20;
    if (rej_set[target] && (u >= rej_tick[target])) begin
      span = u - rej_tick[target];
      if (span > 65535) span = 65535;
      level = level - longint'(cfg[15:0]) * longint'(span);
      if (level < 0) level = 0;
    end
    return level > longint'(cfg[31:16]);
  endfunction

  // cause present: a synchronized pin that is asserted and mapped to the scope
  function automatic bit cause_now(bit [1:0] scope, bit [15:0] target);
    if ((scope == SCOPE_GLOBAL) && cfg_kill_auto && !seq_line_up[0] && !seq_line_up[1]) return 1;
    if ((scope == SCOPE_CLIENT) && rej_present(target, ptp_time)) return 1;
    for (int pin = 0; pin < 2; pin++) begin
      if (sync_hist2[pin] && (pin_scope(
              pin
          ) == scope) && ((scope == SCOPE_GLOBAL) || (pin_target(
              pin
          ) == target))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // stimulus, changed between edges
  always @(negedge clk) begin
    apb_cmd_t cmd;
    bit have_cmd;
    longint unsigned next_edge;
    next_edge = edge_count + 1;

    ctl_kill_valid  <= 1'b0;
    ctl_rearm_valid <= 1'b0;
    ctl_apb_write   <= 1'b0;
    ctl_kq_req      <= 1'b0;
    rp_kc_rd_valid  <= 1'b0;
    ptp_time        <= ptp_time + 64'($urandom_range(3, 2));
    mc_gate.percent = mc_percent;
    rp_mc_ready <= mc_gate.next();
    if (out_hold) rp_mc_ready <= (out_room != 0) && (out_wait == 0);
    cmd_gap++;
    rp_gap++;
    rp_dec_valid <= 1'b0;
    rp_dec_accept <= 1'($urandom);
    rp_dec_reason <= 8'($urandom);
    rp_dec_client <= 6'($urandom);
    rp_dec_sess_en <= 1'($urandom);
    rp_dec_time <= {$urandom, $urandom};
    if (rst_n && ready_seen && (rej_wr_lane.size() != 0)) begin
      rej_wr_req = rej_wr_req | rej_wr_lane.pop_front();
    end
    cfg_rej_wr <= rej_wr_req;
    rej_wr_req = '0;
    if (ptp_jump != 0) begin
      ptp_time <= ptp_time + ptp_jump;
      ptp_jump = 0;
    end
    if (rst_n && ready_seen && (dec_q.size() != 0)) begin
      dec_t dec;
      dec = dec_q.pop_front();
      if (dec.valid) begin
        rp_dec_valid  <= 1'b1;
        rp_dec_client <= dec.client;
        // a zero stamp is the sample point of an order decided now
        rp_dec_time   <= (dec.stamp == 0) ? ptp_time - 64'd24 : dec.stamp;
        case ($urandom_range(
            3
        ))
          0: begin
            rp_dec_accept  <= !dec.counts;
            rp_dec_sess_en <= 1'b1;
            rp_dec_reason  <= dec.counts ? 8'($urandom_range(12, 4)) : 8'd0;
          end
          1: begin
            rp_dec_accept  <= 1'b0;
            rp_dec_sess_en <= dec.counts;
            rp_dec_reason  <= dec.counts ? 8'd1 : 8'($urandom_range(12, 1));
          end
          2: begin
            rp_dec_accept  <= 1'b0;
            rp_dec_sess_en <= 1'b1;
            rp_dec_reason  <= dec.counts ? 8'd1 : 8'd3;
          end
          default: begin
            rp_dec_accept  <= 1'b0;
            rp_dec_sess_en <= 1'b1;
            rp_dec_reason  <= dec.counts ? 8'($urandom_range(12, 4)) : 8'd3;
          end
        endcase
      end
    end

    if (!rst_n) begin
      apb_q.delete();
      dec_q.delete();
      rej_wr_lane.delete();
      apb_sched.delete();
      rp_sched.delete();
      kq_wait = 0;
    end else if (ready_seen) begin
      // apb commands
      have_cmd = 0;
      if (apb_sched.exists(next_edge)) begin
        cmd = apb_sched[next_edge];
        apb_sched.delete(next_edge);
        have_cmd = 1;
      end else if ((apb_q.size() != 0) && (cmd_gap >= cmd_gap_min) && !kq_wait) begin
        // the control unit holds a kill or rearm write in pready while the
        // kill controller has no room for it
        if (((apb_q[0].kind != CMD_KILL) || (model.mcs.size() < MC_THROTTLE)) &&
            (kc_kill_room || ((apb_q[0].kind != CMD_KILL) && (apb_q[0].kind != CMD_REARM)))) begin
          cmd = apb_q.pop_front();
          have_cmd = 1;
          if ((cmd_delay != 0) && ((cmd.kind == CMD_KILL) || (cmd.kind == CMD_REARM))) begin
            apb_sched[next_edge+cmd_delay] = cmd;
            have_cmd = 0;
            cmd_gap = 0;
          end
        end else if (apb_q[0].kind == CMD_REARM) begin
          rearm_wait++;
          if (rearm_wait > rearm_wait_max) rearm_wait_max = rearm_wait;
        end
      end
      if (have_cmd) rearm_wait = 0;
      if (have_cmd) begin
        case (cmd.kind)
          CMD_KILL: begin
            ctl_kill_valid <= 1'b1;
            ctl_apb_write <= 1'b1;
            ctl_kill_scope <= cmd.scope;
            ctl_kill_target <= cmd.target;
            ctl_rearm_scope <= cmd.scope;
            ctl_rearm_target <= cmd.target;
            if (cmd.scope == SCOPE_INST) last_inst = cmd.target;
            cmd_gap = 0;
          end
          CMD_REARM: begin
            ctl_rearm_valid <= 1'b1;
            ctl_apb_write <= 1'b1;
            ctl_kill_scope <= cmd.scope;
            ctl_kill_target <= cmd.target;
            ctl_rearm_scope <= cmd.scope;
            ctl_rearm_target <= cmd.target;
            if (cmd.scope == SCOPE_INST) last_inst = cmd.target;
            cmd_gap = 0;
          end
          CMD_OTHER: begin
            ctl_apb_write <= 1'b1;
            ctl_kill_scope <= 2'($urandom());
            ctl_kill_target <= 16'($urandom());
            ctl_rearm_scope <= 2'($urandom());
            ctl_rearm_target <= 16'($urandom());
            cmd_gap = 0;
          end
          CMD_QUERY: begin
            ctl_kq_req  <= 1'b1;
            ctl_kq_inst <= cmd.target[INST_W-1:0];
            kq_wait = 1;
          end
          default: cmd_gap = cmd_gap_min - int'(cmd.target);
        endcase
      end

      // risk pipe reads
      if (rp_sched.exists(next_edge)) begin
        rp_kc_rd_valid <= 1'b1;
        rp_kc_rd_inst  <= rp_sched[next_edge];
        rp_sched.delete(next_edge);
        rp_gap = 0;
      end else if (random_rp && (rp_gap >= RP_GAP) && ($urandom_range(3) == 0)) begin
        rp_kc_rd_valid <= 1'b1;
        case ($urandom_range(
            9
        ))
          0, 1, 2, 3, 4: rp_kc_rd_inst <= last_inst[INST_W-1:0];
          5, 6, 7, 8: rp_kc_rd_inst <= hot_inst[$urandom_range(31)][INST_W-1:0];
          default: rp_kc_rd_inst <= INST_W'($urandom());
        endcase
        rp_gap = 0;
      end
    end
  end

  // sys_ready follows init done after a few cycles, as the control unit's would
  always @(negedge clk) begin
    if (!rst_n) begin
      sys_ready <= 1'b0;
    end else if (kc_init_done && !hold_reset && !sys_ready && ($urandom_range(3) == 0)) begin
      sys_ready <= 1'b1;
    end
  end

  // checks against the model, then the model takes this edge's inputs
  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      model.reset();
      windows.delete();
      rp_pend.delete();
      rp_expect.delete();
      rp_skip.delete();
      sync_hist1 = '0;
      sync_hist2 = '0;
      ready_seen = 0;
      first_mc_pending = 1;
      kill_evt_count = 0;
      foreach (rej_level[c]) begin
        rej_level[c] = 0;
        rej_set[c]   = 0;
      end
      rej_due.delete();
      rej_due_client.delete();
      rej_last_start = -100;
      rej_slow_start = -100;
      foreach (rej_start[c]) begin
        rej_start[c] = -100;
        rej_slow[c]  = 0;
      end
      seen_up = 0;
      lines_pend = 0;
      mc_evt_due = 0;
    end else begin
      if (out_hold && (kc_mc_valid === 1'b1) && (rp_mc_ready === 1'b1)) begin
        out_room--;
        out_wait = out_gap;
      end else if (out_wait != 0) begin
        out_wait--;
      end
      check_outputs();
      take_inputs();
    end
  end

  // every new latch on the kill state is reported by its kill event within
  // four edges of the edge that shows it, whatever m_me holds
  always @(posedge clk) begin
    late_edge++;
    if (rst_n && late_watch) begin
      if (kc_kill_global && !late_global_q) begin
        late_latches.push_back('{SCOPE_GLOBAL, 16'd0, late_edge, 0});
        late_latch_count++;
      end
      for (int target = 0; target < 64; target++) begin
        if (kc_kill_client[target] && !late_client_q[target]) begin
          late_latches.push_back('{SCOPE_CLIENT, 16'(target), late_edge, 0});
          late_latch_count++;
        end
      end
      for (int target = 0; target < 32; target++) begin
        if (kc_kill_chan[target] && !late_chan_q[target]) begin
          late_latches.push_back('{SCOPE_CHANNEL, 16'(target), late_edge, 0});
          late_latch_count++;
        end
      end
      if (kc_evt_valid[0] === 1'b1) begin
        int found;
        found = -1;
        late_evt_edges.push_back(late_edge);
        late_evt_data.push_back(kc_evt_data[31:0]);
        if (kc_evt_data[17:16] == SCOPE_INST) begin
          late_inst_edges.push_back(late_edge);
          late_inst_targets.push_back(kc_evt_data[15:0]);
          found = -2;
        end
        foreach (late_latches[index]) begin
          if ((found < 0) && (late_latches[index].scope == kc_evt_data[17:16]) &&
              (late_latches[index].target == kc_evt_data[15:0])) begin
            found = index;
          end
        end
        if (found == -1) begin
          fail($sformatf("kill event %h with no latch seen", kc_evt_data[31:0]));
        end else if (found >= 0) begin
          if (int'(late_edge - late_latches[found].latch_edge) > late_worst) begin
            late_worst = int'(late_edge - late_latches[found].latch_edge);
          end
          late_latches.delete(found);
        end
      end
      foreach (late_latches[index]) begin
        if (!late_latches[index].late && (late_edge > late_latches[index].latch_edge + 4)) begin
          late_latches[index].late = 1;
          fail($sformatf(
               "kill scope %0d target %0d latched at edge %0d has no kill event within 4 edges",
               late_latches[index].scope,
               late_latches[index].target,
               late_latches[index].latch_edge
               ));
        end
      end
    end
    late_global_q = (kc_kill_global === 1'b1);
    late_client_q = kc_kill_client;
    late_chan_q   = kc_kill_chan;
  end

  task automatic check_outputs();
    int index;
    // scalar kill state, skipping targets a pin may be latching now
    if ((kc_kill_global !== model.global_kill) && !window_open(SCOPE_GLOBAL, 0)) begin
      fail($sformatf("global %b, model %b", kc_kill_global, model.global_kill));
    end
    for (int target = 0; target < 64; target++) begin
      if ((kc_kill_client[target] !== model.client[target]) && !window_open(
              SCOPE_CLIENT, 16'(target)
          )) begin
        fail($sformatf(
             "client %0d kill %b, model %b", target, kc_kill_client[target], model.client[target]));
      end
    end
    for (int target = 0; target < 32; target++) begin
      if ((kc_kill_chan[target] !== model.chan[target]) && !window_open(
              SCOPE_CHANNEL, 16'(target)
          )) begin
        fail($sformatf(
             "channel %0d kill %b, model %b", target, kc_kill_chan[target], model.chan[target]));
      end
    end

    // instrument map reads, loaded two edges after their sample edge
    if (rp_expect.exists(edge_count)) begin
      if (!rp_skip[edge_count]) begin
        checked_reads++;
        if (kc_rp_inst_kill !== rp_expect[edge_count]) begin
          fail($sformatf("map read %b, model %b", kc_rp_inst_kill, rp_expect[edge_count]));
        end
      end
      rp_expect.delete(edge_count);
      rp_skip.delete(edge_count);
    end

    // kill map query
    if (kc_kq_valid === 1'b1) begin
      if (!kq_wait) fail("query response without a request");
      if (!kq_skip) begin
        checked_queries++;
        if (kc_kq_hit !== kq_expect) begin
          fail($sformatf("query %0d hit %b, model %b", kq_target, kc_kq_hit, kq_expect));
        end
      end
      kq_wait = 0;
    end

    // mass-cancel requests in any order, the reset one first
    if ((kc_mc_valid === 1'b1) && (rp_mc_ready === 1'b1)) begin
      checked_mcs++;
      if (first_mc_pending && (kc_mc_cause != CAUSE_RESET)) begin
        fail($sformatf("first mass-cancel after reset has cause %0d", kc_mc_cause));
      end
      first_mc_pending = 0;
      index = model.find_mc(kc_mc_scope, kc_mc_target, kc_mc_cause, kc_mc_time);
      if (index < 0) begin
        fail($sformatf(
             "unexpected mass-cancel scope %0d target %0d cause %0d time %0d",
             kc_mc_scope,
             kc_mc_target,
             kc_mc_cause,
             kc_mc_time
             ));
        foreach (model.mcs[pending]) $display("  expected %s", model.mcs[pending].show());
      end else begin
        model.mcs.delete(index);
      end
    end
    if (kc_kill_evt === 1'b1) begin
      kill_evt_count++;
      checked_events++;
      index = model.find_event(kc_evt_data[31:0]);
      if (kc_evt_code[7:0] != 8'h01) fail($sformatf("kill event code %h", kc_evt_code[7:0]));
      if (index < 0) fail($sformatf("unexpected kill event %h", kc_evt_data[31:0]));
      else model.evts.delete(index);
    end
    if (mc_evt_due != (kc_evt_valid[3] === 1'b1)) begin
      fail($sformatf("mass-cancel event %b, expected %b", kc_evt_valid[3], mc_evt_due));
    end else if (mc_evt_due && (kc_evt_data[127:96] != mc_evt_data)) begin
      fail($sformatf("mass-cancel event data %h, expected %h", kc_evt_data[127:96], mc_evt_data));
    end
    mc_evt_due  = (kc_mc_valid === 1'b1) && (rp_mc_ready === 1'b1);
    mc_evt_data = {14'd0, kc_mc_scope, kc_mc_target};

    // rearm results in order
    if ((kc_rearm_ok === 1'b1) || (kc_rearm_refused === 1'b1)) begin
      checked_results++;
      if (model.results.size() == 0) begin
        fail($sformatf("rearm result ok %b refused %b not expected", kc_rearm_ok, kc_rearm_refused
             ));
      end else begin
        if ((kc_evt_data[63:32] != kc_evt_data[95:64]) ||
            (kc_evt_data[63:32] != {14'd0, model.results[0].scope, model.results[0].target})) begin
          fail($sformatf(
               "rearm event data %h, expected scope %0d target %0d",
               kc_evt_data[63:32],
               model.results[0].scope,
               model.results[0].target
               ));
        end
        if (kc_rearm_ok === 1'b1) rearms_ok++;
        else rearms_refused++;
        if ((kc_rearm_ok !== model.results[0].ok) || (kc_rearm_refused !== !model.results[0].ok))
        begin
          fail($sformatf(
               "rearm ok %b refused %b, model ok %b",
               kc_rearm_ok,
               kc_rearm_refused,
               model.results[0].ok
               ));
        end
        void'(model.results.pop_front());
      end
    end
    if ((model.results.size() != 0) && (model.results[0].deadline < edge_count)) begin
      fail("rearm result overdue");
      void'(model.results.pop_front());
    end
  endtask

  // one counted reject: leak, count, and a kill when above the bucket size.
  // The engine takes rejects in order, at most one a cycle. A reject that
  // finds a fast one of its client in flight (taken 1 to 5 cycles before) is
  // slow and latches a cycle later. It waits while a slow one of its client
  // is in flight, and nothing is taken in the cycle after a slow one.
  function automatic void take_reject(bit [5:0] client, bit [63:0] stamp);
    longint unsigned u;
    longint unsigned span;
    longint level;
    bit [31:0] cfg;
    longint start;
    bit slow;
    cfg = cfg_rej_rate[32*client+:32];
    level = rej_level[client];
    u = stamp >> 20;
    if (rej_set[client] && (u >= rej_tick[client])) begin
      span = u - rej_tick[client];
      if (span > 65535) span = 65535;
      level = level - longint'(cfg[15:0]) * longint'(span);
      if (level < 0) level = 0;
    end
    level = level + 1;
    if (level > 65536) level = 65536;
    rej_level[client] = int'(level);
    rej_tick[client] = u;
    rej_set[client] = 1;
    start = longint'(edge_count);
    if (start <= rej_last_start) start = rej_last_start + 1;
    if (rej_slow[client] && (start - rej_start[client] <= 6)) start = rej_start[client] + 7;
    if (start == rej_slow_start + 1) start++;
    slow = !rej_slow[client] && (start - rej_start[client] <= 5);
    rej_last_start = start;
    rej_start[client] = start;
    rej_slow[client] = slow;
    if (slow) rej_slow_start = start;
    if ((cfg != 0) && (level > longint'(cfg[31:16]))) begin
      // the record is taken two edges after the decision point, and the
      // kill must latch within 8 edges of that point
      if (start + (slow ? 6 : 5) > longint'(edge_count) + 6) begin
        fail($sformatf(
             "client %0d reject-rate kill due %0d edges after its decision point",
             client,
             start + (slow ? 6 : 5) - longint'(edge_count) + 2
             ));
      end
      rej_due.push_back(start + (slow ? 6 : 5));
      rej_due_client.push_back(client);
    end
  endfunction

  task automatic take_inputs();
    bit [1:0] scope;
    bit [15:0] target;
    kill_mc mc;
    bit both;

    // the reset kill
    if (sys_ready && !ready_seen) begin
      ready_seen = 1;
      model.kill(SCOPE_GLOBAL, 0, CAUSE_RESET, ptp_time);
    end

    // apb commands
    if (ctl_kill_valid) begin
      model.kill(ctl_kill_scope, ctl_kill_target, CAUSE_APB, ptp_time);
    end
    // a second write that meets a reject counted after its room was given
    if (ctl_rearm_valid && u_dut.u_rej.probe_hold && u_dut.u_rej.u_ans.ans_valid_q &&
        (u_dut.u_rej.u_ans.late_q != 0)) begin
      rearms_late++;
    end
    if (ctl_apb_write) begin
      model.apb_write(ctl_rearm_valid, ctl_rearm_scope, ctl_rearm_target, cause_now(
                      ctl_rearm_scope, ctl_rearm_target), edge_count);
    end

    // pin windows close, then asserted pins open new ones
    for (int index = windows.size() - 1; index >= 0; index--) begin
      if (windows[index].close_edge <= edge_count) begin
        model.put(windows[index].scope, windows[index].target, 1);
        windows.delete(index);
      end
    end
    if (ready_seen) begin
      for (int pin = 0; pin < 2; pin++) begin
        scope  = pin_scope(pin);
        target = (scope == SCOPE_GLOBAL) ? 16'd0 : pin_target(pin);
        if (sync_hist2[pin] && model.target_valid(
                scope, target
            ) && !model.latched(
                scope, target
            ) && !window_open(
                scope, target
            )) begin
          windows.push_back('{pin, scope, target, edge_count + PIN_SLACK});
          mc = new(
              scope,
              target,
              (pin == 0) ? CAUSE_PIN0 : CAUSE_PIN1,
              ptp_time,
              ptp_time + 3 * PIN_SLACK
          );
          both = (pin == 0) && sync_hist2[1] && (pin_scope(1) == scope) &&
              ((scope == SCOPE_GLOBAL) || (pin_target(1) == target));
          if (both) mc.causes.push_back(CAUSE_PIN1);
          model.add_mc(mc);
        end
      end
    end
    sync_hist2 = sync_hist1;
    sync_hist1 = kill_pin;

    // reject-rate kills latch five edges after the engine takes the decision
    while ((rej_due.size() != 0) && (rej_due[0] <= edge_count)) begin
      if (rej_due[0] != edge_count) fail("reject-rate kill model late");
      if (!model.latched(SCOPE_CLIENT, 16'(rej_due_client[0]))) rej_kills++;
      model.kill(SCOPE_CLIENT, 16'(rej_due_client[0]), CAUSE_REJECT, ptp_time);
      void'(rej_due.pop_front());
      void'(rej_due_client.pop_front());
    end
    if (rp_dec_valid && !rp_dec_accept && rp_dec_sess_en && (rp_dec_reason != 8'd3)) begin
      take_reject(rp_dec_client, rp_dec_time);
    end
    foreach (cfg_rej_wr[c]) begin
      if (cfg_rej_wr[c]) begin
        rej_level[c] = 0;
        rej_set[c]   = 0;
      end
    end

    // all lines down, latched at the edge after the condition is seen
    if (lines_pend && ready_seen) begin
      if (!model.latched(SCOPE_GLOBAL, 0)) lines_kills++;
      model.kill(SCOPE_GLOBAL, 0, CAUSE_LINES, ptp_time);
    end
    lines_pend = cfg_kill_auto && seen_up && !seq_line_up[0] && !seq_line_up[1];
    seen_up = seen_up || seq_line_up[0] || seq_line_up[1];

    // reads see every map change up to and including the edge after their
    // sample edge, and load their bit at the edge after that
    if (rp_pend.exists(edge_count)) begin
      rp_expect[edge_count+2] = model.inst_map[rp_pend[edge_count]];
      rp_skip[edge_count+2]   = window_open(SCOPE_INST, 16'(rp_pend[edge_count]));
      rp_pend.delete(edge_count);
    end
    if (rp_kc_rd_valid) begin
      rp_pend[edge_count+1] = rp_kc_rd_inst;
    end
    if (ctl_kq_req) begin
      kq_target = 16'(ctl_kq_inst);
      kq_expect = model.inst_map[ctl_kq_inst];
      kq_skip   = window_open(SCOPE_INST, kq_target);
    end else if (kq_wait && window_open(SCOPE_INST, kq_target)) begin
      kq_skip = 1;
    end
  endtask

  // sequencing helpers
  task automatic wait_edges(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic push_cmd(int kind, bit [1:0] scope, bit [15:0] target);
    apb_q.push_back('{kind, scope, target});
  endtask

  task automatic push_rearm(bit [1:0] scope, bit [15:0] target);
    push_cmd(CMD_REARM, scope, target);
    push_cmd(CMD_REARM, scope, target);
  endtask

  task automatic drain_cmds();
    while ((apb_q.size() != 0) || kq_wait) @(posedge clk);
    wait_edges(12);
  endtask

  task automatic quiet(int count);
    drain_cmds();
    while ((windows.size() != 0) || (model.results.size() != 0)) @(posedge clk);
    wait_edges(count);
  endtask

  // the control unit holds a pin map write in pready while kc_pin_room is low
  task automatic set_pin_map(int pin, bit [1:0] scope, bit [15:0] target);
    @(negedge clk);
    while (rst_n && !kc_pin_room) @(negedge clk);
    cfg_pin_scope[pin*2+:2] = scope;
    cfg_pin_target[pin*16+:16] = target;
  endtask

  task automatic set_pin(int pin, bit level);
    @(negedge clk);
    kill_pin[pin] = level;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    hold_reset = 1'b1;
    wait_edges(cycles);
    @(negedge clk);
    rst_n = 1'b1;
    wait_edges($urandom_range(8));
    hold_reset = 1'b0;
    while (!ready_seen) @(posedge clk);
    wait_edges(4);
  endtask

  // directed: every scope from apb, re-latch, rearm ok and refused
  task automatic test_scopes();
    push_cmd(CMD_KILL, SCOPE_GLOBAL, 0);
    push_rearm(SCOPE_GLOBAL, 0);
    push_cmd(CMD_KILL, SCOPE_GLOBAL, 16'h1234);
    push_cmd(CMD_KILL, SCOPE_CLIENT, 5);
    push_cmd(CMD_KILL, SCOPE_CHANNEL, 7);
    push_cmd(CMD_KILL, SCOPE_INST, 1234);
    push_cmd(CMD_KILL, SCOPE_CLIENT, 5);
    push_cmd(CMD_KILL, SCOPE_CHANNEL, 7);
    push_cmd(CMD_KILL, SCOPE_INST, 1234);
    push_cmd(CMD_KILL, SCOPE_CLIENT, 64);
    push_cmd(CMD_KILL, SCOPE_CHANNEL, 40);
    push_cmd(CMD_KILL, SCOPE_INST, 16'hffff);
    push_cmd(CMD_QUERY, SCOPE_INST, 1234);
    push_cmd(CMD_QUERY, SCOPE_INST, 1235);
    for (int scope = 0; scope < 4; scope++) begin
      push_rearm(2'(scope), (scope == 1) ? 16'd5 : (scope == 2) ? 16'd7 : 16'd1234);
      push_rearm(2'(scope), (scope == 1) ? 16'd5 : (scope == 2) ? 16'd7 : 16'd1234);
    end
    push_cmd(CMD_QUERY, SCOPE_INST, 1234);

    // nothing is latched any more, and targets out of range never are
    for (int scope = 0; scope < 4; scope++) begin
      push_rearm(2'(scope), (scope == 1) ? 16'd5 : (scope == 2) ? 16'd7 : 16'd1234);
    end
    for (int scope = 1; scope < 4; scope++) begin
      push_rearm(2'(scope), (scope == 1) ? 16'd64 : (scope == 2) ? 16'd40 : 16'hffff);
    end
    quiet(20);
  endtask

  // directed: map reads at fixed distances from a kill and a rearm. A read
  // sampled at edge S sees the map of edge S + 1, so distances count from
  // that edge.
  task automatic test_map_edges();
    longint unsigned base;
    bit [15:0] inst;
    for (int distance = -2; distance <= 7; distance++) begin
      inst = 16'(2000 + 16 * (distance + 2));
      base = edge_count + 20;
      apb_sched[base] = '{CMD_KILL, SCOPE_INST, inst};
      rp_sched[base+distance-1] = inst[INST_W-1:0];
      wait_edges(30);
      base = edge_count + 20;
      apb_sched[base] = '{CMD_REARM, SCOPE_INST, inst};
      apb_sched[base+5] = '{CMD_REARM, SCOPE_INST, inst};
      rp_sched[base+5+distance-1] = inst[INST_W-1:0];
      wait_edges(40);
    end
    // same word, neighbouring bits, kills four cycles apart under reads
    base = edge_count + 20;
    for (int step = 0; step < 6; step++) begin
      apb_sched[base+4*step]  = '{CMD_KILL, SCOPE_INST, 16'(3000 + step)};
      rp_sched[base+4*step]   = 14'(3000 + step);
      rp_sched[base+4*step+2] = 14'(3000 + step - 1);
    end
    wait_edges(60);
    quiet(10);
  endtask

  // directed: each pin on each scope, then rearm once released
  task automatic test_pins();
    bit [15:0] target;
    for (int pin = 0; pin < 2; pin++) begin
      for (int scope = 0; scope < 4; scope++) begin
        target = (scope == 1) ? 16'(10 + pin) : (scope == 2) ? 16'(20 + pin) : 16'(4000 + pin);
        set_pin_map(pin, 2'(scope), target);
        wait_edges(4);
        set_pin(pin, 1'b1);
        wait_edges(PIN_SLACK + 8);
        // a rearm while the pin holds is refused
        push_rearm(2'(scope), target);
        quiet(4);
        set_pin(pin, 1'b0);
        wait_edges(6);
        push_rearm(2'(scope), target);
        quiet(4);
      end
      set_pin_map(pin, SCOPE_GLOBAL, 0);
    end
  endtask

  // directed: cause present at the first or only at the second write
  task automatic test_rearm_cause();
    set_pin_map(0, SCOPE_CLIENT, 9);
    wait_edges(4);
    set_pin(0, 1'b1);
    wait_edges(PIN_SLACK + 8);
    push_cmd(CMD_REARM, SCOPE_CLIENT, 9);
    drain_cmds();
    set_pin(0, 1'b0);
    wait_edges(6);
    push_cmd(CMD_REARM, SCOPE_CLIENT, 9);
    quiet(4);
    push_rearm(SCOPE_CLIENT, 9);
    quiet(4);

    set_pin_map(1, SCOPE_CHANNEL, 3);
    push_cmd(CMD_KILL, SCOPE_CHANNEL, 3);
    push_cmd(CMD_REARM, SCOPE_CHANNEL, 3);
    drain_cmds();
    set_pin(1, 1'b1);
    wait_edges(6);
    push_cmd(CMD_REARM, SCOPE_CHANNEL, 3);
    quiet(4);
    set_pin(1, 1'b0);
    wait_edges(6);
    push_rearm(SCOPE_CHANNEL, 3);
    quiet(4);
    set_pin_map(0, SCOPE_GLOBAL, 0);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // directed: a one-cycle pin pulse that meets an apb kill in the intake
  task automatic test_pin_pulse();
    longint unsigned base;
    for (int pin = 0; pin < 2; pin++) begin
      set_pin_map(pin, SCOPE_CLIENT, 16'(33 + pin));
      base = edge_count + 20;
      apb_sched[base] = '{CMD_KILL, SCOPE_CLIENT, 16'(40 + pin)};
      while (edge_count != base - 3) @(negedge clk);
      kill_pin[pin] = 1'b1;
      @(negedge clk);
      kill_pin[pin] = 1'b0;
      quiet(4);
      push_rearm(SCOPE_CLIENT, 16'(33 + pin));
      push_rearm(SCOPE_CLIENT, 16'(40 + pin));
      quiet(4);
      set_pin_map(pin, SCOPE_GLOBAL, 0);
    end
  endtask

  // directed: the mass-cancel fifo holds 14 requests that m_me does not take
  // when each pin fires, so both kills latch at once and their mass-cancels
  // wait. The instrument kill reaches the map while its mass-cancel waits.
  task automatic test_pin_backlog();
    longint unsigned base;
    set_pin_map(0, SCOPE_CLIENT, 40);
    set_pin_map(1, SCOPE_INST, 4321);
    wait_edges(4);
    mc_percent = 0;
    base = edge_count + 10;
    for (int client = 0; client < 14; client++) begin
      apb_sched[base+5*client] = '{CMD_KILL, SCOPE_CLIENT, 16'(client)};
    end
    wait_edges(5 * 14 + 20);
    if (model.mcs.size() < 14) begin
      fail($sformatf("backlog of %0d mass-cancels, meant 14", model.mcs.size()));
    end
    last_inst = 16'd4321;
    random_rp = 1;
    set_pin(0, 1'b1);
    wait_edges(12);
    set_pin(1, 1'b1);
    wait_edges(20);
    if (!kc_kill_client[40]) fail("pin 0 kill not latched under a full mass-cancel backlog");
    set_pin(0, 1'b0);
    set_pin(1, 1'b0);
    wait_edges(6);
    random_rp  = 0;
    mc_percent = 100;
    quiet(20);
    push_rearm(SCOPE_CLIENT, 40);
    push_rearm(SCOPE_INST, 4321);
    for (int client = 0; client < 14; client++) push_rearm(SCOPE_CLIENT, 16'(client));
    quiet(10);
    set_pin_map(0, SCOPE_GLOBAL, 0);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // directed: another write between the two rearm writes
  task automatic test_rearm_broken();
    push_cmd(CMD_KILL, SCOPE_CLIENT, 11);
    push_cmd(CMD_KILL, SCOPE_INST, 777);
    push_cmd(CMD_REARM, SCOPE_CLIENT, 11);
    push_cmd(CMD_OTHER, 0, 0);
    push_cmd(CMD_REARM, SCOPE_CLIENT, 11);
    push_cmd(CMD_REARM, SCOPE_CLIENT, 11);
    push_cmd(CMD_REARM, SCOPE_INST, 777);
    push_cmd(CMD_KILL, SCOPE_INST, 778);
    push_cmd(CMD_REARM, SCOPE_INST, 777);
    push_cmd(CMD_REARM, SCOPE_INST, 777);
    push_cmd(CMD_REARM, SCOPE_CLIENT, 12);
    push_cmd(CMD_REARM, SCOPE_INST, 777);
    push_cmd(CMD_REARM, SCOPE_INST, 777);
    quiet(10);
  endtask

  // random apb traffic with reads, pins held
  task automatic random_apb(int commands);
    bit [ 1:0] scope;
    bit [15:0] target;
    random_rp = 1;
    for (int c = 40; c < 44; c++) set_rej(c, $urandom_range(8), $urandom_range(2));
    repeat (commands / 2) begin
      push_dec_random(40, 43);
    end
    repeat (commands) begin
      scope = 2'($urandom_range(3));
      case (scope)
        SCOPE_GLOBAL: target = 16'($urandom_range(3));
        SCOPE_CLIENT:
        target = ($urandom_range(19) == 0) ? 16'($urandom_range(65535, 64)) :
            ($urandom_range(3) == 0) ? 16'($urandom_range(43, 40)) : 16'($urandom_range(63));
        SCOPE_CHANNEL:
        target = ($urandom_range(19) == 0) ? 16'($urandom_range(65535, 32)) :
            16'($urandom_range(31));
        default: begin
          case ($urandom_range(
              19
          ))
            0: target = 16'($urandom_range(65535, N_INST));
            1, 2: target = 16'($urandom_range(N_INST - 1));
            default: target = hot_inst[$urandom_range(31)];
          endcase
        end
      endcase
      case ($urandom_range(
          19
      ))
        0, 1, 2, 3, 4, 5, 6: push_cmd(CMD_KILL, scope, target);
        7, 8, 9, 10, 11: push_rearm(scope, target);
        12: begin
          push_cmd(CMD_REARM, scope, target);
          push_cmd(CMD_OTHER, 0, 0);
          push_cmd(CMD_REARM, scope, target);
        end
        13: push_cmd(CMD_REARM, scope, target);
        14, 15: push_cmd(CMD_OTHER, 0, 0);
        16, 17: push_cmd(CMD_QUERY, SCOPE_INST, hot_inst[$urandom_range(31)]);
        default: push_cmd(CMD_IDLE, 0, 16'($urandom_range(20)));
      endcase
      while (apb_q.size() > 4) @(posedge clk);
    end
    drain_cmds();
    drain_decs();
    random_rp = 0;
  endtask

  // random pin traffic, no apb, with rejects of a few clients counted
  // beside it
  task automatic random_pins(int steps);
    bit [1:0] scope;
    bit [15:0] target;
    int pin;
    random_rp = 1;
    for (int c = 40; c < 44; c++) set_rej(c, $urandom_range(8), $urandom_range(2));
    repeat (steps / 2) begin
      push_dec_random(40, 43);
    end
    repeat (steps) begin
      pin = $urandom_range(1);
      case ($urandom_range(
          3
      ))
        0: begin
          // maps change only once every pin kill is settled
          @(negedge clk);
          while ((windows.size() != 0) || !kc_pin_room) @(negedge clk);
          scope = 2'($urandom_range(3));
          case (scope)
            SCOPE_CLIENT: target = 16'($urandom_range(70));
            SCOPE_CHANNEL: target = 16'($urandom_range(35));
            SCOPE_INST: target = hot_inst[$urandom_range(31)];
            default: target = 16'($urandom());
          endcase
          cfg_pin_scope[pin*2+:2] = scope;
          cfg_pin_target[pin*16+:16] = target;
        end
        default: set_pin(pin, 1'($urandom_range(1)));
      endcase
      wait_edges($urandom_range(12, 1));
    end
    drain_decs();
    random_rp = 0;
  endtask

  // release every pin and rearm whatever they latched
  task automatic release_pins();
    set_pin(0, 1'b0);
    set_pin(1, 1'b0);
    quiet(8);
  endtask

  // the verdict of a directed test, after its summary line
  task automatic end_directed(string summary);
    $display("%s", summary);
    if (errors != 0) begin
      $fatal(1, "tb_aw_kill_ctl: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask

  task automatic finish_checks();
    drain_cmds();
    mc_percent = 100;
    quiet(100);
    if (model.mcs.size() != 0) begin
      foreach (model.mcs[index]) $display("  missing %s", model.mcs[index].show());
      fail($sformatf("%0d mass-cancel requests never came", model.mcs.size()));
    end
    if (model.evts.size() != 0) begin
      foreach (model.evts[index]) $display("  missing event %s", model.evts[index].show());
      fail($sformatf("%0d kill events never came", model.evts.size()));
      model.evts.delete();
    end
    if (kill_evt_count != model.mc_total) begin
      fail($sformatf("%0d kill events, model %0d new latches", kill_evt_count, model.mc_total));
    end
  endtask

  // mid-traffic reset
  task automatic reset_in_traffic();
    fork
      random_apb(40);
      begin
        wait_edges($urandom_range(150, 20));
        do_reset($urandom_range(6, 1));
      end
    join_any
    disable fork;
    random_rp = 0;
    // the reset bench state follows the dut
    while (!ready_seen) @(posedge clk);
    quiet(20);
  endtask

  // decisions for the reject-rate buckets, eight cycles apart unless told
  task automatic push_dec(bit [5:0] client, bit counts, int gap = 7);
    dec_q.push_back('{1'b1, client, counts, ptp_time - 64'd40});
    repeat (gap) dec_q.push_back('{1'b0, 6'd0, 1'b0, 64'd0});
  endtask

  // decisions as the risk pipeline makes them: well-formed orders 8 cycles
  // apart, and now and then an order with a short frame right behind it,
  // after which the next order is 15 cycles away
  task automatic push_dec_random(int client_lo, int client_hi);
    if ($urandom_range(7) == 0) begin
      push_dec(6'($urandom_range(client_hi, client_lo)), 1'($urandom_range(3) != 0), 0);
      push_dec(6'($urandom_range(client_hi, client_lo)), 1'($urandom_range(3) != 0),
               14 + $urandom_range(6));
    end else begin
      push_dec(6'($urandom_range(client_hi, client_lo)), 1'($urandom_range(3) != 0),
               7 + $urandom_range(12));
    end
  endtask

  task automatic set_rej(int client, int size, int leak);
    @(negedge clk);
    cfg_rej_rate[32*client+:32] = {16'(size), 16'(leak)};
    rej_wr_req[client] = 1'b1;
    wait_edges(2);
  endtask

  task automatic drain_decs();
    while (dec_q.size() != 0) @(posedge clk);
    wait_edges(20);
  endtask

  task automatic jump_ticks(longint unsigned ticks);
    @(negedge clk);
    ptp_jump = ticks << 20;
    wait_edges(2);
  endtask

  // directed: the reject-rate kill, the cause at a rearm, leak, cap, pair
  task automatic test_reject_rate();
    set_rej(7, 3, 1);
    // uncounted decisions first
    repeat (6) push_dec(7, 0);
    repeat (4) push_dec(7, 1);
    drain_decs();
    if (!kc_kill_client[7]) fail("reject-rate kill of client 7 not latched");
    // refused while the level is above the size, accepted once it leaks
    push_rearm(SCOPE_CLIENT, 7);
    quiet(4);
    jump_ticks(1);
    push_rearm(SCOPE_CLIENT, 7);
    quiet(4);
    jump_ticks(1);
    push_rearm(SCOPE_CLIENT, 7);
    quiet(4);
    if (kc_kill_client[7]) fail("client 7 not rearmed after the leak");

    // a write of REJECT_RATE empties the bucket
    push_dec(7, 1);
    drain_decs();
    set_rej(7, 3, 1);
    repeat (3) push_dec(7, 1);
    drain_decs();
    if (kc_kill_client[7]) fail("client 7 killed after its bucket was emptied");

    // a pair of rejects one cycle apart, the second over the size
    push_dec(7, 1, 0);
    push_dec(7, 1);
    drain_decs();
    if (!kc_kill_client[7]) fail("the second of a pair did not kill client 7");
    set_rej(7, 3, 1);
    jump_ticks(70000);
    push_rearm(SCOPE_CLIENT, 7);
    quiet(4);

    // size zero kills on the first reject; a zero REJECT_RATE never kills
    set_rej(9, 0, 100);
    push_dec(9, 1);
    set_rej(10, 0, 0);
    repeat (5) push_dec(10, 1);
    drain_decs();
    push_rearm(SCOPE_CLIENT, 9);
    quiet(4);
    set_rej(9, 0, 0);
    push_rearm(SCOPE_CLIENT, 9);
    quiet(4);

    // a large leak caps the span and empties the bucket
    set_rej(11, 2, 16'hffff);
    repeat (3) push_dec(11, 1);
    drain_decs();
    jump_ticks(100000);
    push_rearm(SCOPE_CLIENT, 11);
    quiet(4);
    repeat (2) push_dec(11, 1);
    drain_decs();
    if (kc_kill_client[11]) fail("client 11 killed after a full leak");

    // random decisions of a few clients with small buckets
    for (int c = 0; c < 8; c++) set_rej(c + 20, $urandom_range(6), $urandom_range(3));
    repeat (200) begin
      push_dec_random(20, 27);
      if ($urandom_range(30) == 0) jump_ticks($urandom_range(3));
    end
    drain_decs();
    for (int c = 0; c < 8; c++) begin
      jump_ticks(1);
      push_rearm(SCOPE_CLIENT, 16'(c + 20));
      quiet(2);
    end
    for (int c = 0; c < 64; c++) cfg_rej_rate[32*c+:32] = '0;
    for (int c = 0; c < 64; c++) push_rearm(SCOPE_CLIENT, 16'(c));
    quiet(10);
  endtask

  // directed: a REJECT_RATE write of client 12 that lands from two cycles
  // before its first reject to ten cycles after it, with that reject alone,
  // followed by a second one a cycle later (slow, rereading the bucket), or
  // followed by one 8 cycles later. The write can meet the first reject's
  // registered bucket write and the second reject's read in one cycle. The
  // bucket holds 2 of size 3 before, so the second reject kills when it is
  // counted ahead of the write, and three later rejects show the level the
  // write left.
  task automatic test_rej_write_corner();
    localparam int LEAD = 4;
    localparam int CLIENT = 12;
    int spacing[3] = '{0, 1, 8};
    for (int mode = 0; mode < 3; mode++) begin
      for (int offset = -2; offset <= 10; offset++) begin
        set_rej(CLIENT, 3, 0);
        repeat (2) push_dec(6'(CLIENT), 1);
        drain_decs();

        // dec_q and the write lane are empty here, so their entries pair up
        for (int step = 0; step < LEAD + 24; step++) begin
          dec_q.push_back('{1'b0, 6'd0, 1'b0, 64'd0});
          rej_wr_lane.push_back('0);
        end
        dec_q[LEAD] = '{1'b1, 6'(CLIENT), 1'b1, 64'd0};
        if (mode != 0) dec_q[LEAD+spacing[mode]] = '{1'b1, 6'(CLIENT), 1'b1, 64'd0};
        rej_wr_lane[LEAD+offset][CLIENT] = 1'b1;
        drain_decs();

        push_rearm(SCOPE_CLIENT, 16'(CLIENT));
        quiet(4);
        repeat (3) push_dec(6'(CLIENT), 1);
        drain_decs();
        set_rej(CLIENT, 0, 0);
        push_rearm(SCOPE_CLIENT, 16'(CLIENT));
        quiet(4);
      end
    end
  endtask

  // directed: the all-lines-down kill, refused and accepted rearms
  task automatic test_lines_down();
    push_rearm(SCOPE_GLOBAL, 0);
    quiet(4);
    @(negedge clk);
    cfg_kill_auto = 1'b1;
    seq_line_up   = 3'b100;
    wait_edges(10);
    if (kc_kill_global) fail("lines-down kill before any feed line was up");
    @(negedge clk);
    seq_line_up = 3'b101;
    wait_edges(10);
    @(negedge clk);
    seq_line_up = 3'b100;
    wait_edges(3);
    if (!kc_kill_global) fail("lines-down kill not latched within 3 edges");
    push_rearm(SCOPE_GLOBAL, 0);
    quiet(4);
    @(negedge clk);
    seq_line_up = 3'b010;
    wait_edges(4);
    push_rearm(SCOPE_GLOBAL, 0);
    quiet(4);
    if (kc_kill_global) fail("global kill not rearmed with line B up");
    @(negedge clk);
    seq_line_up = 3'b000;
    wait_edges(3);
    if (!kc_kill_global) fail("second lines-down kill not latched");
    @(negedge clk);
    cfg_kill_auto = 1'b0;
    push_rearm(SCOPE_GLOBAL, 0);
    quiet(4);
    @(negedge clk);
    seq_line_up = 3'b011;
    wait_edges(4);
  endtask

  // directed: a pin kill while its earlier mass-cancel is owed, and while the
  // map queue holds apb instrument kills that wait for their records
  task automatic test_pin_owed();
    longint unsigned base;
    set_pin_map(0, SCOPE_CLIENT, 50);
    set_pin_map(1, SCOPE_INST, 5555);
    wait_edges(4);
    mc_percent = 0;
    base = edge_count + 10;
    for (int client = 0; client < 14; client++) begin
      apb_sched[base+5*client] = '{CMD_KILL, SCOPE_CLIENT, 16'(client)};
    end
    for (int inst = 0; inst < 4; inst++) begin
      apb_sched[base+70+5*inst] = '{CMD_KILL, SCOPE_INST, 16'(6000 + 64 * inst)};
    end
    wait_edges(5 * 18 + 20);
    last_inst = 16'd5555;
    random_rp = 1;
    set_pin(0, 1'b1);
    wait_edges(PIN_SLACK + 4);
    set_pin_map(0, SCOPE_CLIENT, 51);
    wait_edges(PIN_SLACK + 4);
    if (!kc_kill_client[50] || !kc_kill_client[51]) fail("pin 0 kills not latched while owed");
    set_pin(1, 1'b1);
    wait_edges(PIN_SLACK + 8);
    set_pin(0, 1'b0);
    set_pin(1, 1'b0);
    wait_edges(6);
    random_rp  = 0;
    mc_percent = 100;
    quiet(20);
    push_rearm(SCOPE_CLIENT, 50);
    push_rearm(SCOPE_CLIENT, 51);
    push_rearm(SCOPE_INST, 5555);
    for (int inst = 0; inst < 4; inst++) push_rearm(SCOPE_INST, 16'(6000 + 64 * inst));
    for (int client = 0; client < 14; client++) push_rearm(SCOPE_CLIENT, 16'(client));
    quiet(10);
    set_pin_map(0, SCOPE_GLOBAL, 0);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // directed: instrument kills and rearms back to back, paced only by room
  task automatic test_inst_burst();
    cmd_gap_min = 2;
    mc_percent  = 20;
    random_rp   = 1;
    for (int n = 0; n < 60; n++) begin
      push_cmd(CMD_KILL, SCOPE_INST, 16'(7000 + 3 * n));
      if (n % 3 == 2) push_rearm(SCOPE_INST, 16'(7000 + 3 * (n - 2)));
    end
    drain_cmds();
    random_rp  = 0;
    mc_percent = 100;
    quiet(20);
    for (int n = 0; n < 60; n++) push_rearm(SCOPE_INST, 16'(7000 + 3 * n));
    quiet(10);
    cmd_gap_min = CMD_GAP;
  endtask

  // directed: client 7 killed by its reject rate keeps sending orders that
  // are rejected every 8 cycles, below the leak, while rearm pairs are
  // written. Each write must find room within REARM_WAIT_MAX cycles, and the
  // model judges each pair by the level at its writes.
  task automatic test_rej_stream(int delay, bit paired);
    int ok_before;
    int refused_before;
    set_rej(7, 3, 16'hffff);
    repeat (5) push_dec(7, 1);
    drain_decs();
    if (!kc_kill_client[7]) fail("reject-rate kill of client 7 not latched");
    set_rej(7, 400, 16'hffff);
    jump_ticks(1);
    cmd_delay = delay;
    rearm_wait_max = 0;
    ok_before = rearms_ok;
    rearms_late = 0;
    refused_before = rearms_refused;
    fork
      repeat (1800) begin
        while (dec_q.size() > 16) @(posedge clk);
        // an order and a short frame right behind it, then 8 cycles
        if (paired) dec_q.push_back('{1'b1, 6'd7, 1'b1, 64'd0});
        dec_q.push_back('{1'b1, 6'd7, 1'b1, 64'd0});
        repeat (7) dec_q.push_back('{1'b0, 6'd0, 1'b0, 64'd0});
      end
      for (int step = 0; step < 70; step++) begin
        wait_edges(180 + $urandom_range(7));
        if (step % 2 == 0) push_cmd(CMD_KILL, SCOPE_CLIENT, 7);
        push_rearm(SCOPE_CLIENT, 7);
        if (step % 20 == 19) jump_ticks(1);
      end
    join
    drain_decs();
    drain_cmds();
    quiet(10);
    cmd_delay = 0;
    if (rearm_wait_max > REARM_WAIT_MAX) begin
      fail($sformatf(
           "a rearm write waited %0d cycles for room, bound %0d", rearm_wait_max, REARM_WAIT_MAX));
    end
    if ((rearms_ok == ok_before) || (rearms_refused == refused_before)) begin
      fail($sformatf(
           "reject stream gave %0d accepted and %0d refused rearms",
           rearms_ok - ok_before,
           rearms_refused - refused_before
           ));
    end
    if ((delay != 0) && (rearms_late == 0))
      fail("no rearm write met a reject counted after its room");
    $display(
        "%s",
        $sformatf(
            "tb_aw_kill_ctl: reject stream, delay %0d, pairs %0d: %0d accepted, %0d refused, %0d %s %0d",
            delay, paired, rearms_ok - ok_before, rearms_refused - refused_before, rearms_late,
            "writes after a later reject, longest wait", rearm_wait_max));
    set_rej(7, 0, 0);
    push_rearm(SCOPE_CLIENT, 7);
    quiet(4);
  endtask

  // directed: rearm pairs whose second write meets the level near the bucket
  // size, some with a long pause between the writes, while the client keeps
  // sending a reject every 8 cycles
  task automatic test_rej_edge(int delay);
    int ok_before;
    int refused_before;
    set_rej(7, 20, 16'hffff);
    cmd_delay = delay;
    rearm_wait_max = 0;
    ok_before = rearms_ok;
    refused_before = rearms_refused;
    for (int step = 0; step < 40; step++) begin
      jump_ticks(1);
      fork
        repeat (40) begin
          while (dec_q.size() > 16) @(posedge clk);
          dec_q.push_back('{1'b1, 6'd7, 1'b1, 64'd0});
          repeat (7) dec_q.push_back('{1'b0, 6'd0, 1'b0, 64'd0});
        end
        begin
          push_cmd(CMD_KILL, SCOPE_CLIENT, 7);
          push_cmd(CMD_REARM, SCOPE_CLIENT, 7);
          if (step % 2 == 1) push_cmd(CMD_IDLE, 0, 16'($urandom_range(120, 20)));
          wait_edges($urandom_range(190, 100));
          push_cmd(CMD_REARM, SCOPE_CLIENT, 7);
        end
      join
      drain_decs();
      drain_cmds();
    end
    quiet(10);
    cmd_delay = 0;
    if (rearm_wait_max > REARM_WAIT_MAX) begin
      fail($sformatf(
           "a rearm write waited %0d cycles for room, bound %0d", rearm_wait_max, REARM_WAIT_MAX));
    end
    $display("%s", $sformatf(
                       "tb_aw_kill_ctl: level edge, delay %0d: %0d accepted, %0d refused, %s %0d",
                       delay, rearms_ok - ok_before, rearms_refused - refused_before,
                       "longest wait", rearm_wait_max));
    set_rej(7, 0, 0);
    push_rearm(SCOPE_CLIENT, 7);
    quiet(4);
  endtask

  // directed: a pin held high through reset latches its client kill within
  // four edges of the end of initialization, after the reset kill
  task automatic test_pin_reset();
    set_pin_map(0, SCOPE_CLIENT, 30);
    set_pin(0, 1'b1);
    do_reset(5);
    if (!kc_kill_client[30]) fail("pin 0 held through reset did not latch client 30");
    quiet(4);
    set_pin(0, 1'b0);
    wait_edges(6);
    push_rearm(SCOPE_CLIENT, 30);
    quiet(4);
    if (kc_kill_client[30]) fail("client 30 not rearmed after pin 0 fell");
    set_pin_map(0, SCOPE_GLOBAL, 0);
  endtask

  // directed: a pin remapped while high latches its new target by P + 4.
  // The old target then has no cause and rearms; the new one is refused.
  task automatic test_pin_remap();
    set_pin_map(1, SCOPE_CLIENT, 12);
    wait_edges(4);
    set_pin(1, 1'b1);
    wait_edges(PIN_SLACK + 8);
    if (!kc_kill_client[12]) fail("pin 1 did not latch client 12");
    set_pin_map(1, SCOPE_CLIENT, 13);
    wait_edges(4);
    #1;
    if (!kc_kill_client[13]) fail("pin 1 remapped while high did not latch client 13 by P + 4");
    push_rearm(SCOPE_CLIENT, 12);
    quiet(4);
    if (kc_kill_client[12]) fail("client 12 not rearmed after pin 1 was remapped");
    push_rearm(SCOPE_CLIENT, 13);
    quiet(4);
    if (!kc_kill_client[13]) fail("client 13 rearmed while pin 1 holds it");
    set_pin_map(1, SCOPE_INST, 4444);
    wait_edges(4);
    set_pin_map(1, SCOPE_CHANNEL, 6);
    wait_edges(PIN_SLACK + 4);
    set_pin(1, 1'b0);
    wait_edges(6);
    push_rearm(SCOPE_CLIENT, 13);
    push_rearm(SCOPE_INST, 4444);
    push_rearm(SCOPE_CHANNEL, 6);
    quiet(4);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // directed: pins while m_me takes nothing. Pin 0 latches client kills until
  // its record queue is busy, so a pin map write waits in pready while the pin
  // keeps rising. Pin 1 rises and falls on an instrument behind a blocked
  // map queue head and is remapped. Every latch must fall in its window.
  task automatic test_pin_full();
    longint unsigned base;
    bit map_done;
    set_pin_map(0, SCOPE_CLIENT, 50);
    set_pin_map(1, SCOPE_INST, 4600);
    wait_edges(4);
    mc_percent = 0;
    base = edge_count + 10;
    for (int client = 0; client < 14; client++) begin
      apb_sched[base+5*client] = '{CMD_KILL, SCOPE_CLIENT, 16'(client)};
    end
    wait_edges(5 * 14 + 20);

    // pin 0 fills its record queue
    set_pin(0, 1'b1);
    wait_edges(PIN_SLACK + 6);
    set_pin_map(0, SCOPE_CLIENT, 51);
    wait_edges(PIN_SLACK + 6);
    set_pin_map(0, SCOPE_CLIENT, 52);
    wait_edges(PIN_SLACK + 6);
    if (!kc_kill_client[50] || !kc_kill_client[51] || !kc_kill_client[52]) begin
      fail("pin 0 kills not latched while their mass-cancels are owed");
    end
    if (kc_pin_room) fail("pin map room with two records of pin 0 queued");
    map_done = 0;
    fork
      begin
        set_pin_map(0, SCOPE_CLIENT, 53);
        map_done = 1;
      end
      begin
        // the pin falls and rises again on its latched target, and pin 1
        // rises and falls on its instrument behind the blocked queue head
        last_inst = 16'd4600;
        random_rp = 1;
        repeat (6) begin
          set_pin(0, 1'b0);
          set_pin(1, 1'b1);
          wait_edges(2);
          set_pin(0, 1'b1);
          set_pin(1, 1'b0);
          wait_edges(3);
        end
        if (map_done) fail("pin map write passed with pin 0's record queue busy");
        push_rearm(SCOPE_CLIENT, 5);
        wait_edges(20);
        if (model.results.size() != 0) fail("rearm passed with pin 0's record queue busy");
        mc_percent = 100;
      end
    join
    wait_edges(PIN_SLACK + 6);
    if (!kc_kill_client[53]) fail("pin 0 did not latch client 53 after its map write");

    // pin 1 remapped over instruments while the map queue drains slowly
    mc_percent = 0;
    set_pin(1, 1'b1);
    for (int step = 0; step < 6; step++) begin
      set_pin_map(1, SCOPE_INST, 16'(4601 + 64 * step));
      last_inst = 16'(4601 + 64 * step);
      apb_sched[edge_count+3] = '{CMD_KILL, SCOPE_INST, 16'(5200 + step)};
      repeat (3) begin
        set_pin(1, 1'b0);
        wait_edges(1);
        set_pin(1, 1'b1);
        wait_edges(4);
      end
    end
    wait_edges(20);
    mc_percent = 100;
    set_pin(0, 1'b0);
    set_pin(1, 1'b0);
    quiet(20);

    // pin 1 rises on one instrument and is remapped to another a few cycles
    // later, so that the remap can meet the first kill's push
    for (int delay = 0; delay < 6; delay++) begin
      set_pin_map(1, SCOPE_INST, 16'(4800 + 2 * delay));
      wait_edges(4);
      set_pin(1, 1'b1);
      repeat (delay) @(negedge clk);
      set_pin_map(1, SCOPE_INST, 16'(4801 + 2 * delay));
      last_inst = 16'(4801 + 2 * delay);
      wait_edges(PIN_SLACK + 8);
      set_pin(1, 1'b0);
      wait_edges(6);
    end
    random_rp = 0;
    quiet(20);
    for (int delay = 0; delay < 6; delay++) begin
      push_rearm(SCOPE_INST, 16'(4800 + 2 * delay));
      push_rearm(SCOPE_INST, 16'(4801 + 2 * delay));
    end
    for (int client = 0; client < 14; client++) push_rearm(SCOPE_CLIENT, 16'(client));
    for (int client = 50; client < 54; client++) push_rearm(SCOPE_CLIENT, 16'(client));
    push_rearm(SCOPE_INST, 4600);
    for (int step = 0; step < 6; step++) begin
      push_rearm(SCOPE_INST, 16'(4601 + 64 * step));
      push_rearm(SCOPE_INST, 16'(5200 + step));
    end
    quiet(10);
    set_pin_map(0, SCOPE_GLOBAL, 0);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // an apb kill write held in pready until kc_kill_room was high the cycle
  // before; returns once it has completed
  task automatic apb_kill_write(bit [1:0] scope, bit [15:0] target);
    @(negedge clk);
    while (!kc_kill_room || (cmd_gap < cmd_gap_min)) @(negedge clk);
    apb_sched[edge_count+2] = '{CMD_KILL, scope, target};
    wait_edges(2);
  endtask

  // directed: pin 0 latches client kills behind a queue of apb mass-cancels
  // while m_me takes nothing. The output stage takes six mass-cancels at one
  // every 100 cycles, so the last apb kills wait in pready and the pin's
  // later records wait for room. Counter 56 counts kill events, so a read
  // completing at edge P must find every latch made by P - 8 reported.
  task automatic test_pin_late();
    longint unsigned map_edge[5];
    longint unsigned read_edge;
    longint unsigned wait_start;
    int reported;
    int expected;
    int kill_waits;
    int map_waits;

    push_rearm(SCOPE_GLOBAL, 0);
    quiet(10);
    set_pin_map(0, SCOPE_CLIENT, 40);
    wait_edges(4);
    late_latches.delete();
    late_evt_edges.delete();
    late_latch_count = 0;
    late_worst = 0;
    late_watch = 1;
    out_room = 6;
    out_gap = 100;
    out_wait = 0;
    out_hold = 1;

    kill_waits = 0;
    for (int client = 0; client < 16; client++) begin
      wait_start = edge_count;
      apb_kill_write(SCOPE_CLIENT, 16'(client));
      if (edge_count - wait_start > 2 + CMD_GAP) kill_waits++;
    end
    $display("tb_aw_kill_ctl: %0d of 16 kill writes waited in pready", kill_waits);

    wait_edges(400);
    set_pin(0, 1'b1);
    wait_edges(100);
    map_waits = 0;
    for (int step = 0; step < 5; step++) begin
      wait_start = edge_count;
      set_pin_map(0, SCOPE_CLIENT, 16'(41 + step));
      map_edge[step] = edge_count + 1;
      if (map_edge[step] - wait_start > 2) map_waits++;
      wait_edges(3);
      // a pin map write made while the pin stays high latches by P + 4
      if (!kc_kill_client[41+step]) begin
        fail($sformatf("client %0d not latched by P + 4 of its pin map write", 41 + step));
      end
      wait_edges(1);
    end
    $display("tb_aw_kill_ctl: %0d of 5 pin map writes waited in pready", map_waits);

    wait_edges(30 - 4);
    read_edge = edge_count;
    if (kc_kill_client[15:0] != 16'hffff) fail("clients 0 to 15 not all latched");
    if (kc_kill_client[45:40] != 6'h3f) fail("clients 40 to 45 not all latched");
    // every latch of this test was made at least 20 edges before P - 8
    expected = 16 + 1 + 5;
    reported = 0;
    foreach (late_evt_edges[index]) if (late_evt_edges[index] <= read_edge - 8) reported++;
    if (reported != expected) begin
      fail($sformatf(
           "counter 56 read at edge %0d counts %0d kills, %0d latched by P - 8",
           read_edge,
           reported,
           expected
           ));
    end
    if (late_latch_count != expected) begin
      fail($sformatf("%0d latches seen on the kill state, %0d made", late_latch_count, expected));
    end

    wait_edges(270);
    out_hold   = 0;
    mc_percent = 100;
    set_pin(0, 1'b0);
    quiet(40);
    late_watch = 0;
    $display("tb_aw_kill_ctl: %0d kill events, latest %0d edges after its latch",
             late_evt_edges.size(), late_worst);
    push_rearm(SCOPE_CLIENT, 40);
    for (int step = 0; step < 5; step++) push_rearm(SCOPE_CLIENT, 16'(41 + step));
    for (int client = 0; client < 16; client++) push_rearm(SCOPE_CLIENT, 16'(client));
    quiet(10);
    set_pin_map(0, SCOPE_GLOBAL, 0);
  endtask

  // the edge of the first kill event of an instrument, 0 when none came
  function automatic longint unsigned inst_evt_edge(bit [15:0] target);
    foreach (late_inst_targets[index]) begin
      if (late_inst_targets[index] == target) return late_inst_edges[index];
    end
    return 0;
  endfunction

  // directed: pin 0 names instrument 50 and latches it while m_me takes
  // nothing and the mass-cancel queue is full, so its mass-cancel waits for
  // room. Pin 0 is then remapped to instrument 51, either while it stays high
  // or while it is low, rising again 60 cycles later. The new kill must be
  // logged within 4 cycles of its latch and counted by counter 56, whatever
  // m_me holds.
  task automatic test_pin_inst_late(bit pin_low);
    longint unsigned map_edge;
    longint unsigned rise_edge;
    longint unsigned latch_by;
    longint unsigned read_edge;
    longint unsigned evt_edge;
    longint unsigned wait_start;
    int reported;
    int expected;
    bit hit;

    push_rearm(SCOPE_GLOBAL, 0);
    quiet(10);
    set_pin_map(0, SCOPE_INST, 50);
    set_pin_map(1, SCOPE_CLIENT, 40);
    wait_edges(4);
    late_latches.delete();
    late_evt_edges.delete();
    late_inst_edges.delete();
    late_inst_targets.delete();
    late_latch_count = 0;
    late_worst = 0;
    late_watch = 1;
    out_room = 6;
    out_gap = 100;
    out_wait = 0;
    out_hold = 1;

    for (int client = 0; client < 16; client++) begin
      apb_kill_write(SCOPE_CLIENT, 16'(client));
    end
    wait_edges(400);
    set_pin(1, 1'b1);
    wait_edges(100);
    for (int step = 0; step < 4; step++) begin
      set_pin_map(1, SCOPE_CLIENT, 16'(41 + step));
      wait_edges(4);
    end
    wait_edges(20);
    if (u_dut.mc_count < 14) begin
      fail($sformatf("mass-cancel queue holds %0d before pin 0 rises", u_dut.mc_count));
    end

    // instrument 50 latches and its mass-cancel waits for room
    set_pin(0, 1'b1);
    wait_edges(200);
    if (inst_evt_edge(50) == 0) fail("instrument 50 latched with no kill event");

    // instrument 51, named while the pin is high or low
    if (pin_low) begin
      set_pin(0, 1'b0);
      wait_edges(10);
    end
    @(negedge clk);
    wait_start = edge_count;
    set_pin_map(0, SCOPE_INST, 51);
    map_edge = edge_count + 1;
    // set_pin_map takes one negedge of its own before it looks at the room
    $display("tb_aw_kill_ctl: pin map write naming instrument 51 waited %0d cycles in pready",
             map_edge - wait_start - 2);
    latch_by = map_edge + 4;
    if (pin_low) begin
      wait_edges(60);
      set_pin(0, 1'b1);
      rise_edge = edge_count + 1;
      latch_by  = rise_edge + 7;
    end
    while (edge_count < latch_by + 30) @(posedge clk);

    // the kill is latched, logged within 4 cycles and counted by P + 8
    push_cmd(CMD_QUERY, SCOPE_INST, 51);
    while (kc_kq_valid !== 1'b1) @(posedge clk);
    hit = kc_kq_hit;
    if (!hit) fail("KILL_INST of instrument 51 reads 0 after its latch");
    read_edge = edge_count;
    evt_edge  = inst_evt_edge(51);
    if (evt_edge == 0) begin
      fail($sformatf("instrument 51 latched by edge %0d has no kill event by edge %0d", latch_by,
                     read_edge));
    end else if (evt_edge > latch_by + 4) begin
      fail($sformatf("instrument 51 latched by edge %0d logged at edge %0d", latch_by, evt_edge));
    end
    expected = 16 + 5 + 2;
    reported = 0;
    foreach (late_evt_edges[index]) if (late_evt_edges[index] <= read_edge - 8) reported++;
    if (reported != expected) begin
      fail($sformatf(
           "counter 56 read at edge %0d counts %0d kills, %0d latched by P - 8",
           read_edge,
           reported,
           expected
           ));
    end
    $display("tb_aw_kill_ctl: instrument 51 latched by edge %0d, kill event at edge %0d",
             latch_by, evt_edge);

    wait_edges(500);
    out_hold   = 0;
    mc_percent = 100;
    set_pin(0, 1'b0);
    set_pin(1, 1'b0);
    quiet(40);
    late_watch = 0;
    if (u_dut.u_rec.mc_owed_q != '0) fail("mass-cancels still owed after m_me was released");
    push_rearm(SCOPE_INST, 50);
    push_rearm(SCOPE_INST, 51);
    push_rearm(SCOPE_CLIENT, 40);
    for (int step = 0; step < 4; step++) push_rearm(SCOPE_CLIENT, 16'(41 + step));
    for (int client = 0; client < 16; client++) push_rearm(SCOPE_CLIENT, 16'(client));
    quiet(10);
    set_pin_map(0, SCOPE_GLOBAL, 0);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // directed: two KILL_CMD writes name instruments while the mass-cancel
  // queue stands at its apb room and both pins latch client kills that fill
  // its shared room, so the first instrument's mass-cancel waits in its slot.
  // The second instrument's kill must be logged within 4 cycles of its write
  // whatever m_me holds. The pins rise at every offset around the writes.
  task automatic test_apb_inst_late();
    longint unsigned write_edge[2];
    longint unsigned evt_edge;
    bit [15:0] inst;
    int held;

    push_rearm(SCOPE_GLOBAL, 0);
    quiet(10);
    held = 0;
    for (int delay = 0; delay < 10; delay++) begin
      set_pin_map(0, SCOPE_CLIENT, 50);
      set_pin_map(1, SCOPE_CLIENT, 51);
      wait_edges(4);
      late_latches.delete();
      late_evt_edges.delete();
      late_inst_edges.delete();
      late_inst_targets.delete();
      late_watch = 1;
      out_room = 0;
      out_wait = 0;
      out_hold = 1;
      for (int client = 0; client < 12; client++) begin
        apb_kill_write(SCOPE_CLIENT, 16'(client));
      end
      wait_edges(20);
      if (u_dut.mc_count != 12) begin
        fail($sformatf("mass-cancel queue holds %0d, not 12", u_dut.mc_count));
      end

      fork
        begin
          wait_edges(delay);
          set_pin(0, 1'b1);
          set_pin(1, 1'b1);
        end
        begin
          for (int index = 0; index < 2; index++) begin
            inst = 16'(60 + 2 * delay + index);
            @(negedge clk);
            while (!kc_kill_room) @(negedge clk);
            apb_sched[edge_count+2] = '{CMD_KILL, SCOPE_INST, inst};
            write_edge[index] = edge_count + 2;
            wait_edges(3);
          end
        end
      join
      wait_edges(40);
      if (u_dut.u_rec.mc_owed_q[2]) held++;
      for (int index = 0; index < 2; index++) begin
        inst = 16'(60 + 2 * delay + index);
        evt_edge = inst_evt_edge(inst);
        if (evt_edge == 0) begin
          fail($sformatf("instrument %0d written at edge %0d has no kill event", inst,
                         write_edge[index]));
        end else if (evt_edge > write_edge[index] + 5) begin
          fail($sformatf("instrument %0d written at edge %0d logged at edge %0d", inst,
                         write_edge[index], evt_edge));
        end
      end

      wait_edges(100);
      out_hold   = 0;
      mc_percent = 100;
      set_pin(0, 1'b0);
      set_pin(1, 1'b0);
      quiet(40);
      late_watch = 0;
      push_rearm(SCOPE_INST, 16'(60 + 2 * delay));
      push_rearm(SCOPE_INST, 16'(61 + 2 * delay));
      push_rearm(SCOPE_CLIENT, 50);
      push_rearm(SCOPE_CLIENT, 51);
      for (int client = 0; client < 12; client++) push_rearm(SCOPE_CLIENT, 16'(client));
      quiet(10);
    end
    $display("tb_aw_kill_ctl: %0d of 10 runs left an apb instrument mass-cancel in its slot",
             held);
    if (held == 0) fail("no run left an apb instrument mass-cancel waiting in its slot");
    set_pin_map(0, SCOPE_GLOBAL, 0);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // edge of the one kill event with this cause, scope and target, or 0 when
  // there is none or more than one
  function automatic longint unsigned evt_edge_of(bit [7:0] cause, bit [1:0] scope,
                                                  bit [15:0] target);
    longint unsigned found;
    int count;
    found = 0;
    count = 0;
    foreach (late_evt_data[index]) begin
      if (late_evt_data[index] == {cause, 6'd0, scope, target}) begin
        found = late_evt_edges[index];
        count++;
      end
    end
    if (count > 1) begin
      fail($sformatf("%0d kill events of cause %0d scope %0d target %0d", count, cause, scope,
                     target));
    end
    return (count == 1) ? found : 0;
  endfunction

  // an expected kill event, at most lag edges after edge from
  int expect_worst = 0;

  task automatic expect_evt(bit [7:0] cause, bit [1:0] scope, bit [15:0] target,
                            longint unsigned from, int lag);
    longint unsigned evt_edge;
    evt_edge = evt_edge_of(cause, scope, target);
    if ((evt_edge >= from) && (from != 0) && (int'(evt_edge - from) > expect_worst)) begin
      expect_worst = int'(evt_edge - from);
    end
    if (evt_edge == 0) begin
      fail($sformatf("no kill event of cause %0d scope %0d target %0d", cause, scope, target));
    end else if ((evt_edge < from) || (evt_edge > from + lag)) begin
      fail($sformatf("kill event of cause %0d scope %0d target %0d at edge %0d, expected by %0d",
                     cause, scope, target, evt_edge, from + lag));
    end
  endtask

  // mass-cancels taken, and the edges that show client and channel latches
  longint unsigned mc_seen_edge[bit [17:0]];
  longint unsigned latch_seen_edge[bit [17:0]];
  bit [63:0] seen_client_q = '0;
  bit [31:0] seen_chan_q = '0;

  always @(posedge clk) begin
    if (rst_n && (kc_mc_valid === 1'b1) && (rp_mc_ready === 1'b1)) begin
      mc_seen_edge[{kc_mc_scope, kc_mc_target}] = edge_count;
    end
    if (rst_n) begin
      for (int target = 0; target < 64; target++) begin
        if (kc_kill_client[target] && !seen_client_q[target]) begin
          latch_seen_edge[{SCOPE_CLIENT, 16'(target)}] = edge_count;
        end
      end
      for (int target = 0; target < 32; target++) begin
        if (kc_kill_chan[target] && !seen_chan_q[target]) begin
          latch_seen_edge[{SCOPE_CHANNEL, 16'(target)}] = edge_count;
        end
      end
    end
    seen_client_q = kc_kill_client;
    seen_chan_q   = kc_kill_chan;
  end

  // every mass-cancel taken since the lists were cleared has its kill event
  task automatic expect_mc_events();
    foreach (mc_seen_edge[key]) begin
      bit found;
      found = 0;
      foreach (late_evt_data[index]) begin
        if (late_evt_data[index][17:0] == key) found = 1;
      end
      if (!found) begin
        fail($sformatf("mass-cancel of scope %0d target %0d has no kill event", key[17:16],
                       key[15:0]));
      end
    end
  endtask

  function automatic longint unsigned latch_edge_of(bit [1:0] scope, bit [15:0] target);
    return latch_seen_edge.exists({scope, target}) ? latch_seen_edge[{scope, target}] : 0;
  endfunction

  // map results of new instrument kills, by instrument
  longint unsigned res_seen_edge[bit [15:0]];

  always @(posedge clk) begin
    if (rst_n && (u_dut.res_new_kill === 1'b1)) begin
      res_seen_edge[16'(u_dut.res_inst)] = edge_count;
    end
  end

  // directed: the kill event port meets a new instrument kill's map result
  // and both pins' staged kills in one cycle, and pin 1 stages another kill
  // in the next. Pin 1 names instrument 0x43 and is high for one cycle, is
  // remapped to client 2 while low and rises with pin 0 (channel 0) a few
  // cycles later, then is remapped to client 3 while it stays high. A KILL_CMD
  // write of a latched instrument ahead of the pin's map op, and a risk pipe
  // read, delay the map result across the pins' kills. Every kill must be
  // reported once with its data within four edges of its latch on the kill
  // state, or of its map result for the instrument, and every mass-cancel
  // taken needs its event.
  task automatic test_pin_evt_pair();
    localparam bit [15:0] INST = 16'h43;
    localparam bit [15:0] HELD_INST = 16'h44;
    localparam bit [15:0] CHAN = 16'd0;
    localparam bit [15:0] FIRST = 16'd2;
    localparam bit [15:0] SECOND = 16'd3;
    longint unsigned base;
    longint unsigned write_edge;
    longint unsigned rise_edge;
    int passed_over;
    int hits;
    int runs;

    push_rearm(SCOPE_GLOBAL, 0);
    push_cmd(CMD_KILL, SCOPE_INST, HELD_INST);
    quiet(10);
    hits = 0;
    runs = 0;
    for (int rise = -1; rise < 2; rise++) begin
      for (int lead = 0; lead < 4; lead++) begin
        for (int read = 0; read < 7; read++) begin
          runs++;
          set_pin_map(0, SCOPE_CHANNEL, CHAN);
          set_pin_map(1, SCOPE_INST, INST);
          wait_edges(4);
          late_latches.delete();
          late_evt_edges.delete();
          late_evt_data.delete();
          mc_seen_edge.delete();
          latch_seen_edge.delete();
          res_seen_edge.delete();
          late_watch = 1;

          // pin 1 high for one cycle latches the instrument
          // the map write to client 2 comes three cycles after the kill write
          @(negedge clk);
          base = edge_count + 1;
          apb_sched[base+1+lead] = '{CMD_KILL, SCOPE_INST, HELD_INST};
          if (read != 0) rp_sched[base+2+read] = INST_W'(HELD_INST);
          @(negedge clk);
          kill_pin[1] = 1'b1;
          @(negedge clk);
          kill_pin[1] = 1'b0;

          // both pins rise as late as one cycle before the map write lands,
          // and pin 1 is remapped in the cycle after it arms
          write_edge = base + 4 + lead;
          rise_edge  = longint'(write_edge) + longint'(rise);
          while (edge_count + 1 < rise_edge + 3) begin
            @(negedge clk);
            if (edge_count + 1 == write_edge) begin
              if (!kc_pin_room) fail("pin map write to client 2 would wait in pready");
              cfg_pin_scope[3:2] = SCOPE_CLIENT;
              cfg_pin_target[16+:16] = FIRST;
            end
            if (edge_count + 1 == rise_edge) kill_pin = 2'b11;
          end
          while (!kc_pin_room) @(negedge clk);
          cfg_pin_target[16+:16] = SECOND;

          // pin 1 staged and passed over in two cycles running
          passed_over = 0;
          repeat (12) begin
            @(posedge clk);
            if ((u_dut.u_rec.evt_push[2] === 1'b1) && (u_dut.u_rec.evt_in_pick[2] === 1'b0)) begin
              passed_over++;
              if (passed_over == 2) hits++;
            end else begin
              passed_over = 0;
            end
          end
          wait_edges(40);

          if (!res_seen_edge.exists(INST)) fail("no map result of instrument 0x43");
          expect_evt(CAUSE_PIN1, SCOPE_INST, INST, res_seen_edge.exists(INST) ?
                     res_seen_edge[INST] : 0, 4);
          expect_evt(CAUSE_PIN0, SCOPE_CHANNEL, CHAN, latch_edge_of(SCOPE_CHANNEL, CHAN), 4);
          expect_evt(CAUSE_PIN1, SCOPE_CLIENT, FIRST, latch_edge_of(SCOPE_CLIENT, FIRST), 4);
          expect_evt(CAUSE_PIN1, SCOPE_CLIENT, SECOND, latch_edge_of(SCOPE_CLIENT, SECOND), 4);
          expect_mc_events();
          if (mc_seen_edge.size() != 4) begin
            fail($sformatf("%0d mass-cancels taken in the run, 4 kills made",
                           mc_seen_edge.size()));
          end

          set_pin(0, 1'b0);
          set_pin(1, 1'b0);
          quiet(20);
          late_watch = 0;
          push_rearm(SCOPE_INST, INST);
          push_rearm(SCOPE_CHANNEL, CHAN);
          push_rearm(SCOPE_CLIENT, FIRST);
          push_rearm(SCOPE_CLIENT, SECOND);
          quiet(10);
        end
      end
    end
    $display("tb_aw_kill_ctl: %0d of %0d runs staged pin 1 kills in two cycles running %s", hits,
             runs, "behind other events");
    $display("tb_aw_kill_ctl: latest kill event %0d edges after its latch or map result",
             expect_worst);
    if (hits == 0) fail("no run staged pin 1 kills in two cycles running behind other events");
    push_rearm(SCOPE_INST, HELD_INST);
    quiet(10);
    set_pin_map(0, SCOPE_GLOBAL, 0);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // directed: two clients of size-zero buckets are killed by the reject rate
  // in two cycles running (an order and a short frame right behind it), and
  // pin 1 stages a client kill at every cycle around them. Every kill must
  // be reported once with its data, within four edges of its latch on the
  // kill state, and every mass-cancel taken needs its event.
  task automatic test_rej_evt_pair();
    bit [15:0] first;
    bit [15:0] second;
    bit [15:0] pin_client;
    longint unsigned rej_edge[$];
    int hits;

    push_rearm(SCOPE_GLOBAL, 0);
    quiet(10);
    hits = 0;
    for (int delay = 0; delay < 12; delay++) begin
      first = 16'(10 + delay);
      second = 16'(30 + delay);
      pin_client = 16'(50 + delay);
      set_rej(first, 0, 1);
      set_rej(second, 0, 1);
      set_pin_map(1, SCOPE_CLIENT, pin_client);
      wait_edges(4);
      late_latches.delete();
      late_evt_edges.delete();
      late_evt_data.delete();
      mc_seen_edge.delete();
      latch_seen_edge.delete();
      late_watch = 1;
      rej_edge.delete();

      fork
        begin
          push_dec(6'(first), 1, 0);
          push_dec(6'(second), 1, 14);
        end
        begin
          wait_edges(delay);
          set_pin(1, 1'b1);
        end
        begin
          repeat (30) begin
            @(posedge clk);
            if (u_dut.u_rec.rej_push === 1'b1) rej_edge.push_back(edge_count);
            if ((rej_edge.size() == 2) && (rej_edge[1] == rej_edge[0] + 1) &&
                (edge_count == rej_edge[0] + 2) && ((u_dut.u_rec.evt_in_owed != 3'b000) ||
                (u_dut.u_rec.evt_owed_q[1:0] != 2'b00))) begin
              hits++;
            end
          end
        end
      join
      drain_decs();

      if (!kc_kill_client[first] || !kc_kill_client[second]) begin
        fail($sformatf("clients %0d and %0d not both killed by the reject rate", first, second));
      end
      expect_evt(CAUSE_REJECT, SCOPE_CLIENT, first, latch_edge_of(SCOPE_CLIENT, first), 4);
      expect_evt(CAUSE_REJECT, SCOPE_CLIENT, second, latch_edge_of(SCOPE_CLIENT, second), 4);
      expect_evt(CAUSE_PIN1, SCOPE_CLIENT, pin_client, latch_edge_of(SCOPE_CLIENT, pin_client), 4);
      expect_mc_events();
      if (mc_seen_edge.size() != 3) begin
        fail($sformatf("%0d mass-cancels taken in the run, 3 kills made", mc_seen_edge.size()));
      end

      set_pin(1, 1'b0);
      quiet(20);
      late_watch = 0;
    end
    $display("tb_aw_kill_ctl: %0d of 12 runs met reject-rate kills in two cycles running %s", hits,
             "with another event");
    $display("tb_aw_kill_ctl: latest kill event %0d edges after its latch", expect_worst);
    if (hits == 0) fail("no run met reject-rate kills in two cycles running with another event");
    for (int c = 0; c < 64; c++) cfg_rej_rate[32*c+:32] = '0;
    for (int delay = 0; delay < 12; delay++) begin
      push_rearm(SCOPE_CLIENT, 16'(10 + delay));
      push_rearm(SCOPE_CLIENT, 16'(30 + delay));
      push_rearm(SCOPE_CLIENT, 16'(50 + delay));
    end
    quiet(10);
    set_pin_map(1, SCOPE_GLOBAL, 0);
  endtask

  // cycle watchdog
  initial begin
    int unsigned limit;
    limit = plusarg_or("max_cycles", 400000);
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_aw_kill_ctl: watchdog expired after %0d cycles", limit);
  end

  initial begin
    int unsigned rounds;
    model   = new(N_INST);
    mc_gate = new(100);
    rounds  = plusarg_or("rounds", 4);
    foreach (hot_inst[index]) hot_inst[index] = 16'($urandom_range(N_INST - 1));
    hot_inst[0] = 16'(N_INST - 1);
    hot_inst[1] = 16'd0;
    hot_inst[2] = 16'd63;
    hot_inst[3] = 16'd64;

    do_reset(5);
    if ($test$plusargs("pinfull")) begin
      test_pin_full();
      test_pin_owed();
      test_pin_backlog();
      finish_checks();
      end_directed($sformatf("tb_aw_kill_ctl: %0d mass-cancels, %0d reads checked",
                             checked_mcs, checked_reads));
    end
    if ($test$plusargs("pinlate")) begin
      test_pin_late();
      finish_checks();
      end_directed($sformatf("tb_aw_kill_ctl: %0d mass-cancels, %0d kill events checked",
                             checked_mcs, checked_events));
    end
    if ($test$plusargs("pininst")) begin
      test_pin_inst_late(0);
      test_pin_inst_late(1);
      finish_checks();
      end_directed($sformatf("tb_aw_kill_ctl: %0d mass-cancels, %0d kill events checked",
                             checked_mcs, checked_events));
    end
    if ($test$plusargs("apbinst")) begin
      test_apb_inst_late();
      finish_checks();
      end_directed($sformatf("tb_aw_kill_ctl: %0d mass-cancels, %0d kill events checked",
                             checked_mcs, checked_events));
    end
    if ($test$plusargs("pinevt")) begin
      test_pin_evt_pair();
      finish_checks();
      end_directed($sformatf("tb_aw_kill_ctl: %0d mass-cancels, %0d kill events checked",
                             checked_mcs, checked_events));
    end
    if ($test$plusargs("rejevt")) begin
      test_rej_evt_pair();
      finish_checks();
      end_directed($sformatf("tb_aw_kill_ctl: %0d reject-rate kills, %0d kill events checked",
                             rej_kills, checked_events));
    end
    if ($test$plusargs("rejwr")) begin
      test_rej_write_corner();
      finish_checks();
      end_directed($sformatf("tb_aw_kill_ctl: %0d reject-rate kills, %0d rearm results checked",
                             rej_kills, checked_results));
    end
    if ($test$plusargs("fixes")) begin
      test_pin_remap();
      if ($test$plusargs("pairs")) begin
        test_rej_stream(0, 1);
        test_rej_stream(2, 1);
      end else begin
        test_rej_stream(0, 0);
        test_rej_stream(2, 0);
        test_rej_edge(0);
        test_rej_edge(2);
      end
      test_pin_reset();
      finish_checks();
      end_directed($sformatf("tb_aw_kill_ctl: %0d mass-cancels, %0d rearm results checked",
                             checked_mcs, checked_results));
    end
    test_scopes();
    test_map_edges();
    test_pins();
    test_rearm_cause();
    test_pin_pulse();
    test_pin_backlog();
    test_rearm_broken();
    finish_checks();
    test_reject_rate();
    test_lines_down();
    test_pin_owed();
    test_inst_burst();
    test_pin_remap();
    test_rej_stream(2, 0);
    test_rej_edge(2);
    test_pin_reset();
    finish_checks();

    for (int round = 0; round < rounds; round++) begin
      mc_percent  = $urandom_range(100, 30);
      cmd_gap_min = CMD_GAP + $urandom_range(4);
      random_apb(300);
      random_pins(60);
      quiet(8);
      random_apb(100);
      release_pins();
      reset_in_traffic();
      finish_checks();
    end

    $display("tb_aw_kill_ctl: %0d reads, %0d mass-cancels, %0d rearm results, %0d queries checked",
             checked_reads, checked_mcs, checked_results, checked_queries);
    $display("tb_aw_kill_ctl: %0d kill events, %0d reject-rate kills, %0d lines-down kills",
             checked_events, rej_kills, lines_kills);
    if (errors != 0) begin
      $fatal(1, "tb_aw_kill_ctl: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
