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
  localparam int EVT_WAIT_MAX = PLAIN_WAIT_MAX + 2;
  localparam int EXPO_DELAY_MAX = 4;
  localparam int EXPO_WAIT_MAX = PLAIN_WAIT_MAX + EXPO_DELAY_MAX + 1;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [63:0] ptp_time = 64'h0000_0123_4567_0000;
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
  logic cfg_kill_auto;
  logic [47:0] cfg_rtx_dst_mac;
  logic [47:0] cfg_rtx_src_mac;
  logic [31:0] cfg_rtx_src_ip;
  logic [31:0] cfg_rtx_dst_ip;
  logic [15:0] cfg_rtx_src_port;
  logic [15:0] cfg_rtx_dst_port;
  logic [4095:0] cfg_limit;
  logic [2047:0] cfg_rate;
  logic [63:0] cfg_rate_wr;
  logic [2047:0] cfg_rej_rate;
  logic [63:0] cfg_rej_wr;
  logic ctl_expo_req;
  logic [5:0] ctl_expo_client;
  logic rp_expo_valid = 1'b0;
  logic [63:0] rp_expo_value = '0;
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
  logic kc_kill_room = 1'b1;
  logic kc_pin_room = 1'b1;
  logic [2:0] seq_line_up = '0;
  logic [CELL_W:0] pb_used_cells = '0;
  logic [2:0] rx_drop_valid = '0;
  logic [11:0] rx_drop_cause = '0;
  logic [2:0] seq_park_drop = '0;
  // drops driven by a directed test, left alone by the noise process
  bit drops_direct = 0;
  logic [2:0] rx_frame = '0;
  logic [1:0] seq_ev_valid = '0;
  logic [5:0] seq_ev_code = '0;
  logic [3:0] seq_ev_line = '0;
  logic seq_rtx_sent = 1'b0;
  logic [8:0] evt_valid = '0;
  logic [71:0] evt_code = '0;
  logic [287:0] evt_data = '0;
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
  ctrl_event_model events;
  bit [31:0] cnt_at_start[65];
  bit [2:0] irq_at_start;
  bit [2:0] irq_status = '0;
  bit irq_expect[longint unsigned];
  bit [1:0] rearm_status = '0;
  bit [31:0] inst_data[5];
  bit [159:0] table_entry[int];
  bit kq_hit_last = 0;
  bit [63:0] expo_value[N_CLIENT];
  int lost_pending = 0;

  // bench state
  string test_name;
  longint unsigned edge_count = 0;
  int unsigned errors = 0;
  bit cnt_noise = 0;
  bit irq_noise = 0;
  bit evt_noise = 0;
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
  longint unsigned expo_rsp_edge = 0;
  bit expo_rsp_pending = 0;
  bit [5:0] expo_rsp_client;
  bit [63:0] expo_returned;
  bit room_prev = 1'b1;
  bit pin_room_prev = 1'b1;
  bit ready_prev = 1'b0;
  bit [63:0] expect_rate_wr = '0;
  bit [63:0] expect_rej_wr = '0;
  int strobe_percent = 80;

  // directed events: the test plans cycles, the driver sends one per clock,
  // and every event put on the ports is recorded in logging order
  bit evt_directed = 0;
  logic [8:0] plan_valid[$];
  logic [71:0] plan_code[$];
  logic [287:0] plan_data[$];
  event_t offered[$];

  // transfer tracking
  bit in_xfer = 0;
  bit xfer_done = 0;
  bit xfer_write;
  bit xfer_strb_ok;
  bit [15:0] xfer_addr;
  bit [31:0] xfer_wdata;
  longint unsigned xfer_start = 0;
  int xfer_waits = 0;
  bit xfer_tbl_rsp = 0;
  int xfer_kq = 0;
  int xfer_tbl_req = 0;
  int xfer_expo = 0;
  int evt_count_start;
  event_t evt_head_start;
  bit [31:0] last_rdata;
  bit last_err;
  longint unsigned expect_cmd_edge = 0;
  bit expect_kill = 0;
  bit expect_rearm = 0;
  bit [31:0] expect_cmd_data;
  int unsigned transfers = 0;
  int unsigned refused_writes = 0;
  int unsigned max_inst_waits = 0;
  int unsigned inst_cmds = 0;
  int unsigned counter_exact = 0;
  int unsigned events_read = 0;
  int unsigned room_waits = 0;
  int unsigned expo_reads = 0;
  int unsigned max_expo_waits = 0;

  always #(HALF_PERIOD) clk = ~clk;

  aw_ctrl #(
      .N_INST   (N_INST),
      .BUF_CELLS(BUF_CELLS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ptp_time         (ptp_time),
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
      .cfg_kill_auto    (cfg_kill_auto),
      .cfg_rtx_dst_mac  (cfg_rtx_dst_mac),
      .cfg_rtx_src_mac  (cfg_rtx_src_mac),
      .cfg_rtx_src_ip   (cfg_rtx_src_ip),
      .cfg_rtx_dst_ip   (cfg_rtx_dst_ip),
      .cfg_rtx_src_port (cfg_rtx_src_port),
      .cfg_rtx_dst_port (cfg_rtx_dst_port),
      .cfg_limit        (cfg_limit),
      .cfg_rate         (cfg_rate),
      .cfg_rate_wr      (cfg_rate_wr),
      .cfg_rej_rate     (cfg_rej_rate),
      .cfg_rej_wr       (cfg_rej_wr),
      .ctl_expo_req     (ctl_expo_req),
      .ctl_expo_client  (ctl_expo_client),
      .rp_expo_valid    (rp_expo_valid),
      .rp_expo_value    (rp_expo_value),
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
      .kc_kill_room     (kc_kill_room),
      .kc_pin_room      (kc_pin_room),
      .seq_line_up      (seq_line_up),
      .pb_used_cells    (pb_used_cells),
      .rx_drop_valid    (rx_drop_valid),
      .rx_drop_cause    (rx_drop_cause),
      .seq_park_drop    (seq_park_drop),
      .rx_frame         (rx_frame),
      .seq_ev_valid     (seq_ev_valid),
      .seq_ev_code      (seq_ev_code),
      .seq_ev_line      (seq_ev_line),
      .seq_rtx_sent     (seq_rtx_sent),
      .evt_valid        (evt_valid),
      .evt_code         (evt_code),
      .evt_data         (evt_data),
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

  function automatic bit kill_room_gated(bit [15:0] addr);
    return (addr == 16'h0040) || (addr == 16'h0044);
  endfunction

  function automatic bit pin_room_gated(bit [15:0] addr);
    return (addr == 16'h0048) || (addr == 16'h004c);
  endfunction

  function automatic bit inst_cmd_valid(bit [31:0] data);
    return (data[1:0] != 0) && (data[31:2] == 0);
  endfunction

  function automatic bit [31:0] event_field(event_t entry, bit [15:0] addr);
    case (addr)
      16'h0a04: return entry.stamp[31:0];
      16'h0a08: return entry.stamp[63:32];
      16'h0a0c: return {24'd0, entry.code};
      16'h0a10: return entry.data;
      default:  return 32'd0;
    endcase
  endfunction

  // read value of the register map, from the model and the inputs held stable
  function automatic bit [31:0] expected_read(bit [15:0] addr);
    access_t kind;
    kind = map.access(addr);
    case (kind)
      ACC_NONE, ACC_WO: return 32'd0;
      ACC_RW: return map.rw_read(addr);
      ACC_W1C: return {29'd0, irq_status};
      ACC_LIMIT: return map.limit_read(addr);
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
    if (cfg_kill_auto !== map.rw_read(16'h006c)) fail("cfg_kill_auto");
    if (cfg_rtx_dst_mac !== {map.rw_read(16'h0904), map.rw_read(16'h0900)}) fail("cfg_rtx_dst_mac");
    if (cfg_rtx_src_mac !== {map.rw_read(16'h090c), map.rw_read(16'h0908)}) fail("cfg_rtx_src_mac");
    if (cfg_rtx_src_ip !== map.rw_read(16'h0910)) fail("cfg_rtx_src_ip");
    if (cfg_rtx_dst_ip !== map.rw_read(16'h0914)) fail("cfg_rtx_dst_ip");
    if ({cfg_rtx_src_port, cfg_rtx_dst_port} !== map.rw_read(16'h0918)) fail("cfg_rtx ports");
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
    for (int c = 0; c < N_CLIENT; c++) begin
      if (cfg_limit[c*64+:64] !== map.limit[c]) begin
        fail($sformatf(
             "client %0d limit 0x%016h, model 0x%016h", c, cfg_limit[c*64+:64], map.limit[c]));
      end
      if (cfg_rate[c*32+:32] !== map.rw_read(16'(16'h2008 + 16 * c))) begin
        fail($sformatf("client %0d rate output", c));
      end
      if (cfg_rej_rate[c*32+:32] !== map.rw_read(16'(16'h200c + 16 * c))) begin
        fail($sformatf("client %0d reject rate output", c));
      end
    end
  endtask

  // every edge: outputs against the model, then this edge's inputs into it
  always @(posedge clk) begin
    bit [2:0] irq_clear;
    bit pop_request;
    edge_count++;
    if (!rst_n) begin
      if (pready !== 1'b0) fail("pready during reset");
      map.reset();
      counters.reset();
      events.reset();
      lost_pending = 0;
      irq_status   = '0;
      irq_expect.delete();
      rearm_status = '0;
      foreach (inst_data[index]) inst_data[index] = '0;
      in_xfer = 0;
      expect_kill = 0;
      expect_rearm = 0;
      expect_rate_wr = '0;
      expect_rej_wr = '0;
      ready_seen = 0;
      tbl_rsp_pending = 0;
      kq_rsp_pending = 0;
      expo_rsp_pending = 0;
    end else begin
      check_cfg();

      // interrupt, two edges behind the status it is made from
      if (irq_expect.exists(edge_count - 2)) begin
        // irq stays low until initialization ends
        if (irq !== (irq_expect[edge_count-2] && ready_prev)) begin
          fail($sformatf("irq %b, model %b, sys_ready %b", irq, irq_expect[edge_count-2], ready_prev
               ));
        end
        irq_expect.delete(edge_count - 2);
      end

      // command and bucket pulses one edge after the write completes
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
      if (cfg_rate_wr !== expect_rate_wr) begin
        fail($sformatf("cfg_rate_wr 0x%016h, model 0x%016h", cfg_rate_wr, expect_rate_wr));
      end
      if (cfg_rej_wr !== expect_rej_wr) begin
        fail($sformatf("cfg_rej_wr 0x%016h, model 0x%016h", cfg_rej_wr, expect_rej_wr));
      end
      expect_rate_wr = '0;
      expect_rej_wr  = '0;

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

      // exposure requests
      if (ctl_expo_req) begin
        xfer_expo++;
        if (!in_xfer || (map.access(xfer_addr) != ACC_EXPOSURE) || xfer_addr[2] || xfer_write)
          fail("exposure request outside an EXPOSURE_LO read");
        if (ctl_expo_client !== xfer_addr[8:3]) begin
          fail($sformatf("exposure request client %0d for 0x%04h", ctl_expo_client, xfer_addr));
        end
        expo_rsp_pending = 1;
        expo_rsp_client = ctl_expo_client;
        expo_rsp_edge = edge_count + $urandom_range(EXPO_DELAY_MAX, 1);
      end
      if (rp_expo_valid) expo_returned = rp_expo_value;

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
        xfer_strb_ok = (pstrb == 4'hf);
        xfer_addr = paddr;
        xfer_wdata = pwdata;
        xfer_waits = 0;
        xfer_tbl_rsp = 0;
        xfer_kq = 0;
        xfer_tbl_req = 0;
        xfer_expo = 0;
        cnt_at_start = counters.count;
        irq_at_start = irq_status;
      end else if (in_xfer && psel && penable && !pready) begin
        xfer_waits++;
        if (kill_room_gated(xfer_addr) && xfer_write && !kc_kill_room) room_waits++;
        if (pin_room_gated(xfer_addr) && xfer_write && !kc_pin_room) room_waits++;
      end
      irq_clear   = '0;
      pop_request = 0;
      if (in_xfer && psel && penable && pready) begin
        transfers++;
        in_xfer = 0;
        last_rdata = prdata;
        last_err = pslverr;
        complete_transfer(irq_clear, pop_request);
        xfer_done = 1;
      end

      // counters, interrupt status and the event log take this edge's events;
      // losses reach the counter one edge later than the other increments
      counters.add(63, lost_pending);
      counters.take(rx_frame, rx_drop_valid, rx_drop_cause, seq_park_drop, seq_ev_valid, seq_ev_code,
                    seq_ev_line,
                    tbl_cm_valid, tbl_cm_unknown, tbl_cm_op, tbl_cm_last, rp_dec_valid,
                    rp_dec_accept, rp_dec_reason, evt_valid, evt_code[EVP_LINE*8+:8], seq_rtx_sent);
      lost_pending = events.step(evt_valid, evt_code, evt_data, ptp_time, pop_request);
      if (in_xfer && (xfer_start == edge_count)) begin
        evt_count_start = events.count();
        evt_head_start  = events.head();
      end
      irq_status = (irq_status & ~irq_clear) |
          {evt_valid[EVP_LINE] && (evt_code[EVP_LINE*8+:8] == 8'h05), evt_valid[EVP_RESYNC],
           evt_valid[EVP_KILL]};
      irq_expect[edge_count] = |(irq_status & map.rw_read(16'h0014));
      if (evt_valid[EVP_REARM]) rearm_status = 2'b10;
      else if (evt_valid[EVP_REARM_REFUSED]) rearm_status = 2'b01;
      room_prev = kc_kill_room;
      pin_room_prev = kc_pin_room;
      ready_prev = sys_ready;
    end
  end

  task automatic check_counter_read(int index);
    if ((prdata < cnt_at_start[index]) || (prdata > counters.count[index])) begin
      fail($sformatf(
           "counter %0d reads %0d, model between %0d and %0d",
           index,
           prdata,
           cnt_at_start[index],
           counters.count[index]
           ));
    end else if (!cnt_noise && !evt_noise && !irq_noise) begin
      counter_exact++;
      if (prdata !== counters.count[index]) begin
        fail($sformatf("counter %0d reads %0d, model %0d", index, prdata, counters.count[index]));
      end
    end
  endtask

  task automatic check_event_read();
    bit [31:0] want_start;
    bit [31:0] want_end;
    if (xfer_addr == 16'h0a00) begin
      if ((prdata < evt_count_start) || (prdata > events.count())) begin
        fail($sformatf(
             "EVT_COUNT reads %0d, model between %0d and %0d",
             prdata,
             evt_count_start,
             events.count()
             ));
      end
      return;
    end
    // the oldest entry changes only by a pop, and none can land inside a read
    want_start = event_field(evt_head_start, xfer_addr);
    want_end   = event_field(events.head(), xfer_addr);
    if (evt_count_start != 0) begin
      if (prdata !== want_start) begin
        fail($sformatf("read 0x%04h = 0x%08h, oldest entry 0x%08h", xfer_addr, prdata, want_start));
      end
    end else if ((prdata !== 32'd0) && (prdata !== want_end)) begin
      fail($sformatf(
           "read 0x%04h = 0x%08h of an empty ring, model 0 or 0x%08h", xfer_addr, prdata, want_end
           ));
    end
  endtask

  task automatic complete_transfer(output bit [2:0] irq_clear, output bit pop_request);
    access_t kind;
    bit [31:0] want;
    int wait_max;
    bit pin_wait;
    kind = map.access(xfer_addr);
    irq_clear = '0;
    pop_request = 0;

    // refused writes
    if (xfer_write && !xfer_strb_ok) begin
      refused_writes++;
      if (pslverr !== 1'b1)
        fail($sformatf("write 0x%04h with a partial strobe: no pslverr", xfer_addr));
      if (xfer_waits > PLAIN_WAIT_MAX)
        fail($sformatf("refused write took %0d wait states", xfer_waits));
      if (xfer_tbl_req != 0) fail("refused INST_CMD reached the table");
      return;
    end

    // response
    if (pslverr !== (kind == ACC_NONE)) begin
      fail($sformatf("%s 0x%04h pslverr %b", xfer_write ? "write" : "read", xfer_addr, pslverr));
    end
    if (gated(xfer_addr) && (!ready_seen || (ready_edge >= edge_count))) begin
      fail($sformatf("0x%04h completed before sys_ready", xfer_addr));
    end
    if (kill_room_gated(xfer_addr) && xfer_write && !room_prev) begin
      fail($sformatf("0x%04h completed while kc_kill_room was low", xfer_addr));
    end
    if (pin_room_gated(xfer_addr) && xfer_write && xfer_strb_ok && !pin_room_prev) begin
      fail($sformatf("0x%04h completed while kc_pin_room was low", xfer_addr));
    end
    wait_max = PLAIN_WAIT_MAX;
    pin_wait = pin_room_gated(xfer_addr) && xfer_write;
    if (kind == ACC_EVENT || xfer_addr == 16'h0a14) wait_max = EVT_WAIT_MAX;
    if (kind == ACC_EXPOSURE) wait_max = EXPO_WAIT_MAX;
    // a PIN_MAP write may wait for kc_pin_room as long as it is low
    if (!gated(xfer_addr) && !pin_wait && (xfer_waits > wait_max)) begin
      fail($sformatf("0x%04h took %0d wait states", xfer_addr, xfer_waits));
    end

    if (!xfer_write) begin
      case (kind)
        ACC_COUNTER: check_counter_read((xfer_addr == 16'h0070) ? 64 : (xfer_addr - 16'h0100) / 4);
        ACC_EVENT:   check_event_read();
        ACC_EXPOSURE: begin
          if (xfer_addr[2] == 1'b0) begin
            expo_reads++;
            if (xfer_waits > max_expo_waits) max_expo_waits = xfer_waits;
            if (xfer_expo != 1) fail($sformatf("EXPOSURE_LO read with %0d requests", xfer_expo));
            if (prdata !== expo_returned[31:0]) begin
              fail($sformatf(
                   "EXPOSURE_LO reads 0x%08h, returned 0x%08h", prdata, expo_returned[31:0]));
            end
            map.expo_hi = expo_returned[63:32];
          end else begin
            if (xfer_expo != 0) fail("EXPOSURE_HI read made a request");
            if (prdata !== map.expo_hi) begin
              fail($sformatf("EXPOSURE_HI reads 0x%08h, model 0x%08h", prdata, map.expo_hi));
            end
          end
        end
        ACC_W1C: begin
          if (irq_noise || cnt_noise || evt_noise) begin
            // a bit set at the start must read 1 and a bit read 1 must be set by the end
            if (((irq_at_start & ~prdata[2:0]) !== 3'd0) || (prdata[31:3] !== 29'd0) ||
                ((prdata[2:0] & ~irq_status) !== 3'd0)) begin
              fail($sformatf(
                   "read 0x0010 = 0x%08h, model between 0x%0h and 0x%0h",
                   prdata,
                   irq_at_start,
                   irq_status
                   ));
            end
          end else if (prdata !== {29'd0, irq_status}) begin
            fail($sformatf("read 0x0010 = 0x%08h, model 0x%08h", prdata, irq_status));
          end
        end
        default: begin
          want = expected_read(xfer_addr);
          if (prdata !== want) begin
            fail($sformatf("read 0x%04h = 0x%08h, model 0x%08h", xfer_addr, prdata, want));
          end
        end
      endcase
      if ((xfer_addr == 16'h0064) && (xfer_kq != 1)) fail("KILL_INST read without one query");
    end else begin
      if (xfer_expo != 0) fail("exposure request on a write");
      expect_cmd_edge = edge_count + 1;
      expect_kill = (xfer_addr == 16'h0040);
      expect_rearm = (xfer_addr == 16'h0044);
      expect_cmd_data = xfer_wdata;
      case (kind)
        ACC_RW: begin
          map.rw_write(xfer_addr, xfer_wdata);
          if ((xfer_addr >= 16'h2000) && (xfer_addr < 16'h2400)) begin
            if (xfer_addr[3:0] == 4'h8) expect_rate_wr[xfer_addr[9:4]] = 1'b1;
            if (xfer_addr[3:0] == 4'hc) expect_rej_wr[xfer_addr[9:4]] = 1'b1;
          end
        end
        ACC_LIMIT: map.limit_write(xfer_addr, xfer_wdata);
        ACC_W1C:   irq_clear = xfer_wdata[2:0];
        default:   ;
      endcase
      if (xfer_addr == 16'h0200) counters.clear();
      if (xfer_addr == 16'h0a14) pop_request = 1;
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

  // table, kill controller and risk pipeline stubs
  always @(negedge clk) begin
    tbl_ctl_req_ready <= ($urandom_range(99) < tbl_ready_percent);
    tbl_ctl_rsp_valid <= 1'b0;
    kc_kq_valid <= 1'b0;
    rp_expo_valid <= 1'b0;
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
    if (expo_rsp_pending && (expo_rsp_edge == edge_count + 1)) begin
      rp_expo_valid <= 1'b1;
      rp_expo_value <= expo_value[expo_rsp_client];
      expo_rsp_pending = 0;
    end else begin
      rp_expo_value <= {$urandom(), $urandom()};
    end
  end

  // time of day, a few nanoseconds per cycle
  always @(negedge clk) ptp_time <= ptp_time + 64'($urandom_range(3, 2));

  // random event on one port
  function automatic void random_event(int port, ref logic [8:0] valid, ref logic [71:0] code,
                                       ref logic [287:0] data);
    valid[port] = 1'b1;
    code[port*8+:8] = port_code(port, 1'($urandom()));
    data[port*32+:32] = $urandom();
  endfunction

  // counter and event sources
  always @(negedge clk) begin
    logic [  8:0] valid;
    logic [ 71:0] code;
    logic [287:0] data;
    if (cnt_noise) begin
      rx_frame <= 3'($urandom());
      rx_drop_valid <= 3'($urandom());
      rx_drop_cause <= ($urandom_range(3) == 0) ? {3{4'($urandom_range(15))}} : 12'($urandom());
      seq_park_drop <= 3'($urandom());
      seq_ev_valid <= 2'($urandom());
      seq_ev_code <= ($urandom_range(3) == 0) ? {2{3'($urandom())}} : 6'($urandom());
      seq_ev_line <= ($urandom_range(3) == 0) ? {2{2'($urandom())}} : 4'($urandom());
      seq_rtx_sent <= 1'($urandom());
      tbl_cm_valid <= 1'($urandom());
      tbl_cm_unknown <= 1'($urandom());
      tbl_cm_op <= 3'($urandom());
      tbl_cm_last <= 1'($urandom());
      rp_dec_valid <= 1'($urandom());
      rp_dec_accept <= 1'($urandom());
      rp_dec_reason <= 8'($urandom_range(15));
    end else begin
      rx_frame <= '0;
      if (!drops_direct) begin
        rx_drop_valid <= '0;
        seq_park_drop <= '0;
      end
      seq_ev_valid <= '0;
      seq_rtx_sent <= 1'b0;
      tbl_cm_valid <= 1'b0;
      rp_dec_valid <= 1'b0;
    end
    if (cnt_noise || irq_noise || evt_noise) begin
      valid = '0;
      code  = '0;
      data  = '0;
      for (int port = 0; port < N_EVT_PORT; port++) begin
        if ($urandom_range(evt_noise ? 11 : 5) == 0) random_event(port, valid, code, data);
      end
      evt_valid <= valid;
      evt_code  <= code;
      evt_data  <= data;
    end else if (!evt_directed) begin
      evt_valid <= '0;
      evt_code  <= {9{8'h5a}};
      evt_data  <= {9{32'hdead_beef}};
    end
  end

  // directed events, one planned cycle per clock
  always @(negedge clk) begin
    if (evt_directed) begin
      if (plan_valid.size() != 0) begin
        evt_valid <= plan_valid.pop_front();
        evt_code  <= plan_code.pop_front();
        evt_data  <= plan_data.pop_front();
      end else begin
        evt_valid <= '0;
      end
    end
  end

  task automatic plan_cycle(logic [8:0] valid);
    logic [ 71:0] code;
    logic [287:0] data;
    logic [  8:0] used;
    used = '0;
    code = '0;
    data = '0;
    for (int port = 0; port < N_EVT_PORT; port++) begin
      if (valid[port]) random_event(port, used, code, data);
    end
    plan_valid.push_back(valid);
    plan_code.push_back(code);
    plan_data.push_back(data);
  endtask

  task automatic plan_idle(int cycles);
    repeat (cycles) begin
      plan_valid.push_back('0);
      plan_code.push_back('0);
      plan_data.push_back('0);
    end
  endtask

  task automatic wait_plan();
    while (plan_valid.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
    while (events.busy()) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // apb master; strobe -1 draws a full strobe at strobe_percent, else a
  // partial one. A chained transfer lets the next one start its setup phase
  // in the first cycle after it completes.
  bit chained = 0;

  task automatic apb(bit write, bit [15:0] addr, bit [31:0] data, bit now = 0, int strobe = -1,
                     bit chain = 0);
    if (!now && !chained) @(negedge clk);
    chained = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    if (strobe >= 0) pstrb = 4'(strobe);
    else if ($urandom_range(99) < strobe_percent) pstrb = 4'hf;
    else pstrb = 4'($urandom_range(14));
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
    pstrb = 4'($urandom());
    if (chain) chained = 1;
    else repeat ($urandom_range(2)) @(negedge clk);
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data);
    apb(1, addr, data, 0, 15);
  endtask

  task automatic wr_any(bit [15:0] addr, bit [31:0] data);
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

  task automatic bring_up();
    apply_reset();
    init_all(10);
    while (!sys_ready) @(negedge clk);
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
    // a refused kill and a staged limit in the first cycle after reset
    apply_reset();
    apb(1, 16'h0040, 32'h0000_0000, 1, 7);
    wr(16'h2000, 32'h1234_5678);
    wr(16'h2014, 32'h0000_0009);
    rd(16'h2010);
    rd(16'h2014);
    // events during initialization set the status but raise no irq
    wr(16'h0014, 32'h7);
    irq_noise = 1;
    repeat (30) @(negedge clk);
    irq_noise = 0;
    repeat (3) @(negedge clk);
    rd(16'h0010);
    if (irq !== 1'b0) fail("irq during initialization");
    // the first transfer starts in the first cycle of sys_ready
    apply_reset();
    fork
      init_all(10);
      begin
        while (!sys_ready) @(negedge clk);
        apb(1, 16'h0040, 32'h0003_0123, 1, 15);
      end
    join
    rd(16'h0008);
  endtask

  // reset values, access types and unmapped addresses
  task automatic test_map_sweep();
    for (int addr = 0; addr < 16'h1400; addr += 4) rd(16'(addr));
    for (int addr = 16'h2000; addr < 16'h2400; addr += 4) rd(16'(addr));
    for (int addr = 16'h3000; addr < 16'h3200; addr += 4) rd(16'(addr));
    repeat (200) begin
      rd(16'($urandom_range(16'hffff, 16'h3200)));
      rd(16'($urandom_range(16'h13ff)) | 16'($urandom_range(3, 1)));
    end
  endtask

  task automatic test_rw_all();
    bit [31:0] data;
    for (int addr = 0; addr < 16'h1400; addr += 4) begin
      if (addr == 16'h0a14) continue;
      data = $urandom();
      if (addr >= 16'h0400 && addr < 16'h0480 && addr[3:0] == 4'h8 && $urandom_range(3) == 0) begin
        data = $urandom_range(1500);
      end
      wr_any(16'(addr), data);
      rd(16'(addr));
    end
    for (int addr = 16'h2000; addr < 16'h2400; addr += 4) begin
      wr_any(16'(addr), $urandom());
      rd(16'(addr));
    end
    repeat (100) begin
      wr_any(16'($urandom_range(16'hffff, 16'h3200)), $urandom());
    end
  endtask

  // partial strobes on every kind of register change nothing
  task automatic test_strobes();
    bit [15:0] kinds[$] = '{
        16'h0014,
        16'h0020,
        16'h0010,
        16'h0040,
        16'h0044,
        16'h006c,
        16'h0080,
        16'h009c,
        16'h0200,
        16'h0408,
        16'h0804,
        16'h0918,
        16'h0a14,
        16'h1104,
        16'h2000,
        16'h2004,
        16'h2018,
        16'h202c,
        16'h3000,
        16'h0000,
        16'h0300
    };
    wr(16'h0014, 32'h7);
    cnt_noise = 1;
    repeat (20) @(negedge clk);
    cnt_noise = 0;
    repeat (4) @(negedge clk);
    foreach (kinds[index]) begin
      for (int strobe = 0; strobe < 15; strobe += $urandom_range(5, 1)) begin
        apb(1, kinds[index], $urandom(), 0, strobe);
        rd(kinds[index]);
      end
    end
    rd(16'h0010);
    for (int index = 0; index < 64; index++) rd(16'(16'h0100 + 4 * index));
    wr(16'h0010, 32'h7);
    wr(16'h0014, 32'h0);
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
      wr_any(16'h0010, $urandom());
      wr_any(16'h0014, $urandom());
      irq_noise = 0;
      repeat (3) @(negedge clk);
      rd(16'h0010);
    end
    wr(16'h0010, 32'h7);
    wr(16'h0014, 32'h0);
  endtask

  // each cause alone: raised, masked and cleared
  task automatic test_irq_causes();
    int port;
    logic [8:0] one;
    evt_directed = 1;
    offered.delete();
    wr(16'h0010, 32'h7);
    for (int cause = 0; cause < 3; cause++) begin
      port = (cause == 0) ? EVP_KILL : ((cause == 1) ? EVP_RESYNC : EVP_LINE);
      one  = 9'(1) << port;

      // masked: the status bit is set and irq stays low
      wr(16'h0014, 32'h7 & ~(32'd1 << cause));
      plan_cycle(one);
      if (port == EVP_LINE) plan_code[$][EVP_LINE*8+:8] = 8'h05;
      wait_plan();
      if (irq !== 1'b0) fail($sformatf("irq raised by masked cause %0d", cause));
      rd(16'h0010);
      if (last_rdata !== (32'd1 << cause)) begin
        fail($sformatf("IRQ_STATUS 0x%08h after cause %0d", last_rdata, cause));
      end

      // enabled: irq follows the status
      wr(16'h0014, 32'd1 << cause);
      repeat (3) @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("irq low with cause %0d enabled", cause));

      // a write of zero keeps it, a write of one clears it
      wr(16'h0010, 32'h7 & ~(32'd1 << cause));
      repeat (3) @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("irq cleared by another bit, cause %0d", cause));
      wr(16'h0010, 32'd1 << cause);
      repeat (3) @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq high after clearing cause %0d", cause));

      // raised again while enabled
      plan_cycle(one);
      if (port == EVP_LINE) plan_code[$][EVP_LINE*8+:8] = 8'h05;
      wait_plan();
      if (irq !== 1'b1) fail($sformatf("irq low after cause %0d", cause));
      wr(16'h0010, 32'h7);
    end

    // a line coming up is not a line going down
    wr(16'h0014, 32'h7);
    plan_cycle(9'(1) << EVP_LINE);
    plan_code[$][EVP_LINE*8+:8] = 8'h06;
    wait_plan();
    rd(16'h0010);
    if (last_rdata !== 32'd0)
      fail($sformatf("IRQ_STATUS 0x%08h after a line-up event", last_rdata));
    if (irq !== 1'b0) fail("irq after a line-up event");
    wr(16'h0014, 32'h0);
    drain_and_compare(offered, 1);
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
        default: wr_any(16'h009c, 32'd1);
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
      wr_any(16'h0060, $urandom());
      rd(16'h0064);
      wr_any(16'h0040, $urandom());
      wr_any(16'h0044, $urandom());
      wr_any(16'h0044, $urandom());
      for (int addr = 16'h0050; addr <= 16'h0070; addr += 4) rd(16'(addr));
      rd(16'h0008);
      rd(16'h002c);
      wr_any(16'h0064, $urandom());
    end
    cnt_noise = 1;
    repeat (30) @(negedge clk);
    cnt_noise = 0;
    repeat (3) @(negedge clk);
    rd(16'h0068);
  endtask

  // KILL_CMD and REARM wait while the kill controller has no room
  task automatic test_kill_room();
    bit [15:0] addr;
    int hold;
    for (int round = 0; round < 16; round++) begin
      addr = (round % 2 == 0) ? 16'h0040 : 16'h0044;
      hold = $urandom_range(12, 3);
      @(negedge clk);
      kc_kill_room = 1'b0;
      fork
        wr(addr, $urandom());
        begin
          repeat (hold) @(negedge clk);
          if (!in_xfer) fail($sformatf("0x%04h completed with no room", addr));
          // other registers are not held back
          kc_kill_room = 1'b1;
        end
      join
      // room that drops and returns while the write waits
      if (round % 4 == 3) begin
        kc_kill_room = 1'b0;
        fork
          wr(addr, $urandom());
          begin
            repeat (3) begin
              repeat ($urandom_range(4, 1)) @(negedge clk);
              kc_kill_room = ~kc_kill_room;
            end
            kc_kill_room = 1'b1;
          end
        join
      end
      kc_kill_room = 1'b0;
      rd(16'h0050);
      wr(16'h0060, $urandom());
      kc_kill_room = 1'b1;
    end
  endtask

  // PIN_MAP writes wait while kc_pin_room is low; reads and other writes do
  // not, and neither room holds the other's writes
  task automatic test_pin_room();
    bit [15:0] addr;
    int hold;
    for (int round = 0; round < 12; round++) begin
      addr = (round % 2 == 0) ? 16'h0048 : 16'h004c;
      hold = $urandom_range(12, 3);
      @(negedge clk);
      kc_pin_room = 1'b0;
      fork
        wr(addr, {14'd0, 2'($urandom), 16'($urandom)});
        begin
          repeat (hold) @(negedge clk);
          if (!in_xfer) fail($sformatf("0x%04h completed with no pin room", addr));
          kc_pin_room = 1'b1;
        end
      join
      kc_pin_room = 1'b0;
      rd(addr);
      wr(16'h0040, $urandom());
      kc_pin_room  = 1'b1;
      kc_kill_room = 1'b0;
      wr(addr, {14'd0, 2'($urandom), 16'($urandom)});
      kc_kill_room = 1'b1;
    end
  endtask

  // LIMIT_LO is held until the next LIMIT_HI of any client
  task automatic test_limits();
    int client;
    for (int round = 0; round < 40; round++) begin
      client = $urandom_range(N_CLIENT - 1);
      case ($urandom_range(
          5
      ))
        0: begin
          // HI alone reuses the held LO
          wr(16'(16'h2004 + 16 * client), $urandom());
        end
        1: begin
          // LO of one client, HI of another
          wr(16'(16'h2000 + 16 * $urandom_range(N_CLIENT - 1)), $urandom());
          wr(16'(16'h2004 + 16 * client), $urandom());
        end
        2: begin
          // LO written twice, the second is used
          wr(16'(16'h2000 + 16 * client), $urandom());
          wr(16'(16'h2000 + 16 * client), $urandom());
          wr(16'(16'h2004 + 16 * client), $urandom());
        end
        3: begin
          // LO alone changes no limit
          wr(16'(16'h2000 + 16 * client), $urandom());
        end
        default: begin
          wr(16'(16'h2000 + 16 * client), $urandom());
          apb(1, 16'(16'h2004 + 16 * client), $urandom(), 0, $urandom_range(14));
          wr(16'(16'h2004 + 16 * client), $urandom());
        end
      endcase
      rd(16'(16'h2000 + 16 * client));
      rd(16'(16'h2004 + 16 * client));
      rd(16'(16'h2000 + 16 * $urandom_range(N_CLIENT - 1)));
    end
  endtask

  // RATE and REJECT_RATE pulses, back to back and on every client
  task automatic test_rates();
    for (int client = 0; client < N_CLIENT; client++) begin
      wr(16'(16'h2008 + 16 * client), $urandom());
      wr(16'(16'h200c + 16 * client), $urandom());
    end
    repeat (40) begin
      wr_any(16'(16'h2008 + 16 * $urandom_range(N_CLIENT - 1) + 4 * $urandom_range(1)), $urandom());
      rd(16'(16'h2008 + 16 * $urandom_range(N_CLIENT - 1) + 4 * $urandom_range(1)));
    end
  endtask

  // EXPOSURE_LO waits for the risk pipeline and captures both halves
  task automatic test_exposure();
    int client;
    foreach (expo_value[c]) expo_value[c] = {$urandom(), $urandom()};
    for (int round = 0; round < 60; round++) begin
      client = $urandom_range(N_CLIENT - 1);
      case ($urandom_range(
          3
      ))
        0: rd(16'(16'h3004 + 8 * client));
        1: wr_any(16'(16'h3000 + 8 * client), $urandom());
        default: rd(16'(16'h3000 + 8 * client));
      endcase
      // the value moves after the capture, the captured half does not
      expo_value[client] = {$urandom(), $urandom()};
      rd(16'(16'h3004 + 8 * $urandom_range(N_CLIENT - 1)));
    end
  endtask

  task automatic test_counters();
    cnt_noise = 1;
    repeat (200) rd(16'(16'h0100 + 4 * $urandom_range(63)));
    wr(16'h0200, $urandom());
    repeat (100) rd(16'(16'h0100 + 4 * $urandom_range(63)));
    rd(16'h0070);
    cnt_noise = 0;
    repeat (6) @(negedge clk);
    for (int index = 0; index < 64; index++) rd(16'(16'h0100 + 4 * index));
    rd(16'h0070);
    cnt_noise = 1;
    repeat (300) @(negedge clk);
    cnt_noise = 0;
    repeat (6) @(negedge clk);
    for (int index = 0; index < 64; index++) rd(16'(16'h0100 + 4 * index));
    rd(16'h0070);
  endtask

  // every counter with its largest simultaneous increment, many cycles in a row
  task automatic test_counter_pileup();
    wr(16'h0200, 0);
    @(negedge clk);
    repeat (64) begin
      rx_frame <= 3'b111;
      rx_drop_valid <= 3'b111;
      rx_drop_cause <= {3{4'($urandom_range(11, 1))}};
      seq_park_drop <= 3'b111;
      seq_ev_valid <= 2'b11;
      seq_ev_code <= {2{3'($urandom())}};
      seq_ev_line <= {2{2'($urandom_range(2))}};
      seq_rtx_sent <= 1'b1;
      tbl_cm_valid <= 1'b1;
      tbl_cm_unknown <= 1'($urandom());
      tbl_cm_op <= 3'($urandom_range(4));
      tbl_cm_last <= 1'b1;
      rp_dec_valid <= 1'b1;
      rp_dec_accept <= 1'($urandom());
      rp_dec_reason <= 8'($urandom_range(12, 1));
      @(negedge clk);
    end
    rx_frame <= '0;
    rx_drop_valid <= '0;
    seq_park_drop <= '0;
    seq_ev_valid <= '0;
    seq_rtx_sent <= 1'b0;
    tbl_cm_valid <= 1'b0;
    rp_dec_valid <= 1'b0;
    repeat (6) @(negedge clk);
    for (int index = 0; index < 64; index++) rd(16'(16'h0100 + 4 * index));
  endtask

  // NO_CELL (counter 13): a descriptor freed for a full deferred store on
  // each line, alone, with a receiver NO_CELL drop of its line or of the
  // others in the same cycle, with a receiver drop of another cause, and on
  // every line at once with every receiver dropping NO_CELL
  task automatic drive_drops(bit [2:0] park, bit [2:0] drop, bit [11:0] cause);
    @(negedge clk);
    seq_park_drop <= park;
    rx_drop_valid <= drop;
    rx_drop_cause <= cause;
    @(negedge clk);
    seq_park_drop <= '0;
    rx_drop_valid <= '0;
    rx_drop_cause <= '0;
    repeat ($urandom_range(3)) @(negedge clk);
  endtask

  task automatic test_no_cell();
    localparam bit [3:0] NO_CELL = 4'd11;
    localparam bit [3:0] MSG = 4'd10;
    wr(16'h0200, 0);
    drops_direct = 1;
    for (int line = 0; line < 3; line++) begin
      bit [2:0] one = 3'b001 << line;
      drive_drops(one, '0, '0);
      drive_drops(one, one, {3{NO_CELL}});
      drive_drops(one, ~one, {3{NO_CELL}});
      drive_drops(one, 3'b111, {3{NO_CELL}});
      drive_drops(one, one, {3{MSG}});
      repeat (6) @(negedge clk);
      rd(16'h0100 + 4 * 13);
      rd(16'h0100 + 4 * 12);
    end
    drive_drops(3'b111, 3'b111, {3{NO_CELL}});
    drive_drops(3'b111, '0, '0);
    repeat (6) @(negedge clk);
    rd(16'h0100 + 4 * 13);
    // each line: 5 freed descriptors and 6 receiver drops; then 6 and 3
    if (counters.count[13] != 3 * 11 + 9) begin
      fail($sformatf("NO_CELL model count %0d after the directed drops, expected %0d",
                     counters.count[13], 3 * 11 + 9));
    end
    for (int step = 0; step < 40; step++) begin
      @(negedge clk);
      seq_park_drop <= 3'($urandom());
      rx_drop_valid <= 3'($urandom());
      rx_drop_cause <= {NO_CELL, 4'($urandom_range(11, 10)), NO_CELL};
    end
    @(negedge clk);
    seq_park_drop <= '0;
    rx_drop_valid <= '0;
    repeat (6) @(negedge clk);
    for (int index = 3; index <= 13; index++) rd(16'(16'h0100 + 4 * index));
    drops_direct = 0;
  endtask

  task automatic test_random(int count);
    bit [15:0] addr;
    cnt_noise = 1;
    repeat (count) begin
      case ($urandom_range(
          11
      ))
        0: addr = 16'($urandom());
        1, 2: addr = 16'(16'h0100 + 4 * $urandom_range(63));
        3: addr = 16'(16'h0400 + 4 * $urandom_range(31));
        4: addr = 16'(16'h0800 + 4 * $urandom_range(63));
        5: addr = 16'(16'h1000 + 4 * $urandom_range(191));
        6: addr = 16'(16'h0080 + 4 * $urandom_range(7));
        7: addr = 16'(16'h2000 + 4 * $urandom_range(255));
        8: addr = 16'(16'h0a00 + 4 * $urandom_range(5));
        9: addr = 16'(16'h3000 + 4 * $urandom_range(127));
        default: addr = 16'(4 * $urandom_range(28));
      endcase
      // rearm status moves with the event noise
      if (addr == 16'h0068) continue;
      apb(1'($urandom()), addr, $urandom());
    end
    cnt_noise = 0;
    repeat (6) @(negedge clk);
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
    for (int addr = 16'h0a00; addr < 16'h0a18; addr += 4) rd(16'(addr));
    rd(16'h0408);
    rd(16'h1000);
    rd(16'h2000);
    rd(16'h2ffc);
  endtask

  // software's way through the ring: count, the four fields, then a pop
  task automatic read_event(output event_t entry);
    rd(16'h0a04);
    entry.stamp[31:0] = last_rdata;
    rd(16'h0a08);
    entry.stamp[63:32] = last_rdata;
    rd(16'h0a0c);
    entry.code = last_rdata[7:0];
    rd(16'h0a10);
    entry.data = last_rdata;
    // the access right behind a pop waits for the next entry to load
    apb(1, 16'h0a14, $urandom(), 0, 15, 1'($urandom()));
    if (chained) apb(0, 16'(16'h0a00 + 4 * $urandom_range(4)), 0);
    events_read++;
  endtask

  task automatic ring_count(output int count);
    rd(16'h0a00);
    count = last_rdata;
  endtask

  // drain the ring and compare it with the events offered, in order
  task automatic drain_and_compare(ref event_t offered[$], input bit strict);
    event_t entry;
    event_t want;
    int count;
    ring_count(count);
    while (count != 0) begin
      read_event(entry);
      if (offered.size() == 0) begin
        fail("ring holds more entries than were offered");
        return;
      end
      want = offered.pop_front();
      if (!strict) begin
        while ((entry != want) && (offered.size() != 0)) want = offered.pop_front();
      end
      if (entry != want) begin
        fail($sformatf(
             "ring entry code 0x%02h data 0x%08h time %0d, expected 0x%02h 0x%08h %0d",
             entry.code,
             entry.data,
             entry.stamp,
             want.code,
             want.data,
             want.stamp
             ));
      end
      ring_count(count);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && evt_directed) begin
      for (int port = 0; port < N_EVT_PORT; port++) begin
        if (evt_valid[port]) begin
          offered.push_back('{stamp: ptp_time, code: evt_code[port*8+:8],
                            data: evt_data[port*32+:32]});
        end
      end
    end
  end

  task automatic check_lost(int want, string what);
    rd(16'h01fc);
    if (last_rdata !== 32'(want)) begin
      fail($sformatf("%s: counter 63 reads %0d, expected %0d", what, last_rdata, want));
    end
  endtask

  // every code on its port, one at a time, then read back with its stamp
  task automatic test_evt_codes();
    evt_directed = 1;
    offered.delete();
    for (int port = 0; port < N_EVT_PORT; port++) begin
      for (int alt = 0; alt < 2; alt++) begin
        plan_cycle(9'(1) << port);
        plan_code[$][port*8+:8] = port_code(port, alt[0]);
        plan_idle($urandom_range(3));
      end
    end
    wait_plan();
    drain_and_compare(offered, 1);
    if (offered.size() != 0) fail($sformatf("%0d events never logged", offered.size()));
    check_lost(0, "codes");
  endtask

  // all nine ports in one cycle, alone and in bursts of up to four cycles
  task automatic test_evt_all_ports();
    evt_directed = 1;
    offered.delete();
    plan_cycle('1);
    plan_idle(12);
    for (int burst = 0; burst < 12; burst++) begin
      repeat ($urandom_range(4, 1)) plan_cycle('1);
      plan_idle($urandom_range(40, 30));
    end
    for (int round = 0; round < 40; round++) begin
      plan_cycle(9'($urandom()));
      plan_idle($urandom_range(8));
    end
    wait_plan();
    drain_and_compare(offered, 1);
    if (offered.size() != 0) fail($sformatf("%0d events never logged", offered.size()));
    check_lost(0, "all ports");
  endtask

  // a pop on an empty ring does nothing
  task automatic test_evt_empty_pop();
    int count;
    evt_directed = 1;
    offered.delete();
    repeat (3) wr(16'h0a14, $urandom());
    ring_count(count);
    if (count != 0) fail($sformatf("EVT_COUNT %0d after pops of an empty ring", count));
    for (int addr = 16'h0a04; addr <= 16'h0a10; addr += 4) rd(16'(addr));
    plan_cycle(9'b1 << EVP_GAP);
    wait_plan();
    wr(16'h0a14, 0);
    wr(16'h0a14, 0);
    ring_count(count);
    if (count != 0) fail($sformatf("EVT_COUNT %0d after two pops of one entry", count));
    // an event that arrives while the pop of the last entry completes, at
    // every offset around the pop's own cycle
    for (int offset = 0; offset < 6; offset++) begin
      offered.delete();
      plan_cycle(9'b1 << EVP_EXE);
      wait_plan();
      fork
        wr(16'h0a14, 0);
        begin
          plan_idle(offset);
          plan_cycle(9'b1 << EVP_WD);
        end
      join
      wait_plan();
      ring_count(count);
      if (count != 1) fail($sformatf("EVT_COUNT %0d, expected the one new entry", count));
      void'(offered.pop_front());
      drain_and_compare(offered, 1);
    end
    check_lost(0, "empty pop");
  endtask

  // a full ring drops new events and counts them
  task automatic test_evt_overflow();
    int count;
    int extra;
    evt_directed = 1;
    offered.delete();
    wr(16'h0200, 0);
    extra = $urandom_range(300, 20);
    for (int index = 0; index < EVT_RING + extra; index++) begin
      plan_cycle(9'(1) << $urandom_range(N_EVT_PORT - 1));
      if ($urandom_range(3) == 0) plan_idle(1);
    end
    wait_plan();
    ring_count(count);
    if (count != EVT_RING) fail($sformatf("EVT_COUNT %0d on a full ring", count));
    check_lost(extra, "overflow");
    // room for exactly one more after a pop
    offered = offered[0:EVT_RING-1];
    begin
      event_t entry;
      read_event(entry);
      if (entry != offered.pop_front()) fail("oldest entry of a full ring");
    end
    plan_cycle(9'b1 << EVP_KILL);
    plan_cycle(9'b1 << EVP_REARM);
    wait_plan();
    ring_count(count);
    if (count != EVT_RING) fail($sformatf("EVT_COUNT %0d after a pop and two events", count));
    check_lost(extra + 1, "overflow after one pop");
    drain_and_compare(offered, 1);
    ring_count(count);
    if (count != 0) fail("ring not empty after draining");
  endtask

  // every port at every cycle overruns the capture queue; nothing else is lost
  task automatic test_evt_capture_overrun();
    int count;
    evt_directed = 1;
    offered.delete();
    wr(16'h0200, 0);
    repeat ($urandom_range(40, 12)) plan_cycle('1);
    wait_plan();
    ring_count(count);
    rd(16'h01fc);
    if (last_rdata + count != 32'(offered.size())) begin
      fail($sformatf("%0d logged and %0d lost of %0d offered", count, last_rdata, offered.size()));
    end
    if (last_rdata == 0) fail("no event lost under a capture overrun");
    drain_and_compare(offered, 0);
  endtask

  // random traffic while software reads the ring
  task automatic test_evt_random(int reads);
    event_t entry;
    int count;
    evt_directed = 0;
    evt_noise = 1;
    repeat (reads) begin
      ring_count(count);
      if (count != 0) read_event(entry);
      if ($urandom_range(9) == 0) rd(16'h01fc);
    end
    evt_noise = 0;
    repeat (40) @(negedge clk);
    ring_count(count);
    while (count != 0) begin
      read_event(entry);
      ring_count(count);
    end
    rd(16'h01fc);
    rd(16'h0070);
    for (int index = 56; index < 64; index++) rd(16'(16'h0100 + 4 * index));
  endtask

  // cycle watchdog
  initial begin
    int unsigned limit;
    limit = plusarg_or("max_cycles", 600000);
    repeat (limit) @(posedge clk);
    $fatal(1, "tb_aw_ctrl: watchdog expired after %0d cycles", limit);
  end

  // the reset edge comes before the first clock edge
  initial #(HALF_PERIOD / 2) rst_n = 1'b0;

  initial begin
    map = new(INST_W);
    counters = new();
    events = new();
    foreach (expo_value[c]) expo_value[c] = {$urandom(), $urandom()};
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    case (test_name)
      "regs": begin
        test_init_gate();
        test_map_sweep();
        test_rw_all();
        test_strobes();
        test_irq();
        test_inst_access();
        test_kill_regs();
        test_counters();
        test_random(plusarg_or("transfers", 1500));
        test_reset_mid();
        test_counters();
      end
      "apb": begin
        test_init_gate();
        test_strobes();
        test_kill_room();
        test_pin_room();
        test_limits();
        test_rates();
        test_exposure();
        test_counter_pileup();
        test_random(plusarg_or("transfers", 600));
      end
      "nocell": begin
        bring_up();
        test_no_cell();
      end
      "events": begin
        bring_up();
        test_evt_codes();
        test_evt_all_ports();
        test_evt_empty_pop();
        test_irq_causes();
        test_evt_overflow();
        test_evt_capture_overrun();
        test_evt_random(plusarg_or("reads", 300));
      end
      default: $fatal(1, "tb_aw_ctrl: unknown test %s", test_name);
    endcase
    $display(
        "tb_aw_ctrl: %s: %0d transfers (%0d refused writes), %0d INST_CMD (max %0d wait states)",
        test_name, transfers, refused_writes, inst_cmds, max_inst_waits);
    $display("tb_aw_ctrl: %0d exact counter reads, %0d events read, %0d offered, %0d lost",
             counter_exact, events_read, events.offered, events.lost);
    $display("tb_aw_ctrl: %0d EXPOSURE_LO reads (max %0d wait states), %0d wait states on no room",
             expo_reads, max_expo_waits, room_waits);
    if (errors != 0) $fatal(1, "tb_aw_ctrl: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
