+incdir+rtl/include
rtl/feed/aw_line_rx_csum.v
rtl/feed/aw_line_rx_cell.v
rtl/feed/aw_line_rx.v
dv/sva/aw_line_rx_chk.sv
dv/sva/aw_line_rx_binds.sv
dv/unit/line_rx/line_rx_if.sv
dv/unit/line_rx/line_rx_pkg.sv
dv/unit/line_rx/line_rx_env_pkg.sv
dv/unit/line_rx/tb_line_rx.sv
