# reachability of an answered order within the bound
[options]
mode cover
depth 48

[engines]
smtbmc yices

[script]
read_slang -I include aw_fifo.v aw_skid.v aw_csa_tree.v aw_mul32.v aw_ord_parse.v aw_exe_parse.v aw_credit_expo.v aw_credit_rate.v aw_risk_gate.v aw_risk_ser.v aw_risk_out.v aw_risk_pipe.v aw_order_latency_prop.sv --blackboxed-module aw_mul32 --blackboxed-module aw_credit_rate --blackboxed-module aw_credit_expo --top aw_order_latency_prop
delete t:aw_mul32 t:aw_credit_rate t:aw_credit_expo
setundef -undriven -anyseq
prep -top aw_order_latency_prop

[files]
rtl/include
rtl/common/aw_fifo.v
rtl/common/aw_skid.v
rtl/common/aw_csa_tree.v
rtl/common/aw_mul32.v
rtl/order/aw_ord_parse.v
rtl/order/aw_exe_parse.v
rtl/order/aw_credit_expo.v
rtl/order/aw_credit_rate.v
rtl/order/aw_risk_gate.v
rtl/order/aw_risk_ser.v
rtl/order/aw_risk_out.v
rtl/order/aw_risk_pipe.v
dv/formal/aw_order_latency_prop.sv
