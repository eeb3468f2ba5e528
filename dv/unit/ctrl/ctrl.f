+incdir+rtl/include
rtl/common/aw_fifo.v
rtl/common/aw_ram_1r1w.v
-f rtl/aw_ptr_models.f
rtl/ctrl/aw_ctrl_cfg.v
rtl/ctrl/aw_ctrl_cnt.v
rtl/ctrl/aw_ctrl_credit.v
rtl/ctrl/aw_ctrl_evt.v
rtl/ctrl/aw_ctrl_regs.v
rtl/ctrl/aw_ctrl.v
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_kill_ctl_chk.sv
dv/sva/aw_ctrl_chk.sv
dv/sva/aw_ctrl_evt_chk.sv
dv/sva/aw_ctrl_binds.sv
dv/sva/aw_ctrl_evt_binds.sv
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/ctrl/aw_ctrl_tb_pkg.sv
dv/unit/ctrl/tb_aw_ctrl.sv
