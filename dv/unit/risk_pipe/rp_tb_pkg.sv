package rp_tb_pkg;

  localparam int N_INST = 1024;
  localparam int N_CHAN = 32;
  localparam int N_SESS = 64;
  localparam int N_CLASS = 8;
  localparam int LATENCY = 16;

  // reject reasons
  localparam byte unsigned R_NONE = 8'd0;
  localparam byte unsigned R_MALFORMED = 8'd1;
  localparam byte unsigned R_SESSION = 8'd2;
  localparam byte unsigned R_KILLED = 8'd3;
  localparam byte unsigned R_UNKNOWN = 8'd4;
  localparam byte unsigned R_HALTED = 8'd5;
  localparam byte unsigned R_QUOTE = 8'd6;
  localparam byte unsigned R_EPOCH = 8'd7;
  localparam byte unsigned R_STALE = 8'd8;
  localparam byte unsigned R_COLLAR = 8'd9;
  localparam byte unsigned R_MAX_QTY = 8'd10;
  localparam byte unsigned R_RATE = 8'd11;
  localparam byte unsigned R_EXPOSURE = 8'd12;
  localparam int N_CLIENT = 64;

  // kill scopes and causes
  localparam bit [1:0] SC_GLOBAL = 2'd0;
  localparam bit [1:0] SC_CLIENT = 2'd1;
  localparam bit [1:0] SC_CHAN = 2'd2;
  localparam bit [1:0] SC_INST = 2'd3;
  localparam byte unsigned CAUSE_APB = 8'd1;
  localparam byte unsigned CAUSE_RESET = 8'd6;

  // world actions scheduled at an edge relative to an order's last beat
  localparam int ACT_TBL = 0;
  localparam int ACT_KILL = 1;
  localparam int ACT_EPOCH = 2;
  localparam int ACT_DARK = 3;
  localparam int ACT_OPEN = 4;
  localparam int ACT_MAP = 5;
  localparam int ACT_EXE = 6;

  // execution report faults
  localparam int EXE_GOOD = 0;
  localparam int EXE_SHORT = 1;
  localparam int EXE_LONG = 2;
  localparam int EXE_KEEP = 3;
  localparam int EXE_TYPE = 4;
  localparam int EXE_LEN = 5;
  localparam int EXE_CLIENT = 6;
  localparam int EXE_ZERO = 7;
  localparam int EXE_KINDS = 8;

  function automatic bit [159:0] make_entry(bit cfg, bit halted, bit quote_valid, bit stale,
                                            bit [3:0] epoch, bit [4:0] chan, bit [2:0] cls,
                                            bit [31:0] band_lo, bit [31:0] band_hi);
    bit [159:0] e;
    e = '0;
    e[0] = cfg;
    e[1] = halted;
    e[2] = quote_valid;
    e[3] = stale;
    e[7:4] = epoch;
    e[12:8] = chan;
    e[15:13] = cls;
    e[63:32] = band_lo - 32'd5;
    e[95:64] = band_hi + 32'd5;
    e[127:96] = band_lo;
    e[159:128] = band_hi;
    return e;
  endfunction

  class rp_action;
    int rel;
    int kind;
    int index;
    bit [159:0] value;
    bit [63:0] value2;
    function new(int rel, int kind, int index, bit [159:0] value, bit [63:0] value2 = 0);
      this.rel = rel;
      this.kind = kind;
      this.index = index;
      this.value = value;
      this.value2 = value2;
    endfunction
  endclass

  // one frame to send on s_ord
  class rp_frame;
    byte unsigned bytes[];
    int nbeats;
    int bad_keep_beat;
    bit [5:0] sess;
    int gap_before;
    int stall_pct;
    rp_action acts[$];

    function new();
      bytes = new[128];
      foreach (bytes[i]) bytes[i] = 0;
      nbeats = 8;
      bad_keep_beat = -1;
      gap_before = 0;
      stall_pct = 0;
    endfunction

    function void set_order(byte unsigned typ, bit [31:0] inst, bit [63:0] coid, bit [63:0] orig,
                            bit [31:0] price, bit [31:0] qty, byte unsigned side = 0);
      bytes[0] = typ;
      bytes[1] = 8'd64;
      bytes[2] = side;
      bytes[3] = 0;
      for (int i = 0; i < 4; i++) bytes[4+i] = inst[8*i+:8];
      for (int i = 0; i < 8; i++) bytes[8+i] = coid[8*i+:8];
      for (int i = 0; i < 8; i++) bytes[16+i] = orig[8*i+:8];
      for (int i = 0; i < 4; i++) bytes[24+i] = price[8*i+:8];
      for (int i = 0; i < 4; i++) bytes[28+i] = qty[8*i+:8];
      for (int i = 32; i < 128; i++) bytes[i] = 8'($urandom);
    endfunction
  endclass

  // the state the stubs present to the pipe
  class rp_world;
    bit [159:0] tbl[N_INST];
    bit [3:0] epoch[N_CHAN];
    bit dark[N_CHAN];
    bit open_gap[N_CHAN];
    bit [63:0] since[N_CHAN];
    bit kill_global;
    bit [63:0] kill_client;
    bit [31:0] kill_chan;
    bit inst_kill[N_INST];
    bit [5:0] sess_client[N_SESS];
    bit sess_en[N_SESS];
    bit [31:0] max_qty[N_CLASS];
    bit [31:0] thresh[N_CLASS];
    bit [63:0] ptp;

    // credit configuration and the reference state of the credit checks
    bit [63:0] limit[N_CLIENT];
    bit [31:0] rate[N_CLIENT];
    bit [63:0] expo[N_CLIENT];
    longint unsigned level[N_CLIENT];
    longint unsigned tick[N_CLIENT];
    bit tick_set[N_CLIENT];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (limit[c]) begin
        limit[c] = '1;
        rate[c] = 0;
        expo[c] = 0;
        level[c] = 0;
        tick[c] = 0;
        tick_set[c] = 0;
      end
      foreach (tbl[i]) tbl[i] = '0;
      foreach (inst_kill[i]) inst_kill[i] = 0;
      foreach (epoch[i]) begin
        epoch[i] = 0;
        dark[i] = 0;
        open_gap[i] = 0;
        since[i] = 0;
      end
      kill_global = 0;
      kill_client = 0;
      kill_chan   = 0;
    endfunction
  endclass

  // an order seen on s_ord, its samples and its expected message
  class rp_order;
    int id;
    longint last_edge;
    byte unsigned fb[64];
    int nbeats;
    bit keep_bad;
    bit too_soon;
    bit [5:0] sess;
    rp_action acts[$];

    // samples
    bit [5:0] client;
    bit sess_en;
    bit [63:0] t4;
    bit [3:0] epoch_all[N_CHAN];
    bit dark_all[N_CHAN];
    bit open_all[N_CHAN];
    bit [63:0] since_all[N_CHAN];
    bit [159:0] ent;
    bit ikill;
    bit kglobal;
    bit [63:0] kclient;
    bit [31:0] kchan;
    bit [31:0] max_qty[N_CLASS];
    bit [31:0] thresh[N_CLASS];

    // result
    bit malformed;
    bit accept;
    byte unsigned reason;
    bit [63:0] beats[$];
    bit need16;

    function new();
      foreach (fb[i]) fb[i] = 0;
      nbeats   = 0;
      keep_bad = 0;
    endfunction

    function bit [7:0] typ();
      return fb[0];
    endfunction
    function bit [31:0] inst();
      return {fb[7], fb[6], fb[5], fb[4]};
    endfunction
    function bit [63:0] word(int ofs);
      bit [63:0] w;
      for (int i = 0; i < 8; i++) w[8*i+:8] = fb[ofs+i];
      return w;
    endfunction
    function bit [31:0] price();
      return {fb[27], fb[26], fb[25], fb[24]};
    endfunction
    function bit [31:0] qty();
      return {fb[31], fb[30], fb[29], fb[28]};
    endfunction
    function bit is_cancel();
      return fb[0] == 8'd2;
    endfunction

    function void check_format();
      bit priced;
      priced = (typ() == 8'd1) || (typ() == 8'd3);
      malformed = (nbeats != 8) || keep_bad || !(typ() inside {8'd1, 8'd2, 8'd3}) ||
          (fb[1] != 8'd64) || (fb[2] > 8'd1) || (fb[3] != 8'd0) || (inst() >= N_INST) ||
          (priced && ((price() == 0) || (qty() == 0)));
    endfunction

    function byte unsigned gate_reason();
      bit [ 4:0] ch;
      bit [ 2:0] cls;
      bit [31:0] thr;
      bit [63:0] age;
      ch  = ent[12:8];
      cls = ent[15:13];
      thr = (thresh[cls] < 1000) ? 32'd1000 : thresh[cls];
      age = t4 - since_all[ch];
      if (!ent[0]) return R_UNKNOWN;
      if (ent[1]) return R_HALTED;
      if (!ent[2]) return R_QUOTE;
      if (ent[3] || (ent[7:4] != epoch_all[ch])) return R_EPOCH;
      if (dark_all[ch] || (open_all[ch] && (age >= {32'd0, thr}))) return R_STALE;
      if ((price() < ent[127:96]) || (price() > ent[159:128])) return R_COLLAR;
      if (qty() > max_qty[cls]) return R_MAX_QTY;
      return R_NONE;
    endfunction

    function void decide();
      bit killed;
      check_format();
      killed = kglobal || kclient[client] || (ent[0] && kchan[ent[12:8]]) || ikill;
      if (malformed) reason = R_MALFORMED;
      else if (!sess_en) reason = R_SESSION;
      else if (killed) reason = R_KILLED;
      else if (is_cancel()) reason = R_NONE;
      else reason = gate_reason();
      accept = (reason == R_NONE);
      build_beats();
    endfunction

    function bit [63:0] notional();
      return is_cancel() ? 64'd0 : {32'd0, price()} * {32'd0, qty()};
    endfunction

    // a credit check that fails turns an accept into a reject
    function void set_reason(byte unsigned r);
      reason = r;
      accept = (reason == R_NONE);
      build_beats();
    endfunction

    function void build_beats();
      beats.delete();
      if (accept) begin
        beats.push_back({inst(), 2'b00, sess, 8'(fb[2]), 8'd64, typ()});
        beats.push_back(word(8));
        beats.push_back(word(16));
        beats.push_back({qty(), price()});
        beats.push_back({56'd0, 2'b00, client});
        beats.push_back(t4);
        beats.push_back(is_cancel() ? 64'd0 : {32'd0, price()} * {32'd0, qty()});
        beats.push_back(64'd0);
      end else begin
        beats.push_back({inst(), typ(), reason, 8'd32, 8'h20});
        beats.push_back(word(8));
        beats.push_back(t4);
        beats.push_back(64'd0);
      end
    endfunction
  endclass

  // a mass-cancel request from the kill controller stub
  class rp_mc;
    bit [1:0] scope;
    bit [15:0] target;
    byte unsigned cause;
    bit [63:0] kill_time;
    longint latch_edge;

    function bit [63:0] beat(int i);
      if (i == 0) return {16'd0, target, cause, 6'd0, scope, 8'd64, 8'h10};
      if (i == 1) return kill_time;
      return 64'd0;
    endfunction
  endclass

endpackage
