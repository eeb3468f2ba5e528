module aw_feed_arb_judge #(
    parameter integer CELL_W = 12,
    parameter integer PAY_W  = 12,
    parameter integer OP_W   = 64
) (
    input wire clk,
    input wire rst_n,
    output wire odd,
    input wire [31:0] cfg_line_timeout,
    input wire [31:0] cfg_gap_timer,
    input wire [2:0] line_up,
    input wire head_valid,
    input wire [1:0] head_line,
    input wire [4:0] head_chan,
    input wire [31:0] head_chan_sel,
    input wire [31:0] head_sess,
    input wire [63:0] head_seq,
    input wire [CELL_W-1:0] head_cell,
    input wire [63:0] head_time,
    input wire [31:0] head_twin_sel,
    output wire head_take,
    input wire req_valid,
    input wire [4:0] req_chan,
    input wire [63:0] now,
    output wire req_take,
    output wire [32:0] thr_scan,
    input wire op_room,
    input wire [31:0] wk_chan_sel,
    input wire [10:0] wk_r_dec,
    input wire wk_done,
    input wire wk_emit,
    input wire wk_emit_gap,
    input wire [10:0] wk_emit_lo,
    output reg [63:0] wk_ch_e,
    output reg [10:0] wk_ch_r,
    output reg [31:0] wk_ch_sess,
    output wire wq_push,
    output wire [4:0] wq_chan,
    output wire ring_we_next,
    output wire [14:0] ring_addr_next,
    output wire [PAY_W:0] ring_wdata_next,
    output wire op_first_valid,
    output wire [OP_W-1:0] op_first_data,
    output wire op_second_valid,
    output wire [OP_W-1:0] op_second_data,
    output wire [2047:0] front_time_flat,
    output wire [31:0] front_valid,
    output wire [31:0] front_loading,
    output wire ev_valid,
    output wire [2:0] ev_code,
    output wire [1:0] ev_line,
    output wire [4:0] ev_chan,
    output wire hole_valid,
    output wire [2:0] hole_code,
    output wire [4:0] hole_chan,
    output wire [63:0] hole_lo,
    output wire [63:0] hole_hi,
    output wire [63:0] hole_time,
    output wire [63:0] hole_high
);

  `include "aw_defs.vh"
  `include "aw_feed_arith.vh"

  localparam integer NC = AW_N_CHAN;
  localparam integer OW = AW_HOLE_OFS_W;
  localparam integer RW = AW_WINDOW_W + 1;
  localparam [RW-1:0] R_ONE = {{(RW - 1) {1'b0}}, 1'b1};
  localparam [OW-1:0] OFS_ONE = {{(OW - 1) {1'b0}}, 1'b1};

  // actions of a slot
  localparam [2:0] ACT_NONE = 3'd0;
  localparam [2:0] ACT_VERDICT = 3'd1;
  localparam [2:0] ACT_RESYNC = 3'd2;
  localparam [2:0] ACT_MARK = 3'd3;
  localparam [2:0] ACT_DECLARE = 3'd4;

  localparam integer CNT_W = AW_GAP_COUNT_W;
  localparam [CNT_W-1:0] GAP_MAX = AW_GAP_MAX[CNT_W-1:0];

  integer i;

  reg odd_q;
  reg [32:0] thr_ptp_q;
  reg [32:0] thr_scan_q;

  // channel state
  reg [NC-1:0] ch_synced;
  reg [NC-1:0] ch_walk;
  reg [NC-1:0] ch_owed;
  reg [NC-1:0] ch_accepted;
  reg [OW-1:0] ch_mark[0:NC-1];
  reg [AW_FSESS_W-1:0] ch_sess[0:NC-1];
  reg [AW_SEQ_W-1:0] ch_e[0:NC-1];
  reg [AW_SEQ_W-1:0] ch_hp[0:NC-1];
  reg [RW-1:0] ch_r[0:NC-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q <= 1'b0;
      thr_ptp_q <= 33'd0;
      thr_scan_q <= 33'd0;
    end else begin
      odd_q <= !odd_q;
      thr_ptp_q <= {1'b0, cfg_gap_timer} + {1'b0, AW_DECLARE_SLACK_NS};
      // the scan waits a little longer, so that every descriptor that arrived
      // by the deadline has left the receivers
      thr_scan_q <= {1'b0, cfg_gap_timer} + {1'b0, AW_DECLARE_SLACK_NS + AW_SCAN_MARGIN_NS};
    end
  end

  assign odd = odd_q;
  assign thr_scan = thr_scan_q;

  // s1: a declaration request takes the slot ahead of a descriptor
  wire issue_s1;
  wire decl_s1;
  wire [AW_CHAN_W-1:0] c_s1;
  wire [NC-1:0] sel_s1;
  wire [NC-1:0] req_sel;
  wire [AW_SEQ_W-1:0] s_s1;
  wire [AW_TIME_W-1:0] t_s1;
  reg [AW_SEQ_W-1:0] e_s1;
  reg [AW_SEQ_W-1:0] hp_s1;
  reg [AW_FSESS_W-1:0] sess_c_s1;
  reg [RW-1:0] r_c_s1;

  assign issue_s1 = !odd_q && op_room && (req_valid || head_valid);
  assign decl_s1 = req_valid;
  assign req_sel = {{(NC - 1) {1'b0}}, 1'b1} << req_chan;
  assign c_s1 = decl_s1 ? req_chan : head_chan;
  assign sel_s1 = decl_s1 ? req_sel : head_chan_sel;
  assign s_s1 = head_seq;
  assign t_s1 = decl_s1 ? now : head_time;
  assign req_take = issue_s1 && decl_s1;

  always @(*) begin
    e_s1 = {AW_SEQ_W{1'b0}};
    hp_s1 = {AW_SEQ_W{1'b0}};
    sess_c_s1 = {AW_FSESS_W{1'b0}};
    r_c_s1 = {RW{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      e_s1 = e_s1 | (ch_e[i] & {AW_SEQ_W{sel_s1[i]}});
      hp_s1 = hp_s1 | (ch_hp[i] & {AW_SEQ_W{sel_s1[i]}});
      sess_c_s1 = sess_c_s1 | (ch_sess[i] & {AW_FSESS_W{sel_s1[i]}});
      r_c_s1 = r_c_s1 | (ch_r[i] & {RW{sel_s1[i]}});
    end
  end

  // the walk issues the last declaration marked on its channel
  reg [OW-1:0] wk_mark;
  wire wk_mark_done;

  always @(*) begin
    wk_mark = {OW{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      wk_mark = wk_mark | (ch_mark[i] & {OW{wk_chan_sel[i]}});
    end
  end

  assign wk_mark_done = wk_emit && wk_emit_gap && (wk_emit_lo == wk_mark);

  reg v_s2;
  reg decl_s2;
  reg head_v_s2;
  reg twin_s2;
  reg [1:0] line_s2;
  reg [AW_CHAN_W-1:0] c_s2;
  reg [AW_FSESS_W-1:0] sess_s2;
  reg [AW_FSESS_W-1:0] sess_c_s2;
  reg [AW_SEQ_W-1:0] s_s2;
  reg [AW_SEQ_W-1:0] e_s2;
  reg [AW_SEQ_W-1:0] hp_s2;
  reg [CELL_W-1:0] cell_s2;
  reg [AW_TIME_W-1:0] t_s2;
  reg [AW_TIME_W-1:0] now_s2;
  reg synced_s2;
  reg sess_eq_s2;
  reg walk_s2;
  reg owed_s2;
  reg accepted_s2;
  reg other_up_s2;
  reg [RW-1:0] r_s2;
  reg [32:0] de_lo_s2;
  reg [32:0] de_hi_s2;
  reg [32:0] dh_lo_s2;
  reg [32:0] dh_hi_s2;
  reg [32:0] s_inc_lo_s2;
  reg top_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s2 <= 1'b0;
    end else begin
      v_s2 <= issue_s1;
    end
  end

  // the walk's write of this cycle is applied to the fields read here
  always @(posedge clk) begin
    decl_s2 <= decl_s1;
    head_v_s2 <= head_valid;
    twin_s2 <= |(head_twin_sel & sel_s1);
    line_s2 <= decl_s1 ? AW_LINE_R : head_line;
    c_s2 <= c_s1;
    sess_s2 <= head_sess;
    sess_c_s2 <= sess_c_s1;
    s_s2 <= s_s1;
    e_s2 <= e_s1;
    hp_s2 <= hp_s1;
    cell_s2 <= head_cell;
    t_s2 <= t_s1;
    now_s2 <= now;
    synced_s2 <= |(ch_synced & sel_s1);
    sess_eq_s2 <= (head_sess == sess_c_s1);
    walk_s2 <= |(ch_walk & sel_s1 & ~(wk_chan_sel &{NC{wk_done}}));
    owed_s2 <= |(ch_owed & sel_s1 & ~(wk_chan_sel &{NC{wk_mark_done}}));
    accepted_s2 <= |(ch_accepted & sel_s1);
    other_up_s2 <= (head_line == AW_LINE_A) ? line_up[AW_LINE_B] : line_up[AW_LINE_A];
    r_s2 <= r_c_s1 - ((|(wk_chan_sel & sel_s1)) ? wk_r_dec : {RW{1'b0}});
    de_lo_s2 <= sub_fast(s_s1[31:0], e_s1[31:0]);
    de_hi_s2 <= sub_fast(s_s1[63:32], e_s1[63:32]);
    dh_lo_s2 <= sub_fast(s_s1[31:0], hp_s1[31:0]);
    dh_hi_s2 <= sub_fast(s_s1[63:32], hp_s1[63:32]);
    s_inc_lo_s2 <= inc_fast(s_s1[31:0]);
    top_s2 <= &s_s1;
  end

  // s2: position against E and against the next sequence above the highest
  // seen (HP)
  wire below_s2;
  wire eq_e_s2;
  wire inwin_s2;
  wire lt_hp_s2;
  wire eq_hp_s2;
  wire [AW_SEQ_W-1:0] s_next_s2;
  wire [OW-1:0] e_lo_s2;
  wire [OW-1:0] hp_lo_s2;
  wire [OW-1:0] s_lo_s2;
  wire de_hi_zero;

  assign de_hi_zero = ((de_hi_s2 == 33'd0) && !de_lo_s2[32]) || ((de_hi_s2 == 33'd1) && de_lo_s2[32]);
  assign below_s2 = de_hi_s2[32] || ((de_hi_s2 == 33'd0) && de_lo_s2[32]);
  assign eq_e_s2 = (de_hi_s2 == 33'd0) && (de_lo_s2 == 33'd0);
  assign inwin_s2 = !below_s2 && de_hi_zero &&
      (de_lo_s2[31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b0}});
  assign lt_hp_s2 = dh_hi_s2[32] || ((dh_hi_s2 == 33'd0) && dh_lo_s2[32]);
  assign eq_hp_s2 = (dh_hi_s2 == 33'd0) && (dh_lo_s2 == 33'd0);
  assign s_next_s2 = {s_s2[63:32] + {31'd0, s_inc_lo_s2[32]}, s_inc_lo_s2[31:0]};
  assign e_lo_s2 = e_s2[OW-1:0];
  assign hp_lo_s2 = hp_s2[OW-1:0];
  assign s_lo_s2 = s_s2[OW-1:0];

  // hole records
  wire h_front_valid;
  wire h_front_single;
  wire h_front_line_b;
  wire h_front_late;
  wire h_front_due;
  wire h_front_head_past;
  wire [OW-1:0] h_front_hi;
  wire h_next_valid;
  wire [OW-1:0] h_next_lo;
  wire h_loading;
  wire h_in_hole;
  wire h_split;
  wire h_full;
  reg do_clear;
  reg do_drop;
  reg do_inc;
  reg do_fill;
  reg do_reveal;

  aw_feed_arb_hole u_hole (
      .clk(clk),
      .rst_n(rst_n),
      .sel_s1(sel_s1),
      .time_s1(t_s1),
      .head_time_s1(head_time),
      .s_lo_s1(s_s1[OW-1:0]),
      .thr_gap(cfg_gap_timer),
      .thr_ptp(thr_ptp_q),
      .chan_s2(c_s2),
      .s_lo_s2(s_lo_s2),
      .hp_lo_s2(hp_lo_s2),
      .line_b_s2(line_s2 == AW_LINE_B),
      .time_s2(t_s2),
      .do_clear_s2(do_clear),
      .do_drop_s2(do_drop),
      .do_inc_s2(do_inc),
      .do_fill_s2(do_fill),
      .do_reveal_s2(do_reveal),
      .front_valid_s2(h_front_valid),
      .front_single_s2(h_front_single),
      .front_line_b_s2(h_front_line_b),
      .front_late_s2(h_front_late),
      .front_due_s2(h_front_due),
      .front_head_past_s2(h_front_head_past),
      .front_hi_s2(h_front_hi),
      .next_valid_s2(h_next_valid),
      .next_lo_s2(h_next_lo),
      .loading_s2(h_loading),
      .in_hole_s2(h_in_hole),
      .split_s2(h_split),
      .full_s2(h_full),
      .front_time_flat(front_time_flat),
      .front_valid(front_valid),
      .front_loading(front_loading)
  );

  // claims and runs below E
  wire c_accept;
  wire [AW_SEQ_W-1:0] c_accept_seq;
  wire [AW_FSESS_W-1:0] c_accept_sess;
  wire c_any;
  wire c_below_fire;
  wire [AW_SEQ_W-1:0] c_below_low;
  reg claim_pkt;
  reg contra;
  reg below_pkt;
  reg above_pkt;
  reg claim_clear;

  aw_feed_arb_claim u_claim (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_line_timeout(cfg_line_timeout),
      .sel_s1(sel_s1),
      .sess_s1(head_sess),
      .seq_s1(s_s1),
      .time_s1(t_s1),
      .chan_s2(c_s2),
      .line_b_s2(line_s2 == AW_LINE_B),
      .other_up_s2(other_up_s2),
      .sess_s2(sess_s2),
      .seq_s2(s_s2),
      .seq_next_s2(s_next_s2),
      .time_s2(t_s2),
      .claim_pkt_s2(claim_pkt),
      .contra_s2(contra),
      .below_pkt_s2(below_pkt),
      .above_pkt_s2(above_pkt),
      .clear_s2(claim_clear),
      .accept_s2(c_accept),
      .accept_seq_s2(c_accept_seq),
      .accept_sess_s2(c_accept_sess),
      .any_claim_s2(c_any),
      .below_fire_s2(c_below_fire),
      .below_low_s2(c_below_low)
  );

  // s2: slot classes
  wire feed_s2;
  wire pkt_s2;
  wire cur_s2;
  wire jumpish_s2;
  wire below_cur_s2;
  wire inwin_cur_s2;
  wire reveal_s2;
  wire ring_far_s2;
  wire mark_far_s2;
  wire [RW:0] ring_span_s2;
  wire fill_cand_s2;
  wire other_decl_s2;
  wire holes_s2;
  wire far_s2;
  wire far_large_s2;

  assign feed_s2 = (line_s2 != AW_LINE_R);
  assign pkt_s2 = v_s2 && !decl_s2;
  assign cur_s2 = pkt_s2 && feed_s2 && synced_s2 && sess_eq_s2;
  assign jumpish_s2 = pkt_s2 && feed_s2 && synced_s2 && !top_s2 &&
      (!sess_eq_s2 || (!below_s2 && !inwin_s2));
  assign below_cur_s2 = cur_s2 && below_s2;
  assign inwin_cur_s2 = cur_s2 && inwin_s2 && !top_s2;
  assign reveal_s2 = !lt_hp_s2 && !eq_hp_s2;

  // a ring slot may be written only while the walk has read the slot's last
  // use, one window below it
  assign ring_span_s2 = {1'b0, de_lo_s2[AW_WINDOW_W:0]} + {1'b0, r_s2};
  assign ring_far_s2 = inwin_cur_s2 && ring_span_s2[RW];
  assign mark_far_s2 = r_s2[RW-1];

  // a fill candidate waits for the declarations still in the ring, so that
  // gap recovery has opened their gaps before it judges the candidate
  assign fill_cand_s2 = below_cur_s2 || (pkt_s2 && !feed_s2 && synced_s2 && sess_eq_s2);
  // the hole at E is declared by a later packet of the other feed line or by
  // ptp_time. A descriptor checks both, so it is never judged ahead of a
  // declaration that is due. A feed B packet of the channel with the same
  // ingress time declares ahead of the feed A packet judged before it.
  assign other_decl_s2 = pkt_s2 && feed_s2 && synced_s2 && h_front_valid &&
      (((((line_s2 == AW_LINE_B) != h_front_line_b) || twin_s2) && h_front_late) || h_front_due);
  assign holes_s2 = inwin_cur_s2 && !eq_e_s2 && h_full &&
      (reveal_s2 ? !eq_hp_s2 : (lt_hp_s2 && h_in_hole && h_split));

  // a packet beyond the window of the claim it has just accepted: the hole
  // from the claim up to it is declared at once, or resyncs when too large
  assign far_s2 = accepted_s2 && cur_s2 && !below_s2 && !inwin_s2 && !top_s2;
  assign far_large_s2 = !de_hi_zero || (de_lo_s2[31:CNT_W] != {(32 - CNT_W) {1'b0}}) ||
      (de_lo_s2[CNT_W-1:0] > GAP_MAX);

  // s2: the slot's action
  reg [2:0] act;
  reg stall;
  reg [AW_RSY_W-1:0] rsy_cause;
  reg [AW_SEQ_W-1:0] rsy_seq;

  always @(*) begin
    act = ACT_NONE;
    stall = 1'b0;
    rsy_cause = AW_RSY_HOLES;
    rsy_seq = s_s2;
    if (v_s2 && h_loading && synced_s2) begin
      stall = 1'b1;
    end else if (decl_s2) begin
      // a descriptor that arrived by the deadline is judged first, and the
      // scan asks again
      if (v_s2 && synced_s2 && h_front_valid && h_front_due && !mark_far_s2 &&
          (!head_v_s2 || h_front_head_past)) begin
        act = ACT_MARK;
      end
    end else if (v_s2) begin
      if (far_s2 && far_large_s2) begin
        act = ACT_RESYNC;
        rsy_cause = AW_RSY_GAP_LARGE;
        stall = walk_s2;
      end else if (far_s2) begin
        act   = ACT_DECLARE;
        stall = walk_s2;
      end else if (jumpish_s2 && c_accept) begin
        act = ACT_RESYNC;
        rsy_cause = AW_RSY_CLAIM;
        rsy_seq = c_accept_seq;
        stall = walk_s2;
      end else if (other_decl_s2) begin
        act   = ACT_MARK;
        stall = mark_far_s2;
      end else if (below_cur_s2 && c_below_fire) begin
        act = ACT_RESYNC;
        rsy_cause = AW_RSY_BELOW_E;
        rsy_seq = c_below_low;
        stall = walk_s2;
      end else if (holes_s2) begin
        act   = ACT_RESYNC;
        stall = walk_s2;
      end else if (ring_far_s2 || (fill_cand_s2 && owed_s2)) begin
        stall = 1'b1;
      end else begin
        act = ACT_VERDICT;
      end
    end
    if (stall) begin
      act = ACT_NONE;
    end
  end

  assign head_take = (act == ACT_VERDICT);

  // s2: verdict and the new channel state
  reg [2:0] verdict;
  reg ev_en;
  reg [AW_LOP_W-1:0] op1_code;
  reg op1_en;
  reg [AW_LOP_W-1:0] op2_code;
  reg op2_en;
  reg [AW_SEQ_W-1:0] op_seq;
  reg [CELL_W-1:0] op_cell;
  reg [CNT_W-1:0] op_count;
  reg [AW_FSESS_W-1:0] op_sess;
  reg ring_we;
  reg ring_gap;
  reg [AW_WINDOW_W-1:0] ring_slot;
  reg [PAY_W-1:0] ring_pay;
  reg upd_e;
  reg upd_hp;
  reg upd_r;
  reg [AW_SEQ_W-1:0] e_new;
  reg [AW_SEQ_W-1:0] hp_new;
  reg [RW-1:0] r_new;
  reg push_walk;
  reg start;
  reg set_sess;
  reg [AW_FSESS_W-1:0] sess_new;
  reg mark_set;
  reg [2:0] hev_code;
  reg hev_en;
  reg hev_all;
  reg [2:0] cev_code;
  reg cev_en;
  reg [AW_SEQ_W-1:0] front_end;
  reg [RW-1:0] front_gap;
  reg [RW-1:0] past_front;

  always @(*) begin
    // where E goes when the front record is dropped
    if (h_next_valid) begin
      front_end = {((h_next_lo < e_lo_s2) ? hp_s2[63:11] : e_s2[63:11]), h_next_lo};
      front_gap = h_next_lo - e_lo_s2;
    end else begin
      front_end = hp_s2;
      front_gap = hp_lo_s2 - e_lo_s2;
    end
    past_front = front_gap - R_ONE;
  end

  always @(*) begin
    verdict = AW_VERDICT_DUP;
    ev_en = 1'b0;
    op1_code = AW_LOP_FREE_PKT;
    op1_en = 1'b0;
    op2_code = AW_LOP_RESYNC;
    op2_en = 1'b0;
    op_seq = s_s2;
    op_cell = cell_s2;
    op_count = {CNT_W{1'b0}};
    op_sess = sess_s2;
    ring_we = 1'b0;
    ring_gap = 1'b0;
    ring_slot = s_s2[AW_WINDOW_W-1:0];
    ring_pay = {{(PAY_W - CELL_W) {1'b0}}, cell_s2};
    upd_e = 1'b0;
    upd_hp = 1'b0;
    upd_r = 1'b0;
    e_new = s_next_s2;
    hp_new = s_next_s2;
    r_new = r_s2;
    push_walk = 1'b0;
    start = 1'b0;
    set_sess = 1'b0;
    sess_new = sess_s2;
    mark_set = 1'b0;
    do_clear = 1'b0;
    do_drop = 1'b0;
    do_inc = 1'b0;
    do_fill = 1'b0;
    do_reveal = 1'b0;
    claim_pkt = 1'b0;
    contra = 1'b0;
    below_pkt = 1'b0;
    above_pkt = 1'b0;
    claim_clear = 1'b0;
    hev_code = AW_HEV_OPEN;
    hev_en = 1'b0;
    hev_all = 1'b0;
    cev_code = AW_HEV_CLAIM_CLEAR;
    cev_en = 1'b0;

    case (act)
      ACT_RESYNC: begin
        // drop the held packets, then restart the epoch at the new E. A resync
        // waits for its channel's walk, so no move it owes is lost.
        op1_code = AW_LOP_FREE_HELD;
        op1_en = 1'b1;
        op2_code = AW_LOP_RESYNC;
        op2_en = 1'b1;
        op_seq = rsy_seq;
        op_sess = (rsy_cause == AW_RSY_CLAIM) ? c_accept_sess : sess_c_s2;
        upd_e = 1'b1;
        upd_hp = 1'b1;
        upd_r = 1'b1;
        e_new = rsy_seq;
        hp_new = rsy_seq;
        r_new = {RW{1'b0}};
        set_sess = (rsy_cause == AW_RSY_CLAIM);
        sess_new = c_accept_sess;
        do_clear = 1'b1;
        claim_clear = 1'b1;
        cev_en = c_any;
        // the watchdog hears of the resync before any hole of the new epoch.
        // A new session or a resync below E removes every record.
        hev_en = 1'b1;
        hev_code = AW_HEV_RESYNC;
        hev_all = (rsy_cause == AW_RSY_BELOW_E) ||
            ((rsy_cause == AW_RSY_CLAIM) && (c_accept_sess != sess_c_s2));
      end

      ACT_DECLARE: begin
        // no walk runs after the claim's resync, so the declaration leaves
        // directly, and the packet is judged again at the new E
        op1_code = AW_LOP_GAP_DECLARE;
        op1_en = 1'b1;
        op_seq = e_s2;
        op_cell = {CELL_W{1'b0}};
        op_count = de_lo_s2[CNT_W-1:0];
        upd_e = 1'b1;
        upd_hp = 1'b1;
        upd_r = 1'b1;
        e_new = s_s2;
        hp_new = s_s2;
        r_new = {RW{1'b0}};
        hev_en = 1'b1;
        hev_code = AW_HEV_OPEN;
      end

      ACT_MARK: begin
        // the hole at E becomes a gap, issued in order by the walk
        ring_we = 1'b1;
        ring_gap = 1'b1;
        ring_slot = e_s2[AW_WINDOW_W-1:0];
        ring_pay = {{(PAY_W - OW) {1'b0}}, (h_front_hi - e_lo_s2 + OFS_ONE)};
        upd_e = 1'b1;
        upd_r = 1'b1;
        e_new = front_end;
        r_new = r_s2 + front_gap;
        push_walk = !walk_s2;
        mark_set = 1'b1;
        do_drop = 1'b1;
      end

      ACT_VERDICT: begin
        ev_en = 1'b1;
        op1_en = 1'b1;
        if (!feed_s2) begin
          if (synced_s2 && sess_eq_s2) begin
            op1_code = AW_LOP_FILL_CAND;
            ev_en = 1'b0;
          end else begin
            verdict = AW_VERDICT_REC_DROP;
          end
        end else if (top_s2) begin
          // the last sequence is never applied or held, and claims nothing
          verdict = AW_VERDICT_JUMP;
          above_pkt = synced_s2 && sess_eq_s2;
        end else if (!synced_s2) begin
          verdict = AW_VERDICT_START;
          op1_code = AW_LOP_APPLY;
          start = 1'b1;
          set_sess = 1'b1;
          upd_e = 1'b1;
          upd_hp = 1'b1;
        end else if (!sess_eq_s2) begin
          verdict = AW_VERDICT_SESSION;
          claim_pkt = 1'b1;
          cev_en = !c_any;
          cev_code = AW_HEV_CLAIM_OPEN;
        end else if (below_s2) begin
          op1_code = AW_LOP_FILL_CAND;
          ev_en = 1'b0;
          below_pkt = 1'b1;
        end else if (!inwin_s2) begin
          verdict = AW_VERDICT_JUMP;
          claim_pkt = 1'b1;
          above_pkt = 1'b1;
          cev_en = !c_any;
          cev_code = AW_HEV_CLAIM_OPEN;
        end else begin
          contra = 1'b1;
          above_pkt = 1'b1;
          cev_en = c_any;
          if (eq_e_s2) begin
            verdict = AW_VERDICT_APPLY;
            upd_e   = 1'b1;
            upd_r   = 1'b1;
            if (h_front_valid) begin
              hev_en   = 1'b1;
              hev_code = AW_HEV_FILL;
              do_drop  = h_front_single;
              do_inc   = !h_front_single;
              if (h_front_single) begin
                e_new = front_end;
              end
            end else begin
              upd_hp = 1'b1;
            end
            if (walk_s2) begin
              // behind a running walk the packet is held, and the walk moves
              // it in order
              op1_code = AW_LOP_HOLD;
              ring_we = 1'b1;
              r_new = r_s2 + R_ONE + ((h_front_valid && h_front_single) ? past_front : {RW{1'b0}});
            end else begin
              op1_code = AW_LOP_APPLY;
              r_new = (h_front_valid && h_front_single) ? past_front : {RW{1'b0}};
              push_walk = h_front_valid && h_front_single && (past_front != {RW{1'b0}});
            end
          end else if (lt_hp_s2 && !h_in_hole) begin
            verdict = AW_VERDICT_DUP;
          end else begin
            verdict  = AW_VERDICT_HOLD;
            op1_code = AW_LOP_HOLD;
            ring_we  = 1'b1;
            if (lt_hp_s2) begin
              do_fill  = 1'b1;
              hev_en   = 1'b1;
              hev_code = AW_HEV_FILL;
            end else begin
              upd_hp = 1'b1;
              do_reveal = !eq_hp_s2;
              hev_en = !eq_hp_s2;
              hev_code = AW_HEV_OPEN;
            end
          end
        end
      end

      default: begin
        op1_en = 1'b0;
      end
    endcase
  end

  // channel state: intake writes on odd cycles, the walk on even ones
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_synced <= {NC{1'b0}};
      ch_walk <= {NC{1'b0}};
      ch_owed <= {NC{1'b0}};
      ch_accepted <= {NC{1'b0}};
      for (i = 0; i < NC; i = i + 1) begin
        ch_mark[i] <= {OW{1'b0}};
        ch_sess[i] <= {AW_FSESS_W{1'b0}};
        ch_e[i] <= {AW_SEQ_W{1'b0}};
        ch_hp[i] <= {AW_SEQ_W{1'b0}};
        ch_r[i] <= {RW{1'b0}};
      end
    end else begin
      if (start) begin
        ch_synced[c_s2] <= 1'b1;
      end
      if (set_sess) begin
        ch_sess[c_s2] <= sess_new;
      end
      if (upd_e) begin
        ch_e[c_s2] <= e_new;
      end
      if (upd_hp) begin
        ch_hp[c_s2] <= hp_new;
      end
      if (upd_r) begin
        ch_r[c_s2] <= r_new;
      end
      if (push_walk) begin
        ch_walk[c_s2] <= 1'b1;
      end
      if (act != ACT_NONE) begin
        ch_accepted[c_s2] <= (act == ACT_RESYNC) && (rsy_cause == AW_RSY_CLAIM);
      end
      if (mark_set) begin
        ch_owed[c_s2] <= 1'b1;
        ch_mark[c_s2] <= e_lo_s2;
      end

      for (i = 0; i < NC; i = i + 1) begin
        if (wk_chan_sel[i]) begin
          if (wk_r_dec != {RW{1'b0}}) begin
            ch_r[i] <= ch_r[i] - wk_r_dec;
          end
          if (wk_done) begin
            ch_walk[i] <= 1'b0;
          end
          if (wk_mark_done) begin
            ch_owed[i] <= 1'b0;
          end
        end
      end
    end
  end

  // fields of the walking channel
  always @(*) begin
    wk_ch_e = {AW_SEQ_W{1'b0}};
    wk_ch_r = {RW{1'b0}};
    wk_ch_sess = {AW_FSESS_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      wk_ch_e = wk_ch_e | (ch_e[i] & {AW_SEQ_W{wk_chan_sel[i]}});
      wk_ch_r = wk_ch_r | (ch_r[i] & {RW{wk_chan_sel[i]}});
      wk_ch_sess = wk_ch_sess | (ch_sess[i] & {AW_FSESS_W{wk_chan_sel[i]}});
    end
  end

  // walk queue entry, registered
  reg wq_push_q;
  reg [AW_CHAN_W-1:0] walk_chan_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_push_q <= 1'b0;
    end else begin
      wq_push_q <= push_walk;
    end
  end

  always @(posedge clk) begin
    walk_chan_q <= c_s2;
  end

  assign wq_push = wq_push_q;
  assign wq_chan = walk_chan_q;

  // ring write, registered by the caller
  assign ring_we_next = ring_we;
  assign ring_addr_next = {c_s2, ring_slot};
  assign ring_wdata_next = {ring_gap, ring_pay};

  // s3 and s4: ops, outcome and hole events
  aw_feed_arb_out #(
      .CELL_W(CELL_W),
      .OP_W  (OP_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ev_en_s2(ev_en),
      .verdict_s2(verdict),
      .op1_en_s2(op1_en),
      .op1_code_s2(op1_code),
      .op2_en_s2(op2_en),
      .op2_code_s2(op2_code),
      .line_s2(line_s2),
      .chan_s2(c_s2),
      .cell_s2(op_cell),
      .op_seq_s2(op_seq),
      .op1_count_s2(op_count),
      .seq_s2(s_s2),
      .op_sess_s2(op_sess),
      .time_s2(t_s2),
      .hp_s2(hp_s2),
      .cause_s2(rsy_cause),
      .hev_en_s2(hev_en),
      .hev_code_s2(hev_code),
      .hev_all_s2(hev_all),
      .cev_en_s2(cev_en),
      .cev_code_s2(cev_code),
      .op_first_valid(op_first_valid),
      .op_first_data(op_first_data),
      .op_second_valid(op_second_valid),
      .op_second_data(op_second_data),
      .ev_valid(ev_valid),
      .ev_code(ev_code),
      .ev_line(ev_line),
      .ev_chan(ev_chan),
      .hole_valid(hole_valid),
      .hole_code(hole_code),
      .hole_chan(hole_chan),
      .hole_lo(hole_lo),
      .hole_hi(hole_hi),
      .hole_time(hole_time),
      .hole_high(hole_high)
  );

  wire unused_judge;
  assign unused_judge = &{1'b0, now_s2};

endmodule
