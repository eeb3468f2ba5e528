interface aw_axis_if #(
    parameter int USER_W = 1
) (
    input logic clk
);
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic [USER_W-1:0] tuser;
  logic tvalid;
  logic tready;
endinterface
