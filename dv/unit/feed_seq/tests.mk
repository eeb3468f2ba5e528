# feed sequencing: arbiter, hole records, claims, reorder ring, walk and list ops
FEED_SEQ_F := dv/unit/feed_seq/files.f
FEED_SEQ_DUT := aw_feed_seq aw_feed_arb aw_feed_arb_in aw_feed_arb_hole aw_feed_arb_claim aw_feed_arb_act aw_feed_arb_judge aw_feed_arb_out aw_feed_arb_park \
  aw_feed_arb_scan aw_feed_arb_walk aw_feed_arb_ops aw_feed_arb_line aw_gap_rec \
  aw_gap_slots aw_gap_timer aw_gap_epoch aw_gap_rtx aw_gap_evt aw_gap_exec \
  aw_fifo aw_skid aw_ram_1rw aw_ram_1r1w aw_fakeram_model aw_fakeregfile_model

define feed_seq_test
TESTS += feed_seq_$(1)
feed_seq_$(1)_F := $(FEED_SEQ_F)
feed_seq_$(1)_TOP := tb_feed_seq
feed_seq_$(1)_DUT := $(FEED_SEQ_DUT)
feed_seq_$(1)_SEEDS := $(2)
feed_seq_$(1)_ARGS := +TEST=$(or $(3),$(1))
endef

$(eval $(call feed_seq_test,inorder,1 2))
$(eval $(call feed_seq_test,dual_skew,1 2 3))
$(eval $(call feed_seq_test,dual_random,1 2 3 4))
$(eval $(call feed_seq_test,reorder,1 2 3))
$(eval $(call feed_seq_test,rate,1))
$(eval $(call feed_seq_test,special,1 2))
$(eval $(call feed_seq_test,reset_mid,1 2 3))
$(eval $(call feed_seq_test,reset_stale,1 2 3))
$(eval $(call feed_seq_test,silence,1))
$(eval $(call feed_seq_test,backpressure,1 2 3))
$(eval $(call feed_seq_test,starve,1 2 3))
$(eval $(call feed_seq_test,worst,1 2 3))
$(eval $(call feed_seq_test,same,1 2 3))
$(eval $(call feed_seq_test,apply_checks,1 2 3))
$(eval $(call feed_seq_test,probe,1 2 3))
$(eval $(call feed_seq_test,holes,1 2))
$(eval $(call feed_seq_test,declare_other,1 2))
$(eval $(call feed_seq_test,declare_ptp,1 2))
$(eval $(call feed_seq_test,claim_confirm,1 2))
$(eval $(call feed_seq_test,claim_succ,1 2))
$(eval $(call feed_seq_test,claim_timeout,1 2))
$(eval $(call feed_seq_test,forged,1 2))
$(eval $(call feed_seq_test,below_e,1 2))
$(eval $(call feed_seq_test,advance_meet,1 2 3))
$(eval $(call feed_seq_test,backpressure_long,1 2 3))
$(eval $(call feed_seq_test,chaos,1 2 3 4 5 6))

# the probe pattern with one more held packet between E and the highest sequence seen
TESTS += feed_seq_probe_midhold
feed_seq_probe_midhold_F := $(FEED_SEQ_F)
feed_seq_probe_midhold_TOP := tb_feed_seq
feed_seq_probe_midhold_DUT := $(FEED_SEQ_DUT)
feed_seq_probe_midhold_SEEDS := 1 2 3
feed_seq_probe_midhold_ARGS := +TEST=probe +MIDHOLD=1

# several held packets between E and the highest sequence seen
TESTS += feed_seq_probe_multihold
feed_seq_probe_multihold_F := $(FEED_SEQ_F)
feed_seq_probe_multihold_TOP := tb_feed_seq
feed_seq_probe_multihold_DUT := $(FEED_SEQ_DUT)
feed_seq_probe_multihold_SEEDS := 1 2 3
feed_seq_probe_multihold_ARGS := +TEST=probe +MIDHOLD=2

