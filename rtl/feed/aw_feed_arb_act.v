module aw_feed_arb_act #(
    parameter integer CELL_W = 12,
    parameter integer PAY_W  = 12
) (
    input wire v_s2,
    input wire decl_s2,
    input wire head_v_s2,
    input wire twin_s2,
    input wire [1:0] line_s2,
    input wire [31:0] sess_s2,
    input wire [31:0] sess_c_s2,
    input wire [63:0] s_s2,
    input wire [63:0] e_s2,
    input wire [63:0] hp_s2,
    input wire [CELL_W-1:0] cell_s2,
    input wire synced_s2,
    input wire sess_eq_s2,
    input wire walk_s2,
    input wire owed_s2,
    input wire accepted_s2,
    input wire aged_s2,
    input wire slot_free_s2,
    input wire [10:0] r_s2,
    input wire [32:0] de_lo_s2,
    input wire [32:0] de_hi_s2,
    input wire [32:0] dh_lo_s2,
    input wire [32:0] dh_hi_s2,
    input wire [32:0] s_inc_lo_s2,
    input wire top_s2,
    input wire h_front_valid,
    input wire h_front_single,
    input wire h_front_line_b,
    input wire h_front_late,
    input wire h_front_due,
    input wire h_front_head_past,
    input wire [10:0] h_front_hi,
    input wire h_next_valid,
    input wire [10:0] h_next_lo,
    input wire h_loading,
    input wire h_in_hole,
    input wire h_split,
    input wire h_full,
    input wire c_accept,
    input wire c_accept_drop,
    input wire [63:0] c_accept_seq,
    input wire [31:0] c_accept_sess,
    input wire c_below_fire,
    input wire [63:0] c_below_low,
    output wire [63:0] s_next_s2,
    output wire take,
    output wire park,
    output wire acted,
    output wire accepted_set,
    output wire aged_next,
    output reg [2:0] verdict,
    output reg ev_en,
    output reg [3:0] op1_code,
    output reg op1_en,
    output reg [3:0] op2_code,
    output reg op2_en,
    output reg [63:0] op_seq,
    output reg [CELL_W-1:0] op_cell,
    output reg [12:0] op_count,
    output reg [31:0] op_sess,
    output reg [2:0] rsy_cause,
    output reg ring_we,
    output reg ring_gap,
    output reg [9:0] ring_slot,
    output reg [PAY_W-1:0] ring_pay,
    output reg upd_e,
    output reg upd_hp,
    output reg upd_r,
    output reg [63:0] e_new,
    output reg [63:0] hp_new,
    output reg [10:0] r_new,
    output reg push_walk,
    output reg start,
    output reg set_sess,
    output reg [31:0] sess_new,
    output reg mark_set,
    output wire mark_direct_s2,
    output reg do_clear,
    output reg do_drop,
    output reg do_inc,
    output reg do_fill,
    output reg do_reveal,
    output reg claim_pkt,
    output reg contra,
    output reg below_pkt,
    output reg above_pkt,
    output reg claim_clear,
    output reg [2:0] hev_code,
    output reg hev_en,
    output reg hev_all
);

  `include "aw_defs.vh"

  localparam integer OW = AW_HOLE_OFS_W;
  localparam integer RW = AW_WINDOW_W + 1;
  localparam [RW-1:0] R_ONE = {{(RW - 1) {1'b0}}, 1'b1};
  localparam [OW-1:0] OFS_ONE = {{(OW - 1) {1'b0}}, 1'b1};
  localparam [RW:0] SPAN_WINDOW = AW_WINDOW[RW:0];

  // actions of a slot
  localparam [2:0] ACT_NONE = 3'd0;
  localparam [2:0] ACT_VERDICT = 3'd1;
  localparam [2:0] ACT_RESYNC = 3'd2;
  localparam [2:0] ACT_MARK = 3'd3;
  localparam [2:0] ACT_DECLARE = 3'd4;

  localparam integer CNT_W = AW_GAP_COUNT_W;
  localparam [CNT_W-1:0] GAP_MAX = AW_GAP_MAX[CNT_W-1:0];

  // s2: position against E and against the next sequence above the highest
  // seen (HP)
  wire below_s2;
  wire eq_e_s2;
  wire inwin_s2;
  wire lt_hp_s2;
  wire eq_hp_s2;
  wire near_hp_s2;
  wire [OW-1:0] e_lo_s2;
  wire [OW-1:0] hp_lo_s2;
  wire de_hi_zero;

  assign de_hi_zero = ((de_hi_s2 == 33'd0) && !de_lo_s2[32]) || ((de_hi_s2 == 33'd1) && de_lo_s2[32]);
  assign below_s2 = de_hi_s2[32] || ((de_hi_s2 == 33'd0) && de_lo_s2[32]);
  assign eq_e_s2 = (de_hi_s2 == 33'd0) && (de_lo_s2 == 33'd0);
  assign inwin_s2 = !below_s2 && de_hi_zero &&
      (de_lo_s2[31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b0}});
  assign lt_hp_s2 = dh_hi_s2[32] || ((dh_hi_s2 == 33'd0) && dh_lo_s2[32]);
  assign eq_hp_s2 = (dh_hi_s2 == 33'd0) && (dh_lo_s2 == 33'd0);
  assign near_hp_s2 = !lt_hp_s2 && (dh_hi_s2 == {32'd0, dh_lo_s2[32]}) &&
      (dh_lo_s2[31:AW_WINDOW_W] == {(32 - AW_WINDOW_W) {1'b0}});
  assign s_next_s2 = {s_s2[63:32] + {31'd0, s_inc_lo_s2[32]}, s_inc_lo_s2[31:0]};
  assign e_lo_s2 = e_s2[OW-1:0];
  assign hp_lo_s2 = hp_s2[OW-1:0];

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
  wire [OW-1:0] s_ofs_s2;
  wire [OW-1:0] front_ofs_s2;
  wire above_front_s2;
  wire evidence_s2;
  wire overflow_s2;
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
  // use, one window below it, so the packet's distance from E plus the
  // positions left must stay below AW_WINDOW
  assign ring_span_s2 = {1'b0, de_lo_s2[AW_WINDOW_W:0]} + {1'b0, r_s2};
  assign ring_far_s2 = inwin_cur_s2 && (ring_span_s2 >= SPAN_WINDOW);
  assign mark_far_s2 = r_s2[RW-1];

  // a fill candidate waits for the declarations still in the ring, so that
  // gap recovery has opened their gaps before it judges the candidate
  assign fill_cand_s2 = below_cur_s2 || (pkt_s2 && !feed_s2 && synced_s2 && sess_eq_s2);
  // the hole at E is declared by a later packet of the other feed line or by
  // ptp_time. A descriptor checks both, so it is never judged ahead of a
  // declaration that is due. A feed B packet of the channel with the same
  // ingress time declares ahead of the feed A packet judged before it. A
  // packet of the current session from the other line above the hole's last
  // sequence shows that both lines lost it, and declares whatever its time.
  // Only a packet below HP counts, one that the revealing line has passed, so
  // that one forged packet above it cannot declare every hole of the channel
  // and use up the gap slots. Evidence declares only while a gap slot is left
  // for it, and the hole otherwise waits for its timer, so a forged packet
  // below HP cannot resync the channel for want of a slot.
  assign s_ofs_s2 = de_lo_s2[OW-1:0];
  assign front_ofs_s2 = h_front_hi - e_lo_s2;
  assign above_front_s2 = inwin_s2 && !top_s2 && (s_ofs_s2 > front_ofs_s2);
  assign evidence_s2 = cur_s2 && h_front_valid && ((line_s2 == AW_LINE_B) != h_front_line_b) &&
      above_front_s2 && lt_hp_s2 && slot_free_s2;
  // A packet beyond the window that would lie in it with E at HP shows the
  // window overflowing behind the hole at E. That hole is declared at once
  // while a gap slot is left, from either line, and the packet is judged
  // again, so a loss is never taken for a jump while its timer runs. The
  // request still waits for the hole's due time.
  assign overflow_s2 = cur_s2 && h_front_valid && !below_s2 && !inwin_s2 && !top_s2 && near_hp_s2 &&
      slot_free_s2;
  assign other_decl_s2 = evidence_s2 || (pkt_s2 && feed_s2 && synced_s2 && h_front_valid &&
      (((((line_s2 == AW_LINE_B) != h_front_line_b) || twin_s2) && h_front_late) || h_front_due));
  assign holes_s2 = inwin_cur_s2 && !eq_e_s2 && h_full &&
      (reveal_s2 ? !eq_hp_s2 : (lt_hp_s2 && h_in_hole && h_split));

  // a packet above the resync point of the claim it has just accepted: the
  // hole from that point up to it is declared at once, or resyncs when too
  // large. The line that revealed the hole can never declare it, and the
  // leading line's packets lie above the highest sequence seen, so it would
  // otherwise wait while the leading line runs beyond the window.
  assign far_s2 = accepted_s2 && cur_s2 && !below_s2 && !eq_e_s2 && !top_s2;
  assign far_large_s2 = !de_hi_zero || (de_lo_s2[31:CNT_W] != {(32 - CNT_W) {1'b0}}) ||
      (de_lo_s2[CNT_W-1:0] > GAP_MAX);

  // s2: the slot's action
  reg [2:0] act;
  reg stall;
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
      if (v_s2 && synced_s2 && h_front_valid && h_front_due && !mark_far_s2 && !owed_s2 &&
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
      end else if (overflow_s2) begin
        act   = ACT_MARK;
        stall = mark_far_s2 || owed_s2;
      end else if (jumpish_s2 && c_accept) begin
        act = ACT_RESYNC;
        rsy_cause = AW_RSY_CLAIM;
        rsy_seq = c_accept_seq;
        stall = walk_s2;
      end else if (other_decl_s2) begin
        // the due time of the marked declaration is kept per channel, so a
        // second one waits until the walk has issued the first
        act   = ACT_MARK;
        stall = mark_far_s2 || owed_s2;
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

  // s2: verdict and the new channel state
  reg [AW_SEQ_W-1:0] front_end;
  reg [RW-1:0] front_gap;
  reg [RW-1:0] past_front;
  reg [RW-1:0] front_held;
  wire [OW-1:0] hole_len;

  assign hole_len = h_front_hi - e_lo_s2 + OFS_ONE;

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
    front_held = front_gap - hole_len;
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
        // the hole at E becomes a gap. Behind a queued or running walk it is
        // marked in the ring and issued in order by that walk. Otherwise it
        // leaves now with the hole's due time, and the walk starts above the
        // hole and moves only the packets held there.
        upd_e = 1'b1;
        upd_r = 1'b1;
        e_new = front_end;
        do_drop = 1'b1;
        if (walk_s2) begin
          ring_we = 1'b1;
          ring_gap = 1'b1;
          ring_slot = e_s2[AW_WINDOW_W-1:0];
          ring_pay = {{(PAY_W - OW) {1'b0}}, hole_len};
          r_new = r_s2 + front_gap;
          mark_set = 1'b1;
        end else begin
          op1_code = AW_LOP_GAP_DECLARE;
          op1_en = 1'b1;
          op_seq = e_s2;
          op_cell = {CELL_W{1'b0}};
          op_count = {{(CNT_W - OW) {1'b0}}, hole_len};
          op_sess = sess_c_s2;
          r_new = front_held;
          push_walk = (front_held != {RW{1'b0}});
        end
      end

      ACT_VERDICT: begin
        ev_en  = 1'b1;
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
          verdict   = AW_VERDICT_JUMP;
          above_pkt = synced_s2 && sess_eq_s2;
        end else if (!synced_s2) begin
          verdict = AW_VERDICT_START;
          op1_code = AW_LOP_APPLY;
          start = 1'b1;
          set_sess = 1'b1;
          upd_e = 1'b1;
          upd_hp = 1'b1;
        end else if (!sess_eq_s2) begin
          verdict   = AW_VERDICT_SESSION;
          claim_pkt = 1'b1;
        end else if (below_s2) begin
          op1_code = AW_LOP_FILL_CAND;
          ev_en = 1'b0;
          below_pkt = 1'b1;
          contra = 1'b1;
        end else if (!inwin_s2) begin
          verdict   = AW_VERDICT_JUMP;
          claim_pkt = 1'b1;
          above_pkt = 1'b1;
        end else begin
          contra = 1'b1;
          above_pkt = 1'b1;
          if (aged_s2) begin
            // the packet that accepted a claim alone, or confirmed it inside
            // the claiming line's run, is dropped, and the next packet reveals
            // its sequence with the claim's, so it is recovered rather than
            // taken from a line that carries it alone
            verdict = AW_VERDICT_DUP;
          end else if (eq_e_s2) begin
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

  // a wait parks the descriptor; the reload of the front reveal time does not
  assign take = (act == ACT_VERDICT);
  assign park = stall && !(v_s2 && h_loading && synced_s2);
  assign acted = (act != ACT_NONE);
  assign mark_direct_s2 = (act == ACT_MARK) && !walk_s2;
  assign accepted_set = (act == ACT_RESYNC) && (rsy_cause == AW_RSY_CLAIM);

  // an accepted claim can mark its accepting packet for dropping, and the
  // mark rides over the declaration or resync of a far packet
  assign aged_next = (accepted_set && c_accept_drop) ||
      (aged_s2 && ((act == ACT_DECLARE) || ((act == ACT_RESYNC) && (rsy_cause == AW_RSY_GAP_LARGE))));

endmodule
