module aw_pkt_queue (
    clk,
    rst_n,
    pop_en,
    pop_idx,
    next_en,
    next_idx,
    next_first,
    next_last,
    next_cells,
    clr_en,
    clr_idx,
    app_en,
    app_idx,
    app_first,
    app_last,
    app_cells,
    link_en,
    link_addr,
    q_valid,
    q_pend,
    q_single,
    q_head_first,
    q_head_last,
    q_head_cells,
    q_tail_first,
    q_tail_last,
    q_cells,
    q_valid_next,
    q_avail_next,
    q_npkt_next
);

  parameter integer N_LIST = 32;
  parameter integer IDX_W = 5;
  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer CNT_W = AW_MCNT_W;
  localparam integer LC_W = CELL_W + 1;
  localparam [LC_W-1:0] LC_ONE = {{(LC_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // pop of a head, and the head after it a cycle later
  input wire pop_en;
  input wire [IDX_W-1:0] pop_idx;
  input wire next_en;
  input wire [IDX_W-1:0] next_idx;
  input wire [CELL_W-1:0] next_first;
  input wire [CELL_W-1:0] next_last;
  input wire [CNT_W-1:0] next_cells;

  // whole-list free and append
  input wire clr_en;
  input wire [IDX_W-1:0] clr_idx;
  input wire app_en;
  input wire [IDX_W-1:0] app_idx;
  input wire [CELL_W-1:0] app_first;
  input wire [CELL_W-1:0] app_last;
  input wire [CNT_W-1:0] app_cells;

  // link write from the old tail to an appended packet
  output reg link_en;
  output reg [CELL_W-1:0] link_addr;

  // list state
  output wire [N_LIST-1:0] q_valid;
  output wire [N_LIST-1:0] q_pend;
  output wire [N_LIST-1:0] q_single;
  output wire [N_LIST*CELL_W-1:0] q_head_first;
  output wire [N_LIST*CELL_W-1:0] q_head_last;
  output wire [N_LIST*CNT_W-1:0] q_head_cells;
  output wire [N_LIST*CELL_W-1:0] q_tail_first;
  output wire [N_LIST*CELL_W-1:0] q_tail_last;
  output wire [N_LIST*LC_W-1:0] q_cells;
  output wire [N_LIST-1:0] q_valid_next;
  output wire [N_LIST-1:0] q_avail_next;
  output wire [N_LIST*LC_W-1:0] q_npkt_next;

  reg [N_LIST-1:0] valid_q;
  reg [N_LIST-1:0] pend_q;
  reg [N_LIST-1:0] single_q;
  reg [N_LIST*CELL_W-1:0] head_first_q;
  reg [N_LIST*CELL_W-1:0] head_last_q;
  reg [N_LIST*CNT_W-1:0] head_cells_q;
  reg [N_LIST*CELL_W-1:0] tail_first_q;
  reg [N_LIST*CELL_W-1:0] tail_last_q;
  reg [N_LIST*LC_W-1:0] cells_q;
  reg [N_LIST*LC_W-1:0] npkt_q;

  reg [N_LIST-1:0] valid_n;
  reg [N_LIST-1:0] pend_n;
  reg [N_LIST-1:0] single_n;
  reg [N_LIST*CELL_W-1:0] head_first_n;
  reg [N_LIST*CELL_W-1:0] head_last_n;
  reg [N_LIST*CNT_W-1:0] head_cells_n;
  reg [N_LIST*CELL_W-1:0] tail_first_n;
  reg [N_LIST*CELL_W-1:0] tail_last_n;
  reg [N_LIST*LC_W-1:0] cells_n;
  reg [N_LIST*LC_W-1:0] npkt_n;

  integer k;

  // The packet counts are padded before they are cut to the list count, so
  // that a buffer of fewer than 32 cells elaborates.
  wire [LC_W+CNT_W-1:0] pop_cells_pad = {{LC_W{1'b0}}, head_cells_q[pop_idx*CNT_W+:CNT_W]};
  wire [LC_W+CNT_W-1:0] app_cells_pad = {{LC_W{1'b0}}, app_cells};
  wire unused_cells_pad;
  assign unused_cells_pad = &{1'b0, pop_cells_pad[LC_W+CNT_W-1:LC_W], app_cells_pad[LC_W+CNT_W-1:LC_W]};

  // one cycle's changes in the order pop, next head, free, append
  always @(*) begin
    valid_n = valid_q;
    pend_n = pend_q;
    head_first_n = head_first_q;
    head_last_n = head_last_q;
    head_cells_n = head_cells_q;
    tail_first_n = tail_first_q;
    tail_last_n = tail_last_q;
    cells_n = cells_q;
    npkt_n = npkt_q;
    link_en = 1'b0;
    link_addr = tail_first_q[app_idx*CELL_W+:CELL_W];

    if (pop_en) begin
      if (single_q[pop_idx]) begin
        valid_n[pop_idx] = 1'b0;
      end else begin
        pend_n[pop_idx] = 1'b1;
      end
      cells_n[pop_idx*LC_W+:LC_W] = cells_q[pop_idx*LC_W+:LC_W] - pop_cells_pad[LC_W-1:0];
      npkt_n[pop_idx*LC_W+:LC_W]  = npkt_q[pop_idx*LC_W+:LC_W] - LC_ONE;
    end

    if (next_en) begin
      pend_n[next_idx] = 1'b0;
      head_first_n[next_idx*CELL_W+:CELL_W] = next_first;
      head_last_n[next_idx*CELL_W+:CELL_W] = next_last;
      head_cells_n[next_idx*CNT_W+:CNT_W] = next_cells;
    end

    if (clr_en) begin
      valid_n[clr_idx] = 1'b0;
      pend_n[clr_idx] = 1'b0;
      cells_n[clr_idx*LC_W+:LC_W] = {LC_W{1'b0}};
      npkt_n[clr_idx*LC_W+:LC_W] = {LC_W{1'b0}};
    end

    if (app_en) begin
      if (valid_n[app_idx]) begin
        link_en = 1'b1;
      end else begin
        head_first_n[app_idx*CELL_W+:CELL_W] = app_first;
        head_last_n[app_idx*CELL_W+:CELL_W]  = app_last;
        head_cells_n[app_idx*CNT_W+:CNT_W]   = app_cells;
      end
      valid_n[app_idx] = 1'b1;
      tail_first_n[app_idx*CELL_W+:CELL_W] = app_first;
      tail_last_n[app_idx*CELL_W+:CELL_W] = app_last;
      cells_n[app_idx*LC_W+:LC_W] = cells_n[app_idx*LC_W+:LC_W] + app_cells_pad[LC_W-1:0];
      npkt_n[app_idx*LC_W+:LC_W] = npkt_n[app_idx*LC_W+:LC_W] + LC_ONE;
    end

    // a pop learns from this flag whether it empties the list
    for (k = 0; k < N_LIST; k = k + 1) begin
      single_n[k] = (npkt_n[k*LC_W+:LC_W] == LC_ONE);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {N_LIST{1'b0}};
      pend_q <= {N_LIST{1'b0}};
      single_q <= {N_LIST{1'b0}};
      head_first_q <= {(N_LIST * CELL_W) {1'b0}};
      head_last_q <= {(N_LIST * CELL_W) {1'b0}};
      head_cells_q <= {(N_LIST * CNT_W) {1'b0}};
      tail_first_q <= {(N_LIST * CELL_W) {1'b0}};
      tail_last_q <= {(N_LIST * CELL_W) {1'b0}};
      cells_q <= {(N_LIST * LC_W) {1'b0}};
      npkt_q <= {(N_LIST * LC_W) {1'b0}};
    end else begin
      valid_q <= valid_n;
      pend_q <= pend_n;
      single_q <= single_n;
      head_first_q <= head_first_n;
      head_last_q <= head_last_n;
      head_cells_q <= head_cells_n;
      tail_first_q <= tail_first_n;
      tail_last_q <= tail_last_n;
      cells_q <= cells_n;
      npkt_q <= npkt_n;
    end
  end

  assign q_valid = valid_q;
  assign q_pend = pend_q;
  assign q_single = single_q;
  assign q_head_first = head_first_q;
  assign q_head_last = head_last_q;
  assign q_head_cells = head_cells_q;
  assign q_tail_first = tail_first_q;
  assign q_tail_last = tail_last_q;
  assign q_cells = cells_q;
  assign q_valid_next = valid_n;
  assign q_avail_next = valid_n & ~pend_n;
  assign q_npkt_next = npkt_n;

endmodule
