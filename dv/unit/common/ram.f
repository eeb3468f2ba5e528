+incdir+rtl/include
rtl/common/aw_ram_1rw.v
rtl/common/aw_ram_1r1w.v
-f rtl/aw_ptr_models.f
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/common/aw_ram_harness.sv
dv/unit/common/tb_aw_ram.sv
