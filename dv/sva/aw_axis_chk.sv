module aw_axis_chk #(
    parameter int PAYLOAD_WIDTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic tvalid,
    input logic tready,
    input logic [PAYLOAD_WIDTH-1:0] payload
);

  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid));

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) (tvalid && !tready) |=> tvalid);

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) (tvalid && !tready) |=> $stable(payload));

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready);

endmodule
