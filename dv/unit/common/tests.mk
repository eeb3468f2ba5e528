TESTS += common_stream common_ram common_mul common_sync

common_stream_F := dv/unit/common/stream.f
common_stream_TOP := tb_aw_stream
common_stream_DUT := aw_fifo aw_skid
common_stream_SEEDS := 1 2 3
common_stream_ARGS := +phases=60

common_ram_F := dv/unit/common/ram.f
common_ram_TOP := tb_aw_ram
common_ram_DUT := aw_ram_1rw aw_ram_1r1w
common_ram_SEEDS := 1 2
common_ram_ARGS := +cycles=4000

common_mul_F := dv/unit/common/mul.f
common_mul_TOP := tb_aw_mul
common_mul_DUT := aw_mul32 aw_mul32x16
common_mul_SEEDS := 1 2
common_mul_ARGS := +cycles=20000

common_sync_F := dv/unit/common/sync.f
common_sync_TOP := tb_aw_sync
common_sync_DUT := aw_sync2 aw_rst_sync
common_sync_SEEDS := 1 2
common_sync_ARGS := +pulses=200
