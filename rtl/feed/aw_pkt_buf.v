module aw_pkt_buf (
    clk,
    rst_n,
    pb_init_done,
    pb_rx_free_valid,
    pb_rx_free_cell,
    rx_free_take,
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
    seq_lop_valid,
    pb_lop_ready,
    seq_lop_code,
    seq_lop_pkt,
    seq_lop_chan,
    seq_lop_epoch,
    seq_lop_slot,
    pb_chan_ready,
    dec_pop_valid,
    pb_pop_ready,
    dec_pop_chan,
    pb_cell_valid,
    dec_cell_ready,
    pb_cell_data,
    pb_cell_first,
    pb_cell_last,
    pb_cell_chan,
    pb_cell_seq,
    pb_cell_epoch,
    pb_cell_mcnt,
    pb_used_cells,
    pb_watermark,
    pb_gap_idle,
    pb_gap_opened
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer CNT_W = AW_MCNT_W;
  localparam integer NL = AW_N_LINE;

  input wire clk;
  input wire rst_n;
  output wire pb_init_done;

  // receivers
  output wire [NL-1:0] pb_rx_free_valid;
  output wire [NL*CELL_W-1:0] pb_rx_free_cell;
  input wire [NL-1:0] rx_free_take;
  input wire [NL-1:0] rx_cw_valid;
  input wire [NL*CELL_W-1:0] rx_cw_cell;
  input wire [NL*AW_CELL_BITS-1:0] rx_cw_data;
  input wire [NL-1:0] rx_cw_link;
  input wire [NL*CELL_W-1:0] rx_cw_prev;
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

  // list ops
  input wire seq_lop_valid;
  output wire pb_lop_ready;
  input wire [AW_LOP_W-1:0] seq_lop_code;
  input wire [CELL_W-1:0] seq_lop_pkt;
  input wire [AW_CHAN_W-1:0] seq_lop_chan;
  input wire [AW_EPOCH_W-1:0] seq_lop_epoch;
  input wire [AW_GAP_W-1:0] seq_lop_slot;

  // decoder
  output wire [AW_N_CHAN-1:0] pb_chan_ready;
  input wire dec_pop_valid;
  output wire pb_pop_ready;
  input wire [AW_CHAN_W-1:0] dec_pop_chan;
  output wire pb_cell_valid;
  input wire dec_cell_ready;
  output wire [AW_CELL_BITS-1:0] pb_cell_data;
  output wire pb_cell_first;
  output wire pb_cell_last;
  output wire [AW_CHAN_W-1:0] pb_cell_chan;
  output wire [AW_SEQ_W-1:0] pb_cell_seq;
  output wire [AW_EPOCH_W-1:0] pb_cell_epoch;
  output wire [AW_MCNT_W-1:0] pb_cell_mcnt;

  // occupancy
  output wire [CELL_W:0] pb_used_cells;
  output wire pb_watermark;

  // gap lists for gap recovery
  output wire [4:0] pb_gap_idle;
  output wire pb_gap_opened;

  // the free list starts as one sequential segment over every cell, so the
  // init pass is the reset itself and done follows a cycle later.
  reg init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign pb_init_done = init_done_q;

  // receiver writes and descriptors
  wire cw_en;
  wire [CELL_W-1:0] cw_cell;
  wire [AW_CELL_BITS-1:0] cw_data;
  wire lk_wr_en;
  wire [CELL_W-1:0] lk_wr_addr;
  wire [CELL_W-1:0] lk_wr_data;
  wire dw_en;
  wire [CELL_W-1:0] dw_addr;
  wire [AW_CHAN_W-1:0] dw_chan;
  wire [AW_SEQ_W-1:0] dw_seq;
  wire [AW_MCNT_W-1:0] dw_mcnt;
  wire [CNT_W-1:0] dw_cells;
  wire [CELL_W-1:0] dw_last;
  wire [CELL_W-1:0] fw_pkt;
  wire fw_hit;
  wire [CNT_W-1:0] fw_cells;
  wire [CELL_W-1:0] fw_last;
  wire [NL-1:0] rd_spl_valid;
  wire [NL*CELL_W-1:0] rd_spl_first;
  wire [NL*CELL_W-1:0] rd_spl_last;
  wire [NL*(CELL_W+1)-1:0] rd_spl_cells;
  wire [NL-1:0] rd_spl_grant;

  aw_pkt_rx #(
      .BUF_CELLS(BUF_CELLS)
  ) u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_cw_valid  (rx_cw_valid),
      .rx_cw_cell   (rx_cw_cell),
      .rx_cw_data   (rx_cw_data),
      .rx_cw_link   (rx_cw_link),
      .rx_cw_prev   (rx_cw_prev),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_chan (rx_desc_chan),
      .rx_desc_seq  (rx_desc_seq),
      .rx_desc_mcnt (rx_desc_mcnt),
      .rx_desc_first(rx_desc_first),
      .rx_desc_last (rx_desc_last),
      .rx_drop_valid(rx_drop_valid),
      .rx_drop_free (rx_drop_free),
      .rx_drop_first(rx_drop_first),
      .rx_drop_last (rx_drop_last),
      .cw_en        (cw_en),
      .cw_cell      (cw_cell),
      .cw_data      (cw_data),
      .lk_wr_en     (lk_wr_en),
      .lk_wr_addr   (lk_wr_addr),
      .lk_wr_data   (lk_wr_data),
      .dw_en        (dw_en),
      .dw_addr      (dw_addr),
      .dw_chan      (dw_chan),
      .dw_seq       (dw_seq),
      .dw_mcnt      (dw_mcnt),
      .dw_cells     (dw_cells),
      .dw_last      (dw_last),
      .fw_pkt       (fw_pkt),
      .fw_hit       (fw_hit),
      .fw_cells     (fw_cells),
      .fw_last      (fw_last),
      .rd_spl_valid (rd_spl_valid),
      .rd_spl_first (rd_spl_first),
      .rd_spl_last  (rd_spl_last),
      .rd_spl_cells (rd_spl_cells),
      .rd_spl_grant (rd_spl_grant)
  );

  // list manager
  wire job_valid;
  wire [CELL_W-1:0] job_first;
  wire [CELL_W-1:0] job_last;
  wire [AW_CHAN_W-1:0] job_chan;
  wire [AW_SEQ_W-1:0] job_seq;
  wire [AW_MCNT_W-1:0] job_mcnt;
  wire [AW_EPOCH_W-1:0] job_epoch;
  wire [2:0] job_count;
  wire hn_wr_en;
  wire [CELL_W-1:0] hn_wr_addr;
  wire [2*CELL_W-1:0] hn_wr_data;
  wire an_wr_en;
  wire [CELL_W-1:0] an_wr_addr;
  wire [2*CELL_W-1:0] an_wr_data;
  wire op_spl_valid;
  wire [1:0] op_spl_kind;
  wire [CELL_W-1:0] op_spl_head_first;
  wire [CELL_W-1:0] op_spl_head_last;
  wire [CELL_W-1:0] op_spl_tail_last;
  wire [CELL_W:0] op_spl_cells;
  wire op_spl_ready;

  aw_pkt_lists #(
      .BUF_CELLS(BUF_CELLS)
  ) u_lists (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_lop_valid    (seq_lop_valid),
      .pb_lop_ready     (pb_lop_ready),
      .seq_lop_code     (seq_lop_code),
      .seq_lop_pkt      (seq_lop_pkt),
      .seq_lop_chan     (seq_lop_chan),
      .seq_lop_epoch    (seq_lop_epoch),
      .seq_lop_slot     (seq_lop_slot),
      .fw_pkt           (fw_pkt),
      .fw_hit           (fw_hit),
      .fw_cells         (fw_cells),
      .fw_last          (fw_last),
      .dw_en            (dw_en),
      .dw_addr          (dw_addr),
      .dw_chan          (dw_chan),
      .dw_seq           (dw_seq),
      .dw_mcnt          (dw_mcnt),
      .dw_cells         (dw_cells),
      .dw_last          (dw_last),
      .pb_chan_ready    (pb_chan_ready),
      .dec_pop_valid    (dec_pop_valid),
      .pb_pop_ready     (pb_pop_ready),
      .dec_pop_chan     (dec_pop_chan),
      .job_valid        (job_valid),
      .job_first        (job_first),
      .job_last         (job_last),
      .job_chan         (job_chan),
      .job_seq          (job_seq),
      .job_mcnt         (job_mcnt),
      .job_epoch        (job_epoch),
      .job_count        (job_count),
      .hn_wr_en         (hn_wr_en),
      .hn_wr_addr       (hn_wr_addr),
      .hn_wr_data       (hn_wr_data),
      .an_wr_en         (an_wr_en),
      .an_wr_addr       (an_wr_addr),
      .an_wr_data       (an_wr_data),
      .op_spl_valid     (op_spl_valid),
      .op_spl_kind      (op_spl_kind),
      .op_spl_head_first(op_spl_head_first),
      .op_spl_head_last (op_spl_head_last),
      .op_spl_tail_last (op_spl_tail_last),
      .op_spl_cells     (op_spl_cells),
      .op_spl_ready     (op_spl_ready),
      .pb_gap_idle      (pb_gap_idle),
      .pb_gap_opened    (pb_gap_opened)
  );

  // cell stream
  wire cr_en;
  wire [CELL_W-1:0] cr_cell;
  wire [AW_CELL_BITS-1:0] cr_data;
  wire st_spl_valid;
  wire [CELL_W-1:0] st_spl_first;
  wire [CELL_W-1:0] st_spl_last;
  wire [CNT_W-1:0] st_spl_cells;

  aw_pkt_stream #(
      .BUF_CELLS(BUF_CELLS)
  ) u_stream (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_first     (job_first),
      .job_last      (job_last),
      .job_chan      (job_chan),
      .job_seq       (job_seq),
      .job_mcnt      (job_mcnt),
      .job_epoch     (job_epoch),
      .job_count     (job_count),
      .lk_wr_en      (lk_wr_en),
      .lk_wr_addr    (lk_wr_addr),
      .lk_wr_data    (lk_wr_data),
      .cw_busy       (cw_en),
      .cr_en         (cr_en),
      .cr_cell       (cr_cell),
      .cr_data       (cr_data),
      .pb_cell_valid (pb_cell_valid),
      .dec_cell_ready(dec_cell_ready),
      .pb_cell_data  (pb_cell_data),
      .pb_cell_first (pb_cell_first),
      .pb_cell_last  (pb_cell_last),
      .pb_cell_chan  (pb_cell_chan),
      .pb_cell_seq   (pb_cell_seq),
      .pb_cell_epoch (pb_cell_epoch),
      .pb_cell_mcnt  (pb_cell_mcnt),
      .st_spl_valid  (st_spl_valid),
      .st_spl_first  (st_spl_first),
      .st_spl_last   (st_spl_last),
      .st_spl_cells  (st_spl_cells)
  );

  // free list
  aw_pkt_free #(
      .BUF_CELLS(BUF_CELLS)
  ) u_free (
      .clk              (clk),
      .rst_n            (rst_n),
      .pb_rx_free_valid (pb_rx_free_valid),
      .pb_rx_free_cell  (pb_rx_free_cell),
      .rx_free_take     (rx_free_take),
      .st_spl_valid     (st_spl_valid),
      .st_spl_first     (st_spl_first),
      .st_spl_last      (st_spl_last),
      .st_spl_cells     (st_spl_cells),
      .rd_spl_valid     (rd_spl_valid),
      .rd_spl_first     (rd_spl_first),
      .rd_spl_last      (rd_spl_last),
      .rd_spl_cells     (rd_spl_cells),
      .rd_spl_grant     (rd_spl_grant),
      .op_spl_valid     (op_spl_valid),
      .op_spl_kind      (op_spl_kind),
      .op_spl_head_first(op_spl_head_first),
      .op_spl_head_last (op_spl_head_last),
      .op_spl_tail_last (op_spl_tail_last),
      .op_spl_cells     (op_spl_cells),
      .op_spl_ready     (op_spl_ready),
      .lk_wr_en         (lk_wr_en),
      .lk_wr_addr       (lk_wr_addr),
      .lk_wr_data       (lk_wr_data),
      .hn_wr_en         (hn_wr_en),
      .hn_wr_addr       (hn_wr_addr),
      .hn_wr_data       (hn_wr_data),
      .an_wr_en         (an_wr_en),
      .an_wr_addr       (an_wr_addr),
      .an_wr_data       (an_wr_data),
      .pb_used_cells    (pb_used_cells),
      .pb_watermark     (pb_watermark)
  );

  // cell ram: receiver writes first, stream reads in the other cycles.
  // The port is registered because its address fans out to every macro.
  reg cram_en_q;
  reg cram_we_q;
  reg [CELL_W-1:0] cram_addr_q;
  reg [AW_CELL_BITS-1:0] cram_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cram_en_q   <= 1'b0;
      cram_we_q   <= 1'b0;
      cram_addr_q <= {CELL_W{1'b0}};
    end else begin
      cram_en_q   <= cw_en || cr_en;
      cram_we_q   <= cw_en;
      cram_addr_q <= cw_en ? cw_cell : cr_cell;
    end
  end

  always @(posedge clk) begin
    if (cw_en) begin
      cram_wdata_q <= cw_data;
    end
  end

  aw_ram_1rw #(
      .DEPTH(BUF_CELLS),
      .WIDTH(AW_CELL_BITS)
  ) u_cell_ram (
      .clk  (clk),
      .en   (cram_en_q),
      .we   (cram_we_q),
      .addr (cram_addr_q),
      .wdata(cram_wdata_q),
      .rdata(cr_data)
  );

endmodule
