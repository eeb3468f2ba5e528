[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include aw_gap_slots.v aw_gap_slots_prop.sv --top aw_gap_slots_prop
prep -top aw_gap_slots_prop

[files]
rtl/include
rtl/feed/aw_gap_slots.v
dv/formal/aw_gap_slots_prop.sv
