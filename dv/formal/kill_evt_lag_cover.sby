# reachability of a late instrument kill event and a late rearm event
[options]
mode cover
depth 24
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I include aw_sync2.v aw_fifo.v aw_ram_1r1w.v aw_kill_map.v aw_kill_pin.v aw_kill_rearm.v aw_kill_rej_ans.v aw_kill_rej.v aw_kill_rec.v aw_kill_ctl.v aw_kill_evt_lag_prop.sv --top aw_kill_evt_lag_prop -G KILL_LAG=12 -G REARM_LAG=8 -G GUIDE=1
cutpoint w:u_dut.probe_first_busy w:u_dut.probe_first_done w:u_dut.probe_first_over w:u_dut.probe_ready w:u_dut.probe_over w:u_dut.rj_kill_valid w:u_dut.rj_kill_client
prep -top aw_kill_evt_lag_prop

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
dv/formal/aw_kill_evt_lag_prop.sv
