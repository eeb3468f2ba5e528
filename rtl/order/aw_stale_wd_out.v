module aw_stale_wd_out (
    input wire clk,
    input wire rst_n,

    // last records of packets, registered at the order's edge 5
    input wire cm_valid,
    input wire [4:0] cm_chan,
    input wire [63:0] cm_seq,

    // channel update from the hole engine
    input wire upd_valid,
    input wire [4:0] upd_chan,
    input wire [1:0] upd_epoch,
    input wire upd_head_valid,
    input wire [4:0] upd_head_slot,
    input wire [3:0] upd_e_valid,
    input wire [3:0] upd_e_closing,
    input wire [255:0] upd_e_thr,
    input wire [3:0] upd_e_after_valid,
    input wire [255:0] upd_e_after_time,
    input wire upd_cur_valid,
    input wire [63:0] upd_cur_time,
    input wire upd_adv_again,
    input wire upd_same_head,
    input wire upd_head_reset,
    input wire upd_mark_hole,
    input wire upd_mark_unrec,
    input wire [63:0] upd_mark_time,
    input wire [63:0] upd_mark_seq,
    input wire upd_mark_clear,
    input wire upd_mark_loss,

    // claims, straight from the sequencer
    input wire cl_valid,
    input wire cl_open,
    input wire [4:0] cl_chan,
    input wire [63:0] cl_time,

    // set-aside records, straight from the sequencer
    input wire pk_valid,
    input wire pk_open,
    input wire [4:0] pk_chan,
    input wire [63:0] pk_time,

    // head advance requests
    output wire [31:0] adv_req,
    input wire adv_take,
    input wire [4:0] adv_take_chan,

    // channel state for the hole engine
    output wire [2047:0] st_commit_seq,
    output wire [  31:0] st_head_valid,
    output wire [ 159:0] st_head_slot,
    output wire [  95:0] st_pops,
    output wire [  63:0] st_pop_epoch,
    output wire [  31:0] st_mark_set,
    output wire [  31:0] st_mark_loss,
    output wire [2047:0] st_mark_seq,
    output wire [2047:0] st_mark_time,

    output wire [  31:0] wd_open,
    output wire [2047:0] wd_since
);

  `include "aw_defs.vh"

  localparam integer WORD_W = AW_TIME_W / 2;

  // head chain entries held per channel, and entries in an engine update
  localparam integer N_FRONT = 4;
  localparam integer N_ENTRY = 4;
  localparam integer MAX_POPS = 4;

  localparam integer HOLD_W = $clog2(AW_WD_PARK_HOLD + 1);
  localparam [HOLD_W-1:0] HOLD_LOAD = AW_WD_PARK_HOLD[HOLD_W-1:0];
  localparam [HOLD_W-1:0] HOLD_LAST = {{(HOLD_W - 1) {1'b0}}, 1'b1};

  integer chan;
  integer entry;

  // channel state
  reg [63:0] commit_seq_q[0:AW_N_CHAN-1];
  reg [AW_N_CHAN-1:0] head_valid_q;
  reg [4:0] head_slot_q[0:AW_N_CHAN-1];
  reg [2:0] pops_q[0:AW_N_CHAN-1];
  reg [1:0] pop_epoch_q[0:AW_N_CHAN-1];
  reg [N_FRONT-1:0] fr_valid_q[0:AW_N_CHAN-1];
  reg [N_FRONT-1:0] fr_closing_q[0:AW_N_CHAN-1];
  reg [63:0] fr_thr_q[0:AW_N_CHAN*N_FRONT-1];
  reg [N_FRONT-1:0] fr_after_valid_q[0:AW_N_CHAN-1];
  reg [63:0] fr_after_time_q[0:AW_N_CHAN*N_FRONT-1];
  reg [AW_N_CHAN-1:0] cur_valid_q;
  reg [63:0] cur_time_q[0:AW_N_CHAN-1];
  reg [AW_N_CHAN-1:0] mark_set_q;
  reg [AW_N_CHAN-1:0] mark_loss_q;
  reg [63:0] mark_seq_q[0:AW_N_CHAN-1];
  reg [63:0] mark_time_q[0:AW_N_CHAN-1];
  reg [AW_N_CHAN-1:0] claim_set_q;
  reg [63:0] claim_time_q[0:AW_N_CHAN-1];
  reg [AW_N_CHAN-1:0] park_set_q;
  reg [AW_N_CHAN-1:0] park_older_q;
  reg [63:0] park_time_q[0:AW_N_CHAN-1];
  reg [HOLD_W-1:0] park_hold_q[0:AW_N_CHAN-1];
  reg [AW_N_CHAN-1:0] adv_req_q;
  reg [AW_N_CHAN-1:0] refresh_req_q;
  reg [AW_N_CHAN-1:0] open_q;
  reg [63:0] since_q[0:AW_N_CHAN-1];

  // stage a: pick and compare
  reg refresh_any;
  reg [4:0] refresh_chan;
  reg [AW_N_CHAN-1:0] refresh_req_n;
  reg refresh_any_n;
  reg [4:0] refresh_chan_n;
  wire a_valid;
  wire [4:0] a_chan;
  wire a_eng_hit;
  wire a_cl_hit;
  reg a_f0_ok;
  reg a_after_valid;
  reg a_cur_valid;
  reg a_mark_set;
  reg a_claim_set;
  wire cm_eng_hit;
  reg [63:0] stored_cur_time;
  reg [63:0] stored_after_time;
  reg [63:0] stored_mark_time;
  reg [63:0] stored_claim_time;
  reg [63:0] stored_park_time;
  reg [2:0] park_after;
  reg [2:0] park_cur;
  reg [2:0] park_mark;
  reg [2:0] park_claim;
  reg mark_fwd;
  reg claim_fwd;
  reg [2:0] after_mark;
  reg [2:0] after_claim;
  reg [2:0] cur_mark_order;
  reg [2:0] cur_claim_order;
  reg [2:0] mark_claim_order;
  reg [63:0] cm_thr;
  reg [63:0] cm_mark_seq;
  reg [63:0] a_cur_time;
  reg [63:0] a_after_time;
  reg [63:0] a_mark_time;
  reg [63:0] a_claim_time;

  // stage b: decide
  reg b_valid;
  reg b_commit;
  reg [4:0] b_chan;
  reg [63:0] b_seq;
  reg b_f0_ok;
  reg b_cur_valid;
  reg [63:0] b_cur_time;
  reg b_after_valid;
  reg [63:0] b_after_time;
  reg b_mark_set;
  reg [63:0] b_mark_time;
  reg b_claim_set;
  reg [63:0] b_claim_time;
  reg [2:0] b_x_thr;
  reg [2:0] b_x_mark;
  reg [2:0] b_after_mark;
  reg [2:0] b_after_claim;
  reg [2:0] b_cur_mark;
  reg [2:0] b_cur_claim;
  reg [2:0] b_mark_claim;
  reg b_park_set;
  reg [2:0] b_park_after;
  reg [2:0] b_park_cur;
  reg [2:0] b_park_mark;
  reg [2:0] b_park_claim;

  // previous decision, forwarded to the next one of the same channel
  reg prev_valid;
  reg [4:0] prev_chan;
  reg prev_pop;
  reg prev_mark_clear;
  reg prev_after_valid;
  reg [63:0] prev_after_time;
  reg prev_after_mark;
  reg prev_after_claim;
  reg prev_park_after;

  // engine update, shifted by the pops made since the engine read the channel
  reg [1:0] upd_lag;
  reg [N_ENTRY-1:0] skip_valid;
  reg [N_ENTRY-1:0] skip_closing;
  reg [N_ENTRY*AW_SEQ_W-1:0] skip_thr;
  reg [N_ENTRY-1:0] skip_after_valid;
  reg [N_ENTRY*AW_TIME_W-1:0] skip_after_time;
  reg [N_ENTRY-1:0] lag_cur_valid;
  reg [N_ENTRY*AW_TIME_W-1:0] lag_cur_time;
  reg [N_FRONT:0] ap_valid;
  reg [N_FRONT:0] ap_closing;
  reg [63:0] ap_thr[0:N_FRONT];
  reg [N_FRONT:0] ap_after_valid;
  reg [63:0] ap_after_time[0:N_FRONT];
  reg ap_cur_valid;
  reg [63:0] ap_cur_time;

  reg same_prev;
  reg pop_room;
  reg eng_now;
  reg stale;
  reg [N_FRONT-1:0] shift_valid;
  reg [N_FRONT-1:0] shift_closing;
  reg [63:0] shift_thr[0:N_FRONT-1];
  reg [N_FRONT-1:0] shift_after_valid;
  reg [63:0] shift_after_time[0:N_FRONT-1];
  reg f0_ok;
  reg cur_valid;
  reg [63:0] cur_time;
  reg cur_mark;
  reg cur_claim;
  reg mark_set;
  reg reach_thr;
  reg reach_mark;
  reg pop;
  reg mark_clear;
  reg chain_valid;
  reg [63:0] chain_time;
  reg chain_mark;
  reg chain_claim;
  reg mark_live;
  reg mark_claim;
  reg open_next;
  reg [63:0] since_next;
  reg park_cur_first;
  reg park_chain_first;
  reg park_first;
  reg park_older_next;

  // a commit takes the slot; a refresh waits for a free one
  // The refresh pick is registered from the next request vector, so that
  // the slot's channel select does not wait on a 32-way priority encode.
  always @(*) begin
    refresh_req_n = refresh_req_q;
    if (!cm_valid && refresh_any) begin
      refresh_req_n[refresh_chan] = 1'b0;
    end
    if (upd_valid) begin
      refresh_req_n[upd_chan] = 1'b1;
    end
    if (cl_valid) begin
      refresh_req_n[cl_chan] = 1'b1;
    end
    if (pk_valid && pk_open) begin
      refresh_req_n[pk_chan] = 1'b1;
    end
    if (b_valid && stale) begin
      refresh_req_n[b_chan] = 1'b1;
    end
    refresh_any_n  = 1'b0;
    refresh_chan_n = 5'd0;
    for (chan = AW_N_CHAN - 1; chan >= 0; chan = chan - 1) begin
      if (refresh_req_n[chan]) begin
        refresh_any_n  = 1'b1;
        refresh_chan_n = chan[4:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_req_q <= {AW_N_CHAN{1'b0}};
      refresh_any   <= 1'b0;
      refresh_chan  <= 5'd0;
    end else begin
      refresh_req_q <= refresh_req_n;
      refresh_any   <= refresh_any_n;
      refresh_chan  <= refresh_chan_n;
    end
  end

  assign a_valid = cm_valid || refresh_any;
  assign a_chan = cm_valid ? cm_chan : refresh_chan;
  assign a_eng_hit = upd_valid && (upd_chan == a_chan);
  assign cm_eng_hit = upd_valid && (upd_chan == cm_chan);
  assign a_cl_hit = cl_valid && (cl_chan == a_chan);

  // state as it stands after an engine update for the channel that lands at
  // the end of this cycle, so that stage b decides on it
  always @(*) begin
    if (a_eng_hit) begin
      a_f0_ok = ap_valid[0] && ap_closing[0];
      a_after_valid = ap_after_valid[0];
      a_after_time = ap_after_time[0];
      a_cur_valid = ap_cur_valid;
      a_cur_time = ap_cur_time;
    end else begin
      a_f0_ok = fr_valid_q[a_chan][0] && fr_closing_q[a_chan][0];
      a_after_valid = fr_after_valid_q[a_chan][0];
      a_after_time = fr_after_time_q[a_chan*N_FRONT];
      a_cur_valid = cur_valid_q[a_chan];
      a_cur_time = cur_time_q[a_chan];
    end
    a_mark_set   = mark_set_q[a_chan];
    a_mark_time  = mark_time_q[a_chan];
    a_claim_set  = claim_set_q[a_chan];
    a_claim_time = claim_time_q[a_chan];
    if (a_eng_hit) begin
      if (upd_mark_clear) begin
        a_mark_set = 1'b0;
      end
      if (upd_mark_hole) begin
        if (upd_mark_loss || (!mark_set_q[a_chan] && upd_mark_unrec)) begin
          a_mark_set  = 1'b1;
          a_mark_time = upd_mark_time;
        end
      end
    end
    if (a_cl_hit) begin
      if (cl_open) begin
        a_claim_set  = 1'b1;
        a_claim_time = cl_time;
      end
      if (!cl_open) begin
        a_claim_set = 1'b0;
      end
    end
  end

  // The threshold and mark sequence matter only to a commit, so they are
  // read at the commit's channel and not behind the refresh pick.
  always @(*) begin
    cm_thr = cm_eng_hit ? ap_thr[0] : fr_thr_q[cm_chan*N_FRONT];
    cm_mark_seq = mark_seq_q[cm_chan];
    if (cm_eng_hit && upd_mark_hole &&
        (upd_mark_loss || upd_mark_unrec || mark_set_q[cm_chan])) begin
      cm_mark_seq = upd_mark_seq;
    end
  end

  // Time compares are made for the stored and the forwarded value of each
  // side, and the forward hits only pick among them, because a hit depends
  // on the channel compares and would otherwise come before a 64-bit compare.
  // Each compare is in halves: {high below, high equal, low at or below}.
  function [2:0] time_order;
    input [63:0] early;
    input [63:0] late;
    begin
      time_order = {
        early[63:WORD_W] < late[63:WORD_W],
        early[63:WORD_W] == late[63:WORD_W],
        early[WORD_W-1:0] <= late[WORD_W-1:0]
      };
    end
  endfunction

  // a compare in halves holds when the high half decides it, or the high
  // halves are equal and the low half holds
  function halves_hold;
    input [2:0] halves;
    begin
      halves_hold = halves[2] || (halves[1] && halves[0]);
    end
  endfunction

  always @(*) begin
    stored_cur_time = cur_time_q[a_chan];
    stored_after_time = fr_after_time_q[a_chan*N_FRONT];
    stored_mark_time = mark_time_q[a_chan];
    stored_claim_time = claim_time_q[a_chan];
    mark_fwd = a_eng_hit && upd_mark_hole &&
        (upd_mark_loss || (!mark_set_q[a_chan] && upd_mark_unrec));
    claim_fwd = a_cl_hit && cl_open;

    if (mark_fwd) begin
      after_mark = time_order(ap_after_time[0], upd_mark_time);
      cur_mark_order = time_order(ap_cur_time, upd_mark_time);
    end else if (a_eng_hit) begin
      after_mark = time_order(ap_after_time[0], stored_mark_time);
      cur_mark_order = time_order(ap_cur_time, stored_mark_time);
    end else begin
      after_mark = time_order(stored_after_time, stored_mark_time);
      cur_mark_order = time_order(stored_cur_time, stored_mark_time);
    end

    if (a_eng_hit && claim_fwd) begin
      after_claim = time_order(ap_after_time[0], cl_time);
      cur_claim_order = time_order(ap_cur_time, cl_time);
    end else if (a_eng_hit) begin
      after_claim = time_order(ap_after_time[0], stored_claim_time);
      cur_claim_order = time_order(ap_cur_time, stored_claim_time);
    end else if (claim_fwd) begin
      after_claim = time_order(stored_after_time, cl_time);
      cur_claim_order = time_order(stored_cur_time, cl_time);
    end else begin
      after_claim = time_order(stored_after_time, stored_claim_time);
      cur_claim_order = time_order(stored_cur_time, stored_claim_time);
    end

    if (mark_fwd && claim_fwd) begin
      mark_claim_order = time_order(upd_mark_time, cl_time);
    end else if (mark_fwd) begin
      mark_claim_order = time_order(upd_mark_time, stored_claim_time);
    end else if (claim_fwd) begin
      mark_claim_order = time_order(stored_mark_time, cl_time);
    end else begin
      mark_claim_order = time_order(stored_mark_time, stored_claim_time);
    end

    // the set-aside time against each of them, from the stored value only.
    // A new set-aside time asks for a refresh, which compares it.
    stored_park_time = park_time_q[a_chan];
    if (a_eng_hit) begin
      park_after = time_order(stored_park_time, ap_after_time[0]);
      park_cur   = time_order(stored_park_time, ap_cur_time);
    end else begin
      park_after = time_order(stored_park_time, stored_after_time);
      park_cur   = time_order(stored_park_time, stored_cur_time);
    end
    if (mark_fwd) begin
      park_mark = time_order(stored_park_time, upd_mark_time);
    end else begin
      park_mark = time_order(stored_park_time, stored_mark_time);
    end
    if (claim_fwd) begin
      park_claim = time_order(stored_park_time, cl_time);
    end else begin
      park_claim = time_order(stored_park_time, stored_claim_time);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid  <= 1'b0;
      b_commit <= 1'b0;
    end else begin
      b_valid  <= a_valid;
      b_commit <= cm_valid;
    end
  end

  always @(posedge clk) begin
    b_chan <= a_chan;
    b_seq <= cm_seq;
    b_f0_ok <= a_f0_ok;
    b_cur_valid <= a_cur_valid;
    b_cur_time <= a_cur_time;
    b_after_valid <= a_after_valid;
    b_after_time <= a_after_time;
    b_mark_set <= a_mark_set;
    b_mark_time <= a_mark_time;
    b_claim_set <= a_claim_set;
    b_claim_time <= a_claim_time;
    b_after_mark <= after_mark;
    b_after_claim <= after_claim;
    b_cur_mark <= cur_mark_order;
    b_cur_claim <= cur_claim_order;
    b_mark_claim <= mark_claim_order;
    b_park_set <= park_set_q[a_chan];
    b_park_after <= park_after;
    b_park_cur <= park_cur;
    b_park_mark <= park_mark;
    b_park_claim <= park_claim;
    b_x_thr <= {
      cm_seq[63:WORD_W] > cm_thr[63:WORD_W],
      cm_seq[63:WORD_W] == cm_thr[63:WORD_W],
      cm_seq[WORD_W-1:0] >= cm_thr[WORD_W-1:0]
    };
    b_x_mark <= {
      cm_seq[63:WORD_W] > cm_mark_seq[63:WORD_W],
      cm_seq[63:WORD_W] == cm_mark_seq[63:WORD_W],
      cm_seq[WORD_W-1:0] >= cm_mark_seq[WORD_W-1:0]
    };
  end

  always @(*) begin
    // a head the engine replaced or stepped on its own starts a new chain,
    // so pops made since its read are not applied to it
    upd_lag = upd_head_reset ? 2'd0 : pop_epoch_q[upd_chan] - upd_epoch;

    // entries shift down by the lag and zeros come in at the top
    skip_valid = upd_e_valid >> upd_lag;
    skip_closing = upd_e_closing >> upd_lag;
    skip_thr = upd_e_thr >> (upd_lag * AW_SEQ_W);
    skip_after_valid = upd_e_after_valid >> upd_lag;
    skip_after_time = upd_e_after_time >> (upd_lag * AW_TIME_W);
    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      ap_valid[entry] = skip_valid[entry];
      ap_closing[entry] = skip_closing[entry];
      ap_thr[entry] = skip_thr[entry*AW_SEQ_W+:AW_SEQ_W];
      ap_after_valid[entry] = skip_after_valid[entry];
      ap_after_time[entry] = skip_after_time[entry*AW_TIME_W+:AW_TIME_W];
    end
    ap_valid[N_FRONT] = 1'b0;
    ap_closing[N_FRONT] = 1'b0;
    ap_thr[N_FRONT] = {AW_SEQ_W{1'b0}};
    ap_after_valid[N_FRONT] = 1'b0;
    ap_after_time[N_FRONT] = {AW_TIME_W{1'b0}};

    // the head is the entry after the last one popped
    lag_cur_valid = {upd_e_after_valid[N_ENTRY-2:0], upd_cur_valid};
    lag_cur_time = {upd_e_after_time[(N_ENTRY-1)*AW_TIME_W-1:0], upd_cur_time};
    ap_cur_valid = lag_cur_valid[upd_lag];
    ap_cur_time = lag_cur_time[upd_lag*AW_TIME_W+:AW_TIME_W];
  end

  // stage b. A decision whose channel takes, at the same edge, an engine
  // update that moved its head changes nothing but the commit sequence, and
  // asks the engine to check the head again, so that no pop uses a replaced
  // head entry. An update that only refills the entries after the head is
  // merged with the pop.
  always @(*) begin
    same_prev = prev_valid && (prev_chan == b_chan);
    eng_now = upd_valid && (upd_chan == b_chan);
    stale = eng_now && !upd_same_head;
    pop_room = ((eng_now ? {1'b0, upd_lag} : pops_q[b_chan]) != MAX_POPS[2:0]);
    for (entry = 0; entry < N_FRONT; entry = entry + 1) begin
      if (eng_now) begin
        shift_valid[entry] = ap_valid[entry+1];
        shift_closing[entry] = ap_closing[entry+1];
        shift_thr[entry] = ap_thr[entry+1];
        shift_after_valid[entry] = ap_after_valid[entry+1];
        shift_after_time[entry] = ap_after_time[entry+1];
      end else if (entry + 1 < N_FRONT) begin
        shift_valid[entry] = fr_valid_q[b_chan][entry+1];
        shift_closing[entry] = fr_closing_q[b_chan][entry+1];
        shift_thr[entry] = fr_thr_q[b_chan*N_FRONT+entry+1];
        shift_after_valid[entry] = fr_after_valid_q[b_chan][entry+1];
        shift_after_time[entry] = fr_after_time_q[b_chan*N_FRONT+entry+1];
      end else begin
        shift_valid[entry] = 1'b0;
        shift_closing[entry] = 1'b0;
        shift_thr[entry] = {AW_SEQ_W{1'b0}};
        shift_after_valid[entry] = 1'b0;
        shift_after_time[entry] = {AW_TIME_W{1'b0}};
      end
    end

    f0_ok = b_f0_ok;
    cur_valid = b_cur_valid;
    cur_time = b_cur_time;
    cur_mark = halves_hold(b_cur_mark);
    cur_claim = halves_hold(b_cur_claim);
    park_cur_first = halves_hold(b_park_cur);
    mark_set = b_mark_set;
    if (same_prev && prev_pop) begin
      f0_ok = 1'b0;
      cur_valid = prev_after_valid;
      cur_time = prev_after_time;
      cur_mark = prev_after_mark;
      cur_claim = prev_after_claim;
      park_cur_first = prev_park_after;
    end
    if (same_prev && prev_mark_clear) begin
      mark_set = 1'b0;
    end

    reach_thr = halves_hold(b_x_thr);
    reach_mark = halves_hold(b_x_mark);
    pop = b_valid && b_commit && f0_ok && reach_thr && !stale && pop_room;
    mark_clear = b_valid && b_commit && mark_set && reach_mark && !stale;

    if (pop) begin
      chain_valid = b_after_valid;
      chain_time = b_after_time;
      chain_mark = halves_hold(b_after_mark);
      chain_claim = halves_hold(b_after_claim);
      park_chain_first = halves_hold(b_park_after);
    end else begin
      chain_valid = cur_valid;
      chain_time = cur_time;
      chain_mark = cur_mark;
      chain_claim = cur_claim;
      park_chain_first = park_cur_first;
    end
    mark_live  = mark_set && !mark_clear;
    mark_claim = halves_hold(b_mark_claim);

    // oldest of the head chain, the overflow mark and the claim
    open_next  = chain_valid || mark_live || b_claim_set;
    since_next = {AW_TIME_W{1'b0}};
    park_first = 1'b1;
    if (chain_valid && (!mark_live || chain_mark) && (!b_claim_set || chain_claim)) begin
      since_next = chain_time;
      park_first = park_chain_first;
    end else if (mark_live && (!b_claim_set || mark_claim)) begin
      since_next = b_mark_time;
      park_first = halves_hold(b_park_mark);
    end else if (b_claim_set) begin
      since_next = b_claim_time;
      park_first = halves_hold(b_park_claim);
    end
    park_older_next = b_park_set && park_first;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_pop <= 1'b0;
      prev_mark_clear <= 1'b0;
    end else begin
      prev_valid <= b_valid && !stale;
      prev_pop <= pop;
      prev_mark_clear <= mark_clear;
    end
  end

  always @(posedge clk) begin
    prev_chan <= b_chan;
    prev_after_valid <= b_after_valid;
    prev_after_time <= b_after_time;
    prev_after_mark <= halves_hold(b_after_mark);
    prev_after_claim <= halves_hold(b_after_claim);
    prev_park_after <= halves_hold(b_park_after);
  end

  // control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= {AW_N_CHAN{1'b0}};
      cur_valid_q <= {AW_N_CHAN{1'b0}};
      mark_set_q <= {AW_N_CHAN{1'b0}};
      mark_loss_q <= {AW_N_CHAN{1'b0}};
      claim_set_q <= {AW_N_CHAN{1'b0}};
      park_set_q <= {AW_N_CHAN{1'b0}};
      park_older_q <= {AW_N_CHAN{1'b0}};
      adv_req_q <= {AW_N_CHAN{1'b0}};
      open_q <= {AW_N_CHAN{1'b0}};
      for (chan = 0; chan < AW_N_CHAN * N_FRONT; chan = chan + 1) begin
        fr_thr_q[chan] <= {AW_SEQ_W{1'b0}};
        fr_after_time_q[chan] <= {AW_TIME_W{1'b0}};
      end
      for (chan = 0; chan < AW_N_CHAN; chan = chan + 1) begin
        commit_seq_q[chan] <= {AW_SEQ_W{1'b0}};
        head_slot_q[chan] <= 5'd0;
        pops_q[chan] <= 3'd0;
        pop_epoch_q[chan] <= 2'd0;
        fr_valid_q[chan] <= {N_FRONT{1'b0}};
        fr_closing_q[chan] <= {N_FRONT{1'b0}};
        fr_after_valid_q[chan] <= {N_FRONT{1'b0}};
        cur_time_q[chan] <= {AW_TIME_W{1'b0}};
        mark_seq_q[chan] <= {AW_SEQ_W{1'b0}};
        mark_time_q[chan] <= {AW_TIME_W{1'b0}};
        claim_time_q[chan] <= {AW_TIME_W{1'b0}};
        park_time_q[chan] <= {AW_TIME_W{1'b0}};
        park_hold_q[chan] <= {HOLD_W{1'b0}};
        since_q[chan] <= {AW_TIME_W{1'b0}};
      end
    end else begin
      // requests taken by the engine
      if (adv_take) begin
        adv_req_q[adv_take_chan] <= 1'b0;
      end

      // engine update; entries the pops since the engine's read have used
      // are skipped
      if (upd_valid) begin
        head_valid_q[upd_chan] <= upd_head_valid;
        head_slot_q[upd_chan] <= upd_head_slot;
        pops_q[upd_chan] <= {1'b0, upd_lag};
        for (entry = 0; entry < N_FRONT; entry = entry + 1) begin
          fr_valid_q[upd_chan][entry] <= ap_valid[entry];
          fr_closing_q[upd_chan][entry] <= ap_closing[entry];
          fr_thr_q[upd_chan*N_FRONT+entry] <= ap_thr[entry];
          fr_after_valid_q[upd_chan][entry] <= ap_after_valid[entry];
          fr_after_time_q[upd_chan*N_FRONT+entry] <= ap_after_time[entry];
        end
        cur_valid_q[upd_chan] <= ap_cur_valid;
        cur_time_q[upd_chan]  <= ap_cur_time;
        if (upd_adv_again) begin
          adv_req_q[upd_chan] <= 1'b1;
        end
        if (upd_mark_clear) begin
          mark_set_q[upd_chan]  <= 1'b0;
          mark_loss_q[upd_chan] <= 1'b0;
        end
        if (upd_mark_hole) begin
          if (upd_mark_loss || (!mark_set_q[upd_chan] && upd_mark_unrec)) begin
            mark_set_q[upd_chan]  <= 1'b1;
            mark_loss_q[upd_chan] <= upd_mark_loss;
            mark_seq_q[upd_chan]  <= upd_mark_seq;
            mark_time_q[upd_chan] <= upd_mark_time;
          end else if (mark_set_q[upd_chan]) begin
            mark_seq_q[upd_chan] <= upd_mark_seq;
          end
        end
      end

      // claims
      if (cl_valid) begin
        if (cl_open) begin
          claim_set_q[cl_chan]  <= 1'b1;
          claim_time_q[cl_chan] <= cl_time;
        end
        if (!cl_open) begin
          claim_set_q[cl_chan] <= 1'b0;
        end
      end

      // decision
      if (b_valid) begin
        if (b_commit) begin
          commit_seq_q[b_chan] <= b_seq;
          if (pop || stale) begin
            adv_req_q[b_chan] <= 1'b1;
          end
        end
        if (!stale) begin
          open_q[b_chan] <= open_next;
          since_q[b_chan] <= since_next;
          park_older_q[b_chan] <= park_older_next;
        end
        // the next head entry moves up; the engine refills the one after it
        if (pop) begin
          pops_q[b_chan] <= (eng_now ? {1'b0, upd_lag} : pops_q[b_chan]) + 3'd1;
          pop_epoch_q[b_chan] <= pop_epoch_q[b_chan] + 2'd1;
          cur_valid_q[b_chan] <= b_after_valid;
          cur_time_q[b_chan] <= b_after_time;
          for (entry = 0; entry < N_FRONT; entry = entry + 1) begin
            fr_valid_q[b_chan][entry] <= shift_valid[entry];
            fr_closing_q[b_chan][entry] <= shift_closing[entry];
            fr_thr_q[b_chan*N_FRONT+entry] <= shift_thr[entry];
            fr_after_valid_q[b_chan][entry] <= shift_after_valid[entry];
            fr_after_time_q[b_chan*N_FRONT+entry] <= shift_after_time[entry];
          end
        end
        if (mark_clear) begin
          mark_set_q[b_chan]  <= 1'b0;
          mark_loss_q[b_chan] <= 1'b0;
        end
      end

      // set-aside state: a clear takes effect once its hold has run out, and
      // an open voids a clear still holding. A new set-aside time counts as
      // the later one until a refresh has compared it, which errs only while
      // that time is younger than any threshold.
      for (chan = 0; chan < AW_N_CHAN; chan = chan + 1) begin
        if (park_hold_q[chan] == HOLD_LAST) begin
          park_set_q[chan]  <= 1'b0;
          park_hold_q[chan] <= {HOLD_W{1'b0}};
        end else if (park_hold_q[chan] != {HOLD_W{1'b0}}) begin
          park_hold_q[chan] <= park_hold_q[chan] - HOLD_LAST;
        end
      end
      if (pk_valid && pk_open) begin
        park_set_q[pk_chan]  <= 1'b1;
        park_hold_q[pk_chan] <= {HOLD_W{1'b0}};
        if (!park_set_q[pk_chan]) begin
          park_time_q[pk_chan]  <= pk_time;
          park_older_q[pk_chan] <= 1'b0;
        end
      end
      if (pk_valid && !pk_open) begin
        park_hold_q[pk_chan] <= HOLD_LOAD;
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < AW_N_CHAN; index = index + 1) begin : g_flat
      assign st_commit_seq[index*64+:64] = commit_seq_q[index];
      assign st_head_slot[index*5+:5] = head_slot_q[index];
      assign st_pop_epoch[index*2+:2] = pop_epoch_q[index];
      assign st_pops[index*3+:3] = pops_q[index];
      assign st_mark_seq[index*64+:64] = mark_seq_q[index];
      assign st_mark_time[index*64+:64] = mark_time_q[index];
      assign wd_since[index*64+:64] = (park_set_q[index] && (park_older_q[index] || !open_q[index])) ?
          park_time_q[index] : since_q[index];
    end
  endgenerate

  assign st_head_valid = head_valid_q;
  assign st_mark_set = mark_set_q;
  assign st_mark_loss = mark_loss_q;
  assign adv_req = adv_req_q;
  assign wd_open = open_q | park_set_q;

endmodule
