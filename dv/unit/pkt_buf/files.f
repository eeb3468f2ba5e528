+incdir+rtl/include
rtl/common/aw_fifo.v
rtl/common/aw_skid.v
rtl/common/aw_ram_1rw.v
rtl/common/aw_ram_1r1w.v
rtl/models/aw_fakeram_model.v
rtl/models/aw_fakeregfile_model.v
rtl/models/fakeram7_128x64.v
rtl/models/fakeram7_2048x39.v
rtl/models/fakeram7_256x256.v
rtl/models/fakeram7_256x32.v
rtl/models/fakeram7_256x34.v
rtl/models/fakeram7_64x21.v
rtl/models/fakeram7_64x25.v
rtl/models/fakeram7_64x256.v
rtl/models/fakeram7_64x28.v
rtl/models/fakeram_256x128.v
rtl/models/fakeram_256x64.v
rtl/models/fakeram_32x46.v
rtl/models/fakeram_512x8.v
rtl/models/fakeram_64x20.v
rtl/models/fakeram_64x22.v
rtl/models/fakeregfile_128x64.v
rtl/models/fakeregfile_32x46.v
rtl/models/fakeregfile_64x64.v
rtl/feed/aw_pkt_rx.v
rtl/feed/aw_pkt_lists.v
rtl/feed/aw_pkt_release.v
rtl/feed/aw_pkt_desc.v
rtl/feed/aw_pkt_held.v
rtl/feed/aw_pkt_link_fwd.v
rtl/feed/aw_pkt_order.v
rtl/feed/aw_pkt_queue.v
rtl/feed/aw_pkt_stream.v
rtl/feed/aw_pkt_free.v
rtl/feed/aw_pkt_buf.v
dv/sva/aw_fifo_chk.sv
dv/sva/aw_skid_chk.sv
dv/sva/aw_common_binds.sv
dv/sva/aw_pkt_buf_chk.sv
dv/sva/aw_pkt_buf_binds.sv
dv/unit/pkt_buf/pb_tb_pkg.sv
dv/unit/pkt_buf/tb_pkt_buf.sv
dv/unit/pkt_buf/tb_pkt_buf_4k.sv
