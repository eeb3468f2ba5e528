TESTS += top_smoke top_apb_regs top_order_gate top_gap_threshold top_order_rate top_order_rate_feed top_kills top_backpressure \
  top_reset_mid

# verilator stops at the first $error unless told otherwise
TOP_ARGS := +verilator+error+limit+1000

top_smoke_F := dv/top/top.f
top_smoke_TOP := tb_top
top_smoke_DUT := aw_ptr_top
top_smoke_SEEDS := 1 2 3
top_smoke_ARGS := +test=smoke +max_cycles=200000 $(TOP_ARGS)

top_apb_regs_F := dv/top/top.f
top_apb_regs_TOP := tb_top
top_apb_regs_DUT := aw_ptr_top
top_apb_regs_SEEDS := 1 2 3
top_apb_regs_ARGS := +test=apb_regs +max_cycles=200000 $(TOP_ARGS)

top_order_gate_F := dv/top/top.f
top_order_gate_TOP := tb_top
top_order_gate_DUT := aw_ptr_top
top_order_gate_SEEDS := 1 2 3
top_order_gate_ARGS := +test=order_gate +max_cycles=400000 $(TOP_ARGS)

top_gap_threshold_F := dv/top/top.f
top_gap_threshold_TOP := tb_top
top_gap_threshold_DUT := aw_ptr_top
top_gap_threshold_SEEDS := 1
top_gap_threshold_ARGS := +test=order_gate +gate_gaps +max_cycles=400000 $(TOP_ARGS)

top_order_rate_F := dv/top/top.f
top_order_rate_TOP := tb_top
top_order_rate_DUT := aw_ptr_top
top_order_rate_SEEDS := 1 2 3
top_order_rate_ARGS := +test=order_rate +max_cycles=400000 $(TOP_ARGS)
top_order_rate_TIMEOUT := 900

top_order_rate_feed_F := dv/top/top.f
top_order_rate_feed_TOP := tb_top
top_order_rate_feed_DUT := aw_ptr_top
top_order_rate_feed_SEEDS := 1
top_order_rate_feed_ARGS := +test=order_rate_feed +corpus=$(BUILD)/corpus +max_cycles=1500000 $(TOP_ARGS)
top_order_rate_feed_TIMEOUT := 1200

top_kills_F := dv/top/top.f
top_kills_TOP := tb_top
top_kills_DUT := aw_ptr_top
top_kills_SEEDS := 1 2 3
top_kills_ARGS := +test=kills +max_cycles=400000 $(TOP_ARGS)

top_backpressure_F := dv/top/top.f
top_backpressure_TOP := tb_top
top_backpressure_DUT := aw_ptr_top
top_backpressure_SEEDS := 1 2 3
top_backpressure_ARGS := +test=backpressure +max_cycles=400000 $(TOP_ARGS)

top_reset_mid_F := dv/top/top.f
top_reset_mid_TOP := tb_top
top_reset_mid_DUT := aw_ptr_top
top_reset_mid_SEEDS := 1 2 3
top_reset_mid_ARGS := +test=reset_mid +max_cycles=400000 $(TOP_ARGS)

TESTS += top_credit top_rate top_auto_kill top_pin_busy top_events top_stale top_recovery

top_credit_F := dv/top/top.f
top_credit_TOP := tb_top
top_credit_DUT := aw_ptr_top
top_credit_SEEDS := 1 2 3
top_credit_ARGS := +test=credit +max_cycles=400000 $(TOP_ARGS)

top_rate_F := dv/top/top.f
top_rate_TOP := tb_top
top_rate_DUT := aw_ptr_top
top_rate_SEEDS := 1 2 3
top_rate_ARGS := +test=rate +max_cycles=400000 $(TOP_ARGS)

top_auto_kill_F := dv/top/top.f
top_auto_kill_TOP := tb_top
top_auto_kill_DUT := aw_ptr_top
top_auto_kill_SEEDS := 1 2
top_auto_kill_ARGS := +test=auto_kill +max_cycles=400000 $(TOP_ARGS)

top_pin_busy_F := dv/top/top.f
top_pin_busy_TOP := tb_top
top_pin_busy_DUT := aw_ptr_top
top_pin_busy_SEEDS := 1 2
top_pin_busy_ARGS := +test=pin_busy +max_cycles=400000 $(TOP_ARGS)

