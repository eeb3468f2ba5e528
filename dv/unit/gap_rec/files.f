+incdir+rtl/include
rtl/common/aw_fifo.v
rtl/common/aw_skid.v
rtl/feed/aw_gap_slots.v
rtl/feed/aw_gap_timer.v
rtl/feed/aw_gap_epoch.v
rtl/feed/aw_gap_rtx.v
rtl/feed/aw_gap_evt.v
rtl/feed/aw_gap_exec.v
rtl/feed/aw_gap_rec.v
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_axis_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_gap_rec_chk.sv
dv/sva/aw_gap_request_chk.sv
dv/sva/aw_gap_evt_chk.sv
dv/sva/aw_gap_epoch_chk.sv
dv/sva/aw_gap_binds.sv
dv/sva/aw_gap_slots_chk.sv
dv/sva/aw_gap_slots_binds.sv
dv/unit/gap_rec/tb_gap_rec.sv
