[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
! bash mutate.sh mutants.tsv M08 aw_pkt_lists.v > aw_pkt_lists_m08.v
read_slang aw_pkt_lists.v aw_pkt_lists_m08.v aw_pkt_release.v aw_pkt_desc.v aw_pkt_held.v aw_pkt_link_fwd.v aw_pkt_queue.v aw_pkt_order.v aw_fifo.v M08_miter.sv --top M08_miter
prep -top M08_miter
setundef -undriven -anyseq

[files]
mutate.sh
../mutants.tsv
M08_miter.sv
../../../rtl/include/aw_defs.vh
../../../rtl/include/aw_pkt_gap.vh
../../../rtl/feed/aw_pkt_lists.v
../../../rtl/feed/aw_pkt_release.v
../../../rtl/feed/aw_pkt_desc.v
../../../rtl/feed/aw_pkt_held.v
../../../rtl/feed/aw_pkt_link_fwd.v
../../../rtl/feed/aw_pkt_queue.v
../../../rtl/feed/aw_pkt_order.v
../../../rtl/common/aw_fifo.v
