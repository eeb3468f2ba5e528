[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -I include aw_ram_1r1w.v aw_kill_map.v aw_kill_inst_prop.sv --top aw_kill_inst_prop
prep -top aw_kill_inst_prop

[files]
rtl/include
rtl/common/aw_ram_1r1w.v
rtl/order/aw_kill_map.v
dv/formal/aw_kill_inst_prop.sv
