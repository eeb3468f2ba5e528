module aw_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic [WIDTH-1:0] held[$];

  // occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_WIDTH'(DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_WIDTH'(DEPTH)) |-> !in_ready);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}));

  // output held while stalled
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && !out_ready) |=> out_valid);

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && !out_ready) |=> $stable(
      out_data
  ));

  // order and count against a queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held.delete();
    end else begin
      a_count_match :
      assert (int'(count) == held.size())
      else $error("aw_fifo_chk: count %0d, %0d words held", count, held.size());

      if (out_valid && out_ready) begin
        if (held.size() == 0) begin
          a_pop_empty :
          assert (0)
          else $error("aw_fifo_chk: pop with nothing held");
        end else begin
          a_order :
          assert (out_data == held[0])
          else $error("aw_fifo_chk: out_data %h, expected %h", out_data, held[0]);
          void'(held.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        held.push_back(in_data);
      end
    end
  end

endmodule
