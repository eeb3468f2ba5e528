module aw_ctrl #(
    parameter integer N_INST    = 16384,
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire pready,
    output wire [31:0] prdata,
    output wire pslverr,
    output wire irq,
    input wire pb_init_done,
    input wire seq_init_done,
    input wire tbl_init_done,
    input wire kc_init_done,
    output wire sys_ready,
    output wire [3071:0] cfg_map_group,
    output wire [1535:0] cfg_map_port,
    output wire [95:0] cfg_map_en,
    output wire [31:0] cfg_line_timeout,
    output wire [31:0] cfg_gap_timer,
    output wire [31:0] cfg_retry_timer,
    output wire [127:0] cfg_class_band,
    output wire [255:0] cfg_class_max_qty,
    output wire [255:0] cfg_class_thresh,
    output wire [383:0] cfg_sess_client,
    output wire [63:0] cfg_sess_en,
    output wire [3:0] cfg_pin_scope,
    output wire [31:0] cfg_pin_target,
    output wire ctl_tbl_req_valid,
    input wire tbl_ctl_req_ready,
    output wire [1:0] ctl_tbl_cmd,
    output wire [$clog2(N_INST)-1:0] ctl_tbl_addr,
    output wire [4:0] ctl_tbl_chan,
    output wire [2:0] ctl_tbl_class,
    input wire tbl_ctl_rsp_valid,
    input wire [159:0] tbl_ctl_rdata,
    output wire ctl_kill_valid,
    output wire [1:0] ctl_kill_scope,
    output wire [15:0] ctl_kill_target,
    output wire ctl_rearm_valid,
    output wire [1:0] ctl_rearm_scope,
    output wire [15:0] ctl_rearm_target,
    output wire ctl_apb_write,
    output wire ctl_kq_req,
    output wire [$clog2(N_INST)-1:0] ctl_kq_inst,
    input wire kc_kq_valid,
    input wire kc_kq_hit,
    input wire kc_kill_global,
    input wire [63:0] kc_kill_client,
    input wire [31:0] kc_kill_chan,
    input wire kc_kill_evt,
    input wire kc_rearm_ok,
    input wire kc_rearm_refused,
    input wire kc_kill_room,
    input wire [2:0] seq_line_up,
    input wire seq_line_down_evt,
    input wire seq_line_up_evt,
    input wire seq_resync_evt,
    input wire [4:0] seq_resync_chan,
    input wire [$clog2(BUF_CELLS):0] pb_used_cells,
    input wire [2:0] rx_drop_valid,
    input wire [11:0] rx_drop_cause,
    input wire [2:0] rx_frame,
    input wire seq_ev_valid,
    input wire [2:0] seq_ev_code,
    input wire [1:0] seq_ev_line,
    input wire tbl_cm_valid,
    input wire tbl_cm_unknown,
    input wire [2:0] tbl_cm_op,
    input wire tbl_cm_last,
    input wire rp_dec_valid,
    input wire rp_dec_accept,
    input wire [7:0] rp_dec_reason
);

  `include "aw_defs.vh"
  `include "aw_regs.vh"

  localparam integer INST_W = $clog2(N_INST);
  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer WATERMARK_CELLS = BUF_CELLS - BUF_CELLS / 8;

  // apb transfer states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DECODE = 3'd1;
  localparam [2:0] ST_HOLD = 3'd2;
  localparam [2:0] ST_TBL_REQ = 3'd3;
  localparam [2:0] ST_TBL_RSP = 3'd4;
  localparam [2:0] ST_KQ = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;
  localparam [2:0] ST_READ = 3'd7;

  integer w;

  // apb slave
  reg [2:0] state_q;
  reg [15:0] addr_q;
  reg write_q;
  reg [31:0] wdata_q;
  reg pready_q;
  reg [31:0] prdata_q;
  reg pslverr_q;
  wire complete;
  wire reg_wr;
  wire gated;
  wire wdata_cmd_ok;

  // read mux
  reg [31:0] own_rdata;
  reg own_hit;
  wire [31:0] cfg_rdata;
  wire cfg_hit;
  wire [31:0] cnt_rdata;
  wire cnt_hit;
  wire rd_hit;

  // read groups registered ahead of the final mux
  reg [31:0] own_rdata_s1;
  reg own_hit_s1;
  reg [31:0] cfg_rdata_s1;
  reg cfg_hit_s1;
  reg [31:0] cnt_rdata_s1;
  reg cnt_hit_s1;
  wire [31:0] rd_data_s1;
  wire rd_hit_s1;

  // status and interrupt
  reg sys_ready_q;
  reg watermark_q;
  reg [AW_N_IRQ-1:0] irq_status_q;
  reg [AW_N_IRQ-1:0] irq_enable_q;
  reg irq_q;
  wire [AW_N_IRQ-1:0] irq_set;
  wire [AW_N_IRQ-1:0] irq_clear;

  // kill and rearm
  reg kill_valid_q;
  reg rearm_valid_q;
  reg [AW_SCOPE_W-1:0] cmd_scope_q;
  reg [AW_KILL_TARGET_W-1:0] cmd_target_q;
  reg apb_write_q;
  reg [INST_W-1:0] kill_sel_q;
  reg kq_req_q;
  reg [1:0] rearm_status_q;

  // instrument table access
  reg [INST_W-1:0] inst_addr_q;
  reg [AW_CHAN_W-1:0] inst_chan_q;
  reg [AW_CLASS_W-1:0] inst_class_q;
  reg [31:0] inst_data_q[0:AW_INST_DATA_WORDS-1];
  reg tbl_req_q;
  reg [1:0] tbl_cmd_q;

  // accesses that reach a ram, a kill or a rearm wait for sys_ready, so
  // nothing written during init can be erased by the init pass.
  assign gated = (addr_q == AW_REG_KILL_CMD) || (addr_q == AW_REG_REARM) ||
      (addr_q == AW_REG_KILL_INST) || (addr_q == AW_REG_INST_CMD);
  assign wdata_cmd_ok = (wdata_q[1:0] != 2'd0) && (wdata_q[31:2] == 30'd0);

  assign complete = (state_q == ST_DONE) && psel && penable;
  assign reg_wr = complete && write_q;

  // apb transfer sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      addr_q    <= 16'd0;
      write_q   <= 1'b0;
      wdata_q   <= 32'd0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      tbl_req_q <= 1'b0;
      tbl_cmd_q <= 2'd0;
      kq_req_q  <= 1'b0;
    end else begin
      if (state_q == ST_IDLE) begin
        addr_q  <= paddr;
        write_q <= pwrite;
        wdata_q <= pwdata;
      end
      kq_req_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (psel) begin
            state_q <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          if (gated) begin
            state_q <= ST_HOLD;
          end else if (write_q) begin
            pready_q  <= 1'b1;
            pslverr_q <= !rd_hit;
            state_q   <= ST_DONE;
          end else begin
            state_q <= ST_READ;
          end
        end
        ST_READ: begin
          pready_q  <= 1'b1;
          pslverr_q <= !rd_hit_s1;
          state_q   <= ST_DONE;
        end
        ST_HOLD: begin
          if (sys_ready_q && !(write_q && (addr_q == AW_REG_KILL_CMD) && !kc_kill_room)) begin
            if (write_q && (addr_q == AW_REG_INST_CMD) && wdata_cmd_ok) begin
              tbl_req_q <= 1'b1;
              tbl_cmd_q <= wdata_q[1:0];
              state_q   <= ST_TBL_REQ;
            end else if (!write_q && (addr_q == AW_REG_KILL_INST)) begin
              kq_req_q <= 1'b1;
              state_q  <= ST_KQ;
            end else begin
              pready_q <= 1'b1;
              state_q  <= ST_DONE;
            end
          end
        end
        ST_TBL_REQ: begin
          if (tbl_ctl_req_ready) begin
            tbl_req_q <= 1'b0;
            state_q   <= ST_TBL_RSP;
          end
        end
        ST_TBL_RSP: begin
          if (tbl_ctl_rsp_valid) begin
            pready_q <= 1'b1;
            state_q  <= ST_DONE;
          end
        end
        ST_KQ: begin
          if (kc_kq_valid) begin
            pready_q <= 1'b1;
            state_q  <= ST_DONE;
          end
        end
        default: begin
          if (complete) begin
            pready_q  <= 1'b0;
            pslverr_q <= 1'b0;
            state_q   <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= 32'd0;
    end else if (state_q == ST_READ) begin
      prdata_q <= rd_data_s1;
    end else if ((state_q == ST_KQ) && kc_kq_valid && !write_q) begin
      prdata_q <= {31'd0, kc_kq_hit};
    end else if (complete) begin
      prdata_q <= 32'd0;
    end
  end

  // status, interrupt and ready
  assign irq_set = {seq_line_down_evt, seq_resync_evt, kc_kill_evt};
  assign irq_clear = (reg_wr && (addr_q == AW_REG_IRQ_STATUS)) ? wdata_q[AW_N_IRQ-1:0] :
      {AW_N_IRQ{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_ready_q <= 1'b0;
      watermark_q <= 1'b0;
      irq_status_q <= {AW_N_IRQ{1'b0}};
      irq_enable_q <= {AW_N_IRQ{1'b0}};
      irq_q <= 1'b0;
    end else begin
      sys_ready_q  <= pb_init_done && seq_init_done && tbl_init_done && kc_init_done;
      watermark_q  <= (pb_used_cells >= WATERMARK_CELLS[CELL_W:0]);
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (reg_wr && (addr_q == AW_REG_IRQ_ENABLE)) begin
        irq_enable_q <= wdata_q[AW_N_IRQ-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // kill, rearm and the kill map query
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_valid_q <= 1'b0;
      rearm_valid_q <= 1'b0;
      apb_write_q <= 1'b0;
      cmd_scope_q <= AW_SCOPE_GLOBAL;
      cmd_target_q <= {AW_KILL_TARGET_W{1'b0}};
      kill_sel_q <= {INST_W{1'b0}};
      rearm_status_q <= 2'b00;
    end else begin
      kill_valid_q  <= reg_wr && (addr_q == AW_REG_KILL_CMD);
      rearm_valid_q <= reg_wr && (addr_q == AW_REG_REARM);
      apb_write_q   <= reg_wr;
      if (reg_wr && ((addr_q == AW_REG_KILL_CMD) || (addr_q == AW_REG_REARM))) begin
        cmd_scope_q  <= wdata_q[AW_KILL_SCOPE_LSB+:AW_SCOPE_W];
        cmd_target_q <= wdata_q[AW_KILL_TARGET_LSB+:AW_KILL_TARGET_W];
      end
      if (reg_wr && (addr_q == AW_REG_KILL_INST_SEL)) begin
        kill_sel_q <= wdata_q[INST_W-1:0];
      end
      if (kc_rearm_ok) begin
        rearm_status_q <= 2'b10;
      end else if (kc_rearm_refused) begin
        rearm_status_q <= 2'b01;
      end
    end
  end

  // instrument table access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inst_addr_q  <= {INST_W{1'b0}};
      inst_chan_q  <= {AW_CHAN_W{1'b0}};
      inst_class_q <= {AW_CLASS_W{1'b0}};
      for (w = 0; w < AW_INST_DATA_WORDS; w = w + 1) begin
        inst_data_q[w] <= 32'd0;
      end
    end else begin
      if (reg_wr && (addr_q == AW_REG_INST_ADDR)) begin
        inst_addr_q <= wdata_q[INST_W-1:0];
      end
      if (reg_wr && (addr_q == AW_REG_INST_CFG)) begin
        inst_chan_q  <= wdata_q[AW_INST_CFG_CHAN_LSB+:AW_CHAN_W];
        inst_class_q <= wdata_q[AW_INST_CFG_CLASS_LSB+:AW_CLASS_W];
      end
      if ((state_q == ST_TBL_RSP) && tbl_ctl_rsp_valid && (tbl_cmd_q == AW_TBL_CMD_READ)) begin
        for (w = 0; w < AW_INST_DATA_WORDS; w = w + 1) begin
          inst_data_q[w] <= tbl_ctl_rdata[w*32+:32];
        end
      end
    end
  end

  // own registers
  always @(*) begin
    own_rdata = 32'd0;
    own_hit   = 1'b1;
    case (addr_q)
      AW_REG_ID: own_rdata = AW_ID_VALUE;
      AW_REG_VERSION: own_rdata = AW_VERSION_VALUE;
      AW_REG_STATUS: begin
        own_rdata[AW_STATUS_INIT_DONE] = sys_ready_q;
        own_rdata[AW_STATUS_KILL_GLOBAL] = kc_kill_global;
        own_rdata[AW_STATUS_WATERMARK] = watermark_q;
        own_rdata[AW_STATUS_LINE_UP_LSB+:AW_N_LINE] = seq_line_up;
      end
      AW_REG_PARAMS: begin
        own_rdata[AW_PARAMS_INST_LOG2_LSB+:8]  = INST_W[7:0];
        own_rdata[AW_PARAMS_CELLS_LOG2_LSB+:8] = CELL_W[7:0];
      end
      AW_REG_IRQ_STATUS: own_rdata[AW_N_IRQ-1:0] = irq_status_q;
      AW_REG_IRQ_ENABLE: own_rdata[AW_N_IRQ-1:0] = irq_enable_q;
      AW_REG_BUF_USED: own_rdata[CELL_W:0] = pb_used_cells;
      AW_REG_KILL_CMD: own_rdata = 32'd0;
      AW_REG_REARM: own_rdata = 32'd0;
      AW_REG_KILL_GLOBAL: own_rdata[0] = kc_kill_global;
      AW_REG_KILL_CLIENT_LO: own_rdata = kc_kill_client[31:0];
      AW_REG_KILL_CLIENT_HI: own_rdata = kc_kill_client[63:32];
      AW_REG_KILL_CHAN: own_rdata = kc_kill_chan;
      AW_REG_KILL_INST_SEL: own_rdata[INST_W-1:0] = kill_sel_q;
      AW_REG_KILL_INST: own_rdata = 32'd0;
      AW_REG_REARM_STATUS: own_rdata[1:0] = rearm_status_q;
      AW_REG_INST_ADDR: own_rdata[INST_W-1:0] = inst_addr_q;
      AW_REG_INST_DATA0: own_rdata = inst_data_q[0];
      AW_REG_INST_DATA0 + 16'd4: own_rdata = inst_data_q[1];
      AW_REG_INST_DATA0 + 16'd8: own_rdata = inst_data_q[2];
      AW_REG_INST_DATA0 + 16'd12: own_rdata = inst_data_q[3];
      AW_REG_INST_DATA4: own_rdata = inst_data_q[4];
      AW_REG_INST_CFG: begin
        own_rdata[AW_INST_CFG_CHAN_LSB+:AW_CHAN_W]   = inst_chan_q;
        own_rdata[AW_INST_CFG_CLASS_LSB+:AW_CLASS_W] = inst_class_q;
      end
      AW_REG_INST_CMD: own_rdata = 32'd0;
      default: own_hit = 1'b0;
    endcase
  end

  assign rd_hit = own_hit || cfg_hit || cnt_hit;

  // reads take one more cycle: each group's word is registered in the decode
  // cycle and the groups are merged into prdata in the next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_rdata_s1 <= 32'd0;
      own_hit_s1   <= 1'b0;
      cfg_rdata_s1 <= 32'd0;
      cfg_hit_s1   <= 1'b0;
      cnt_rdata_s1 <= 32'd0;
      cnt_hit_s1   <= 1'b0;
    end else if ((state_q == ST_DECODE) && !write_q) begin
      own_rdata_s1 <= own_rdata;
      own_hit_s1   <= own_hit;
      cfg_rdata_s1 <= cfg_rdata;
      cfg_hit_s1   <= cfg_hit;
      cnt_rdata_s1 <= cnt_rdata;
      cnt_hit_s1   <= cnt_hit;
    end
  end

  assign rd_data_s1 = own_hit_s1 ? own_rdata_s1 : (cfg_hit_s1 ? cfg_rdata_s1 :
      (cnt_hit_s1 ? cnt_rdata_s1 : 32'd0));
  assign rd_hit_s1 = own_hit_s1 || cfg_hit_s1 || cnt_hit_s1;

  // configuration registers
  aw_ctrl_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_addr         (addr_q),
      .reg_wr           (reg_wr),
      .reg_wdata        (wdata_q),
      .reg_rdata        (cfg_rdata),
      .reg_hit          (cfg_hit),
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
      .cfg_pin_target   (cfg_pin_target)
  );

  // counters
  aw_ctrl_cnt u_cnt (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_addr         (addr_q),
      .reg_wr           (reg_wr),
      .reg_rdata        (cnt_rdata),
      .reg_hit          (cnt_hit),
      .rx_frame         (rx_frame),
      .rx_drop_valid    (rx_drop_valid),
      .rx_drop_cause    (rx_drop_cause),
      .seq_ev_valid     (seq_ev_valid),
      .seq_ev_code      (seq_ev_code),
      .seq_ev_line      (seq_ev_line),
      .tbl_cm_valid     (tbl_cm_valid),
      .tbl_cm_unknown   (tbl_cm_unknown),
      .tbl_cm_op        (tbl_cm_op),
      .tbl_cm_last      (tbl_cm_last),
      .rp_dec_valid     (rp_dec_valid),
      .rp_dec_accept    (rp_dec_accept),
      .rp_dec_reason    (rp_dec_reason),
      .kc_kill_evt      (kc_kill_evt),
      .kc_rearm_ok      (kc_rearm_ok),
      .kc_rearm_refused (kc_rearm_refused),
      .seq_resync_evt   (seq_resync_evt),
      .seq_line_down_evt(seq_line_down_evt)
  );

  // outputs
  assign pready = pready_q;
  assign prdata = prdata_q;
  assign pslverr = pslverr_q;
  assign irq = irq_q;
  assign sys_ready = sys_ready_q;
  assign ctl_tbl_req_valid = tbl_req_q;
  assign ctl_tbl_cmd = tbl_cmd_q;
  assign ctl_tbl_addr = inst_addr_q;
  assign ctl_tbl_chan = inst_chan_q;
  assign ctl_tbl_class = inst_class_q;
  assign ctl_kill_valid = kill_valid_q;
  assign ctl_kill_scope = cmd_scope_q;
  assign ctl_kill_target = cmd_target_q;
  assign ctl_rearm_valid = rearm_valid_q;
  assign ctl_rearm_scope = cmd_scope_q;
  assign ctl_rearm_target = cmd_target_q;
  assign ctl_apb_write = apb_write_q;
  assign ctl_kq_req = kq_req_q;
  assign ctl_kq_inst = kill_sel_q;

endmodule
