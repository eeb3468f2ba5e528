module aw_gap_slots_chk #(
    parameter integer NG = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NG-1:0] open_slot,
    input logic [NG-1:0] retry_slot,
    input logic [NG-1:0] slot_valid,
    input logic [NG-1:0] slot_owed,
    input logic [NG-1:0] slot_first,
    input logic [NG-1:0] slot_oldest,
    input logic [NG-1:0] owed_oldest,
    input logic [NG*NG-1:0] older
);

  function automatic logic order_ok(input logic [NG-1:0] valid, input logic [NG*NG-1:0] rows);
    order_ok = 1'b1;
    for (int i = 0; i < NG; i++) begin
      for (int j = 0; j < NG; j++) begin
        if (valid[i] && valid[j] && (i != j) && (rows[i*NG+j] == rows[j*NG+i])) begin
          order_ok = 1'b0;
        end
      end
    end
  endfunction

  // caller's side
  a_open_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(open_slot));

  a_open_free :
  assert property (@(posedge clk) disable iff (!rst_n) (open_slot & slot_valid) == '0);

  a_retry_open :
  assert property (@(posedge clk) disable iff (!rst_n) (retry_slot & ~slot_valid) == '0);

  // one gap per slot, in a strict age order
  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok(slot_valid, older));

  a_owed_open :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_owed & ~slot_valid) == '0);

  a_first_open :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_first & ~slot_valid) == '0);

  a_one_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(slot_oldest) && ((slot_valid == '0) || (slot_oldest != '0)));

  a_one_owed_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(owed_oldest) && ((slot_owed == '0) || (owed_oldest != '0)));

endmodule
