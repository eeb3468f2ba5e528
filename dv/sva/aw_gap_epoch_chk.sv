module aw_gap_epoch_chk (
    input logic clk,
    input logic rst_n,
    input logic tbl_sweep_pass,
    input logic adv_valid,
    input logic [4:0] adv_chan,
    input logic [127:0] seq_chan_epoch,
    input logic [31:0] seq_rsy_pend
);

  `include "aw_defs.vh"

  // Each owed advance is tagged with the number of passes that ended before
  // it was owed. The budget is refilled after every pass, so every owed
  // advance must be made within AW_EPOCH_OWED_MAX cycles of the second pass
  // that ends after it was owed. An advance shows in the epoch one cycle
  // late, so the checker follows the block one cycle behind.
  longint unsigned cycle;
  int unsigned passes;
  longint unsigned pass_cycle[int unsigned];
  int unsigned owed_tag[AW_N_CHAN][$];
  logic [AW_N_CHAN*AW_EPOCH_W-1:0] epoch_last;
  logic [AW_N_CHAN-1:0] request_last;
  logic pass_last;
  logic [AW_N_CHAN-1:0] late;
  logic [AW_N_CHAN-1:0] unowed;
  logic [AW_N_CHAN-1:0] pend_wrong;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      passes = 0;
      pass_cycle.delete();
      foreach (owed_tag[chan]) owed_tag[chan].delete();
      epoch_last = '0;
      request_last = '0;
      pass_last = 1'b0;
      late <= '0;
      unowed <= '0;
      pend_wrong <= '0;
    end else begin
      // cycle - 1: its requests and pass, and the advances it made
      if (cycle != 0) begin
        for (int chan = 0; chan < AW_N_CHAN; chan++) begin
          logic advanced;
          advanced = (seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] !=
                      epoch_last[chan*AW_EPOCH_W+:AW_EPOCH_W]);
          unowed[chan] <= 1'b0;
          if (advanced && (owed_tag[chan].size() != 0)) begin
            void'(owed_tag[chan].pop_front());
            if (request_last[chan]) owed_tag[chan].push_back(passes);
          end else if (advanced) begin
            unowed[chan] <= !request_last[chan];
          end else if (request_last[chan] && (owed_tag[chan].size() < AW_EPOCH_OWED_MAX)) begin
            owed_tag[chan].push_back(passes);
          end
        end
        if (pass_last) begin
          passes++;
          pass_cycle[passes] = cycle - 1;
        end
        for (int chan = 0; chan < AW_N_CHAN; chan++) begin
          late[chan] <= (owed_tag[chan].size() != 0) && pass_cycle.exists(owed_tag[chan][0] + 2) &&
              (cycle - 1 >= pass_cycle[owed_tag[chan][0]+2] + AW_EPOCH_OWED_MAX);
          pend_wrong[chan] <= (seq_rsy_pend[chan] != (owed_tag[chan].size() != 0));
        end
      end

      epoch_last = seq_chan_epoch;
      for (int chan = 0; chan < AW_N_CHAN; chan++) begin
        request_last[chan] = adv_valid && (adv_chan == chan);
      end
      pass_last = tbl_sweep_pass;
      cycle++;
    end
  end

  a_owed_advance_bound :
  assert property (@(posedge clk) disable iff (!rst_n) late == '0);

  a_advance_requested :
  assert property (@(posedge clk) disable iff (!rst_n) unowed == '0);

  a_pend_owed :
  assert property (@(posedge clk) disable iff (!rst_n) pend_wrong == '0);

  c_advance_owed :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rsy_pend != '0);

endmodule
