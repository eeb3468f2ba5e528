+incdir+rtl/include
rtl/common/aw_csa_tree.v
rtl/common/aw_mul32.v
rtl/common/aw_mul32x16.v
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/common/tb_aw_mul.sv
