module aw_stale_wd_hole (
    input wire clk,
    input wire rst_n,

    // hole events in sequencer order
    input wire ev_valid,
    output wire ev_ready,
    input wire [2:0] ev_code,
    input wire [4:0] ev_chan,
    input wire [63:0] ev_lo,
    input wire [63:0] ev_hi,
    input wire [63:0] ev_time,
    input wire [63:0] ev_high,
    input wire ev_backlog,

    // head advance requests from the commit side
    input wire [31:0] adv_req,
    output reg adv_take,
    output reg [4:0] adv_take_chan,

    // channel state
    input wire [2047:0] st_commit_seq,
    input wire [  31:0] st_head_valid,
    input wire [ 159:0] st_head_slot,
    input wire [  95:0] st_pops,
    input wire [  63:0] st_pop_epoch,
    input wire [  31:0] st_mark_set,
    input wire [  31:0] st_mark_loss,
    input wire [2047:0] st_mark_seq,
    input wire [2047:0] st_mark_time,

    // channel update, one per operation
    output reg upd_valid,
    output reg [4:0] upd_chan,
    output reg [1:0] upd_epoch,
    output reg upd_head_valid,
    output reg [4:0] upd_head_slot,
    output wire [3:0] upd_e_valid,
    output wire [3:0] upd_e_closing,
    output wire [255:0] upd_e_thr,
    output wire [3:0] upd_e_after_valid,
    output wire [255:0] upd_e_after_time,
    output wire upd_cur_valid,
    output wire [63:0] upd_cur_time,
    output reg upd_adv_again,
    output reg upd_same_head,
    output reg upd_head_reset,
    output reg upd_mark_hole,
    output reg upd_mark_unrec,
    output reg [63:0] upd_mark_time,
    output reg [63:0] upd_mark_seq,
    output reg upd_mark_clear,
    output reg upd_mark_loss,

    // hole not recorded
    output reg ovf_valid,
    output reg [4:0] ovf_chan
);

  `include "aw_defs.vh"
  `include "aw_wd_hole.vh"

  localparam integer WORD_W = AW_SEQ_W / 2;
  localparam integer N_STAGE = 4;
  localparam integer MAX_POPS = 4;
  localparam [2:0] EV_WAIT_MAX = 3'd4;
  localparam integer HOP_EARLY = 2;

  integer slot;
  integer step;

  // channel in flight at stages 1 to 4
  reg [N_STAGE-1:0] busy_valid;
  reg [4:0] busy_chan[0:N_STAGE-1];
  reg [31:0] chan_busy;

  // rows written since reset
  reg [31:0] row_live_q;

  // stage 0: pick
  reg [31:0] adv_ready;
  reg adv_any;
  reg [4:0] adv_chan;
  reg ev_pick;
  reg [2:0] ev_wait_q;
  reg op_pick;
  reg [4:0] pick_chan;

  // stage 1: row read
  reg op_s1;
  reg [OP_W-1:0] code_s1;
  reg [4:0] chan_s1;
  reg [63:0] lo_s1;
  reg [WORD_W:0] lo_dec_s1;
  reg [63:0] hi_s1;
  reg [WORD_W:0] hi_inc_s1;
  reg [63:0] time_s1;
  reg [63:0] high_s1;
  wire [ROW_W-1:0] row_rd_data;
  wire follow_s1;
  reg [ROW_W-1:0] row_in_s1;
  reg head_valid_in_s1;
  reg [SLOT_IDX_W-1:0] walk_slot_s1[0:HOP_EARLY];
  reg [HOP_EARLY:0] walk_valid_s1;

  // stage 2: compares
  reg op_s2;
  reg [OP_W-1:0] code_s2;
  reg [4:0] chan_s2;
  reg [63:0] lo_s2;
  reg [63:0] lo_dec_s2;
  reg [63:0] hi_s2;
  reg [63:0] hi_inc_s2;
  reg [63:0] time_s2;
  reg [63:0] high_s2;
  reg [ROW_W-1:0] row_s2;
  reg [63:0] commit_seq_s2;
  reg [2:0] pops_s2;
  reg [N_SLOT-1:0] hop_free_d;
  reg hop_valid_d;
  reg [SLOT_IDX_W-1:0] hop_slot_d;
  reg [N_SLOT-1:0] hop_next_valid;
  reg [N_SLOT-1:0] hop_next_hot[0:N_SLOT-1];
  reg [N_SLOT-1:0] hop_hot_s2[0:HOP_EARLY];
  reg [HOP_EARLY:0] hop_valid_s2;
  reg [N_SLOT-1:0] hop_hot[0:MAX_POPS];
  reg [MAX_POPS:0] hop_valid;
  reg hop_done;
  reg [N_SLOT-1:0] hop_end_hot;
  reg [1:0] epoch_s2;
  reg reset_follow_s2;
  reg mark_set_s2;
  reg mark_loss_s2;
  reg [63:0] mark_seq_s2;
  reg [63:0] mark_time_s2;
  reg [63:0] key_a;

  // stage 3: combine
  reg op_s3;
  reg [OP_W-1:0] code_s3;
  reg [4:0] chan_s3;
  reg [63:0] lo_s3;
  reg [63:0] lo_dec_s3;
  reg [63:0] hi_s3;
  reg [63:0] hi_inc_s3;
  reg [63:0] time_s3;
  reg [63:0] high_s3;
  reg [ROW_W-1:0] row_s3;
  reg [N_SLOT-1:0] hop_free_s3;
  reg base_valid_s3;
  reg [SLOT_IDX_W-1:0] base_slot_s3;
  reg [1:0] epoch_s3;
  reg mark_set_s3;
  reg mark_loss_s3;
  reg [63:0] mark_seq_s3;
  reg [63:0] mark_time_s3;
  reg [N_SLOT-1:0] lm_hi_lt_a;
  reg [N_SLOT-1:0] lm_hi_eq_a;
  reg [N_SLOT-1:0] lm_lo_lt_a;
  reg [N_SLOT-1:0] hi_hi_lt_b;
  reg [N_SLOT-1:0] hi_hi_eq_b;
  reg [N_SLOT-1:0] hi_lo_lt_b;
  reg [N_SLOT-1:0] hi_lo_eq_b;
  reg [N_SLOT-1:0] lm_hi_eq_d;
  reg [N_SLOT-1:0] lm_lo_eq_d;
  reg [N_SLOT-1:0] lm_hi_lt_k;
  reg [N_SLOT-1:0] lm_hi_eq_k;
  reg [N_SLOT-1:0] lm_lo_le_k;
  reg mark_hi_lt_lo;
  reg mark_hi_eq_lo;
  reg mark_lo_lt_lo;
  reg mark_hi_lt_k;
  reg mark_hi_eq_k;
  reg mark_lo_le_k;


  // stage 3 results
  wire [ROW_W-1:0] row_next;
  wire h_valid;
  wire [SLOT_IDX_W-1:0] h_slot;
  wire h_popped;
  wire h_reset;
  wire mark_hole;
  wire mark_unrec;
  wire [63:0] mark_time;
  wire [63:0] mark_seq;
  wire mark_clear;
  wire mark_loss;
  wire overflow;
  wire merged;
  wire [63:0] cover_time;
  wire mark_after_set;
  wire mark_after_loss;
  wire [63:0] mark_after_seq;
  wire [63:0] mark_after_time;

  // stage 4: head entry, row write and update
  reg op_s4;
  reg [OP_W-1:0] code_s4;
  reg [4:0] chan_s4;
  reg [ROW_W-1:0] row_s4;
  reg [1:0] epoch_s4;
  reg h_valid_s4;
  reg [SLOT_IDX_W-1:0] h_slot_s4;
  reg h_popped_s4;
  reg h_reset_s4;
  reg mark_hole_s4;
  reg mark_unrec_s4;
  reg [63:0] mark_time_s4;
  reg [63:0] mark_seq_s4;
  reg mark_clear_s4;
  reg mark_loss_s4;
  reg overflow_s4;
  reg merged_s4;
  reg [63:0] cover_time_s4;
  reg [63:0] old_time_s4;
  reg old_hi_lt_s4;
  reg old_hi_eq_s4;
  reg old_lo_le_s4;
  reg old_set_s4;
  reg mark_after_set_s4;
  reg mark_after_loss_s4;
  reg [63:0] mark_after_seq_s4;
  reg [63:0] mark_after_time_s4;
  reg [63:0] merged_time;
  reg [63:0] fwd_mark_time;

  // stage 0: an advance request goes first unless the event queue backs up
  // or the head event has waited EV_WAIT_MAX cycles, which bounds its wait.
  // A channel waits while it has an operation in stage 1, 2 or 4. One in
  // stage 3 may be followed at once, because its new row and head are
  // forwarded from stage 4 into the follower's stage 1.
  always @(*) begin
    chan_busy = 32'd0;
    for (slot = 0; slot < N_STAGE; slot = slot + 1) begin
      if (busy_valid[slot]) begin
        chan_busy[busy_chan[slot]] = 1'b1;
      end
    end
    adv_ready = adv_req & ~chan_busy;
    adv_any   = 1'b0;
    adv_chan  = 5'd0;
    for (slot = AW_N_CHAN - 1; slot >= 0; slot = slot - 1) begin
      if (adv_ready[slot]) begin
        adv_any  = 1'b1;
        adv_chan = slot[4:0];
      end
    end
    ev_pick = ev_valid && !chan_busy[ev_chan] &&
        (!adv_any || ev_backlog || (ev_wait_q == EV_WAIT_MAX));
    op_pick = ev_pick || adv_any;
    pick_chan = ev_pick ? ev_chan : adv_chan;
  end

  assign ev_ready = ev_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_wait_q <= 3'd0;
    end else if (!ev_valid || ev_pick) begin
      ev_wait_q <= 3'd0;
    end else if (ev_wait_q != EV_WAIT_MAX) begin
      ev_wait_q <= ev_wait_q + 3'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_take <= 1'b0;
      adv_take_chan <= 5'd0;
    end else begin
      adv_take <= op_pick && !ev_pick;
      adv_take_chan <= adv_chan;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1 <= 1'b0;
      op_s2 <= 1'b0;
      op_s3 <= 1'b0;
      op_s4 <= 1'b0;
    end else begin
      op_s1 <= op_pick;
      op_s2 <= op_s1;
      op_s3 <= op_s2;
      op_s4 <= op_s3;
    end
  end

  always @(*) begin
    busy_valid   = {op_s4, 1'b0, op_s2, op_s1};
    busy_chan[0] = chan_s1;
    busy_chan[1] = chan_s2;
    busy_chan[2] = chan_s3;
    busy_chan[3] = chan_s4;
  end

  always @(posedge clk) begin
    code_s1 <= ev_pick ? ev_code : OP_ADV;
    chan_s1 <= pick_chan;
    lo_s1 <= ev_lo;
    lo_dec_s1 <= {1'b0, ev_lo[WORD_W-1:0]} - 1'b1;
    hi_s1 <= ev_hi;
    hi_inc_s1 <= {1'b0, ev_hi[WORD_W-1:0]} + 1'b1;
    time_s1 <= ev_time;
    high_s1 <= ev_high;
  end

  // one row per channel
  aw_ram_1r1w #(
      .DEPTH(AW_N_CHAN),
      .WIDTH(ROW_W)
  ) u_rows (
      .clk    (clk),
      .rd_en  (op_pick),
      .rd_addr(pick_chan),
      .rd_data(row_rd_data),
      .wr_en  (op_s4),
      .wr_addr(chan_s4),
      .wr_data(row_s4)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_live_q <= 32'd0;
    end else if (op_s4) begin
      row_live_q[chan_s4] <= 1'b1;
    end
  end

  // stage 1: row and channel state, from the previous operation of the
  // channel when it is in stage 4
  assign follow_s1 = op_s4 && (chan_s4 == chan_s1);

  // The first two steps of the head walk are taken here on slot numbers,
  // and stage 2 takes the last two on one-hot slots. The walk is too long
  // for stage 2 alone.
  always @(*) begin
    if (follow_s1) begin
      row_in_s1 = row_s4;
      head_valid_in_s1 = h_valid_s4;
      walk_slot_s1[0] = h_slot_s4;
    end else begin
      row_in_s1 = row_live_q[chan_s1] ? row_rd_data : {ROW_W{1'b0}};
      head_valid_in_s1 = st_head_valid[chan_s1];
      walk_slot_s1[0] = st_head_slot[chan_s1*5+:5];
    end
    walk_valid_s1[0] = head_valid_in_s1;
    for (step = 1; step <= HOP_EARLY; step = step + 1) begin
      walk_valid_s1[step] = walk_valid_s1[step-1] &&
          row_in_s1[walk_slot_s1[step-1]*SLOT_W+F_NEXT_VALID];
      walk_slot_s1[step] = row_in_s1[walk_slot_s1[step-1]*SLOT_W+F_NEXT+:SLOT_IDX_W];
    end
  end

  always @(posedge clk) begin
    row_s2 <= row_in_s1;
    hop_valid_s2 <= walk_valid_s1;
    for (step = 0; step <= HOP_EARLY; step = step + 1) begin
      hop_hot_s2[step] <= SLOT_ONE << walk_slot_s1[step];
    end
  end

  always @(posedge clk) begin
    code_s2 <= code_s1;
    chan_s2 <= chan_s1;
    lo_s2 <= lo_s1;
    lo_dec_s2 <= {
      lo_s1[AW_SEQ_W-1:WORD_W] - {{(WORD_W - 1) {1'b0}}, lo_dec_s1[WORD_W]}, lo_dec_s1[WORD_W-1:0]
    };
    hi_s2 <= hi_s1;
    hi_inc_s2 <= {
      hi_s1[AW_SEQ_W-1:WORD_W] + {{(WORD_W - 1) {1'b0}}, hi_inc_s1[WORD_W]}, hi_inc_s1[WORD_W-1:0]
    };
    time_s2 <= time_s1;
    high_s2 <= high_s1;
    commit_seq_s2 <= st_commit_seq[chan_s1*64+:64];

    // Pops made before a new head lands belong to the old chain, which the
    // output side drops with the update. A follower of such an operation
    // therefore walks none of them and counts its own pops from the cycle
    // after, when the update has landed.
    if (follow_s1) begin
      pops_s2 <= h_reset_s4 ? 3'd0 : {1'b0, st_pop_epoch[chan_s1*2+:2] - epoch_s4};
    end else begin
      pops_s2 <= st_pops[chan_s1*3+:3];
    end
    epoch_s2 <= st_pop_epoch[chan_s1*2+:2];
    reset_follow_s2 <= follow_s1 && h_reset_s4;
    if (follow_s1) begin
      mark_set_s2  <= mark_after_set_s4;
      mark_loss_s2 <= mark_after_loss_s4;
      mark_seq_s2  <= mark_after_seq_s4;
      mark_time_s2 <= fwd_mark_time;
    end else begin
      mark_set_s2  <= st_mark_set[chan_s1];
      mark_loss_s2 <= st_mark_loss[chan_s1];
      mark_seq_s2  <= st_mark_seq[chan_s1*64+:64];
      mark_time_s2 <= st_mark_time[chan_s1*64+:64];
    end
  end

  // stage 2: every slot against the event and the commit sequence, in
  // halves. A resync tests first missing sequences against its lo minus one.
  always @(*) begin
    key_a = (code_s2 == AW_HEV_RESYNC) ? lo_dec_s2 : lo_s2;
  end

  // Step the head over the pops made on the output side since the last
  // update; the stepped-over members are freed. Slots are one-hot here as in
  // the chain walk of stage 4, so each step is one AND-OR over the row.
  always @(*) begin
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      hop_next_valid[slot] = row_s2[slot*SLOT_W+F_NEXT_VALID];
      hop_next_hot[slot]   = SLOT_ONE << row_s2[slot*SLOT_W+F_NEXT+:SLOT_IDX_W];
    end
    for (step = 0; step <= HOP_EARLY; step = step + 1) begin
      hop_hot[step]   = hop_hot_s2[step];
      hop_valid[step] = hop_valid_s2[step];
    end
    for (step = HOP_EARLY + 1; step <= MAX_POPS; step = step + 1) begin
      hop_hot[step] = {N_SLOT{1'b0}};
      for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
        hop_hot[step] = hop_hot[step] | ({N_SLOT{hop_hot[step-1][slot]}} & hop_next_hot[slot]);
      end
      hop_valid[step] = hop_valid[step-1] && |(hop_hot[step-1] & hop_next_valid);
    end

    // the walk ends at the pop count or at the end of the chain
    hop_free_d  = {N_SLOT{1'b0}};
    hop_done    = 1'b0;
    hop_valid_d = 1'b0;
    hop_end_hot = {N_SLOT{1'b0}};
    for (step = 0; step <= MAX_POPS; step = step + 1) begin
      if (!hop_done && (!hop_valid[step] || (step[2:0] == pops_s2) || (step == MAX_POPS))) begin
        hop_done = 1'b1;
        hop_valid_d = hop_valid[step];
        hop_end_hot = hop_hot[step];
      end else if (!hop_done) begin
        hop_free_d = hop_free_d | hop_hot[step];
      end
    end
    hop_slot_d = {SLOT_IDX_W{1'b0}};
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      hop_slot_d = hop_slot_d | ({SLOT_IDX_W{hop_end_hot[slot]}} & slot[SLOT_IDX_W-1:0]);
    end
  end

  always @(posedge clk) begin
    code_s3 <= code_s2;
    chan_s3 <= chan_s2;
    lo_s3 <= lo_s2;
    lo_dec_s3 <= lo_dec_s2;
    hi_s3 <= hi_s2;
    hi_inc_s3 <= hi_inc_s2;
    time_s3 <= time_s2;
    high_s3 <= high_s2;
    row_s3 <= row_s2;
    hop_free_s3 <= hop_free_d;
    base_valid_s3 <= hop_valid_d;
    base_slot_s3 <= hop_slot_d;
    epoch_s3 <= reset_follow_s2 ? st_pop_epoch[chan_s2*2+:2] : epoch_s2;
    mark_set_s3 <= mark_set_s2;
    mark_loss_s3 <= mark_loss_s2;
    mark_seq_s3 <= mark_seq_s2;
    mark_time_s3 <= mark_time_s2;
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      lm_hi_lt_a[slot] <= row_s2[slot*SLOT_W+F_LOW+WORD_W+:WORD_W] < key_a[63:WORD_W];
      lm_hi_eq_a[slot] <= row_s2[slot*SLOT_W+F_LOW+WORD_W+:WORD_W] == key_a[63:WORD_W];
      lm_lo_lt_a[slot] <= row_s2[slot*SLOT_W+F_LOW+:WORD_W] < key_a[WORD_W-1:0];
      hi_hi_lt_b[slot] <= row_s2[slot*SLOT_W+F_HIGH+WORD_W+:WORD_W] < lo_s2[63:WORD_W];
      hi_hi_eq_b[slot] <= row_s2[slot*SLOT_W+F_HIGH+WORD_W+:WORD_W] == lo_s2[63:WORD_W];
      hi_lo_lt_b[slot] <= row_s2[slot*SLOT_W+F_HIGH+:WORD_W] < lo_s2[WORD_W-1:0];
      hi_lo_eq_b[slot] <= row_s2[slot*SLOT_W+F_HIGH+:WORD_W] == lo_s2[WORD_W-1:0];
      lm_hi_eq_d[slot] <= row_s2[slot*SLOT_W+F_LOW+WORD_W+:WORD_W] == lo_dec_s2[63:WORD_W];
      lm_lo_eq_d[slot] <= row_s2[slot*SLOT_W+F_LOW+:WORD_W] == lo_dec_s2[WORD_W-1:0];
      lm_hi_lt_k[slot] <= row_s2[slot*SLOT_W+F_LOW+WORD_W+:WORD_W] < commit_seq_s2[63:WORD_W];
      lm_hi_eq_k[slot] <= row_s2[slot*SLOT_W+F_LOW+WORD_W+:WORD_W] == commit_seq_s2[63:WORD_W];
      lm_lo_le_k[slot] <= row_s2[slot*SLOT_W+F_LOW+:WORD_W] <= commit_seq_s2[WORD_W-1:0];
    end
    mark_hi_lt_lo <= mark_seq_s2[63:WORD_W] < lo_s2[63:WORD_W];
    mark_hi_eq_lo <= mark_seq_s2[63:WORD_W] == lo_s2[63:WORD_W];
    mark_lo_lt_lo <= mark_seq_s2[WORD_W-1:0] < lo_s2[WORD_W-1:0];
    mark_hi_lt_k  <= mark_seq_s2[63:WORD_W] < commit_seq_s2[63:WORD_W];
    mark_hi_eq_k  <= mark_seq_s2[63:WORD_W] == commit_seq_s2[63:WORD_W];
    mark_lo_le_k  <= mark_seq_s2[WORD_W-1:0] <= commit_seq_s2[WORD_W-1:0];
  end

  // stage 3: the new row and head
  aw_stale_wd_hole_row u_row (
      .code_s3        (code_s3),
      .lo_s3          (lo_s3),
      .lo_dec_s3      (lo_dec_s3),
      .hi_s3          (hi_s3),
      .hi_inc_s3      (hi_inc_s3),
      .time_s3        (time_s3),
      .high_s3        (high_s3),
      .row_s3         (row_s3),
      .hop_free_s3    (hop_free_s3),
      .base_valid_s3  (base_valid_s3),
      .base_slot_s3   (base_slot_s3),
      .mark_set_s3    (mark_set_s3),
      .mark_loss_s3   (mark_loss_s3),
      .mark_seq_s3    (mark_seq_s3),
      .mark_time_s3   (mark_time_s3),
      .lm_hi_lt_a     (lm_hi_lt_a),
      .lm_hi_eq_a     (lm_hi_eq_a),
      .lm_lo_lt_a     (lm_lo_lt_a),
      .hi_hi_lt_b     (hi_hi_lt_b),
      .hi_hi_eq_b     (hi_hi_eq_b),
      .hi_lo_lt_b     (hi_lo_lt_b),
      .hi_lo_eq_b     (hi_lo_eq_b),
      .lm_hi_eq_d     (lm_hi_eq_d),
      .lm_lo_eq_d     (lm_lo_eq_d),
      .lm_hi_lt_k     (lm_hi_lt_k),
      .lm_hi_eq_k     (lm_hi_eq_k),
      .lm_lo_le_k     (lm_lo_le_k),
      .mark_hi_lt_lo  (mark_hi_lt_lo),
      .mark_hi_eq_lo  (mark_hi_eq_lo),
      .mark_lo_lt_lo  (mark_lo_lt_lo),
      .mark_hi_lt_k   (mark_hi_lt_k),
      .mark_hi_eq_k   (mark_hi_eq_k),
      .mark_lo_le_k   (mark_lo_le_k),
      .row_next       (row_next),
      .h_valid        (h_valid),
      .h_slot         (h_slot),
      .h_popped       (h_popped),
      .h_reset        (h_reset),
      .mark_hole      (mark_hole),
      .mark_unrec     (mark_unrec),
      .mark_time      (mark_time),
      .mark_seq       (mark_seq),
      .mark_clear     (mark_clear),
      .mark_loss      (mark_loss),
      .overflow       (overflow),
      .merged         (merged),
      .cover_time     (cover_time),
      .mark_after_set (mark_after_set),
      .mark_after_loss(mark_after_loss),
      .mark_after_seq (mark_after_seq),
      .mark_after_time(mark_after_time)
  );

  always @(posedge clk) begin
    code_s4 <= code_s3;
    chan_s4 <= chan_s3;
    row_s4 <= row_next;
    epoch_s4 <= epoch_s3;
    h_valid_s4 <= h_valid;
    h_slot_s4 <= h_slot;
    h_popped_s4 <= h_popped;
    h_reset_s4 <= h_reset || h_popped;
    mark_hole_s4 <= mark_hole;
    mark_unrec_s4 <= mark_unrec;
    mark_time_s4 <= mark_time;
    mark_seq_s4 <= mark_seq;
    mark_clear_s4 <= mark_clear;
    mark_loss_s4 <= mark_loss;
    overflow_s4 <= overflow;
    merged_s4 <= merged;
    cover_time_s4 <= cover_time;
    old_time_s4 <= mark_time_s3;
    old_set_s4 <= mark_set_s3;
    old_hi_lt_s4 <= mark_time_s3[63:WORD_W] < cover_time[63:WORD_W];
    old_hi_eq_s4 <= mark_time_s3[63:WORD_W] == cover_time[63:WORD_W];
    old_lo_le_s4 <= mark_time_s3[WORD_W-1:0] <= cover_time[WORD_W-1:0];
    mark_after_set_s4 <= mark_after_set;
    mark_after_loss_s4 <= mark_after_loss;
    mark_after_seq_s4 <= mark_after_seq;
    mark_after_time_s4 <= mark_after_time;
  end

  // a merged entry keeps a standing mark's time when that is older than the
  // holes it drops
  always @(*) begin
    merged_time = cover_time_s4;
    if (old_set_s4 && (old_hi_lt_s4 || (old_hi_eq_s4 && old_lo_le_s4))) begin
      merged_time = old_time_s4;
    end
    fwd_mark_time = merged_s4 ? merged_time : mark_after_time_s4;
  end

  // stage 4: the head chain, four entries and the reveal time after each
  aw_stale_wd_hole_chain u_chain (
      .clk              (clk),
      .row_s4           (row_s4),
      .head_valid_s4    (h_valid_s4),
      .head_slot_s4     (h_slot_s4),
      .upd_e_valid      (upd_e_valid),
      .upd_e_closing    (upd_e_closing),
      .upd_e_thr        (upd_e_thr),
      .upd_e_after_valid(upd_e_after_valid),
      .upd_e_after_time (upd_e_after_time),
      .upd_cur_valid    (upd_cur_valid),
      .upd_cur_time     (upd_cur_time)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
      ovf_valid <= 1'b0;
    end else begin
      upd_valid <= op_s4;
      ovf_valid <= op_s4 && overflow_s4;
    end
  end

  always @(posedge clk) begin
    upd_chan <= chan_s4;
    ovf_chan <= chan_s4;
    upd_epoch <= epoch_s4;
    upd_head_valid <= h_valid_s4;
    upd_head_slot <= h_slot_s4;
    upd_adv_again <= h_popped_s4;
    upd_same_head <= (code_s4 == OP_ADV) && !h_popped_s4;
    upd_head_reset <= h_reset_s4;
    upd_mark_hole <= mark_hole_s4;
    upd_mark_unrec <= mark_unrec_s4;
    upd_mark_time <= merged_s4 ? merged_time : mark_time_s4;
    upd_mark_seq <= mark_seq_s4;
    upd_mark_clear <= mark_clear_s4;
    upd_mark_loss <= mark_loss_s4;
  end

endmodule
