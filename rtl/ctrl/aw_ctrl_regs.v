module aw_ctrl_regs #(
    parameter integer N_INST    = 16384,
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire [15:0] reg_addr,
    input wire reg_wr,
    input wire [31:0] reg_wdata,
    output reg [31:0] reg_rdata,
    output reg reg_hit,
    input wire pb_init_done,
    input wire seq_init_done,
    input wire tbl_init_done,
    input wire kc_init_done,
    output wire sys_ready,
    output wire irq,
    input wire [8:0] evt_valid,
    input wire evt_line_down,
    input wire [2:0] seq_line_up,
    input wire [$clog2(BUF_CELLS):0] pb_used_cells,
    input wire kc_kill_global,
    input wire [63:0] kc_kill_client,
    input wire [31:0] kc_kill_chan,
    output wire ctl_kill_valid,
    output wire [1:0] ctl_kill_scope,
    output wire [15:0] ctl_kill_target,
    output wire ctl_rearm_valid,
    output wire [1:0] ctl_rearm_scope,
    output wire [15:0] ctl_rearm_target,
    output wire ctl_apb_write,
    output wire [$clog2(N_INST)-1:0] ctl_kq_inst,
    output wire [$clog2(N_INST)-1:0] ctl_tbl_addr,
    output wire [4:0] ctl_tbl_chan,
    output wire [2:0] ctl_tbl_class,
    input wire tbl_read_done,
    input wire [159:0] tbl_ctl_rdata,
    input wire expo_done,
    input wire [31:0] expo_value_hi
);

  `include "aw_defs.vh"
  `include "aw_regs.vh"

  localparam integer INST_W = $clog2(N_INST);
  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer WATERMARK_CELLS = BUF_CELLS - BUF_CELLS / 8;

  integer w;

  // status and interrupt
  reg sys_ready_q;
  reg watermark_q;
  reg [AW_N_IRQ-1:0] irq_status_q;
  reg [AW_N_IRQ-1:0] irq_enable_q;
  reg irq_q;
  wire [AW_N_IRQ-1:0] irq_set;
  wire [AW_N_IRQ-1:0] irq_clear;

  // exposure readback
  wire in_expo;
  wire expo_lo;
  reg [31:0] expo_hi_q;

  // kill and rearm
  reg kill_valid_q;
  reg rearm_valid_q;
  reg [AW_SCOPE_W-1:0] cmd_scope_q;
  reg [AW_KILL_TARGET_W-1:0] cmd_target_q;
  reg apb_write_q;
  reg [INST_W-1:0] kill_sel_q;
  reg [1:0] rearm_status_q;

  // instrument table access
  reg [INST_W-1:0] inst_addr_q;
  reg [AW_CHAN_W-1:0] inst_chan_q;
  reg [AW_CLASS_W-1:0] inst_class_q;
  reg [31:0] inst_data_q[0:AW_REG_INST_DATA_COUNT-1];

  // status and interrupt
  assign irq_set = {evt_line_down, evt_valid[AW_EVP_RESYNC], evt_valid[AW_EVP_KILL]};
  assign irq_clear = (reg_wr && (reg_addr == AW_REG_IRQ_STATUS)) ?
      reg_wdata[AW_N_IRQ-1:0] : {AW_N_IRQ{1'b0}};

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
      if (reg_wr && (reg_addr == AW_REG_IRQ_ENABLE)) begin
        irq_enable_q <= reg_wdata[AW_N_IRQ-1:0];
      end
      irq_q <= sys_ready_q && |(irq_status_q & irq_enable_q);
    end
  end

  // exposure capture for EXPOSURE_HI
  assign in_expo = (reg_addr[15:9] == AW_REG_EXPOSURE_LO[15:9]) && (reg_addr[1:0] == 2'b00);
  assign expo_lo = in_expo && (reg_addr[2] == AW_REG_EXPOSURE_LO[2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expo_hi_q <= 32'd0;
    end else if (expo_done) begin
      expo_hi_q <= expo_value_hi;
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
      kill_valid_q  <= reg_wr && (reg_addr == AW_REG_KILL_CMD);
      rearm_valid_q <= reg_wr && (reg_addr == AW_REG_REARM);
      apb_write_q   <= reg_wr;
      if (reg_wr && ((reg_addr == AW_REG_KILL_CMD) || (reg_addr == AW_REG_REARM))) begin
        cmd_scope_q  <= reg_wdata[AW_KILL_CMD_SCOPE_LSB+:AW_SCOPE_W];
        cmd_target_q <= reg_wdata[AW_KILL_CMD_TARGET_LSB+:AW_KILL_TARGET_W];
      end
      if (reg_wr && (reg_addr == AW_REG_KILL_INST_SEL)) begin
        kill_sel_q <= reg_wdata[INST_W-1:0];
      end
      if (evt_valid[AW_EVP_REARM]) begin
        rearm_status_q <= 2'b10;
      end else if (evt_valid[AW_EVP_REARM_REFUSED]) begin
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
      for (w = 0; w < AW_REG_INST_DATA_COUNT; w = w + 1) begin
        inst_data_q[w] <= 32'd0;
      end
    end else begin
      if (reg_wr && (reg_addr == AW_REG_INST_ADDR)) begin
        inst_addr_q <= reg_wdata[INST_W-1:0];
      end
      if (reg_wr && (reg_addr == AW_REG_INST_CFG)) begin
        inst_chan_q  <= reg_wdata[AW_INST_CFG_CHAN_LSB+:AW_CHAN_W];
        inst_class_q <= reg_wdata[AW_INST_CFG_CLASS_LSB+:AW_CLASS_W];
      end
      if (tbl_read_done) begin
        for (w = 0; w < AW_REG_INST_DATA_COUNT; w = w + 1) begin
          inst_data_q[w] <= tbl_ctl_rdata[w*32+:32];
        end
      end
    end
  end

  // read mux
  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit   = 1'b1;
    case (reg_addr)
      AW_REG_ID: reg_rdata = AW_ID_RESET;
      AW_REG_VERSION: reg_rdata = AW_VERSION_RESET;
      AW_REG_STATUS: begin
        reg_rdata[AW_STATUS_INIT_DONE] = sys_ready_q;
        reg_rdata[AW_STATUS_KILL_GLOBAL] = kc_kill_global;
        reg_rdata[AW_STATUS_WATERMARK] = watermark_q;
        reg_rdata[AW_STATUS_LINE_UP_LSB+:AW_N_LINE] = seq_line_up;
      end
      AW_REG_PARAMS: begin
        reg_rdata[AW_PARAMS_INST_LOG2_LSB+:8]  = INST_W[7:0];
        reg_rdata[AW_PARAMS_CELLS_LOG2_LSB+:8] = CELL_W[7:0];
      end
      AW_REG_IRQ_STATUS: reg_rdata[AW_N_IRQ-1:0] = irq_status_q;
      AW_REG_IRQ_ENABLE: reg_rdata[AW_N_IRQ-1:0] = irq_enable_q;
      AW_REG_BUF_USED: reg_rdata[CELL_W:0] = pb_used_cells;
      AW_REG_KILL_CMD: reg_rdata = 32'd0;
      AW_REG_REARM: reg_rdata = 32'd0;
      AW_REG_KILL_GLOBAL: reg_rdata[0] = kc_kill_global;
      AW_REG_KILL_CLIENT_LO: reg_rdata = kc_kill_client[31:0];
      AW_REG_KILL_CLIENT_HI: reg_rdata = kc_kill_client[63:32];
      AW_REG_KILL_CHAN: reg_rdata = kc_kill_chan;
      AW_REG_KILL_INST_SEL: reg_rdata[INST_W-1:0] = kill_sel_q;
      AW_REG_KILL_INST: reg_rdata = 32'd0;
      AW_REG_REARM_STATUS: reg_rdata[1:0] = rearm_status_q;
      AW_REG_INST_ADDR: reg_rdata[INST_W-1:0] = inst_addr_q;
      AW_REG_INST_DATA: reg_rdata = inst_data_q[0];
      AW_REG_INST_DATA + 16'd4: reg_rdata = inst_data_q[1];
      AW_REG_INST_DATA + 16'd8: reg_rdata = inst_data_q[2];
      AW_REG_INST_DATA + 16'd12: reg_rdata = inst_data_q[3];
      AW_REG_INST_DATA + 16'd16: reg_rdata = inst_data_q[4];
      AW_REG_INST_CFG: begin
        reg_rdata[AW_INST_CFG_CHAN_LSB+:AW_CHAN_W]   = inst_chan_q;
        reg_rdata[AW_INST_CFG_CLASS_LSB+:AW_CLASS_W] = inst_class_q;
      end
      AW_REG_INST_CMD: reg_rdata = 32'd0;
      default: begin
        if (in_expo) begin
          reg_rdata = expo_lo ? 32'd0 : expo_hi_q;
        end else begin
          reg_hit = 1'b0;
        end
      end
    endcase
  end

  // outputs
  assign sys_ready = sys_ready_q;
  assign irq = irq_q;
  assign ctl_kill_valid = kill_valid_q;
  assign ctl_kill_scope = cmd_scope_q;
  assign ctl_kill_target = cmd_target_q;
  assign ctl_rearm_valid = rearm_valid_q;
  assign ctl_rearm_scope = cmd_scope_q;
  assign ctl_rearm_target = cmd_target_q;
  assign ctl_apb_write = apb_write_q;
  assign ctl_kq_inst = kill_sel_q;
  assign ctl_tbl_addr = inst_addr_q;
  assign ctl_tbl_chan = inst_chan_q;
  assign ctl_tbl_class = inst_class_q;

  // no register here uses the upper write bits
  wire unused_wdata;
  assign unused_wdata = &{1'b0, reg_wdata[31:AW_KILL_CMD_SCOPE_LSB+AW_SCOPE_W]};

endmodule
