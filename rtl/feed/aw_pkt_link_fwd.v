module aw_pkt_link_fwd (
    clk,
    rst_n,
    wr_en,
    wr_addr,
    wr_data,
    rd_addr,
    rd_raw,
    rd_data,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data
);

  parameter integer ADDR_W = 12;
  parameter integer DATA_W = 24;

  input wire clk;
  input wire rst_n;

  // link write of the update stage
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [DATA_W-1:0] wr_data;

  // read of the update stage, as the ram returned it
  input wire [ADDR_W-1:0] rd_addr;
  input wire [DATA_W-1:0] rd_raw;
  output reg [DATA_W-1:0] rd_data;

  // write to the ram, a cycle after the update stage
  output wire ram_wr_en;
  output wire [ADDR_W-1:0] ram_wr_addr;
  output wire [DATA_W-1:0] ram_wr_data;

  // the writes of the three ops ahead may land after this op read the
  // links, so they are kept and forwarded, newest first
  reg w1_en_q;
  reg [ADDR_W-1:0] w1_addr_q;
  reg [DATA_W-1:0] w1_data_q;
  reg w2_en_q;
  reg [ADDR_W-1:0] w2_addr_q;
  reg [DATA_W-1:0] w2_data_q;
  reg w3_en_q;
  reg [ADDR_W-1:0] w3_addr_q;
  reg [DATA_W-1:0] w3_data_q;

  always @(*) begin
    rd_data = rd_raw;
    if (w1_en_q && (w1_addr_q == rd_addr)) begin
      rd_data = w1_data_q;
    end else if (w2_en_q && (w2_addr_q == rd_addr)) begin
      rd_data = w2_data_q;
    end else if (w3_en_q && (w3_addr_q == rd_addr)) begin
      rd_data = w3_data_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_en_q   <= 1'b0;
      w1_addr_q <= {ADDR_W{1'b0}};
      w1_data_q <= {DATA_W{1'b0}};
      w2_en_q   <= 1'b0;
      w2_addr_q <= {ADDR_W{1'b0}};
      w2_data_q <= {DATA_W{1'b0}};
      w3_en_q   <= 1'b0;
      w3_addr_q <= {ADDR_W{1'b0}};
      w3_data_q <= {DATA_W{1'b0}};
    end else begin
      w1_en_q   <= wr_en;
      w1_addr_q <= wr_addr;
      w1_data_q <= wr_data;
      w2_en_q   <= w1_en_q;
      w2_addr_q <= w1_addr_q;
      w2_data_q <= w1_data_q;
      w3_en_q   <= w2_en_q;
      w3_addr_q <= w2_addr_q;
      w3_data_q <= w2_data_q;
    end
  end

  assign ram_wr_en   = w1_en_q;
  assign ram_wr_addr = w1_addr_q;
  assign ram_wr_data = w1_data_q;

endmodule
