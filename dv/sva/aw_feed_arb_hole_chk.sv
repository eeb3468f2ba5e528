module aw_feed_arb_hole_chk (
    input logic clk,
    input logic rst_n,
    input logic [31:0] v_new,
    input logic [351:0] lo_new,
    input logic [351:0] hi_new,
    input logic upd,
    input logic do_reveal,
    input logic do_fill,
    input logic split,
    input logic full,
    input logic alloc_found,
    input logic [4:0] ops
);

  // records fill from index 0, lie in order and never touch
  always_ff @(posedge clk) begin
    if (rst_n && upd) begin
      for (int j = 0; j < 32; j++) begin
        if (v_new[j]) begin
          logic [10:0] lo_ofs;
          logic [10:0] hi_ofs;
          lo_ofs = lo_new[j*11+:11] - lo_new[10:0];
          hi_ofs = hi_new[j*11+:11] - lo_new[10:0];
          a_record_order :
          assert (lo_ofs <= hi_ofs && hi_ofs < 11'd1024)
          else
            $error("aw_feed_arb_hole_chk: record %0d [%0d, %0d] out of order", j, lo_ofs, hi_ofs);
          if (j > 0) begin
            logic [10:0] prev_hi;
            prev_hi = hi_new[(j-1)*11+:11] - lo_new[10:0];
            a_record_apart :
            assert (v_new[j-1] && prev_hi + 11'd1 < lo_ofs)
            else $error("aw_feed_arb_hole_chk: record %0d touches the one below", j);
          end
        end
      end
    end
  end

  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ops) <= 1);

  a_reveal_room :
  assert property (@(posedge clk) disable iff (!rst_n) do_reveal |-> (!full && alloc_found));

  a_split_room :
  assert property (@(posedge clk) disable iff (!rst_n) (do_fill && split) |-> !full);

endmodule
