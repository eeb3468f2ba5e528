module aw_ctrl_cfg (
    input wire clk,
    input wire rst_n,
    input wire [15:0] reg_addr,
    input wire reg_wr,
    input wire [31:0] reg_wdata,
    output reg [31:0] reg_rdata,
    output reg reg_hit,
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
    output wire cfg_kill_auto,
    output wire [47:0] cfg_rtx_dst_mac,
    output wire [47:0] cfg_rtx_src_mac,
    output wire [31:0] cfg_rtx_src_ip,
    output wire [31:0] cfg_rtx_dst_ip,
    output wire [15:0] cfg_rtx_src_port,
    output wire [15:0] cfg_rtx_dst_port
);

  `include "aw_defs.vh"
  `include "aw_regs.vh"

  localparam integer N_MAP = AW_N_LINE * AW_N_CHAN;
  localparam integer MAP_IDX_W = 7;
  localparam integer MAC_HI_W = AW_RTX_MAC_HI_W;
  localparam [3:0] CLASS_BAND_OFS = AW_REG_CLASS_BAND[3:0];
  localparam [3:0] MAX_QTY_OFS = AW_REG_MAX_QTY[3:0];
  localparam [3:0] CLASS_THRESH_OFS = AW_REG_CLASS_THRESH[3:0];
  localparam [2:0] MAP_GROUP_OFS = AW_REG_MAP_GROUP[2:0];
  localparam [2:0] MAP_PORT_OFS = AW_REG_MAP_PORT[2:0];

  integer k;

  // registers
  reg [31:0] line_timeout_q;
  reg [31:0] gap_timer_q;
  reg [31:0] retry_timer_q;
  reg [AW_SCOPE_W-1:0] pin_scope_q[0:1];
  reg [AW_KILL_TARGET_W-1:0] pin_target_q[0:1];
  reg [AW_BAND_W-1:0] band_q[0:AW_N_CLASS-1];
  reg [AW_QTY_W-1:0] max_qty_q[0:AW_N_CLASS-1];
  reg [31:0] thresh_q[0:AW_N_CLASS-1];
  reg [31:0] thresh_out_q[0:AW_N_CLASS-1];
  reg [AW_CLIENT_W-1:0] sess_client_q[0:AW_N_SESS-1];
  reg [AW_N_SESS-1:0] sess_en_q;
  reg [31:0] map_group_q[0:N_MAP-1];
  reg [15:0] map_port_q[0:N_MAP-1];
  reg [N_MAP-1:0] map_en_q;
  reg kill_auto_q;
  reg [47:0] rtx_dst_mac_q;
  reg [47:0] rtx_src_mac_q;
  reg [31:0] rtx_src_ip_q;
  reg [31:0] rtx_dst_ip_q;
  reg [15:0] rtx_src_port_q;
  reg [15:0] rtx_dst_port_q;

  // address decode
  wire in_class;
  wire in_sess;
  wire in_map;
  wire [AW_CLASS_W-1:0] class_idx;
  wire [3:0] class_ofs;
  wire [AW_SESS_W-1:0] sess_idx;
  wire [1:0] map_line;
  wire [AW_CHAN_W-1:0] map_chan;
  wire [MAP_IDX_W-1:0] map_idx;
  wire [2:0] map_ofs;
  wire [31:0] thresh_clamped;
  reg [31:0] map_rd_group;
  reg [15:0] map_rd_port;
  reg map_rd_en;

  assign in_class = (reg_addr[15:7] == AW_REG_CLASS_BAND[15:7]);
  assign class_idx = reg_addr[6:4];
  assign class_ofs = reg_addr[3:0];
  assign in_sess = (reg_addr[15:8] == AW_REG_SESS_MAP[15:8]) && (reg_addr[1:0] == 2'b00);
  assign sess_idx = reg_addr[7:2];
  assign in_map = (reg_addr[15:10] == AW_REG_MAP_GROUP[15:10]) && (reg_addr[9:8] != 2'd3) &&
      ((reg_addr[2:0] == MAP_GROUP_OFS) || (reg_addr[2:0] == MAP_PORT_OFS));
  assign map_line = reg_addr[9:8];
  assign map_chan = reg_addr[7:3];
  assign map_ofs = reg_addr[2:0];
  assign map_idx = {map_line, map_chan};
  assign thresh_clamped = (reg_wdata < AW_STALE_MIN_NS) ? AW_STALE_MIN_NS : reg_wdata;

  // timers and pin maps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_timeout_q <= AW_LINE_TIMEOUT_RESET;
      gap_timer_q <= AW_GAP_TIMER_RESET;
      retry_timer_q <= AW_RETRY_TIMER_RESET;
      kill_auto_q <= 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        pin_scope_q[k]  <= AW_SCOPE_GLOBAL;
        pin_target_q[k] <= {AW_KILL_TARGET_W{1'b0}};
      end
    end else if (reg_wr) begin
      case (reg_addr)
        AW_REG_LINE_TIMEOUT: line_timeout_q <= reg_wdata;
        AW_REG_GAP_TIMER: gap_timer_q <= reg_wdata;
        AW_REG_RETRY_TIMER: retry_timer_q <= reg_wdata;
        AW_REG_PIN0_MAP: begin
          pin_scope_q[0]  <= reg_wdata[AW_KILL_CMD_SCOPE_LSB+:AW_SCOPE_W];
          pin_target_q[0] <= reg_wdata[AW_KILL_CMD_TARGET_LSB+:AW_KILL_TARGET_W];
        end
        AW_REG_PIN1_MAP: begin
          pin_scope_q[1]  <= reg_wdata[AW_KILL_CMD_SCOPE_LSB+:AW_SCOPE_W];
          pin_target_q[1] <= reg_wdata[AW_KILL_CMD_TARGET_LSB+:AW_KILL_TARGET_W];
        end
        AW_REG_KILL_AUTO: kill_auto_q <= reg_wdata[AW_KILL_AUTO_LINES_DOWN];
        default: ;
      endcase
    end
  end

  // retransmission request addresses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_dst_mac_q  <= 48'd0;
      rtx_src_mac_q  <= 48'd0;
      rtx_src_ip_q   <= 32'd0;
      rtx_dst_ip_q   <= 32'd0;
      rtx_src_port_q <= 16'd0;
      rtx_dst_port_q <= 16'd0;
    end else if (reg_wr) begin
      case (reg_addr)
        AW_REG_RTX_DST_MAC_LO: rtx_dst_mac_q[31:0] <= reg_wdata;
        AW_REG_RTX_DST_MAC_HI: rtx_dst_mac_q[47:32] <= reg_wdata[AW_RTX_MAC_HI_LSB+:MAC_HI_W];
        AW_REG_RTX_SRC_MAC_LO: rtx_src_mac_q[31:0] <= reg_wdata;
        AW_REG_RTX_SRC_MAC_HI: rtx_src_mac_q[47:32] <= reg_wdata[AW_RTX_MAC_HI_LSB+:MAC_HI_W];
        AW_REG_RTX_SRC_IP: rtx_src_ip_q <= reg_wdata;
        AW_REG_RTX_DST_IP: rtx_dst_ip_q <= reg_wdata;
        AW_REG_RTX_PORTS: begin
          rtx_src_port_q <= reg_wdata[AW_RTX_SRC_PORT_LSB+:AW_RTX_SRC_PORT_W];
          rtx_dst_port_q <= reg_wdata[AW_RTX_DST_PORT_LSB+:AW_RTX_DST_PORT_W];
        end
        default: ;
      endcase
    end
  end

  // class parameters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < AW_N_CLASS; k = k + 1) begin
        band_q[k] <= {AW_BAND_W{1'b0}};
        max_qty_q[k] <= {AW_QTY_W{1'b0}};
        thresh_q[k] <= AW_CLASS_THRESH_RESET;
        thresh_out_q[k] <= AW_CLASS_THRESH_RESET;
      end
    end else if (reg_wr && in_class) begin
      case (class_ofs)
        CLASS_BAND_OFS: band_q[class_idx] <= reg_wdata[AW_BAND_W-1:0];
        MAX_QTY_OFS: max_qty_q[class_idx] <= reg_wdata;
        CLASS_THRESH_OFS: begin
          thresh_q[class_idx] <= reg_wdata;
          thresh_out_q[class_idx] <= thresh_clamped;
        end
        default: ;
      endcase
    end
  end

  // session map
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_en_q <= {AW_N_SESS{1'b0}};
      for (k = 0; k < AW_N_SESS; k = k + 1) begin
        sess_client_q[k] <= {AW_CLIENT_W{1'b0}};
      end
    end else if (reg_wr && in_sess) begin
      sess_en_q[sess_idx] <= reg_wdata[AW_SESS_MAP_ENABLE];
      sess_client_q[sess_idx] <= reg_wdata[AW_SESS_MAP_CLIENT_LSB+:AW_CLIENT_W];
    end
  end

  // line channel maps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_en_q <= {N_MAP{1'b0}};
      for (k = 0; k < N_MAP; k = k + 1) begin
        map_group_q[k] <= 32'd0;
        map_port_q[k]  <= 16'd0;
      end
    end else if (reg_wr && in_map) begin
      if (map_ofs == MAP_GROUP_OFS) begin
        map_group_q[map_idx] <= reg_wdata;
      end else begin
        map_port_q[map_idx] <= reg_wdata[AW_MAP_PORT_NUMBER_LSB+:16];
        map_en_q[map_idx]   <= reg_wdata[AW_MAP_PORT_ENABLE];
      end
    end
  end

  // read mux, one case per line so every index stays in range
  always @(*) begin
    case (map_line)
      2'd0: begin
        map_rd_group = map_group_q[{2'd0, map_chan}];
        map_rd_port  = map_port_q[{2'd0, map_chan}];
        map_rd_en    = map_en_q[{2'd0, map_chan}];
      end
      2'd1: begin
        map_rd_group = map_group_q[{2'd1, map_chan}];
        map_rd_port  = map_port_q[{2'd1, map_chan}];
        map_rd_en    = map_en_q[{2'd1, map_chan}];
      end
      default: begin
        map_rd_group = map_group_q[{2'd2, map_chan}];
        map_rd_port  = map_port_q[{2'd2, map_chan}];
        map_rd_en    = map_en_q[{2'd2, map_chan}];
      end
    endcase
  end

  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit   = 1'b1;
    if (in_map) begin
      if (map_ofs == MAP_GROUP_OFS) begin
        reg_rdata = map_rd_group;
      end else begin
        reg_rdata = {map_rd_en, 15'd0, map_rd_port};
      end
    end else if (in_sess) begin
      reg_rdata = {sess_en_q[sess_idx], {(31 - AW_CLIENT_W) {1'b0}}, sess_client_q[sess_idx]};
    end else if (in_class) begin
      case (class_ofs)
        CLASS_BAND_OFS: reg_rdata = {{(32 - AW_BAND_W) {1'b0}}, band_q[class_idx]};
        MAX_QTY_OFS: reg_rdata = max_qty_q[class_idx];
        CLASS_THRESH_OFS: reg_rdata = thresh_q[class_idx];
        default: reg_hit = 1'b0;
      endcase
    end else begin
      case (reg_addr)
        AW_REG_LINE_TIMEOUT: reg_rdata = line_timeout_q;
        AW_REG_GAP_TIMER: reg_rdata = gap_timer_q;
        AW_REG_RETRY_TIMER: reg_rdata = retry_timer_q;
        AW_REG_PIN0_MAP: reg_rdata = {14'd0, pin_scope_q[0], pin_target_q[0]};
        AW_REG_PIN1_MAP: reg_rdata = {14'd0, pin_scope_q[1], pin_target_q[1]};
        AW_REG_KILL_AUTO: reg_rdata[AW_KILL_AUTO_LINES_DOWN] = kill_auto_q;
        AW_REG_RTX_DST_MAC_LO: reg_rdata = rtx_dst_mac_q[31:0];
        AW_REG_RTX_DST_MAC_HI: reg_rdata[AW_RTX_MAC_HI_LSB+:MAC_HI_W] = rtx_dst_mac_q[47:32];
        AW_REG_RTX_SRC_MAC_LO: reg_rdata = rtx_src_mac_q[31:0];
        AW_REG_RTX_SRC_MAC_HI: reg_rdata[AW_RTX_MAC_HI_LSB+:MAC_HI_W] = rtx_src_mac_q[47:32];
        AW_REG_RTX_SRC_IP: reg_rdata = rtx_src_ip_q;
        AW_REG_RTX_DST_IP: reg_rdata = rtx_dst_ip_q;
        AW_REG_RTX_PORTS: begin
          reg_rdata[AW_RTX_SRC_PORT_LSB+:AW_RTX_SRC_PORT_W] = rtx_src_port_q;
          reg_rdata[AW_RTX_DST_PORT_LSB+:AW_RTX_DST_PORT_W] = rtx_dst_port_q;
        end
        default: reg_hit = 1'b0;
      endcase
    end
  end

  // outputs
  genvar g;
  generate
    for (g = 0; g < N_MAP; g = g + 1) begin : g_map
      assign cfg_map_group[g*32+:32] = map_group_q[g];
      assign cfg_map_port[g*16+:16]  = map_port_q[g];
    end
    for (g = 0; g < AW_N_CLASS; g = g + 1) begin : g_class
      assign cfg_class_band[g*AW_BAND_W+:AW_BAND_W] = band_q[g];
      assign cfg_class_max_qty[g*AW_QTY_W+:AW_QTY_W] = max_qty_q[g];
      assign cfg_class_thresh[g*32+:32] = thresh_out_q[g];
    end
    for (g = 0; g < AW_N_SESS; g = g + 1) begin : g_sess
      assign cfg_sess_client[g*AW_CLIENT_W+:AW_CLIENT_W] = sess_client_q[g];
    end
  endgenerate

  assign cfg_map_en = map_en_q;
  assign cfg_sess_en = sess_en_q;
  assign cfg_line_timeout = line_timeout_q;
  assign cfg_gap_timer = gap_timer_q;
  assign cfg_retry_timer = retry_timer_q;
  assign cfg_pin_scope = {pin_scope_q[1], pin_scope_q[0]};
  assign cfg_pin_target = {pin_target_q[1], pin_target_q[0]};
  assign cfg_kill_auto = kill_auto_q;
  assign cfg_rtx_dst_mac = rtx_dst_mac_q;
  assign cfg_rtx_src_mac = rtx_src_mac_q;
  assign cfg_rtx_src_ip = rtx_src_ip_q;
  assign cfg_rtx_dst_ip = rtx_dst_ip_q;
  assign cfg_rtx_src_port = rtx_src_port_q;
  assign cfg_rtx_dst_port = rtx_dst_port_q;

endmodule
