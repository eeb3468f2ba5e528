`timescale 1ns / 1ps

module tb_aw_ctrl;

  import aw_common_tb_pkg::*;
  import aw_ctrl_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.28ns;
  localparam int N_INST = 16384;
  localparam int BUF_CELLS = 4096;
  localparam int INST_W = $clog2(N_INST);
  localparam int CELL_W = $clog2(BUF_CELLS);
  localparam int PLAIN_WAIT_MAX = 2;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hf;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic pb_init_done = 1'b0;
  logic seq_init_done = 1'b0;
  logic tbl_init_done = 1'b0;
  logic kc_init_done = 1'b0;
  logic sys_ready;
  logic [3071:0] cfg_map_group;
  logic [1535:0] cfg_map_port;
  logic [95:0] cfg_map_en;
  logic [31:0] cfg_line_timeout;
  logic [31:0] cfg_gap_timer;
  logic [31:0] cfg_retry_timer;
  logic [127:0] cfg_class_band;
  logic [255:0] cfg_class_max_qty;
  logic [255:0] cfg_class_thresh;
  logic [383:0] cfg_sess_client;
  logic [63:0] cfg_sess_en;
  logic [3:0] cfg_pin_scope;
  logic [31:0] cfg_pin_target;
  logic ctl_tbl_req_valid;
  logic tbl_ctl_req_ready = 1'b0;
  logic [1:0] ctl_tbl_cmd;
  logic [INST_W-1:0] ctl_tbl_addr;
  logic [4:0] ctl_tbl_chan;
  logic [2:0] ctl_tbl_class;
  logic tbl_ctl_rsp_valid = 1'b0;
  logic [159:0] tbl_ctl_rdata = '0;
  logic ctl_kill_valid;
  logic [1:0] ctl_kill_scope;
  logic [15:0] ctl_kill_target;
  logic ctl_rearm_valid;
  logic [1:0] ctl_rearm_scope;
  logic [15:0] ctl_rearm_target;
  logic ctl_apb_write;
  logic ctl_kq_req;
  logic [INST_W-1:0] ctl_kq_inst;
  logic kc_kq_valid = 1'b0;
  logic kc_kq_hit = 1'b0;
  logic kc_kill_global = 1'b0;
  logic [63:0] kc_kill_client = '0;
  logic [31:0] kc_kill_chan = '0;
  logic kc_kill_evt = 1'b0;
  logic kc_rearm_ok = 1'b0;
  logic kc_rearm_refused = 1'b0;
  logic kc_kill_room = 1'b1;
  logic [2:0] seq_line_up = '0;
  logic seq_line_down_evt = 1'b0;
  logic seq_line_up_evt = 1'b0;
  logic seq_resync_evt = 1'b0;
  logic [4:0] seq_resync_chan = '0;
  logic [CELL_W:0] pb_used_cells = '0;
  logic [2:0] rx_drop_valid = '0;
  logic [11:0] rx_drop_cause = '0;
  logic [2:0] rx_frame = '0;
  logic seq_ev_valid = 1'b0;
  logic [2:0] seq_ev_code = '0;
  logic [1:0] seq_ev_line = '0;
  logic tbl_cm_valid = 1'b0;
  logic tbl_cm_unknown = 1'b0;
  logic [2:0] tbl_cm_op = '0;
  logic tbl_cm_last = 1'b0;
  logic rp_dec_valid = 1'b0;
  logic rp_dec_accept = 1'b0;
  logic [7:0] rp_dec_reason = '0;

  // models
  ctrl_map_model map;
  ctrl_counter_model counters;
  bit [31:0] cnt_at_start[64];
  bit [2:0] irq_at_start;
  bit [2:0] irq_status = '0;
  bit irq_expect[longint unsigned];
  bit [1:0] rearm_status = '0;
  bit [31:0] inst_data[5];
  bit [159:0] table_entry[int];
  bit kq_hit_last = 0;

  // bench state
  longint unsigned edge_count = 0;
  int unsigned errors = 0;
  bit cnt_noise = 0;
  bit irq_noise = 0;
  bit ready_seen = 0;
  longint unsigned ready_edge = 0;
  int tbl_ready_percent = 60;
  int tbl_delay_max = 20;
  int kq_delay_max = 10;
  longint unsigned tbl_rsp_edge = 0;
  bit tbl_rsp_pending = 0;
  bit [159:0] tbl_rsp_data;
  longint unsigned kq_rsp_edge = 0;
  bit kq_rsp_pending = 0;

  // transfer tracking
  bit in_xfer = 0;
  bit xfer_done = 0;
  bit xfer_write;
  bit [15:0] xfer_addr;
  bit [31:0] xfer_wdata;
  longint unsigned xfer_start = 0;
  int xfer_waits = 0;
  bit xfer_tbl_rsp = 0;
  int xfer_kq = 0;
  int xfer_tbl_req = 0;
  longint unsigned expect_cmd_edge = 0;
  bit expect_kill = 0;
  bit expect_rearm = 0;
  bit [31:0] expect_cmd_data;
  int unsigned transfers = 0;
  int unsigned max_inst_waits = 0;
  int unsigned inst_cmds = 0;
  int unsigned counter_exact = 0;

  always #(HALF_PERIOD) clk = ~clk;

  aw_ctrl #(
      .N_INST   (N_INST),
      .BUF_CELLS(BUF_CELLS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .pb_init_done     (pb_init_done),
      .seq_init_done    (seq_init_done),
      .tbl_init_done    (tbl_init_done),
      .kc_init_done     (kc_init_done),
      .sys_ready        (sys_ready),
      .cfg_map_group    (cfg_map_group),
      .cfg_map_port     (cfg_map_port),
      .cfg_map_en       (cfg_map_en),
      .cfg_line_timeout (cfg_line_timeout),
      .cfg_gap_timer    (cfg_gap_timer),
      .cfg_retry_timer  (cfg_retry_timer),
      .cfg_class_band   (cfg_class_band),
      .cfg_class_max_qty(cfg_class_max_qty),
      .cfg_class_thresh (cfg_class_thresh),
      .cfg_sess_client  (cfg_sess_client),
      .cfg_sess_en      (cfg_sess_en),
      .cfg_pin_scope    (cfg_pin_scope),
      .cfg_pin_target   (cfg_pin_target),
      .ctl_tbl_req_valid(ctl_tbl_req_valid),
      .tbl_ctl_req_ready(tbl_ctl_req_ready),
      .ctl_tbl_cmd      (ctl_tbl_cmd),
      .ctl_tbl_addr     (ctl_tbl_addr),
      .ctl_tbl_chan     (ctl_tbl_chan),
      .ctl_tbl_class    (ctl_tbl_class),
      .tbl_ctl_rsp_valid(tbl_ctl_rsp_valid),
      .tbl_ctl_rdata    (tbl_ctl_rdata),
      .ctl_kill_valid   (ctl_kill_valid),
      .ctl_kill_scope   (ctl_kill_scope),
      .ctl_kill_target  (ctl_kill_target),
      .ctl_rearm_valid  (ctl_rearm_valid),
      .ctl_rearm_scope  (ctl_rearm_scope),
      .ctl_rearm_target (ctl_rearm_target),
      .ctl_apb_write    (ctl_apb_write),
      .ctl_kq_req       (ctl_kq_req),
      .ctl_kq_inst      (ctl_kq_inst),
      .kc_kq_valid      (kc_kq_valid),
      .kc_kq_hit        (kc_kq_hit),
      .kc_kill_global   (kc_kill_global),
      .kc_kill_client   (kc_kill_client),
      .kc_kill_chan     (kc_kill_chan),
      .kc_kill_evt      (kc_kill_evt),
      .kc_rearm_ok      (kc_rearm_ok),
      .kc_rearm_refused (kc_rearm_refused),
      .kc_kill_room     (kc_kill_room),
      .seq_line_up      (seq_line_up),
      .seq_line_down_evt(seq_line_down_evt),
      .seq_line_up_evt  (seq_line_up_evt),
      .seq_resync_evt   (seq_resync_evt),
      .seq_resync_chan  (seq_resync_chan),
      .pb_used_cells    (pb_used_cells),
      .rx_drop_valid    (rx_drop_valid),
      .rx_drop_cause    (rx_drop_cause),
      .rx_frame         (rx_frame),
      .seq_ev_valid     (seq_ev_valid),
      .seq_ev_code      (seq_ev_code),
      .seq_ev_line      (seq_ev_line),
      .tbl_cm_valid     (tbl_cm_valid),
      .tbl_cm_unknown   (tbl_cm_unknown),
      .tbl_cm_op        (tbl_cm_op),
      .tbl_cm_last      (tbl_cm_last),
      .rp_dec_valid     (rp_dec_valid),
      .rp_dec_accept    (rp_dec_accept),
      .rp_dec_reason    (rp_dec_reason)
  );

  function automatic void fail(string text);
    errors++;
    $error("tb_aw_ctrl: edge %0d: %s", edge_count, text);
  endfunction

  function automatic bit gated(bit [15:0] addr);
    return (addr == 16'h0040) || (addr == 16'h0044) || (addr == 16'h0064) || (addr == 16'h009c);
  endfunction

  function automatic bit inst_cmd_valid(bit [31:0] data);
    return (data[1:0] != 0) && (data[31:2] == 0);
  endfunction

  // read value of the register map, from the model and the inputs held stable
  function automatic bit [31:0] expected_read(bit [15:0] addr);
    access_t kind;
    kind = map.access(addr);
    case (kind)
      ACC_NONE, ACC_WO: return 32'd0;
      ACC_RW: return map.rw_read(addr);
      ACC_W1C: return {29'd0, irq_status};
      default: ;
    endcase
    case (addr)
      16'h0000: return 32'h4157_5054;
      16'h0004: return 32'h0001_0000;
      16'h0008: begin
        return {
          25'd0,
          seq_line_up,
          1'b0,
          pb_used_cells >= (BUF_CELLS - BUF_CELLS / 8),
          kc_kill_global,
          sys_ready
        };
      end
      16'h000c: return {16'd0, 8'(CELL_W), 8'(INST_W)};
      16'h002c: return 32'(pb_used_cells);
      16'h0050: return {31'd0, kc_kill_global};
      16'h0054: return kc_kill_client[31:0];
      16'h0058: return kc_kill_client[63:32];
      16'h005c: return kc_kill_chan;
      16'h0064: return {31'd0, kq_hit_last};
      16'h0068: return {30'd0, rearm_status};
      16'h0084, 16'h0088, 16'h008c, 16'h0090, 16'h0094: return inst_data[(addr-16'h0084)/4];
      default: return 32'd0;
    endcase
  endfunction

  // configuration outputs against the model
  task automatic check_cfg();
    bit [31:0] word;
    if (cfg_line_timeout !== map.rw_read(16'h0020)) fail("cfg_line_timeout");
    if (cfg_gap_timer !== map.rw_read(16'h0024)) fail("cfg_gap_timer");
    if (cfg_retry_timer !== map.rw_read(16'h0028)) fail("cfg_retry_timer");
    for (int pin = 0; pin < 2; pin++) begin
      word = map.rw_read(16'(16'h0048 + 4 * pin));
      if ((cfg_pin_scope[pin*2+:2] !== word[17:16]) || (cfg_pin_target[pin*16+:16] !== word[15:0]))
      begin
        fail($sformatf("pin %0d map output", pin));
      end
    end
    for (int k = 0; k < 8; k++) begin
      if (cfg_class_band[k*16+:16] !== 16'(map.rw_read(16'(16'h0400 + 16 * k)))) begin
        fail($sformatf("class %0d band output", k));
      end
      if (cfg_class_max_qty[k*32+:32] !== map.rw_read(16'(16'h0404 + 16 * k))) begin
        fail($sformatf("class %0d max qty output", k));
      end
      if (cfg_class_thresh[k*32+:32] !== map.thresh_out(k)) begin
        fail($sformatf(
             "class %0d threshold output %0d, model %0d",
             k,
             cfg_class_thresh[k*32+:32],
             map.thresh_out(
                 k
             )
             ));
      end
    end
    for (int s = 0; s < 64; s++) begin
      word = map.rw_read(16'(16'h0800 + 4 * s));
      if ((cfg_sess_en[s] !== word[31]) || (cfg_sess_client[s*6+:6] !== word[5:0])) begin
        fail($sformatf("session %0d map output", s));
      end
    end
    for (int entry = 0; entry < 96; entry++) begin
      word = map.rw_read(16'(16'h1000 + 256 * (entry / 32) + 8 * (entry % 32)));
      if (cfg_map_group[entry*32+:32] !== word) fail($sformatf("map %0d group output", entry));
      word = map.rw_read(16'(16'h1004 + 256 * (entry / 32) + 8 * (entry % 32)));
      if ((cfg_map_port[entry*16+:16] !== word[15:0]) || (cfg_map_en[entry] !== word[31])) begin
        fail($sformatf("map %0d port output", entry));
      end
    end
  endtask

  // every edge: outputs against the model, then this edge's inputs into it
  always @(posedge clk) begin
    bit [31:0] want;
    bit [ 2:0] irq_clear;
    edge_count++;
    if (!rst_n) begin
      if (pready !== 1'b0) fail("pready during reset");
      map.reset();
      counters.clear();
      irq_status = '0;
      irq_expect.delete();
      rearm_status = '0;
      foreach (inst_data[index]) inst_data[index] = '0;
      in_xfer = 0;
      expect_kill = 0;
      expect_rearm = 0;
      ready_seen = 0;
      tbl_rsp_pending = 0;
      kq_rsp_pending = 0;
    end else begin
      check_cfg();

      // interrupt, two edges behind the status it is made from
      if (irq_expect.exists(edge_count - 2)) begin
        if (irq !== irq_expect[edge_count-2]) begin
          fail($sformatf("irq %b, model %b", irq, irq_expect[edge_count-2]));
        end
        irq_expect.delete(edge_count - 2);
      end

      // command pulses one edge after the write completes
      if (ctl_apb_write !== ((expect_cmd_edge == edge_count) ? 1'b1 : 1'b0)) begin
        fail($sformatf("ctl_apb_write %b", ctl_apb_write));
      end
      if (ctl_kill_valid !== ((expect_cmd_edge == edge_count) && expect_kill)) begin
        fail($sformatf("ctl_kill_valid %b", ctl_kill_valid));
      end
      if (ctl_rearm_valid !== ((expect_cmd_edge == edge_count) && expect_rearm)) begin
        fail($sformatf("ctl_rearm_valid %b", ctl_rearm_valid));
      end
      if (ctl_kill_valid && ((ctl_kill_scope !== expect_cmd_data[17:16]) ||
                             (ctl_kill_target !== expect_cmd_data[15:0]))) begin
        fail("kill scope or target");
      end
      if (ctl_rearm_valid && ((ctl_rearm_scope !== expect_cmd_data[17:16]) ||
                              (ctl_rearm_target !== expect_cmd_data[15:0]))) begin
        fail("rearm scope or target");
      end

      if (sys_ready && !ready_seen) begin
        ready_seen = 1;
        ready_edge = edge_count;
      end

      // kill map query
      if (ctl_kq_req) begin
        xfer_kq++;
        if (!in_xfer || (xfer_addr != 16'h0064) || xfer_write)
          fail("query outside a KILL_INST read");
        if (ctl_kq_inst !== map.rw_read(16'h0060)) fail("query instrument");
        kq_rsp_pending = 1;
        kq_rsp_edge = edge_count + $urandom_range(kq_delay_max, 1);
      end
      if (kc_kq_valid) kq_hit_last = kc_kq_hit;

      // table requests
      if (ctl_tbl_req_valid && tbl_ctl_req_ready) begin
        xfer_tbl_req++;
        if (!in_xfer || (xfer_addr != 16'h009c) || !xfer_write)
          fail("table request outside INST_CMD");
        if ((ctl_tbl_cmd !== xfer_wdata[1:0]) || (ctl_tbl_addr !== map.rw_read(
                16'h0080
            )) || (ctl_tbl_chan !== 5'(map.rw_read(
                16'h0098
            ))) || (ctl_tbl_class !== 3'(map.rw_read(
                16'h0098
            ) >> 8))) begin
          fail($sformatf(
               "table request cmd %0d addr %0d chan %0d class %0d",
               ctl_tbl_cmd,
               ctl_tbl_addr,
               ctl_tbl_chan,
               ctl_tbl_class
               ));
        end
        if (!table_entry.exists(int'(ctl_tbl_addr))) begin
          table_entry[int'(ctl_tbl_addr)] = {
            $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
          };
        end
        case (ctl_tbl_cmd)
          2'd2: table_entry[int'(ctl_tbl_addr)] = {144'd0, ctl_tbl_class, ctl_tbl_chan, 8'd1};
          2'd3: table_entry[int'(ctl_tbl_addr)] = '0;
          default: ;
        endcase
        tbl_rsp_data = (ctl_tbl_cmd == 2'd1) ? table_entry[int'(ctl_tbl_addr)] :
            {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
        tbl_rsp_pending = 1;
        tbl_rsp_edge = edge_count + $urandom_range(tbl_delay_max, 1);
      end
      if (tbl_ctl_rsp_valid && in_xfer && (xfer_addr == 16'h009c)) begin
        xfer_tbl_rsp = 1;
        if (xfer_wdata[1:0] == 2'd1) begin
          for (int word = 0; word < 5; word++) inst_data[word] = tbl_ctl_rdata[word*32+:32];
        end
      end

      // apb transfers
      if (psel && !in_xfer) begin
        in_xfer = 1;
        xfer_start = edge_count;
        xfer_write = pwrite;
        xfer_addr = paddr;
        xfer_wdata = pwdata;
        xfer_waits = 0;
        xfer_tbl_rsp = 0;
        xfer_kq = 0;
        xfer_tbl_req = 0;
        cnt_at_start = counters.count;
        irq_at_start = irq_status;
      end else if (in_xfer && psel && penable && !pready) begin
        xfer_waits++;
      end
      irq_clear = '0;
      if (in_xfer && psel && penable && pready) begin
        transfers++;
        in_xfer = 0;
        complete_transfer(irq_clear);
        xfer_done = 1;
      end

      // counters and interrupt status take this edge's events
      counters.take(rx_frame, rx_drop_valid, rx_drop_cause, seq_ev_valid, seq_ev_code, seq_ev_line,
                    tbl_cm_valid, tbl_cm_unknown, tbl_cm_op, tbl_cm_last, rp_dec_valid,
                    rp_dec_accept, rp_dec_reason, kc_kill_evt, kc_rearm_ok, kc_rearm_refused,
                    seq_resync_evt, seq_line_down_evt);
      irq_status = (irq_status & ~irq_clear) | {seq_line_down_evt, seq_resync_evt, kc_kill_evt};
      irq_expect[edge_count] = |(irq_status & map.rw_read(16'h0014));
      if (kc_rearm_ok) rearm_status = 2'b10;
      else if (kc_rearm_refused) rearm_status = 2'b01;
    end
  end

  task automatic complete_transfer(output bit [2:0] irq_clear);
    access_t kind;
    bit [31:0] want;
    int index;
    kind = map.access(xfer_addr);
    irq_clear = '0;

    // response
    if (pslverr !== (kind == ACC_NONE)) begin
      fail($sformatf("%s 0x%04h pslverr %b", xfer_write ? "write" : "read", xfer_addr, pslverr));
    end
    if (gated(xfer_addr) && (!ready_seen || (ready_edge >= edge_count))) begin
      fail($sformatf("0x%04h completed before sys_ready", xfer_addr));
    end
    if (!gated(xfer_addr) && (xfer_waits > PLAIN_WAIT_MAX)) begin
      fail($sformatf("0x%04h took %0d wait states", xfer_addr, xfer_waits));
    end
    if (!xfer_write) begin
      if (kind == ACC_COUNTER) begin
        index = (xfer_addr - 16'h0100) / 4;
        if (index >= 61) begin
          if (prdata !== 32'd0) fail($sformatf("counter %0d reads %0d", index, prdata));
        end else if ((prdata < cnt_at_start[index]) || (prdata > counters.count[index])) begin
          fail($sformatf(
               "counter %0d reads %0d, model between %0d and %0d",
               index,
               prdata,
               cnt_at_start[index],
               counters.count[index]
               ));
        end else if (!cnt_noise) begin
          counter_exact++;
          if (prdata !== counters.count[index]) begin
            fail($sformatf("counter %0d reads %0d, model %0d", index, prdata, counters.count[index]
                 ));
          end
        end
      end else if ((kind == ACC_W1C) && (irq_noise || cnt_noise)) begin
        // status moves under noise and no clear lands inside a read, so a bit
        // set at the start must read 1 and a bit read 1 must be set by the end
        if (((irq_at_start & ~prdata[2:0]) !== 3'd0) || (prdata[31:3] !== 29'd0) ||
            ((prdata[2:0] & ~irq_status) !== 3'd0)) begin
          fail($sformatf(
               "read 0x0010 = 0x%08h, model between 0x%0h and 0x%0h",
               prdata,
               irq_at_start,
               irq_status
               ));
        end
      end else begin
        want = expected_read(xfer_addr);
        if (prdata !== want) begin
          fail($sformatf("read 0x%04h = 0x%08h, model 0x%08h", xfer_addr, prdata, want));
        end
      end
      if ((xfer_addr == 16'h0064) && (xfer_kq != 1)) fail("KILL_INST read without one query");
    end else begin
      expect_cmd_edge = edge_count + 1;
      expect_kill = (xfer_addr == 16'h0040);
      expect_rearm = (xfer_addr == 16'h0044);
      expect_cmd_data = xfer_wdata;
      case (kind)
        ACC_RW:  map.rw_write(xfer_addr, xfer_wdata);
        ACC_W1C: irq_clear = xfer_wdata[2:0];
        default: ;
      endcase
      if (xfer_addr == 16'h0200) counters.clear();
      if (xfer_addr == 16'h009c) begin
        inst_cmds++;
        if (xfer_waits > max_inst_waits) max_inst_waits = xfer_waits;
        if (inst_cmd_valid(xfer_wdata) && (!xfer_tbl_rsp || (xfer_tbl_req != 1))) begin
          fail("INST_CMD completed without its table response");
        end
        if (!inst_cmd_valid(xfer_wdata) && (xfer_tbl_req != 0)) begin
          fail("invalid INST_CMD reached the table");
        end
      end
    end
  endtask

  // table and kill controller stubs
  always @(negedge clk) begin
    tbl_ctl_req_ready <= ($urandom_range(99) < tbl_ready_percent);
    tbl_ctl_rsp_valid <= 1'b0;
    kc_kq_valid <= 1'b0;
    if (tbl_rsp_pending && (tbl_rsp_edge == edge_count + 1)) begin
      tbl_ctl_rsp_valid <= 1'b1;
      tbl_ctl_rdata <= tbl_rsp_data;
      tbl_rsp_pending = 0;
    end
    if (kq_rsp_pending && (kq_rsp_edge == edge_count + 1)) begin
      kc_kq_valid <= 1'b1;
      kc_kq_hit   <= 1'($urandom());
      kq_rsp_pending = 0;
    end
  end

  // event sources
  always @(negedge clk) begin
    if (cnt_noise) begin
      rx_frame <= 3'($urandom());
      rx_drop_valid <= 3'($urandom());
      rx_drop_cause <= ($urandom_range(3) == 0) ? {3{4'($urandom_range(15))}} : 12'($urandom());
      seq_ev_valid <= 1'($urandom());
      seq_ev_code <= 3'($urandom());
      seq_ev_line <= 2'($urandom());
      tbl_cm_valid <= 1'($urandom());
      tbl_cm_unknown <= 1'($urandom());
      tbl_cm_op <= 3'($urandom());
      tbl_cm_last <= 1'($urandom());
      rp_dec_valid <= 1'($urandom());
      rp_dec_accept <= 1'($urandom());
      rp_dec_reason <= 8'($urandom_range(15));
      kc_rearm_ok <= ($urandom_range(7) == 0);
      kc_rearm_refused <= ($urandom_range(7) == 0);
      seq_line_up_evt <= 1'($urandom());
      seq_resync_chan <= 5'($urandom());
    end else begin
      rx_frame <= '0;
      rx_drop_valid <= '0;
      seq_ev_valid <= 1'b0;
      tbl_cm_valid <= 1'b0;
      rp_dec_valid <= 1'b0;
      kc_rearm_ok <= 1'b0;
      kc_rearm_refused <= 1'b0;
    end
    if (cnt_noise || irq_noise) begin
      kc_kill_evt <= ($urandom_range(5) == 0);
      seq_resync_evt <= ($urandom_range(5) == 0);
      seq_line_down_evt <= ($urandom_range(5) == 0);
    end else begin
      kc_kill_evt <= 1'b0;
      seq_resync_evt <= 1'b0;
      seq_line_down_evt <= 1'b0;
    end
  end

  // apb master
  task automatic apb(bit write, bit [15:0] addr, bit [31:0] data, bit now = 0);
    if (!now) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'($urandom());
    pprot = 3'($urandom());
    xfer_done = 0;
    @(negedge clk);
    penable = 1'b1;
    while (!xfer_done) @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    paddr = 16'($urandom());
    pwrite = 1'($urandom());
    pwdata = $urandom();
    repeat ($urandom_range(2)) @(negedge clk);
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data);
    apb(1, addr, data);
  endtask

  task automatic rd(bit [15:0] addr);
    apb(0, addr, 0);
  endtask

  // status inputs change only between transfers
  task automatic perturb_status();
    @(negedge clk);
    kc_kill_global = 1'($urandom());
    kc_kill_client = {$urandom(), $urandom()};
    kc_kill_chan = $urandom();
    seq_line_up = 3'($urandom());
    pb_used_cells = ($urandom_range(1)) ? 13'($urandom_range(BUF_CELLS)) :
        13'($urandom_range(BUF_CELLS, BUF_CELLS - BUF_CELLS / 8 - 2));
    repeat (3) @(negedge clk);
  endtask

  task automatic init_all(int spread);
    fork
      begin
        repeat ($urandom_range(spread)) @(negedge clk);
        pb_init_done = 1'b1;
      end
      begin
        repeat ($urandom_range(spread)) @(negedge clk);
        seq_init_done = 1'b1;
      end
      begin
        repeat ($urandom_range(spread)) @(negedge clk);
        tbl_init_done = 1'b1;
      end
      begin
        repeat ($urandom_range(spread)) @(negedge clk);
        kc_init_done = 1'b1;
      end
    join
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    pb_init_done = 1'b0;
    seq_init_done = 1'b0;
    tbl_init_done = 1'b0;
    kc_init_done = 1'b0;
    // a transfer offered during reset is never accepted
    psel = 1'b1;
    penable = 1'b0;
    paddr = 16'h0000;
    @(negedge clk);
    penable = 1'b1;
    repeat ($urandom_range(4, 1)) @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // accesses in the first cycle after reset, during init and in the first cycle of sys_ready
  task automatic test_init_gate();
    apply_reset();
    apb(0, 16'h0000, 0, 1);
    fork
      begin
        wr(16'h0040, 32'h0001_0005);
        wr(16'h0044, 32'h0000_0000);
        rd(16'h0064);
        wr(16'h009c, 32'd2);
        rd(16'h0008);
      end
      begin
        repeat (40) @(negedge clk);
        if (sys_ready) fail("sys_ready before init");
        init_all(30);
      end
    join
    // second pass: the first transfer starts in the first cycle of sys_ready
    apply_reset();
    fork
      init_all(10);
      begin
        while (!sys_ready) @(negedge clk);
        apb(1, 16'h0040, 32'h0003_0123, 1);
      end
    join
    rd(16'h0008);
  endtask

  // reset values, access types and unmapped addresses
  task automatic test_map_sweep();
    for (int addr = 0; addr < 16'h1400; addr += 4) rd(16'(addr));
    repeat (200) begin
      rd(16'($urandom_range(16'hffff, 16'h1300)));
      rd(16'($urandom_range(16'h13ff)) | 16'($urandom_range(3, 1)));
    end
  endtask

  task automatic test_rw_all();
    bit [31:0] data;
    for (int addr = 0; addr < 16'h1400; addr += 4) begin
      data = $urandom();
      if (addr >= 16'h0400 && addr < 16'h0480 && addr[3:0] == 4'h8 && $urandom_range(3) == 0) begin
        data = $urandom_range(1500);
      end
      wr(16'(addr), data);
      rd(16'(addr));
    end
    repeat (100) begin
      wr(16'($urandom_range(16'hffff, 16'h1300)), $urandom());
    end
  endtask

  task automatic test_irq();
    wr(16'h0014, 32'h7);
    irq_noise = 1;
    repeat (50) @(negedge clk);
    irq_noise = 0;
    repeat (3) @(negedge clk);
    rd(16'h0010);
    wr(16'h0010, 32'h5);
    rd(16'h0010);
    wr(16'h0014, 32'h2);
    wr(16'h0010, 32'hffff_fff8);
    rd(16'h0010);
    repeat (20) begin
      irq_noise = 1;
      wr(16'h0010, $urandom());
      wr(16'h0014, $urandom());
      irq_noise = 0;
      repeat (3) @(negedge clk);
      rd(16'h0010);
    end
    wr(16'h0010, 32'h7);
    wr(16'h0014, 32'h0);
  endtask

  task automatic test_inst_access();
    for (int round = 0; round < 30; round++) begin
      tbl_ready_percent = $urandom_range(100, 10);
      tbl_delay_max = $urandom_range(30, 1);
      wr(16'h0080, $urandom_range(N_INST - 1));
      wr(16'h0098, $urandom());
      case ($urandom_range(
          4
      ))
        0: wr(16'h009c, 32'd2);
        1: wr(16'h009c, 32'd3);
        2: wr(16'h009c, 32'd0);
        3: wr(16'h009c, 32'h0000_0101);
        default: wr(16'h009c, 32'd1);
      endcase
      wr(16'h009c, 32'd1);
      for (int word = 0; word < 5; word++) rd(16'(16'h0084 + 4 * word));
      rd(16'h009c);
    end
  endtask

  task automatic test_kill_regs();
    for (int round = 0; round < 20; round++) begin
      perturb_status();
      kq_delay_max = $urandom_range(12, 1);
      wr(16'h0060, $urandom());
      rd(16'h0064);
      wr(16'h0040, $urandom());
      wr(16'h0044, $urandom());
      wr(16'h0044, $urandom());
      for (int addr = 16'h0050; addr <= 16'h0068; addr += 4) rd(16'(addr));
      rd(16'h0008);
      rd(16'h002c);
      wr(16'h0064, $urandom());
    end
    cnt_noise = 1;
    repeat (30) @(negedge clk);
    cnt_noise = 0;
    repeat (3) @(negedge clk);
    rd(16'h0068);
  endtask

  task automatic test_counters();
    cnt_noise = 1;
    repeat (200) rd(16'(16'h0100 + 4 * $urandom_range(63)));
    wr(16'h0200, $urandom());
    repeat (100) rd(16'(16'h0100 + 4 * $urandom_range(63)));
    cnt_noise = 0;
    repeat (4) @(negedge clk);
    for (int index = 0; index < 64; index++) rd(16'(16'h0100 + 4 * index));
    cnt_noise = 1;
    repeat (300) @(negedge clk);
    cnt_noise = 0;
    repeat (4) @(negedge clk);
    for (int index = 0; index < 64; index++) rd(16'(16'h0100 + 4 * index));
  endtask

  task automatic test_random(int count);
    bit [15:0] addr;
    cnt_noise = 1;
    repeat (count) begin
      case ($urandom_range(
          9
      ))
        0: addr = 16'($urandom());
        1, 2: addr = 16'(16'h0100 + 4 * $urandom_range(63));
        3: addr = 16'(16'h0400 + 4 * $urandom_range(31));
        4: addr = 16'(16'h0800 + 4 * $urandom_range(63));
        5: addr = 16'(16'h1000 + 4 * $urandom_range(191));
        6: addr = 16'(16'h0080 + 4 * $urandom_range(7));
        default: addr = 16'(4 * $urandom_range(26));
      endcase
      // rearm status moves with the event noise
      if (addr == 16'h0068) continue;
      apb(1'($urandom()), addr, $urandom());
    end
    cnt_noise = 0;
    repeat (4) @(negedge clk);
  endtask

  // reset in the middle of a transfer and of counting
  task automatic test_reset_mid();
    cnt_noise = 1;
    fork
      begin
        wr(16'h0080, 32'd5);
        wr(16'h009c, 32'd1);
        wr(16'h0020, 32'd1234);
        rd(16'h0100);
      end
      begin
        repeat ($urandom_range(12, 2)) @(negedge clk);
      end
    join_any
    disable fork;
    cnt_noise = 0;
    apply_reset();
    init_all(20);
    while (!sys_ready) @(negedge clk);
    test_map_sweep_short();
  endtask

  task automatic test_map_sweep_short();
    for (int addr = 0; addr < 16'h0300; addr += 4) rd(16'(addr));
    rd(16'h0408);
    rd(16'h1000);
  endtask

  // cycle watchdog
  initial begin
    int unsigned limit;
    limit = plusarg_or("max_cycles", 400000);
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_aw_ctrl: watchdog expired after %0d cycles", limit);
  end

  // the reset edge comes before the first clock edge
  initial #(HALF_PERIOD / 2) rst_n = 1'b0;

  initial begin
    map = new(INST_W);
    counters = new();
    counters.clear();
    test_init_gate();
    test_map_sweep();
    test_rw_all();
    test_irq();
    test_inst_access();
    test_kill_regs();
    test_counters();
    test_random(plusarg_or("transfers", 1500));
    test_reset_mid();
    test_counters();
    $display(
        "tb_aw_ctrl: %0d transfers, %0d INST_CMD (max %0d wait states), %0d exact counter reads",
        transfers, inst_cmds, max_inst_waits, counter_exact);
    if (errors != 0) $fatal(1, "tb_aw_ctrl: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
