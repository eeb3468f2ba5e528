module aw_feed_arb_park_chk #(
    parameter int DEPTH = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic odd,
    input logic append,
    input logic divert,
    input logic pop,
    input logic [$clog2(DEPTH):0] fill_q,
    input logic [$clog2(DEPTH)-1:0] wr_ptr_q,
    input logic [$clog2(DEPTH)-1:0] rd_ptr_q,
    input logic [10:0] count_flat[32],
    input logic [31:0] blocked_q,
    input logic [31:0] in_chan_sel,
    input logic [31:0] chan_sel_s2,
    input logic in_div,
    input logic in_twin,
    input logic head_issue,
    input logic use_in,
    input logic use_rep,
    input logic head_drop,
    input logic [31:0] head_chan_sel,
    input logic [63:0] head_seq,
    input logic [63:0] in_seq
);

  localparam int AW = $clog2(DEPTH);

  // store handshake
  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n) append |-> (fill_q < DEPTH));

  a_pop_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (fill_q != 0));

  a_divert_even :
  assert property (@(posedge clk) disable iff (!rst_n) divert |-> !odd);

  a_pop_odd :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> odd);

  // the per-channel counts add up to the fill
  logic [15:0] count_sum;
  always_comb begin
    count_sum = '0;
    for (int c = 0; c < 32; c++) count_sum += 16'(count_flat[c]);
  end

  a_fill_sum :
  assert property (@(posedge clk) disable iff (!rst_n) count_sum == 16'(fill_q));

  // no slot for a blocked channel's replay, and no intake descriptor passes a
  // deferred one of its channel
  a_replay_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_issue && use_rep) |-> ((head_chan_sel & blocked_q) == 32'd0));

  // a feed A entry with its twin flag always leaves room for the twin
  a_twin_room :
  assert property (@(posedge clk) disable iff (!rst_n) (append && in_twin) |-> (fill_q < DEPTH - 1));

  a_intake_undiverted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_issue && use_in && !head_drop) |-> !in_div);

  // every channel's entries leave in the order they entered, and the replay
  // popped is exactly the entry at the read pointer
  logic [15:0] serial_in[32];
  logic [15:0] serial_out[32];
  logic [15:0] tag[DEPTH];
  logic [63:0] tag_seq[DEPTH];
  logic [63:0] replay_seq_s2;
  logic order_ok;
  logic entry_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 32; c++) begin
        serial_in[c]  <= '0;
        serial_out[c] <= '0;
      end
      order_ok <= 1'b1;
      entry_ok <= 1'b1;
    end else begin
      order_ok <= 1'b1;
      entry_ok <= 1'b1;
      if (head_issue && use_rep) replay_seq_s2 <= head_seq;
      if (append) begin
        for (int c = 0; c < 32; c++) begin
          if (in_chan_sel[c]) begin
            tag[wr_ptr_q] <= serial_in[c];
            serial_in[c]  <= serial_in[c] + 16'd1;
          end
        end
        tag_seq[wr_ptr_q] <= in_seq;
      end
      if (pop) begin
        for (int c = 0; c < 32; c++) begin
          if (chan_sel_s2[c]) begin
            order_ok <= (tag[rd_ptr_q] == serial_out[c]);
            serial_out[c] <= serial_out[c] + 16'd1;
          end
        end
        entry_ok <= (tag_seq[rd_ptr_q] == replay_seq_s2);
      end
    end
  end

  a_park_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_park_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entry_ok);

  wire unused_chk;
  assign unused_chk = &{1'b0, AW};

endmodule
