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
    input wire head_drop,
    input wire intake_valid,
    input wire [63:0] intake_time,
    output wire head_issue,
    output wire head_take,
    output wire head_park,
    input wire park_drop,
    input wire [31:0] div_mask,
    output wire [31:0] hold_mask,
    output wire wk_clear,
    input wire req_valid,
    input wire [4:0] req_chan,
    input wire [63:0] now,
    output wire req_take,
    output wire [32:0] thr_scan,
    input wire op_room,
    input wire [3:0] rec_gap_free,
    input wire rec_decl_taken,
    input wire [31:0] wk_chan_sel,
    input wire [10:0] wk_r_dec,
    input wire wk_done,
    input wire wk_emit,
    input wire wk_emit_gap,
    input wire [10:0] wk_emit_lo,
    output reg [63:0] wk_ch_e,
    output reg [10:0] wk_ch_r,
    output reg [31:0] wk_ch_sess,
    output reg [63:0] wk_ch_req_time,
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
  integer i;

  reg odd_q;
  reg [32:0] thr_ptp_q;
  reg [32:0] thr_scan_q;

  // channel state
  reg [NC-1:0] ch_synced;
  reg [NC-1:0] ch_walk;
  reg [NC-1:0] ch_owed;
  reg [NC-1:0] ch_accepted;
  reg [NC-1:0] ch_aged;
  reg [OW-1:0] ch_mark[0:NC-1];
  reg [AW_FSESS_W-1:0] ch_sess[0:NC-1];
  reg [AW_SEQ_W-1:0] ch_e[0:NC-1];
  reg [AW_SEQ_W-1:0] ch_hp[0:NC-1];
  reg [RW-1:0] ch_r[0:NC-1];
  reg [AW_TIME_W-1:0] ch_req_time[0:NC-1];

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
  assign head_issue = issue_s1 && !decl_s1;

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
  // every step of a channel's walk lets its parked head look again, so a
  // packet waiting for the walk to come within a window goes on before the
  // walk ends
  assign wk_clear = wk_emit;

  reg v_s2;
  reg decl_s2;
  reg drop_s2;
  reg div_s2;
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
  reg aged_s2;
  reg other_up_s2;
  reg e_gap_s2;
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
    drop_s2 <= head_drop && !decl_s1;
    div_s2 <= |(div_mask & sel_s1);
    head_v_s2 <= intake_valid;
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
    aged_s2 <= |(ch_aged & sel_s1);
    other_up_s2 <= (head_line == AW_LINE_A) ? line_up[AW_LINE_B] : line_up[AW_LINE_A];
    // a packet is missing at E: the next sequence above the highest seen
    // lies above E
    e_gap_s2 <= (hp_s1 != e_s1);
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
  wire [AW_SEQ_W-1:0] s_next_s2;
  wire [OW-1:0] hp_lo_s2;
  wire [OW-1:0] s_lo_s2;

  assign hp_lo_s2 = hp_s2[OW-1:0];
  assign s_lo_s2  = s_s2[OW-1:0];

  // hole records
  wire h_front_valid;
  wire h_front_single;
  wire h_front_line_b;
  wire h_front_late;
  wire h_front_due;
  wire h_front_head_past;
  wire [AW_TIME_W-1:0] h_front_req_time;
  wire [OW-1:0] h_front_hi;
  wire h_next_valid;
  wire [OW-1:0] h_next_lo;
  wire h_loading;
  wire h_in_hole;
  wire h_split;
  wire h_full;
  wire do_clear;
  wire do_drop;
  wire do_inc;
  wire do_fill;
  wire do_reveal;

  aw_feed_arb_hole u_hole (
      .clk(clk),
      .rst_n(rst_n),
      .sel_s1(sel_s1),
      .time_s1(t_s1),
      .head_time_s1(intake_time),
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
      .front_req_time_s2(h_front_req_time),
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
  wire c_accept_drop;
  wire feed_take;
  wire [AW_SEQ_W-1:0] c_accept_seq;
  wire [AW_FSESS_W-1:0] c_accept_sess;
  wire c_below_fire;
  wire [AW_SEQ_W-1:0] c_below_low;
  wire claim_pkt;
  wire contra;
  wire below_pkt;
  wire above_pkt;
  wire claim_clear;
  wire keep_sess;
  wire cev_en;
  wire [2:0] cev_code;
  wire [AW_TIME_W-1:0] cev_time;

  aw_feed_arb_claim u_claim (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_line_timeout(cfg_line_timeout),
      .sel_s1(sel_s1),
      .sess_s1(head_sess),
      .seq_s1(s_s1),
      .time_s1(t_s1),
      .e_s1(e_s1),
      .chan_s2(c_s2),
      .line_b_s2(line_s2 == AW_LINE_B),
      .other_up_s2(other_up_s2),
      .e_gap_s2(e_gap_s2),
      .new_sess_s2(!sess_eq_s2),
      .sess_s2(sess_s2),
      .seq_s2(s_s2),
      .seq_next_s2(s_next_s2),
      .time_s2(t_s2),
      .claim_pkt_s2(claim_pkt),
      .contra_s2(contra),
      .below_pkt_s2(below_pkt),
      .above_pkt_s2(above_pkt),
      .clear_s2(claim_clear),
      .keep_sess_s2(keep_sess),
      .feed_pkt_s2(feed_take),
      .accept_s2(c_accept),
      .accept_drop_s2(c_accept_drop),
      .accept_seq_s2(c_accept_seq),
      .accept_sess_s2(c_accept_sess),
      .below_fire_s2(c_below_fire),
      .below_low_s2(c_below_low),
      .ev_en_s2(cev_en),
      .ev_code_s2(cev_code),
      .ev_time_s2(cev_time)
  );


  // gap slots left for a declaration by evidence: the free slots less the
  // declarations made and not yet taken by gap recovery, compared a cycle
  // ahead of the next slot
  localparam integer PEND_W = AW_DECL_PEND_W;
  localparam [PEND_W-1:0] PEND_ONE = {{(PEND_W - 1) {1'b0}}, 1'b1};

  wire decl_made;
  reg [PEND_W-1:0] decl_pend_q;
  reg slot_free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decl_pend_q <= {PEND_W{1'b0}};
      slot_free_q <= 1'b0;
    end else begin
      if (decl_made && !rec_decl_taken) begin
        decl_pend_q <= decl_pend_q + PEND_ONE;
      end else if (!decl_made && rec_decl_taken) begin
        decl_pend_q <= decl_pend_q - PEND_ONE;
      end
      slot_free_q <= ({{(PEND_W - 4) {1'b0}}, rec_gap_free} > decl_pend_q);
    end
  end

  // s2: the slot's action and verdict. A descriptor freed for a full store
  // and a declaration for a diverted channel take no action.
  wire act_v_s2;
  wire verdict_take;
  wire park;
  wire freed;
  wire acted;
  wire accepted_set;
  wire aged_next;
  wire [2:0] verdict;
  wire ev_en;
  wire [AW_LOP_W-1:0] op1_code;
  wire op1_en;
  wire [AW_LOP_W-1:0] op2_code;
  wire op2_en;
  wire [AW_SEQ_W-1:0] op_seq;
  wire [CELL_W-1:0] op_cell;
  wire [AW_GAP_COUNT_W-1:0] op_count;
  wire [AW_FSESS_W-1:0] op_sess;
  wire [AW_RSY_W-1:0] rsy_cause;
  wire ring_we;
  wire ring_gap;
  wire [AW_WINDOW_W-1:0] ring_slot;
  wire [PAY_W-1:0] ring_pay;
  wire upd_e;
  wire upd_hp;
  wire upd_r;
  wire [AW_SEQ_W-1:0] e_new;
  wire [AW_SEQ_W-1:0] hp_new;
  wire [RW-1:0] r_new;
  wire push_walk;
  wire start;
  wire set_sess;
  wire [AW_FSESS_W-1:0] sess_new;
  wire mark_set;
  wire mark_direct;
  wire [2:0] hev_code;
  wire hev_en;
  wire hev_all;

  aw_feed_arb_act #(
      .CELL_W(CELL_W),
      .PAY_W (PAY_W)
  ) u_act (
      .v_s2(act_v_s2),
      .decl_s2(decl_s2),
      .head_v_s2(head_v_s2),
      .twin_s2(twin_s2),
      .line_s2(line_s2),
      .sess_s2(sess_s2),
      .sess_c_s2(sess_c_s2),
      .s_s2(s_s2),
      .e_s2(e_s2),
      .hp_s2(hp_s2),
      .cell_s2(cell_s2),
      .synced_s2(synced_s2),
      .sess_eq_s2(sess_eq_s2),
      .walk_s2(walk_s2),
      .owed_s2(owed_s2),
      .accepted_s2(accepted_s2),
      .aged_s2(aged_s2),
      .slot_free_s2(slot_free_q),
      .r_s2(r_s2),
      .de_lo_s2(de_lo_s2),
      .de_hi_s2(de_hi_s2),
      .dh_lo_s2(dh_lo_s2),
      .dh_hi_s2(dh_hi_s2),
      .s_inc_lo_s2(s_inc_lo_s2),
      .top_s2(top_s2),
      .h_front_valid(h_front_valid),
      .h_front_single(h_front_single),
      .h_front_line_b(h_front_line_b),
      .h_front_late(h_front_late),
      .h_front_due(h_front_due),
      .h_front_head_past(h_front_head_past),
      .h_front_hi(h_front_hi),
      .h_next_valid(h_next_valid),
      .h_next_lo(h_next_lo),
      .h_loading(h_loading),
      .h_in_hole(h_in_hole),
      .h_split(h_split),
      .h_full(h_full),
      .c_accept(c_accept),
      .c_accept_drop(c_accept_drop),
      .c_accept_seq(c_accept_seq),
      .c_accept_sess(c_accept_sess),
      .c_below_fire(c_below_fire),
      .c_below_low(c_below_low),
      .s_next_s2(s_next_s2),
      .take(verdict_take),
      .park(park),
      .acted(acted),
      .accepted_set(accepted_set),
      .aged_next(aged_next),
      .verdict(verdict),
      .ev_en(ev_en),
      .op1_code(op1_code),
      .op1_en(op1_en),
      .op2_code(op2_code),
      .op2_en(op2_en),
      .op_seq(op_seq),
      .op_cell(op_cell),
      .op_count(op_count),
      .op_sess(op_sess),
      .rsy_cause(rsy_cause),
      .ring_we(ring_we),
      .ring_gap(ring_gap),
      .ring_slot(ring_slot),
      .ring_pay(ring_pay),
      .upd_e(upd_e),
      .upd_hp(upd_hp),
      .upd_r(upd_r),
      .e_new(e_new),
      .hp_new(hp_new),
      .r_new(r_new),
      .push_walk(push_walk),
      .start(start),
      .set_sess(set_sess),
      .sess_new(sess_new),
      .mark_set(mark_set),
      .mark_direct_s2(mark_direct),
      .do_clear(do_clear),
      .do_drop(do_drop),
      .do_inc(do_inc),
      .do_fill(do_fill),
      .do_reveal(do_reveal),
      .claim_pkt(claim_pkt),
      .contra(contra),
      .below_pkt(below_pkt),
      .above_pkt(above_pkt),
      .claim_clear(claim_clear),
      .hev_code(hev_code),
      .hev_en(hev_en),
      .hev_all(hev_all)
  );

  // only an accepted session claim clears the session claims. Every other
  // resync keeps them, so that new-session packets their line dropped are
  // still recovered when the claim is accepted later.
  assign keep_sess = !accepted_set || sess_eq_s2;

  assign decl_made = mark_set || (op1_en && (op1_code == AW_LOP_GAP_DECLARE));

  assign act_v_s2 = v_s2 && !drop_s2 && !(decl_s2 && div_s2);
  assign freed = v_s2 && !decl_s2 && (drop_s2 || (park && park_drop));
  assign head_take = verdict_take || freed;
  assign feed_take = verdict_take && (line_s2 != AW_LINE_R);

  // a freed descriptor leaves with the free code, whatever the slot's action
  wire [AW_LOP_W-1:0] op1_code_out;
  assign op1_code_out = freed ? AW_LOP_FREE_PKT : op1_code;
  assign head_park = park;

  // channels whose declaration cannot be made now
  genvar chan;
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_hold
      assign hold_mask[chan] = ch_owed[chan] || ch_r[chan][RW-1];
    end
  endgenerate

  // channel state: intake writes on odd cycles, the walk on even ones
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_synced <= {NC{1'b0}};
      ch_walk <= {NC{1'b0}};
      ch_owed <= {NC{1'b0}};
      ch_accepted <= {NC{1'b0}};
      ch_aged <= {NC{1'b0}};
      for (i = 0; i < NC; i = i + 1) begin
        ch_mark[i] <= {OW{1'b0}};
        ch_sess[i] <= {AW_FSESS_W{1'b0}};
        ch_e[i] <= {AW_SEQ_W{1'b0}};
        ch_hp[i] <= {AW_SEQ_W{1'b0}};
        ch_r[i] <= {RW{1'b0}};
        ch_req_time[i] <= {AW_TIME_W{1'b0}};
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
      if (acted) begin
        ch_accepted[c_s2] <= accepted_set;
        ch_aged[c_s2] <= aged_next;
      end
      if (mark_set) begin
        ch_owed[c_s2] <= 1'b1;
        ch_mark[c_s2] <= e_s2[OW-1:0];
        ch_req_time[c_s2] <= h_front_req_time;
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
    wk_ch_req_time = {AW_TIME_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      wk_ch_e = wk_ch_e | (ch_e[i] & {AW_SEQ_W{wk_chan_sel[i]}});
      wk_ch_r = wk_ch_r | (ch_r[i] & {RW{wk_chan_sel[i]}});
      wk_ch_sess = wk_ch_sess | (ch_sess[i] & {AW_FSESS_W{wk_chan_sel[i]}});
      wk_ch_req_time = wk_ch_req_time | (ch_req_time[i] & {AW_TIME_W{wk_chan_sel[i]}});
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
      .op1_en_s2(op1_en || freed),
      .op1_code_s2(op1_code_out),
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
      .thr_ptp(thr_ptp_q),
      .due_sel_s2(mark_direct),
      .due_time_s2(h_front_req_time),
      .hp_s2(hp_s2),
      .cause_s2(rsy_cause),
      .hev_en_s2(hev_en),
      .hev_code_s2(hev_code),
      .hev_all_s2(hev_all),
      .cev_en_s2(cev_en),
      .cev_code_s2(cev_code),
      .cev_time_s2(cev_time),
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
