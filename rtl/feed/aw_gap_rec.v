module aw_gap_rec #(
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_retry_timer,
    input wire [47:0] cfg_rtx_dst_mac,
    input wire [47:0] cfg_rtx_src_mac,
    input wire [31:0] cfg_rtx_src_ip,
    input wire [31:0] cfg_rtx_dst_ip,
    input wire [15:0] cfg_rtx_src_port,
    input wire [15:0] cfg_rtx_dst_port,
    input wire arb_lop_valid,
    output wire rec_lop_ready,
    input wire [3:0] arb_lop_code,
    input wire [$clog2(BUF_CELLS)-1:0] arb_lop_pkt,
    input wire [4:0] arb_lop_chan,
    input wire [63:0] arb_lop_seq,
    input wire [1:0] arb_lop_line,
    input wire [63:0] arb_lop_time,
    input wire [31:0] arb_lop_sess,
    input wire [63:0] arb_lop_high,
    input wire [12:0] arb_lop_count,
    input wire [2:0] arb_lop_cause,
    input wire arb_hole_valid,
    input wire [2:0] arb_hole_code,
    input wire [4:0] arb_hole_chan,
    input wire [63:0] arb_hole_lo,
    input wire [63:0] arb_hole_hi,
    input wire [63:0] arb_hole_time,
    input wire [63:0] arb_hole_high,
    input wire [2:0] arb_line_down_pulse,
    input wire [2:0] arb_line_up_pulse,
    output wire seq_lop_valid,
    input wire pb_lop_ready,
    output wire [3:0] seq_lop_code,
    output wire [$clog2(BUF_CELLS)-1:0] seq_lop_pkt,
    output wire [4:0] seq_lop_chan,
    output wire [3:0] seq_lop_epoch,
    output wire [2:0] seq_lop_slot,
    input wire pb_watermark,
    input wire [4:0] pb_gap_idle,
    input wire pb_gap_opened,
    output wire [3:0] rec_gap_free,
    output wire rec_decl_taken,
    input wire tbl_sweep_pass,
    output wire [127:0] seq_chan_epoch,
    output wire [31:0] seq_rsy_pend,
    output wire seq_hole_valid,
    output wire [2:0] seq_hole_code,
    output wire [4:0] seq_hole_chan,
    output wire [63:0] seq_hole_lo,
    output wire [63:0] seq_hole_hi,
    output wire [63:0] seq_hole_time,
    output wire [63:0] seq_hole_high,
    output wire rec_ev_valid,
    output wire [2:0] rec_ev_code,
    output wire [1:0] rec_ev_line,
    output wire [4:0] rec_ev_chan,
    output wire [2:0] seq_evt_valid,
    output wire [23:0] seq_evt_code,
    output wire [95:0] seq_evt_data,
    output wire seq_rtx_sent,
    output wire [63:0] m_rtx_tdata,
    output wire [7:0] m_rtx_tkeep,
    output wire m_rtx_tlast,
    output wire m_rtx_tvalid,
    input wire m_rtx_tready
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer NC = AW_N_CHAN;
  localparam integer NG = AW_N_GAP;
  localparam integer CNT_W = AW_GAP_CNT_W;
  localparam integer OP_W = AW_LOP_W + CELL_W + AW_CHAN_W + AW_SEQ_W + AW_LINE_W + AW_TIME_W +
      AW_FSESS_W + AW_SEQ_W + CNT_W + AW_RSY_W;
  localparam [CNT_W-1:0] GAP_MAX = AW_GAP_MAX[CNT_W-1:0];
  localparam integer POP_IN_W = NG;
  localparam integer POP_OUT_W = 4;

  `include "aw_popcount.vh"

  integer k;

  // stage 1: the skid buffer's output register
  wire a_valid;
  wire a_move;
  wire [OP_W-1:0] a_data;
  wire [AW_LOP_W-1:0] code_s1;
  wire [CELL_W-1:0] pkt_s1;
  wire [AW_CHAN_W-1:0] chan_s1;
  wire [AW_SEQ_W-1:0] seq_s1;
  wire [AW_LINE_W-1:0] line_s1;
  wire [AW_TIME_W-1:0] time_s1;
  wire [AW_FSESS_W-1:0] sess_s1;
  wire [AW_SEQ_W-1:0] high_s1;
  wire [CNT_W-1:0] count_s1;
  wire [AW_RSY_W-1:0] cause_s1;

  // stage 2: the operation being executed
  reg b_valid_q;
  reg b_int_q;
  reg [AW_GAP_INT_W-1:0] b_kind_q;
  reg b_rsy_q;
  reg b_close_q;
  reg b_wm_q;
  reg [AW_GAP_W-1:0] b_slot_q;
  reg [AW_LOP_W-1:0] b_code_q;
  reg [CELL_W-1:0] b_pkt_q;
  reg [AW_CHAN_W-1:0] b_chan_q;
  reg [AW_SEQ_W-1:0] b_seq_q;
  reg [AW_LINE_W-1:0] b_line_q;
  reg [AW_TIME_W-1:0] b_time_q;
  reg [AW_FSESS_W-1:0] b_sess_q;
  reg [AW_SEQ_W-1:0] b_high_q;
  reg [CNT_W-1:0] b_count_q;
  reg [AW_RSY_W-1:0] b_cause_q;
  reg [NG-1:0] b_match_q;
  reg [NG-1:0] b_lo_eq_q;
  reg [NG-1:0] b_hi_eq_q;
  reg b_large_q;
  reg b_lo_max_q;
  reg [AW_SEQ_W-1:0] b_e_base_q;
  reg [CNT_W-1:0] b_e_add_q;

  // slot table
  wire [NG-1:0] slot_valid;
  wire [NG-1:0] key_match;
  wire [NG-1:0] key_lo_eq;
  wire [NG-1:0] key_hi_eq;
  wire [NG-1:0] scan_match;
  wire [NG-1:0] slot_oldest;
  wire [NG-1:0] slot_last;
  wire [NG-1:0] slot_retry_max;
  wire [NG-1:0] slot_write;
  wire [NG-1:0] slot_expired;
  wire [NG-1:0] slot_armed;
  wire [NG*AW_CHAN_W-1:0] slot_chan;
  wire [NG*AW_FSESS_W-1:0] slot_sess;
  wire [NG*AW_TIME_W-1:0] slot_deadline;
  wire [AW_TIME_W-1:0] deadline_now;

  // expected sequence per channel, kept as a base and a small addend
  reg [AW_SEQ_W-1:0] e_base_q[0:NC-1];
  reg [CNT_W-1:0] e_add_q[0:NC-1];

  // internal operation choice
  reg int_turn_q;
  wire [NG-1:0] retry_want;
  wire int_want;
  wire load_int;
  wire load_a;
  wire b_free;
  wire a_block;
  reg [AW_GAP_W-1:0] exp_idx;
  reg [AW_GAP_W-1:0] old_idx;
  reg [AW_GAP_W-1:0] free_idx;
  reg [AW_GAP_W-1:0] hit_idx;
  reg [AW_GAP_W-1:0] scan_idx;
  wire [NG-1:0] hit_vec;
  wire [NG-1:0] scan_vec;
  wire wm_busy_q;
  wire wm_want;

  // execution results
  wire b_done;
  wire to_rsy;
  wire [AW_RSY_W-1:0] to_rsy_cause;
  wire [AW_SEQ_W-1:0] to_rsy_base;
  wire [CNT_W-1:0] to_rsy_add;
  wire to_close;
  wire hole_push;
  wire [AW_HEV_W-1:0] hole_code;
  wire [AW_SEQ_W-1:0] hole_base;
  wire [CNT_W-1:0] hole_add;
  wire [AW_TIME_W-1:0] hole_time;
  wire [AW_SEQ_W-1:0] hole_high;
  wire rsy_push;
  wire gap_push;
  wire gap_closed;
  wire [AW_GAP_W-1:0] gap_slot;
  wire decl_taken;
  wire [4:0] lists_free;
  wire e_write;
  wire [AW_SEQ_W-1:0] e_base_in;
  wire [CNT_W-1:0] e_add_in;
  wire [NG-1:0] open_slot;
  wire [NG-1:0] fill_slot;
  wire [NG-1:0] clear_slot;
  wire [NG-1:0] retry_slot;

  wire req_take;
  wire [NG-1:0] slot_owed;
  wire [NG-1:0] owed_oldest;
  wire [NG-1:0] sent_slot;
  wire [NG-1:0] start_slot;
  wire rtx_start;
  reg [NG-1:0] frame_slot_q;
  wire [NG*AW_SEQ_W-1:0] req_first;
  wire [NG*CNT_W-1:0] req_count;
  reg [AW_GAP_W-1:0] owed_idx;
  wire hole_room;
  wire [AW_CHAN_W-1:0] b_slot_chan;
  wire [AW_CHAN_W-1:0] exp_chan;
  wire [AW_CHAN_W-1:0] old_chan;

  // operation intake
  aw_skid #(
      .WIDTH(OP_W)
  ) u_lop_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(arb_lop_valid),
      .in_ready(rec_lop_ready),
      .in_data({
        arb_lop_code,
        arb_lop_pkt,
        arb_lop_chan,
        arb_lop_seq,
        arb_lop_line,
        arb_lop_time,
        arb_lop_sess,
        arb_lop_high,
        arb_lop_count,
        arb_lop_cause
      }),
      .out_valid(a_valid),
      .out_ready(a_move),
      .out_data(a_data)
  );

  assign {code_s1, pkt_s1, chan_s1, seq_s1, line_s1, time_s1, sess_s1, high_s1, count_s1, cause_s1} = a_data;

  // slot table
  aw_gap_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .key_chan(chan_s1),
      .key_sess(sess_s1),
      .key_seq(seq_s1),
      .scan_chan(b_chan_q),
      .open_slot(open_slot),
      .open_chan(b_chan_q),
      .open_sess(b_sess_q),
      .open_first(b_seq_q),
      .open_first_lo_max(b_lo_max_q),
      .open_count(b_count_q),
      .open_due(b_time_q),
      .deadline_now(deadline_now),
      .fill_slot(fill_slot),
      .clear_slot(clear_slot),
      .retry_slot(retry_slot),
      .sent_slot(sent_slot),
      .start_slot(start_slot),
      .slot_valid(slot_valid),
      .slot_owed(slot_owed),
      .owed_oldest(owed_oldest),
      .key_match(key_match),
      .key_lo_eq(key_lo_eq),
      .key_hi_eq(key_hi_eq),
      .scan_match(scan_match),
      .slot_oldest(slot_oldest),
      .slot_last(slot_last),
      .slot_retry_max(slot_retry_max),
      .slot_write(slot_write),
      .slot_chan(slot_chan),
      .slot_sess(slot_sess),
      .slot_deadline(slot_deadline),
      .req_first(req_first),
      .req_count(req_count)
  );

  // a slot is not timed while it owes a request or its frame waits on m_rtx
  assign slot_armed = slot_valid & ~slot_owed & ~frame_slot_q;

  aw_gap_timer u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .ptp_time(ptp_time),
      .cfg_retry_timer(cfg_retry_timer),
      .slot_armed(slot_armed),
      .slot_write(slot_write),
      .slot_deadline(slot_deadline),
      .deadline_now(deadline_now),
      .slot_expired(slot_expired)
  );

  // slot picks
  assign hit_vec = b_match_q & b_lo_eq_q & b_hi_eq_q;
  assign scan_vec = scan_match;
  assign retry_want = slot_expired;

  always @(*) begin
    exp_idx  = {AW_GAP_W{1'b0}};
    old_idx  = {AW_GAP_W{1'b0}};
    free_idx = {AW_GAP_W{1'b0}};
    hit_idx  = {AW_GAP_W{1'b0}};
    scan_idx = {AW_GAP_W{1'b0}};
    owed_idx = {AW_GAP_W{1'b0}};
    for (k = NG - 1; k >= 0; k = k - 1) begin
      if (retry_want[k]) begin
        exp_idx = k[AW_GAP_W-1:0];
      end
      if (slot_oldest[k]) begin
        old_idx = k[AW_GAP_W-1:0];
      end
      if (!slot_valid[k]) begin
        free_idx = k[AW_GAP_W-1:0];
      end
      if (hit_vec[k]) begin
        hit_idx = k[AW_GAP_W-1:0];
      end
      if (scan_vec[k]) begin
        scan_idx = k[AW_GAP_W-1:0];
      end
      if (owed_oldest[k]) begin
        owed_idx = k[AW_GAP_W-1:0];
      end
    end
  end

  assign exp_chan = slot_chan[exp_idx*AW_CHAN_W+:AW_CHAN_W];
  assign old_chan = slot_chan[old_idx*AW_CHAN_W+:AW_CHAN_W];
  assign b_slot_chan = slot_chan[b_slot_q*AW_CHAN_W+:AW_CHAN_W];

  // stage 2 loading: an internal operation waits for at most one arbiter operation
  assign wm_want = pb_watermark && !wm_busy_q && (slot_valid != {NG{1'b0}});
  assign int_want = (retry_want != {NG{1'b0}}) || wm_want;
  assign b_free = !b_valid_q || b_done;
  assign a_block = (code_s1 == AW_LOP_FILL_CAND) &&
      ((open_slot | fill_slot | clear_slot) != {NG{1'b0}});
  assign load_int = b_free && int_want && (!a_valid || int_turn_q || a_block);
  assign load_a = b_free && a_valid && !load_int && !a_block;
  assign a_move = load_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_int_q <= 1'b0;
      b_rsy_q <= 1'b0;
      b_close_q <= 1'b0;
      b_wm_q <= 1'b0;
      int_turn_q <= 1'b0;
    end else begin
      if (load_int || load_a) begin
        b_valid_q <= 1'b1;
        b_int_q <= load_int;
        b_rsy_q <= 1'b0;
        b_close_q <= 1'b0;
        b_wm_q <= load_int && (retry_want == {NG{1'b0}});
      end else if (b_done) begin
        b_valid_q <= 1'b0;
        b_rsy_q <= 1'b0;
        b_close_q <= 1'b0;
        b_wm_q <= 1'b0;
      end else begin
        if (to_rsy) begin
          b_rsy_q <= 1'b1;
        end
        if (to_close) begin
          b_close_q <= 1'b1;
        end
      end

      if (load_int) begin
        int_turn_q <= 1'b0;
      end else if (load_a && int_want) begin
        int_turn_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load_a) begin
      b_code_q <= code_s1;
      b_pkt_q <= pkt_s1;
      b_chan_q <= chan_s1;
      b_seq_q <= seq_s1;
      b_line_q <= line_s1;
      b_time_q <= time_s1;
      b_sess_q <= sess_s1;
      b_high_q <= high_s1;
      b_count_q <= count_s1;
      b_cause_q <= cause_s1;
      b_match_q <= key_match;
      b_lo_eq_q <= key_lo_eq;
      b_hi_eq_q <= key_hi_eq;
      b_large_q <= (count_s1 > GAP_MAX);
      b_lo_max_q <= (seq_s1[31:0] == 32'hffff_ffff);
    end else if (load_int) begin
      if (retry_want != {NG{1'b0}}) begin
        b_kind_q <= slot_retry_max[exp_idx] ? AW_GAP_INT_RSY_RETRIES : AW_GAP_INT_RETRY;
        b_slot_q <= exp_idx;
        b_chan_q <= exp_chan;
      end else begin
        b_kind_q <= AW_GAP_INT_RSY_WATERMARK;
        b_slot_q <= old_idx;
        b_chan_q <= old_chan;
      end
      b_time_q <= ptp_time;
    end else if (to_close) begin
      b_slot_q <= hit_idx;
    end

    // a declaration carries its first request's due time, which is still
    // ahead, so the resync it turns into is stamped with the time it is made
    if (to_rsy) begin
      b_time_q   <= ptp_time;
      b_cause_q  <= to_rsy_cause;
      b_e_base_q <= to_rsy_base;
      b_e_add_q  <= to_rsy_add;
    end
  end

  // execution and list operations
  aw_gap_exec #(
      .BUF_CELLS(BUF_CELLS)
  ) u_exec (
      .clk(clk),
      .rst_n(rst_n),
      .b_valid_q(b_valid_q),
      .b_int_q(b_int_q),
      .b_kind_q(b_kind_q),
      .b_rsy_q(b_rsy_q),
      .b_close_q(b_close_q),
      .b_wm_q(b_wm_q),
      .b_slot_q(b_slot_q),
      .b_code_q(b_code_q),
      .b_pkt_q(b_pkt_q),
      .b_chan_q(b_chan_q),
      .b_seq_q(b_seq_q),
      .b_line_q(b_line_q),
      .b_time_q(b_time_q),
      .b_high_q(b_high_q),
      .b_count_q(b_count_q),
      .b_cause_q(b_cause_q),
      .b_large_q(b_large_q),
      .b_e_base_q(b_e_base_q),
      .b_e_add_q(b_e_add_q),
      .hit_vec(hit_vec),
      .hit_idx(hit_idx),
      .scan_vec(scan_vec),
      .scan_idx(scan_idx),
      .free_idx(free_idx),
      .slot_valid(slot_valid),
      .slot_expired(slot_expired),
      .slot_retry_max(slot_retry_max),
      .slot_last(slot_last),
      .b_slot_chan(b_slot_chan),
      .chan_epoch(seq_chan_epoch[b_chan_q*AW_EPOCH_W+:AW_EPOCH_W]),
      .chan_e_base(e_base_q[b_chan_q]),
      .chan_e_add(e_add_q[b_chan_q]),
      .hole_room(hole_room),
      .wm_start(load_int && (retry_want == {NG{1'b0}})),
      .b_done(b_done),
      .to_rsy(to_rsy),
      .to_rsy_cause(to_rsy_cause),
      .to_rsy_base(to_rsy_base),
      .to_rsy_add(to_rsy_add),
      .to_close(to_close),
      .open_slot(open_slot),
      .fill_slot(fill_slot),
      .clear_slot(clear_slot),
      .retry_slot(retry_slot),
      .e_write(e_write),
      .e_base_in(e_base_in),
      .e_add_in(e_add_in),
      .hole_push(hole_push),
      .hole_code(hole_code),
      .hole_base(hole_base),
      .hole_add(hole_add),
      .hole_time(hole_time),
      .hole_high(hole_high),
      .rsy_push(rsy_push),
      .gap_push(gap_push),
      .gap_closed(gap_closed),
      .gap_slot(gap_slot),
      .decl_taken(decl_taken),
      .lists_free(lists_free),
      .wm_busy_q(wm_busy_q),
      .seq_lop_valid(seq_lop_valid),
      .pb_lop_ready(pb_lop_ready),
      .seq_lop_code(seq_lop_code),
      .seq_lop_pkt(seq_lop_pkt),
      .seq_lop_chan(seq_lop_chan),
      .seq_lop_epoch(seq_lop_epoch),
      .seq_lop_slot(seq_lop_slot),
      .pb_gap_idle(pb_gap_idle),
      .pb_gap_opened(pb_gap_opened),
      .rec_ev_valid(rec_ev_valid),
      .rec_ev_code(rec_ev_code),
      .rec_ev_line(rec_ev_line),
      .rec_ev_chan(rec_ev_chan)
  );

  // free slots for the arbiter, counted two cycles after a slot or list is
  // taken. The taken declarations are delayed by as much, so that a
  // declaration is never counted both as pending and as holding no slot.
  reg  [3:0] slots_idle_q;
  reg  [4:0] lists_idle_q;
  reg  [3:0] gap_free_q;
  reg  [1:0] decl_taken_q;
  wire [3:0] slots_idle;

  assign slots_idle = popcount(~slot_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_idle_q <= 4'd0;
      lists_idle_q <= 5'd0;
      gap_free_q   <= 4'd0;
      decl_taken_q <= 2'd0;
    end else begin
      slots_idle_q <= slots_idle;
      lists_idle_q <= lists_free;
      gap_free_q   <= ({1'b0, slots_idle_q} < lists_idle_q) ? slots_idle_q : lists_idle_q[3:0];
      decl_taken_q <= {decl_taken_q[0], decl_taken};
    end
  end

  assign rec_gap_free   = gap_free_q;
  assign rec_decl_taken = decl_taken_q[1];

  // expected sequence per channel
  always @(posedge clk) begin
    if (e_write) begin
      e_base_q[b_chan_q] <= e_base_in;
      e_add_q[b_chan_q]  <= e_add_in;
    end
  end

  // channel epochs
  aw_gap_epoch u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .tbl_sweep_pass(tbl_sweep_pass),
      .adv_valid(rsy_push),
      .adv_chan(b_chan_q),
      .seq_chan_epoch(seq_chan_epoch),
      .seq_rsy_pend(seq_rsy_pend)
  );

  // requests: the oldest slot that owes one goes next
  assign sent_slot = owed_oldest & {NG{req_take}};

  // slot of the frame taken whose first beat has not yet left
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_slot_q <= {NG{1'b0}};
    end else begin
      frame_slot_q <= (sent_slot | (frame_slot_q & ~{NG{rtx_start}})) & ~clear_slot;
    end
  end

  assign start_slot = frame_slot_q & {NG{rtx_start}};

  aw_gap_rtx u_rtx (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_rtx_dst_mac(cfg_rtx_dst_mac),
      .cfg_rtx_src_mac(cfg_rtx_src_mac),
      .cfg_rtx_src_ip(cfg_rtx_src_ip),
      .cfg_rtx_dst_ip(cfg_rtx_dst_ip),
      .cfg_rtx_src_port(cfg_rtx_src_port),
      .cfg_rtx_dst_port(cfg_rtx_dst_port),
      .req_valid(slot_owed != {NG{1'b0}}),
      .req_take(req_take),
      .req_chan(slot_chan[owed_idx*AW_CHAN_W+:AW_CHAN_W]),
      .req_sess(slot_sess[owed_idx*AW_FSESS_W+:AW_FSESS_W]),
      .req_first(req_first[owed_idx*AW_SEQ_W+:AW_SEQ_W]),
      .req_count(req_count[owed_idx*CNT_W+:CNT_W]),
      .rtx_sent(seq_rtx_sent),
      .rtx_start(rtx_start),
      .m_rtx_tdata(m_rtx_tdata),
      .m_rtx_tkeep(m_rtx_tkeep),
      .m_rtx_tlast(m_rtx_tlast),
      .m_rtx_tvalid(m_rtx_tvalid),
      .m_rtx_tready(m_rtx_tready)
  );

  // events and the watchdog's hole stream
  aw_gap_evt u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .rsy_valid(rsy_push),
      .rsy_chan(b_chan_q),
      .rsy_cause(b_cause_q),
      .gap_valid(gap_push),
      .gap_closed(gap_closed),
      .gap_slot(gap_slot),
      .gap_chan(b_chan_q),
      .arb_line_down_pulse(arb_line_down_pulse),
      .arb_line_up_pulse(arb_line_up_pulse),
      .hole_valid(hole_push),
      .hole_room(hole_room),
      .hole_code(hole_code),
      .hole_chan(b_chan_q),
      .hole_base(hole_base),
      .hole_add(hole_add),
      .hole_time(hole_time),
      .hole_high(hole_high),
      .arb_hole_valid(arb_hole_valid),
      .arb_hole_code(arb_hole_code),
      .arb_hole_chan(arb_hole_chan),
      .arb_hole_lo(arb_hole_lo),
      .arb_hole_hi(arb_hole_hi),
      .arb_hole_time(arb_hole_time),
      .arb_hole_high(arb_hole_high),
      .seq_hole_valid(seq_hole_valid),
      .seq_hole_code(seq_hole_code),
      .seq_hole_chan(seq_hole_chan),
      .seq_hole_lo(seq_hole_lo),
      .seq_hole_hi(seq_hole_hi),
      .seq_hole_time(seq_hole_time),
      .seq_hole_high(seq_hole_high),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt_code(seq_evt_code),
      .seq_evt_data(seq_evt_data)
  );

endmodule
