interface aw_ctl_if (
    input logic clk
);
  logic rst_n;
  logic [1:0] kill_pin;
  logic [63:0] ptp_time;
  logic irq;
  // sequencer events, observed inside the block
  logic [2:0] seq_evt_valid;
  logic [23:0] seq_evt_code;
  logic [95:0] seq_evt_data;
  longint unsigned cycle;
  longint unsigned ps_base;
endinterface
