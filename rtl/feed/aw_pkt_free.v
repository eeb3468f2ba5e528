module aw_pkt_free (
    clk,
    rst_n,
    pb_rx_free_valid,
    pb_rx_free_cell,
    rx_free_take,
    st_spl_valid,
    st_spl_first,
    st_spl_last,
    st_spl_cells,
    rd_spl_valid,
    rd_spl_first,
    rd_spl_last,
    rd_spl_cells,
    rd_spl_grant,
    op_spl_valid,
    op_spl_kind,
    op_spl_head_first,
    op_spl_head_last,
    op_spl_tail_last,
    op_spl_cells,
    op_spl_ready,
    lk_wr_en,
    lk_wr_addr,
    lk_wr_data,
    hn_wr_en,
    hn_wr_addr,
    hn_wr_data,
    an_wr_en,
    an_wr_addr,
    an_wr_data,
    pb_used_cells,
    pb_watermark
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer CNT_W = AW_MCNT_W;

  // segment kinds
  localparam [1:0] SEG_HELD = 2'd0;
  localparam [1:0] SEG_APPLY = 2'd1;
  localparam [1:0] SEG_SEQ = 2'd2;

  input wire clk;
  input wire rst_n;

  // free-cell offers
  output wire [AW_N_LINE-1:0] pb_rx_free_valid;
  output wire [AW_N_LINE*CELL_W-1:0] pb_rx_free_cell;
  input wire [AW_N_LINE-1:0] rx_free_take;

  // stream frees, always taken
  input wire st_spl_valid;
  input wire [CELL_W-1:0] st_spl_first;
  input wire [CELL_W-1:0] st_spl_last;
  input wire [CNT_W-1:0] st_spl_cells;

  // receiver drop chains
  input wire [AW_N_LINE-1:0] rd_spl_valid;
  input wire [AW_N_LINE*CELL_W-1:0] rd_spl_first;
  input wire [AW_N_LINE*CELL_W-1:0] rd_spl_last;
  input wire [AW_N_LINE*(CELL_W+1)-1:0] rd_spl_cells;
  output wire [AW_N_LINE-1:0] rd_spl_grant;

  // list frees from the op pipeline
  input wire op_spl_valid;
  input wire [1:0] op_spl_kind;
  input wire [CELL_W-1:0] op_spl_head_first;
  input wire [CELL_W-1:0] op_spl_head_last;
  input wire [CELL_W-1:0] op_spl_tail_last;
  input wire [CELL_W:0] op_spl_cells;
  output wire op_spl_ready;

  // link copies written elsewhere
  input wire lk_wr_en;
  input wire [CELL_W-1:0] lk_wr_addr;
  input wire [CELL_W-1:0] lk_wr_data;
  input wire hn_wr_en;
  input wire [CELL_W-1:0] hn_wr_addr;
  input wire [2*CELL_W-1:0] hn_wr_data;
  input wire an_wr_en;
  input wire [CELL_W-1:0] an_wr_addr;
  input wire [2*CELL_W-1:0] an_wr_data;

  // occupancy
  output wire [CELL_W:0] pb_used_cells;
  output wire pb_watermark;


  localparam integer SEG_W = 2 + 3 * CELL_W;
  localparam integer PF_DEPTH = 4;
  localparam integer CELL_LAST_INT = BUF_CELLS - 1;
  localparam integer WATERMARK_INT = BUF_CELLS - BUF_CELLS / 8;
  localparam [CELL_W-1:0] CELL_LAST = CELL_LAST_INT[CELL_W-1:0];
  localparam [CELL_W:0] WATERMARK = WATERMARK_INT[CELL_W:0];

  integer i;

  // The stream count is padded before it is cut to the list count, so that
  // a buffer of fewer than 32 cells elaborates.
  localparam integer ST_PAD_W = CELL_W + 1 + CNT_W;

  wire [ST_PAD_W-1:0] st_cells_pad = {{(CELL_W + 1) {1'b0}}, st_spl_cells};
  wire unused_st_cells;
  assign unused_st_cells = &{1'b0, st_cells_pad[ST_PAD_W-1:CELL_W+1]};

  // splice arbitration: stream, then receivers a, b, r, then ops
  reg spl_fire;
  reg [1:0] spl_kind;
  reg [CELL_W-1:0] spl_head_first;
  reg [CELL_W-1:0] spl_head_last;
  reg [CELL_W-1:0] spl_tail_last;
  reg [CELL_W:0] spl_cells;
  reg spl_chain_end;
  reg spl_seg_end;
  reg [AW_N_LINE-1:0] rd_grant;
  reg op_grant;

  always @(*) begin
    spl_fire = 1'b0;
    spl_kind = SEG_APPLY;
    spl_head_first = st_spl_first;
    spl_head_last = st_spl_last;
    spl_tail_last = st_spl_last;
    spl_cells = st_cells_pad[CELL_W:0];
    spl_chain_end = (st_spl_first == st_spl_last);
    spl_seg_end = spl_chain_end;
    rd_grant = {AW_N_LINE{1'b0}};
    op_grant = 1'b0;
    if (st_spl_valid) begin
      spl_fire = 1'b1;
    end else if (|rd_spl_valid) begin
      spl_fire = 1'b1;
      for (i = AW_N_LINE - 1; i >= 0; i = i - 1) begin
        if (rd_spl_valid[i]) begin
          rd_grant = {AW_N_LINE{1'b0}};
          rd_grant[i] = 1'b1;
          spl_head_first = rd_spl_first[i*CELL_W+:CELL_W];
          spl_head_last = rd_spl_last[i*CELL_W+:CELL_W];
          spl_tail_last = rd_spl_last[i*CELL_W+:CELL_W];
          spl_cells = rd_spl_cells[i*(CELL_W+1)+:CELL_W+1];
          spl_chain_end = (rd_spl_first[i*CELL_W+:CELL_W] == rd_spl_last[i*CELL_W+:CELL_W]);
          spl_seg_end = spl_chain_end;
        end
      end
    end else if (op_spl_valid) begin
      spl_fire = 1'b1;
      op_grant = 1'b1;
      spl_kind = op_spl_kind;
      spl_head_first = op_spl_head_first;
      spl_head_last = op_spl_head_last;
      spl_tail_last = op_spl_tail_last;
      spl_cells = op_spl_cells;
      spl_chain_end = (op_spl_head_first == op_spl_head_last);
      spl_seg_end = (op_spl_head_first == op_spl_tail_last);
    end
  end

  assign rd_spl_grant = rd_grant;
  assign op_spl_ready = op_grant;

  // walker over the free list. A chain's packet link is read as the walk
  // enters the chain, because its first cell leaves the list then and may be
  // reused and relinked before the walk reaches the chain's last cell.
  reg wk_valid_q;
  reg [CELL_W-1:0] wk_addr_q;
  reg wk_chain_end_q;
  reg wk_seg_end_q;
  reg wk_valid_n;
  reg wk_wait_n;
  reg wk_first_n;
  reg [1:0] wk_kind_n;
  reg [CELL_W-1:0] wk_cur_n;
  reg [CELL_W-1:0] wk_chain_last_n;
  reg [CELL_W-1:0] wk_seg_last_n;
  reg [CELL_W-1:0] wk_next_first_n;
  reg [CELL_W-1:0] wk_next_last_n;
  reg wk_chain_end_n;
  reg wk_seg_end_n;
  reg wk_wait_q;
  reg wk_first_q;
  reg [1:0] wk_kind_q;
  reg [CELL_W-1:0] wk_cur_q;
  reg [CELL_W-1:0] wk_chain_last_q;
  reg [CELL_W-1:0] wk_seg_last_q;
  reg [CELL_W-1:0] wk_next_first_q;
  reg [CELL_W-1:0] wk_next_last_q;
  reg [CELL_W-1:0] fl_tail_q;
  reg rd_link_q;
  reg rd_pnext_q;
  reg rd_fnext_q;
  reg [CELL_W:0] wk_segs_q;
  reg wk_more_q;

  wire pf_in_ready;
  wire emit;
  wire at_chain_end;
  wire at_seg_end;
  wire more_segs;
  wire kind_seq;
  wire rd_link;
  wire rd_pnext;
  wire rd_fnext;
  wire going_empty;
  wire [CELL_W-1:0] link_rdata;
  wire [2*CELL_W-1:0] hn_rdata;
  wire [2*CELL_W-1:0] an_rdata;
  wire [SEG_W-1:0] fn_rdata;
  wire [2*CELL_W-1:0] pnext_rdata;
  wire fn_wr_en;

  assign emit = wk_valid_q && !wk_wait_q && pf_in_ready;
  assign kind_seq = (wk_kind_q == SEG_SEQ);
  assign at_chain_end = wk_chain_end_q;
  assign at_seg_end = wk_seg_end_q;
  assign more_segs = wk_more_q;
  assign rd_link = emit && !at_chain_end && !kind_seq;
  assign rd_pnext = emit && wk_first_q && !kind_seq && (wk_chain_last_q != wk_seg_last_q);
  assign rd_fnext = emit && at_seg_end && more_segs;
  assign going_empty = emit && at_seg_end && !more_segs;
  assign pnext_rdata = (wk_kind_q == SEG_HELD) ? hn_rdata : an_rdata;
  assign fn_wr_en = spl_fire && wk_valid_q && !going_empty;

  // next walker state
  always @(*) begin
    wk_valid_n = wk_valid_q;
    wk_wait_n = wk_wait_q;
    wk_first_n = wk_first_q;
    wk_kind_n = wk_kind_q;
    wk_cur_n = wk_cur_q;
    wk_chain_last_n = wk_chain_last_q;
    wk_seg_last_n = wk_seg_last_q;
    wk_next_first_n = wk_next_first_q;
    wk_next_last_n = wk_next_last_q;

    // step
    if (wk_wait_q) begin
      wk_wait_n = 1'b0;
      if (rd_pnext_q) begin
        wk_next_first_n = pnext_rdata[CELL_W+:CELL_W];
        wk_next_last_n  = pnext_rdata[0+:CELL_W];
      end
      if (rd_link_q) begin
        wk_cur_n   = link_rdata;
        wk_first_n = 1'b0;
      end else if (rd_fnext_q) begin
        wk_kind_n = fn_rdata[3*CELL_W+:2];
        wk_cur_n = fn_rdata[2*CELL_W+:CELL_W];
        wk_chain_last_n = fn_rdata[CELL_W+:CELL_W];
        wk_seg_last_n = fn_rdata[0+:CELL_W];
        wk_first_n = 1'b1;
      end else begin
        wk_cur_n = pnext_rdata[CELL_W+:CELL_W];
        wk_chain_last_n = pnext_rdata[0+:CELL_W];
        wk_first_n = 1'b1;
      end
    end else if (emit) begin
      if (rd_link || rd_pnext || rd_fnext) begin
        wk_wait_n = 1'b1;
      end else if (going_empty) begin
        wk_valid_n = 1'b0;
      end else if (kind_seq) begin
        wk_cur_n   = wk_cur_q + 1'b1;
        wk_first_n = 1'b0;
      end else begin
        wk_cur_n = wk_next_first_q;
        wk_chain_last_n = wk_next_last_q;
        wk_first_n = 1'b1;
      end
    end

    wk_chain_end_n = (wk_cur_n == wk_chain_last_n);
    wk_seg_end_n   = (wk_cur_n == wk_seg_last_n);

    // Splice onto the tail, or restart an empty list. A restart takes end
    // tests made on each splice source before the splice arbitration.
    if (spl_fire && (!wk_valid_q || going_empty)) begin
      wk_chain_end_n = spl_chain_end;
      wk_seg_end_n = spl_seg_end;
      wk_valid_n = 1'b1;
      wk_wait_n = 1'b0;
      wk_first_n = 1'b1;
      wk_kind_n = spl_kind;
      wk_cur_n = spl_head_first;
      wk_chain_last_n = spl_head_last;
      wk_seg_last_n = spl_tail_last;
    end
  end

  // The end tests of the current cell are registered, and the RAMs are
  // addressed from a copy of the cell register, so the wide address load
  // stays off the walker's own decisions. The copy holds during a wait,
  // when nothing is read, which also keeps synthesis from merging it with
  // the cell register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_valid_q <= 1'b1;
      wk_wait_q <= 1'b0;
      wk_first_q <= 1'b1;
      wk_kind_q <= SEG_SEQ;
      wk_cur_q <= {CELL_W{1'b0}};
      wk_addr_q <= {CELL_W{1'b0}};
      wk_chain_last_q <= CELL_LAST;
      wk_seg_last_q <= CELL_LAST;
      wk_chain_end_q <= 1'b0;
      wk_seg_end_q <= 1'b0;
      wk_next_first_q <= {CELL_W{1'b0}};
      wk_next_last_q <= {CELL_W{1'b0}};
      fl_tail_q <= CELL_LAST;
      rd_link_q <= 1'b0;
      rd_pnext_q <= 1'b0;
      rd_fnext_q <= 1'b0;
    end else begin
      rd_link_q  <= rd_link;
      rd_pnext_q <= rd_pnext;
      rd_fnext_q <= rd_fnext;
      wk_valid_q <= wk_valid_n;
      wk_wait_q  <= wk_wait_n;
      wk_first_q <= wk_first_n;
      wk_kind_q  <= wk_kind_n;
      wk_cur_q   <= wk_cur_n;
      if (!wk_wait_n) begin
        wk_addr_q <= wk_cur_n;
      end
      wk_chain_last_q <= wk_chain_last_n;
      wk_seg_last_q <= wk_seg_last_n;
      wk_chain_end_q <= wk_chain_end_n;
      wk_seg_end_q <= wk_seg_end_n;
      wk_next_first_q <= wk_next_first_n;
      wk_next_last_q <= wk_next_last_n;
      if (spl_fire) begin
        fl_tail_q <= spl_tail_last;
      end
    end
  end

  // segments on the list behind the walker's own, counted so that the test
  // for more segments is a register rather than a compare with the tail
  reg [CELL_W:0] wk_segs_n;

  always @(*) begin
    wk_segs_n = wk_segs_q;
    if (spl_fire && (!wk_valid_q || going_empty)) begin
      wk_segs_n = {(CELL_W + 1) {1'b0}};
    end else if (spl_fire && !rd_fnext) begin
      wk_segs_n = wk_segs_q + 1'b1;
    end else if (!spl_fire && rd_fnext) begin
      wk_segs_n = wk_segs_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_segs_q <= {(CELL_W + 1) {1'b0}};
      wk_more_q <= 1'b0;
    end else begin
      wk_segs_q <= wk_segs_n;
      wk_more_q <= (wk_segs_n != {(CELL_W + 1) {1'b0}});
    end
  end

  // link copies read by the walker
  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(CELL_W)
  ) u_link_ram (
      .clk    (clk),
      .rd_en  (rd_link),
      .rd_addr(wk_addr_q),
      .rd_data(link_rdata),
      .wr_en  (lk_wr_en),
      .wr_addr(lk_wr_addr),
      .wr_data(lk_wr_data)
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(2 * CELL_W)
  ) u_held_next_ram (
      .clk    (clk),
      .rd_en  (rd_pnext),
      .rd_addr(wk_addr_q),
      .rd_data(hn_rdata),
      .wr_en  (hn_wr_en),
      .wr_addr(hn_wr_addr),
      .wr_data(hn_wr_data)
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(2 * CELL_W)
  ) u_apply_next_ram (
      .clk    (clk),
      .rd_en  (rd_pnext),
      .rd_addr(wk_addr_q),
      .rd_data(an_rdata),
      .wr_en  (an_wr_en),
      .wr_addr(an_wr_addr),
      .wr_data(an_wr_data)
  );

  // segment links, indexed by a segment's last cell
  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(SEG_W)
  ) u_free_next_ram (
      .clk    (clk),
      .rd_en  (rd_fnext),
      .rd_addr(wk_addr_q),
      .rd_data(fn_rdata),
      .wr_en  (fn_wr_en),
      .wr_addr(fl_tail_q),
      .wr_data({spl_kind, spl_head_first, spl_head_last, spl_tail_last})
  );

  // prefetch and offers
  wire pf_out_valid;
  wire [CELL_W-1:0] pf_out_data;
  wire [2:0] pf_count;
  wire unused_pf_count = ^pf_count;
  reg pf_pop;
  reg [AW_N_LINE-1:0] off_valid_q;
  reg [AW_N_LINE*CELL_W-1:0] off_cell_q;
  reg [AW_N_LINE-1:0] off_load;

  aw_fifo #(
      .DEPTH(PF_DEPTH),
      .WIDTH(CELL_W)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (pf_in_ready),
      .in_data  (wk_cur_q),
      .out_valid(pf_out_valid),
      .out_ready(pf_pop),
      .out_data (pf_out_data),
      .count    (pf_count)
  );

  always @(*) begin
    off_load = {AW_N_LINE{1'b0}};
    pf_pop   = 1'b0;
    for (i = AW_N_LINE - 1; i >= 0; i = i - 1) begin
      if (pf_out_valid && (!off_valid_q[i] || rx_free_take[i])) begin
        off_load = {AW_N_LINE{1'b0}};
        off_load[i] = 1'b1;
        pf_pop = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_valid_q <= {AW_N_LINE{1'b0}};
      off_cell_q  <= {(AW_N_LINE * CELL_W) {1'b0}};
    end else begin
      for (i = 0; i < AW_N_LINE; i = i + 1) begin
        if (off_load[i]) begin
          off_valid_q[i] <= 1'b1;
          off_cell_q[i*CELL_W+:CELL_W] <= pf_out_data;
        end else if (rx_free_take[i]) begin
          off_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  assign pb_rx_free_valid = off_valid_q;
  assign pb_rx_free_cell  = off_cell_q;

  // occupancy
  reg [CELL_W:0] used_q;
  reg watermark_q;
  reg [1:0] take_count;

  always @(*) begin
    take_count = 2'd0;
    for (i = 0; i < AW_N_LINE; i = i + 1) begin
      if (rx_free_take[i] && off_valid_q[i]) begin
        take_count = take_count + 2'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= {(CELL_W + 1) {1'b0}};
      watermark_q <= 1'b0;
    end else begin
      used_q <= used_q + {{(CELL_W - 1) {1'b0}}, take_count} - (spl_fire ? spl_cells : {(CELL_W + 1) {1'b0}});
      watermark_q <= (used_q >= WATERMARK);
    end
  end

  assign pb_used_cells = used_q;
  assign pb_watermark  = watermark_q;

endmodule
