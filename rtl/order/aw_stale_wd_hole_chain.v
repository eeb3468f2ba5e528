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

  integer entry;

  reg [N_ENTRY:0] chain_valid;
  reg [SLOT_IDX_W-1:0] chain_slot[0:N_ENTRY];

  always @(*) begin
    chain_valid[0] = head_valid_s4;
    chain_slot[0]  = head_slot_s4;
    for (entry = 1; entry <= N_ENTRY; entry = entry + 1) begin
      chain_valid[entry] = chain_valid[entry-1] && row_s4[chain_slot[entry-1]*SLOT_W+F_NEXT_VALID];
      chain_slot[entry]  = row_s4[chain_slot[entry-1]*SLOT_W+F_NEXT+:SLOT_IDX_W];
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < N_ENTRY; entry = entry + 1) begin
      upd_e_valid[entry] <= chain_valid[entry];
      upd_e_closing[entry] <= !row_s4[chain_slot[entry]*SLOT_W+F_OPEN];
      upd_e_thr[entry*AW_SEQ_W+:AW_SEQ_W] <= row_s4[chain_slot[entry]*SLOT_W+F_LOW+:AW_SEQ_W];
      upd_e_after_valid[entry] <= chain_valid[entry+1];
      upd_e_after_time[entry*AW_TIME_W+:AW_TIME_W] <=
          row_s4[chain_slot[entry+1]*SLOT_W+F_TIME+:AW_TIME_W];
    end
    upd_cur_valid <= head_valid_s4;
    upd_cur_time  <= row_s4[head_slot_s4*SLOT_W+F_TIME+:AW_TIME_W];
  end

endmodule
