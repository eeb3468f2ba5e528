[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
! bash mutate.sh mutants.tsv M08 aw_pkt_lists.v > aw_pkt_lists_m08.v
read_slang aw_pkt_lists.v aw_pkt_lists_m08.v aw_fifo.v M08_miter.sv --top M08_miter
prep -top M08_miter
setundef -undriven -anyseq

[files]
mutate.sh
../mutants.tsv
M08_miter.sv
../../../rtl/include/aw_defs.vh
../../../rtl/feed/aw_pkt_lists.v
../../../rtl/common/aw_fifo.v
