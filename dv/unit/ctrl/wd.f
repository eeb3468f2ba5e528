+incdir+rtl/include
+incdir+dv/unit/ctrl
rtl/common/aw_fifo.v
rtl/common/aw_ram_1r1w.v
-f rtl/aw_ptr_models.f
rtl/order/aw_stale_wd.v
rtl/order/aw_stale_wd_hole.v
rtl/order/aw_stale_wd_hole_row.v
rtl/order/aw_stale_wd_hole_chain.v
rtl/order/aw_stale_wd_out.v
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_stale_wd_chk.sv
dv/sva/aw_stale_wd_hole_chk.sv
dv/sva/aw_stale_wd_binds.sv
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/ctrl/tb_aw_stale_wd.sv
