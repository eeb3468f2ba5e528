[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
! bash mutate.sh mutants.tsv M51 aw_ram_1rw.v > aw_ram_1rw_m51.v
read_slang -D SYNTHESIS aw_ram_1rw.v aw_ram_1rw_m51.v M51_miter.sv --top M51_miter
prep -top M51_miter
setundef -undriven -anyseq

[files]
mutate.sh
../mutants.tsv
M51_miter.sv
../../../rtl/include/aw_common.vh
../../../rtl/include/aw_ram_choice.vh
../../../rtl/common/aw_ram_1rw.v
