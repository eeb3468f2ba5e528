TESTS += inst_tbl_random inst_tbl_1k inst_tbl_dr08 inst_tbl_throughput inst_tbl_sweep inst_tbl_sweep_1k
TESTS += inst_tbl_saturated inst_tbl_saturated_1k

inst_tbl_random_F := dv/unit/inst_tbl/files.f
inst_tbl_random_TOP := tb_aw_inst_tbl
inst_tbl_random_DUT := aw_inst_tbl aw_inst_tbl_band aw_inst_tbl_rmw aw_inst_tbl_sweep
inst_tbl_random_SEEDS := 1 2 3
inst_tbl_random_ARGS := +test=random +ops=20000 +resets=2

inst_tbl_1k_F := dv/unit/inst_tbl/files.f
inst_tbl_1k_TOP := tb_aw_inst_tbl_1k
inst_tbl_1k_DUT := aw_inst_tbl aw_inst_tbl_band aw_inst_tbl_rmw aw_inst_tbl_sweep
inst_tbl_1k_SEEDS := 1 2
inst_tbl_1k_ARGS := +test=random +ops=20000 +resets=2

inst_tbl_dr08_F := dv/unit/inst_tbl/files.f
inst_tbl_dr08_TOP := tb_aw_inst_tbl
inst_tbl_dr08_DUT := aw_inst_tbl aw_inst_tbl_band aw_inst_tbl_rmw aw_inst_tbl_sweep
inst_tbl_dr08_SEEDS := 1 2
inst_tbl_dr08_ARGS := +test=dr08 +ops=8000

inst_tbl_throughput_F := dv/unit/inst_tbl/files.f
inst_tbl_throughput_TOP := tb_aw_inst_tbl
inst_tbl_throughput_DUT := aw_inst_tbl aw_inst_tbl_band aw_inst_tbl_rmw aw_inst_tbl_sweep
inst_tbl_throughput_SEEDS := 1
inst_tbl_throughput_ARGS := +test=throughput

inst_tbl_sweep_F := dv/unit/inst_tbl/files.f
inst_tbl_sweep_TOP := tb_aw_inst_tbl
inst_tbl_sweep_DUT := aw_inst_tbl aw_inst_tbl_band aw_inst_tbl_rmw aw_inst_tbl_sweep
inst_tbl_sweep_SEEDS := 1 2 3
inst_tbl_sweep_ARGS := +test=sweep +ops=10000

inst_tbl_sweep_1k_F := dv/unit/inst_tbl/files.f
inst_tbl_sweep_1k_TOP := tb_aw_inst_tbl_1k
inst_tbl_sweep_1k_DUT := aw_inst_tbl aw_inst_tbl_band aw_inst_tbl_rmw aw_inst_tbl_sweep
inst_tbl_sweep_1k_SEEDS := 1
inst_tbl_sweep_1k_ARGS := +test=sweep +ops=10000

# sweep passes under a feed backlog that never leaves the table idle
inst_tbl_saturated_F := dv/unit/inst_tbl/files.f
inst_tbl_saturated_TOP := tb_aw_inst_tbl
inst_tbl_saturated_DUT := aw_inst_tbl aw_inst_tbl_band aw_inst_tbl_rmw aw_inst_tbl_sweep
inst_tbl_saturated_SEEDS := 1 2 3
inst_tbl_saturated_ARGS := +test=saturated

inst_tbl_saturated_1k_F := dv/unit/inst_tbl/files.f
inst_tbl_saturated_1k_TOP := tb_aw_inst_tbl_1k
inst_tbl_saturated_1k_DUT := aw_inst_tbl aw_inst_tbl_band aw_inst_tbl_rmw aw_inst_tbl_sweep
inst_tbl_saturated_1k_SEEDS := 1
inst_tbl_saturated_1k_ARGS := +test=saturated
