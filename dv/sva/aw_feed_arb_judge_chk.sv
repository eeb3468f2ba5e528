module aw_feed_arb_judge_chk (
    input logic clk,
    input logic rst_n,
    input logic odd,
    input logic v_s2,
    input logic decl_s2,
    input logic synced_s2,
    input logic h_loading,
    input logic h_front_valid,
    input logic [10:0] front_lo_s2,
    input logic [63:0] s_s2,
    input logic [63:0] e_s2,
    input logic [63:0] hp_s2,
    input logic [10:0] r_s2,
    input logic [10:0] r_new,
    input logic upd_r,
    input logic head_take,
    input logic [2:0] act,
    input logic walk_s2,
    input logic owed_s2,
    input logic fill_cand_s2,
    input logic ring_we,
    input logic ring_gap,
    input logic [9:0] ring_slot,
    input logic evidence_s2,
    input logic slot_free_s2,
    input logic decl_made,
    input logic rec_decl_taken,
    input logic [5:0] decl_pend,
    input logic aged_s2,
    input logic op1_en,
    input logic [3:0] op1_code,
    input logic upd_hp,
    input logic freed,
    input logic [3:0] op1_code_out
);

  `include "aw_defs.vh"

  // the packet that accepted its own line's claim is never applied or held,
  // and leaves HP below it so that the next packet reveals it
  a_aged_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_s2 && !decl_s2 && aged_s2 && op1_en) |->
      ((op1_code != AW_LOP_APPLY) && (op1_code != AW_LOP_HOLD)));

  a_aged_hp_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_s2 && !decl_s2 && aged_s2 && head_take) |-> !upd_hp);

  // a descriptor freed for a full store leaves with the free code
  a_freed_code :
  assert property (@(posedge clk) disable iff (!rst_n) freed |-> (op1_code_out == AW_LOP_FREE_PKT));

  // slots are judged on odd cycles
  a_take_parity :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> odd);

  // the front record starts at E, and records exist exactly while E is below
  // the next sequence above the highest seen
  a_front_at_e :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_s2 && synced_s2 && !h_loading && h_front_valid) |-> (front_lo_s2 == e_s2[10:0]));

  a_front_iff_hole :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_s2 && synced_s2 && !h_loading) |-> (h_front_valid == (e_s2 != hp_s2)));

  a_hp_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_s2 && synced_s2) |-> ((hp_s2 - e_s2) <= 64'd1024));

  // a gap mark is written only while the walk is within a window of it, so
  // the positions left never wrap
  a_mark_near :
  assert property (@(posedge clk) disable iff (!rst_n) (act == 3'd3) |-> !r_s2[10]);

  // a ring write lands less than a window ahead of the walk's next read, so
  // it never replaces a slot the walk has still to read
  logic [63:0] ring_seq_s2;
  logic [63:0] ring_ahead_s2;

  assign ring_seq_s2   = ring_gap ? e_s2 : s_s2;
  assign ring_ahead_s2 = (ring_seq_s2 - e_s2) + {53'd0, r_s2};

  a_ring_write_near :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_we |-> ((ring_seq_s2[9:0] == ring_slot) && (ring_ahead_s2 < 64'd1024)))
  else
    $error(
        "aw_feed_arb_judge_chk: ring write of sequence %0h with E %0h and %0d positions left",
        ring_seq_s2,
        e_s2,
        r_s2
    );

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) upd_r |-> !$isunknown(r_new));

  a_walk_when_r :
  assert property (@(posedge clk) disable iff (!rst_n) (v_s2 && !walk_s2) |-> (r_s2 == 11'd0));

  // a declaration still in the ring belongs to a walk that will issue it,
  // and no fill candidate of its channel passes it
  a_owed_walk :
  assert property (@(posedge clk) disable iff (!rst_n) (v_s2 && owed_s2) |-> walk_s2);

  // one marked declaration per channel, since its request time is kept in a
  // single register until the walk issues it
  a_one_mark :
  assert property (@(posedge clk) disable iff (!rst_n) (act == 3'd3) |-> !owed_s2);

  // a hole declared while its channel has no walk queued or running leaves
  // in its own slot and is never marked, which sets the bound on its first
  // request
  a_mark_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((act == 3'd3) && !walk_s2) |->
      (op1_en && (op1_code == AW_LOP_GAP_DECLARE) && !ring_we && !owed_s2));

  a_fill_after_decl :
  assert property (@(posedge clk) disable iff (!rst_n) (head_take && fill_cand_s2) |-> !owed_s2);

  // declarations made and not yet taken by gap recovery: at most one marked
  // per channel, the ops queue and gap recovery's intake
  a_pend_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_decl_taken && !decl_made) |-> (decl_pend != 6'd0));

  a_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n) decl_pend <= 6'd52);

  // evidence declares only while the count leaves a gap slot for it
  a_evidence_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_s2 && !decl_s2 && evidence_s2) |-> slot_free_s2);

  a_evidence_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      (v_s2 && !decl_s2 && evidence_s2 && (act != 3'd0)) |-> (act == 3'd3));

  wire unused_chk;
  assign unused_chk = &{1'b0, decl_s2};

endmodule