top_events_F := dv/top/top.f
top_events_TOP := tb_top
top_events_DUT := aw_ptr_top
top_events_SEEDS := 1 2
top_events_ARGS := +test=events +max_cycles=600000 $(TOP_ARGS)

top_stale_F := dv/top/top.f
top_stale_TOP := tb_top
top_stale_DUT := aw_ptr_top
top_stale_SEEDS := 1 2
top_stale_ARGS := +test=stale +max_cycles=400000 $(TOP_ARGS)

top_recovery_F := dv/top/top.f
top_recovery_TOP := tb_top
top_recovery_DUT := aw_ptr_top
top_recovery_SEEDS := 1 2
top_recovery_ARGS := +test=recovery +max_cycles=600000 $(TOP_ARGS)

# feed tests; their corpora come from dv/top/feed/corpus.mk
TESTS += feed_arb_target feed_msgs feed_corrupt feed_forged feed_session feed_dr01
TESTS += feed_arb_joint feed_session_gap feed_watermark feed_forged_claim feed_retry_dead feed_gap_large \
  feed_gaps_nine feed_hostile feed_reset_merge feed_dr09 feed_dr11 feed_sr1 feed_sr2 feed_sr4 feed_below_e \
  feed_holes33 feed_window feed_ingress feed_same_edge feed_claim_replay

FEED_ARGS := +corpus=$(BUILD)/corpus $(TOP_ARGS)

feed_arb_target_F := dv/top/top.f
feed_arb_target_TOP := tb_top
feed_arb_target_DUT := aw_ptr_top
feed_arb_target_SEEDS := 1 2 3
feed_arb_target_ARGS := +test=feed_arb_target +max_cycles=400000 $(FEED_ARGS)

feed_msgs_F := dv/top/top.f
feed_msgs_TOP := tb_top
feed_msgs_DUT := aw_ptr_top
feed_msgs_SEEDS := 1 2 3
feed_msgs_ARGS := +test=feed_msgs +max_cycles=400000 $(FEED_ARGS)

feed_corrupt_F := dv/top/top.f
feed_corrupt_TOP := tb_top
feed_corrupt_DUT := aw_ptr_top
feed_corrupt_SEEDS := 1 2 3
feed_corrupt_ARGS := +test=feed_corrupt +max_cycles=400000 $(FEED_ARGS)

feed_forged_F := dv/top/top.f
feed_forged_TOP := tb_top
feed_forged_DUT := aw_ptr_top
feed_forged_SEEDS := 1 2 3
feed_forged_ARGS := +test=feed_forged +max_cycles=300000 $(FEED_ARGS)

feed_session_F := dv/top/top.f
feed_session_TOP := tb_top
feed_session_DUT := aw_ptr_top
feed_session_SEEDS := 1 2 3
feed_session_ARGS := +test=feed_session +max_cycles=300000 $(FEED_ARGS)

feed_dr01_F := dv/top/top.f
feed_dr01_TOP := tb_top
feed_dr01_DUT := aw_ptr_top
feed_dr01_SEEDS := 1 2 3
feed_dr01_ARGS := +test=feed_dr01 +max_cycles=400000 $(FEED_ARGS)

feed_arb_joint_F := dv/top/top.f
feed_arb_joint_TOP := tb_top
feed_arb_joint_DUT := aw_ptr_top
feed_arb_joint_SEEDS := 1 2 3
feed_arb_joint_ARGS := +test=feed_arb_joint +max_cycles=400000 $(FEED_ARGS)

feed_session_gap_F := dv/top/top.f
feed_session_gap_TOP := tb_top
feed_session_gap_DUT := aw_ptr_top
feed_session_gap_SEEDS := 1 2
feed_session_gap_ARGS := +test=feed_session_gap +max_cycles=400000 $(FEED_ARGS)

feed_watermark_F := dv/top/top.f
feed_watermark_TOP := tb_top
feed_watermark_DUT := aw_ptr_top
feed_watermark_SEEDS := 1 2
feed_watermark_ARGS := +test=feed_watermark +max_cycles=300000 $(FEED_ARGS)

