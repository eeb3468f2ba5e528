# verilator stops at the first $error unless told otherwise
TOP_ARGS := +verilator+error+limit+1000
FEED_ARGS := +corpus=$(BUILD)/corpus $(TOP_ARGS)

# a test of the top on tb_top: $(call top_test,name,selector and plusargs,seeds,max_cycles[,timeout])
define top_test
TESTS += $(1)
$(1)_F := dv/top/top.f
$(1)_TOP := tb_top
$(1)_DUT := aw_ptr_top
$(1)_SEEDS := $(3)
$(1)_ARGS := +test=$(2) +max_cycles=$(4) $(TOP_ARGS)
$(if $(5),$(1)_TIMEOUT := $(5))
endef

# a feed test, selected by its own name: $(call feed_test,name,seeds,max_cycles)
define feed_test
TESTS += $(1)
$(1)_F := dv/top/top.f
$(1)_TOP := tb_top
$(1)_DUT := aw_ptr_top
$(1)_SEEDS := $(2)
$(1)_ARGS := +test=$(1) +max_cycles=$(3) $(FEED_ARGS)
endef

$(eval $(call top_test,top_smoke,smoke,1 2 3,200000))
$(eval $(call top_test,top_apb_regs,apb_regs,1 2 3,200000))
$(eval $(call top_test,top_order_gate,order_gate,1 2 3,400000))
$(eval $(call top_test,top_gap_threshold,order_gate +gate_gaps,1,400000))
$(eval $(call top_test,top_order_rate,order_rate,1 2 3,400000,900))
$(eval $(call top_test,top_order_rate_feed,order_rate_feed +corpus=$(BUILD)/corpus,1,1500000,1200))
$(eval $(call top_test,top_kills,kills,1 2 3,400000))
$(eval $(call top_test,top_backpressure,backpressure,1 2 3,400000))
$(eval $(call top_test,top_reset_mid,reset_mid,1 2 3,400000))

$(eval $(call top_test,top_credit,credit,1 2 3,400000))
$(eval $(call top_test,top_rate,rate,1 2 3,400000))
$(eval $(call top_test,top_auto_kill,auto_kill,1 2,400000))
$(eval $(call top_test,top_pin_busy,pin_busy,1 2,400000))
$(eval $(call top_test,top_events,events,1 2,600000))
$(eval $(call top_test,top_stale,stale,1 2,400000))
$(eval $(call top_test,top_recovery,recovery,1 2,600000))

# feed tests; their corpora come from dv/top/feed/corpus.mk
$(eval $(call feed_test,feed_arb_target,1 2 3,400000))
$(eval $(call feed_test,feed_msgs,1 2 3,400000))
$(eval $(call feed_test,feed_corrupt,1 2 3,400000))
$(eval $(call feed_test,feed_forged,1 2 3,300000))
$(eval $(call feed_test,feed_session,1 2 3,300000))
$(eval $(call feed_test,feed_dr01,1 2 3,400000))
$(eval $(call feed_test,feed_arb_joint,1 2 3,400000))
$(eval $(call feed_test,feed_session_gap,1 2,400000))
$(eval $(call feed_test,feed_watermark,1 2,300000))
$(eval $(call feed_test,feed_forged_claim,1 2,400000))
$(eval $(call feed_test,feed_retry_dead,1 2,400000))
$(eval $(call feed_test,feed_gap_large,1 2,300000))
$(eval $(call feed_test,feed_gaps_nine,1 2,400000))
$(eval $(call feed_test,feed_hostile,1 2 3,400000))
$(eval $(call feed_test,feed_reset_merge,1 2,400000))
$(eval $(call feed_test,feed_dr09,1 2,300000))
$(eval $(call feed_test,feed_dr11,1,600000))
$(eval $(call feed_test,feed_sr1,1 2,400000))
$(eval $(call feed_test,feed_sr2,1,400000))
$(eval $(call feed_test,feed_sr4,1 2,300000))
$(eval $(call feed_test,feed_below_e,1 2,300000))
$(eval $(call feed_test,feed_holes33,1 2,300000))
$(eval $(call feed_test,feed_window,1 2,300000))
$(eval $(call feed_test,feed_ingress,1 2,300000))
$(eval $(call feed_test,feed_same_edge,1 2,300000))
$(eval $(call feed_test,feed_claim_replay,1 2,400000))

# intake under a walk, declaration by evidence
$(eval $(call feed_test,feed_walk,1 2,250000))
$(eval $(call feed_test,feed_vf1_joint,1 2 3,250000))
$(eval $(call feed_test,feed_vf1_watermark,1 2,300000))
$(eval $(call feed_test,feed_claim_kinds,1 2,300000))
$(eval $(call feed_test,feed_sweep_owed,1,300000))
$(eval $(call feed_test,feed_claim_lagging,1 2,300000))
$(eval $(call feed_test,feed_stall_free,1 2,250000))
$(eval $(call feed_test,feed_claim_low,1 2,300000))

