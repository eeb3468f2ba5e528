module aw_pkt_desc (
    clk,
    rst_n,
    lop_rd_en,
    lop_rd_addr,
    dl_rdata,
    pop_rd_en,
    pop_rd_addr,
    di_rdata,
    ep_rdata,
    an_rdata,
    dw_en,
    dw_addr,
    dw_chan,
    dw_seq,
    dw_mcnt,
    dw_cells,
    dw_last,
    ep_wr_en,
    ep_wr_addr,
    ep_wr_data,
    link_en,
    link_addr,
    link_word,
    an_wr_en,
    an_wr_addr,
    an_wr_word
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer CNT_W = AW_MCNT_W;
  localparam integer AN_W = 2 * CELL_W + CNT_W;
  localparam integer DI_W = AW_CHAN_W + AW_SEQ_W + AW_MCNT_W;

  input wire clk;
  input wire rst_n;

  // list op reads
  input wire lop_rd_en;
  input wire [CELL_W-1:0] lop_rd_addr;
  output wire [CNT_W+CELL_W-1:0] dl_rdata;

  // pop reads
  input wire pop_rd_en;
  input wire [CELL_W-1:0] pop_rd_addr;
  output wire [DI_W-1:0] di_rdata;
  output wire [AW_EPOCH_W-1:0] ep_rdata;
  output wire [AN_W-1:0] an_rdata;

  // descriptor writes
  input wire dw_en;
  input wire [CELL_W-1:0] dw_addr;
  input wire [AW_CHAN_W-1:0] dw_chan;
  input wire [AW_SEQ_W-1:0] dw_seq;
  input wire [AW_MCNT_W-1:0] dw_mcnt;
  input wire [CNT_W-1:0] dw_cells;
  input wire [CELL_W-1:0] dw_last;

  // epoch stamps
  input wire ep_wr_en;
  input wire [CELL_W-1:0] ep_wr_addr;
  input wire [AW_EPOCH_W-1:0] ep_wr_data;

  // apply and gap links of stage c
  input wire link_en;
  input wire [CELL_W-1:0] link_addr;
  input wire [AN_W-1:0] link_word;
  output reg an_wr_en;
  output reg [CELL_W-1:0] an_wr_addr;
  output reg [AN_W-1:0] an_wr_word;

  // link writes leave from a register, a cycle after stage c
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      an_wr_en   <= 1'b0;
      an_wr_addr <= {CELL_W{1'b0}};
      an_wr_word <= {AN_W{1'b0}};
    end else begin
      an_wr_en <= link_en;
      if (link_en) begin
        an_wr_addr <= link_addr;
        an_wr_word <= link_word;
      end
    end
  end

  // descriptor rams
  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(CNT_W + CELL_W)
  ) u_desc_last_ram (
      .clk    (clk),
      .rd_en  (lop_rd_en),
      .rd_addr(lop_rd_addr),
      .rd_data(dl_rdata),
      .wr_en  (dw_en),
      .wr_addr(dw_addr),
      .wr_data({dw_cells, dw_last})
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(DI_W)
  ) u_desc_info_ram (
      .clk    (clk),
      .rd_en  (pop_rd_en),
      .rd_addr(pop_rd_addr),
      .rd_data(di_rdata),
      .wr_en  (dw_en),
      .wr_addr(dw_addr),
      .wr_data({dw_chan, dw_seq, dw_mcnt})
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(AW_EPOCH_W)
  ) u_epoch_ram (
      .clk    (clk),
      .rd_en  (pop_rd_en),
      .rd_addr(pop_rd_addr),
      .rd_data(ep_rdata),
      .wr_en  (ep_wr_en),
      .wr_addr(ep_wr_addr),
      .wr_data(ep_wr_data)
  );

  // next links of apply queues and gap lists
  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(AN_W)
  ) u_apply_next_ram (
      .clk    (clk),
      .rd_en  (pop_rd_en),
      .rd_addr(pop_rd_addr),
      .rd_data(an_rdata),
      .wr_en  (an_wr_en),
      .wr_addr(an_wr_addr),
      .wr_data(an_wr_word)
  );

endmodule