feed_forged_claim_F := dv/top/top.f
feed_forged_claim_TOP := tb_top
feed_forged_claim_DUT := aw_ptr_top
feed_forged_claim_SEEDS := 1 2
feed_forged_claim_ARGS := +test=feed_forged_claim +max_cycles=400000 $(FEED_ARGS)

feed_retry_dead_F := dv/top/top.f
feed_retry_dead_TOP := tb_top
feed_retry_dead_DUT := aw_ptr_top
feed_retry_dead_SEEDS := 1 2
feed_retry_dead_ARGS := +test=feed_retry_dead +max_cycles=400000 $(FEED_ARGS)

feed_gap_large_F := dv/top/top.f
feed_gap_large_TOP := tb_top
feed_gap_large_DUT := aw_ptr_top
feed_gap_large_SEEDS := 1 2
feed_gap_large_ARGS := +test=feed_gap_large +max_cycles=300000 $(FEED_ARGS)

feed_gaps_nine_F := dv/top/top.f
feed_gaps_nine_TOP := tb_top
feed_gaps_nine_DUT := aw_ptr_top
feed_gaps_nine_SEEDS := 1 2
feed_gaps_nine_ARGS := +test=feed_gaps_nine +max_cycles=400000 $(FEED_ARGS)

feed_hostile_F := dv/top/top.f
feed_hostile_TOP := tb_top
feed_hostile_DUT := aw_ptr_top
feed_hostile_SEEDS := 1 2 3
feed_hostile_ARGS := +test=feed_hostile +max_cycles=400000 $(FEED_ARGS)

feed_reset_merge_F := dv/top/top.f
feed_reset_merge_TOP := tb_top
feed_reset_merge_DUT := aw_ptr_top
feed_reset_merge_SEEDS := 1 2
feed_reset_merge_ARGS := +test=feed_reset_merge +max_cycles=400000 $(FEED_ARGS)

feed_dr09_F := dv/top/top.f
feed_dr09_TOP := tb_top
feed_dr09_DUT := aw_ptr_top
feed_dr09_SEEDS := 1 2
feed_dr09_ARGS := +test=feed_dr09 +max_cycles=300000 $(FEED_ARGS)

feed_dr11_F := dv/top/top.f
feed_dr11_TOP := tb_top
feed_dr11_DUT := aw_ptr_top
feed_dr11_SEEDS := 1
feed_dr11_ARGS := +test=feed_dr11 +max_cycles=600000 $(FEED_ARGS)

feed_sr1_F := dv/top/top.f
feed_sr1_TOP := tb_top
feed_sr1_DUT := aw_ptr_top
feed_sr1_SEEDS := 1 2
feed_sr1_ARGS := +test=feed_sr1 +max_cycles=400000 $(FEED_ARGS)

feed_sr2_F := dv/top/top.f
feed_sr2_TOP := tb_top
feed_sr2_DUT := aw_ptr_top
feed_sr2_SEEDS := 1
feed_sr2_ARGS := +test=feed_sr2 +max_cycles=400000 $(FEED_ARGS)

feed_sr4_F := dv/top/top.f
feed_sr4_TOP := tb_top
feed_sr4_DUT := aw_ptr_top
feed_sr4_SEEDS := 1 2
feed_sr4_ARGS := +test=feed_sr4 +max_cycles=300000 $(FEED_ARGS)

feed_below_e_F := dv/top/top.f
feed_below_e_TOP := tb_top
feed_below_e_DUT := aw_ptr_top
feed_below_e_SEEDS := 1 2
feed_below_e_ARGS := +test=feed_below_e +max_cycles=300000 $(FEED_ARGS)

feed_holes33_F := dv/top/top.f
feed_holes33_TOP := tb_top
feed_holes33_DUT := aw_ptr_top
feed_holes33_SEEDS := 1 2
feed_holes33_ARGS := +test=feed_holes33 +max_cycles=300000 $(FEED_ARGS)

feed_window_F := dv/top/top.f
feed_window_TOP := tb_top
feed_window_DUT := aw_ptr_top
feed_window_SEEDS := 1 2
feed_window_ARGS := +test=feed_window +max_cycles=300000 $(FEED_ARGS)

