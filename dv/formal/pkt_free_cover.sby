[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -I include aw_ram_1r1w.v aw_fifo.v aw_pkt_free.v aw_pkt_free_prop.sv --top aw_pkt_free_prop
prep -top aw_pkt_free_prop

[files]
rtl/include
rtl/common/aw_ram_1r1w.v
rtl/common/aw_fifo.v
rtl/feed/aw_pkt_free.v
dv/formal/aw_pkt_free_prop.sv
