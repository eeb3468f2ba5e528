interface aw_commit_if (
    input logic clk
);
  logic valid;
  logic [4:0] chan;
  logic [63:0] seq;
  logic [3:0] epoch;
  logic [15:0] inst;
  logic [2:0] op;
  logic unknown;
  logic last;
endinterface