feed_ingress_F := dv/top/top.f
feed_ingress_TOP := tb_top
feed_ingress_DUT := aw_ptr_top
feed_ingress_SEEDS := 1 2
feed_ingress_ARGS := +test=feed_ingress +max_cycles=300000 $(FEED_ARGS)

feed_same_edge_F := dv/top/top.f
feed_same_edge_TOP := tb_top
feed_same_edge_DUT := aw_ptr_top
feed_same_edge_SEEDS := 1 2
feed_same_edge_ARGS := +test=feed_same_edge +max_cycles=300000 $(FEED_ARGS)

feed_claim_replay_F := dv/top/top.f
feed_claim_replay_TOP := tb_top
feed_claim_replay_DUT := aw_ptr_top
feed_claim_replay_SEEDS := 1 2
feed_claim_replay_ARGS := +test=feed_claim_replay +max_cycles=400000 $(FEED_ARGS)

# intake under a walk, declaration by evidence
TESTS += feed_walk feed_vf1_joint feed_vf1_watermark feed_claim_kinds feed_sweep_owed feed_claim_lagging \
  feed_stall_free feed_claim_low

feed_walk_F := dv/top/top.f
feed_walk_TOP := tb_top
feed_walk_DUT := aw_ptr_top
feed_walk_SEEDS := 1 2
feed_walk_ARGS := +test=feed_walk +max_cycles=250000 $(FEED_ARGS)

feed_vf1_joint_F := dv/top/top.f
feed_vf1_joint_TOP := tb_top
feed_vf1_joint_DUT := aw_ptr_top
feed_vf1_joint_SEEDS := 1 2 3
feed_vf1_joint_ARGS := +test=feed_vf1_joint +max_cycles=250000 $(FEED_ARGS)

feed_vf1_watermark_F := dv/top/top.f
feed_vf1_watermark_TOP := tb_top
feed_vf1_watermark_DUT := aw_ptr_top
feed_vf1_watermark_SEEDS := 1 2
feed_vf1_watermark_ARGS := +test=feed_vf1_watermark +max_cycles=300000 $(FEED_ARGS)

feed_claim_kinds_F := dv/top/top.f
feed_claim_kinds_TOP := tb_top
feed_claim_kinds_DUT := aw_ptr_top
feed_claim_kinds_SEEDS := 1 2
feed_claim_kinds_ARGS := +test=feed_claim_kinds +max_cycles=300000 $(FEED_ARGS)

feed_claim_low_F := dv/top/top.f
feed_claim_low_TOP := tb_top
feed_claim_low_DUT := aw_ptr_top
feed_claim_low_SEEDS := 1 2
feed_claim_low_ARGS := +test=feed_claim_low +max_cycles=300000 $(FEED_ARGS)

feed_stall_free_F := dv/top/top.f
feed_stall_free_TOP := tb_top
feed_stall_free_DUT := aw_ptr_top
feed_stall_free_SEEDS := 1 2
feed_stall_free_ARGS := +test=feed_stall_free +max_cycles=250000 $(FEED_ARGS)

# a table of 128 instruments, so that two sweep passes fit in the backlog that the buffer can hold
feed_sweep_owed_F := dv/top/feed/top_128.f
feed_sweep_owed_TOP := tb_top
feed_sweep_owed_DUT := aw_ptr_top
feed_sweep_owed_SEEDS := 1
feed_sweep_owed_ARGS := +test=feed_sweep_owed +max_cycles=300000 $(FEED_ARGS)

# after the seeds above, because it makes each run depend on its corpus
include dv/top/feed/corpus.mk

# the feed corpus is built before any run that replays it
$(foreach seed,$(top_order_rate_feed_SEEDS),$(BUILD)/test/top_order_rate_feed/$(seed)/result \
  $(BUILD)/vtest/top_order_rate_feed/$(seed)/result): $(BUILD)/corpus/msgs.txt

TESTS += top_pin_states

top_pin_states_F := dv/top/top.f
top_pin_states_TOP := tb_top
top_pin_states_DUT := aw_ptr_top
top_pin_states_SEEDS := 1 2
top_pin_states_ARGS := +test=pin_states +max_cycles=400000 $(TOP_ARGS)

TESTS += top_reject_pairs top_reset_access

