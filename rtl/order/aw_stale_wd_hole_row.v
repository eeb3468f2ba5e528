module aw_stale_wd_hole_row (
    // operation at stage 3
    input wire [2:0] code_s3,
    input wire [63:0] lo_s3,
    input wire [63:0] lo_dec_s3,
    input wire [63:0] hi_s3,
    input wire [63:0] hi_inc_s3,
    input wire [63:0] time_s3,
    input wire [63:0] high_s3,
    input wire [6431:0] row_s3,
    input wire [31:0] hop_free_s3,
    input wire base_valid_s3,
    input wire [4:0] base_slot_s3,
    input wire mark_set_s3,
    input wire mark_loss_s3,
    input wire [63:0] mark_seq_s3,
    input wire [63:0] mark_time_s3,

    // slot compares made at stage 2
    input wire [31:0] lm_hi_lt_a,
    input wire [31:0] lm_hi_eq_a,
    input wire [31:0] lm_lo_lt_a,
    input wire [31:0] hi_hi_lt_b,
    input wire [31:0] hi_hi_eq_b,
    input wire [31:0] hi_lo_lt_b,
    input wire [31:0] hi_lo_eq_b,
    input wire [31:0] lm_hi_eq_d,
    input wire [31:0] lm_lo_eq_d,
    input wire [31:0] lm_hi_lt_k,
    input wire [31:0] lm_hi_eq_k,
    input wire [31:0] lm_lo_le_k,
    input wire mark_hi_lt_lo,
    input wire mark_hi_eq_lo,
    input wire mark_lo_lt_lo,
    input wire mark_hi_lt_k,
    input wire mark_hi_eq_k,
    input wire mark_lo_le_k,

    // new row, head and mark
    output reg [6431:0] row_next,
    output reg h_valid,
    output reg [4:0] h_slot,
    output reg h_popped,
    output reg h_reset,
    output reg mark_hole,
    output reg mark_unrec,
    output reg [63:0] mark_time,
    output reg [63:0] mark_seq,
    output reg mark_clear,
    output reg mark_loss,
    output reg overflow,
    output reg merged,
    output reg [63:0] cover_time,
    output reg mark_after_set,
    output reg mark_after_loss,
    output reg [63:0] mark_after_seq,
    output reg [63:0] mark_after_time
);

  `include "aw_defs.vh"
  `include "aw_wd_hole.vh"

  integer slot;
  integer other;

  // slot views of the stage 3 row
  reg [N_SLOT-1:0] s_valid;
  reg [N_SLOT-1:0] s_open;
  reg [N_SLOT-1:0] s_member;
  reg [N_SLOT-1:0] s_next_valid;
  reg [SLOT_IDX_W-1:0] s_next[0:N_SLOT-1];
  reg [63:0] s_low[0:N_SLOT-1];
  reg [63:0] s_high[0:N_SLOT-1];
  reg [63:0] s_time[0:N_SLOT-1];

  // stage 3 decisions
  reg [N_SLOT-1:0] low_below_a;
  reg [N_SLOT-1:0] high_below_b;
  reg [N_SLOT-1:0] high_at_b;
  reg [N_SLOT-1:0] low_at_d;
  reg [N_SLOT-1:0] closed;
  reg [N_SLOT-1:0] kept;
  reg [N_SLOT-1:0] hit;
  reg hit_any;
  reg [SLOT_IDX_W-1:0] hit_slot;
  reg [N_SLOT-1:0] hit_below;
  reg [N_SLOT-1:0] hit_hot;
  reg [N_SLOT-1:0] hit_next_hot;
  reg hit_next_valid;
  reg [63:0] hit_next_low;
  reg free_any;
  reg [SLOT_IDX_W-1:0] free_slot;
  reg [N_SLOT-1:0] removed;
  reg [N_SLOT-1:0] trimmed;
  reg [N_SLOT-1:0] pointed;
  reg [N_SLOT-1:0] first_open;
  reg first_open_any;
  reg [SLOT_IDX_W-1:0] first_open_slot;
  reg tail_member;
  reg mark_below_lo;
  reg mark_reached;
  reg [N_SLOT-1:0] n_valid;
  reg [N_SLOT-1:0] n_open;
  reg [N_SLOT-1:0] n_member;
  reg [N_SLOT-1:0] n_next_valid;
  reg [SLOT_IDX_W-1:0] n_next[0:N_SLOT-1];
  reg [63:0] n_low[0:N_SLOT-1];
  reg [63:0] n_high[0:N_SLOT-1];
  reg [63:0] n_time[0:N_SLOT-1];
  reg base_valid;
  reg [SLOT_IDX_W-1:0] base_slot;
  reg [N_SLOT-1:0] hop_free;

  // stage 3: slot views and compare results
  always @(*) begin
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      s_valid[slot] = row_s3[slot*SLOT_W+F_VALID];
      s_open[slot] = row_s3[slot*SLOT_W+F_OPEN];
      s_member[slot] = row_s3[slot*SLOT_W+F_MEMBER];
      s_next_valid[slot] = row_s3[slot*SLOT_W+F_NEXT_VALID];
      s_next[slot] = row_s3[slot*SLOT_W+F_NEXT+:SLOT_IDX_W];
      s_low[slot] = row_s3[slot*SLOT_W+F_LOW+:AW_SEQ_W];
      s_high[slot] = row_s3[slot*SLOT_W+F_HIGH+:AW_SEQ_W];
      s_time[slot] = row_s3[slot*SLOT_W+F_TIME+:AW_TIME_W];
      low_below_a[slot] = lm_hi_lt_a[slot] || (lm_hi_eq_a[slot] && lm_lo_lt_a[slot]);
      high_below_b[slot] = hi_hi_lt_b[slot] || (hi_hi_eq_b[slot] && hi_lo_lt_b[slot]);
      high_at_b[slot] = hi_hi_eq_b[slot] && hi_lo_eq_b[slot];
      low_at_d[slot] = lm_hi_eq_d[slot] && lm_lo_eq_d[slot];
      closed[slot] = lm_hi_lt_k[slot] || (lm_hi_eq_k[slot] && lm_lo_le_k[slot]);
    end
    mark_below_lo = mark_hi_lt_lo || (mark_hi_eq_lo && mark_lo_lt_lo);
    mark_reached  = mark_hi_lt_k || (mark_hi_eq_k && mark_lo_le_k);
  end

  // A filled hole that is not a member of the head chain frees its slot once
  // its close sequence is committed. Members leave only through an advance.
  always @(*) begin
    kept = s_valid & ~(~s_open & ~s_member & closed);

    hit = kept & s_open & low_below_a & ~high_below_b;
    hit_any = 1'b0;
    hit_slot = {SLOT_IDX_W{1'b0}};
    for (slot = N_SLOT - 1; slot >= 0; slot = slot - 1) begin
      if (hit[slot]) begin
        hit_any  = 1'b1;
        hit_slot = slot[SLOT_IDX_W-1:0];
      end
    end

    // The low field of the hit's successor is reached on one-hot slots, so
    // that the two chained selects do not wait on the hit's slot number.
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      hit_below[slot] = |(hit & ((SLOT_ONE << slot) - SLOT_ONE));
    end
    hit_hot = hit & ~hit_below;
    hit_next_hot = {N_SLOT{1'b0}};
    hit_next_valid = 1'b0;
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      if (hit_hot[slot]) begin
        hit_next_hot   = hit_next_hot | (SLOT_ONE << s_next[slot]);
        hit_next_valid = hit_next_valid | s_next_valid[slot];
      end
    end
    hit_next_low = 64'd0;
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      hit_next_low = hit_next_low | ({64{hit_next_hot[slot]}} & s_low[slot]);
    end

    free_any  = 1'b0;
    free_slot = {SLOT_IDX_W{1'b0}};
    for (slot = N_SLOT - 1; slot >= 0; slot = slot - 1) begin
      if (!kept[slot]) begin
        free_any  = 1'b1;
        free_slot = slot[SLOT_IDX_W-1:0];
      end
    end

    tail_member = 1'b0;
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      if (kept[slot] && !s_open[slot] && !s_next_valid[slot] && s_member[slot]) begin
        tail_member = 1'b1;
      end
    end

    removed = kept & high_below_b;
    trimmed = kept & s_open & low_below_a & ~high_below_b;
  end

  // lowest open hole left by a resync: the open hole that no other open hole
  // points to
  always @(*) begin
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      pointed[slot] = 1'b0;
      for (other = 0; other < N_SLOT; other = other + 1) begin
        if (kept[other] && !removed[other] && s_open[other] && s_next_valid[other] &&
            (s_next[other] == slot[SLOT_IDX_W-1:0])) begin
          pointed[slot] = 1'b1;
        end
      end
      first_open[slot] = kept[slot] && !removed[slot] && s_open[slot] && !pointed[slot];
    end
    first_open_any  = 1'b0;
    first_open_slot = {SLOT_IDX_W{1'b0}};
    for (slot = N_SLOT - 1; slot >= 0; slot = slot - 1) begin
      if (first_open[slot]) begin
        first_open_any  = 1'b1;
        first_open_slot = slot[SLOT_IDX_W-1:0];
      end
    end
  end

  // new row and head
  always @(*) begin
    n_valid = kept;
    n_open = s_open;
    n_member = s_member & kept;
    n_next_valid = s_next_valid;
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      n_next[slot] = s_next[slot];
      n_low[slot]  = s_low[slot];
      n_high[slot] = s_high[slot];
      n_time[slot] = s_time[slot];
    end

    // a head whose close sequence is already committed leaves at once
    hop_free = hop_free_s3;
    base_valid = base_valid_s3;
    base_slot = base_slot_s3;
    h_valid = base_valid;
    h_slot = base_slot;
    h_popped = 1'b0;
    h_reset = 1'b0;
    if (base_valid && kept[base_slot] && !s_open[base_slot] && closed[base_slot]) begin
      hop_free[base_slot] = 1'b1;
      h_valid = s_next_valid[base_slot];
      h_slot = s_next[base_slot];
      h_popped = 1'b1;
    end
    mark_hole  = 1'b0;
    mark_unrec = 1'b0;
    mark_time  = time_s3;
    mark_seq   = hi_inc_s3;
    mark_clear = 1'b0;
    mark_loss  = 1'b0;
    overflow   = 1'b0;
    merged     = 1'b0;
    cover_time = base_valid_s3 ? s_time[base_slot_s3] : time_s3;

    case (code_s3)
      AW_HEV_OPEN: begin
        mark_hole = 1'b1;
        if (free_any) begin
          n_valid[free_slot] = 1'b1;
          n_open[free_slot] = 1'b1;
          n_member[free_slot] = !h_valid || tail_member;
          n_next_valid[free_slot] = 1'b0;
          n_next[free_slot] = {SLOT_IDX_W{1'b0}};
          n_low[free_slot] = lo_dec_s3;
          n_high[free_slot] = hi_s3;
          n_time[free_slot] = time_s3;
          for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
            if (kept[slot] && !s_next_valid[slot]) begin
              n_next_valid[slot] = 1'b1;
              n_next[slot] = free_slot;
            end
          end
          if (!h_valid) begin
            h_valid = 1'b1;
            h_slot  = free_slot;
          end
        end else begin
          mark_unrec = 1'b1;
          overflow   = 1'b1;
        end
      end

      AW_HEV_FILL: begin
        // a mark that stands for lost events also covers their fills
        if (mark_set_s3 && mark_loss_s3) begin
          mark_hole = 1'b1;
          mark_seq  = high_s3;
        end
        if (hit_any) begin
          if (low_at_d[hit_slot] && high_at_b[hit_slot]) begin
            // last missing sequence: the close sequence is the one before the
            // next open hole, or the highest seen
            n_open[hit_slot] = 1'b0;
            n_low[hit_slot]  = hit_next_valid ? hit_next_low : high_s3;
            for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
              if (kept[slot] && s_open[slot] && s_next_valid[slot] &&
                  (s_next[slot] == hit_slot)) begin
                n_next_valid[slot] = s_next_valid[hit_slot];
                n_next[slot] = s_next[hit_slot];
              end
            end
            if (s_member[hit_slot] && s_next_valid[hit_slot]) begin
              n_member[s_next[hit_slot]] = 1'b1;
            end
          end else if (low_at_d[hit_slot]) begin
            n_low[hit_slot] = lo_s3;
          end else if (high_at_b[hit_slot]) begin
            n_high[hit_slot] = lo_dec_s3;
          end else if (free_any) begin
            n_valid[free_slot] = 1'b1;
            n_open[free_slot] = 1'b1;
            n_member[free_slot] = 1'b0;
            n_next_valid[free_slot] = s_next_valid[hit_slot];
            n_next[free_slot] = s_next[hit_slot];
            n_low[free_slot] = lo_s3;
            n_high[free_slot] = s_high[hit_slot];
            n_time[free_slot] = s_time[hit_slot];
            n_high[hit_slot] = lo_dec_s3;
            n_next_valid[hit_slot] = 1'b1;
            n_next[hit_slot] = free_slot;
          end else begin
            // no slot for the upper part of a split: it joins the mark
            n_high[hit_slot] = lo_dec_s3;
            mark_hole = 1'b1;
            mark_unrec = 1'b1;
            mark_time = s_time[hit_slot];
            mark_seq = high_s3;
            overflow = 1'b1;
          end
        end
      end

      AW_HEV_RESYNC: begin
        n_valid = kept & ~removed;
        for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
          if (trimmed[slot]) begin
            n_low[slot] = lo_dec_s3;
          end
        end
        if (h_valid && removed[h_slot]) begin
          n_member = {N_SLOT{1'b0}};
          h_valid  = first_open_any;
          h_slot   = first_open_slot;
          h_popped = 1'b0;
          h_reset  = 1'b1;
          if (first_open_any) begin
            n_member[first_open_slot] = 1'b1;
          end
        end
        mark_clear = mark_set_s3 && mark_below_lo;
      end

      OP_ADV: begin
        mark_clear = mark_set_s3 && mark_reached;
      end

      // Events merged while the queue was full: the records cannot be
      // replayed, so every one is dropped and the mark takes over from the
      // oldest hole up to the highest sequence the events saw.
      OP_MERGED: begin
        merged = 1'b1;
        n_valid = {N_SLOT{1'b0}};
        n_member = {N_SLOT{1'b0}};
        h_valid = 1'b0;
        h_slot = {SLOT_IDX_W{1'b0}};
        h_popped = 1'b0;
        h_reset = 1'b1;
        mark_hole = 1'b1;
        mark_unrec = 1'b1;
        mark_loss = 1'b1;
        mark_seq = lo_s3[0] ? hi_inc_s3 : high_s3;
        overflow = 1'b1;
      end

      default: begin
      end
    endcase
    n_valid = n_valid & ~hop_free;
    n_member = n_member & ~hop_free;

    // the mark as the output side will hold it, for a follower of the channel
    mark_after_set = merged || (!mark_clear && (mark_set_s3 || (mark_hole && mark_unrec)));
    mark_after_loss = merged || (!mark_clear && mark_set_s3 && mark_loss_s3);
    mark_after_seq = mark_seq_s3;
    mark_after_time = mark_time_s3;
    if (mark_hole && (mark_set_s3 || mark_unrec)) begin
      mark_after_seq = mark_seq;
    end
    if (mark_hole && mark_unrec && !mark_set_s3) begin
      mark_after_time = mark_time;
    end

    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      row_next[slot*SLOT_W+F_VALID] = n_valid[slot];
      row_next[slot*SLOT_W+F_OPEN] = n_open[slot];
      row_next[slot*SLOT_W+F_MEMBER] = n_member[slot];
      row_next[slot*SLOT_W+F_NEXT_VALID] = n_next_valid[slot];
      row_next[slot*SLOT_W+F_NEXT+:SLOT_IDX_W] = n_next[slot];
      row_next[slot*SLOT_W+F_LOW+:AW_SEQ_W] = n_low[slot];
      row_next[slot*SLOT_W+F_HIGH+:AW_SEQ_W] = n_high[slot];
      row_next[slot*SLOT_W+F_TIME+:AW_TIME_W] = n_time[slot];
    end
  end

endmodule
