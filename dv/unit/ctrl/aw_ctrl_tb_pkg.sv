package aw_ctrl_tb_pkg;

  // access kinds of the register map
  typedef enum int {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C,
    ACC_COUNTER
  } access_t;

  // Register map reference written from the specification: which addresses
  // exist, their access type, writable bits and reset values.
  class ctrl_map_model;
    int inst_w;
    bit [31:0] rw_value[int];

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
        16'h0048, 16'h004c, 16'h0060: return ACC_RW;
        16'h0050, 16'h0054, 16'h0058, 16'h005c, 16'h0064, 16'h0068: return ACC_RO;
        16'h0080, 16'h0098: return ACC_RW;
        16'h0084, 16'h0088, 16'h008c, 16'h0090, 16'h0094: return ACC_RO;
        16'h009c, 16'h0200: return ACC_WO;
        default: ;
      endcase
      if ((addr >= 16'h0100) && (addr < 16'h0200)) return ACC_COUNTER;
      if ((addr >= 16'h0400) && (addr < 16'h0480) && (addr[3:0] != 4'hc)) return ACC_RW;
      if ((addr >= 16'h0800) && (addr < 16'h0900)) return ACC_RW;
      if ((addr >= 16'h1000) && (addr < 16'h1300)) return ACC_RW;
      return ACC_NONE;
    endfunction

    function bit [31:0] rw_mask(bit [15:0] addr);
      case (addr)
        16'h0014: return 32'h0000_0007;
        16'h0020, 16'h0024, 16'h0028: return 32'hffff_ffff;
        16'h0048, 16'h004c: return 32'h0003_ffff;
        16'h0060, 16'h0080: return (32'd1 << inst_w) - 1;
        16'h0098: return 32'h0000_071f;
        default: ;
      endcase
      if ((addr >= 16'h0400) && (addr < 16'h0480)) begin
        return (addr[3:0] == 4'h0) ? 32'h0000_ffff : 32'hffff_ffff;
      end
      if ((addr >= 16'h0800) && (addr < 16'h0900)) return 32'h8000_003f;
      if ((addr >= 16'h1000) && (addr < 16'h1300)) begin
        return (addr[2:0] == 3'd0) ? 32'hffff_ffff : 32'h8000_ffff;
      end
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
    endfunction

    function bit [31:0] rw_read(bit [15:0] addr);
      if (rw_value.exists(int'(addr))) return rw_value[int'(addr)];
      return reset_value(addr);
    endfunction

    function void rw_write(bit [15:0] addr, bit [31:0] data);
      rw_value[int'(addr)] = data & rw_mask(addr);
    endfunction

    // the threshold seen by the pipelines is clamped below at 1 us
    function bit [31:0] thresh_out(int class_index);
      bit [31:0] value;
      value = rw_read(16'(16'h0408 + 16 * class_index));
      return (value < 1000) ? 32'd1000 : value;
    endfunction
  endclass

  // counter index table, written from the register map document
  class ctrl_counter_model;
    bit [31:0] count[64];

    function void clear();
      foreach (count[index]) count[index] = 0;
    endfunction

    function void add(int index, int amount);
      count[index] += amount;
    endfunction

    function void take(bit [2:0] rx_frame, bit [2:0] rx_drop_valid, bit [11:0] rx_drop_cause,
                       bit seq_ev_valid, bit [2:0] seq_ev_code, bit [1:0] seq_ev_line,
                       bit tbl_cm_valid, bit tbl_cm_unknown, bit [2:0] tbl_cm_op, bit tbl_cm_last,
                       bit rp_dec_valid, bit rp_dec_accept, bit [7:0] rp_dec_reason, bit kill_evt,
                       bit rearm_ok, bit rearm_refused, bit resync_evt, bit line_down_evt);
      bit written_op;
      int cause;
      for (int line = 0; line < 3; line++) begin
        if (rx_frame[line]) add(line, 1);
        cause = rx_drop_cause[line*4+:4];
        if (rx_drop_valid[line] && (cause >= 1) && (cause <= 11)) add(2 + cause, 1);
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
      if (seq_ev_valid && (seq_ev_line <= 2)) add(32 + 8 * seq_ev_line + seq_ev_code, 1);
      if (kill_evt) add(56, 1);
      if (rearm_ok) add(57, 1);
      if (rearm_refused) add(58, 1);
      if (resync_evt) add(59, 1);
      if (line_down_evt) add(60, 1);
    endfunction
  endclass

endpackage