top_reject_pairs_F := dv/top/top.f
top_reject_pairs_TOP := tb_top
top_reject_pairs_DUT := aw_ptr_top
top_reject_pairs_SEEDS := 1 2
top_reject_pairs_ARGS := +test=reject_pairs +max_cycles=400000 $(TOP_ARGS)

top_reset_access_F := dv/top/top.f
top_reset_access_TOP := tb_top
top_reset_access_DUT := aw_ptr_top
top_reset_access_SEEDS := 1 2
top_reset_access_ARGS := +test=reset_access +max_cycles=600000 $(TOP_ARGS)
top_reset_access_TIMEOUT := 900

TESTS += top_quote_status

top_quote_status_F := dv/top/top.f
top_quote_status_TOP := tb_top
top_quote_status_DUT := aw_ptr_top
top_quote_status_SEEDS := 1 2
top_quote_status_ARGS := +test=quote_status +max_cycles=400000 $(TOP_ARGS)

TESTS += top_ptp_step

top_ptp_step_F := dv/top/top.f
top_ptp_step_TOP := tb_top
top_ptp_step_DUT := aw_ptr_top
top_ptp_step_SEEDS := 1 2
top_ptp_step_ARGS := +test=ptp_step +max_cycles=500000 $(TOP_ARGS)

feed_claim_lagging_F := dv/top/top.f
feed_claim_lagging_TOP := tb_top
feed_claim_lagging_DUT := aw_ptr_top
feed_claim_lagging_SEEDS := 1 2
feed_claim_lagging_ARGS := +test=feed_claim_lagging +max_cycles=300000 $(FEED_ARGS)

TESTS += top_claim_gap_large

top_claim_gap_large_F := dv/top/top.f
top_claim_gap_large_TOP := tb_top
top_claim_gap_large_DUT := aw_ptr_top
top_claim_gap_large_SEEDS := 1 2
top_claim_gap_large_ARGS := +test=claim_gap_large +max_cycles=400000 $(TOP_ARGS)

TESTS += top_claim_review

top_claim_review_F := dv/top/top.f
top_claim_review_TOP := tb_top
top_claim_review_DUT := aw_ptr_top
top_claim_review_SEEDS := 1 2
top_claim_review_ARGS := +test=claim_review +max_cycles=400000 $(TOP_ARGS)

TESTS += top_line_outcomes

top_line_outcomes_F := dv/top/top.f
top_line_outcomes_TOP := tb_top
top_line_outcomes_DUT := aw_ptr_top
top_line_outcomes_SEEDS := 1 2
top_line_outcomes_ARGS := +test=line_outcomes +max_cycles=200000 $(TOP_ARGS)

TESTS += top_no_cell

top_no_cell_F := dv/top/top.f
top_no_cell_TOP := tb_top
top_no_cell_DUT := aw_ptr_top
top_no_cell_SEEDS := 1 2
top_no_cell_ARGS := +test=no_cell +max_cycles=300000 $(TOP_ARGS)

TESTS += top_resync_popped

top_resync_popped_F := dv/top/top.f
top_resync_popped_TOP := tb_top
top_resync_popped_DUT := aw_ptr_top
top_resync_popped_SEEDS := 1 2
top_resync_popped_ARGS := +test=resync_popped +max_cycles=200000 $(TOP_ARGS)

# cover points: a hole beyond the watchdog records, and a hole that finds no gap slot at the gap timer
TESTS += top_cov_overflow top_cov_no_slot

top_cov_overflow_F := dv/top/top.f
top_cov_overflow_TOP := tb_top
top_cov_overflow_DUT := aw_ptr_top
top_cov_overflow_SEEDS := 1 2
top_cov_overflow_ARGS := +test=cov_overflow +max_cycles=200000 $(TOP_ARGS)

top_cov_no_slot_F := dv/top/top.f
top_cov_no_slot_TOP := tb_top
top_cov_no_slot_DUT := aw_ptr_top
top_cov_no_slot_SEEDS := 1 2
top_cov_no_slot_ARGS := +test=cov_no_slot +max_cycles=400000 $(TOP_ARGS)

# watchdog counting of set-aside descriptors, and the full set-aside store
TESTS += top_park_stale top_park_full

