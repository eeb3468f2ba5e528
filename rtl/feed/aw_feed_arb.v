module aw_feed_arb #(
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    output wire arb_init_done,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_line_timeout,
    input wire [2:0] rx_desc_valid,
    input wire [14:0] rx_desc_chan,
    input wire [95:0] rx_desc_sess,
    input wire [191:0] rx_desc_seq,
    input wire [3*$clog2(BUF_CELLS)-1:0] rx_desc_first,
    input wire [191:0] rx_desc_time,
    output wire arb_lop_valid,
    input wire rec_lop_ready,
    output wire [3:0] arb_lop_code,
    output wire [$clog2(BUF_CELLS)-1:0] arb_lop_pkt,
    output wire [4:0] arb_lop_chan,
    output wire [63:0] arb_lop_seq,
    output wire [2:0] seq_line_up,
    output wire seq_line_down_evt,
    output wire seq_line_up_evt,
    output wire seq_ev_valid,
    output wire [2:0] seq_ev_code,
    output wire [1:0] seq_ev_line,
    output wire [4:0] seq_ev_chan,
    output wire [63:0] seq_ev_time
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer NL = AW_N_LINE;
  localparam integer NC = AW_N_CHAN;
  localparam integer RING_DEPTH = AW_N_CHAN * AW_WINDOW;
  localparam integer RING_AW = AW_CHAN_W + AW_WINDOW_W;
  localparam integer CNT_W = AW_WINDOW_W + 1;

  // lookups open on one channel: at most three overlap, taken two cycles apart
  localparam integer OPEN_W = 2;

  // a ring entry names the first cell and the meta bank that holds its entry
  localparam integer RING_W = CELL_W + 1;
  localparam integer RING_BANK = CELL_W;

  // meta entry, one per first cell
  localparam integer META_HELD = 0;
  localparam integer META_DIRECT = 1;
  localparam integer META_CHAN_LSB = 2;
  localparam integer META_SESS_LSB = META_CHAN_LSB + AW_CHAN_W;
  localparam integer META_SEQ_LSB = META_SESS_LSB + AW_FSESS_W;
  localparam integer META_GEN_LSB = META_SEQ_LSB + AW_SEQ_W;
  localparam integer META_W = META_GEN_LSB + AW_HOLD_GEN_W;

  // input descriptor
  localparam integer D_CHAN_LSB = 0;
  localparam integer D_SESS_LSB = D_CHAN_LSB + AW_CHAN_W;
  localparam integer D_SEQ_LSB = D_SESS_LSB + AW_FSESS_W;
  localparam integer D_CELL_LSB = D_SEQ_LSB + AW_SEQ_W;
  localparam integer D_TIME_LSB = D_CELL_LSB + CELL_W;
  localparam integer DESC_W = D_TIME_LSB + AW_TIME_W;

  // queues
  localparam integer IN_DEPTH = 8;
  localparam integer ORD_DEPTH = 3 * IN_DEPTH;
  localparam integer OP_DEPTH = 16;
  localparam integer OP_BANK_DEPTH = OP_DEPTH / 2;
  localparam integer OP_BANK_CNT_W = $clog2(OP_BANK_DEPTH + 1);
  localparam integer OP_W = AW_LOP_W + CELL_W + AW_CHAN_W + AW_SEQ_W;
  localparam integer OP_CNT_W = $clog2(OP_DEPTH + 1);
  localparam integer WQ_CNT_W = $clog2(NC + 1);
  localparam integer IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam integer ORD_CNT_W = $clog2(ORD_DEPTH + 1);
  localparam integer INIT_LAST_INT = BUF_CELLS - 1;
  localparam [CELL_W:0] INIT_LAST = INIT_LAST_INT[CELL_W:0];

  // four intake descriptors and three advance steps can be in flight, each
  // with one op to push, so new work starts only with that much room.
  localparam integer OP_ROOM_INT = OP_DEPTH - 8;
  localparam [OP_CNT_W-1:0] OP_ROOM = OP_ROOM_INT[OP_CNT_W-1:0];

  // 33-bit difference whose borrow is formed by a prefix tree rather than a
  // ripple chain, since it follows the 32:1 channel select in the same cycle
  function [32:0] sub_fast;
    input [31:0] a;
    input [31:0] b;
    reg [32:0] gen;
    reg [32:0] prop;
    reg [31:0] half;
    integer bit_index;
    integer span;
    begin
      half = a ^ ~b;
      gen  = {a & ~b, 1'b1};
      prop = {half, 1'b0};
      for (span = 1; span < 33; span = span * 2) begin
        for (bit_index = 32; bit_index >= span; bit_index = bit_index - 1) begin
          gen[bit_index]  = gen[bit_index] | (prop[bit_index] & gen[bit_index-span]);
          prop[bit_index] = prop[bit_index] & prop[bit_index-span];
        end
      end
      sub_fast = {!gen[32], half ^ gen[31:0]};
    end
  endfunction

  // 33-bit increment with the carries formed by a prefix tree, for the same
  // reason
  function [32:0] inc_fast;
    input [31:0] a;
    reg [32:0] all_ones;
    integer bit_index;
    integer span;
    begin
      all_ones = {a, 1'b1};
      for (span = 1; span < 33; span = span * 2) begin
        for (bit_index = 32; bit_index >= span; bit_index = bit_index - 1) begin
          all_ones[bit_index] = all_ones[bit_index] & all_ones[bit_index-span];
        end
      end
      inc_fast = {all_ones[32], a ^ all_ones[31:0]};
    end
  endfunction

  integer i;
  integer ch;

  // cycle parity and init
  reg odd_q;
  reg init_done_q;
  reg [CELL_W:0] init_cnt_q;

  // channel state
  reg [NC-1:0] ch_synced;
  reg [AW_FSESS_W-1:0] ch_sess[0:NC-1];
  reg [AW_SEQ_W-1:0] ch_e[0:NC-1];
  reg [AW_SEQ_W-1:0] ch_h[0:NC-1];
  reg [CNT_W-1:0] ch_miss[0:NC-1];
  reg [CNT_W-1:0] ch_r[0:NC-1];
  reg [AW_HOLD_GEN_W-1:0] ch_gen[0:NC-1];
  reg [NC-1:0] ch_walk;
  reg [NC-1:0] ch_exact;
  reg [CNT_W-1:0] ch_low[0:NC-1];
  reg [NC-1:0] ch_low_known;
  reg [OPEN_W-1:0] ch_open[0:NC-1];
  wire [NC*OPEN_W-1:0] open_next;
  wire [NC-1:0] ch_open_any;

  // input queues
  wire [NL-1:0] in_ready;
  wire [NL-1:0] in_head_valid;
  wire [NL*DESC_W-1:0] in_head_data;
  wire [NL-1:0] in_pop;
  wire [NL*IN_CNT_W-1:0] in_count;
  wire [ORD_CNT_W-1:0] ord_count;
  wire ord_in_ready;
  wire ord_valid;
  wire [NL-1:0] ord_mask;
  wire ord_pop;
  reg [NL-1:0] served_q;
  wire [NL-1:0] remain;
  wire [NL-1:0] pick;
  wire [1:0] pick_line;
  wire pick_last;
  wire [DESC_W-1:0] head;

  // op queue, two banks written in turn
  wire op_push;
  wire op_push_two;
  wire [OP_W-1:0] op_first_data;
  wire [OP_W-1:0] op_look_data;
  wire [OP_W-1:0] op_s4_data;
  wire [OP_W-1:0] op_walk_data;
  reg op_wr_bank_q;
  reg op_rd_bank_q;
  wire [1:0] op_bank_push;
  wire [2*OP_W-1:0] op_bank_in_data;
  wire [1:0] op_bank_in_ready;
  wire [1:0] op_bank_valid;
  wire [1:0] op_bank_pop;
  wire [2*OP_W-1:0] op_bank_out_data;
  wire [2*OP_BANK_CNT_W-1:0] op_bank_count;
  wire op_in_ready;
  wire [OP_W-1:0] op_out_data;
  wire [OP_CNT_W-1:0] op_count;
  wire op_room;

  // walk queue
  wire wq_push;
  wire wq_trig;
  wire wq_probe_hit;
  reg wq_spill_q;
  reg [AW_CHAN_W-1:0] wq_spill_chan_q;
  wire wq_in_ready;
  wire wq_valid;
  wire [AW_CHAN_W-1:0] wq_chan;
  wire wq_ready;
  wire [WQ_CNT_W-1:0] wq_count;

  // rams
  wire ring_en;
  wire ring_we;
  wire [RING_AW-1:0] ring_addr;
  wire [RING_W-1:0] ring_wdata;
  wire [RING_W-1:0] ring_rdata;
  wire meta_re;
  wire [CELL_W-1:0] meta_raddr;
  reg found_bank_q;
  reg meta_bank_q;
  wire [META_W-1:0] meta_rdata;
  wire [META_W-1:0] meta_a_rdata;
  wire [META_W-1:0] meta_b_rdata;
  wire meta_a_we;
  wire meta_b_we;

  // ram ports of the next cycle and their registers
  reg ring_en_next;
  reg ring_we_next;
  reg [RING_AW-1:0] ring_addr_next;
  reg [RING_W-1:0] ring_wdata_next;
  reg ring_en_q;
  reg ring_we_q;
  reg [RING_AW-1:0] ring_addr_q;
  reg [RING_W-1:0] ring_wdata_q;
  reg meta_a_we_next;
  reg [CELL_W-1:0] meta_a_waddr_next;
  reg [META_W-1:0] meta_a_wdata_next;
  reg meta_a_we_q;
  reg [CELL_W-1:0] meta_a_waddr_q;
  reg [META_W-1:0] meta_a_wdata_q;
  reg meta_b_we_next;
  reg [CELL_W-1:0] meta_b_waddr_next;
  reg [META_W-1:0] meta_b_wdata_next;
  reg meta_b_we_q;
  reg [CELL_W-1:0] meta_b_waddr_q;
  reg [META_W-1:0] meta_b_wdata_q;
  wire init_next;

  // s1: pick and subtract halves
  wire issue_s1;
  wire [AW_CHAN_W-1:0] c_s1;
  wire [AW_SEQ_W-1:0] s_s1;
  wire [NL*NC-1:0] in_head_sel;
  wire [NC-1:0] sel_s1;
  reg [AW_SEQ_W-1:0] e_s1;
  reg [AW_SEQ_W-1:0] h_s1;
  reg [CNT_W-1:0] r_s1;
  reg [AW_FSESS_W-1:0] sess_sel_s1;
  reg [CNT_W-1:0] miss_sel_s1;
  reg [AW_HOLD_GEN_W-1:0] gen_sel_s1;
  reg [CNT_W-1:0] low_sel_s1;
  wire synced_sel_s1;
  wire walk_sel_s1;
  wire exact_sel_s1;
  wire open_sel_s1;
  wire wk_sel_s1;
  wire low_known_sel_s1;

  reg v_s2;
  reg [1:0] line_s2;
  reg [AW_CHAN_W-1:0] c_s2;
  reg [AW_FSESS_W-1:0] sess_s2;
  reg [AW_SEQ_W-1:0] s_s2;
  reg [CELL_W-1:0] cell_s2;
  reg [AW_TIME_W-1:0] time_s2;
  reg synced_s2;
  reg sess_eq_s2;
  reg [CNT_W-1:0] miss_s2;
  reg [AW_HOLD_GEN_W-1:0] gen_s2;
  reg [32:0] de_lo_s2;
  reg [32:0] de_hi_s2;
  reg [32:0] dh_lo_s2;
  reg [32:0] dh_hi_s2;
  reg [32:0] s_inc_lo_s2;
  reg [32:0] h_inc_lo_s2;
  reg [31:0] h_hi_s2;
  reg walk_q_s2;
  reg exact_q_s2;
  reg busy_q_s2;
  reg low_known_s2;
  reg [CNT_W-1:0] low_s2;
  reg [CNT_W-1:0] e_lo_s2;
  reg [CNT_W-1:0] h_lo_s2;
  wire low_next_s2;
  wire [CNT_W-1:0] low_ahead_s2;
  wire [CNT_W-1:0] e_ahead_s2;
  wire empty_s2;

  // s2: verdict
  wire below_s2;
  wire inwin_s2;
  wire eq_e_s2;
  wire below_h_s2;
  wire eq_h_s2;
  wire near_h_s2;
  wire above_h_s2;
  wire far_h_s2;
  wire is_rec_s2;
  wire normal_s2;
  wire walk_s2;
  wire exact_s2;
  wire busy_s2;
  wire same_s2;
  wire near_s2;
  wire [CNT_W-1:0] held_left_s2;
  wire nomid_s2;
  reg [CNT_W-1:0] r_s2;
  wire stall_s2;
  wire unknown_s2;
  wire acc_s2;
  wire [AW_SEQ_W-1:0] s_next_s2;
  wire [AW_SEQ_W-1:0] h_next_s2;
  wire [CNT_W-1:0] gap_s2;
  wire [CNT_W-1:0] span_s2;
  wire [CNT_W-1:0] miss_dec_s2;
  wire miss_last_s2;
  reg [2:0] verdict_s2;
  reg check_s2;
  reg ext_s2;
  reg trig_s2;
  reg probe_s2;
  reg upd_busy_s2;
  reg upd_sync_s2;
  reg upd_e_s2;
  reg upd_h_s2;
  reg upd_miss_s2;
  reg upd_r_s2;
  reg upd_walk_s2;
  reg [AW_SEQ_W-1:0] e_new_s2;
  reg [CNT_W-1:0] miss_new_s2;
  reg [CNT_W-1:0] r_new_s2;
  reg exact_new_s2;
  reg upd_low_s2;
  reg upd_known_s2;
  reg [CNT_W-1:0] low_new_s2;
  reg known_new_s2;
  wire low_below_s2;

  // s3 to s8
  reg v_s3;
  reg v_s4;
  reg check_s3;
  reg check_s4;
  reg ext_s3;
  reg ext_s4;
  reg trig_s3;
  reg trig_s4;
  reg probe_s3;
  reg probe_s4;
  reg [AW_SEQ_W-1:0] pseq_s3;
  reg [AW_SEQ_W-1:0] pseq_s4;
  reg [2:0] verdict_s3;
  reg [2:0] verdict_s4;
  reg [1:0] line_s3;
  reg [1:0] line_s4;
  reg [AW_CHAN_W-1:0] c_s3;
  reg [AW_CHAN_W-1:0] c_s4;
  reg [AW_FSESS_W-1:0] sess_s3;
  reg [AW_FSESS_W-1:0] sess_s4;
  reg [AW_SEQ_W-1:0] s_s3;
  reg [AW_SEQ_W-1:0] s_s4;
  reg [CELL_W-1:0] cell_s3;
  reg [CELL_W-1:0] cell_s4;
  reg [AW_TIME_W-1:0] time_s3;
  reg [AW_TIME_W-1:0] time_s4;
  reg [AW_HOLD_GEN_W-1:0] gen_s3;
  reg [AW_HOLD_GEN_W-1:0] gen_s4;
  // lookup stages s5 to s8
  wire v_s5;
  wire probe_s5;
  wire [AW_CHAN_W-1:0] c_s5;
  wire [AW_SEQ_W-1:0] s_s5;
  wire v_s6;
  wire probe_s6;
  wire [AW_CHAN_W-1:0] c_s6;
  wire [AW_SEQ_W-1:0] s_s6;
  wire [CELL_W-1:0] found_s5;
  wire v_s8;
  wire probe_s8;
  wire [1:0] line_s8;
  wire [AW_CHAN_W-1:0] c_s8;
  wire [AW_FSESS_W-1:0] sess_s8;
  wire [AW_SEQ_W-1:0] s_s8;
  wire [CELL_W-1:0] cell_s8;
  wire [AW_TIME_W-1:0] time_s8;
  wire [AW_HOLD_GEN_W-1:0] gen_s8;
  wire hit_s8;
  wire look_s8;
  wire look_s7;
  wire [AW_CHAN_W-1:0] c_s7;
  wire [AW_FSESS_W-1:0] sess_s7;
  wire [AW_SEQ_W-1:0] s_s7;
  wire [CELL_W-1:0] cell_s7;
  wire [AW_HOLD_GEN_W-1:0] gen_s7;
  wire dup_s7;
  wire [AW_WINDOW_W:0] e_low_s7;
  wire dup_s8;
  wire miss_dec_s8;
  wire [AW_LOP_W-1:0] op_code_s4;
  wire op_s4;

  // advance engine
  localparam integer RECENT = 6;
  wire walk_issue_ok;
  wire [AW_CHAN_W-1:0] ring_wr_chan;
  wire [AW_WINDOW_W-1:0] ring_wr_slot;
  wire ring_wr_now;
  reg [RECENT-1:0] recent_valid_q;
  reg [RECENT*AW_CHAN_W-1:0] recent_chan_q;
  reg [RECENT*AW_WINDOW_W-1:0] recent_slot_q;
  wire [AW_WINDOW_W-1:0] wk_slot;
  reg wk_hold_off;
  wire [AW_CHAN_W-1:0] wk_chan;
  wire [NC-1:0] wk_chan_sel;
  wire [NC-1:0] ch_r_known;
  wire [NC-1:0] ch_r_last;
  reg [AW_SEQ_W-1:0] wk_sel_e;
  reg [CNT_W-1:0] wk_sel_r;
  reg [AW_FSESS_W-1:0] wk_sel_sess;
  reg [AW_HOLD_GEN_W-1:0] wk_sel_gen;
  reg wk_sel_known;
  reg wk_sel_last;
  reg wk_sel_exact;
  wire wk_ring_re;
  wire [RING_AW-1:0] wk_ring_addr_next;
  wire wk_meta_re;
  wire wk_hit;
  wire wk_hit_direct;
  wire [RING_W-1:0] wk_hit_entry;
  wire [RING_W-1:0] wk_hit_entry_next;
  wire [AW_SEQ_W-1:0] wk_hit_seq;
  wire wk_r_dec;
  wire wk_e_we;
  wire [AW_SEQ_W-1:0] wk_e_value;
  wire wk_done;
  wire wk_miss_known;
  wire wk_busy;

  // events
  reg ev_valid_q;
  reg [2:0] ev_code_q;
  reg [1:0] ev_line_q;
  reg [AW_CHAN_W-1:0] ev_chan_q;
  reg [AW_TIME_W-1:0] ev_time_q;
  wire ev_s4;
  reg ev_spill_q;
  reg [2:0] ev_spill_code_q;
  reg [1:0] ev_spill_line_q;
  reg [AW_CHAN_W-1:0] ev_spill_chan_q;
  reg [AW_TIME_W-1:0] ev_spill_time_q;

  // intake takes a descriptor on even cycles only and the advance engine
  // issues on odd ones, so the ring, each meta port, the op queue and every
  // channel field have a single user in any cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q <= 1'b0;
      init_done_q <= 1'b0;
      init_cnt_q <= {(CELL_W + 1) {1'b0}};
    end else begin
      odd_q <= !odd_q;
      if (!init_done_q) begin
        init_cnt_q  <= init_cnt_q + 1'b1;
        init_done_q <= (init_cnt_q == INIT_LAST);
      end
    end
  end

  assign arb_init_done = init_done_q;

  // input queues, one per line, and the arrival order of lines
  genvar line;
  genvar chan;
  generate
    for (line = 0; line < NL; line = line + 1) begin : g_in
      aw_fifo #(
          .DEPTH(IN_DEPTH),
          .WIDTH(DESC_W)
      ) u_in_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(rx_desc_valid[line]),
          .in_ready(in_ready[line]),
          .in_data({
            rx_desc_time[line*AW_TIME_W+:AW_TIME_W],
            rx_desc_first[line*CELL_W+:CELL_W],
            rx_desc_seq[line*AW_SEQ_W+:AW_SEQ_W],
            rx_desc_sess[line*AW_FSESS_W+:AW_FSESS_W],
            rx_desc_chan[line*AW_CHAN_W+:AW_CHAN_W]
          }),
          .out_valid(in_head_valid[line]),
          .out_ready(in_pop[line]),
          .out_data(in_head_data[line*DESC_W+:DESC_W]),
          .count(in_count[line*IN_CNT_W+:IN_CNT_W])
      );
    end
  endgenerate

  aw_fifo #(
      .DEPTH(ORD_DEPTH),
      .WIDTH(NL)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(|rx_desc_valid),
      .in_ready(ord_in_ready),
      .in_data(rx_desc_valid),
      .out_valid(ord_valid),
      .out_ready(ord_pop),
      .out_data(ord_mask),
      .count(ord_count)
  );

  // same-cycle arrivals are taken in line order
  assign remain = ord_mask & ~served_q;
  assign pick = remain & (~remain + 1'b1);
  assign pick_line = pick[0] ? AW_LINE_A : (pick[1] ? AW_LINE_B : AW_LINE_R);
  assign pick_last = ((remain & ~pick) == {NL{1'b0}});
  assign head = pick[0] ? in_head_data[0+:DESC_W] :
      (pick[1] ? in_head_data[DESC_W+:DESC_W] : in_head_data[2*DESC_W+:DESC_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= {NL{1'b0}};
    end else if (acc_s2) begin
      served_q <= pick_last ? {NL{1'b0}} : (served_q | pick);
    end
  end

  assign ord_pop = acc_s2 && pick_last;
  assign in_pop = acc_s2 ? pick : {NL{1'b0}};

  // s1: one descriptor every two cycles. A lookup ends at s8, in the odd
  // cycle of the s4 of the descriptor taken four cycles after it, so meta
  // writes, list ops and events of the two share that cycle.
  assign op_room = (op_count <= OP_ROOM);
  assign issue_s1 = init_done_q && !odd_q && ord_valid && op_room;
  assign c_s1 = head[D_CHAN_LSB+:AW_CHAN_W];
  assign s_s1 = head[D_SEQ_LSB+:AW_SEQ_W];

  // the channel of each line's head is decoded beside the line pick, and the
  // pick then selects the one-hot vector that reads the channel fields
  generate
    for (line = 0; line < NL; line = line + 1) begin : g_head_sel
      for (chan = 0; chan < NC; chan = chan + 1) begin : g_sel
        assign in_head_sel[line*NC+chan] =
            (in_head_data[line*DESC_W+D_CHAN_LSB+:AW_CHAN_W] == chan);
      end
    end
  endgenerate

  assign sel_s1 = pick[0] ? in_head_sel[0+:NC] :
      (pick[1] ? in_head_sel[NC+:NC] : in_head_sel[2*NC+:NC]);

  always @(*) begin
    e_s1 = {AW_SEQ_W{1'b0}};
    h_s1 = {AW_SEQ_W{1'b0}};
    r_s1 = {CNT_W{1'b0}};
    sess_sel_s1 = {AW_FSESS_W{1'b0}};
    miss_sel_s1 = {CNT_W{1'b0}};
    gen_sel_s1 = {AW_HOLD_GEN_W{1'b0}};
    low_sel_s1 = {CNT_W{1'b0}};
    for (ch = 0; ch < NC; ch = ch + 1) begin
      e_s1 = e_s1 | (ch_e[ch] & {AW_SEQ_W{sel_s1[ch]}});
      h_s1 = h_s1 | (ch_h[ch] & {AW_SEQ_W{sel_s1[ch]}});
      r_s1 = r_s1 | (ch_r[ch] & {CNT_W{sel_s1[ch]}});
      sess_sel_s1 = sess_sel_s1 | (ch_sess[ch] & {AW_FSESS_W{sel_s1[ch]}});
      miss_sel_s1 = miss_sel_s1 | (ch_miss[ch] & {CNT_W{sel_s1[ch]}});
      gen_sel_s1 = gen_sel_s1 | (ch_gen[ch] & {AW_HOLD_GEN_W{sel_s1[ch]}});
      low_sel_s1 = low_sel_s1 | (ch_low[ch] & {CNT_W{sel_s1[ch]}});
    end
  end

  // walk and lookup flags as s2 will see them. Only the advance engine
  // writes them on the even cycles of s1 (the end of an advance); intake and
  // lookup results write on odd ones, before s1.
  assign synced_sel_s1 = |(ch_synced & sel_s1);
  assign walk_sel_s1 = |(ch_walk & sel_s1);
  assign exact_sel_s1 = |(ch_exact & sel_s1);
  assign open_sel_s1 = |(ch_open_any & sel_s1);
  assign wk_sel_s1 = |(wk_chan_sel & sel_s1);
  assign low_known_sel_s1 = |(ch_low_known & sel_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s2 <= 1'b0;
    end else begin
      v_s2 <= issue_s1;
    end
  end

  always @(posedge clk) begin
    line_s2 <= pick_line;
    c_s2 <= c_s1;
    sess_s2 <= head[D_SESS_LSB+:AW_FSESS_W];
    s_s2 <= s_s1;
    cell_s2 <= head[D_CELL_LSB+:CELL_W];
    time_s2 <= head[D_TIME_LSB+:AW_TIME_W];
    synced_s2 <= synced_sel_s1;
    sess_eq_s2 <= (head[D_SESS_LSB+:AW_FSESS_W] == sess_sel_s1);
    miss_s2 <= miss_sel_s1;
    gen_s2 <= gen_sel_s1;
    de_lo_s2 <= sub_fast(s_s1[31:0], e_s1[31:0]);
    de_hi_s2 <= sub_fast(s_s1[63:32], e_s1[63:32]);
    dh_lo_s2 <= sub_fast(s_s1[31:0], h_s1[31:0]);
    dh_hi_s2 <= sub_fast(s_s1[63:32], h_s1[63:32]);
    s_inc_lo_s2 <= inc_fast(s_s1[31:0]);
    h_inc_lo_s2 <= inc_fast(h_s1[31:0]);
    h_hi_s2 <= h_s1[63:32];
    r_s2 <= (wk_r_dec && wk_sel_s1) ? (r_s1 - {{(CNT_W - 1) {1'b0}}, 1'b1}) : r_s1;
    walk_q_s2 <= walk_sel_s1 && !(wk_done && wk_sel_s1);
    exact_q_s2 <= exact_sel_s1 || (wk_done && wk_sel_s1);
    busy_q_s2 <= open_sel_s1;
    low_known_s2 <= low_known_sel_s1;
    low_s2 <= low_sel_s1;
    e_lo_s2 <= e_s1[CNT_W-1:0];
    h_lo_s2 <= h_s1[CNT_W-1:0];
  end

  // s2: high halves, window and verdict
  assign below_s2 = de_hi_s2[32] || ((de_hi_s2 == 33'd0) && de_lo_s2[32]);
  assign eq_e_s2 = (de_hi_s2 == 33'd0) && (de_lo_s2 == 33'd0);
  assign inwin_s2 = !below_s2 && (de_lo_s2[31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b0}}) &&
      (((de_hi_s2 == 33'd0) && !de_lo_s2[32]) || ((de_hi_s2 == 33'd1) && de_lo_s2[32]));
  assign below_h_s2 = dh_hi_s2[32] || ((dh_hi_s2 == 33'd0) && dh_lo_s2[32]);
  assign eq_h_s2 = (dh_hi_s2 == 33'd0) && (dh_lo_s2 == 33'd0);
  assign near_h_s2 = (dh_lo_s2[31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b0}}) &&
      (((dh_hi_s2 == 33'd0) && !dh_lo_s2[32]) || ((dh_hi_s2 == 33'd1) && dh_lo_s2[32]));
  assign above_h_s2 = !below_h_s2 && !eq_h_s2;
  assign far_h_s2 = !below_h_s2 && !near_h_s2;

  assign s_next_s2 = {s_s2[63:32] + {31'd0, s_inc_lo_s2[32]}, s_inc_lo_s2[31:0]};
  assign h_next_s2 = {h_hi_s2 + {31'd0, h_inc_lo_s2[32]}, h_inc_lo_s2[31:0]};
  assign gap_s2 = dh_lo_s2[CNT_W-1:0] - {{(CNT_W - 1) {1'b0}}, 1'b1};
  assign span_s2 = {CNT_W{1'b0}} - dh_lo_s2[CNT_W-1:0];
  assign miss_dec_s2 = miss_s2 - {{(CNT_W - 1) {1'b0}}, 1'b1};
  assign miss_last_s2 = (miss_s2 == {{(CNT_W - 1) {1'b0}}, 1'b1});

  // walk and lookup state, and the known count, are read at s1 with the
  // advance engine's write of that same cycle applied, to keep the channel
  // select off the intake decision.
  assign is_rec_s2 = (line_s2 == AW_LINE_R);
  assign normal_s2 = !is_rec_s2 && synced_s2 && sess_eq_s2;
  assign walk_s2 = walk_q_s2;
  assign exact_s2 = exact_q_s2;
  assign busy_s2 = busy_q_s2;

  // a sequence at E with held successors waits while a probe of its channel
  // is open (the end of the advance is unknown then), or while a check of
  // its own sequence or of the next one is open at s4 or s6, because its
  // probe reads the ring slot that check writes. A check at s8 writes before
  // the probe reads, and checks of other sequences change neither the
  // verdict nor the probe; their count of holes is taken off later, and a
  // count of one left is exact. While the end of an advance is unknown, a
  // descriptor whose window test depends on it waits too.
  assign unknown_s2 = walk_s2 && !exact_s2;

  // holes from S to H, less H - S, is zero when H is the only held sequence
  // above S. With no lookup open the count is exact (an advance of known end
  // leaves it so), so S+1 is known not held: an APPLY needs no probe, and a
  // running advance still ends right after S.
  assign held_left_s2 = dh_lo_s2[CNT_W-1:0] + miss_s2;
  assign nomid_s2 = (held_left_s2 == {CNT_W{1'b0}}) && !busy_s2;

  // the lowest held sequence above E, E and H all lie in the window, so they
  // compare in their low bits. Nothing is held while H is just below E.
  assign low_ahead_s2 = low_s2 - e_lo_s2;
  assign low_next_s2 = (low_s2 == s_inc_lo_s2[CNT_W-1:0]);
  assign e_ahead_s2 = e_lo_s2 - h_lo_s2;
  assign empty_s2 = (e_ahead_s2 == {{(CNT_W - 1) {1'b0}}, 1'b1});

  // a check below the lowest held sequence becomes the lowest. A check that
  // turns out a duplicate finds its sequence held already, so the lowest
  // stays right either way.
  assign low_below_s2 = (de_lo_s2[CNT_W-1:0] < low_ahead_s2);

  // checks still open at s2 sit at s4 and s6; the one at s8 writes the ring
  // before this one reads it
  assign same_s2 = (v_s4 && check_s4 && (c_s4 == c_s2) && (s_s4 == s_s2)) ||
      (v_s6 && !probe_s6 && (c_s6 == c_s2) && (s_s6 == s_s2));

  // open checks of this sequence or of the next one on the channel. An open
  // check lies in the window, where the ring slot names the sequence; a
  // match of an older one only costs a wait.
  assign near_s2 = (v_s4 && check_s4 && (c_s4 == c_s2) &&
      ((s_s4[AW_WINDOW_W-1:0] == s_s2[AW_WINDOW_W-1:0]) ||
      (s_s4[AW_WINDOW_W-1:0] == s_inc_lo_s2[AW_WINDOW_W-1:0]))) ||
      (v_s6 && !probe_s6 && (c_s6 == c_s2) &&
      ((s_s6[AW_WINDOW_W-1:0] == s_s2[AW_WINDOW_W-1:0]) ||
      (s_s6[AW_WINDOW_W-1:0] == s_inc_lo_s2[AW_WINDOW_W-1:0])));
  assign stall_s2 = normal_s2 && !below_s2 &&
      ((busy_s2 && eq_e_s2 && !above_h_s2 && (unknown_s2 || near_s2)) ||
      (unknown_s2 && !inwin_s2 && !far_h_s2));
  assign acc_s2 = v_s2 && !stall_s2;

  always @(*) begin
    verdict_s2 = AW_VERDICT_DUP;
    check_s2 = 1'b0;
    ext_s2 = 1'b0;
    trig_s2 = 1'b0;
    probe_s2 = 1'b0;
    upd_busy_s2 = 1'b0;
    upd_sync_s2 = 1'b0;
    upd_e_s2 = 1'b0;
    upd_h_s2 = 1'b0;
    upd_miss_s2 = 1'b0;
    upd_r_s2 = 1'b0;
    upd_walk_s2 = 1'b0;
    e_new_s2 = s_next_s2;
    miss_new_s2 = {CNT_W{1'b0}};
    r_new_s2 = r_s2 + {{(CNT_W - 1) {1'b0}}, 1'b1};
    exact_new_s2 = 1'b1;
    upd_low_s2 = 1'b0;
    upd_known_s2 = 1'b0;
    low_new_s2 = s_s2[CNT_W-1:0];
    known_new_s2 = 1'b1;
    if (is_rec_s2) begin
      verdict_s2 = AW_VERDICT_REC_DROP;
    end else if (!synced_s2) begin
      verdict_s2 = AW_VERDICT_START;
      upd_sync_s2 = 1'b1;
      upd_e_s2 = 1'b1;
      upd_h_s2 = 1'b1;
      upd_miss_s2 = 1'b1;
      upd_known_s2 = 1'b1;
    end else if (!sess_eq_s2) begin
      verdict_s2 = AW_VERDICT_SESSION;
    end else if (below_s2) begin
      verdict_s2 = AW_VERDICT_DUP;
    end else if (!inwin_s2) begin
      verdict_s2 = AW_VERDICT_JUMP;
    end else if (eq_e_s2 && !unknown_s2) begin
      verdict_s2 = AW_VERDICT_APPLY;
      upd_e_s2 = 1'b1;
      upd_miss_s2 = 1'b1;
      upd_known_s2 = 1'b1;
      if (above_h_s2) begin
        // nothing held beyond E
        upd_h_s2 = 1'b1;
        ext_s2   = walk_s2;
        upd_r_s2 = walk_s2;
      end else begin
        // held successors: advance over them, or first look up S+1 when
        // the end of the advance is unknown
        miss_new_s2 = miss_dec_s2;
        ext_s2 = walk_s2;
        upd_r_s2 = 1'b1;
        upd_walk_s2 = 1'b1;
        if (miss_last_s2) begin
          trig_s2  = !walk_s2;
          e_new_s2 = h_next_s2;
          r_new_s2 = walk_s2 ? (r_s2 + span_s2 + {{(CNT_W - 1) {1'b0}}, 1'b1}) : span_s2;
        end else if (nomid_s2 || (low_known_s2 && !low_next_s2)) begin
          // S+1 is a hole: nothing to advance over beyond S itself
          upd_r_s2 = walk_s2;
          upd_walk_s2 = walk_s2;
          r_new_s2 = r_s2 + {{(CNT_W - 1) {1'b0}}, 1'b1};
          upd_low_s2 = nomid_s2;
          low_new_s2 = h_lo_s2;
        end else if (low_known_s2) begin
          // S+1 is held: advance to the first sequence not held, whose
          // lowest held successor is then unknown
          trig_s2 = !walk_s2;
          exact_new_s2 = 1'b0;
          known_new_s2 = 1'b0;
          r_new_s2 = walk_s2 ? (r_s2 + {{(CNT_W - 1) {1'b0}}, 1'b1}) : {CNT_W{1'b0}};
        end else begin
          probe_s2 = !walk_s2;
          upd_busy_s2 = !walk_s2;
          exact_new_s2 = 1'b0;
          known_new_s2 = 1'b0;
          r_new_s2 = walk_s2 ? (r_s2 + {{(CNT_W - 1) {1'b0}}, 1'b1}) : {CNT_W{1'b0}};
        end
      end
    end else if (above_h_s2) begin
      // a first hold is the lowest. While an advance of unknown end runs, E
      // may reach this sequence, so the lowest stays unknown.
      verdict_s2 = AW_VERDICT_HOLD;
      upd_h_s2 = 1'b1;
      upd_miss_s2 = 1'b1;
      miss_new_s2 = miss_s2 + gap_s2;
      upd_low_s2 = empty_s2 && !unknown_s2;
      upd_known_s2 = empty_s2 && !unknown_s2;
    end else if (same_s2) begin
      // the open lookup of the same sequence holds it or finds it held
      verdict_s2 = AW_VERDICT_DUP;
    end else begin
      verdict_s2 = AW_VERDICT_HOLD;
      check_s2 = 1'b1;
      upd_busy_s2 = 1'b1;
      upd_low_s2 = low_below_s2;
    end
  end

  // channel state: intake writes on odd cycles, the advance engine on even ones
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_synced <= {NC{1'b0}};
      ch_walk <= {NC{1'b0}};
      ch_exact <= {NC{1'b1}};
      ch_low_known <= {NC{1'b1}};
      for (i = 0; i < NC; i = i + 1) begin
        ch_sess[i] <= {AW_FSESS_W{1'b0}};
        ch_e[i] <= {AW_SEQ_W{1'b0}};
        ch_h[i] <= {AW_SEQ_W{1'b0}};
        ch_miss[i] <= {CNT_W{1'b0}};
        ch_r[i] <= {CNT_W{1'b0}};
        ch_gen[i] <= {AW_HOLD_GEN_W{1'b0}};
        ch_low[i] <= {CNT_W{1'b0}};
      end
    end else begin
      // intake
      if (acc_s2) begin
        if (upd_sync_s2) begin
          ch_synced[c_s2] <= 1'b1;
          ch_sess[c_s2]   <= sess_s2;
        end
        if (upd_e_s2) begin
          ch_e[c_s2] <= e_new_s2;
        end
        if (upd_h_s2) begin
          ch_h[c_s2] <= s_s2;
        end
        if (upd_miss_s2) begin
          ch_miss[c_s2] <= (miss_dec_s8 && (c_s8 == c_s2)) ?
              (miss_new_s2 - {{(CNT_W - 1) {1'b0}}, 1'b1}) : miss_new_s2;
        end
        if (upd_r_s2) begin
          ch_r[c_s2] <= r_new_s2;
        end
        if (upd_walk_s2) begin
          ch_walk[c_s2]  <= 1'b1;
          ch_exact[c_s2] <= exact_new_s2;
        end
        if (upd_low_s2) begin
          ch_low[c_s2] <= low_new_s2;
        end
        if (upd_known_s2) begin
          ch_low_known[c_s2] <= known_new_s2;
        end
      end

      // lookup result
      if (miss_dec_s8 && !(acc_s2 && upd_miss_s2 && (c_s2 == c_s8))) begin
        ch_miss[c_s8] <= ch_miss[c_s8] - {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
      if (v_s8 && probe_s8 && !hit_s8) begin
        ch_walk[c_s8]  <= 1'b0;
        ch_exact[c_s8] <= 1'b1;
      end

      // advance engine
      for (i = 0; i < NC; i = i + 1) begin
        if (wk_chan_sel[i]) begin
          if (wk_r_dec) begin
            ch_r[i] <= wk_sel_r - {{(CNT_W - 1) {1'b0}}, 1'b1};
          end
          if (wk_e_we) begin
            ch_e[i] <= wk_e_value;
          end
          if (wk_done) begin
            ch_walk[i]  <= 1'b0;
            ch_exact[i] <= 1'b1;
          end
        end
      end
    end
  end

  // open lookups per channel, counted from s2 to s8. Both ends fall on odd
  // cycles, so the count read at s1 (even) is the one s2 sees.
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_open
      wire [OPEN_W-1:0] open_left;
      wire open_add;

      assign open_left = ch_open[chan] - {{(OPEN_W - 1) {1'b0}}, (v_s8 && (c_s8 == chan))};
      assign open_add = acc_s2 && upd_busy_s2 && (c_s2 == chan);
      assign open_next[chan*OPEN_W+:OPEN_W] = open_left + {{(OPEN_W - 1) {1'b0}}, open_add};
      assign ch_open_any[chan] = (ch_open[chan] != {OPEN_W{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NC; i = i + 1) begin
        ch_open[i] <= {OPEN_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NC; i = i + 1) begin
        ch_open[i] <= open_next[i*OPEN_W+:OPEN_W];
      end
    end
  end

  // s3 to s8
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s3 <= 1'b0;
      v_s4 <= 1'b0;
    end else begin
      v_s3 <= acc_s2;
      v_s4 <= v_s3;
    end
  end

  always @(posedge clk) begin
    check_s3 <= check_s2;
    ext_s3 <= ext_s2;
    trig_s3 <= trig_s2;
    probe_s3 <= probe_s2;
    pseq_s3 <= s_next_s2;
    verdict_s3 <= verdict_s2;
    line_s3 <= line_s2;
    c_s3 <= c_s2;
    sess_s3 <= sess_s2;
    s_s3 <= s_s2;
    cell_s3 <= cell_s2;
    time_s3 <= time_s2;
    gen_s3 <= gen_s2;

    check_s4 <= check_s3;
    ext_s4 <= ext_s3;
    trig_s4 <= trig_s3;
    probe_s4 <= probe_s3;
    pseq_s4 <= pseq_s3;
    verdict_s4 <= verdict_s3;
    line_s4 <= line_s3;
    c_s4 <= c_s3;
    sess_s4 <= sess_s3;
    s_s4 <= s_s3;
    cell_s4 <= cell_s3;
    time_s4 <= time_s3;
    gen_s4 <= gen_s3;
  end

  // lookups: ring data, then the meta entry it names, then the compare
  aw_feed_arb_look #(
      .CELL_W(CELL_W),
      .META_W(META_W),
      .META_HELD(META_HELD),
      .META_CHAN_LSB(META_CHAN_LSB),
      .META_SESS_LSB(META_SESS_LSB),
      .META_SEQ_LSB(META_SEQ_LSB),
      .META_GEN_LSB(META_GEN_LSB)
  ) u_look (
      .clk(clk),
      .rst_n(rst_n),
      .look_in(v_s4 && (check_s4 || probe_s4)),
      .probe_in(probe_s4),
      .line_in(line_s4),
      .chan_in(c_s4),
      .sess_in(sess_s4),
      .seq_in(probe_s4 ? pseq_s4 : s_s4),
      .cell_in(cell_s4),
      .time_in(time_s4),
      .gen_in(gen_s4),
      .ring_rdata(ring_rdata[CELL_W-1:0]),
      .meta_rdata(meta_rdata),
      .look_s7(look_s7),
      .c_s7(c_s7),
      .sess_s7(sess_s7),
      .s_s7(s_s7),
      .cell_s7(cell_s7),
      .gen_s7(gen_s7),
      .dup_s7(dup_s7),
      .e_low_s7(e_low_s7),
      .v_s5(v_s5),
      .probe_s5(probe_s5),
      .c_s5(c_s5),
      .s_s5(s_s5),
      .v_s6(v_s6),
      .probe_s6(probe_s6),
      .c_s6(c_s6),
      .s_s6(s_s6),
      .found_s5(found_s5),
      .v_s8(v_s8),
      .probe_s8(probe_s8),
      .line_s8(line_s8),
      .c_s8(c_s8),
      .sess_s8(sess_s8),
      .s_s8(s_s8),
      .cell_s8(cell_s8),
      .time_s8(time_s8),
      .gen_s8(gen_s8),
      .hit_s8(hit_s8),
      .dup_s8(dup_s8)
  );

  assign look_s8 = v_s8 && !probe_s8;
  assign e_low_s7 = ch_e[c_s7][AW_WINDOW_W:0];
  assign miss_dec_s8 = look_s8 && !dup_s8;

  // s4 list op of a verdict that needed no lookup
  assign op_s4 = v_s4 && !check_s4 && !ext_s4;
  assign op_code_s4 = ((verdict_s4 == AW_VERDICT_APPLY) || (verdict_s4 == AW_VERDICT_START)) ?
      AW_LOP_APPLY : ((verdict_s4 == AW_VERDICT_HOLD) ? AW_LOP_HOLD : AW_LOP_FREE_PKT);

  // reorder ring: s3 on even cycles, s8 and the advance engine on odd ones
  assign walk_issue_ok = init_done_q && odd_q && !v_s8 && op_room;

  // an advance read may predate a ring or meta write of its channel made in
  // the last few cycles, or one still in a lookup. A miss then is retried
  // instead of ending the advance.
  assign ring_wr_chan = v_s3 ? c_s3 : c_s8;
  assign ring_wr_slot = v_s3 ? s_s3[AW_WINDOW_W-1:0] : s_s8[AW_WINDOW_W-1:0];
  assign ring_wr_now = (v_s3 && !check_s3 && !probe_s3 && (ext_s3 || (verdict_s3 == AW_VERDICT_HOLD))) ||
      (look_s8 && !dup_s8);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= {RECENT{1'b0}};
    end else begin
      recent_valid_q <= {recent_valid_q[RECENT-2:0], ring_wr_now};
    end
  end

  always @(posedge clk) begin
    recent_chan_q <= {recent_chan_q[(RECENT-1)*AW_CHAN_W-1:0], ring_wr_chan};
    recent_slot_q <= {recent_slot_q[(RECENT-1)*AW_WINDOW_W-1:0], ring_wr_slot};
  end

  // fields of the advancing channel, selected by its one-hot register
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_r_flags
      assign ch_r_known[chan] = (ch_r[chan] != {CNT_W{1'b0}});
      assign ch_r_last[chan]  = (ch_r[chan] == {{(CNT_W - 1) {1'b0}}, 1'b1});
    end
  endgenerate

  always @(*) begin
    wk_sel_e = {AW_SEQ_W{1'b0}};
    wk_sel_r = {CNT_W{1'b0}};
    wk_sel_sess = {AW_FSESS_W{1'b0}};
    wk_sel_gen = {AW_HOLD_GEN_W{1'b0}};
    for (ch = 0; ch < NC; ch = ch + 1) begin
      wk_sel_e = wk_sel_e | (ch_e[ch] & {AW_SEQ_W{wk_chan_sel[ch]}});
      wk_sel_r = wk_sel_r | (ch_r[ch] & {CNT_W{wk_chan_sel[ch]}});
      wk_sel_sess = wk_sel_sess | (ch_sess[ch] & {AW_FSESS_W{wk_chan_sel[ch]}});
      wk_sel_gen = wk_sel_gen | (ch_gen[ch] & {AW_HOLD_GEN_W{wk_chan_sel[ch]}});
    end
    wk_sel_known = |(ch_r_known & wk_chan_sel);
    wk_sel_last  = |(ch_r_last & wk_chan_sel);
    wk_sel_exact = |(ch_exact & wk_chan_sel);
  end

  // only writes of the slot the advance decides on matter. Decisions fall on
  // even cycles, when open checks sit at s3, s5 and s7.
  assign wk_slot = wk_hit_seq[AW_WINDOW_W-1:0];

  always @(*) begin
    wk_hold_off = (ring_wr_now && (ring_wr_chan == wk_chan) && (ring_wr_slot == wk_slot)) ||
        (v_s3 && check_s3 && (c_s3 == wk_chan) && (s_s3[AW_WINDOW_W-1:0] == wk_slot)) ||
        (v_s5 && !probe_s5 && (c_s5 == wk_chan) && (s_s5[AW_WINDOW_W-1:0] == wk_slot)) ||
        (look_s7 && (c_s7 == wk_chan) && (s_s7[AW_WINDOW_W-1:0] == wk_slot));
    for (i = 0; i < RECENT; i = i + 1) begin
      if (recent_valid_q[i] && (recent_chan_q[i*AW_CHAN_W+:AW_CHAN_W] == wk_chan) &&
          (recent_slot_q[i*AW_WINDOW_W+:AW_WINDOW_W] == wk_slot)) begin
        wk_hold_off = 1'b1;
      end
    end
  end

  // ring port, registered a cycle ahead so that no logic sits in front of the
  // ring macros. The s3 and s8 uses come from s2 and s7, and a walk read takes
  // the address left when neither is due. Walk reads fall on odd cycles
  // without s8, so they never meet an s3 or s8 use.
  always @(*) begin
    ring_en_next = 1'b0;
    ring_we_next = 1'b0;
    ring_addr_next = wk_ring_addr_next;
    ring_wdata_next = {1'b1, cell_s7};
    if (acc_s2) begin
      ring_en_next = check_s2 || probe_s2 || ext_s2 || (verdict_s2 == AW_VERDICT_HOLD);
      ring_we_next = !check_s2 && !probe_s2;
      ring_addr_next = {c_s2, (probe_s2 ? s_inc_lo_s2[AW_WINDOW_W-1:0] : s_s2[AW_WINDOW_W-1:0])};
      ring_wdata_next = {1'b0, cell_s2};
    end else if (look_s7) begin
      ring_en_next   = !dup_s7;
      ring_we_next   = 1'b1;
      ring_addr_next = {c_s7, s_s7[AW_WINDOW_W-1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_en_q <= 1'b0;
      ring_we_q <= 1'b0;
    end else begin
      ring_en_q <= ring_en_next;
      ring_we_q <= ring_we_next;
    end
  end

  always @(posedge clk) begin
    ring_addr_q  <= ring_addr_next;
    ring_wdata_q <= ring_wdata_next;
  end

  assign ring_en = ring_en_q || wk_ring_re;
  assign ring_we = ring_we_q;
  assign ring_addr = ring_addr_q;
  assign ring_wdata = ring_wdata_q;

  aw_ram_1rw #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RING_W)
  ) u_ring (
      .clk(clk),
      .en(ring_en),
      .we(ring_we),
      .addr(ring_addr),
      .wdata(ring_wdata),
      .rdata(ring_rdata)
  );

  // meta rams: bank A takes the entries written at s4, bank B those written
  // at s8, so that an s8 write and the s4 write of the descriptor taken four
  // cycles later land in the same cycle. Every ring entry names the bank of
  // its cell, and readers come through the ring, so each reads the bank that
  // holds the entry. Reads are at s5 (even) and by the advance engine (odd),
  // both with the ring data of the cycle before as the address.
  assign meta_re = v_s5 || wk_meta_re;
  assign meta_raddr = found_s5;

  always @(posedge clk) begin
    found_bank_q <= ring_rdata[RING_BANK];
    meta_bank_q  <= found_bank_q;
  end

  assign meta_rdata = meta_bank_q ? meta_b_rdata : meta_a_rdata;

  // write ports registered a cycle ahead: bank A from init, s3 and the advance
  // engine's w4, bank B from init, s7 and w4. An advance hit, known only from
  // its w5 compare, writes zero in its entry's bank at the address left when
  // nothing else is due.
  assign init_next  = !init_done_q && (init_cnt_q != INIT_LAST);

  always @(*) begin
    meta_a_we_next = 1'b0;
    meta_a_waddr_next = wk_hit_entry_next[CELL_W-1:0];
    meta_a_wdata_next = {META_W{1'b0}};
    if (init_next) begin
      meta_a_we_next = 1'b1;
      meta_a_waddr_next = init_cnt_q[CELL_W-1:0] + 1'b1;
    end else if (v_s3 && !check_s3) begin
      meta_a_we_next = 1'b1;
      meta_a_waddr_next = cell_s3;
      meta_a_wdata_next = {
        gen_s3, s_s3, sess_s3, c_s3, ext_s3, ((verdict_s3 == AW_VERDICT_HOLD) || ext_s3)
      };
    end
  end

  always @(*) begin
    meta_b_we_next = 1'b0;
    meta_b_waddr_next = wk_hit_entry_next[CELL_W-1:0];
    meta_b_wdata_next = {META_W{1'b0}};
    if (init_next) begin
      meta_b_we_next = 1'b1;
      meta_b_waddr_next = init_cnt_q[CELL_W-1:0] + 1'b1;
    end else if (look_s7) begin
      meta_b_we_next = 1'b1;
      meta_b_waddr_next = cell_s7;
      meta_b_wdata_next = {gen_s7, s_s7, sess_s7, c_s7, 1'b0, !dup_s7};
    end
  end

  // reset leaves the ports on the first init write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_a_we_q <= 1'b1;
      meta_a_waddr_q <= {CELL_W{1'b0}};
      meta_a_wdata_q <= {META_W{1'b0}};
      meta_b_we_q <= 1'b1;
      meta_b_waddr_q <= {CELL_W{1'b0}};
      meta_b_wdata_q <= {META_W{1'b0}};
    end else begin
      meta_a_we_q <= meta_a_we_next;
      meta_a_waddr_q <= meta_a_waddr_next;
      meta_a_wdata_q <= meta_a_wdata_next;
      meta_b_we_q <= meta_b_we_next;
      meta_b_waddr_q <= meta_b_waddr_next;
      meta_b_wdata_q <= meta_b_wdata_next;
    end
  end

  assign meta_a_we = meta_a_we_q || (wk_hit && !wk_hit_entry[RING_BANK]);
  assign meta_b_we = meta_b_we_q || (wk_hit && wk_hit_entry[RING_BANK]);

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(META_W)
  ) u_meta (
      .clk(clk),
      .rd_en(meta_re && !found_bank_q),
      .rd_addr(meta_raddr),
      .rd_data(meta_a_rdata),
      .wr_en(meta_a_we),
      .wr_addr(meta_a_waddr_q),
      .wr_data(meta_a_wdata_q)
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(META_W)
  ) u_meta_b (
      .clk(clk),
      .rd_en(meta_re && found_bank_q),
      .rd_addr(meta_raddr),
      .rd_data(meta_b_rdata),
      .wr_en(meta_b_we),
      .wr_addr(meta_b_waddr_q),
      .wr_data(meta_b_wdata_q)
  );

  // advance engine, which carries whole ring entries as its cells
  aw_feed_arb_walk #(
      .CELL_W(RING_W),
      .META_W(META_W),
      .META_HELD(META_HELD),
      .META_DIRECT(META_DIRECT),
      .META_CHAN_LSB(META_CHAN_LSB),
      .META_SESS_LSB(META_SESS_LSB),
      .META_SEQ_LSB(META_SEQ_LSB),
      .META_GEN_LSB(META_GEN_LSB)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .walk_enable(init_done_q),
      .walk_issue_ok(walk_issue_ok),
      .walk_hold_off(wk_hold_off),
      .wq_valid(wq_valid),
      .wq_chan(wq_chan),
      .wq_ready(wq_ready),
      .wk_chan(wk_chan),
      .wk_chan_sel(wk_chan_sel),
      .wk_ch_e(wk_sel_e),
      .wk_ch_r(wk_sel_r),
      .wk_ch_known(wk_sel_known),
      .wk_ch_last(wk_sel_last),
      .wk_ch_exact(wk_sel_exact),
      .wk_ch_sess(wk_sel_sess),
      .wk_ch_gen(wk_sel_gen),
      .wk_ring_re(wk_ring_re),
      .wk_ring_addr_next(wk_ring_addr_next),
      .ring_rdata(ring_rdata),
      .wk_meta_re(wk_meta_re),
      .meta_rdata(meta_rdata),
      .wk_hit(wk_hit),
      .wk_hit_direct(wk_hit_direct),
      .wk_hit_cell(wk_hit_entry),
      .wk_hit_cell_next(wk_hit_entry_next),
      .wk_hit_seq(wk_hit_seq),
      .wk_r_dec(wk_r_dec),
      .wk_e_we(wk_e_we),
      .wk_e_value(wk_e_value),
      .wk_done(wk_done),
      .wk_miss_known(wk_miss_known),
      .wk_busy(wk_busy)
  );

  // a trigger at s4 that meets a probe hit at s8 is pushed in the next cycle,
  // which has neither
  assign wq_trig = v_s4 && trig_s4;
  assign wq_probe_hit = v_s8 && probe_s8 && hit_s8;
  assign wq_push = wq_trig || wq_probe_hit || wq_spill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_spill_q <= 1'b0;
    end else begin
      wq_spill_q <= wq_trig && wq_probe_hit;
    end
  end

  always @(posedge clk) begin
    wq_spill_chan_q <= c_s4;
  end

  aw_fifo #(
      .DEPTH(NC),
      .WIDTH(AW_CHAN_W)
  ) u_walk_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wq_push),
      .in_ready(wq_in_ready),
      .in_data(wq_probe_hit ? c_s8 : (wq_trig ? c_s4 : wq_spill_chan_q)),
      .out_valid(wq_valid),
      .out_ready(wq_ready),
      .out_data(wq_chan),
      .count(wq_count)
  );

  // list ops: s4 and s8 on odd cycles, the advance engine on even ones. Both
  // of an odd cycle are pushed, the older (s8) first, into two banks filled
  // and drained in turn.
  assign op_look_data = {(dup_s8 ? AW_LOP_FREE_PKT : AW_LOP_HOLD), cell_s8, c_s8, s_s8};
  assign op_s4_data = {op_code_s4, cell_s4, c_s4, s_s4};
  assign op_walk_data = {
    (wk_hit_direct ? AW_LOP_APPLY : AW_LOP_MOVE_HELD), wk_hit_entry[CELL_W-1:0], wk_chan, wk_hit_seq
  };
  assign op_push = op_s4 || look_s8 || wk_hit;
  assign op_push_two = op_s4 && look_s8;
  assign op_first_data = look_s8 ? op_look_data : (op_s4 ? op_s4_data : op_walk_data);

  assign op_bank_push = op_wr_bank_q ? {op_push, op_push_two} : {op_push_two, op_push};
  assign op_bank_in_data = op_wr_bank_q ? {op_first_data, op_s4_data} : {op_s4_data, op_first_data};
  assign op_bank_pop = {op_rd_bank_q, !op_rd_bank_q} & {2{rec_lop_ready}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_wr_bank_q <= 1'b0;
      op_rd_bank_q <= 1'b0;
    end else begin
      op_wr_bank_q <= op_wr_bank_q ^ (op_push && !op_push_two);
      op_rd_bank_q <= op_rd_bank_q ^ (arb_lop_valid && rec_lop_ready);
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_op
      aw_fifo #(
          .DEPTH(OP_BANK_DEPTH),
          .WIDTH(OP_W)
      ) u_op_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(op_bank_push[bank]),
          .in_ready(op_bank_in_ready[bank]),
          .in_data(op_bank_in_data[bank*OP_W+:OP_W]),
          .out_valid(op_bank_valid[bank]),
          .out_ready(op_bank_pop[bank]),
          .out_data(op_bank_out_data[bank*OP_W+:OP_W]),
          .count(op_bank_count[bank*OP_BANK_CNT_W+:OP_BANK_CNT_W])
      );
    end
  endgenerate

  assign op_in_ready = &op_bank_in_ready;
  assign op_count = {{(OP_CNT_W - OP_BANK_CNT_W) {1'b0}}, op_bank_count[0+:OP_BANK_CNT_W]} +
      {{(OP_CNT_W - OP_BANK_CNT_W) {1'b0}}, op_bank_count[OP_BANK_CNT_W+:OP_BANK_CNT_W]};
  assign arb_lop_valid = op_rd_bank_q ? op_bank_valid[1] : op_bank_valid[0];
  assign op_out_data = op_rd_bank_q ? op_bank_out_data[OP_W+:OP_W] : op_bank_out_data[0+:OP_W];

  assign arb_lop_code = op_out_data[OP_W-1-:AW_LOP_W];
  assign arb_lop_pkt = op_out_data[AW_CHAN_W+AW_SEQ_W+:CELL_W];
  assign arb_lop_chan = op_out_data[AW_SEQ_W+:AW_CHAN_W];
  assign arb_lop_seq = op_out_data[AW_SEQ_W-1:0];

  // one event per classified descriptor. An s4 event that meets an s8 one
  // goes out in the next cycle, which has none of its own.
  assign ev_s4 = v_s4 && !check_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      ev_code_q  <= 3'd0;
      ev_line_q  <= 2'd0;
      ev_chan_q  <= {AW_CHAN_W{1'b0}};
      ev_time_q  <= {AW_TIME_W{1'b0}};
      ev_spill_q <= 1'b0;
    end else begin
      ev_valid_q <= ev_s4 || look_s8 || ev_spill_q;
      ev_spill_q <= ev_s4 && look_s8;
      if (look_s8) begin
        ev_code_q <= dup_s8 ? AW_VERDICT_DUP : AW_VERDICT_HOLD;
        ev_line_q <= line_s8;
        ev_chan_q <= c_s8;
        ev_time_q <= time_s8;
      end else if (v_s4) begin
        ev_code_q <= verdict_s4;
        ev_line_q <= line_s4;
        ev_chan_q <= c_s4;
        ev_time_q <= time_s4;
      end else if (ev_spill_q) begin
        ev_code_q <= ev_spill_code_q;
        ev_line_q <= ev_spill_line_q;
        ev_chan_q <= ev_spill_chan_q;
        ev_time_q <= ev_spill_time_q;
      end
    end
  end

  always @(posedge clk) begin
    ev_spill_code_q <= verdict_s4;
    ev_spill_line_q <= line_s4;
    ev_spill_chan_q <= c_s4;
    ev_spill_time_q <= time_s4;
  end

  assign seq_ev_valid = ev_valid_q;
  assign seq_ev_code  = ev_code_q;
  assign seq_ev_line  = ev_line_q;
  assign seq_ev_chan  = ev_chan_q;
  assign seq_ev_time  = ev_time_q;

  // queue status is read only by the bound checker
  wire unused_status;
  assign unused_status = &{
    1'b0,
    in_ready,
    in_head_valid,
    in_count,
    ord_count,
    ord_in_ready,
    op_in_ready,
    wq_in_ready,
    wq_count,
    wk_miss_known,
    wk_busy
  };

  // session and generation reach s8 for the look checker only, since the s8
  // meta write is taken from s7
  wire unused_s8;
  assign unused_s8 = &{1'b0, sess_s8, gen_s8};

  // the advance compares only the ring slot of an open check at s5
  wire unused_s5;
  assign unused_s5 = &{1'b0, s_s5[AW_SEQ_W-1:AW_WINDOW_W]};

  // the bank of an advance hit's zero write is taken at w5, with the hit
  wire unused_bank;
  assign unused_bank = &{1'b0, wk_hit_entry_next[RING_BANK]};

  // line silence
  aw_feed_arb_line u_line (
      .clk(clk),
      .rst_n(rst_n),
      .ptp_time(ptp_time),
      .cfg_line_timeout(cfg_line_timeout),
      .rx_desc_valid(rx_desc_valid),
      .rx_desc_time(rx_desc_time),
      .seq_line_up(seq_line_up),
      .seq_line_down_evt(seq_line_down_evt),
      .seq_line_up_evt(seq_line_up_evt)
  );

endmodule
