+incdir+rtl/include
rtl/common/aw_fifo.v
rtl/common/aw_csa_tree.v
rtl/common/aw_mul32x16.v
rtl/common/aw_ram_1r1w.v
-f rtl/aw_ptr_models.f
rtl/feed/aw_inst_tbl_band.v
rtl/feed/aw_inst_tbl_rmw.v
rtl/feed/aw_inst_tbl_sweep.v
rtl/feed/aw_inst_tbl.v
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_inst_tbl_chk.sv
dv/sva/aw_msg_dec_chk.sv
dv/sva/aw_tbl_binds.sv
dv/unit/inst_tbl/aw_inst_tbl_tb_pkg.sv
dv/unit/inst_tbl/tb_aw_inst_tbl.sv