top_park_stale_F := dv/top/top.f
top_park_stale_TOP := tb_top
top_park_stale_DUT := aw_ptr_top
top_park_stale_SEEDS := 1 2
top_park_stale_ARGS := +test=park_stale +max_cycles=600000 $(TOP_ARGS)
top_park_stale_TIMEOUT := 900

top_park_full_F := dv/top/top.f
top_park_full_TOP := tb_top
top_park_full_DUT := aw_ptr_top
top_park_full_SEEDS := 1 2
top_park_full_ARGS := +test=park_full +max_cycles=300000 $(TOP_ARGS)

# a declaration by evidence just before and just after a freed gap slot counts
TESTS += top_slot_free

top_slot_free_F := dv/top/top.f
top_slot_free_TOP := tb_top
top_slot_free_DUT := aw_ptr_top
top_slot_free_SEEDS := 1 2
top_slot_free_ARGS := +test=slot_free +max_cycles=400000 $(TOP_ARGS)

# a pin kill's event and count while m_me holds back its mass-cancel
TESTS += top_pin_event_wait

top_pin_event_wait_F := dv/top/top.f
top_pin_event_wait_TOP := tb_top
top_pin_event_wait_DUT := aw_ptr_top
top_pin_event_wait_SEEDS := 1 2
top_pin_event_wait_ARGS := +test=pin_event_wait +max_cycles=200000 $(TOP_ARGS)

TESTS += top_pin_inst_evt_wait top_pin_inst_evt_rise

top_pin_inst_evt_wait_F := dv/top/top.f
top_pin_inst_evt_wait_TOP := tb_top
top_pin_inst_evt_wait_DUT := aw_ptr_top
top_pin_inst_evt_wait_SEEDS := 1 2
top_pin_inst_evt_wait_ARGS := +test=pin_inst_evt_wait +max_cycles=200000 $(TOP_ARGS)

top_pin_inst_evt_rise_F := dv/top/top.f
top_pin_inst_evt_rise_TOP := tb_top
top_pin_inst_evt_rise_DUT := aw_ptr_top
top_pin_inst_evt_rise_SEEDS := 1 2
top_pin_inst_evt_rise_ARGS := +test=pin_inst_evt_rise +max_cycles=200000 $(TOP_ARGS)

TESTS += top_kill_inst_events

top_kill_inst_events_F := dv/top/top.f
top_kill_inst_events_TOP := tb_top
top_kill_inst_events_DUT := aw_ptr_top
top_kill_inst_events_SEEDS := 1 2
top_kill_inst_events_ARGS := +test=kill_inst_events +max_cycles=200000 $(TOP_ARGS)

# a minimum-size frame tagged after its padding, and its neighbours in length
TESTS += top_rx_tagged_min

top_rx_tagged_min_F := dv/top/top.f
top_rx_tagged_min_TOP := tb_top
top_rx_tagged_min_DUT := aw_ptr_top
top_rx_tagged_min_SEEDS := 1 2
top_rx_tagged_min_ARGS := +test=rx_tagged_min +max_cycles=200000 $(TOP_ARGS)

# a session change that the leading line starts above lost packets, and one that a line delivers out of order
TESTS += top_claim_lead_lost top_claim_reorder

top_claim_lead_lost_F := dv/top/top.f
top_claim_lead_lost_TOP := tb_top
top_claim_lead_lost_DUT := aw_ptr_top
top_claim_lead_lost_SEEDS := 1 2
top_claim_lead_lost_ARGS := +test=claim_lead_lost +max_cycles=400000 $(TOP_ARGS)

top_claim_reorder_F := dv/top/top.f
top_claim_reorder_TOP := tb_top
top_claim_reorder_DUT := aw_ptr_top
top_claim_reorder_SEEDS := 1 2
top_claim_reorder_ARGS := +test=claim_reorder +max_cycles=400000 $(TOP_ARGS)

TESTS += top_claim_low_reorder top_claim_low_lost

top_claim_low_reorder_F := dv/top/top.f
top_claim_low_reorder_TOP := tb_top
top_claim_low_reorder_DUT := aw_ptr_top
top_claim_low_reorder_SEEDS := 1 2
top_claim_low_reorder_ARGS := +test=claim_low_reorder +max_cycles=400000 $(TOP_ARGS)

