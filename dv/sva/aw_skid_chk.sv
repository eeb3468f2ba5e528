module aw_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam int CAPACITY = 2;

  logic [WIDTH-1:0] held[$];

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}));

  // output held while stalled
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && !out_ready) |=> out_valid);

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid && !out_ready) |=> $stable(
      out_data
  ));

  // full throughput: a ready sink keeps the input open; in_ready resets low,
  // so the first cycle after reset is left out
  reg out_of_reset_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  a_throughput :
  assert property (@(posedge clk) disable iff (!rst_n) (out_of_reset_q && out_ready) |=> in_ready);

  // order and capacity against a queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held.delete();
    end else begin
      a_capacity :
      assert (held.size() <= CAPACITY)
      else $error("aw_skid_chk: %0d words held", held.size());

      a_valid_match :
      assert (out_valid == (held.size() != 0))
      else $error("aw_skid_chk: out_valid %b with %0d words held", out_valid, held.size());

      if (out_valid && out_ready) begin
        if (held.size() != 0) begin
          a_order :
          assert (out_data == held[0])
          else $error("aw_skid_chk: out_data %h, expected %h", out_data, held[0]);
          void'(held.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        held.push_back(in_data);
      end
    end
  end

endmodule
