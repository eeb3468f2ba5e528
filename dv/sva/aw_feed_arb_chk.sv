module aw_feed_arb_chk #(
    parameter int BUF_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic odd,
    input logic [2:0] rx_desc_valid,
    input logic [2:0] in_ready,
    input logic ord_in_ready,
    input logic op_push,
    input logic op_in_ready,
    input logic [1:0] op_bank_push,
    input logic [1:0] op_bank_in_ready,
    input logic [3:0] op_bank_count_0,
    input logic [3:0] op_bank_count_1,
    input logic ev_s4,
    input logic look_s8,
    input logic ev_spill,
    input logic wq_trig,
    input logic wq_probe_hit,
    input logic wq_spill,
    input logic wq_push,
    input logic wq_in_ready,
    input logic acc_s2,
    input logic [2:0] verdict_s2,
    input logic check_s2,
    input logic [4:0] c_s2,
    input logic [63:0] s_s2,
    input logic v_s4,
    input logic check_s4,
    input logic [4:0] c_s4,
    input logic [63:0] s_s4,
    input logic [1:0] open_s2,
    input logic v_s2,
    input logic issue_s1,
    input logic [4:0] c_s1,
    input logic [31:0] sel_s1,
    input logic [2:0] flags_s2,
    input logic [2:0] flags_live_s2,
    input logic probe_s2,
    input logic v_s6,
    input logic probe_s6,
    input logic [4:0] c_s6,
    input logic [63:0] s_s6,
    input logic open_add,
    input logic open_end_s2,
    input logic v_s8,
    input logic wk_hit,
    input logic wk_miss_known,
    input logic [4:0] wk_chan,
    input logic [63:0] wk_hit_seq,
    input logic wk_r_dec,
    input logic wk_e_we,
    input logic [63:0] wk_e_value,
    input logic [63:0] ch_e_wk,
    input logic ring_en,
    input logic ring_we,
    input logic v_s3,
    input logic wk_ring_re,
    input logic meta_we_s4,
    input logic v_s5,
    input logic wk_meta_re,
    input logic [31:0] ch_sess_s2,
    input logic [63:0] ch_e_s2,
    input logic low_known_s2,
    input logic [10:0] low_ahead_s2,
    input logic above_h_s2,
    input logic [3:0] lop_code,
    input logic lop_valid,
    input logic lop_ready,
    input logic [4:0] lop_chan,
    input logic [63:0] lop_seq
);

  localparam logic [2:0] VERDICT_APPLY = 3'd0;
  localparam logic [2:0] LOP_APPLY = 3'd2;
  localparam logic [2:0] LOP_MOVE_HELD = 3'd3;

  // shadow of the last sequence sent to each apply queue
  logic [63:0] next_apply[32];
  logic started[32];
  logic [63:0] e_seen[32];
  logic [31:0] sess_seen[32];
  logic e_valid[32];

  // queues never overflow: receivers cannot be stalled
  a_in_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_desc_valid & ~in_ready) == 3'b000);
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) |rx_desc_valid |-> ord_in_ready);
  a_op_room :
  assert property (@(posedge clk) disable iff (!rst_n) op_push |-> op_in_ready);
  a_walk_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_in_ready);

  // one user per port per cycle
  a_intake_even :
  assert property (@(posedge clk) disable iff (!rst_n) acc_s2 |-> odd);
  a_walk_ring_odd :
  assert property (@(posedge clk) disable iff (!rst_n) wk_ring_re |-> (odd && !v_s3 && !v_s8));
  a_walk_op_even :
  assert property (@(posedge clk) disable iff (!rst_n) wk_hit |-> !odd);
  a_op_bank_room :
  assert property (@(posedge clk) disable iff (!rst_n) (op_bank_push & ~op_bank_in_ready) == 2'b00);
  a_op_bank_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_bank_count_0 <= op_bank_count_1 + 4'd1) && (op_bank_count_1 <= op_bank_count_0 + 4'd1));

  // an s4 event or walk trigger put off by an s8 one goes out in a free cycle
  a_ev_spill_free :
  assert property (@(posedge clk) disable iff (!rst_n) ev_spill |-> !(ev_s4 || look_s8));
  a_wq_spill_free :
  assert property (@(posedge clk) disable iff (!rst_n) wq_spill |-> !(wq_trig || wq_probe_hit));
  a_meta_read_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(v_s5 && wk_meta_re));

  // open lookups of a channel never exceed the count, and a check never
  // overlaps the one just before it on the same sequence
  a_open_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_add |-> ((open_s2 != 2'd3) || open_end_s2));
  a_check_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_s2 && check_s2 && v_s4 && check_s4 && (c_s4 == c_s2)) |-> (s_s4 != s_s2));

  // the one-hot channel select at s1 names the head's channel
  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) issue_s1 |-> (sel_s1 == (32'd1 << c_s1)));

  // walk, exact and open flags taken at s1 are those of the channel at s2
  a_flags_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) v_s2 |-> (flags_s2 == flags_live_s2));

  // a probe of S+1 never starts while a check of S+1 that has not yet
  // written the ring is open
  a_probe_after_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_s2 && probe_s2) |->
      !((v_s4 && check_s4 && (c_s4 == c_s2) && (s_s4 == s_s2 + 64'd1)) ||
        (v_s6 && !probe_s6 && (c_s6 == c_s2) && (s_s6 == s_s2 + 64'd1))));

  // a known advance position is always held
  a_known_hit :
  assert property (@(posedge clk) disable iff (!rst_n) !wk_miss_known);

  // intake APPLY only at E
  a_apply_at_e :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_s2 && !check_s2 && (verdict_s2 == VERDICT_APPLY)) |-> (s_s2 == ch_e_s2));

  // a known lowest held sequence lies above E in the window when an APPLY
  // has held successors
  a_low_above_e :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_s2 && !check_s2 && (verdict_s2 == VERDICT_APPLY) && !above_h_s2 && low_known_s2) |->
      ((low_ahead_s2 != 11'd0) && !low_ahead_s2[10]));

  // an unknown-phase advance step sits exactly at E
  a_walk_at_e :
  assert property (@(posedge clk) disable iff (!rst_n) wk_e_we |-> (wk_e_value == ch_e_wk + 64'd1));

  // the step lands in the advancing channel's own E
  a_walk_e_written :
  assert property (@(posedge clk) disable iff (!rst_n) wk_e_we |=> (ch_e_wk == $past(wk_e_value)));

  // list op handshake
  a_lop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lop_valid && !lop_ready) |=> (lop_valid && $stable(
      {lop_code, lop_chan, lop_seq}
  )));

  // apply queue order per channel, and E only increases within a session
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 32; c++) begin
        started[c] = 1'b0;
        e_valid[c] = 1'b0;
      end
    end else begin
      if (lop_valid && lop_ready && ((lop_code == LOP_APPLY) || (lop_code == LOP_MOVE_HELD))) begin
        if (started[lop_chan]) begin
          a_apply_order :
          assert (lop_seq == next_apply[lop_chan])
          else
            $error(
                "aw_feed_arb_chk: channel %0d applied %0d, expected %0d",
                lop_chan,
                lop_seq,
                next_apply[lop_chan]
            );
        end
        started[lop_chan] = 1'b1;
        next_apply[lop_chan] = lop_seq + 64'd1;
      end
      if (acc_s2) begin
        if (e_valid[c_s2] && (sess_seen[c_s2] == ch_sess_s2)) begin
          a_e_monotonic :
          assert (ch_e_s2 >= e_seen[c_s2])
          else $error("aw_feed_arb_chk: channel %0d E went back to %0d", c_s2, ch_e_s2);
        end
        e_valid[c_s2] = 1'b1;
        e_seen[c_s2] = ch_e_s2;
        sess_seen[c_s2] = ch_sess_s2;
      end
    end
  end

  // the advance engine only moves sequences in order from where it started
  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wk_hit && wk_r_dec) |-> (wk_hit_seq < ch_e_wk));

  wire unused_ok = &{1'b0, init_done, ring_en, ring_we, meta_we_s4, v_s4, check_s4, v_s8};

endmodule