# stalls of the list op port from short to longer than a gap timer
TESTS += feed_seq_backpressure_stall
feed_seq_backpressure_stall_F := $(FEED_SEQ_F)
feed_seq_backpressure_stall_TOP := tb_feed_seq
feed_seq_backpressure_stall_DUT := $(FEED_SEQ_DUT)
feed_seq_backpressure_stall_SEEDS := 1 2
feed_seq_backpressure_stall_ARGS := +TEST=backpressure_long +STALL=20000

# the mixed run with heavy loss (hole records run out) and with a list port ready a fifth of the time
TESTS += feed_seq_chaos_loss feed_seq_chaos_stall
feed_seq_chaos_loss_F := $(FEED_SEQ_F)
feed_seq_chaos_loss_TOP := tb_feed_seq
feed_seq_chaos_loss_DUT := $(FEED_SEQ_DUT)
feed_seq_chaos_loss_SEEDS := 1 2 3
feed_seq_chaos_loss_ARGS := +TEST=chaos +LOSS=30 +GAP=50000
feed_seq_chaos_stall_F := $(FEED_SEQ_F)
feed_seq_chaos_stall_TOP := tb_feed_seq
feed_seq_chaos_stall_DUT := $(FEED_SEQ_DUT)
feed_seq_chaos_stall_SEEDS := 1 2 3
feed_seq_chaos_stall_ARGS := +TEST=chaos +READY=20

# claims accepted far beyond their window, claims ageing through replays below
# E, a resync below E with hole records, and the last sequence
$(eval $(call feed_seq_test,claim_far,1 2))
$(eval $(call feed_seq_test,claim_dup,1 2))

# a forged packet far above an ageing session claim, past the line timeout
$(eval $(call feed_seq_test,claim_aged_forged,1 2))

# a forged jump of the old session beside the leading line's session claim
$(eval $(call feed_seq_test,claim_kinds,1 2))
$(eval $(call feed_seq_test,below_records,1 2))
$(eval $(call feed_seq_test,top_seq,1 2))

# a session change while the lines are skewed, with an old gap still open
$(eval $(call feed_seq_test,session_skew,1 2))

# both lines lose the same 500 packets of a full-rate channel, with and without
# the check that a gap filled before its due time costs no request
$(eval $(call feed_seq_test,both_lose,1 2))
TESTS += feed_seq_both_lose_no_request
feed_seq_both_lose_no_request_F := $(FEED_SEQ_F)
feed_seq_both_lose_no_request_TOP := tb_feed_seq
feed_seq_both_lose_no_request_DUT := $(FEED_SEQ_DUT)
feed_seq_both_lose_no_request_SEEDS := 1
feed_seq_both_lose_no_request_ARGS := +TEST=both_lose +NOREQ=1

# full rate on all three lines while one channel walks 1,023 positions and
# then resyncs, with a forged packet during the walk
$(eval $(call feed_seq_test,stall_free,1 2))

# the same with two channels walking back to back, the recovery line at full
# rate and no request allowed
$(eval $(call feed_seq_test,park_worst,1 2))

# live packets of a channel arrive while it advances over 1,023 held packets,
# and the first of them would write the ring a window ahead of the walk
$(eval $(call feed_seq_test,walk_ahead,1 2))

# one forged frame on the lagging line while the channel has ten holes open,
# next to a loss on both lines that must still get its gap slot
$(eval $(call feed_seq_test,forged_evidence,1 2))

# the same with the third forged frame below HP, above all ten holes: the
# holes may be declared only while gap slots are free, never into a resync
TESTS += feed_seq_forged_evidence_below
feed_seq_forged_evidence_below_F := $(FEED_SEQ_F)
feed_seq_forged_evidence_below_TOP := tb_feed_seq
feed_seq_forged_evidence_below_DUT := $(FEED_SEQ_DUT)
feed_seq_forged_evidence_below_SEEDS := 1
feed_seq_forged_evidence_below_ARGS := +TEST=forged_evidence +BELOW=1

# a jump and a session change whose first packets the claiming line lost, so
# the confirming packet lies below the claim
$(eval $(call feed_seq_test,claim_lower,1 2))

