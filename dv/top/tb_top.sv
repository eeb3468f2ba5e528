`timescale 1ns / 1ps

`ifndef AW_N_INST
`define AW_N_INST 16384
`endif
`ifndef AW_BUF_CELLS
`define AW_BUF_CELLS 4096
`endif

module tb_top;
  import aw_top_pkg::*;

  parameter int N_INST = `AW_N_INST;
  parameter int BUF_CELLS = `AW_BUF_CELLS;

  logic clk = 1'b0;
  longint unsigned ptp_ps;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 3000000;

  always #1.28 clk = ~clk;

  aw_ctl_if ctl (.clk(clk));
  aw_axis_if #(.USER_W(1)) fa_if (.clk(clk));
  aw_axis_if #(.USER_W(1)) fb_if (.clk(clk));
  aw_axis_if #(.USER_W(1)) rr_if (.clk(clk));
  aw_axis_if #(.USER_W(6)) ord_if (.clk(clk));
  aw_axis_if #(.USER_W(1)) exe_if (.clk(clk));
  aw_axis_if #(.USER_W(1)) me_if (.clk(clk));
  aw_axis_if #(.USER_W(6)) ses_if (.clk(clk));
  aw_axis_if #(.USER_W(1)) rtx_if (.clk(clk));
  aw_apb_if apb_if (.clk(clk));
  aw_commit_if cm_if (.clk(clk));
  aw_hole_if hole_if (.clk(clk));

  // time of day: 2.56 ns per cycle, kept in picoseconds, with any steps a test schedules
  initial begin
    ptp_ps = ((64'd1 << 40) + 64'($urandom) * 64'd1024 + 64'($urandom_range(0, 999))) * 64'd1000;
    ctl.ps_base = ptp_ps;
  end

  always @(posedge clk) begin
    ptp_ps <= ptp_ps + 64'd2560 + 64'(aw_time::step_at(longint'(cycle) + 1));
    cycle  <= cycle + 1;
  end

  assign ctl.ptp_time = ptp_ps / 64'd1000;
  assign ctl.cycle = cycle;

  // asserted with an edge at time zero, released by the test
  initial begin
    ctl.rst_n = 1'b1;
    ctl.kill_pin = 2'b00;
    #0;
    ctl.rst_n = 1'b0;
  end

  aw_ptr_top #(
      .N_INST(N_INST),
      .BUF_CELLS(BUF_CELLS)
  ) dut (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .s_fa_tdata(fa_if.tdata),
      .s_fa_tkeep(fa_if.tkeep),
      .s_fa_tlast(fa_if.tlast),
      .s_fa_tuser(fa_if.tuser),
      .s_fa_tvalid(fa_if.tvalid),
      .s_fa_tready(fa_if.tready),
      .s_fb_tdata(fb_if.tdata),
      .s_fb_tkeep(fb_if.tkeep),
      .s_fb_tlast(fb_if.tlast),
      .s_fb_tuser(fb_if.tuser),
      .s_fb_tvalid(fb_if.tvalid),
      .s_fb_tready(fb_if.tready),
      .s_rr_tdata(rr_if.tdata),
      .s_rr_tkeep(rr_if.tkeep),
      .s_rr_tlast(rr_if.tlast),
      .s_rr_tuser(rr_if.tuser),
      .s_rr_tvalid(rr_if.tvalid),
      .s_rr_tready(rr_if.tready),
      .s_ord_tdata(ord_if.tdata),
      .s_ord_tkeep(ord_if.tkeep),
      .s_ord_tlast(ord_if.tlast),
      .s_ord_tuser(ord_if.tuser),
      .s_ord_tvalid(ord_if.tvalid),
      .s_ord_tready(ord_if.tready),
      .s_exe_tdata(exe_if.tdata),
      .s_exe_tkeep(exe_if.tkeep),
      .s_exe_tlast(exe_if.tlast),
      .s_exe_tvalid(exe_if.tvalid),
      .s_exe_tready(exe_if.tready),
      .ptp_time(ctl.ptp_time),
      .kill_pin(ctl.kill_pin),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .paddr(apb_if.paddr),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pprot(apb_if.pprot),
      .pready(apb_if.pready),
      .prdata(apb_if.prdata),
      .pslverr(apb_if.pslverr),
      .m_me_tdata(me_if.tdata),
      .m_me_tkeep(me_if.tkeep),
      .m_me_tlast(me_if.tlast),
      .m_me_tvalid(me_if.tvalid),
      .m_me_tready(me_if.tready),
      .m_ses_tdata(ses_if.tdata),
      .m_ses_tkeep(ses_if.tkeep),
      .m_ses_tlast(ses_if.tlast),
      .m_ses_tuser(ses_if.tuser),
      .m_ses_tvalid(ses_if.tvalid),
      .m_ses_tready(ses_if.tready),
      .m_rtx_tdata(rtx_if.tdata),
      .m_rtx_tkeep(rtx_if.tkeep),
      .m_rtx_tlast(rtx_if.tlast),
      .m_rtx_tvalid(rtx_if.tvalid),
      .m_rtx_tready(rtx_if.tready),
      .irq(ctl.irq)
  );

  // commit interface at the table
  assign cm_if.valid = dut.u_inst_tbl.tbl_cm_valid;
  assign cm_if.chan = dut.u_inst_tbl.tbl_cm_chan;
  assign cm_if.seq = dut.u_inst_tbl.tbl_cm_seq;
  assign cm_if.epoch = dut.u_inst_tbl.tbl_cm_epoch;
  assign cm_if.inst = dut.u_inst_tbl.tbl_cm_inst;
  assign cm_if.op = dut.u_inst_tbl.tbl_cm_op;
  assign cm_if.unknown = dut.u_inst_tbl.tbl_cm_unknown;
  assign cm_if.last = dut.u_inst_tbl.tbl_cm_last;

  // hole event input of the watchdog, for its set-aside records
  assign hole_if.valid = dut.seq_hole_valid;
  assign hole_if.code = dut.seq_hole_code;
  assign hole_if.chan = dut.seq_hole_chan;
  assign hole_if.stamp = dut.seq_hole_time;
  assign hole_if.open = dut.wd_open;
  assign hole_if.since = dut.wd_since;

  assign ctl.seq_evt_valid = dut.seq_evt_valid;
  assign ctl.seq_evt_code = dut.seq_evt_code;
  assign ctl.seq_evt_data = dut.seq_evt_data;

  aw_top_cov cov (.*);

  always @(posedge clk) if (cycle > max_cycles) $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);

  initial begin
    aw_env env;
    aw_feed_pkg::aw_feed_env feed;
    string name;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    feed = new(fa_if, fb_if, rr_if, cm_if);
    feed.apb_vif = apb_if;
    feed.ctl = ctl;
    feed.rtx = rtx_if;
    feed.n_inst = N_INST;
    env = new(fa_if, fb_if, rr_if, ord_if, exe_if, me_if, ses_if, rtx_if, apb_if, cm_if, ctl, N_INST, BUF_CELLS);
    env.feed_env = feed;
    env.hole = hole_if;

    // feed tests run the feed environment alone, with the other inputs idle
    if (name.len() > 5 && name.substr(0, 4) == "feed_") aw_feed_pkg::aw_feed_tests::run(name, feed);
    else aw_run_test(name, env);
    $finish;
  end
endmodule
