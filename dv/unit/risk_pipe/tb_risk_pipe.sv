`timescale 1ns / 1ps

module tb_risk_pipe;
  import rp_tb_pkg::*;

  localparam int INST_W = $clog2(N_INST);
  localparam longint WATCHDOG_CYCLES = 300000;

  // watchdog outputs as of one edge
  typedef struct {
    bit [31:0]   dark;
    bit [31:0]   open_gap;
    bit [2047:0] since;
  } wd_state_t;

  typedef struct {
    bit v;
    bit [63:0] d;
    bit [7:0] k;
    bit l;
    bit [5:0] u;
    int id;
  } beat_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sys_ready = 1'b0;
  always #1.28 clk = ~clk;

  // order input
  logic [63:0] s_ord_tdata = '0;
  logic [7:0] s_ord_tkeep = '0;
  logic s_ord_tlast = 1'b0;
  logic [5:0] s_ord_tuser = '0;
  logic s_ord_tvalid = 1'b0;
  int s_ord_id = -1;
  wire s_ord_tready;

  // configuration
  logic [383:0] cfg_sess_client = '0;
  logic [63:0] cfg_sess_en = '0;
  logic [255:0] cfg_class_max_qty = '0;
  logic [255:0] cfg_class_thresh = '0;

  // parser to pipe
  wire rp_ord_room;
  wire rp_hold_slot;
  wire op_ord_valid;
  wire [7:0] op_ord_type;
  wire [7:0] op_ord_side;
  wire [31:0] op_ord_inst;
  wire [63:0] op_ord_coid;
  wire [63:0] op_ord_orig;
  wire [31:0] op_ord_price;
  wire [31:0] op_ord_qty;
  wire [5:0] op_ord_sess;
  wire [5:0] op_ord_client;
  wire op_ord_sess_en;
  wire op_ord_malformed;

  // stubs
  logic [63:0] ptp_time = '0;
  logic [127:0] seq_chan_epoch = '0;
  logic [31:0] wd_dark = '0;
  logic [31:0] wd_open = '0;
  logic [2047:0] wd_since = '0;
  logic [159:0] tbl_rp_rd_data = '0;
  wire rp_tbl_rd_valid;
  wire [INST_W-1:0] rp_tbl_rd_inst;
  logic kc_kill_global = 1'b0;
  logic [63:0] kc_kill_client = '0;
  logic [31:0] kc_kill_chan = '0;
  wire rp_kc_rd_valid;
  wire [INST_W-1:0] rp_kc_rd_inst;
  logic kc_rp_inst_kill = 1'b0;
  logic kc_mc_valid = 1'b0;
  wire rp_mc_ready;
  logic [1:0] kc_mc_scope = '0;
  logic [15:0] kc_mc_target = '0;
  logic [7:0] kc_mc_cause = '0;
  logic [63:0] kc_mc_time = '0;
  logic [63:0] s_exe_tdata = '0;
  logic [7:0] s_exe_tkeep = '0;
  logic s_exe_tlast = 1'b0;
  logic s_exe_tvalid = 1'b0;
  wire s_exe_tready;

  // outputs
  wire [63:0] m_me_tdata;
  wire [7:0] m_me_tkeep;
  wire m_me_tlast;
  wire m_me_tvalid;
  logic m_me_tready = 1'b1;
  wire [63:0] m_ses_tdata;
  wire [7:0] m_ses_tkeep;
  wire m_ses_tlast;
  wire [5:0] m_ses_tuser;
  wire m_ses_tvalid;
  logic m_ses_tready = 1'b1;
  wire rp_dec_valid;
  wire rp_dec_accept;
  wire [7:0] rp_dec_reason;
  wire [5:0] rp_dec_client;
  wire rp_dec_sess_en;
  wire [63:0] rp_dec_time;
  wire rp_evt_valid;
  wire [7:0] rp_evt_code;
  wire [31:0] rp_evt_data;

  // credit configuration and exposure readback
  logic [4095:0] cfg_limit = '1;
  logic [2047:0] cfg_rate = '0;
  logic [63:0] cfg_rate_wr = '0;
  logic ctl_expo_req = 1'b0;
  logic [5:0] ctl_expo_client = '0;
  wire rp_expo_valid;
  wire [63:0] rp_expo_value;

  aw_ord_parse #(
      .N_INST(N_INST)
  ) u_parse (
      .clk             (clk),
      .rst_n           (rst_n),
      .sys_ready       (sys_ready),
      .s_tdata         (s_ord_tdata),
      .s_tkeep         (s_ord_tkeep),
      .s_tlast         (s_ord_tlast),
      .s_tuser         (s_ord_tuser),
      .s_tvalid        (s_ord_tvalid),
      .s_tready        (s_ord_tready),
      .cfg_sess_client (cfg_sess_client),
      .cfg_sess_en     (cfg_sess_en),
      .rp_ord_room     (rp_ord_room),
      .rp_hold_slot    (rp_hold_slot),
      .op_ord_valid    (op_ord_valid),
      .op_ord_type     (op_ord_type),
      .op_ord_side     (op_ord_side),
      .op_ord_inst     (op_ord_inst),
      .op_ord_coid     (op_ord_coid),
      .op_ord_orig     (op_ord_orig),
      .op_ord_price    (op_ord_price),
      .op_ord_qty      (op_ord_qty),
      .op_ord_sess     (op_ord_sess),
      .op_ord_client   (op_ord_client),
      .op_ord_sess_en  (op_ord_sess_en),
      .op_ord_malformed(op_ord_malformed)
  );

  aw_risk_pipe #(
      .N_INST(N_INST)
  ) u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .sys_ready        (sys_ready),
      .ptp_time         (ptp_time),
      .cfg_class_max_qty(cfg_class_max_qty),
      .cfg_class_thresh (cfg_class_thresh),
      .cfg_limit        (cfg_limit),
      .cfg_rate         (cfg_rate),
      .cfg_rate_wr      (cfg_rate_wr),
      .ctl_expo_req     (ctl_expo_req),
      .ctl_expo_client  (ctl_expo_client),
      .rp_expo_valid    (rp_expo_valid),
      .rp_expo_value    (rp_expo_value),
      .op_ord_valid     (op_ord_valid),
      .op_ord_type      (op_ord_type),
      .op_ord_side      (op_ord_side),
      .op_ord_inst      (op_ord_inst),
      .op_ord_coid      (op_ord_coid),
      .op_ord_orig      (op_ord_orig),
      .op_ord_price     (op_ord_price),
      .op_ord_qty       (op_ord_qty),
      .op_ord_sess      (op_ord_sess),
      .op_ord_client    (op_ord_client),
      .op_ord_sess_en   (op_ord_sess_en),
      .op_ord_malformed (op_ord_malformed),
      .rp_ord_room      (rp_ord_room),
      .rp_hold_slot     (rp_hold_slot),
      .rp_tbl_rd_valid  (rp_tbl_rd_valid),
      .rp_tbl_rd_inst   (rp_tbl_rd_inst),
      .tbl_rp_rd_data   (tbl_rp_rd_data),
      .seq_chan_epoch   (seq_chan_epoch),
      .wd_dark          (wd_dark),
      .wd_open          (wd_open),
      .wd_since         (wd_since),
      .kc_kill_global   (kc_kill_global),
      .kc_kill_client   (kc_kill_client),
      .kc_kill_chan     (kc_kill_chan),
      .rp_kc_rd_valid   (rp_kc_rd_valid),
      .rp_kc_rd_inst    (rp_kc_rd_inst),
      .kc_rp_inst_kill  (kc_rp_inst_kill),
      .kc_mc_valid      (kc_mc_valid),
      .rp_mc_ready      (rp_mc_ready),
      .kc_mc_scope      (kc_mc_scope),
      .kc_mc_target     (kc_mc_target),
      .kc_mc_cause      (kc_mc_cause),
      .kc_mc_time       (kc_mc_time),
      .s_exe_tdata      (s_exe_tdata),
      .s_exe_tkeep      (s_exe_tkeep),
      .s_exe_tlast      (s_exe_tlast),
      .s_exe_tvalid     (s_exe_tvalid),
      .s_exe_tready     (s_exe_tready),
      .m_me_tdata       (m_me_tdata),
      .m_me_tkeep       (m_me_tkeep),
      .m_me_tlast       (m_me_tlast),
      .m_me_tvalid      (m_me_tvalid),
      .m_me_tready      (m_me_tready),
      .m_ses_tdata      (m_ses_tdata),
      .m_ses_tkeep      (m_ses_tkeep),
      .m_ses_tlast      (m_ses_tlast),
      .m_ses_tuser      (m_ses_tuser),
      .m_ses_tvalid     (m_ses_tvalid),
      .m_ses_tready     (m_ses_tready),
      .rp_dec_valid     (rp_dec_valid),
      .rp_dec_accept    (rp_dec_accept),
      .rp_dec_reason    (rp_dec_reason),
      .rp_dec_client    (rp_dec_client),
      .rp_dec_sess_en   (rp_dec_sess_en),
      .rp_dec_time      (rp_dec_time),
      .rp_evt_valid     (rp_evt_valid),
      .rp_evt_code      (rp_evt_code),
      .rp_evt_data      (rp_evt_data)
  );

  // execution reports: beats to drive, releases due, events owed
  typedef struct {
    bit v;
    bit [63:0] d;
    bit [7:0] k;
    bit l;
  } exe_beat_t;

  typedef struct {
    longint apply_edge;
    bit [5:0] client;
    bit [63:0] amount;
  } release_t;

  typedef struct {
    bit [31:0] data;
    longint due;
  } exe_evt_t;

  exe_beat_t exe_q[$];
  bit [63:0] exe_rx[$];
  bit exe_rx_keep_bad;
  release_t releases[$];
  exe_evt_t exe_evts[$];
  exe_evt_t dut_evts[$];
  bit [63:0] fill_req = '0;
  int n_releases = 0;
  int n_refused = 0;
  int n_exe_bad = 0;

  // testbench state
  rp_world w;
  longint edge_n = 0;
  beat_t drv_q[$];
  rp_frame frame_by_id[int];
  int want_by_id[int];
  int next_id = 0;
  rp_order rx_ord;
  longint prev_last_edge = -100;
  longint short_hold_until = -100;
  rp_order pending[$];
  rp_order decided[$];
  rp_order exp_me[$];
  rp_order exp_ses[$];
  rp_mc mc_req[$];
  rp_mc mc_taken[$];
  bit [159:0] rd_stage0;
  bit [159:0] rd_stage1;
  bit rd_stage0_v;
  bit rd_stage1_v;
  bit kq_bit;
  bit kq_v;
  bit kq_v0;
  bit [INST_W-1:0] kq_inst0;

  // ingress throttle: tready may only be low for the reasons the order spec lists
  bit sys_ready_prev;
  bit room_prev;
  bit slot_pend;
  longint slot_excuse_until = -100;
  int n_throttle_err = 0;

  // output monitors
  bit [63:0] me_beats[$];
  bit [63:0] ses_beats[$];
  longint me_first;
  longint ses_first;
  bit me_first_set;
  bit ses_first_set;
  longint me_next_free;
  longint ses_next_free;
  bit me_expect_abort;
  bit ses_expect_abort;
  bit me_seen_abort;

  // the watchdog stub loads its outputs at edge n with the world of edge n - 3
  localparam int WD_LATENCY = 3;
  wd_state_t wd_hist[$];

  // mass-cancel waits
  longint mc_head_since = -1;
  longint mc_delay_max = 0;
  int mc_bound = 0;

  // knobs
  int me_period = 0;
  int me_low = 0;
  int me_ready_pct = 100;
  int ses_ready_pct = 100;
  bit strict = 1'b1;
  bit need16 = 1'b0;
  int world_noise = 0;
  int ptp_step_max = 3;

  // results
  longint lat_min = 1000000;
  longint lat_max = 0;
  int n_orders = 0;
  int n_accept = 0;
  int n_mc = 0;
  int n_over16 = 0;
  int n_reason[16];
  int n_errors = 0;
  int n_resets = 0;
  string test_name;

  function automatic void fail(string msg);
    n_errors++;
    $error("[%0d] %s", edge_n, msg);
  endfunction

  // stub outputs follow the world at every edge
  task automatic snap_watchdog();
    wd_state_t snap;
    for (int c = 0; c < N_CHAN; c++) begin
      snap.dark[c] = w.dark[c];
      snap.open_gap[c] = w.open_gap[c];
      snap.since[64*c+:64] = w.since[c];
    end
    wd_hist.push_back(snap);
  endtask

  task automatic drive_world();
    wd_state_t snap;
    for (int c = 0; c < N_CHAN; c++) begin
      seq_chan_epoch[4*c+:4] <= w.epoch[c];
    end
    if (wd_hist.size() > WD_LATENCY) begin
      snap = wd_hist.pop_front();
      wd_dark  <= snap.dark;
      wd_open  <= snap.open_gap;
      wd_since <= snap.since;
    end
    kc_kill_global <= w.kill_global;
    kc_kill_client <= w.kill_client;
    kc_kill_chan <= w.kill_chan;
    ptp_time <= w.ptp;
    for (int s = 0; s < N_SESS; s++) begin
      cfg_sess_client[6*s+:6] <= w.sess_client[s];
      cfg_sess_en[s] <= w.sess_en[s];
    end
    for (int k = 0; k < N_CLASS; k++) begin
      cfg_class_max_qty[32*k+:32] <= w.max_qty[k];
      cfg_class_thresh[32*k+:32]  <= w.thresh[k];
    end
    for (int c = 0; c < N_CLIENT; c++) begin
      cfg_limit[64*c+:64] <= w.limit[c];
      cfg_rate[32*c+:32]  <= w.rate[c];
    end
  endtask

  // a RATE write: the fill pulse comes with the new value, and the bucket is
  // full from the edge that takes the pulse
  task automatic drive_fill();
    cfg_rate_wr <= fill_req;
    for (int c = 0; c < N_CLIENT; c++) begin
      if (fill_req[c]) begin
        w.level[c] = 256 * longint'(w.rate[c][31:16]);
        w.tick_set[c] = 0;
      end
    end
    fill_req = '0;
  endtask

  function automatic void exe_send(bit [5:0] client, bit [63:0] amount, int kind, int gap = 0);
    exe_beat_t b;
    int nbeats;
    bit [63:0] words[6];
    for (int g = 0; g < gap; g++) begin
      b.v = 0;
      b.d = {$urandom, $urandom};
      b.k = 8'($urandom);
      b.l = 1'($urandom);
      exe_q.push_back(b);
    end
    words[0] = {40'd0, 2'b00, client, 8'd32, 8'h30};
    words[1] = amount;
    words[2] = {$urandom, $urandom};
    words[3] = {$urandom, $urandom};
    words[4] = {$urandom, $urandom};
    words[5] = {$urandom, $urandom};
    nbeats   = 4;
    case (kind)
      EXE_SHORT: nbeats = $urandom_range(3, 1);
      EXE_LONG: nbeats = $urandom_range(6, 5);
      EXE_TYPE: words[0][7:0] = 8'h31 + 8'($urandom_range(3));
      EXE_LEN: words[0][15:8] = 8'd33;
      EXE_CLIENT: words[0][23:16] = 8'($urandom_range(255, 64));
      EXE_ZERO: words[0][24+8*$urandom_range(4)+:8] = 8'($urandom_range(255, 1));
      default: ;
    endcase
    for (int i = 0; i < nbeats; i++) begin
      b.v = 1;
      b.d = words[i];
      b.k = ((kind == EXE_KEEP) && (i == 1)) ? 8'hf0 : 8'hff;
      b.l = (i == nbeats - 1);
      exe_q.push_back(b);
    end
  endfunction

  // s_exe transfers, checked against the report format
  task automatic watch_exe();
    bit bad;
    bit [5:0] client;
    exe_evt_t e;
    release_t r;
    if (!(s_exe_tvalid && s_exe_tready)) return;
    if (s_exe_tkeep != 8'hff) exe_rx_keep_bad = 1;
    exe_rx.push_back(s_exe_tdata);
    if (!s_exe_tlast) return;
    client = exe_rx[0][21:16];
    bad = (exe_rx.size() != 4) || exe_rx_keep_bad || (exe_rx[0][7:0] != 8'h30) ||
        (exe_rx[0][15:8] != 8'd32) || (exe_rx[0][23:16] > 8'd63) || (exe_rx[0][63:24] != 0);
    if (bad) begin
      n_exe_bad++;
      e.data = {16'd0, 8'd1, 2'b00, client};
      e.due  = edge_n + 8;
      exe_evts.push_back(e);
    end else begin
      r.apply_edge = edge_n + 6;
      r.client = client;
      r.amount = exe_rx[1];
      releases.push_back(r);
    end
    exe_rx.delete();
    exe_rx_keep_bad = 0;
  endtask

  // releases applied at their edge, ahead of a reservation of the same edge
  task automatic apply_releases();
    exe_evt_t e;
    while (releases.size() != 0 && releases[0].apply_edge <= edge_n) begin
      release_t r;
      r = releases.pop_front();
      if (r.apply_edge != edge_n) fail("release applied late in the model");
      if (r.amount > w.expo[r.client]) begin
        n_refused++;
        e.data = {16'd0, 8'd2, 2'b00, r.client};
        e.due  = edge_n + 8;
        exe_evts.push_back(e);
      end else begin
        n_releases++;
        w.expo[r.client] -= r.amount;
      end
    end
  endtask

  // token bucket and exposure of an order that passed every earlier check
  function automatic void credit_check(rp_order o);
    bit [5:0] c;
    longint unsigned k;
    longint unsigned span;
    longint unsigned size;
    longint unsigned filled;
    bit [64:0] total;
    c = o.client;
    if (w.rate[c] != 0) begin
      size = w.rate[c][31:16];
      k = o.t4 >> 10;
      if (w.tick_set[c] && (k >= w.tick[c])) begin
        span = k - w.tick[c];
        if (span > 65535) span = 65535;
        filled = w.level[c] + longint'(w.rate[c][15:0]) * span;
        w.level[c] = (filled > 256 * size) ? 256 * size : filled;
      end
      w.tick[c] = k;
      w.tick_set[c] = 1;
      if (w.level[c] < 256) begin
        o.set_reason(R_RATE);
        return;
      end
    end
    total = {1'b0, w.expo[c]} + {1'b0, o.notional()};
    if (total > {1'b0, w.limit[c]}) begin
      o.set_reason(R_EXPOSURE);
      return;
    end
    w.expo[c] += o.notional();
    if (w.rate[c] != 0) w.level[c] -= 256;
  endfunction

  // a refused release may be logged before its apply edge, because the
  // engine takes it up to five cycles early, so events are matched both ways
  task automatic watch_events();
    exe_evt_t e;
    int found;
    if (rp_evt_valid) begin
      if (rp_evt_code != 8'h09) fail($sformatf("report event code %h", rp_evt_code));
      e.data = rp_evt_data;
      e.due  = edge_n + 8;
      dut_evts.push_back(e);
    end
    for (int i = dut_evts.size() - 1; i >= 0; i--) begin
      found = -1;
      foreach (exe_evts[j]) if (found < 0 && exe_evts[j].data == dut_evts[i].data) found = j;
      if (found >= 0) begin
        exe_evts.delete(found);
        dut_evts.delete(i);
      end
    end
    if (exe_evts.size() != 0 && exe_evts[0].due < edge_n) begin
      fail($sformatf("report event %h not logged", exe_evts[0].data));
      void'(exe_evts.pop_front());
    end
    if (dut_evts.size() != 0 && dut_evts[0].due < edge_n) begin
      fail($sformatf("unexpected report event %h", dut_evts[0].data));
      void'(dut_evts.pop_front());
    end
  endtask

  task automatic drive_exe();
    exe_beat_t b;
    if (exe_q.size() != 0) begin
      b = exe_q.pop_front();
      s_exe_tvalid <= b.v;
      s_exe_tdata  <= b.d;
      s_exe_tkeep  <= b.k;
      s_exe_tlast  <= b.l;
    end else begin
      s_exe_tvalid <= 1'b0;
      s_exe_tdata  <= {$urandom, $urandom};
      s_exe_tkeep  <= 8'($urandom);
      s_exe_tlast  <= 1'($urandom);
    end
  endtask

  // exposure of every client through the readback port
  task automatic check_exposure_all();
    int waited;
    for (int c = 0; c < N_CLIENT; c++) begin
      @(negedge clk);
      ctl_expo_req = 1'b1;
      ctl_expo_client = 6'(c);
      @(negedge clk);
      ctl_expo_req = 1'b0;
      waited = 1;
      while (!rp_expo_valid && waited < 4) begin
        @(negedge clk);
        waited++;
      end
      if (!rp_expo_valid) fail($sformatf("no exposure readback for client %0d", c));
      else if (rp_expo_value != w.expo[c]) begin
        fail($sformatf("client %0d exposure %0d, model %0d", c, rp_expo_value, w.expo[c]));
      end
    end
  endtask

  function automatic void latch_kill(bit [1:0] scope, bit [15:0] target, byte unsigned cause,
                                     longint at_edge);
    bit   fresh;
    rp_mc m;
    case (scope)
      SC_GLOBAL: begin
        fresh = !w.kill_global;
        w.kill_global = 1;
      end
      SC_CLIENT: begin
        fresh = !w.kill_client[target[5:0]];
        w.kill_client[target[5:0]] = 1;
      end
      SC_CHAN: begin
        fresh = !w.kill_chan[target[4:0]];
        w.kill_chan[target[4:0]] = 1;
      end
      default: begin
        fresh = !w.inst_kill[target%N_INST];
        w.inst_kill[target%N_INST] = 1;
      end
    endcase
    if (fresh) begin
      m = new();
      m.scope = scope;
      m.target = target;
      m.cause = cause;
      m.kill_time = w.ptp;
      m.latch_edge = at_edge;
      mc_req.push_back(m);
    end
  endfunction

  function automatic void apply_action(rp_action a, longint at_edge);
    case (a.kind)
      ACT_TBL:   w.tbl[a.index] = a.value;
      ACT_KILL:  latch_kill(a.value[1:0], a.value2[15:0], CAUSE_APB, at_edge);
      ACT_EPOCH: w.epoch[a.index] = a.value[3:0];
      ACT_DARK:  w.dark[a.index] = a.value[0];
      ACT_OPEN: begin
        w.open_gap[a.index] = a.value[0];
        w.since[a.index] = w.ptp - a.value2;
      end
      ACT_MAP:   w.inst_kill[a.index] = a.value[0];
      ACT_EXE:   exe_send(6'(a.index), a.value[63:0], int'(a.value2));
      default:   ;
    endcase
  endfunction

  // random changes of the world, for the random test
  function automatic void world_random(longint at_edge);
    int r;
    int c;
    if (world_noise == 0) return;
    r = $urandom_range(999);
    c = $urandom_range(N_CHAN - 1);
    if (r < world_noise) begin
      w.dark[c] = ($urandom_range(9) == 0);
    end else if (r < 2 * world_noise) begin
      w.open_gap[c] = $urandom_range(1);
      w.since[c] = w.ptp - $urandom_range(3000);
    end else if (r < 3 * world_noise) begin
      w.epoch[c] = ($urandom_range(7) == 0) ? 4'($urandom) : 4'd0;
    end else if (r < 4 * world_noise) begin
      int i;
      i = $urandom_range(31);
      w.tbl[i] = make_entry(
          $urandom_range(
              15
          ) != 0,
          $urandom_range(
              15
          ) == 0,
          $urandom_range(
              15
          ) != 0,
          $urandom_range(
              31
          ) == 0,
          ($urandom_range(
              15
          ) == 0) ? 4'd1 : 4'd0,
          5'(i),
          3'(i),
          32'd1000 + $urandom_range(
              20
          ),
          32'd2000 - $urandom_range(
              20)
      );
    end else if (r < 4 * world_noise + 3) begin
      latch_kill(($urandom_range(15) == 0) ? SC_GLOBAL : 2'($urandom_range(3, 1)),
                 16'($urandom_range(63)), CAUSE_APB, at_edge);
    end else if (r < 4 * world_noise + 8) begin
      if ($urandom_range(1) == 0) w.kill_global = 0;
      if ($urandom_range(2) == 0) begin
        w.kill_client = 0;
        w.kill_chan   = 0;
      end
      w.inst_kill[$urandom_range(63)] = 0;
    end
  endfunction

  // tready low only before sys_ready, without output room, in the hold after a short
  // frame, or in the slot skipped for a mass-cancel (taken at the end of the frame in progress)
  task automatic watch_throttle();
    if (!s_ord_tready && sys_ready_prev && room_prev && (edge_n > short_hold_until) &&
        (edge_n > slot_excuse_until) && !slot_pend) begin
      n_throttle_err++;
      if (n_throttle_err <= 10) fail("s_ord tready low with no reason to throttle");
      else n_errors++;
    end
    if (slot_pend && (s_ord_tvalid && s_ord_tready ? s_ord_tlast : rx_ord == null)) begin
      slot_pend = 0;
      slot_excuse_until = edge_n + 10;
    end
    if (rp_hold_slot) slot_pend = 1;
    sys_ready_prev = sys_ready;
    room_prev = rp_ord_room;
  endtask

  // observe s_ord transfers
  task automatic watch_input();
    rp_frame f;
    if (!(s_ord_tvalid && s_ord_tready)) return;
    if (edge_n <= short_hold_until) begin
      fail($sformatf("beat taken within the hold after a short frame (until %0d)", short_hold_until
           ));
    end
    if (rx_ord == null) begin
      rx_ord = new();
    end
    if (rx_ord.nbeats < 8) begin
      for (int i = 0; i < 8; i++) rx_ord.fb[8*rx_ord.nbeats+i] = s_ord_tdata[8*i+:8];
    end
    if (s_ord_tkeep != 8'hff) rx_ord.keep_bad = 1;
    rx_ord.nbeats++;
    if (s_ord_tlast) begin
      rx_ord.last_edge = edge_n;
      rx_ord.sess = s_ord_tuser;
      rx_ord.id = s_ord_id;
      if (frame_by_id.exists(s_ord_id)) begin
        f = frame_by_id[s_ord_id];
        foreach (f.acts[i]) rx_ord.acts.push_back(f.acts[i]);
        frame_by_id.delete(s_ord_id);
      end
      rx_ord.check_format();
      rx_ord.too_soon = (edge_n - prev_last_edge < 8);
      if (rx_ord.nbeats != 8) begin
        short_hold_until = edge_n + 7;
      end
      prev_last_edge = edge_n;
      pending.push_back(rx_ord);
      rx_ord = null;
    end
  endtask

  task automatic check_latency(rp_order o, longint first, ref longint next_free);
    longint lat;
    longint expect_first;
    lat = first - o.last_edge;
    if (lat < lat_min) lat_min = lat;
    if (lat > lat_max) lat_max = lat;
    if (lat != LATENCY) n_over16++;
    if (lat < LATENCY) fail($sformatf("order %0d latency %0d below 16", o.id, lat));
    // exactly 16, except for a frame that came too soon after the one before,
    // which goes out as soon as its output is free
    if (strict) begin
      expect_first = o.last_edge + LATENCY;
      if (o.too_soon && (next_free > expect_first)) expect_first = next_free;
      if (first != expect_first) begin
        fail($sformatf(
             "order %0d first beat at %0d, expected %0d (last beat %0d)",
             o.id,
             first,
             expect_first,
             o.last_edge
             ));
      end
    end
    if (need16 && lat != LATENCY) begin
      fail($sformatf("order %0d latency %0d under full load", o.id, lat));
    end
  endtask

  task automatic me_message();
    rp_order o;
    rp_mc m;
    if (me_expect_abort) begin
      if (me_beats.size() != 9) fail($sformatf("m_me abort has %0d beats", me_beats.size()));
      foreach (me_beats[i]) if (me_beats[i] != '1) fail("m_me abort beat not all-ones");
      me_expect_abort = 0;
      me_seen_abort = 1;
      me_next_free = me_first + 9;
      return;
    end
    if (me_beats.size() != 8) begin
      fail($sformatf("m_me message of %0d beats", me_beats.size()));
      return;
    end
    if (me_beats[0][7:0] == 8'h10) begin
      me_next_free = me_first + 8;
      if (mc_taken.size() == 0) begin
        fail("mass-cancel on m_me that was never requested");
        return;
      end
      m = mc_taken.pop_front();
      for (int i = 0; i < 8; i++) begin
        if (me_beats[i] != m.beat(i)) begin
          fail($sformatf("mass-cancel beat %0d %h, expected %h", i, me_beats[i], m.beat(i)));
        end
      end
      foreach (exp_me[i]) begin
        if (exp_me[i].last_edge + 12 < m.latch_edge) begin
          fail($sformatf(
               "mass-cancel latched at %0d ahead of order %0d decided at %0d",
               m.latch_edge,
               exp_me[i].id,
               exp_me[i].last_edge + 12
               ));
        end
      end
      n_mc++;
      return;
    end
    if (exp_me.size() == 0) begin
      fail($sformatf("unexpected order on m_me %h", me_beats[0]));
      return;
    end
    o = exp_me.pop_front();
    for (int i = 0; i < 8; i++) begin
      if (me_beats[i] != o.beats[i]) begin
        fail($sformatf("order %0d m_me beat %0d %h, expected %h", o.id, i, me_beats[i], o.beats[i]
             ));
      end
    end
    check_latency(o, me_first, me_next_free);
    me_next_free = me_first + 8;
  endtask

  task automatic ses_message();
    rp_order o;
    if (ses_expect_abort) begin
      if (ses_beats.size() != 9) fail($sformatf("m_ses abort has %0d beats", ses_beats.size()));
      foreach (ses_beats[i]) if (ses_beats[i] != '1) fail("m_ses abort beat not all-ones");
      ses_expect_abort = 0;
      ses_next_free = ses_first + 9;
      return;
    end
    if (ses_beats.size() != 4) begin
      fail($sformatf("m_ses message of %0d beats", ses_beats.size()));
      return;
    end
    if (exp_ses.size() == 0) begin
      fail($sformatf("unexpected reject on m_ses %h", ses_beats[0]));
      return;
    end
    o = exp_ses.pop_front();
    for (int i = 0; i < 4; i++) begin
      if (ses_beats[i] != o.beats[i]) begin
        fail($sformatf("order %0d m_ses beat %0d %h, expected %h", o.id, i, ses_beats[i], o.beats[i]
             ));
      end
    end
    check_latency(o, ses_first, ses_next_free);
    ses_next_free = ses_first + 4;
  endtask

  task automatic watch_outputs();
    if (m_me_tvalid) begin
      if (!me_first_set) begin
        me_first = edge_n;
        me_first_set = 1;
      end
      if (m_me_tready) begin
        if (m_me_tkeep != 8'hff) fail("m_me tkeep not all-ones");
        me_beats.push_back(m_me_tdata);
        if (m_me_tlast) begin
          me_message();
          me_beats.delete();
          me_first_set = 0;
        end
      end
    end
    if (m_ses_tvalid) begin
      if (!ses_first_set) begin
        ses_first = edge_n;
        ses_first_set = 1;
      end
      if (m_ses_tready) begin
        if (m_ses_tkeep != 8'hff) fail("m_ses tkeep not all-ones");
        if (!ses_expect_abort && exp_ses.size() != 0 && m_ses_tuser != exp_ses[0].sess) begin
          fail($sformatf("m_ses tuser %0d, expected %0d", m_ses_tuser, exp_ses[0].sess));
        end
        ses_beats.push_back(m_ses_tdata);
        if (m_ses_tlast) begin
          ses_message();
          ses_beats.delete();
          ses_first_set = 0;
        end
      end
    end
  endtask

  // decision pulse two edges after the decision edge
  task automatic watch_decisions();
    rp_order o;
    while (decided.size() != 0 && decided[0].last_edge + 14 < edge_n) begin
      o = decided.pop_front();
      fail($sformatf("order %0d has no decision pulse", o.id));
    end
    if (!rp_dec_valid) return;
    if (decided.size() == 0 || decided[0].last_edge + 14 != edge_n) begin
      fail("decision pulse without an order");
      return;
    end
    o = decided.pop_front();
    if (rp_dec_client != o.client || rp_dec_sess_en != o.sess_en || rp_dec_time != o.t4) begin
      fail($sformatf(
           "order %0d decision record client %0d enable %0d time %0d",
           o.id,
           rp_dec_client,
           rp_dec_sess_en,
           rp_dec_time
           ));
    end
    if (rp_dec_accept != o.accept || rp_dec_reason != o.reason) begin
      fail($sformatf(
           "order %0d decision accept %0d reason %0d, expected %0d %0d",
           o.id,
           rp_dec_accept,
           rp_dec_reason,
           o.accept,
           o.reason
           ));
    end
  endtask

  task automatic model_step();
    rp_order o;
    longint rel;
    bit rd_seen;
    bit kq_seen;

    // samples taken before this edge's updates
    foreach (pending[i]) begin
      o   = pending[i];
      rel = edge_n - o.last_edge;
      if (rel == 1) begin
        o.client  = cfg_sess_client[6*o.sess+:6];
        o.sess_en = cfg_sess_en[o.sess];
      end
      if (rel == 4) begin
        o.t4 = ptp_time;
        for (int c = 0; c < N_CHAN; c++) begin
          o.epoch_all[c] = seq_chan_epoch[4*c+:4];
          o.dark_all[c]  = w.dark[c];
          o.open_all[c]  = w.open_gap[c];
          o.since_all[c] = w.since[c];
        end
      end
      if (rel == 7) begin
        for (int k = 0; k < N_CLASS; k++) begin
          o.max_qty[k] = cfg_class_max_qty[32*k+:32];
          o.thresh[k]  = cfg_class_thresh[32*k+:32];
        end
      end
      if (rel == 12) begin
        o.kglobal = kc_kill_global;
        o.kclient = kc_kill_client;
        o.kchan   = kc_kill_chan;
      end
    end

    // this edge's updates
    w.ptp = w.ptp + 64'($urandom_range(ptp_step_max, 1));
    foreach (pending[i]) begin
      o   = pending[i];
      rel = edge_n - o.last_edge;
      foreach (o.acts[j]) if (o.acts[j].rel == rel) apply_action(o.acts[j], edge_n);
    end
    world_random(edge_n);

    // samples that see this edge's writes
    rd_seen = 0;
    kq_seen = 0;
    foreach (pending[i]) begin
      o   = pending[i];
      rel = edge_n - o.last_edge;
      if (rel == 4 && !o.malformed) begin
        o.ent   = w.tbl[o.inst()];
        rd_seen = 1;
        if (!rp_tbl_rd_valid || rp_tbl_rd_inst != o.inst()) begin
          fail($sformatf("order %0d table read missing at edge 4", o.id));
        end
      end
      if (rel == 10 && !o.malformed) begin
        kq_seen = 1;
        if (!rp_kc_rd_valid || rp_kc_rd_inst != o.inst()) begin
          fail($sformatf("order %0d kill map read missing at edge 10", o.id));
        end
      end
      if (rel == 11 && !o.malformed) begin
        o.ikill = w.inst_kill[o.inst()];
      end
    end
    if (rp_tbl_rd_valid && !rd_seen) fail("table read without an order at edge 4");
    if (rp_kc_rd_valid && !kq_seen) fail("kill map read without an order at edge 10");

    // read stubs
    tbl_rp_rd_data <= rd_stage1_v ? rd_stage1 : {$urandom, $urandom, $urandom, $urandom, $urandom};
    rd_stage1   = rd_stage0;
    rd_stage1_v = rd_stage0_v;
    rd_stage0_v = rp_tbl_rd_valid;
    rd_stage0   = w.tbl[rp_tbl_rd_inst];
    // the kill map stub: sampled at edge 10, map of edge 11, loaded at edge 12
    kc_rp_inst_kill <= kq_v ? kq_bit : 1'($urandom);
    kq_v     = kq_v0;
    kq_bit   = w.inst_kill[kq_inst0];
    kq_v0    = rp_kc_rd_valid;
    kq_inst0 = rp_kc_rd_inst;

    // decisions, after the releases of the same edge
    apply_releases();
    while (pending.size() != 0 && edge_n - pending[0].last_edge >= 12) begin
      o = pending.pop_front();
      o.decide();
      if (o.accept && !o.is_cancel()) credit_check(o);
      if (want_by_id.exists(o.id)) begin
        if (want_by_id[o.id] != o.reason) begin
          fail($sformatf(
               "order %0d: case meant reason %0d, model gives %0d", o.id, want_by_id[o.id], o.reason
               ));
        end
        want_by_id.delete(o.id);
      end
      n_orders++;
      n_reason[o.reason]++;
      if (o.accept) begin
        n_accept++;
        exp_me.push_back(o);
      end else begin
        exp_ses.push_back(o);
      end
      decided.push_back(o);
    end
  endtask

  task automatic mc_step();
    rp_mc m;
    if (kc_mc_valid && mc_head_since < 0) mc_head_since = edge_n - 1;
    if (kc_mc_valid && rp_mc_ready) begin
      m = mc_req.pop_front();
      mc_taken.push_back(m);
      if (edge_n - mc_head_since > mc_delay_max) mc_delay_max = edge_n - mc_head_since;
      if ((mc_bound > 0) && (edge_n - mc_head_since > mc_bound)) begin
        fail($sformatf("mass-cancel waited %0d cycles, bound %0d", edge_n - mc_head_since, mc_bound
             ));
      end
      mc_head_since = -1;
    end
    kc_mc_valid <= (mc_req.size() != 0);
    if (mc_req.size() != 0) begin
      kc_mc_scope  <= mc_req[0].scope;
      kc_mc_target <= mc_req[0].target;
      kc_mc_cause  <= mc_req[0].cause;
      kc_mc_time   <= mc_req[0].kill_time;
    end else begin
      kc_mc_scope  <= 2'($urandom);
      kc_mc_target <= 16'($urandom);
      kc_mc_cause  <= 8'($urandom);
      kc_mc_time   <= {$urandom, $urandom};
    end
  endtask

  task automatic drive_input();
    beat_t b;
    if (!s_ord_tvalid || s_ord_tready) begin
      if (drv_q.size() != 0) begin
        b = drv_q.pop_front();
      end else begin
        b.v  = 0;
        b.d  = {$urandom, $urandom};
        b.k  = 8'($urandom);
        b.l  = 1'($urandom);
        b.u  = 6'($urandom);
        b.id = -1;
      end
      s_ord_tvalid <= b.v;
      s_ord_tdata <= b.d;
      s_ord_tkeep <= b.k;
      s_ord_tlast <= b.l;
      s_ord_tuser <= b.u;
      s_ord_id <= b.id;
    end
  endtask

  // everything that happens at an edge
  always @(posedge clk) begin
    edge_n++;
    snap_watchdog();
    if (!rst_n) begin
      reset_model();
    end else begin
      watch_throttle();
      watch_input();
      watch_exe();
      watch_outputs();
      watch_decisions();
      watch_events();
      model_step();
      mc_step();
    end
    drive_world();
    drive_fill();
    drive_input();
    drive_exe();
    if (me_period > 0) m_me_tready <= ((edge_n % me_period) >= me_low);
    else m_me_tready <= ($urandom_range(99) < me_ready_pct);
    m_ses_tready <= ($urandom_range(99) < ses_ready_pct);
    if (edge_n > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", edge_n);
    end
  end

  function automatic void reset_model();
    rx_ord = null;
    pending.delete();
    decided.delete();
    exp_me.delete();
    exp_ses.delete();
    mc_req.delete();
    mc_taken.delete();
    me_beats.delete();
    ses_beats.delete();
    me_first_set = 0;
    ses_first_set = 0;
    me_expect_abort = 1;
    ses_expect_abort = 1;
    rd_stage0_v = 0;
    rd_stage1_v = 0;
    kq_v = 0;
    kq_v0 = 0;
    w.kill_global = 0;
    w.kill_client = 0;
    w.kill_chan = 0;
    foreach (w.inst_kill[i]) w.inst_kill[i] = 0;
    kc_mc_valid <= 0;
    mc_head_since = -1;
    exe_q.delete();
    exe_rx.delete();
    exe_rx_keep_bad = 0;
    releases.delete();
    exe_evts.delete();
    dut_evts.delete();
    fill_req = '0;
    prev_last_edge = -100;
    short_hold_until = -100;
    sys_ready_prev = 0;
    room_prev = 0;
    slot_pend = 0;
    slot_excuse_until = -100;
  endfunction

  // sequences, run at falling edges so that the edge block sees settled state
  task automatic configure();
    for (int s = 0; s < N_SESS; s++) begin
      w.sess_en[s] = (s < 60);
      w.sess_client[s] = 6'(s ^ 5);
    end
    for (int k = 0; k < N_CLASS; k++) begin
      w.max_qty[k] = 1000 * (k + 1);
      w.thresh[k]  = (k == 0) ? 32'd500 : 2000 * k;
    end
    for (int i = 0; i < 32; i++) begin
      w.tbl[i] = make_entry(1, 0, 1, 0, 0, 5'(i), 3'(i), 1000, 2000);
    end
    for (int c = 0; c < N_CHAN; c++) begin
      w.epoch[c] = 0;
      w.dark[c] = 0;
      w.open_gap[c] = 0;
      w.since[c] = 0;
    end
  endtask

  task automatic start(int init_cycles);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (init_cycles) @(negedge clk);
    sys_ready = 1'b1;
    latch_kill(SC_GLOBAL, 16'd0, CAUSE_RESET, edge_n + 1);
    repeat (30) @(negedge clk);
    w.kill_global = 0;
  endtask

  task automatic reset_now(int cycles);
    #0.4;
    rst_n = 1'b0;
    sys_ready = 1'b0;
    n_resets++;
    repeat (cycles) @(negedge clk);
    w.clear();
    configure();
    start(8 + $urandom_range(8));
  endtask

  function automatic void send(rp_frame f, int want = -1);
    beat_t b;
    int id;
    id = next_id++;
    if (f.acts.size() != 0) frame_by_id[id] = f;
    if (want >= 0) want_by_id[id] = want;
    for (int g = 0; g < f.gap_before; g++) begin
      b.v  = 0;
      b.d  = '0;
      b.k  = '0;
      b.l  = 0;
      b.u  = '0;
      b.id = -1;
      drv_q.push_back(b);
    end
    for (int i = 0; i < f.nbeats; i++) begin
      if (i != 0 && $urandom_range(99) < f.stall_pct) begin
        b.v  = 0;
        b.id = -1;
        drv_q.push_back(b);
      end
      b.v = 1;
      for (int j = 0; j < 8; j++) b.d[8*j+:8] = f.bytes[(8*i+j)%128];
      b.k  = (i == f.bad_keep_beat) ? 8'h7f : 8'hff;
      b.l  = (i == f.nbeats - 1);
      b.u  = f.sess;
      b.id = id;
      drv_q.push_back(b);
    end
  endfunction

  bit draining = 0;

  task automatic drain();
    int quiet;
    quiet = 0;
    draining = 1;
    while (quiet < 40) begin
      @(negedge clk);
      if (drv_q.size() == 0 && pending.size() == 0 && exp_me.size() == 0 &&
          exp_ses.size() == 0 && mc_req.size() == 0 && mc_taken.size() == 0 &&
          exe_q.size() == 0 && releases.size() == 0 && exe_evts.size() == 0 &&
          dut_evts.size() == 0 &&
          !s_exe_tvalid && !m_me_tvalid && !m_ses_tvalid && !s_ord_tvalid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    draining = 0;
  endtask

  function automatic rp_frame order(byte unsigned typ, int inst, int price, int qty, int sess = 1);
    rp_frame f;
    f = new();
    f.set_order(typ, inst, {32'hc0de, 32'(next_id)}, {32'h0419, 32'($urandom)}, price, qty,
                $urandom_range(1));
    f.sess = sess;
    return f;
  endfunction

  `include "rp_tests.svh"

  initial begin
    w = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "directed";
    reset_model();
    configure();
    repeat (3) @(negedge clk);
    start(10);
    case (test_name)
      "directed": test_directed();
      "random": test_random();
      "load": test_load();
      "credit": test_credit();
      "reports": test_reports();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    if (!me_seen_abort) fail("no abort frame on m_me");
    $display("orders %0d accepted %0d mass-cancels %0d resets %0d", n_orders, n_accept, n_mc,
             n_resets);
    for (int r = 0; r <= 12; r++) if (n_reason[r] != 0) $display("reason %0d: %0d", r, n_reason[r]);
    $display("releases %0d refused %0d malformed reports %0d", n_releases, n_refused, n_exe_bad);
    $display("latency min %0d max %0d, orders above 16: %0d", lat_min, lat_max, n_over16);
    $display("longest mass-cancel wait %0d cycles", mc_delay_max);
    if (n_errors != 0) $fatal(1, "%0d errors", n_errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
