+incdir+rtl/include
rtl/common/aw_sync2.v
rtl/common/aw_rst_sync.v
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/common/tb_aw_sync.sv
