module aw_gls_known_chk (
    input logic clk,
    input logic rst_n,
    input logic s_fa_tready,
    input logic s_fb_tready,
    input logic s_rr_tready,
    input logic s_ord_tready,
    input logic s_exe_tready,
    input logic m_me_tvalid,
    input logic m_ses_tvalid,
    input logic m_rtx_tvalid,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  logic [10:0] control;
  int unsigned known_cycles = 0;

  assign control = {
    s_fa_tready,
    s_fb_tready,
    s_rr_tready,
    s_ord_tready,
    s_exe_tready,
    m_me_tvalid,
    m_ses_tvalid,
    m_rtx_tvalid,
    pready,
    pslverr,
    irq
  };

  // the netlist starts from unknown values, so this holds only if reset reaches
  // every register behind a control output
  a_control_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(control))
  else $error("control output unknown after reset: %b", control);

  always @(posedge clk) if (rst_n && !$isunknown(control)) known_cycles <= known_cycles + 1;

  final begin
    if (known_cycles == 0) $error("reset was never released, so the control outputs were not checked");
    else $display("control outputs known for %0d cycles after reset", known_cycles);
  end

endmodule
