package aw_top_pkg;
  typedef class aw_entry;
  typedef class aw_chan_watch;
  typedef class aw_tbl_model;
  typedef class aw_kill_model;

  `include "aw_order_model.sv"
  `include "aw_tbl_model.sv"
  `include "aw_kill_model.sv"
  `include "aw_top_agents.sv"
  `include "aw_top_sb.sv"
  `include "aw_top_env.sv"
  `include "aw_top_tests.sv"
  `include "aw_top_tests_order.sv"
  `include "aw_top_tests_ctl.sv"
  `include "aw_top_tests_stale.sv"
  `include "aw_top_tests_cov.sv"
  `include "aw_top_tests_park.sv"
  `include "aw_top_tests_slot.sv"
  `include "aw_top_tests_claim.sv"
  `include "aw_top_tests_replace.sv"
  `include "aw_top_tests_rx.sv"
  `include "aw_top_tests_stamp.sv"
  `include "aw_top_run.sv"
endpackage
