+incdir+rtl/include
rtl/common/aw_sync2.v
rtl/common/aw_fifo.v
rtl/common/aw_ram_1r1w.v
-f rtl/aw_ptr_models.f
rtl/order/aw_kill_map.v
rtl/order/aw_kill_pin.v
rtl/order/aw_kill_rearm.v
rtl/order/aw_kill_rej_ans.v
rtl/order/aw_kill_rej.v
rtl/order/aw_kill_rec.v
rtl/order/aw_kill_ctl.v
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_kill_ctl_chk.sv
dv/sva/aw_kill_binds.sv
dv/sva/aw_kill_clear_chk.sv
dv/sva/aw_kill_clear_binds.sv
dv/sva/aw_kill_mc_chk.sv
dv/sva/aw_kill_mc_binds.sv
dv/sva/aw_kill_pin_chk.sv
dv/sva/aw_kill_pin_binds.sv
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/ctrl/aw_kill_tb_pkg.sv
dv/unit/ctrl/tb_aw_kill_ctl.sv
