# fails: packets appended to the gap keep discarding the expiry of its request
[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -I include aw_skid.v aw_fifo.v aw_gap_slots.v aw_gap_timer.v aw_gap_exec.v aw_gap_epoch.v aw_gap_rtx.v aw_gap_evt.v aw_gap_rec.v aw_gap_request_prop.sv --top aw_gap_request_prop -G OPS_MAX=2 -G APPEND_EXCUSED=0
prep -top aw_gap_request_prop

[files]
rtl/include
rtl/common/aw_skid.v
rtl/common/aw_fifo.v
rtl/feed/aw_gap_slots.v
rtl/feed/aw_gap_timer.v
rtl/feed/aw_gap_exec.v
rtl/feed/aw_gap_epoch.v
rtl/feed/aw_gap_rtx.v
rtl/feed/aw_gap_evt.v
rtl/feed/aw_gap_rec.v
dv/formal/aw_gap_request_prop.sv
