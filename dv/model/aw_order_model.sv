localparam bit [7:0] AW_ACCEPT = 8'h00;
localparam bit [7:0] AW_MALFORMED = 8'h01;
localparam bit [7:0] AW_SESSION = 8'h02;
localparam bit [7:0] AW_KILLED = 8'h03;
localparam bit [7:0] AW_UNKNOWN = 8'h04;
localparam bit [7:0] AW_HALTED = 8'h05;
localparam bit [7:0] AW_QUOTE = 8'h06;
localparam bit [7:0] AW_EPOCH = 8'h07;
localparam bit [7:0] AW_STALE = 8'h08;
localparam bit [7:0] AW_COLLAR = 8'h09;
localparam bit [7:0] AW_MAX_QTY = 8'h0A;
localparam bit [7:0] AW_RATE = 8'h0B;
localparam bit [7:0] AW_EXPOSURE = 8'h0C;

class aw_time;
  static longint unsigned ps_base;

  static function longint unsigned ptp(longint e);
    return (ps_base + longint'(e) * 2560) / 1000;
  endfunction
endclass

class aw_report;
  static int errors;
  static int count[string];
  static int print_limit = 12;

  static function void fail(string category, string text);
    errors++;
    if (!count.exists(category)) count[category] = 0;
    count[category] += 1;
    if (count[category] <= print_limit) $error("%s: %s", category, text);
    else if (count[category] == print_limit + 1) $error("%s: further failures counted only", category);
  endfunction

  static function void measure(string name, longint value);
    $display("MEASURE %s %0d", name, value);
  endfunction

  static function void summary();
    foreach (count[c]) $display("FAILURES %s %0d", c, count[c]);
  endfunction
endclass

function automatic void aw_put(ref bit [7:0] b[], input int offset, input bit [63:0] value, input int size);
  for (int i = 0; i < size; i++) b[offset+i] = value[8*i+:8];
endfunction

function automatic bit [63:0] aw_get(const ref bit [7:0] b[], input int offset, input int size);
  bit [63:0] v = '0;
  for (int i = 0; i < size; i++) if (offset + i < b.size()) v[8*i+:8] = b[offset+i];
  return v;
endfunction

function automatic string aw_hex(const ref bit [7:0] b[]);
  string s = "";
  for (int i = 0; i < b.size(); i++) s = {s, $sformatf("%02x", b[i]), ((i % 8) == 7) ? " " : ""};
  return s;
endfunction

// register shadow, loaded at the APB edge that completes a write
class aw_cfg_model;
  int unsigned n_inst;
  int unsigned buf_cells;
  bit [31:0] irq_enable;
  bit [31:0] line_timeout;
  bit [31:0] gap_timer;
  bit [31:0] retry_timer;
  bit [31:0] pin_map[2];
  bit [31:0] kill_inst_sel;
  bit [31:0] inst_addr;
  bit [31:0] inst_cfg;
  bit [31:0] class_band[8];
  bit [31:0] max_qty[8];
  bit [31:0] class_thresh[8];
  bit [31:0] sess_map[64];
  bit [31:0] map_group[3][32];
  bit [31:0] map_port[3][32];

  function new(int unsigned n_inst, int unsigned buf_cells);
    this.n_inst = n_inst;
    this.buf_cells = buf_cells;
    reset();
  endfunction

  function void reset();
    irq_enable = 0;
    line_timeout = 1000000;
    gap_timer = 20000;
    retry_timer = 250000;
    pin_map = '{0, 0};
    kill_inst_sel = 0;
    inst_addr = 0;
    inst_cfg = 0;
    for (int k = 0; k < 8; k++) begin
      class_band[k] = 0;
      max_qty[k] = 0;
      class_thresh[k] = 1000000;
    end
    for (int s = 0; s < 64; s++) sess_map[s] = 0;
    for (int r = 0; r < 3; r++)
    for (int c = 0; c < 32; c++) begin
      map_group[r][c] = 0;
      map_port[r][c]  = 0;
    end
  endfunction

  static function int log2(int unsigned v);
    int n = 0;
    while ((1 << n) < v) n++;
    return n;
  endfunction

  // mask of the documented bits of a read-write register, zero for any other register
  function bit [31:0] rw_mask(bit [15:0] a);
    case (a)
      16'h0014: return 32'h7;
      16'h0020, 16'h0024, 16'h0028: return 32'hFFFF_FFFF;
      16'h0048, 16'h004C: return 32'h3_FFFF;
      16'h0060, 16'h0080: return n_inst - 1;
      16'h0098: return 32'h71F;
      default: ;
    endcase
    if (a >= 16'h0400 && a < 16'h0480) begin
      if (a[3:0] == 4'h0) return 32'hFFFF;
      if (a[3:0] == 4'h4 || a[3:0] == 4'h8) return 32'hFFFF_FFFF;
    end
    if (a >= 16'h0800 && a < 16'h0900 && a[1:0] == 0) return 32'h8000_003F;
    if (a >= 16'h1000 && a < 16'h1300 && a[1:0] == 0) return a[2] ? 32'h8000_FFFF : 32'hFFFF_FFFF;
    return 0;
  endfunction

  function bit mapped(bit [15:0] a);
    if (a[1:0] != 0) return 0;
    if (a <= 16'h0014 || (a >= 16'h0020 && a <= 16'h002C)) return 1;
    if (a >= 16'h0040 && a <= 16'h0068) return 1;
    if (a >= 16'h0080 && a <= 16'h009C) return 1;
    if (a >= 16'h0100 && a <= 16'h01FC) return 1;
    if (a == 16'h0200) return 1;
    if (a >= 16'h0400 && a < 16'h0480 && a[3:0] != 4'hC) return 1;
    if (a >= 16'h0800 && a < 16'h0900) return 1;
    if (a >= 16'h1000 && a < 16'h1300) return 1;
    return 0;
  endfunction

  function void write(bit [15:0] a, bit [31:0] d);
    case (a)
      16'h0014: irq_enable = d & 32'h7;
      16'h0020: line_timeout = d;
      16'h0024: gap_timer = d;
      16'h0028: retry_timer = d;
      16'h0048: pin_map[0] = d & 32'h3_FFFF;
      16'h004C: pin_map[1] = d & 32'h3_FFFF;
      16'h0060: kill_inst_sel = d & (n_inst - 1);
      16'h0080: inst_addr = d & (n_inst - 1);
      16'h0098: inst_cfg = d & 32'h71F;
      default:  ;
    endcase
    if (a >= 16'h0400 && a < 16'h0480) begin
      if (a[3:0] == 4'h0) class_band[a[6:4]] = d & 32'hFFFF;
      if (a[3:0] == 4'h4) max_qty[a[6:4]] = d;
      if (a[3:0] == 4'h8) class_thresh[a[6:4]] = d;
    end
    if (a >= 16'h0800 && a < 16'h0900) sess_map[a[7:2]] = d & 32'h8000_003F;
    if (a >= 16'h1000 && a < 16'h1300) begin
      if (a[2]) map_port[a[9:8]][a[7:3]] = d & 32'h8000_FFFF;
      else map_group[a[9:8]][a[7:3]] = d;
    end
  endfunction
endclass

class aw_order_rec;
  int id;
  longint e0;
  bit [7:0] data[];
  int beats;
  bit keep_bad;
  bit [5:0] session;

  bit [7:0] kind;
  bit [31:0] inst;
  bit [63:0] coid;
  bit [31:0] price;
  bit [31:0] qty;
  bit malformed;

  longint unsigned t4;
  aw_entry ent;
  bit [3:0] chan_epoch;
  int dark;
  int gap_stale;
  longint gap_age;
  longint gap_thresh;
  int killed;

  // possible outcomes, accept and reject reasons
  bit [7:0] outcomes[$];
  bit [7:0] me_msg[];
  bit [7:0] ses_msg[][];
  bit can_me;
  bit can_ses;
  int resolved;
  int out_stream;
  longint out_edge;
endclass

class aw_order_model;
  aw_cfg_model cfg;
  aw_tbl_model tbl;
  aw_kill_model kill;
  int reason_count[16];
  int unsure_orders;

  function new(aw_cfg_model cfg, aw_tbl_model tbl, aw_kill_model kill);
    this.cfg  = cfg;
    this.tbl  = tbl;
    this.kill = kill;
  endfunction

  function void parse(aw_order_rec o);
    bit [7:0] kind = aw_get(o.data, 0, 1);
    o.kind = kind;
    o.inst = aw_get(o.data, 4, 4);
    o.coid = aw_get(o.data, 8, 8);
    o.price = aw_get(o.data, 24, 4);
    o.qty = aw_get(o.data, 28, 4);
    o.malformed = o.beats != 8 || o.keep_bad || kind < 1 || kind > 3 || o.data[1] != 64 || o.data[2] > 1 ||
        o.data[3] != 0 || o.inst >= cfg.n_inst || (kind != 2 && (o.price == 0 || o.qty == 0));
  endfunction

  // table and watchdog view at the sample point, taken after the records of the cycle ending at edge 5
  function void sample (aw_order_rec o);
    longint unsigned open_time;
    longint unsigned thresh;
    o.ent = tbl.get(o.malformed ? 0 : o.inst);
    o.chan_epoch = tbl.chan_epoch[o.ent.chan];
    o.dark = 0;
    o.gap_stale = 0;
    o.gap_age = -1;
    if (o.malformed || o.kind == 2 || !o.ent.configured) return;
    o.dark = tbl.watch.dark(o.ent.chan, o.e0 + 4, cfg.line_timeout);
    thresh = cfg.class_thresh[o.ent.cls];
    if (thresh < 1000) thresh = 1000;
    if (tbl.watch.gap_open(o.ent.chan, open_time) && o.t4 >= open_time) begin
      o.gap_age = o.t4 - open_time;
      o.gap_thresh = thresh;
      if (o.t4 - open_time >= thresh) o.gap_stale = 1;
    end
  endfunction

  // 0 pass, 1 fail, 2 undecided
  function void decide(aw_order_rec o);
    int checks[13];
    bit [31:0] sess = cfg.sess_map[o.session];
    bit [5:0] client = sess[5:0];
    aw_entry e = o.ent;
    bit stop = 0;
    foreach (checks[i]) checks[i] = 0;
    o.killed  = kill.order_killed(client, e.chan, e.configured, o.inst, o.e0 + 12);
    checks[1] = o.malformed;
    checks[2] = !sess[31];
    checks[3] = o.killed;
    if (o.kind != 2) begin
      checks[4]  = !e.configured;
      checks[5]  = e.halted;
      checks[6]  = !e.qvalid;
      checks[7]  = e.epoch != o.chan_epoch || e.stale;
      checks[8]  = (o.dark == 1 || o.gap_stale == 1) ? 1 : (o.dark == 2 ? 2 : 0);
      checks[9]  = o.price < e.low || o.price > e.high;
      checks[10] = o.qty > cfg.max_qty[e.cls];
    end
    o.outcomes.delete();
    for (int i = 1; i <= 10 && !stop; i++) begin
      if (checks[i] == 0) continue;
      o.outcomes.push_back(8'(i));
      if (checks[i] == 1) stop = 1;
    end
    if (!stop) o.outcomes.push_back(AW_ACCEPT);
    if (o.outcomes.size() > 1) unsure_orders++;
    else reason_count[o.outcomes[0]] += 1;
    build(o, client);
  endfunction

  function void build(aw_order_rec o, bit [5:0] client);
    o.can_me  = 0;
    o.can_ses = 0;
    o.ses_msg = new[0];
    foreach (o.outcomes[i]) begin
      if (o.outcomes[i] == AW_ACCEPT) begin
        o.can_me = 1;
        o.me_msg = new[64];
        foreach (o.me_msg[j]) o.me_msg[j] = 0;
        for (int j = 0; j < 32; j++) o.me_msg[j] = o.data[j];
        o.me_msg[3]  = o.session;
        o.me_msg[32] = client;
        aw_put(o.me_msg, 40, o.t4, 8);
        aw_put(o.me_msg, 48, (o.kind == 2) ? 64'd0 : 64'(o.price) * 64'(o.qty), 8);
      end else begin
        bit [7:0] m[] = new[32];
        foreach (m[j]) m[j] = 0;
        m[0] = 8'h20;
        m[1] = 8'd32;
        m[2] = o.outcomes[i];
        m[3] = o.data[0];
        for (int j = 4; j < 16; j++) if (j < o.data.size()) m[j] = o.data[j];
        aw_put(m, 16, o.t4, 8);
        o.can_ses = 1;
        o.ses_msg = new[o.ses_msg.size() + 1] (o.ses_msg);
        o.ses_msg[o.ses_msg.size()-1] = m;
      end
    end
  endfunction
endclass
