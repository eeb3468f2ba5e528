[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
! bash mutate.sh mutants.tsv M51 aw_ram_1rw.v > aw_ram_1rw_m51.v
read_slang -D SYNTHESIS aw_ram_1rw.v aw_ram_1rw_m51.v fakeram7_128x64.v aw_fakeram_model.v M51_miter.sv --top M51_miter
prep -top M51_miter

[files]
mutate.sh
../mutants.tsv
M51_miter.sv
../../../rtl/include/aw_common.vh
../../../rtl/include/aw_ram_choice.vh
../../../rtl/common/aw_ram_1rw.v
../../../rtl/models/fakeram7_128x64.v
../../../rtl/models/aw_fakeram_model.v
