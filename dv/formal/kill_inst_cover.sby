# reachability of an instrument kill read, rearmed and read clear
[options]
mode cover
depth 16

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
