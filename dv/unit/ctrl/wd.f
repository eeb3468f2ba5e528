+incdir+rtl/include
rtl/order/aw_stale_wd.v
dv/sva/aw_stale_wd_chk.sv
dv/sva/aw_stale_wd_binds.sv
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/ctrl/tb_aw_stale_wd.sv
