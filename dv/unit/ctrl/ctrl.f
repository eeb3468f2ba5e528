+incdir+rtl/include
rtl/ctrl/aw_ctrl_cfg.v
rtl/ctrl/aw_ctrl_cnt.v
rtl/ctrl/aw_ctrl.v
dv/sva/aw_kill_ctl_chk.sv
dv/sva/aw_ctrl_chk.sv
dv/sva/aw_ctrl_binds.sv
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/ctrl/aw_ctrl_tb_pkg.sv
dv/unit/ctrl/tb_aw_ctrl.sv
