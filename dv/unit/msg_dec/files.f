+incdir+rtl/include
rtl/feed/aw_msg_dec.v
dv/sva/aw_inst_tbl_chk.sv
dv/sva/aw_msg_dec_chk.sv
dv/sva/aw_tbl_binds.sv
dv/unit/msg_dec/tb_aw_msg_dec.sv
