TESTS += ctrl_kill ctrl_regs ctrl_wd

ctrl_kill_F := dv/unit/ctrl/kill.f
ctrl_kill_TOP := tb_aw_kill_ctl
ctrl_kill_DUT := aw_kill_ctl aw_kill_map aw_kill_pin aw_kill_rearm aw_kill_rej aw_kill_rej_ans aw_kill_rec aw_fifo aw_sync2 aw_fakeregfile_model
ctrl_kill_SEEDS := 1 2 3 4
ctrl_kill_ARGS := +rounds=4

ctrl_regs_F := dv/unit/ctrl/ctrl.f
ctrl_regs_TOP := tb_aw_ctrl
ctrl_regs_DUT = $(CTRL_DUT)
ctrl_regs_SEEDS := 1 2 3
ctrl_regs_ARGS := +transfers=1500

ctrl_wd_F := dv/unit/ctrl/wd.f
ctrl_wd_TOP := tb_aw_stale_wd
ctrl_wd_DUT := aw_stale_wd aw_stale_wd_hole aw_stale_wd_hole_row aw_stale_wd_hole_chain aw_stale_wd_out aw_fifo aw_fakeregfile_model
ctrl_wd_SEEDS := 1 2 3 4 5
ctrl_wd_ARGS :=

# control unit: register map, client settings and the event log
TESTS += ctrl_apb ctrl_events

CTRL_DUT := aw_ctrl aw_ctrl_cfg aw_ctrl_cnt aw_ctrl_credit aw_ctrl_evt aw_ctrl_regs aw_fifo aw_ram_1r1w \
  aw_fakeregfile_model fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

ctrl_apb_F := dv/unit/ctrl/ctrl.f
ctrl_apb_TOP := tb_aw_ctrl
ctrl_apb_DUT := $(CTRL_DUT)
ctrl_apb_SEEDS := 1 2 3
ctrl_apb_ARGS := +test=apb +transfers=600

ctrl_events_F := dv/unit/ctrl/ctrl.f
ctrl_events_TOP := tb_aw_ctrl
ctrl_events_DUT := $(CTRL_DUT)
ctrl_events_SEEDS := 1 2 3
ctrl_events_ARGS := +test=events +reads=300

# watchdog: closes of consecutive head-chain holes at one packet per cycle
TESTS += ctrl_wd_burst
ctrl_wd_burst_F := dv/unit/ctrl/wd.f
ctrl_wd_burst_TOP := tb_aw_stale_wd
ctrl_wd_burst_DUT := $(ctrl_wd_DUT)
ctrl_wd_burst_SEEDS := 1
ctrl_wd_burst_ARGS := +burst

# watchdog: longer random hole traffic
TESTS += ctrl_wd_long
ctrl_wd_long_F := dv/unit/ctrl/wd.f
ctrl_wd_long_TOP := tb_aw_stale_wd
ctrl_wd_long_DUT := $(ctrl_wd_DUT)
ctrl_wd_long_SEEDS := 6 7 8
ctrl_wd_long_ARGS := +rounds=6000 +max_cycles=2000000

# watchdog: one channel's hole events at the sequencer's worst rate fill the queue
TESTS += ctrl_wd_flood
ctrl_wd_flood_F := dv/unit/ctrl/wd.f
ctrl_wd_flood_TOP := tb_aw_stale_wd
ctrl_wd_flood_DUT := $(ctrl_wd_DUT)
ctrl_wd_flood_SEEDS := 1 2
ctrl_wd_flood_ARGS := +flood +rounds=1000 +max_cycles=2000000

# kill controller: rearm pairs under a client's reject stream, and pins
# held high through reset or remapped while high
TESTS += ctrl_kill_fixes
ctrl_kill_fixes_F := dv/unit/ctrl/kill.f
ctrl_kill_fixes_TOP := tb_aw_kill_ctl
ctrl_kill_fixes_DUT := $(ctrl_kill_DUT)
ctrl_kill_fixes_SEEDS := 1 2 3
ctrl_kill_fixes_ARGS := +fixes

# kill controller: the same rearm pairs while the client sends an order and
# a short frame every 9 cycles
TESTS += ctrl_kill_pairs
ctrl_kill_pairs_F := dv/unit/ctrl/kill.f
ctrl_kill_pairs_TOP := tb_aw_kill_ctl
ctrl_kill_pairs_DUT := $(ctrl_kill_DUT)
ctrl_kill_pairs_SEEDS := 1
ctrl_kill_pairs_ARGS := +fixes +pairs

# watchdog: a resync over holes below E, then new holes in every record
TESTS += ctrl_wd_resync
ctrl_wd_resync_F := dv/unit/ctrl/wd.f
ctrl_wd_resync_TOP := tb_aw_stale_wd
ctrl_wd_resync_DUT := $(ctrl_wd_DUT)
ctrl_wd_resync_SEEDS := 1 2
ctrl_wd_resync_ARGS := +resync