# a forged jump and a forged session claim on the lagging line, contradicted by
# that line's next genuine packet
$(eval $(call feed_seq_test,claim_lag,1 2))

# a forged packet of the new session below the claiming line's session claim
$(eval $(call feed_seq_test,claim_down,1 2))

# the forged packet on the other line, which confirms the claim with it
TESTS += feed_seq_claim_down_other
feed_seq_claim_down_other_F := $(FEED_SEQ_F)
feed_seq_claim_down_other_TOP := tb_feed_seq
feed_seq_claim_down_other_DUT := $(FEED_SEQ_DUT)
feed_seq_claim_down_other_SEEDS := 1
feed_seq_claim_down_other_ARGS := +TEST=claim_down +FORGE_B=1

# a cause 2 resync while the other line's session claim stands
$(eval $(call feed_seq_test,claim_resync,1 2))

# the same with a resync for lines below E
TESTS += feed_seq_claim_resync_low
feed_seq_claim_resync_low_F := $(FEED_SEQ_F)
feed_seq_claim_resync_low_TOP := tb_feed_seq
feed_seq_claim_resync_low_DUT := $(FEED_SEQ_DUT)
feed_seq_claim_resync_low_SEEDS := 1 2
feed_seq_claim_resync_low_ARGS := +TEST=claim_resync +RESYNC_LOW=1

# and with a resync for a 33rd hole record
TESTS += feed_seq_claim_resync_holes
feed_seq_claim_resync_holes_F := $(FEED_SEQ_F)
feed_seq_claim_resync_holes_TOP := tb_feed_seq
feed_seq_claim_resync_holes_DUT := $(FEED_SEQ_DUT)
feed_seq_claim_resync_holes_SEEDS := 1 2
feed_seq_claim_resync_holes_ARGS := +TEST=claim_resync +RESYNC_HOLES=1

# a session change next to a loss on both lines, confirmed on the line whose
# own lower claim sets the resync point
$(eval $(call feed_seq_test,claim_level_loss,1 2))

# the same with a jump of the old session in place of the change
TESTS += feed_seq_claim_level_jump
feed_seq_claim_level_jump_F := $(FEED_SEQ_F)
feed_seq_claim_level_jump_TOP := tb_feed_seq
feed_seq_claim_level_jump_DUT := $(FEED_SEQ_DUT)
feed_seq_claim_level_jump_SEEDS := 1 2
feed_seq_claim_level_jump_ARGS := +TEST=claim_level_loss +LEVEL_JUMP=1

# a forged packet below a session claim on a line that is level with E
$(eval $(call feed_seq_test,claim_level_forged,1 2))

# the watchdog's claim time when one line's claim is cleared and the other's
# stands
$(eval $(call feed_seq_test,claim_oldest,1 2))

# a forged packet below a claim inside the confirming line's run
$(eval $(call feed_seq_test,claim_run_low,1 2))

# a forged packet one below the confirming line's first genuine packet
$(eval $(call feed_seq_test,claim_run_start,1 2))

# a forged packet that makes a level claim ahead of its line's genuine packets
$(eval $(call feed_seq_test,claim_forged_level,1 2))

# a jump claim beside a later forged jump of its line
$(eval $(call feed_seq_test,claim_jump_keep,1 2))

# forged successors of aged claims: at the next sequence and a pair far below
$(eval $(call feed_seq_test,claim_aged_next,1 2))

# a wait decided in the cycle of the walk's last step, for a packet a window
# ahead and for an accepted jump claim, swept over the walk's end
$(eval $(call feed_seq_test,park_race,1 2))

# one waiting channel fills the deferred store with twins on A and B, and a
# feed A twin meets the store with one entry free
$(eval $(call feed_seq_test,park_full,1 2))

# set-aside records for the watchdog: a channel set aside behind its own walk,
# one behind another channel's walk, and the hole events of their replays
$(eval $(call feed_seq_test,park_records,1 2))

