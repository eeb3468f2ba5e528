interface aw_ctl_if (
    input logic clk
);
  logic rst_n;
  logic [1:0] kill_pin;
  logic [63:0] ptp_time;
  logic irq;
  longint unsigned cycle;
  longint unsigned ps_base;
endinterface
