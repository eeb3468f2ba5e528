[options]
mode bmc
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -I include aw_sync2.v aw_fifo.v aw_ram_1r1w.v aw_kill_map.v aw_kill_pin.v aw_kill_rearm.v aw_kill_rej_ans.v aw_kill_rej.v aw_kill_rec.v aw_kill_ctl.v aw_kill_mc_prop.sv --top aw_kill_mc_prop
prep -top aw_kill_mc_prop

[files]
rtl/include
rtl/common/aw_sync2.v
rtl/common/aw_fifo.v
rtl/common/aw_ram_1r1w.v
rtl/order/aw_kill_map.v
rtl/order/aw_kill_pin.v
rtl/order/aw_kill_rearm.v
rtl/order/aw_kill_rej_ans.v
rtl/order/aw_kill_rej.v
rtl/order/aw_kill_rec.v
rtl/order/aw_kill_ctl.v
dv/formal/aw_kill_mc_prop.sv
