module aw_feed_arb_park_chk #(
    parameter int DEPTH = 1024,
    parameter int OPEN_WAIT = 64
) (
    input logic clk,
    input logic rst_n,
    input logic odd,
    input logic append,
    input logic divert,
    input logic pop,
    input logic [$clog2(DEPTH):0] fill_q,
    input logic [$clog2(DEPTH)-1:0] wr_ptr_q,
    input logic [$clog2(DEPTH)-1:0] rd_ptr_q,
    input logic [10:0] count_flat[32],
    input logic [31:0] blocked_q,
    input logic [31:0] in_chan_sel,
    input logic [31:0] chan_sel_s2,
    input logic in_div,
    input logic in_twin,
    input logic head_issue,
    input logic use_in,
    input logic use_rep,
    input logic head_drop,
    input logic [31:0] head_chan_sel,
    input logic [63:0] head_seq,
    input logic [63:0] in_seq,
    input logic [31:0] div_mask,
    input logic slot_park,
    input logic v_s2,
    input logic decl_s2,
    input logic walk_s2,
    input logic owed_s2,
    input logic mark_far_s2,
    input logic far_s2,
    input logic jumpish_s2,
    input logic c_accept,
    input logic below_cur_s2,
    input logic c_below_fire,
    input logic holes_s2,
    input logic other_decl_s2,
    input logic ring_far_s2,
    input logic fill_cand_s2,
    input logic open_push,
    input logic open_room,
    input logic [31:0] reopen,
    input logic [31:0] shown_q,
    input logic [31:0] clear_pend_q,
    input logic rec_valid_q,
    input logic rec_open_q,
    input logic rec_take,
    input logic judge_hole_valid,
    input logic [2:0] judge_hole_code
);

  `include "aw_defs.vh"

  localparam int AW = $clog2(DEPTH);

  // store handshake
  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> (fill_q < DEPTH));

  a_pop_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (fill_q != 0));

  a_divert_even :
  assert property (@(posedge clk) disable iff (!rst_n) divert |-> !odd);

  a_pop_odd :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> odd);

  // the per-channel counts add up to the fill
  logic [15:0] count_sum;
  always_comb begin
    count_sum = '0;
    for (int c = 0; c < 32; c++) count_sum += 16'(count_flat[c]);
  end

  a_fill_sum :
  assert property (@(posedge clk) disable iff (!rst_n) count_sum == 16'(fill_q));

  // no slot for a blocked channel's replay, and no intake descriptor passes a
  // deferred one of its channel
  a_replay_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_issue && use_rep) |-> ((head_chan_sel & blocked_q) == 32'd0));

  // a feed A entry with its twin flag always leaves room for the twin
  a_twin_room :
  assert property (@(posedge clk) disable iff (!rst_n) (append && in_twin) |-> (fill_q < DEPTH - 1));

  a_intake_undiverted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_issue && use_in && !head_drop) |-> !in_div);

  // every channel's entries leave in the order they entered, and the replay
  // popped is exactly the entry at the read pointer
  logic [15:0] serial_in[32];
  logic [15:0] serial_out[32];
  logic [15:0] tag[DEPTH];
  logic [63:0] tag_seq[DEPTH];
  logic [63:0] replay_seq_s2;
  logic order_ok;
  logic entry_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 32; c++) begin
        serial_in[c]  <= '0;
        serial_out[c] <= '0;
      end
      order_ok <= 1'b1;
      entry_ok <= 1'b1;
    end else begin
      order_ok <= 1'b1;
      entry_ok <= 1'b1;
      if (head_issue && use_rep) replay_seq_s2 <= head_seq;
      if (append) begin
        for (int c = 0; c < 32; c++) begin
          if (in_chan_sel[c]) begin
            tag[wr_ptr_q] <= serial_in[c];
            serial_in[c]  <= serial_in[c] + 16'd1;
          end
        end
        tag_seq[wr_ptr_q] <= in_seq;
      end
      if (pop) begin
        for (int c = 0; c < 32; c++) begin
          if (chan_sel_s2[c]) begin
            order_ok <= (tag[rd_ptr_q] == serial_out[c]);
            serial_out[c] <= serial_out[c] + 16'd1;
          end
        end
        entry_ok <= (tag_seq[rd_ptr_q] == replay_seq_s2);
      end
    end
  end

  a_park_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_park_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entry_ok);

  // A descriptor is set aside only for a wait of its own channel: a resync
  // or a claim range while its walk runs, a second declaration while one is
  // marked or 1,024 positions are left, a ring write a window or more ahead
  // of the walk, or a fill candidate behind a marked declaration. An intake
  // head goes to the store without a slot only while its channel waits or
  // has entries there.
  logic park_reason;
  assign park_reason = (walk_s2 && (far_s2 || (jumpish_s2 && c_accept) ||
      (below_cur_s2 && c_below_fire) || holes_s2)) || (other_decl_s2 && (mark_far_s2 || owed_s2)) ||
      ring_far_s2 || (fill_cand_s2 && owed_s2);

  a_park_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_s2 && !decl_s2 && slot_park) |-> park_reason);

  a_divert_reason :
  assert property (@(posedge clk) disable iff (!rst_n) divert |-> ((in_chan_sel & div_mask) != 32'd0));

  // set-aside records: one queued open per channel at most, so the queue
  // never refuses one, and the judge's events never carry the new codes
  a_append_pop_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(append && pop));

  a_open_room :
  assert property (@(posedge clk) disable iff (!rst_n) open_push |-> open_room);

  a_open_once :
  assert property (@(posedge clk) disable iff (!rst_n) open_push |-> ((in_chan_sel & shown_q) == 32'd0 ||
      (rec_take && !rec_open_q)));

  a_reopen_shown :
  assert property (@(posedge clk) disable iff (!rst_n) (reopen & ~shown_q) == 32'd0);

  a_clear_shown :
  assert property (@(posedge clk) disable iff (!rst_n) (clear_pend_q & ~shown_q) == 32'd0);

  a_judge_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      judge_hole_valid |-> (judge_hole_code < AW_HEV_PARK_OPEN));

  a_open_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rec_valid_q && rec_open_q
  ) |-> ##[0:OPEN_WAIT] rec_take);

  wire unused_chk;
  assign unused_chk = &{1'b0, AW};

endmodule
