+incdir+rtl/include
+incdir+dv/unit/feed_seq
rtl/common/aw_fifo.v
rtl/common/aw_skid.v
rtl/common/aw_ram_1rw.v
rtl/common/aw_ram_1r1w.v
-f rtl/aw_ptr_models.f
rtl/feed/aw_feed_arb_in.v
rtl/feed/aw_feed_arb_hole.v
rtl/feed/aw_feed_arb_claim.v
rtl/feed/aw_feed_arb_out.v
rtl/feed/aw_feed_arb_park.v
rtl/feed/aw_feed_arb_act.v
rtl/feed/aw_feed_arb_judge.v
rtl/feed/aw_feed_arb_scan.v
rtl/feed/aw_feed_arb_walk.v
rtl/feed/aw_feed_arb_ops.v
rtl/feed/aw_feed_arb_line.v
rtl/feed/aw_feed_arb.v
rtl/feed/aw_gap_slots.v
rtl/feed/aw_gap_timer.v
rtl/feed/aw_gap_epoch.v
rtl/feed/aw_gap_rtx.v
rtl/feed/aw_gap_evt.v
rtl/feed/aw_gap_exec.v
rtl/feed/aw_gap_rec.v
rtl/feed/aw_feed_seq.v
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_feed_arb_chk.sv
dv/sva/aw_feed_arb_in_chk.sv
dv/sva/aw_feed_arb_hole_chk.sv
dv/sva/aw_feed_arb_judge_chk.sv
dv/sva/aw_feed_arb_claim_chk.sv
dv/sva/aw_feed_arb_walk_chk.sv
dv/sva/aw_feed_arb_park_chk.sv
dv/sva/aw_feed_seq_chk.sv
dv/sva/aw_feed_seq_binds.sv
dv/sva/aw_axis_chk.sv
dv/sva/aw_gap_rec_chk.sv
dv/sva/aw_gap_request_chk.sv
dv/sva/aw_gap_evt_chk.sv
dv/sva/aw_gap_epoch_chk.sv
dv/sva/aw_gap_binds.sv
dv/sva/aw_gap_slots_chk.sv
dv/sva/aw_gap_slots_binds.sv
dv/unit/feed_seq/tb_feed_seq.sv