top_claim_low_lost_F := dv/top/top.f
top_claim_low_lost_TOP := tb_top
top_claim_low_lost_DUT := aw_ptr_top
top_claim_low_lost_SEEDS := 1 2
top_claim_low_lost_ARGS := +test=claim_low_lost +max_cycles=400000 $(TOP_ARGS)

TESTS += top_claim_high_lends top_claim_accept_reach

top_claim_high_lends_F := dv/top/top.f
top_claim_high_lends_TOP := tb_top
top_claim_high_lends_DUT := aw_ptr_top
top_claim_high_lends_SEEDS := 1 2
top_claim_high_lends_ARGS := +test=claim_high_lends +max_cycles=400000 $(TOP_ARGS)

top_claim_accept_reach_F := dv/top/top.f
top_claim_accept_reach_TOP := tb_top
top_claim_accept_reach_DUT := aw_ptr_top
top_claim_accept_reach_SEEDS := 1 2
top_claim_accept_reach_ARGS := +test=claim_accept_reach +max_cycles=400000 $(TOP_ARGS)

TESTS += top_claim_accept_min

top_claim_accept_min_F := dv/top/top.f
top_claim_accept_min_TOP := tb_top
top_claim_accept_min_DUT := aw_ptr_top
top_claim_accept_min_SEEDS := 1 2
top_claim_accept_min_ARGS := +test=claim_accept_min +max_cycles=400000 $(TOP_ARGS)

# a claim at the claimed sequence that lends its lowest packet, and a burst loss while the other line is down
TESTS += top_claim_same_low top_claim_down_loss

top_claim_same_low_F := dv/top/top.f
top_claim_same_low_TOP := tb_top
top_claim_same_low_DUT := aw_ptr_top
top_claim_same_low_SEEDS := 1 2
top_claim_same_low_ARGS := +test=claim_same_low +max_cycles=400000 $(TOP_ARGS)

top_claim_down_loss_F := dv/top/top.f
top_claim_down_loss_TOP := tb_top
top_claim_down_loss_DUT := aw_ptr_top
top_claim_down_loss_SEEDS := 1 2
top_claim_down_loss_ARGS := +test=claim_down_loss +max_cycles=200000 $(TOP_ARGS)

# contradicted claims that keep or lend their lowest packet
TESTS += top_claim_replaced_low top_claim_replaced_reach top_claim_accept_above

top_claim_replaced_low_F := dv/top/top.f
top_claim_replaced_low_TOP := tb_top
top_claim_replaced_low_DUT := aw_ptr_top
top_claim_replaced_low_SEEDS := 1 2
top_claim_replaced_low_ARGS := +test=claim_replaced_low +max_cycles=400000 $(TOP_ARGS)

top_claim_replaced_reach_F := dv/top/top.f
top_claim_replaced_reach_TOP := tb_top
top_claim_replaced_reach_DUT := aw_ptr_top
top_claim_replaced_reach_SEEDS := 1 2
top_claim_replaced_reach_ARGS := +test=claim_replaced_reach +max_cycles=400000 $(TOP_ARGS)

top_claim_accept_above_F := dv/top/top.f
top_claim_accept_above_TOP := tb_top
top_claim_accept_above_DUT := aw_ptr_top
top_claim_accept_above_SEEDS := 1 2
top_claim_accept_above_ARGS := +test=claim_accept_above +max_cycles=400000 $(TOP_ARGS)

# a forged contradicted claim older than the line timeout that hands nothing on
TESTS += top_claim_replaced_aged

top_claim_replaced_aged_F := dv/top/top.f
top_claim_replaced_aged_TOP := tb_top
top_claim_replaced_aged_DUT := aw_ptr_top
top_claim_replaced_aged_SEEDS := 1 2
top_claim_replaced_aged_ARGS := +test=claim_replaced_aged +max_cycles=400000 $(TOP_ARGS)

# a contradicted claim replaced between its lowest packet and the claim, which keeps that packet
TESTS += top_claim_replaced_below

top_claim_replaced_below_F := dv/top/top.f
top_claim_replaced_below_TOP := tb_top
top_claim_replaced_below_DUT := aw_ptr_top
top_claim_replaced_below_SEEDS := 1 2
top_claim_replaced_below_ARGS := +test=claim_replaced_below +max_cycles=400000 $(TOP_ARGS)
