module aw_pkt_release (
    clk,
    rst_n,
    lop_accept,
    lop_code,
    b_valid,
    b_code,
    c_free_pkt,
    c_free_held,
    c_free_apply,
    c_free_gap,
    c_gap_append,
    c_pkt,
    c_last,
    c_cells,
    c_chan,
    op_mapped,
    op_list,
    drop_en,
    drop_list,
    drop_room,
    hd_valid,
    hd_head_first,
    hd_head_last,
    hd_tail_last,
    hd_cells,
    aq_valid,
    aq_head_first,
    aq_head_last,
    aq_tail_last,
    aq_cells,
    gq_valid,
    gq_head_first,
    gq_head_last,
    gq_tail_last,
    gq_cells,
    lop_room,
    op_spl_valid,
    op_spl_kind,
    op_spl_head_first,
    op_spl_head_last,
    op_spl_tail_last,
    op_spl_cells,
    op_spl_ready
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"
  `include "aw_pkt_gap.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer LC_W = CELL_W + 1;
  localparam integer SPL_W = 2 + 3 * CELL_W + CELL_W + 1;
  localparam integer SPL_DEPTH = 4;
  localparam [2:0] SPL_CREDIT = SPL_DEPTH[2:0];

  // segment kinds
  localparam [1:0] SEG_HELD = 2'd0;
  localparam [1:0] SEG_APPLY = 2'd1;

  input wire clk;
  input wire rst_n;

  // ops in stages a and b
  input wire lop_accept;
  input wire [AW_LOP_W-1:0] lop_code;
  input wire b_valid;
  input wire [AW_LOP_W-1:0] b_code;

  // stage c
  input wire c_free_pkt;
  input wire c_free_held;
  input wire c_free_apply;
  input wire c_free_gap;
  input wire c_gap_append;
  input wire [CELL_W-1:0] c_pkt;
  input wire [CELL_W-1:0] c_last;
  input wire [LC_W-1:0] c_cells;
  input wire [AW_CHAN_W-1:0] c_chan;

  // gap list of stage c, and a dropped list
  input wire op_mapped;
  input wire [PB_GAP_LIST_W-1:0] op_list;
  input wire drop_en;
  input wire [PB_GAP_LIST_W-1:0] drop_list;
  output wire drop_room;

  // held list of stage c
  input wire hd_valid;
  input wire [CELL_W-1:0] hd_head_first;
  input wire [CELL_W-1:0] hd_head_last;
  input wire [CELL_W-1:0] hd_tail_last;
  input wire [LC_W-1:0] hd_cells;

  // apply queues
  input wire [AW_N_CHAN-1:0] aq_valid;
  input wire [AW_N_CHAN*CELL_W-1:0] aq_head_first;
  input wire [AW_N_CHAN*CELL_W-1:0] aq_head_last;
  input wire [AW_N_CHAN*CELL_W-1:0] aq_tail_last;
  input wire [AW_N_CHAN*LC_W-1:0] aq_cells;

  // gap lists
  input wire [PB_GAP_LISTS-1:0] gq_valid;
  input wire [PB_GAP_LISTS*CELL_W-1:0] gq_head_first;
  input wire [PB_GAP_LISTS*CELL_W-1:0] gq_head_last;
  input wire [PB_GAP_LISTS*CELL_W-1:0] gq_tail_last;
  input wire [PB_GAP_LISTS*LC_W-1:0] gq_cells;

  // room for every free op in flight and one more
  output wire lop_room;

  // list frees
  output wire op_spl_valid;
  output wire [1:0] op_spl_kind;
  output wire [CELL_W-1:0] op_spl_head_first;
  output wire [CELL_W-1:0] op_spl_head_last;
  output wire [CELL_W-1:0] op_spl_tail_last;
  output wire [CELL_W:0] op_spl_cells;
  input wire op_spl_ready;

  function is_free_op;
    input [AW_LOP_W-1:0] code;
    begin
      is_free_op = (code == AW_LOP_FREE_PKT) || (code == AW_LOP_FREE_HELD) ||
          (code == AW_LOP_FREE_APPLY) || (code == AW_LOP_FREE_GAP) || (code == AW_LOP_GAP_APPEND);
    end
  endfunction

  wire a_free = lop_accept && is_free_op(lop_code);
  wire b_free = b_valid && is_free_op(b_code);
  wire [PB_GAP_LIST_W-1:0] gap_clr_list = drop_en ? drop_list : op_list;

  // A gap list dropped by FREE_APPLY leaves in a cycle when the free queue is
  // empty and no free op is in flight, so it never takes room an accepted op
  // counts on.
  reg spl_push_c;
  reg spl_push;
  reg [SPL_W-1:0] spl_in_data;
  wire [2:0] spl_count;

  assign drop_room = !spl_push_c && (spl_count == 3'd0) && !a_free && !b_free;

  always @(*) begin
    spl_push_c  = 1'b0;
    spl_in_data = {SEG_APPLY, c_pkt, c_last, c_last, c_cells};
    // a fill for a slot that names no gap is freed rather than lost
    if (c_free_pkt || (c_gap_append && !op_mapped)) begin
      spl_push_c = 1'b1;
    end
    if (c_free_held) begin
      spl_push_c  = hd_valid;
      spl_in_data = {SEG_HELD, hd_head_first, hd_head_last, hd_tail_last, hd_cells};
    end
    if (c_free_apply) begin
      spl_push_c = aq_valid[c_chan];
      spl_in_data = {
        SEG_APPLY,
        aq_head_first[c_chan*CELL_W+:CELL_W],
        aq_head_last[c_chan*CELL_W+:CELL_W],
        aq_tail_last[c_chan*CELL_W+:CELL_W],
        aq_cells[c_chan*LC_W+:LC_W]
      };
    end
    if (c_free_gap) begin
      spl_push_c = op_mapped && gq_valid[op_list];
    end
    if (c_free_gap || drop_en) begin
      spl_in_data = {
        SEG_APPLY,
        gq_head_first[gap_clr_list*CELL_W+:CELL_W],
        gq_head_last[gap_clr_list*CELL_W+:CELL_W],
        gq_tail_last[gap_clr_list*CELL_W+:CELL_W],
        gq_cells[gap_clr_list*LC_W+:LC_W]
      };
    end
    spl_push = spl_push_c || drop_en;
  end

  wire spl_in_ready;
  wire unused_spl_in_ready = spl_in_ready;
  wire [SPL_W-1:0] spl_out_data;

  aw_fifo #(
      .DEPTH(SPL_DEPTH),
      .WIDTH(SPL_W)
  ) u_free_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spl_push),
      .in_ready (spl_in_ready),
      .in_data  (spl_in_data),
      .out_valid(op_spl_valid),
      .out_ready(op_spl_ready),
      .out_data (spl_out_data),
      .count    (spl_count)
  );

  assign op_spl_kind = spl_out_data[SPL_W-1-:2];
  assign op_spl_head_first = spl_out_data[LC_W+2*CELL_W+:CELL_W];
  assign op_spl_head_last = spl_out_data[LC_W+CELL_W+:CELL_W];
  assign op_spl_tail_last = spl_out_data[LC_W+:CELL_W];
  assign op_spl_cells = spl_out_data[0+:LC_W];

  // ops are never stalled once accepted, so ready is withheld while the free
  // queue could not take every free op in flight
  reg [2:0] free_inflight;

  always @(*) begin
    free_inflight = spl_count;
    if (a_free) begin
      free_inflight = free_inflight + 3'd1;
    end
    if (b_free) begin
      free_inflight = free_inflight + 3'd1;
    end
    if (spl_push) begin
      free_inflight = free_inflight + 3'd1;
    end
  end

  assign lop_room = (free_inflight < SPL_CREDIT);

endmodule
