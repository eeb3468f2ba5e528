LINE_RX_TESTS := causes priority lengths padding b2b nocell reset random
TESTS += $(addprefix line_rx_,$(LINE_RX_TESTS))

$(foreach test,$(LINE_RX_TESTS),\
  $(eval line_rx_$(test)_F := dv/unit/line_rx/files.f)\
  $(eval line_rx_$(test)_TOP := tb_line_rx)\
  $(eval line_rx_$(test)_DUT := aw_line_rx aw_line_rx_csum aw_line_rx_cell)\
  $(eval line_rx_$(test)_SEEDS := 1 2 3)\
  $(eval line_rx_$(test)_ARGS := +test=$(test)))