# kill controller: pins that latch while m_me takes nothing, with a pin map
# write held in pready by a busy record queue and an instrument pin behind a
# blocked map queue
TESTS += ctrl_kill_pin_full
ctrl_kill_pin_full_F := dv/unit/ctrl/kill.f
ctrl_kill_pin_full_TOP := tb_aw_kill_ctl
ctrl_kill_pin_full_DUT := $(ctrl_kill_DUT)
ctrl_kill_pin_full_SEEDS := 1 2 3
ctrl_kill_pin_full_ARGS := +pinfull

# kill controller: a REJECT_RATE write landing at every cycle around a
# client's rejects, in the cycle of a registered bucket write among them
TESTS += ctrl_kill_rejwr
ctrl_kill_rejwr_F := dv/unit/ctrl/kill.f
ctrl_kill_rejwr_TOP := tb_aw_kill_ctl
ctrl_kill_rejwr_DUT := $(ctrl_kill_DUT)
ctrl_kill_rejwr_SEEDS := 1 2
ctrl_kill_rejwr_ARGS := +rejwr

# control unit: NO_CELL counts every descriptor freed for a full deferred
# store, alone and with the receivers' drops of the same cycle
TESTS += ctrl_no_cell
ctrl_no_cell_F := dv/unit/ctrl/ctrl.f
ctrl_no_cell_TOP := tb_aw_ctrl
ctrl_no_cell_DUT := $(CTRL_DUT)
ctrl_no_cell_SEEDS := 1 2
ctrl_no_cell_ARGS := +test=nocell

# watchdog: set-aside records alone, beside an older and a younger hole and a
# claim, a clear voided by an open on its last cycle and kept on the next,
# and records among hole events that fill the queue
TESTS += ctrl_wd_park
ctrl_wd_park_F := dv/unit/ctrl/wd.f
ctrl_wd_park_TOP := tb_aw_stale_wd
ctrl_wd_park_DUT := $(ctrl_wd_DUT)
ctrl_wd_park_SEEDS := 1 2
ctrl_wd_park_ARGS := +park

# kill controller: pin 0 latches client kills behind a full mass-cancel
# queue while m_me takes nothing, and every kill event follows its latch
# within four cycles
TESTS += ctrl_kill_pin_late
ctrl_kill_pin_late_F := dv/unit/ctrl/kill.f
ctrl_kill_pin_late_TOP := tb_aw_kill_ctl
ctrl_kill_pin_late_DUT := $(ctrl_kill_DUT)
ctrl_kill_pin_late_SEEDS := 1 2
ctrl_kill_pin_late_ARGS := +pinlate

# kill controller: pin 0 latches an instrument kill while its earlier
# instrument kill's mass-cancel waits for room, remapped while high and while
# low, and the new kill is logged and counted at its latch
TESTS += ctrl_kill_pin_inst_late
ctrl_kill_pin_inst_late_F := dv/unit/ctrl/kill.f
ctrl_kill_pin_inst_late_TOP := tb_aw_kill_ctl
ctrl_kill_pin_inst_late_DUT := $(ctrl_kill_DUT)
ctrl_kill_pin_inst_late_SEEDS := 1 2
ctrl_kill_pin_inst_late_ARGS := +pininst

# kill controller: a KILL_CMD instrument kill latched while the one before it
# waits in its slot for room in the mass-cancel queue is logged at its latch
TESTS += ctrl_kill_apb_inst_late
ctrl_kill_apb_inst_late_F := dv/unit/ctrl/kill.f
ctrl_kill_apb_inst_late_TOP := tb_aw_kill_ctl
ctrl_kill_apb_inst_late_DUT := $(ctrl_kill_DUT)
ctrl_kill_apb_inst_late_SEEDS := 1 2
ctrl_kill_apb_inst_late_ARGS := +apbinst

# kill controller: a map result and both pins' kills reach the kill event
# port in one cycle, and pin 1 stages another kill in the next
TESTS += ctrl_kill_pin_evt_pair
ctrl_kill_pin_evt_pair_F := dv/unit/ctrl/kill.f
ctrl_kill_pin_evt_pair_TOP := tb_aw_kill_ctl
ctrl_kill_pin_evt_pair_DUT := $(ctrl_kill_DUT)
ctrl_kill_pin_evt_pair_SEEDS := 1 2
ctrl_kill_pin_evt_pair_ARGS := +pinevt

# kill controller: reject-rate kills of two clients in two cycles running,
# with a pin 1 kill at every cycle around them
TESTS += ctrl_kill_rej_evt_pair
ctrl_kill_rej_evt_pair_F := dv/unit/ctrl/kill.f
ctrl_kill_rej_evt_pair_TOP := tb_aw_kill_ctl
ctrl_kill_rej_evt_pair_DUT := $(ctrl_kill_DUT)
ctrl_kill_rej_evt_pair_SEEDS := 1 2
ctrl_kill_rej_evt_pair_ARGS := +rejevt
