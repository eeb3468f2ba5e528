# gap recovery: slots, requests, fills, resync, epochs and events
GAP_REC_F := dv/unit/gap_rec/files.f
GAP_REC_DUT := aw_gap_rec aw_gap_slots aw_gap_timer aw_gap_epoch aw_gap_rtx aw_gap_evt aw_gap_exec aw_fifo aw_skid

define gap_rec_test
TESTS += gap_rec_$(1)
gap_rec_$(1)_F := $(GAP_REC_F)
gap_rec_$(1)_TOP := tb_gap_rec
gap_rec_$(1)_DUT := $(GAP_REC_DUT)
gap_rec_$(1)_SEEDS := $(2)
gap_rec_$(1)_ARGS := +TEST=$(1)
endef

$(eval $(call gap_rec_test,declare,1 2))
$(eval $(call gap_rec_test,fill,1 2))
$(eval $(call gap_rec_test,retry,1))

# first requests at the declaration's due time, and none for a gap complete or cancelled by then
$(eval $(call gap_rec_test,first,1 2))

# retries count from the time each request leaves, with RETRY_TIMER 10 us and a
# first request 21 us after the declaration, and with m_rtx held past its due time
$(eval $(call gap_rec_test,retry_due,1 2))
$(eval $(call gap_rec_test,resync,1 2))

# the RESYNC hole event of a declaration that is too large or finds no slot
# carries the resync's time, not the first request's due time
$(eval $(call gap_rec_test,resync_time,1 2))
$(eval $(call gap_rec_test,watermark,1 2))
$(eval $(call gap_rec_test,events,1 2))
$(eval $(call gap_rec_test,backpressure,1 2 3))
$(eval $(call gap_rec_test,random,1 2 3))
$(eval $(call gap_rec_test,rate,1))
$(eval $(call gap_rec_test,rtx_stall,1 2))
$(eval $(call gap_rec_test,reset,1 2))

# a declaration that finds a free slot but no idle gap list in the buffer
$(eval $(call gap_rec_test,lists,1 2))
