module aw_pkt_rx (
    clk,
    rst_n,
    rx_cw_valid,
    rx_cw_cell,
    rx_cw_data,
    rx_cw_link,
    rx_cw_prev,
    rx_desc_valid,
    rx_desc_chan,
    rx_desc_seq,
    rx_desc_mcnt,
    rx_desc_first,
    rx_desc_last,
    rx_drop_valid,
    rx_drop_free,
    rx_drop_first,
    rx_drop_last,
    cw_en,
    cw_cell,
    cw_data,
    lk_wr_en,
    lk_wr_addr,
    lk_wr_data,
    dw_en,
    dw_addr,
    dw_chan,
    dw_seq,
    dw_mcnt,
    dw_cells,
    dw_last,
    fw_pkt,
    fw_hit,
    fw_cells,
    fw_last,
    rd_spl_valid,
    rd_spl_first,
    rd_spl_last,
    rd_spl_cells,
    rd_spl_grant
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer NL = AW_N_LINE;
  localparam integer CNT_W = AW_MCNT_W;

  input wire clk;
  input wire rst_n;

  // receiver cell writes
  input wire [NL-1:0] rx_cw_valid;
  input wire [NL*CELL_W-1:0] rx_cw_cell;
  input wire [NL*AW_CELL_BITS-1:0] rx_cw_data;
  input wire [NL-1:0] rx_cw_link;
  input wire [NL*CELL_W-1:0] rx_cw_prev;

  // receiver descriptors and drops
  input wire [NL-1:0] rx_desc_valid;
  input wire [NL*AW_CHAN_W-1:0] rx_desc_chan;
  input wire [NL*AW_SEQ_W-1:0] rx_desc_seq;
  input wire [NL*AW_MCNT_W-1:0] rx_desc_mcnt;
  input wire [NL*CELL_W-1:0] rx_desc_first;
  input wire [NL*CELL_W-1:0] rx_desc_last;
  input wire [NL-1:0] rx_drop_valid;
  input wire [NL-1:0] rx_drop_free;
  input wire [NL*CELL_W-1:0] rx_drop_first;
  input wire [NL*CELL_W-1:0] rx_drop_last;

  // cell and link writes
  output wire cw_en;
  output wire [CELL_W-1:0] cw_cell;
  output wire [AW_CELL_BITS-1:0] cw_data;
  output reg lk_wr_en;
  output reg [CELL_W-1:0] lk_wr_addr;
  output reg [CELL_W-1:0] lk_wr_data;

  // descriptor writes
  output reg dw_en;
  output reg [CELL_W-1:0] dw_addr;
  output reg [AW_CHAN_W-1:0] dw_chan;
  output reg [AW_SEQ_W-1:0] dw_seq;
  output reg [AW_MCNT_W-1:0] dw_mcnt;
  output reg [CNT_W-1:0] dw_cells;
  output reg [CELL_W-1:0] dw_last;

  // pending descriptor lookup for the op pipeline
  input wire [CELL_W-1:0] fw_pkt;
  output reg fw_hit;
  output reg [CNT_W-1:0] fw_cells;
  output reg [CELL_W-1:0] fw_last;

  // drop chains to the free list
  output wire [NL-1:0] rd_spl_valid;
  output wire [NL*CELL_W-1:0] rd_spl_first;
  output wire [NL*CELL_W-1:0] rd_spl_last;
  output wire [NL*(CELL_W+1)-1:0] rd_spl_cells;
  input wire [NL-1:0] rd_spl_grant;

  integer i;

  `include "aw_pkt_cells.vh"

  // pending cell writes, one per receiver
  reg [NL-1:0] cp_valid_q;
  reg [NL*CELL_W-1:0] cp_cell_q;
  reg [NL*AW_CELL_BITS-1:0] cp_data_q;
  reg [NL-1:0] cp_link_q;
  reg [NL*CELL_W-1:0] cp_prev_q;
  reg [NL-1:0] cp_grant;
  reg [CELL_W-1:0] cw_cell_sel;
  reg [AW_CELL_BITS-1:0] cw_data_sel;
  reg lk_en_sel;
  reg [CELL_W-1:0] lk_addr_sel;

  always @(*) begin
    cp_grant = {NL{1'b0}};
    cw_cell_sel = cp_cell_q[0+:CELL_W];
    cw_data_sel = cp_data_q[0+:AW_CELL_BITS];
    lk_en_sel = 1'b0;
    lk_addr_sel = cp_prev_q[0+:CELL_W];
    for (i = NL - 1; i >= 0; i = i - 1) begin
      if (cp_valid_q[i]) begin
        cp_grant = {NL{1'b0}};
        cp_grant[i] = 1'b1;
        cw_cell_sel = cp_cell_q[i*CELL_W+:CELL_W];
        cw_data_sel = cp_data_q[i*AW_CELL_BITS+:AW_CELL_BITS];
        lk_en_sel = cp_link_q[i];
        lk_addr_sel = cp_prev_q[i*CELL_W+:CELL_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_q <= {NL{1'b0}};
      cp_cell_q  <= {(NL * CELL_W) {1'b0}};
      cp_link_q  <= {NL{1'b0}};
      cp_prev_q  <= {(NL * CELL_W) {1'b0}};
    end else begin
      for (i = 0; i < NL; i = i + 1) begin
        if (rx_cw_valid[i]) begin
          cp_valid_q[i] <= 1'b1;
          cp_cell_q[i*CELL_W+:CELL_W] <= rx_cw_cell[i*CELL_W+:CELL_W];
          cp_link_q[i] <= rx_cw_link[i];
          cp_prev_q[i*CELL_W+:CELL_W] <= rx_cw_prev[i*CELL_W+:CELL_W];
        end else if (cp_grant[i]) begin
          cp_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NL; i = i + 1) begin
      if (rx_cw_valid[i]) begin
        cp_data_q[i*AW_CELL_BITS+:AW_CELL_BITS] <= rx_cw_data[i*AW_CELL_BITS+:AW_CELL_BITS];
      end
    end
  end

  assign cw_en   = |cp_valid_q;
  assign cw_cell = cw_cell_sel;
  assign cw_data = cw_data_sel;

  // link writes leave from a register, a cycle after the grant
  reg [NL-1:0] cw_grant_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_grant_q <= {NL{1'b0}};
      lk_wr_en   <= 1'b0;
      lk_wr_addr <= {CELL_W{1'b0}};
      lk_wr_data <= {CELL_W{1'b0}};
    end else begin
      cw_grant_q <= cp_grant;
      lk_wr_en   <= cw_en && lk_en_sel;
      lk_wr_addr <= lk_addr_sel;
      lk_wr_data <= cw_cell_sel;
    end
  end

  // pending descriptors, one per receiver
  reg [NL-1:0] dp_valid_q;
  reg [NL*CELL_W-1:0] dp_first_q;
  reg [NL*CELL_W-1:0] dp_last_q;
  reg [NL*AW_CHAN_W-1:0] dp_chan_q;
  reg [NL*AW_SEQ_W-1:0] dp_seq_q;
  reg [NL*AW_MCNT_W-1:0] dp_mcnt_q;
  reg [NL*CNT_W-1:0] dp_cells_q;
  reg [NL-1:0] dp_grant;
  reg [CELL_W-1:0] dw_addr_sel;
  reg [CELL_W-1:0] dw_last_sel;
  reg [AW_CHAN_W-1:0] dw_chan_sel;
  reg [AW_SEQ_W-1:0] dw_seq_sel;
  reg [AW_MCNT_W-1:0] dw_mcnt_sel;
  reg [CNT_W-1:0] dw_cells_sel;

  always @(*) begin
    dp_grant = {NL{1'b0}};
    dw_addr_sel = dp_first_q[0+:CELL_W];
    dw_last_sel = dp_last_q[0+:CELL_W];
    dw_chan_sel = dp_chan_q[0+:AW_CHAN_W];
    dw_seq_sel = dp_seq_q[0+:AW_SEQ_W];
    dw_mcnt_sel = dp_mcnt_q[0+:AW_MCNT_W];
    dw_cells_sel = dp_cells_q[0+:CNT_W];
    for (i = NL - 1; i >= 0; i = i - 1) begin
      if (dp_valid_q[i]) begin
        dp_grant = {NL{1'b0}};
        dp_grant[i] = 1'b1;
        dw_addr_sel = dp_first_q[i*CELL_W+:CELL_W];
        dw_last_sel = dp_last_q[i*CELL_W+:CELL_W];
        dw_chan_sel = dp_chan_q[i*AW_CHAN_W+:AW_CHAN_W];
        dw_seq_sel = dp_seq_q[i*AW_SEQ_W+:AW_SEQ_W];
        dw_mcnt_sel = dp_mcnt_q[i*AW_MCNT_W+:AW_MCNT_W];
        dw_cells_sel = dp_cells_q[i*CNT_W+:CNT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_q <= {NL{1'b0}};
      dp_first_q <= {(NL * CELL_W) {1'b0}};
      dp_last_q  <= {(NL * CELL_W) {1'b0}};
      dp_chan_q  <= {(NL * AW_CHAN_W) {1'b0}};
      dp_seq_q   <= {(NL * AW_SEQ_W) {1'b0}};
      dp_mcnt_q  <= {(NL * AW_MCNT_W) {1'b0}};
      dp_cells_q <= {(NL * CNT_W) {1'b0}};
    end else begin
      for (i = 0; i < NL; i = i + 1) begin
        if (rx_desc_valid[i]) begin
          dp_valid_q[i] <= 1'b1;
          dp_first_q[i*CELL_W+:CELL_W] <= rx_desc_first[i*CELL_W+:CELL_W];
          dp_last_q[i*CELL_W+:CELL_W] <= rx_desc_last[i*CELL_W+:CELL_W];
          dp_chan_q[i*AW_CHAN_W+:AW_CHAN_W] <= rx_desc_chan[i*AW_CHAN_W+:AW_CHAN_W];
          dp_seq_q[i*AW_SEQ_W+:AW_SEQ_W] <= rx_desc_seq[i*AW_SEQ_W+:AW_SEQ_W];
          dp_mcnt_q[i*AW_MCNT_W+:AW_MCNT_W] <= rx_desc_mcnt[i*AW_MCNT_W+:AW_MCNT_W];
          dp_cells_q[i*CNT_W+:CNT_W] <= cells_of(rx_desc_mcnt[i*AW_MCNT_W+:AW_MCNT_W]);
        end else if (dp_grant[i]) begin
          dp_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // descriptor writes leave from a register, a cycle after the grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_en    <= 1'b0;
      dw_addr  <= {CELL_W{1'b0}};
      dw_last  <= {CELL_W{1'b0}};
      dw_chan  <= {AW_CHAN_W{1'b0}};
      dw_seq   <= {AW_SEQ_W{1'b0}};
      dw_mcnt  <= {AW_MCNT_W{1'b0}};
      dw_cells <= {CNT_W{1'b0}};
    end else begin
      dw_en <= |dp_valid_q;
      if (|dp_valid_q) begin
        dw_addr  <= dw_addr_sel;
        dw_last  <= dw_last_sel;
        dw_chan  <= dw_chan_sel;
        dw_seq   <= dw_seq_sel;
        dw_mcnt  <= dw_mcnt_sel;
        dw_cells <= dw_cells_sel;
      end
    end
  end

  // a descriptor still pending (or being written this cycle) is not yet
  // readable from the RAM, so an op on it takes the pending copy.
  always @(*) begin
    fw_hit   = 1'b0;
    fw_cells = dw_cells;
    fw_last  = dw_last;
    if (dw_en && (dw_addr == fw_pkt)) begin
      fw_hit = 1'b1;
    end
    for (i = 0; i < NL; i = i + 1) begin
      if (dp_valid_q[i] && (dp_first_q[i*CELL_W+:CELL_W] == fw_pkt)) begin
        fw_hit   = 1'b1;
        fw_cells = dp_cells_q[i*CNT_W+:CNT_W];
        fw_last  = dp_last_q[i*CELL_W+:CELL_W];
      end
    end
  end

  // chain tracker: the cell count of each receiver's last two chains.
  // every first write (rx_cw_link low) opens a new chain, since a freed cell
  // can return to the same receiver as a later packet's first cell.
  reg [NL-1:0] tr_valid_q;
  reg [NL*CELL_W-1:0] tr_first_q;
  reg [NL*(CELL_W+1)-1:0] tr_count_q;
  reg [NL-1:0] hs_valid_q;
  reg [NL*CELL_W-1:0] hs_first_q;
  reg [NL*(CELL_W+1)-1:0] hs_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_valid_q <= {NL{1'b0}};
      tr_first_q <= {(NL * CELL_W) {1'b0}};
      tr_count_q <= {(NL * (CELL_W + 1)) {1'b0}};
      hs_valid_q <= {NL{1'b0}};
      hs_first_q <= {(NL * CELL_W) {1'b0}};
      hs_count_q <= {(NL * (CELL_W + 1)) {1'b0}};
    end else begin
      for (i = 0; i < NL; i = i + 1) begin
        if (rx_cw_valid[i] && rx_cw_link[i]) begin
          tr_count_q[i*(CELL_W+1)+:CELL_W+1] <= tr_count_q[i*(CELL_W+1)+:CELL_W+1] + 1'b1;
        end else if (rx_cw_valid[i]) begin
          tr_valid_q[i] <= 1'b1;
          tr_first_q[i*CELL_W+:CELL_W] <= rx_cw_cell[i*CELL_W+:CELL_W];
          tr_count_q[i*(CELL_W+1)+:CELL_W+1] <= 1;
          hs_valid_q[i] <= tr_valid_q[i];
          hs_first_q[i*CELL_W+:CELL_W] <= tr_first_q[i*CELL_W+:CELL_W];
          hs_count_q[i*(CELL_W+1)+:CELL_W+1] <= tr_count_q[i*(CELL_W+1)+:CELL_W+1];
        end
      end
    end
  end

  // pending drop chains; each waits for its receiver's cell write to land
  reg [NL-1:0] dr_valid_q;
  reg [NL*CELL_W-1:0] dr_first_q;
  reg [NL*CELL_W-1:0] dr_last_q;
  reg [NL*(CELL_W+1)-1:0] dr_cells_q;
  reg [NL*(CELL_W+1)-1:0] drop_cells;

  // a one-cell chain may never have been written, so it does not look up
  always @(*) begin
    for (i = 0; i < NL; i = i + 1) begin
      if (rx_drop_first[i*CELL_W+:CELL_W] == rx_drop_last[i*CELL_W+:CELL_W]) begin
        drop_cells[i*(CELL_W+1)+:CELL_W+1] = 1;
      end else if (tr_valid_q[i] &&
                   (tr_first_q[i*CELL_W+:CELL_W] == rx_drop_first[i*CELL_W+:CELL_W])) begin
        drop_cells[i*(CELL_W+1)+:CELL_W+1] = tr_count_q[i*(CELL_W+1)+:CELL_W+1];
      end else if (hs_valid_q[i] &&
                   (hs_first_q[i*CELL_W+:CELL_W] == rx_drop_first[i*CELL_W+:CELL_W])) begin
        drop_cells[i*(CELL_W+1)+:CELL_W+1] = hs_count_q[i*(CELL_W+1)+:CELL_W+1];
      end else begin
        drop_cells[i*(CELL_W+1)+:CELL_W+1] = 1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_valid_q <= {NL{1'b0}};
      dr_first_q <= {(NL * CELL_W) {1'b0}};
      dr_last_q  <= {(NL * CELL_W) {1'b0}};
      dr_cells_q <= {(NL * (CELL_W + 1)) {1'b0}};
    end else begin
      for (i = 0; i < NL; i = i + 1) begin
        if (rx_drop_valid[i] && rx_drop_free[i]) begin
          dr_valid_q[i] <= 1'b1;
          dr_first_q[i*CELL_W+:CELL_W] <= rx_drop_first[i*CELL_W+:CELL_W];
          dr_last_q[i*CELL_W+:CELL_W] <= rx_drop_last[i*CELL_W+:CELL_W];
          dr_cells_q[i*(CELL_W+1)+:CELL_W+1] <= drop_cells[i*(CELL_W+1)+:CELL_W+1];
        end else if (rd_spl_grant[i]) begin
          dr_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  assign rd_spl_valid = dr_valid_q & ~cp_valid_q & ~cw_grant_q;
  assign rd_spl_first = dr_first_q;
  assign rd_spl_last  = dr_last_q;
  assign rd_spl_cells = dr_cells_q;

endmodule
