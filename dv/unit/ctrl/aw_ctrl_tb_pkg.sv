package aw_ctrl_tb_pkg;

  localparam int N_EVT_PORT = 9;
  localparam int EVT_RING = 1024;
  localparam int N_CLIENT = 64;

  // event port order and the codes each port carries
  localparam int EVP_KILL = 0;
  localparam int EVP_REARM = 1;
  localparam int EVP_REARM_REFUSED = 2;
  localparam int EVP_RESYNC = 3;
  localparam int EVP_LINE = 4;
  localparam int EVP_GAP = 5;
  localparam int EVP_EXE = 6;
  localparam int EVP_MASS_CANCEL = 7;
  localparam int EVP_WD = 8;

  // access kinds of the register map
  typedef enum int {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C,
    ACC_COUNTER,
    ACC_LIMIT,
    ACC_EXPOSURE,
    ACC_EVENT
  } access_t;

  // one logged event
  typedef struct packed {
    bit [63:0] stamp;
    bit [7:0]  code;
    bit [31:0] data;
  } event_t;

  // codes a port may carry
  function automatic bit [7:0] port_code(int port, bit alt);
    case (port)
      EVP_KILL: return 8'h01;
      EVP_REARM: return 8'h02;
      EVP_REARM_REFUSED: return 8'h03;
      EVP_RESYNC: return 8'h04;
      EVP_LINE: return alt ? 8'h06 : 8'h05;
      EVP_GAP: return alt ? 8'h08 : 8'h07;
      EVP_EXE: return 8'h09;
      EVP_MASS_CANCEL: return 8'h0a;
      default: return 8'h0b;
    endcase
  endfunction

  // Register map reference written from the specification: which addresses
  // exist, their access type, writable bits and reset values.
  class ctrl_map_model;
    int inst_w;
    bit [31:0] rw_value[int];
    bit [63:0] limit[N_CLIENT];
    bit [31:0] limit_hold;
    bit [31:0] expo_hi;

    function new(int inst_w);
      this.inst_w = inst_w;
      reset();
    endfunction

    function access_t access (bit [15:0] addr);
      if (addr[1:0] != 0) return ACC_NONE;
      case (addr)
        16'h0000, 16'h0004, 16'h0008, 16'h000c, 16'h002c: return ACC_RO;
        16'h0010: return ACC_W1C;
        16'h0014, 16'h0020, 16'h0024, 16'h0028: return ACC_RW;
        16'h0040, 16'h0044: return ACC_WO;
        16'h0048, 16'h004c, 16'h0060, 16'h006c: return ACC_RW;
        16'h0050, 16'h0054, 16'h0058, 16'h005c, 16'h0064, 16'h0068: return ACC_RO;
        16'h0070: return ACC_COUNTER;
        16'h0080, 16'h0098: return ACC_RW;
        16'h0084, 16'h0088, 16'h008c, 16'h0090, 16'h0094: return ACC_RO;
        16'h009c, 16'h0200: return ACC_WO;
        16'h0a00, 16'h0a04, 16'h0a08, 16'h0a0c, 16'h0a10: return ACC_EVENT;
        16'h0a14: return ACC_WO;
        default: ;
      endcase
      if ((addr >= 16'h0100) && (addr < 16'h0200)) return ACC_COUNTER;
      if ((addr >= 16'h0400) && (addr < 16'h0480) && (addr[3:0] != 4'hc)) return ACC_RW;
      if ((addr >= 16'h0800) && (addr < 16'h0900)) return ACC_RW;
      if ((addr >= 16'h0900) && (addr <= 16'h0918)) return ACC_RW;
      if ((addr >= 16'h1000) && (addr < 16'h1300)) return ACC_RW;
      if ((addr >= 16'h2000) && (addr < 16'h2400)) return (addr[3] == 1'b0) ? ACC_LIMIT : ACC_RW;
      if ((addr >= 16'h3000) && (addr < 16'h3200)) return ACC_EXPOSURE;
      return ACC_NONE;
    endfunction

    function bit [31:0] rw_mask(bit [15:0] addr);
      case (addr)
        16'h0014: return 32'h0000_0007;
        16'h0020, 16'h0024, 16'h0028: return 32'hffff_ffff;
        16'h0048, 16'h004c: return 32'h0003_ffff;
        16'h0060, 16'h0080: return (32'd1 << inst_w) - 1;
        16'h006c: return 32'h0000_0001;
        16'h0098: return 32'h0000_071f;
        16'h0904, 16'h090c: return 32'h0000_ffff;
        default: ;
      endcase
      if ((addr >= 16'h0400) && (addr < 16'h0480)) begin
        return (addr[3:0] == 4'h0) ? 32'h0000_ffff : 32'hffff_ffff;
      end
      if ((addr >= 16'h0800) && (addr < 16'h0900)) return 32'h8000_003f;
      if ((addr >= 16'h0900) && (addr <= 16'h0918)) return 32'hffff_ffff;
      if ((addr >= 16'h1000) && (addr < 16'h1300)) begin
        return (addr[2:0] == 3'd0) ? 32'hffff_ffff : 32'h8000_ffff;
      end
      if ((addr >= 16'h2000) && (addr < 16'h2400)) return 32'hffff_ffff;
      return 32'd0;
    endfunction

    function bit [31:0] reset_value(bit [15:0] addr);
      case (addr)
        16'h0020: return 32'd1_000_000;
        16'h0024: return 32'd20_000;
        16'h0028: return 32'd250_000;
        default:  ;
      endcase
      if ((addr >= 16'h0400) && (addr < 16'h0480) && (addr[3:0] == 4'h8)) return 32'd1_000_000;
      return 32'd0;
    endfunction

    function void reset();
      rw_value.delete();
      foreach (limit[c]) limit[c] = '0;
      limit_hold = '0;
      expo_hi = '0;
    endfunction

    function bit [31:0] rw_read(bit [15:0] addr);
      if (rw_value.exists(int'(addr))) return rw_value[int'(addr)];
      return reset_value(addr);
    endfunction

    function void rw_write(bit [15:0] addr, bit [31:0] data);
      rw_value[int'(addr)] = data & rw_mask(addr);
    endfunction

    // a LIMIT_LO write is held and the next LIMIT_HI write sets the whole limit
    function void limit_write(bit [15:0] addr, bit [31:0] data);
      if (addr[2] == 1'b0) limit_hold = data;
      else limit[addr[9:4]] = {data, limit_hold};
    endfunction

    function bit [31:0] limit_read(bit [15:0] addr);
      return addr[2] ? limit[addr[9:4]][63:32] : limit[addr[9:4]][31:0];
    endfunction

    // the threshold seen by the pipelines is clamped below at 1 us
    function bit [31:0] thresh_out(int class_index);
      bit [31:0] value;
      value = rw_read(16'(16'h0408 + 16 * class_index));
      return (value < 1000) ? 32'd1000 : value;
    endfunction
  endclass

  // counter index table, written from the register map document; entry 64
  // stands for WD_OVERFLOW, which COUNTER_CLEAR leaves alone
  class ctrl_counter_model;
    localparam int WD = 64;
    bit [31:0] count[65];

    function void clear();
      for (int index = 0; index < 64; index++) count[index] = 0;
    endfunction

    function void reset();
      foreach (count[index]) count[index] = 0;
    endfunction

    function void add(int index, int amount);
      count[index] += amount;
    endfunction

    function void take(bit [2:0] rx_frame, bit [2:0] rx_drop_valid, bit [11:0] rx_drop_cause,
                       bit [2:0] park_drop, bit [1:0] seq_ev_valid, bit [5:0] seq_ev_code, bit [3:0] seq_ev_line,
                       bit tbl_cm_valid, bit tbl_cm_unknown, bit [2:0] tbl_cm_op, bit tbl_cm_last,
                       bit rp_dec_valid, bit rp_dec_accept, bit [7:0] rp_dec_reason,
                       bit [8:0] evt_valid, bit [7:0] line_code, bit rtx_sent);
      bit written_op;
      int cause;
      for (int line = 0; line < 3; line++) begin
        if (rx_frame[line]) add(line, 1);
        cause = rx_drop_cause[line*4+:4];
        if (rx_drop_valid[line] && (cause >= 1) && (cause <= 11)) add(2 + cause, 1);
        if (park_drop[line]) add(13, 1);
      end
      written_op = (tbl_cm_op >= 1) && (tbl_cm_op <= 3);
      if (tbl_cm_valid && written_op && !tbl_cm_unknown) add(14, 1);
      if (tbl_cm_valid && written_op && tbl_cm_unknown) add(15, 1);
      if (tbl_cm_valid && (tbl_cm_op == 4)) add(16, 1);
      if (tbl_cm_valid && tbl_cm_last) add(17, 1);
      if (rp_dec_valid && rp_dec_accept) add(18, 1);
      if (rp_dec_valid && !rp_dec_accept) begin
        add(19, 1);
        if ((rp_dec_reason >= 1) && (rp_dec_reason <= 12)) add(19 + int'(rp_dec_reason), 1);
      end
      for (int port = 0; port < 2; port++) begin
        if (seq_ev_valid[port] && (seq_ev_line[port*2+:2] <= 2)) begin
          add(32 + 8 * seq_ev_line[port*2+:2] + seq_ev_code[port*3+:3], 1);
        end
      end
      if (evt_valid[EVP_KILL]) add(56, 1);
      if (evt_valid[EVP_REARM]) add(57, 1);
      if (evt_valid[EVP_REARM_REFUSED]) add(58, 1);
      if (evt_valid[EVP_RESYNC]) add(59, 1);
      if (evt_valid[EVP_LINE] && (line_code == 8'h05)) add(60, 1);
      if (evt_valid[EVP_EXE]) add(61, 1);
      if (rtx_sent) add(62, 1);
      if (evt_valid[EVP_WD]) add(WD, 1);
    endfunction
  endclass

  // Event log: the ring of the specification behind the design's capture
  // queue (a queue of four events per port and of sixteen cycle records,
  // drained one event per cycle). step() takes one edge's inputs and
  // returns the events lost at that edge.
  class ctrl_event_model;
    localparam int PORT_DEPTH = 4;
    localparam int REC_DEPTH = 16;

    event_t port_q[N_EVT_PORT][$];
    bit [N_EVT_PORT-1:0] rec_mask[$];
    bit [63:0] rec_stamp[$];
    bit [N_EVT_PORT-1:0] drained;
    bit stage_valid;
    event_t stage;
    event_t ring[$];
    bit pop_pending;
    longint unsigned offered;
    longint unsigned logged;
    longint unsigned lost;
    longint unsigned popped;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (port_q[port]) port_q[port].delete();
      rec_mask.delete();
      rec_stamp.delete();
      drained = '0;
      stage_valid = 0;
      ring.delete();
      pop_pending = 0;
      offered = 0;
      logged = 0;
      lost = 0;
      popped = 0;
    endfunction

    function bit busy();
      return stage_valid || (rec_mask.size() != 0);
    endfunction

    function int step(bit [N_EVT_PORT-1:0] valid, bit [N_EVT_PORT*8-1:0] code,
                      bit [N_EVT_PORT*32-1:0] data, bit [63:0] stamp, bit pop_request);
      int lost_now;
      int ring_before;
      bit [N_EVT_PORT-1:0] port_ready;
      bit rec_ready;
      bit [N_EVT_PORT-1:0] capture;
      bit [N_EVT_PORT-1:0] left;
      int pick;
      event_t item;

      lost_now = 0;
      ring_before = ring.size();
      rec_ready = rec_mask.size() < REC_DEPTH;
      foreach (port_ready[port]) port_ready[port] = port_q[port].size() < PORT_DEPTH;

      // ring write of the drained event, room made by a pop in the same cycle
      if (stage_valid) begin
        if ((ring.size() < EVT_RING) || pop_pending) begin
          ring.push_back(stage);
          logged++;
        end else begin
          lost_now++;
        end
      end
      if (pop_pending) begin
        void'(ring.pop_front());
        popped++;
      end

      // drain one event of the oldest record, lowest port first
      stage_valid = rec_mask.size() != 0;
      if (stage_valid) begin
        left = rec_mask[0] & ~drained;
        pick = 0;
        while (!left[pick]) pick++;
        item = port_q[pick].pop_front();
        stage = '{stamp: rec_stamp[0], code: item.code, data: item.data};
        drained[pick] = 1;
        if ((left & ~(N_EVT_PORT'(1) << pick)) == 0) begin
          void'(rec_mask.pop_front());
          void'(rec_stamp.pop_front());
          drained = '0;
        end
      end

      // capture
      capture = rec_ready ? (valid & port_ready) : '0;
      for (int port = 0; port < N_EVT_PORT; port++) begin
        if (valid[port]) offered++;
        if (valid[port] && !capture[port]) lost_now++;
        if (capture[port]) begin
          item = '{stamp: stamp, code: code[port*8+:8], data: data[port*32+:32]};
          port_q[port].push_back(item);
        end
      end
      if (capture != 0) begin
        rec_mask.push_back(capture);
        rec_stamp.push_back(stamp);
      end

      pop_pending = pop_request && (ring_before != 0);
      lost += lost_now;
      return lost_now;
    endfunction

    function int count();
      return ring.size();
    endfunction

    function event_t head();
      if (ring.size() == 0) return '0;
      return ring[0];
    endfunction
  endclass

endpackage