# a table of 128 instruments, so that two sweep passes fit in the backlog that the buffer can hold
feed_sweep_owed_F := dv/top/feed/top_128.f

# after the seeds above, because it makes each run depend on its corpus
include dv/top/feed/corpus.mk

# the feed corpus is built before any run that replays it
$(foreach seed,$(top_order_rate_feed_SEEDS),$(BUILD)/test/top_order_rate_feed/$(seed)/result \
  $(BUILD)/vtest/top_order_rate_feed/$(seed)/result): $(BUILD)/corpus/msgs.txt

$(eval $(call top_test,top_pin_states,pin_states,1 2,400000))
$(eval $(call top_test,top_reject_pairs,reject_pairs,1 2,400000))
$(eval $(call top_test,top_reset_access,reset_access,1 2,600000,900))
$(eval $(call top_test,top_quote_status,quote_status,1 2,400000))
$(eval $(call top_test,top_ptp_step,ptp_step,1 2,500000))
$(eval $(call top_test,top_claim_gap_large,claim_gap_large,1 2,400000))
$(eval $(call top_test,top_claim_review,claim_review,1 2,400000))
$(eval $(call top_test,top_line_outcomes,line_outcomes,1 2,200000))
$(eval $(call top_test,top_no_cell,no_cell,1 2,300000))
$(eval $(call top_test,top_resync_popped,resync_popped,1 2,200000))

# cover points: a hole beyond the watchdog records, and a hole that finds no gap slot at the gap timer
$(eval $(call top_test,top_cov_overflow,cov_overflow,1 2,200000))
$(eval $(call top_test,top_cov_no_slot,cov_no_slot,1 2,400000))

# watchdog counting of set-aside descriptors, and the full set-aside store
$(eval $(call top_test,top_park_stale,park_stale,1 2,600000,900))
$(eval $(call top_test,top_park_full,park_full,1 2,300000))

# a declaration by evidence just before and just after a freed gap slot counts
$(eval $(call top_test,top_slot_free,slot_free,1 2,400000))

# a pin kill's event and count while m_me holds back its mass-cancel
$(eval $(call top_test,top_pin_event_wait,pin_event_wait,1 2,200000))
$(eval $(call top_test,top_pin_inst_evt_wait,pin_inst_evt_wait,1 2,200000))
$(eval $(call top_test,top_pin_inst_evt_rise,pin_inst_evt_rise,1 2,200000))
$(eval $(call top_test,top_kill_inst_events,kill_inst_events,1 2,200000))

# a minimum-size frame tagged after its padding, and its neighbours in length
$(eval $(call top_test,top_rx_tagged_min,rx_tagged_min,1 2,200000))

# a session change that the leading line starts above lost packets, and one that a line delivers out of order
$(eval $(call top_test,top_claim_lead_lost,claim_lead_lost,1 2,400000))
$(eval $(call top_test,top_claim_reorder,claim_reorder,1 2,400000))
$(eval $(call top_test,top_claim_low_reorder,claim_low_reorder,1 2,400000))
$(eval $(call top_test,top_claim_low_lost,claim_low_lost,1 2,400000))
$(eval $(call top_test,top_claim_high_lends,claim_high_lends,1 2,400000))
$(eval $(call top_test,top_claim_accept_reach,claim_accept_reach,1 2,400000))
$(eval $(call top_test,top_claim_accept_min,claim_accept_min,1 2,400000))

# a claim at the claimed sequence that lends its lowest packet, and a burst loss while the other line is down
$(eval $(call top_test,top_claim_same_low,claim_same_low,1 2,400000))
$(eval $(call top_test,top_claim_down_loss,claim_down_loss,1 2,200000))

# instrument kill and rearm event stamps while instrument map updates queue: a KILL_CMD write swept over the
# pins' instrument latches, and sustained map traffic from every source with m_me ready and at random
$(eval $(call top_test,top_kill_inst_stamp_sweep,kill_inst_stamp_sweep,1 2,400000))
$(eval $(call top_test,top_kill_inst_stamp_load,kill_inst_stamp_load,1 2 3 4,400000))

# contradicted claims that keep or lend their lowest packet, one older than the line timeout that hands nothing
# on, and one replaced between its lowest packet and the claim
$(eval $(call top_test,top_claim_replaced_low,claim_replaced_low,1 2,400000))
$(eval $(call top_test,top_claim_replaced_reach,claim_replaced_reach,1 2,400000))
$(eval $(call top_test,top_claim_accept_above,claim_accept_above,1 2,400000))
$(eval $(call top_test,top_claim_replaced_aged,claim_replaced_aged,1 2,400000))
$(eval $(call top_test,top_claim_replaced_below,claim_replaced_below,1 2,400000))
