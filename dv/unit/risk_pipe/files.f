+incdir+rtl/include
+incdir+dv/unit/risk_pipe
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
dv/sva/aw_axis_chk.sv
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_ord_parse_chk.sv
dv/sva/aw_risk_pipe_chk.sv
dv/sva/aw_credit_expo_chk.sv
dv/sva/aw_exe_parse_chk.sv
dv/sva/aw_order_binds.sv
dv/sva/aw_credit_limit_chk.sv
dv/sva/aw_credit_limit_binds.sv
dv/sva/aw_credit_ledger_chk.sv
dv/sva/aw_credit_ledger_binds.sv
dv/sva/aw_kill_gate_chk.sv
dv/sva/aw_kill_gate_binds.sv
dv/unit/risk_pipe/rp_tb_pkg.sv
dv/unit/risk_pipe/tb_risk_pipe.sv
