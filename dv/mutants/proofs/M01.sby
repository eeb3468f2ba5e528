[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
! bash mutate.sh mutants.tsv M01 aw_line_rx.v > aw_line_rx_m01.v
read_slang aw_line_rx.v aw_line_rx_m01.v aw_line_rx_cell.v aw_line_rx_csum.v M01_miter.sv --top M01_miter
prep -top M01_miter
setundef -undriven -anyseq

[files]
mutate.sh
../mutants.tsv
M01_miter.sv
../../../rtl/include/aw_defs.vh
../../../rtl/feed/aw_line_rx.v
../../../rtl/feed/aw_line_rx_cell.v
../../../rtl/feed/aw_line_rx_csum.v
