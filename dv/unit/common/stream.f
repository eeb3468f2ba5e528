+incdir+rtl/include
rtl/common/aw_fifo.v
rtl/common/aw_skid.v
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_common_binds.sv
dv/unit/common/aw_common_tb_pkg.sv
dv/unit/common/aw_stream_harness.sv
dv/unit/common/tb_aw_stream.sv
