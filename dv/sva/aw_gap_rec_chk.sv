module aw_gap_rec_chk (
    input logic clk,
    input logic rst_n,
    input logic arb_lop_valid,
    input logic rec_lop_ready,
    input logic [3:0] arb_lop_code,
    input logic [12:0] arb_lop_count,
    input logic b_fill,
    input logic [7:0] hit_vec,
    input logic [7:0] slot_valid,
    input logic [7:0] open_slot,
    input logic [7:0] fill_slot,
    input logic [7:0] clear_slot,
    input logic out_push,
    input logic out_ready,
    input logic [7:0] slot_owed,
    input logic [7:0] slot_first,
    input logic [7:0] sent_slot,
    input logic [7:0] retry_slot,
    input logic [7:0] slot_expired,
    input logic [7:0] frame_slot,
    input logic [7:0] start_slot,
    input logic hole_push,
    input logic hole_room,
    input logic ev_push,
    input logic seq_lop_valid,
    input logic pb_lop_ready,
    input logic [3:0] seq_lop_code,
    input logic [2:0] seq_evt_valid,
    input logic m_rtx_tvalid,
    input logic m_rtx_tready,
    input logic m_rtx_tlast,
    input logic [7:0] m_rtx_tkeep,
    input logic seq_rtx_sent,
    input logic [3:0] rec_gap_free,
    input logic decl_taken,
    input logic rec_decl_taken
);

  `include "aw_defs.vh"

  int rtx_beat;

  // operations from the arbiter
  a_lop_code_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_lop_valid |-> (arb_lop_code <= AW_LOP_RESYNC) && (arb_lop_code != AW_LOP_FREE_APPLY) &&
      (arb_lop_code != AW_LOP_GAP_APPEND) && (arb_lop_code != AW_LOP_FREE_GAP) &&
      (arb_lop_code != AW_LOP_GAP_OPEN) && (arb_lop_code != AW_LOP_GAP_DONE));

  a_declare_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_lop_valid && (arb_lop_code == AW_LOP_GAP_DECLARE)) |->
      (arb_lop_count != 13'd0) && (arb_lop_count <= 13'(AW_GAP_MAX + 1)));

  a_lop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_lop_valid && !rec_lop_ready) |=> arb_lop_valid);

  // the free count the arbiter sees lags the slot table by two cycles, so it
  // never exceeds the slots idle now plus those opened in the last two
  // cycles, and each declaration taken reaches the arbiter exactly two cycles
  // later, when its slot has left the count
  a_free_conservative :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_gap_free <= (4'($countones(~slot_valid)) + 4'($countones($past(open_slot))) +
      4'($countones($past(open_slot, 2))))));

  a_taken_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rec_decl_taken == $past(decl_taken, 2));

  // slot table
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) b_fill |-> $onehot0(hit_vec));

  a_hit_open :
  assert property (@(posedge clk) disable iff (!rst_n) b_fill |-> ((hit_vec & ~slot_valid) == '0));

  a_open_free :
  assert property (@(posedge clk) disable iff (!rst_n) (open_slot & slot_valid) == '0);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      open_slot | fill_slot | clear_slot
  ));

  // queues never take a push they have no room for
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);

  // requests owed only by open slots, one taken at a time
  a_owed_open :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_owed & ~slot_valid) == '0);

  // a slot owes nothing until its first request falls due
  a_first_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_first & slot_owed) == '0);

  a_first_open :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_first & ~slot_valid) == '0);

  a_open_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_slot != '0) |=> ((slot_first & $past(open_slot)) == $past(open_slot)));

  // a retry falls due only after the request before it has left
  a_retry_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (retry_slot & (slot_owed | frame_slot)) == '0);

  a_expired_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_expired & (slot_owed | frame_slot)) == '0);

  a_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      frame_slot
  ) && ((frame_slot & slot_owed) == '0) && ((frame_slot & ~slot_valid) == '0));

  a_start_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (start_slot & ~frame_slot) == '0);

  a_one_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sent_slot
  ) && ((sent_slot & ~slot_owed) == '0));

  a_hole_room :
  assert property (@(posedge clk) disable iff (!rst_n) hole_push |-> hole_room);

  // list operations to the packet buffer
  a_out_code_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_lop_valid |-> (seq_lop_code <= AW_LOP_GAP_DONE));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_lop_valid && !pb_lop_ready) |=> seq_lop_valid);

  // request frames: 8 beats, the last with four bytes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_beat <= 0;
    end else if (m_rtx_tvalid && m_rtx_tready) begin
      a_rtx_last :
      assert (m_rtx_tlast == (rtx_beat == AW_RTX_BEATS - 1))
      else $error("aw_gap_rec_chk: tlast on beat %0d", rtx_beat);
      a_rtx_keep :
      assert (m_rtx_tkeep == (m_rtx_tlast ? AW_RTX_LAST_KEEP : 8'hff))
      else $error("aw_gap_rec_chk: tkeep %h on beat %0d", m_rtx_tkeep, rtx_beat);
      rtx_beat <= m_rtx_tlast ? 0 : rtx_beat + 1;
    end
  end

  a_rtx_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rtx_tvalid && m_rtx_tready && m_rtx_tlast) |=> seq_rtx_sent);

  a_rtx_sent_only :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rtx_sent |-> $past(
      m_rtx_tvalid && m_rtx_tready && m_rtx_tlast
  ));

  c_resync :
  cover property (@(posedge clk) disable iff (!rst_n) seq_evt_valid[0]);

  c_fill :
  cover property (@(posedge clk) disable iff (!rst_n) ev_push);

endmodule
