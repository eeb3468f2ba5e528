module aw_feed_arb_in_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] rx_desc_valid,
    input logic [2:0] in_ready,
    input logic ord_in_ready,
    input logic [2:0] seq_rx_room
);

  // a descriptor is never lost: every receiver that commits finds room
  for (genvar line = 0; line < 3; line++) begin : g_line
    a_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n) rx_desc_valid[line] |-> in_ready[line]);
  end

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) (|rx_desc_valid) |-> ord_in_ready);

  a_room_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(seq_rx_room));

endmodule
