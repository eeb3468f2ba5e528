interface aw_hole_if (
    input logic clk
);
  logic valid;
  logic [2:0] code;
  logic [4:0] chan;
  logic [63:0] stamp;
  // watchdog open state per channel
  logic [31:0] open;
  logic [2047:0] since;
endinterface