# review cases of the claim rules: reordering, a forged high claim, a third
# session, a late old packet, a forged first copy, a forged pair above an aged
# claim, a lost first packet on the leading line, a run longer than the old
# cap, a claim on a line that stops carrying its channel, and the first
# requests of gaps due on 8 channels at once
$(eval $(call feed_seq_test,claim_rv4_reorder,1 2))
$(eval $(call feed_seq_test,claim_rv4_forged_high,1 2))
$(eval $(call feed_seq_test,claim_rv4_third_sess,1 2))
$(eval $(call feed_seq_test,claim_rv4_late_old,1 2))
$(eval $(call feed_seq_test,claim_rv4_first_copy,1 2))
$(eval $(call feed_seq_test,claim_rv4_aged_pair,1 2))
$(eval $(call feed_seq_test,claim_rv4_lead_lost,1 2))
$(eval $(call feed_seq_test,claim_rv4_run_cap,1 2))
$(eval $(call feed_seq_test,claim_rv4_silent,1 2))
$(eval $(call feed_seq_test,claim_rv4_due,1 2))

# review cases of the changed claim rules: a forged lower packet next to a run,
# a forged copy inside a moved claim's run, a contradicted claim of another
# session, a contradicted jump claim that E has passed, and a contradicted
# forged claim of the next session
$(eval $(call feed_seq_test,claim_rv5_move_run,1 2))
$(eval $(call feed_seq_test,claim_rv5_move_copy,1 2))
$(eval $(call feed_seq_test,claim_rv5_quiet_block,1 2))
$(eval $(call feed_seq_test,claim_rv5_stale_jump,1 2))
$(eval $(call feed_seq_test,claim_rv5_predicted,1 2))

# the first request of a gap declared by ptp_time, swept over every phase of
# the scan
$(eval $(call feed_seq_test,declare_due,1 2))

# lowest packets of a claim
$(eval $(call feed_seq_test,claim_low_reorder,1 2))
$(eval $(call feed_seq_test,claim_low_lost,1 2))
$(eval $(call feed_seq_test,claim_low_span,1 2))
$(eval $(call feed_seq_test,claim_low_cut,1 2))
$(eval $(call feed_seq_test,claim_low_jump,1 2))
$(eval $(call feed_seq_test,claim_low_succ,1 2))
$(eval $(call feed_seq_test,claim_low_renew,1 2))
$(eval $(call feed_seq_test,claim_low_above,1 2))
$(eval $(call feed_seq_test,claim_low_aged,1 2))
$(eval $(call feed_seq_test,claim_low_min,1 2))

# a confirming line's claim at the claimed sequence, and one line down while
# the other loses a burst at full rate with the default registers
$(eval $(call feed_seq_test,claim_low_same,1 2))
$(eval $(call feed_seq_test,claim_down_loss,1 2))
feed_seq_claim_down_loss_TIMEOUT := 60

# a contradicted claim replaced from above its run keeps its lowest packet,
# alone and with a confirming line's claim whose run reaches the new claim,
# and an acceptance takes the lower lowest packet of the other line's claim
# above it
$(eval $(call feed_seq_test,claim_replaced_low,1 2))
$(eval $(call feed_seq_test,claim_replaced_reach,1 2))
$(eval $(call feed_seq_test,claim_accept_above,1 2))

# a contradicted forged claim older than the line timeout, replaced at the
# session change, hands on no lowest packet
$(eval $(call feed_seq_test,claim_replaced_aged,1 2))

# a contradicted claim replaced by a packet between its lowest packet and the
# claim keeps that lowest packet
$(eval $(call feed_seq_test,claim_replaced_below,1 2))

# a window that overflows behind a loss: the burst loss under 6,000 packets of
# sustained traffic, a leading line whose lost packet the lagging line fills
# in the declared gap, and the burst loss with every gap slot held
$(eval $(call feed_seq_test,overflow_sustained,1 2))
feed_seq_overflow_sustained_TIMEOUT := 60
$(eval $(call feed_seq_test,overflow_lead,1 2))
feed_seq_overflow_lead_TIMEOUT := 60
$(eval $(call feed_seq_test,overflow_noslot,1 2))
feed_seq_overflow_noslot_TIMEOUT := 60
