# no kill event meets a full queue of its input
[options]
mode bmc
depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang -I include -G CHECK_LAG=0 aw_sync2.v aw_fifo.v aw_ram_1r1w.v aw_kill_map.v aw_kill_pin.v aw_kill_rearm.v aw_kill_rej_ans.v aw_kill_rej.v aw_kill_rec.v aw_kill_ctl.v aw_kill_evt_port_prop.sv --top aw_kill_evt_port_prop
prep -top aw_kill_evt_port_prop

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
dv/formal/aw_kill_evt_port_prop.sv
