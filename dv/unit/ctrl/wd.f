+incdir+rtl/include
rtl/order/aw_stale_wd.v
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/ctrl/tb_aw_stale_wd.sv
