# reachability of a reservation, an applied release and a refused one for the client
[options]
mode cover
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I include aw_exe_parse.v aw_credit_expo.v aw_credit_ledger_prop.sv --top aw_credit_ledger_prop
prep -top aw_credit_ledger_prop

[files]
rtl/include
rtl/order/aw_exe_parse.v
rtl/order/aw_credit_expo.v
dv/formal/aw_credit_ledger_prop.sv
