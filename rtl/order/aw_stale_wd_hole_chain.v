module aw_stale_wd_hole_chain (
    input wire clk,

    // new row and head at stage 4
    input wire [6431:0] row_s4,
    input wire head_valid_s4,
    input wire [4:0] head_slot_s4,

    // head chain for the output side
    output reg [3:0] upd_e_valid,
    output reg [3:0] upd_e_closing,
    output reg [255:0] upd_e_thr,
    output reg [3:0] upd_e_after_valid,
    output reg [255:0] upd_e_after_time,
    output reg upd_cur_valid,
    output reg [63:0] upd_cur_time
);

  `include "aw_defs.vh"
  `include "aw_wd_hole.vh"

  integer slot;
  integer entry;

  // slot fields of the row
  reg [N_SLOT-1:0] open;
  reg [N_SLOT-1:0] next_valid;
  reg [N_SLOT-1:0] next_hot[0:N_SLOT-1];
  reg [N_SLOT-1:0] next2_valid;
  reg [N_SLOT-1:0] next2_hot[0:N_SLOT-1];

  // chain entries as one-hot slot vectors
  reg [N_SLOT-1:0] chain_hot[0:N_ENTRY];
  reg [N_ENTRY:0] chain_valid;
  reg [N_ENTRY-1:0] entry_closing;
  reg [AW_SEQ_W-1:0] entry_thr[0:N_ENTRY-1];
  reg [AW_TIME_W-1:0] entry_after_time[0:N_ENTRY-1];
  reg [AW_TIME_W-1:0] head_time;

  // one step and two steps along the next fields from a one-hot slot
  function [N_SLOT-1:0] hop;
    input [N_SLOT-1:0] from;
    integer index;
    begin
      hop = {N_SLOT{1'b0}};
      for (index = 0; index < N_SLOT; index = index + 1) begin
        hop = hop | ({N_SLOT{from[index]}} & next_hot[index]);
      end
    end
  endfunction

  function [N_SLOT-1:0] hop2;
    input [N_SLOT-1:0] from;
    integer index;
    begin
      hop2 = {N_SLOT{1'b0}};
      for (index = 0; index < N_SLOT; index = index + 1) begin
        hop2 = hop2 | ({N_SLOT{from[index]}} & next2_hot[index]);
      end
    end
  endfunction

  // The walk keeps every slot index one-hot, so that each step is one AND-OR
  // over the row, and the successor two steps on is formed for every slot in
  // parallel. Entries 2 to 4 then take one step each from entries 0 to 2, so
  // the last entry is three steps deep rather than four. An index past the
  // end of the chain still follows the next field, as a binary walk would.
  always @(*) begin
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      open[slot] = row_s4[slot*SLOT_W+F_OPEN];
      next_valid[slot] = row_s4[slot*SLOT_W+F_NEXT_VALID];
      next_hot[slot] = SLOT_ONE << row_s4[slot*SLOT_W+F_NEXT+:SLOT_IDX_W];
    end
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      next2_hot[slot]   = hop(next_hot[slot]);
      next2_valid[slot] = next_valid[slot] && |(next_hot[slot] & next_valid);
    end

    chain_hot[0]   = SLOT_ONE << head_slot_s4;
    chain_hot[1]   = hop(chain_hot[0]);
    chain_hot[2]   = hop2(chain_hot[0]);
    chain_hot[3]   = hop2(chain_hot[1]);
    chain_hot[4]   = hop2(chain_hot[2]);
    chain_valid[0] = head_valid_s4;
    chain_valid[1] = chain_valid[0] && |(chain_hot[0] & next_valid);
    chain_valid[2] = chain_valid[0] && |(chain_hot[0] & next2_valid);
    chain_valid[3] = chain_valid[1] && |(chain_hot[1] & next2_valid);
    chain_valid[4] = chain_valid[2] && |(chain_hot[2] & next2_valid);
  end

  // fields of the chain slots
  always @(*) begin
    head_time = {AW_TIME_W{1'b0}};
    for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
      head_time = head_time |
          ({AW_TIME_W{chain_hot[0][slot]}} & row_s4[slot*SLOT_W+F_TIME+:AW_TIME_W]);
    end
    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      entry_closing[entry] = ~|(chain_hot[entry] & open);
      entry_thr[entry] = {AW_SEQ_W{1'b0}};
      entry_after_time[entry] = {AW_TIME_W{1'b0}};
      for (slot = 0; slot < N_SLOT; slot = slot + 1) begin
        entry_thr[entry] = entry_thr[entry] |
            ({AW_SEQ_W{chain_hot[entry][slot]}} & row_s4[slot*SLOT_W+F_LOW+:AW_SEQ_W]);
        entry_after_time[entry] = entry_after_time[entry] |
            ({AW_TIME_W{chain_hot[entry+1][slot]}} & row_s4[slot*SLOT_W+F_TIME+:AW_TIME_W]);
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      upd_e_valid[entry] <= chain_valid[entry];
      upd_e_closing[entry] <= entry_closing[entry];
      upd_e_thr[entry*AW_SEQ_W+:AW_SEQ_W] <= entry_thr[entry];
      upd_e_after_valid[entry] <= chain_valid[entry+1];
      upd_e_after_time[entry*AW_TIME_W+:AW_TIME_W] <= entry_after_time[entry];
    end
    upd_cur_valid <= head_valid_s4;
    upd_cur_time  <= head_time;
  end

endmodule
