module aw_pkt_lists (
    clk,
    rst_n,
    seq_lop_valid,
    pb_lop_ready,
    seq_lop_code,
    seq_lop_pkt,
    seq_lop_chan,
    seq_lop_epoch,
    seq_lop_slot,
    fw_pkt,
    fw_hit,
    fw_cells,
    fw_last,
    dw_en,
    dw_addr,
    dw_chan,
    dw_seq,
    dw_mcnt,
    dw_cells,
    dw_last,
    pb_chan_ready,
    dec_pop_valid,
    pb_pop_ready,
    dec_pop_chan,
    job_valid,
    job_first,
    job_last,
    job_chan,
    job_seq,
    job_mcnt,
    job_epoch,
    job_count,
    hn_wr_en,
    hn_wr_addr,
    hn_wr_data,
    an_wr_en,
    an_wr_addr,
    an_wr_data,
    op_spl_valid,
    op_spl_kind,
    op_spl_head_first,
    op_spl_head_last,
    op_spl_tail_last,
    op_spl_cells,
    op_spl_ready,
    pb_gap_idle,
    pb_gap_opened
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"
  `include "aw_pkt_gap.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer CNT_W = AW_MCNT_W;

  input wire clk;
  input wire rst_n;

  // list ops
  input wire seq_lop_valid;
  output wire pb_lop_ready;
  input wire [AW_LOP_W-1:0] seq_lop_code;
  input wire [CELL_W-1:0] seq_lop_pkt;
  input wire [AW_CHAN_W-1:0] seq_lop_chan;
  input wire [AW_EPOCH_W-1:0] seq_lop_epoch;
  input wire [AW_GAP_W-1:0] seq_lop_slot;

  // pending descriptor lookup
  output wire [CELL_W-1:0] fw_pkt;
  input wire fw_hit;
  input wire [CNT_W-1:0] fw_cells;
  input wire [CELL_W-1:0] fw_last;

  // descriptor writes
  input wire dw_en;
  input wire [CELL_W-1:0] dw_addr;
  input wire [AW_CHAN_W-1:0] dw_chan;
  input wire [AW_SEQ_W-1:0] dw_seq;
  input wire [AW_MCNT_W-1:0] dw_mcnt;
  input wire [CNT_W-1:0] dw_cells;
  input wire [CELL_W-1:0] dw_last;

  // decoder pops
  output wire [AW_N_CHAN-1:0] pb_chan_ready;
  input wire dec_pop_valid;
  output wire pb_pop_ready;
  input wire [AW_CHAN_W-1:0] dec_pop_chan;

  // popped packets to the cell stream
  output wire job_valid;
  output wire [CELL_W-1:0] job_first;
  output wire [CELL_W-1:0] job_last;
  output wire [AW_CHAN_W-1:0] job_chan;
  output wire [AW_SEQ_W-1:0] job_seq;
  output wire [AW_MCNT_W-1:0] job_mcnt;
  output wire [AW_EPOCH_W-1:0] job_epoch;
  input wire [2:0] job_count;

  // packet link writes, copied by the free list
  output wire hn_wr_en;
  output wire [CELL_W-1:0] hn_wr_addr;
  output wire [2*CELL_W-1:0] hn_wr_data;
  output wire an_wr_en;
  output wire [CELL_W-1:0] an_wr_addr;
  output wire [2*CELL_W-1:0] an_wr_data;

  // list frees
  output wire op_spl_valid;
  output wire [1:0] op_spl_kind;
  output wire [CELL_W-1:0] op_spl_head_first;
  output wire [CELL_W-1:0] op_spl_head_last;
  output wire [CELL_W-1:0] op_spl_tail_last;
  output wire [CELL_W:0] op_spl_cells;
  input wire op_spl_ready;

  // idle gap lists, and a pulse per GAP_OPEN taken
  output wire [PB_GAP_LIST_W:0] pb_gap_idle;
  output wire pb_gap_opened;

  localparam integer JOB_DEPTH = 4;
  localparam integer LC_W = CELL_W + 1;
  localparam integer AN_W = 2 * CELL_W + CNT_W;
  localparam [3:0] JOB_CREDIT = JOB_DEPTH[3:0];

  // frees that read a list head, which a pop in flight would leave stale
  function is_list_free;
    input [AW_LOP_W-1:0] code;
    begin
      is_list_free = (code == AW_LOP_FREE_APPLY) || (code == AW_LOP_FREE_GAP);
    end
  endfunction

  // stage a: accept and read
  reg  lop_ready_q;
  wire lop_accept;

  assign lop_accept = seq_lop_valid && lop_ready_q;
  assign pb_lop_ready = lop_ready_q;
  assign fw_pkt = seq_lop_pkt;

  wire [CNT_W+CELL_W-1:0] dl_rdata;

  reg b_valid_q;
  reg [AW_LOP_W-1:0] b_code_q;
  reg [CELL_W-1:0] b_pkt_q;
  reg [AW_CHAN_W-1:0] b_chan_q;
  reg [AW_EPOCH_W-1:0] b_epoch_q;
  reg [AW_GAP_W-1:0] b_slot_q;
  reg b_fw_hit_q;
  reg [CNT_W-1:0] b_fw_cells_q;
  reg [CELL_W-1:0] b_fw_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_code_q <= {AW_LOP_W{1'b0}};
      b_pkt_q <= {CELL_W{1'b0}};
      b_chan_q <= {AW_CHAN_W{1'b0}};
      b_epoch_q <= {AW_EPOCH_W{1'b0}};
      b_slot_q <= {AW_GAP_W{1'b0}};
      b_fw_hit_q <= 1'b0;
      b_fw_cells_q <= {CNT_W{1'b0}};
      b_fw_last_q <= {CELL_W{1'b0}};
    end else begin
      b_valid_q <= lop_accept;
      if (lop_accept) begin
        b_code_q <= seq_lop_code;
        b_pkt_q <= seq_lop_pkt;
        b_chan_q <= seq_lop_chan;
        b_epoch_q <= seq_lop_epoch;
        b_slot_q <= seq_lop_slot;
        b_fw_hit_q <= fw_hit;
        b_fw_cells_q <= fw_cells;
        b_fw_last_q <= fw_last;
      end
    end
  end

  // stage b: register the reads
  reg c_valid_q;
  reg [AW_LOP_W-1:0] c_code_q;
  reg [CELL_W-1:0] c_pkt_q;
  reg [AW_CHAN_W-1:0] c_chan_q;
  reg [AW_EPOCH_W-1:0] c_epoch_q;
  reg [AW_GAP_W-1:0] c_slot_q;
  reg [CNT_W-1:0] c_cells_q;
  reg [CELL_W-1:0] c_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_code_q  <= {AW_LOP_W{1'b0}};
      c_pkt_q   <= {CELL_W{1'b0}};
      c_chan_q  <= {AW_CHAN_W{1'b0}};
      c_epoch_q <= {AW_EPOCH_W{1'b0}};
      c_slot_q  <= {AW_GAP_W{1'b0}};
      c_cells_q <= {CNT_W{1'b0}};
      c_last_q  <= {CELL_W{1'b0}};
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_code_q  <= b_code_q;
        c_pkt_q   <= b_pkt_q;
        c_chan_q  <= b_chan_q;
        c_epoch_q <= b_epoch_q;
        c_slot_q  <= b_slot_q;
        c_cells_q <= b_fw_hit_q ? b_fw_cells_q : dl_rdata[CELL_W+:CNT_W];
        c_last_q  <= b_fw_hit_q ? b_fw_last_q : dl_rdata[0+:CELL_W];
      end
    end
  end

  // stage c: op strobes
  wire c_hold = c_valid_q && (c_code_q == AW_LOP_HOLD);
  wire c_move = c_valid_q && (c_code_q == AW_LOP_MOVE_HELD);
  wire c_free_pkt = c_valid_q && (c_code_q == AW_LOP_FREE_PKT);
  wire c_free_held = c_valid_q && (c_code_q == AW_LOP_FREE_HELD);
  wire c_free_apply = c_valid_q && (c_code_q == AW_LOP_FREE_APPLY);
  wire c_free_gap = c_valid_q && (c_code_q == AW_LOP_FREE_GAP);
  wire c_apply = c_valid_q && ((c_code_q == AW_LOP_APPLY) || (c_code_q == AW_LOP_MOVE_HELD));
  wire c_gap_append = c_valid_q && (c_code_q == AW_LOP_GAP_APPEND);
  wire c_gap_open = c_valid_q && (c_code_q == AW_LOP_GAP_OPEN);
  wire c_gap_done = c_valid_q && (c_code_q == AW_LOP_GAP_DONE);

  // The packet count is padded before it is cut to the list count, so that a
  // buffer of fewer than 32 cells elaborates.
  wire [LC_W+CNT_W-1:0] c_cells_pad = {{LC_W{1'b0}}, c_cells_q};
  wire [LC_W-1:0] c_cells_ext = c_cells_pad[LC_W-1:0];
  wire unused_cells_pad;
  assign unused_cells_pad = &{1'b0, c_cells_pad[LC_W+CNT_W-1:LC_W]};

  // held lists
  wire hd_valid;
  wire [CELL_W-1:0] hd_head_first;
  wire [CELL_W-1:0] hd_head_last;
  wire [CELL_W-1:0] hd_tail_last;
  wire [LC_W-1:0] hd_cells;

  aw_pkt_held #(
      .BUF_CELLS(BUF_CELLS)
  ) u_held (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (lop_accept),
      .rd_addr      (seq_lop_pkt),
      .rd_capture   (b_valid_q),
      .hold_en      (c_hold),
      .move_en      (c_move),
      .clear_en     (c_free_held),
      .op_chan      (c_chan_q),
      .op_pkt       (c_pkt_q),
      .op_last      (c_last_q),
      .op_cells     (c_cells_ext),
      .hd_valid     (hd_valid),
      .hd_head_first(hd_head_first),
      .hd_head_last (hd_head_last),
      .hd_tail_last (hd_tail_last),
      .hd_cells     (hd_cells),
      .hn_wr_en     (hn_wr_en),
      .hn_wr_addr   (hn_wr_addr),
      .hn_wr_data   (hn_wr_data)
  );

  // pop, first cycle: the channel's source was chosen a cycle ahead, and a
  // pop whose channel stopped being ready in the meantime does not fire
  reg pop_ready_q;
  wire pop_fire;
  wire pop_gap;
  wire [PB_GAP_LIST_W-1:0] pop_list;
  wire [CELL_W-1:0] pop_head_first;
  wire [CELL_W-1:0] pop_head_last;
  wire pop_single;
  wire [AW_N_CHAN-1:0] chan_ready;
  wire [AW_N_CHAN-1:0] chan_from_gap;
  wire [AW_N_CHAN*PB_GAP_LIST_W-1:0] chan_list;

  wire [AW_N_CHAN-1:0] aq_valid;
  wire [AW_N_CHAN-1:0] aq_pend;
  wire [AW_N_CHAN-1:0] aq_single;
  wire [AW_N_CHAN*CELL_W-1:0] aq_head_first;
  wire [AW_N_CHAN*CELL_W-1:0] aq_head_last;
  wire [AW_N_CHAN*CNT_W-1:0] aq_head_cells;
  wire [AW_N_CHAN*CELL_W-1:0] aq_tail_first;
  wire [AW_N_CHAN*CELL_W-1:0] aq_tail_last;
  wire [AW_N_CHAN*LC_W-1:0] aq_cells;
  wire [AW_N_CHAN-1:0] aq_valid_next;
  wire [AW_N_CHAN-1:0] aq_avail_next;
  wire [AW_N_CHAN*LC_W-1:0] aq_npkt_next;

  wire [PB_GAP_LISTS-1:0] gq_valid;
  wire [PB_GAP_LISTS-1:0] gq_pend;
  wire [PB_GAP_LISTS-1:0] gq_single;
  wire [PB_GAP_LISTS*CELL_W-1:0] gq_head_first;
  wire [PB_GAP_LISTS*CELL_W-1:0] gq_head_last;
  wire [PB_GAP_LISTS*CNT_W-1:0] gq_head_cells;
  wire [PB_GAP_LISTS*CELL_W-1:0] gq_tail_first;
  wire [PB_GAP_LISTS*CELL_W-1:0] gq_tail_last;
  wire [PB_GAP_LISTS*LC_W-1:0] gq_cells;
  wire [PB_GAP_LISTS-1:0] gq_valid_next;
  wire [PB_GAP_LISTS-1:0] gq_avail_next;
  wire [PB_GAP_LISTS*LC_W-1:0] gq_npkt_next;
  wire unused_list_state = ^{gq_pend, gq_valid_next, gq_npkt_next, gq_head_cells, gq_tail_first, aq_pend,
      aq_head_cells, aq_tail_first};

  assign pop_fire = dec_pop_valid && pop_ready_q && chan_ready[dec_pop_chan];
  assign pop_gap = chan_from_gap[dec_pop_chan];
  assign pop_list = chan_list[dec_pop_chan*PB_GAP_LIST_W+:PB_GAP_LIST_W];
  assign pop_head_first = pop_gap ? gq_head_first[pop_list*CELL_W+:CELL_W] :
      aq_head_first[dec_pop_chan*CELL_W+:CELL_W];
  assign pop_head_last = pop_gap ? gq_head_last[pop_list*CELL_W+:CELL_W] :
      aq_head_last[dec_pop_chan*CELL_W+:CELL_W];
  assign pop_single = pop_gap ? gq_single[pop_list] : aq_single[dec_pop_chan];

  // The head link forward is tested against every list head, so that the
  // channel select ends in a mux and not in a compare. The pop registers
  // load in every cycle and are read only behind p1_valid_q, which keeps
  // the pop's channel test off their enables.
  reg [AW_N_CHAN-1:0] aq_fwd;
  reg [PB_GAP_LISTS-1:0] gq_fwd;
  wire pop_fwd;
  integer list;

  always @(*) begin
    for (list = 0; list < AW_N_CHAN; list = list + 1) begin
      aq_fwd[list] = an_wr_en && (an_wr_addr == aq_head_first[list*CELL_W+:CELL_W]);
    end
    for (list = 0; list < PB_GAP_LISTS; list = list + 1) begin
      gq_fwd[list] = an_wr_en && (an_wr_addr == gq_head_first[list*CELL_W+:CELL_W]);
    end
  end

  assign pop_fwd = pop_gap ? gq_fwd[pop_list] : aq_fwd[dec_pop_chan];

  // pop, second cycle
  reg p1_valid_q;
  reg p1_more_q;
  reg p1_gap_q;
  reg [PB_GAP_LIST_W-1:0] p1_list_q;
  reg [AW_CHAN_W-1:0] p1_chan_q;
  reg [CELL_W-1:0] p1_first_q;
  reg [CELL_W-1:0] p1_last_q;
  reg p1_fwd_q;
  wire [AN_W-1:0] an_wr_word;
  reg [AN_W-1:0] p1_fwd_word_q;
  wire [AN_W-1:0] an_rdata;
  wire [AN_W-1:0] p1_next;
  wire [AW_CHAN_W+AW_SEQ_W+AW_MCNT_W-1:0] di_rdata;
  wire [AW_EPOCH_W-1:0] ep_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_more_q <= 1'b0;
      p1_gap_q <= 1'b0;
      p1_list_q <= {PB_GAP_LIST_W{1'b0}};
      p1_chan_q <= {AW_CHAN_W{1'b0}};
      p1_first_q <= {CELL_W{1'b0}};
      p1_last_q <= {CELL_W{1'b0}};
      p1_fwd_q <= 1'b0;
      p1_fwd_word_q <= {AN_W{1'b0}};
    end else begin
      p1_valid_q <= pop_fire;
      p1_more_q <= !pop_single;
      p1_gap_q <= pop_gap;
      p1_list_q <= pop_list;
      p1_chan_q <= dec_pop_chan;
      p1_first_q <= pop_head_first;
      p1_last_q <= pop_head_last;
      p1_fwd_q <= pop_fwd;
      p1_fwd_word_q <= an_wr_word;
    end
  end

  // the head's link may be in the write register while the pop reads it
  assign p1_next   = p1_fwd_q ? p1_fwd_word_q : an_rdata;

  assign job_valid = p1_valid_q;
  assign job_first = p1_first_q;
  assign job_last  = p1_last_q;
  assign job_chan  = di_rdata[AW_SEQ_W+AW_MCNT_W+:AW_CHAN_W];
  assign job_seq   = di_rdata[AW_MCNT_W+:AW_SEQ_W];
  assign job_mcnt  = di_rdata[0+:AW_MCNT_W];
  assign job_epoch = ep_rdata;

  // gap list of the update stage's slot, and a dropped list on its way out
  wire op_mapped;
  wire [PB_GAP_LIST_W-1:0] op_list;
  wire drop_en;
  wire [PB_GAP_LIST_W-1:0] drop_list;
  wire drop_room;
  wire gap_clr_en = (c_free_gap && op_mapped) || drop_en;
  wire [PB_GAP_LIST_W-1:0] gap_clr_list = drop_en ? drop_list : op_list;

  // apply queues per channel and gap lists, one list logic
  wire aq_link_en;
  wire [CELL_W-1:0] aq_link_addr;
  wire gq_link_en;
  wire [CELL_W-1:0] gq_link_addr;

  aw_pkt_queue #(
      .N_LIST   (AW_N_CHAN),
      .IDX_W    (AW_CHAN_W),
      .BUF_CELLS(BUF_CELLS)
  ) u_apply (
      .clk         (clk),
      .rst_n       (rst_n),
      .pop_en      (pop_fire && !pop_gap),
      .pop_idx     (dec_pop_chan),
      .next_en     (p1_valid_q && p1_more_q && !p1_gap_q),
      .next_idx    (p1_chan_q),
      .next_first  (p1_next[CNT_W+CELL_W+:CELL_W]),
      .next_last   (p1_next[CNT_W+:CELL_W]),
      .next_cells  (p1_next[0+:CNT_W]),
      .clr_en      (c_free_apply),
      .clr_idx     (c_chan_q),
      .app_en      (c_apply),
      .app_idx     (c_chan_q),
      .app_first   (c_pkt_q),
      .app_last    (c_last_q),
      .app_cells   (c_cells_q),
      .link_en     (aq_link_en),
      .link_addr   (aq_link_addr),
      .q_valid     (aq_valid),
      .q_pend      (aq_pend),
      .q_single    (aq_single),
      .q_head_first(aq_head_first),
      .q_head_last (aq_head_last),
      .q_head_cells(aq_head_cells),
      .q_tail_first(aq_tail_first),
      .q_tail_last (aq_tail_last),
      .q_cells     (aq_cells),
      .q_valid_next(aq_valid_next),
      .q_avail_next(aq_avail_next),
      .q_npkt_next (aq_npkt_next)
  );

  aw_pkt_queue #(
      .N_LIST   (PB_GAP_LISTS),
      .IDX_W    (PB_GAP_LIST_W),
      .BUF_CELLS(BUF_CELLS)
  ) u_gap (
      .clk         (clk),
      .rst_n       (rst_n),
      .pop_en      (pop_fire && pop_gap),
      .pop_idx     (pop_list),
      .next_en     (p1_valid_q && p1_more_q && p1_gap_q),
      .next_idx    (p1_list_q),
      .next_first  (p1_next[CNT_W+CELL_W+:CELL_W]),
      .next_last   (p1_next[CNT_W+:CELL_W]),
      .next_cells  (p1_next[0+:CNT_W]),
      .clr_en      (gap_clr_en),
      .clr_idx     (gap_clr_list),
      .app_en      (c_gap_append && op_mapped),
      .app_idx     (op_list),
      .app_first   (c_pkt_q),
      .app_last    (c_last_q),
      .app_cells   (c_cells_q),
      .link_en     (gq_link_en),
      .link_addr   (gq_link_addr),
      .q_valid     (gq_valid),
      .q_pend      (gq_pend),
      .q_single    (gq_single),
      .q_head_first(gq_head_first),
      .q_head_last (gq_head_last),
      .q_head_cells(gq_head_cells),
      .q_tail_first(gq_tail_first),
      .q_tail_last (gq_tail_last),
      .q_cells     (gq_cells),
      .q_valid_next(gq_valid_next),
      .q_avail_next(gq_avail_next),
      .q_npkt_next (gq_npkt_next)
  );

  // gap order per channel
  wire [PB_GAP_LISTS-1:0] list_busy;

  // the count follows an open one cycle after its pulse, so gap recovery
  // sees each open in exactly one of the two
  reg [PB_GAP_LIST_W:0] gap_idle_q;
  reg gap_opened_q;
  reg [PB_GAP_LIST_W:0] gap_idle_n;
  integer gl;

  always @(*) begin
    gap_idle_n = {(PB_GAP_LIST_W + 1) {1'b0}};
    for (gl = 0; gl < PB_GAP_LISTS; gl = gl + 1) begin
      gap_idle_n = gap_idle_n + {{PB_GAP_LIST_W{1'b0}}, !list_busy[gl]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_idle_q   <= PB_GAP_LISTS[PB_GAP_LIST_W:0];
      gap_opened_q <= 1'b0;
    end else begin
      gap_idle_q   <= gap_idle_n;
      gap_opened_q <= c_gap_open;
    end
  end

  assign pb_gap_idle   = gap_idle_q;
  assign pb_gap_opened = gap_opened_q;

  aw_pkt_order #(
      .BUF_CELLS(BUF_CELLS)
  ) u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .op_slot         (c_slot_q),
      .open_en         (c_gap_open),
      .open_chan       (c_chan_q),
      .open_ahead      (aq_npkt_next[c_chan_q*LC_W+:LC_W]),
      .open_ahead_zero (!aq_valid_next[c_chan_q]),
      .done_en         (c_gap_done),
      .free_en         (c_free_gap),
      .flush_en        (c_free_apply),
      .flush_chan      (c_chan_q),
      .apop_en         (pop_fire && !pop_gap),
      .apop_chan       (dec_pop_chan),
      .gap_valid       (gq_valid),
      .gap_avail_next  (gq_avail_next),
      .apply_avail_next(aq_avail_next),
      .drop_room       (drop_room),
      .op_mapped       (op_mapped),
      .op_list         (op_list),
      .drop_en         (drop_en),
      .drop_list       (drop_list),
      .list_busy       (list_busy),
      .chan_ready      (chan_ready),
      .chan_from_gap   (chan_from_gap),
      .chan_list       (chan_list)
  );

  assign pb_chan_ready = chan_ready;

  // list frees
  wire lop_room;

  aw_pkt_release #(
      .BUF_CELLS(BUF_CELLS)
  ) u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .lop_accept       (lop_accept),
      .lop_code         (seq_lop_code),
      .b_valid          (b_valid_q),
      .b_code           (b_code_q),
      .c_free_pkt       (c_free_pkt),
      .c_free_held      (c_free_held),
      .c_free_apply     (c_free_apply),
      .c_free_gap       (c_free_gap),
      .c_gap_append     (c_gap_append),
      .c_pkt            (c_pkt_q),
      .c_last           (c_last_q),
      .c_cells          (c_cells_ext),
      .c_chan           (c_chan_q),
      .op_mapped        (op_mapped),
      .op_list          (op_list),
      .drop_en          (drop_en),
      .drop_list        (drop_list),
      .drop_room        (drop_room),
      .hd_valid         (hd_valid),
      .hd_head_first    (hd_head_first),
      .hd_head_last     (hd_head_last),
      .hd_tail_last     (hd_tail_last),
      .hd_cells         (hd_cells),
      .aq_valid         (aq_valid),
      .aq_head_first    (aq_head_first),
      .aq_head_last     (aq_head_last),
      .aq_tail_last     (aq_tail_last),
      .aq_cells         (aq_cells),
      .gq_valid         (gq_valid),
      .gq_head_first    (gq_head_first),
      .gq_head_last     (gq_head_last),
      .gq_tail_last     (gq_tail_last),
      .gq_cells         (gq_cells),
      .lop_room         (lop_room),
      .op_spl_valid     (op_spl_valid),
      .op_spl_kind      (op_spl_kind),
      .op_spl_head_first(op_spl_head_first),
      .op_spl_head_last (op_spl_head_last),
      .op_spl_tail_last (op_spl_tail_last),
      .op_spl_cells     (op_spl_cells),
      .op_spl_ready     (op_spl_ready)
  );

  // a list free reads its list head in stage c, so pops pause while one is
  // in stages b and c.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lop_ready_q <= 1'b0;
      pop_ready_q <= 1'b0;
    end else begin
      lop_ready_q <= lop_room;
      pop_ready_q <= !pop_fire && (({1'b0, job_count} + {3'b000, p1_valid_q}) < JOB_CREDIT) &&
          !(lop_accept && is_list_free(
          seq_lop_code
      )) && !(b_valid_q && is_list_free(
          b_code_q
      ));
    end
  end

  assign pb_pop_ready = pop_ready_q;

  // descriptors, epochs and links
  aw_pkt_desc #(
      .BUF_CELLS(BUF_CELLS)
  ) u_desc (
      .clk        (clk),
      .rst_n      (rst_n),
      .lop_rd_en  (lop_accept),
      .lop_rd_addr(seq_lop_pkt),
      .dl_rdata   (dl_rdata),
      .pop_rd_en  (pop_fire),
      .pop_rd_addr(pop_head_first),
      .di_rdata   (di_rdata),
      .ep_rdata   (ep_rdata),
      .an_rdata   (an_rdata),
      .dw_en      (dw_en),
      .dw_addr    (dw_addr),
      .dw_chan    (dw_chan),
      .dw_seq     (dw_seq),
      .dw_mcnt    (dw_mcnt),
      .dw_cells   (dw_cells),
      .dw_last    (dw_last),
      .ep_wr_en   (c_apply || c_gap_append),
      .ep_wr_addr (c_pkt_q),
      .ep_wr_data (c_epoch_q),
      .link_en    (aq_link_en || gq_link_en),
      .link_addr  (aq_link_en ? aq_link_addr : gq_link_addr),
      .link_word  ({c_pkt_q, c_last_q, c_cells_q}),
      .an_wr_en   (an_wr_en),
      .an_wr_addr (an_wr_addr),
      .an_wr_word (an_wr_word)
  );

  assign an_wr_data = an_wr_word[CNT_W+:2*CELL_W];

endmodule
