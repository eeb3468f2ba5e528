module aw_ctrl_credit (
    input wire clk,
    input wire rst_n,
    input wire [15:0] reg_addr,
    input wire reg_wr,
    input wire [31:0] reg_wdata,
    output reg [31:0] reg_rdata,
    output reg reg_hit,
    output wire [4095:0] cfg_limit,
    output wire [2047:0] cfg_rate,
    output wire [63:0] cfg_rate_wr,
    output wire [2047:0] cfg_rej_rate,
    output wire [63:0] cfg_rej_wr
);

  `include "aw_defs.vh"
  `include "aw_regs.vh"

  localparam integer N_CLIENT = AW_N_CLIENT;
  localparam integer OFS_W = 4;
  localparam [OFS_W-1:0] LIMIT_LO_OFS = AW_REG_LIMIT_LO[OFS_W-1:0];
  localparam [OFS_W-1:0] LIMIT_HI_OFS = AW_REG_LIMIT_HI[OFS_W-1:0];
  localparam [OFS_W-1:0] RATE_OFS = AW_REG_RATE[OFS_W-1:0];
  localparam [OFS_W-1:0] REJECT_RATE_OFS = AW_REG_REJECT_RATE[OFS_W-1:0];

  integer k;

  // registers
  reg [31:0] limit_lo_q[0:N_CLIENT-1];
  reg [31:0] limit_hi_q[0:N_CLIENT-1];
  reg [31:0] limit_hold_q;
  reg [31:0] rate_q[0:N_CLIENT-1];
  reg [31:0] rej_rate_q[0:N_CLIENT-1];
  reg [N_CLIENT-1:0] rate_wr_q;
  reg [N_CLIENT-1:0] rej_wr_q;

  // address decode
  wire in_credit;
  wire [AW_CLIENT_W-1:0] client;
  wire [OFS_W-1:0] ofs;
  wire write_limit_hi;
  wire write_rate;
  wire write_rej;

  assign in_credit = (reg_addr[15:10] == AW_REG_LIMIT_LO[15:10]) && (reg_addr[1:0] == 2'b00);
  assign client = reg_addr[9:4];
  assign ofs = reg_addr[OFS_W-1:0];
  assign write_limit_hi = reg_wr && in_credit && (ofs == LIMIT_HI_OFS);
  assign write_rate = reg_wr && in_credit && (ofs == RATE_OFS);
  assign write_rej = reg_wr && in_credit && (ofs == REJECT_RATE_OFS);

  // a LIMIT_LO write of any client is held until the next LIMIT_HI write,
  // which sets both halves of its client's limit at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_hold_q <= 32'd0;
      for (k = 0; k < N_CLIENT; k = k + 1) begin
        limit_lo_q[k] <= 32'd0;
        limit_hi_q[k] <= 32'd0;
      end
    end else begin
      if (reg_wr && in_credit && (ofs == LIMIT_LO_OFS)) begin
        limit_hold_q <= reg_wdata;
      end
      if (write_limit_hi) begin
        limit_lo_q[client] <= limit_hold_q;
        limit_hi_q[client] <= reg_wdata;
      end
    end
  end

  // token bucket and reject bucket settings, with a fill or empty pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_wr_q <= {N_CLIENT{1'b0}};
      rej_wr_q  <= {N_CLIENT{1'b0}};
      for (k = 0; k < N_CLIENT; k = k + 1) begin
        rate_q[k] <= 32'd0;
        rej_rate_q[k] <= 32'd0;
      end
    end else begin
      for (k = 0; k < N_CLIENT; k = k + 1) begin
        rate_wr_q[k] <= write_rate && (client == k[AW_CLIENT_W-1:0]);
        rej_wr_q[k]  <= write_rej && (client == k[AW_CLIENT_W-1:0]);
      end
      if (write_rate) begin
        rate_q[client] <= reg_wdata;
      end
      if (write_rej) begin
        rej_rate_q[client] <= reg_wdata;
      end
    end
  end

  // read mux
  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit   = in_credit;
    case (ofs)
      LIMIT_LO_OFS: reg_rdata = limit_lo_q[client];
      LIMIT_HI_OFS: reg_rdata = limit_hi_q[client];
      RATE_OFS: reg_rdata = rate_q[client];
      default: reg_rdata = rej_rate_q[client];
    endcase
  end

  // outputs
  genvar g;
  generate
    for (g = 0; g < N_CLIENT; g = g + 1) begin : g_client
      assign cfg_limit[g*64+:64] = {limit_hi_q[g], limit_lo_q[g]};
      assign cfg_rate[g*32+:32] = rate_q[g];
      assign cfg_rej_rate[g*32+:32] = rej_rate_q[g];
    end
  endgenerate

  assign cfg_rate_wr = rate_wr_q;
  assign cfg_rej_wr  = rej_wr_q;

endmodule
