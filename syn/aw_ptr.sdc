# times in picoseconds, the unit of the standard-cell libraries

# clock
set clock_period 2560.0
create_clock -name clk -period $clock_period [get_ports clk]

# data ports
set data_inputs [get_ports {
  s_fa_tdata* s_fa_tkeep* s_fa_tlast s_fa_tuser* s_fa_tvalid
  s_fb_tdata* s_fb_tkeep* s_fb_tlast s_fb_tuser* s_fb_tvalid
  s_rr_tdata* s_rr_tkeep* s_rr_tlast s_rr_tuser* s_rr_tvalid
  s_ord_tdata* s_ord_tkeep* s_ord_tlast s_ord_tuser* s_ord_tvalid
  s_exe_tdata* s_exe_tkeep* s_exe_tlast s_exe_tvalid
  m_me_tready m_ses_tready m_rtx_tready
  ptp_time*
  psel penable pwrite paddr* pwdata* pstrb* pprot*
}]
set data_outputs [get_ports {
  s_fa_tready s_fb_tready s_rr_tready s_ord_tready s_exe_tready
  m_me_tdata* m_me_tkeep* m_me_tlast m_me_tvalid
  m_ses_tdata* m_ses_tkeep* m_ses_tlast m_ses_tuser* m_ses_tvalid
  m_rtx_tdata* m_rtx_tkeep* m_rtx_tlast m_rtx_tvalid
  pready prdata* pslverr
  irq
}]

# input and output budgets
# Every neighbour (MACs, session layer, matching engine, APB fabric, time
# counter) launches from and captures into a register on this clock, so each
# side of a port is given 30% of the period for its clock-to-output or setup
# and the top-level wire, and the block keeps the other 70%. The minimum
# values are the fastest clock-to-output of a neighbouring register and zero
# hold margin at its input, and only matter once hold is timed after clock
# tree synthesis.
set input_max [expr {0.30 * $clock_period}]
set input_min 20.0
set output_max [expr {0.30 * $clock_period}]
set output_min 0.0

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# exceptions
# rst_n is asserted asynchronously and released through the reset
# synchronizer, and its tree is not buffered before placement.
set_false_path -from [get_ports rst_n]

# kill_pin is asynchronous to clk and enters through two-flop synchronizers.
set_false_path -from [get_ports kill_pin*]
