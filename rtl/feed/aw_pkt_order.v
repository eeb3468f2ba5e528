module aw_pkt_order (
    clk,
    rst_n,
    op_slot,
    open_en,
    open_chan,
    open_ahead,
    open_ahead_zero,
    done_en,
    free_en,
    flush_en,
    flush_chan,
    apop_en,
    apop_chan,
    gap_valid,
    gap_avail_next,
    apply_avail_next,
    drop_room,
    op_mapped,
    op_list,
    drop_en,
    drop_list,
    list_busy,
    chan_ready,
    chan_from_gap,
    chan_list
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"
  `include "aw_pkt_gap.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer LC_W = CELL_W + 1;
  localparam [LC_W-1:0] LC_ONE = {{(LC_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // list ops of the update stage, all naming the slot op_slot
  input wire [AW_GAP_W-1:0] op_slot;
  input wire open_en;
  input wire [AW_CHAN_W-1:0] open_chan;
  input wire [LC_W-1:0] open_ahead;
  input wire open_ahead_zero;
  input wire done_en;
  input wire free_en;
  input wire flush_en;
  input wire [AW_CHAN_W-1:0] flush_chan;

  // pop of an apply queue head
  input wire apop_en;
  input wire [AW_CHAN_W-1:0] apop_chan;

  // list state
  input wire [PB_GAP_LISTS-1:0] gap_valid;
  input wire [PB_GAP_LISTS-1:0] gap_avail_next;
  input wire [AW_N_CHAN-1:0] apply_avail_next;

  // the free queue can take a dropped list this cycle
  input wire drop_room;

  // gap list of the update stage's slot
  output wire op_mapped;
  output wire [PB_GAP_LIST_W-1:0] op_list;

  // a dropped list leaves through the free queue
  output wire drop_en;
  output wire [PB_GAP_LIST_W-1:0] drop_list;

  // per list and per channel
  output wire [PB_GAP_LISTS-1:0] list_busy;
  output wire [AW_N_CHAN-1:0] chan_ready;
  output wire [AW_N_CHAN-1:0] chan_from_gap;
  output wire [AW_N_CHAN*PB_GAP_LIST_W-1:0] chan_list;

  // a slot names its gap list from GAP_OPEN to GAP_DONE or FREE_GAP
  reg [AW_N_GAP-1:0] map_valid_q;
  reg [AW_N_GAP*PB_GAP_LIST_W-1:0] map_list_q;

  // per list: in its channel's order, done, waiting to be dropped, channel,
  // apply packets ahead of it, and the lists of its channel opened before it
  reg [PB_GAP_LISTS-1:0] open_q;
  reg [PB_GAP_LISTS-1:0] done_q;
  reg [PB_GAP_LISTS-1:0] drop_q;
  reg [PB_GAP_LISTS-1:0] zero_q;
  reg [PB_GAP_LISTS*AW_CHAN_W-1:0] chan_q;
  reg [PB_GAP_LISTS*LC_W-1:0] ahead_q;
  reg [PB_GAP_LISTS*PB_GAP_LISTS-1:0] before_q;

  reg [AW_N_GAP-1:0] map_valid_n;
  reg [AW_N_GAP*PB_GAP_LIST_W-1:0] map_list_n;
  reg [PB_GAP_LISTS-1:0] open_n;
  reg [PB_GAP_LISTS-1:0] done_n;
  reg [PB_GAP_LISTS-1:0] drop_n;
  reg [PB_GAP_LISTS-1:0] zero_n;
  reg [PB_GAP_LISTS*AW_CHAN_W-1:0] chan_n;
  reg [PB_GAP_LISTS*LC_W-1:0] ahead_n;
  reg [PB_GAP_LISTS*PB_GAP_LISTS-1:0] before_n;
  reg [PB_GAP_LISTS-1:0] remove;
  reg [PB_GAP_LISTS-1:0] keep;
  reg [PB_GAP_LISTS-1:0] same_chan;
  reg [PB_GAP_LISTS-1:0] to_drop;
  reg [PB_GAP_LISTS-1:0] head_n;
  reg [PB_GAP_LIST_W-1:0] alloc_list;
  reg alloc_found;
  reg [PB_GAP_LIST_W-1:0] drop_pick;
  reg drop_found;

  integer l;
  integer c;
  integer g;

  assign op_mapped = map_valid_q[op_slot];
  assign op_list   = map_list_q[op_slot*PB_GAP_LIST_W+:PB_GAP_LIST_W];

  // a new gap takes the lowest idle list, and a dropped list leaves by the
  // lowest index first
  always @(*) begin
    alloc_list  = {PB_GAP_LIST_W{1'b0}};
    alloc_found = 1'b0;
    drop_pick   = {PB_GAP_LIST_W{1'b0}};
    drop_found  = 1'b0;
    for (l = PB_GAP_LISTS - 1; l >= 0; l = l - 1) begin
      if (!open_q[l] && !drop_q[l]) begin
        alloc_list  = l[PB_GAP_LIST_W-1:0];
        alloc_found = 1'b1;
      end
      if (drop_q[l]) begin
        drop_pick  = l[PB_GAP_LIST_W-1:0];
        drop_found = 1'b1;
      end
    end
  end

  assign drop_en   = drop_found && drop_room;
  assign drop_list = drop_pick;

  // a done list leaves its channel's order once drained, a freed one at
  // once, and FREE_APPLY drops the channel's done lists that still hold
  // packets
  always @(*) begin
    for (l = 0; l < PB_GAP_LISTS; l = l + 1) begin
      to_drop[l] = flush_en && open_q[l] && done_q[l] && gap_valid[l] &&
          (chan_q[l*AW_CHAN_W+:AW_CHAN_W] == flush_chan);
      remove[l] = (open_q[l] && done_q[l] && !gap_valid[l]) || to_drop[l] ||
          (free_en && op_mapped && (op_list == l[PB_GAP_LIST_W-1:0]));
      same_chan[l] = (chan_q[l*AW_CHAN_W+:AW_CHAN_W] == open_chan);
    end
    keep = open_q & ~remove;
  end

  always @(*) begin
    map_valid_n = map_valid_q;
    map_list_n = map_list_q;
    open_n = keep;
    done_n = done_q;
    drop_n = drop_q | to_drop;
    zero_n = zero_q;
    chan_n = chan_q;
    ahead_n = ahead_q;
    before_n = before_q;

    if (drop_en) begin
      drop_n[drop_pick] = 1'b0;
    end

    if (done_en || free_en) begin
      map_valid_n[op_slot] = 1'b0;
    end

    for (l = 0; l < PB_GAP_LISTS; l = l + 1) begin
      before_n[l*PB_GAP_LISTS+:PB_GAP_LISTS] = before_q[l*PB_GAP_LISTS+:PB_GAP_LISTS] & ~remove;

      if (done_en && op_mapped && (op_list == l[PB_GAP_LIST_W-1:0])) begin
        done_n[l] = 1'b1;
      end

      // every apply pop of the channel passes one packet ahead of the gap
      if (apop_en && open_q[l] && !zero_q[l] && (chan_q[l*AW_CHAN_W+:AW_CHAN_W] == apop_chan)) begin
        ahead_n[l*LC_W+:LC_W] = ahead_q[l*LC_W+:LC_W] - LC_ONE;
        zero_n[l] = (ahead_q[l*LC_W+:LC_W] == LC_ONE);
      end

      if (flush_en && (chan_q[l*AW_CHAN_W+:AW_CHAN_W] == flush_chan)) begin
        ahead_n[l*LC_W+:LC_W] = {LC_W{1'b0}};
        zero_n[l] = 1'b1;
      end

      if (open_en && alloc_found && (alloc_list == l[PB_GAP_LIST_W-1:0])) begin
        open_n[l] = 1'b1;
        done_n[l] = 1'b0;
        zero_n[l] = open_ahead_zero;
        chan_n[l*AW_CHAN_W+:AW_CHAN_W] = open_chan;
        ahead_n[l*LC_W+:LC_W] = open_ahead;
        before_n[l*PB_GAP_LISTS+:PB_GAP_LISTS] = keep & same_chan;
      end
    end

    if (open_en && alloc_found) begin
      map_valid_n[op_slot] = 1'b1;
      map_list_n[op_slot*PB_GAP_LIST_W+:PB_GAP_LIST_W] = alloc_list;
    end

    // the first open list of a channel with nothing ahead holds its head
    for (l = 0; l < PB_GAP_LISTS; l = l + 1) begin
      head_n[l] = open_n[l] && zero_n[l] &&
          (before_n[l*PB_GAP_LISTS+:PB_GAP_LISTS] == {PB_GAP_LISTS{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= {AW_N_GAP{1'b0}};
      map_list_q <= {(AW_N_GAP * PB_GAP_LIST_W) {1'b0}};
      open_q <= {PB_GAP_LISTS{1'b0}};
      done_q <= {PB_GAP_LISTS{1'b0}};
      drop_q <= {PB_GAP_LISTS{1'b0}};
      zero_q <= {PB_GAP_LISTS{1'b0}};
      chan_q <= {(PB_GAP_LISTS * AW_CHAN_W) {1'b0}};
      ahead_q <= {(PB_GAP_LISTS * LC_W) {1'b0}};
      before_q <= {(PB_GAP_LISTS * PB_GAP_LISTS) {1'b0}};
    end else begin
      map_valid_q <= map_valid_n;
      map_list_q <= map_list_n;
      open_q <= open_n;
      done_q <= done_n;
      drop_q <= drop_n;
      zero_q <= zero_n;
      chan_q <= chan_n;
      ahead_q <= ahead_n;
      before_q <= before_n;
    end
  end

  // channel readiness and the source of its next pop
  reg [AW_N_CHAN-1:0] blocked;
  reg [AW_N_CHAN-1:0] gap_ready;
  reg [AW_N_CHAN*PB_GAP_LIST_W-1:0] head_list;
  reg [AW_N_CHAN-1:0] ready_q;
  reg [AW_N_CHAN-1:0] from_gap_q;
  reg [AW_N_CHAN*PB_GAP_LIST_W-1:0] list_q;

  always @(*) begin
    blocked   = {AW_N_CHAN{1'b0}};
    gap_ready = {AW_N_CHAN{1'b0}};
    head_list = {(AW_N_CHAN * PB_GAP_LIST_W) {1'b0}};
    for (c = 0; c < AW_N_CHAN; c = c + 1) begin
      for (g = 0; g < PB_GAP_LISTS; g = g + 1) begin
        if (head_n[g] && (chan_n[g*AW_CHAN_W+:AW_CHAN_W] == c[AW_CHAN_W-1:0])) begin
          blocked[c] = 1'b1;
          gap_ready[c] = gap_avail_next[g];
          head_list[c*PB_GAP_LIST_W+:PB_GAP_LIST_W] = g[PB_GAP_LIST_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {AW_N_CHAN{1'b0}};
      from_gap_q <= {AW_N_CHAN{1'b0}};
      list_q <= {(AW_N_CHAN * PB_GAP_LIST_W) {1'b0}};
    end else begin
      ready_q <= gap_ready | (~blocked & apply_avail_next);
      from_gap_q <= blocked;
      list_q <= head_list;
    end
  end

  assign list_busy = open_q | drop_q;
  assign chan_ready = ready_q;
  assign chan_from_gap = from_gap_q;
  assign chan_list = list_q;

endmodule
