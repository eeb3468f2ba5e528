TESTS += pkt_buf pkt_buf_4k

pkt_buf_F := dv/unit/pkt_buf/files.f
pkt_buf_TOP := tb_pkt_buf
pkt_buf_DUT := aw_pkt_buf aw_pkt_rx aw_pkt_lists aw_pkt_release aw_pkt_desc aw_pkt_held aw_pkt_link_fwd aw_pkt_order aw_pkt_queue aw_pkt_stream aw_pkt_free aw_fifo
pkt_buf_SEEDS := 1 2 3 4
pkt_buf_ARGS :=

pkt_buf_4k_F := dv/unit/pkt_buf/files.f
pkt_buf_4k_TOP := tb_pkt_buf_4k
pkt_buf_4k_DUT := aw_pkt_buf aw_pkt_rx aw_pkt_lists aw_pkt_release aw_pkt_desc aw_pkt_held aw_pkt_link_fwd aw_pkt_order aw_pkt_queue aw_pkt_stream aw_pkt_free aw_fifo
pkt_buf_4k_SEEDS := 1 2
pkt_buf_4k_ARGS :=
