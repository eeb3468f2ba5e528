module aw_inst_tbl_rmw #(
    parameter integer N_INST = 16384
) (
    clk,
    rst_n,
    cfg_class_band,
    seq_chan_epoch,
    tbl_apb_s0,
    tbl_sweep_s0,
    tbl_cmd_s0,
    tbl_type_s0,
    tbl_chan_s0,
    tbl_class_s0,
    tbl_epoch_s0,
    tbl_seq_s0,
    tbl_inst_s0,
    tbl_addr_s0,
    tbl_in_range_s0,
    tbl_last_s0,
    tbl_halt_s0,
    tbl_qty_nz_s0,
    tbl_bid_s0,
    tbl_ask_s0,
    tbl_ram_rd_data,
    tbl_valid_s6,
    tbl_wr_en,
    tbl_wr_addr,
    tbl_wr_data,
    tbl_apb_s6,
    tbl_sweep_s6,
    tbl_type_s6,
    tbl_chan_s6,
    tbl_epoch_s6,
    tbl_seq_s6,
    tbl_inst_s6,
    tbl_last_s6,
    tbl_unknown_s6
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);
  localparam integer EPOCHS_W = AW_N_CHAN * AW_EPOCH_W;

  // apb commands, any other value reads
  localparam [1:0] CMD_CONFIGURE = 2'd2;
  localparam [1:0] CMD_REMOVE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [AW_N_CLASS*AW_BAND_W-1:0] cfg_class_band;
  input wire [EPOCHS_W-1:0] seq_chan_epoch;

  // op issued at s0: an apb command, a sweep visit or a feed op
  input wire tbl_apb_s0;
  input wire tbl_sweep_s0;
  input wire [1:0] tbl_cmd_s0;
  input wire [AW_OP_W-1:0] tbl_type_s0;
  input wire [AW_CHAN_W-1:0] tbl_chan_s0;
  input wire [AW_CLASS_W-1:0] tbl_class_s0;
  input wire [AW_EPOCH_W-1:0] tbl_epoch_s0;
  input wire [AW_SEQ_W-1:0] tbl_seq_s0;
  input wire [AW_INST_ID_W-1:0] tbl_inst_s0;
  input wire [INST_W-1:0] tbl_addr_s0;
  input wire tbl_in_range_s0;
  input wire tbl_last_s0;
  input wire tbl_halt_s0;
  input wire tbl_qty_nz_s0;
  input wire [AW_PRICE_W-1:0] tbl_bid_s0;
  input wire [AW_PRICE_W-1:0] tbl_ask_s0;

  // ram read data of the s0 read, a cycle later
  input wire [AW_ENTRY_W-1:0] tbl_ram_rd_data;

  // write stage
  input wire tbl_valid_s6;
  output wire tbl_wr_en;
  output wire [INST_W-1:0] tbl_wr_addr;
  output wire [AW_ENTRY_W-1:0] tbl_wr_data;
  output reg tbl_apb_s6;
  output reg tbl_sweep_s6;
  output reg [AW_OP_W-1:0] tbl_type_s6;
  output reg [AW_CHAN_W-1:0] tbl_chan_s6;
  output reg [AW_EPOCH_W-1:0] tbl_epoch_s6;
  output reg [AW_SEQ_W-1:0] tbl_seq_s6;
  output reg [AW_INST_ID_W-1:0] tbl_inst_s6;
  output reg tbl_last_s6;
  output reg tbl_unknown_s6;

  // pipeline data
  reg tbl_apb_s1;
  reg tbl_apb_s2;
  reg tbl_apb_s3;
  reg tbl_apb_s4;
  reg tbl_apb_s5;
  reg tbl_sweep_s1;
  reg tbl_sweep_s2;
  reg tbl_sweep_s3;
  reg tbl_sweep_s4;
  reg tbl_sweep_s5;
  reg [1:0] tbl_cmd_s1;
  reg [1:0] tbl_cmd_s2;
  reg [1:0] tbl_cmd_s3;
  reg [1:0] tbl_cmd_s4;
  reg [1:0] tbl_cmd_s5;
  reg [AW_OP_W-1:0] tbl_type_s1;
  reg [AW_OP_W-1:0] tbl_type_s2;
  reg [AW_OP_W-1:0] tbl_type_s3;
  reg [AW_OP_W-1:0] tbl_type_s4;
  reg [AW_OP_W-1:0] tbl_type_s5;
  reg [AW_CHAN_W-1:0] tbl_chan_s1;
  reg [AW_CHAN_W-1:0] tbl_chan_s2;
  reg [AW_CHAN_W-1:0] tbl_chan_s3;
  reg [AW_CHAN_W-1:0] tbl_chan_s4;
  reg [AW_CHAN_W-1:0] tbl_chan_s5;
  reg [AW_CLASS_W-1:0] tbl_class_s1;
  reg [AW_CLASS_W-1:0] tbl_class_s2;
  reg [AW_CLASS_W-1:0] tbl_class_s3;
  reg [AW_CLASS_W-1:0] tbl_class_s4;
  reg [AW_CLASS_W-1:0] tbl_class_s5;
  reg [AW_EPOCH_W-1:0] tbl_epoch_s1;
  reg [AW_EPOCH_W-1:0] tbl_epoch_s2;
  reg [AW_EPOCH_W-1:0] tbl_epoch_s3;
  reg [AW_EPOCH_W-1:0] tbl_epoch_s4;
  reg [AW_EPOCH_W-1:0] tbl_epoch_s5;
  reg [AW_SEQ_W-1:0] tbl_seq_s1;
  reg [AW_SEQ_W-1:0] tbl_seq_s2;
  reg [AW_SEQ_W-1:0] tbl_seq_s3;
  reg [AW_SEQ_W-1:0] tbl_seq_s4;
  reg [AW_SEQ_W-1:0] tbl_seq_s5;
  reg [AW_INST_ID_W-1:0] tbl_inst_s1;
  reg [AW_INST_ID_W-1:0] tbl_inst_s2;
  reg [AW_INST_ID_W-1:0] tbl_inst_s3;
  reg [AW_INST_ID_W-1:0] tbl_inst_s4;
  reg [AW_INST_ID_W-1:0] tbl_inst_s5;
  reg [INST_W-1:0] tbl_addr_s1;
  reg [INST_W-1:0] tbl_addr_s2;
  reg [INST_W-1:0] tbl_addr_s3;
  reg [INST_W-1:0] tbl_addr_s4;
  reg [INST_W-1:0] tbl_addr_s5;
  reg [INST_W-1:0] tbl_addr_s6;
  reg tbl_in_range_s1;
  reg tbl_in_range_s2;
  reg tbl_last_s1;
  reg tbl_last_s2;
  reg tbl_last_s3;
  reg tbl_last_s4;
  reg tbl_last_s5;
  reg tbl_halt_s1;
  reg tbl_halt_s2;
  reg tbl_halt_s3;
  reg tbl_halt_s4;
  reg tbl_halt_s5;
  reg tbl_qty_nz_s1;
  reg [AW_PRICE_W-1:0] tbl_bid_s1;
  reg [AW_PRICE_W-1:0] tbl_bid_s2;
  reg [AW_PRICE_W-1:0] tbl_bid_s3;
  reg [AW_PRICE_W-1:0] tbl_bid_s4;
  reg [AW_PRICE_W-1:0] tbl_bid_s5;
  reg [AW_PRICE_W-1:0] tbl_ask_s1;
  reg [AW_PRICE_W-1:0] tbl_ask_s2;
  reg [AW_PRICE_W-1:0] tbl_ask_s3;
  reg [AW_PRICE_W-1:0] tbl_ask_s4;
  reg [AW_PRICE_W-1:0] tbl_ask_s5;
  reg tbl_qv_s2;
  reg tbl_qv_s3;
  reg tbl_qv_s4;
  reg tbl_qv_s5;
  reg tbl_known_s3;
  reg tbl_known_s4;
  reg tbl_known_s5;
  reg tbl_unknown_s3;
  reg tbl_unknown_s4;
  reg tbl_unknown_s5;
  reg tbl_write_s6;
  reg tbl_set_epoch_s6;
  reg tbl_set_stale_s6;
  reg tbl_sweep_mark_s6;

  // entry forwarding
  reg tbl_fwd_hit_s1;
  reg [AW_ENTRY_W-1:0] tbl_fwd_s1;
  reg tbl_fwd_hit_s2;
  reg [AW_ENTRY_W-1:0] tbl_fwd_s2;
  reg [AW_ENTRY_W-1:0] tbl_ram_s2;
  reg [AW_ENTRY_W-1:0] tbl_base_s3;
  reg [AW_ENTRY_W-1:0] tbl_base_s4;
  reg [AW_ENTRY_W-1:0] tbl_base_s5;
  reg [AW_ENTRY_W-1:0] tbl_entry_s6;

  wire tbl_hit_s0;
  wire tbl_hit_s1;
  wire tbl_hit_s2;
  wire tbl_hit_s3;
  wire tbl_hit_s4;
  wire tbl_hit_s5;

  // merge and compute
  wire [AW_ENTRY_W-1:0] tbl_base_s2;
  wire tbl_entry_op_s2;
  wire tbl_known_s2;
  wire [AW_CLASS_W-1:0] tbl_base_class_s2;
  wire [AW_BAND_W-1:0] tbl_frac_s2;
  wire tbl_qv_s1;
  wire [AW_PRICE_W-1:0] tbl_band_lo_s5;
  wire [AW_PRICE_W-1:0] tbl_band_hi_s5;
  wire [AW_ENTRY_W-1:0] tbl_base_eff_s5;
  wire tbl_quote_s5;
  wire tbl_status_s5;
  wire tbl_configure_s5;
  wire tbl_remove_s5;
  wire tbl_sweep_mark_s5;
  reg [AW_ENTRY_W-1:0] tbl_merged_s5;
  wire [AW_CHAN_W-1:0] tbl_entry_chan_s6;
  wire [AW_EPOCH_W-1:0] tbl_chan_epoch_s6;
  wire tbl_epoch_lags_s6;

  // write snoop per stage
  assign tbl_wr_en   = tbl_valid_s6 && tbl_write_s6;
  assign tbl_wr_addr = tbl_addr_s6;

  assign tbl_hit_s0  = tbl_wr_en && (tbl_wr_addr == tbl_addr_s0);
  assign tbl_hit_s1  = tbl_wr_en && (tbl_wr_addr == tbl_addr_s1);
  assign tbl_hit_s2  = tbl_wr_en && (tbl_wr_addr == tbl_addr_s2);
  assign tbl_hit_s3  = tbl_wr_en && (tbl_wr_addr == tbl_addr_s3);
  assign tbl_hit_s4  = tbl_wr_en && (tbl_wr_addr == tbl_addr_s4);
  assign tbl_hit_s5  = tbl_wr_en && (tbl_wr_addr == tbl_addr_s5);

  // s1: read issued, snoop the write of the read edge
  always @(posedge clk) begin
    tbl_apb_s1 <= tbl_apb_s0;
    tbl_sweep_s1 <= tbl_sweep_s0;
    tbl_cmd_s1 <= tbl_cmd_s0;
    tbl_type_s1 <= tbl_type_s0;
    tbl_chan_s1 <= tbl_chan_s0;
    tbl_class_s1 <= tbl_class_s0;
    tbl_epoch_s1 <= tbl_epoch_s0;
    tbl_seq_s1 <= tbl_seq_s0;
    tbl_inst_s1 <= tbl_inst_s0;
    tbl_addr_s1 <= tbl_addr_s0;
    tbl_in_range_s1 <= tbl_in_range_s0;
    tbl_last_s1 <= tbl_last_s0;
    tbl_halt_s1 <= tbl_halt_s0;
    tbl_qty_nz_s1 <= tbl_qty_nz_s0;
    tbl_bid_s1 <= tbl_bid_s0;
    tbl_ask_s1 <= tbl_ask_s0;
    tbl_fwd_hit_s1 <= tbl_hit_s0;
    tbl_fwd_s1 <= tbl_wr_data;
  end

  // quote valid
  assign tbl_qv_s1 = tbl_qty_nz_s1 && (tbl_bid_s1 != {AW_PRICE_W{1'b0}}) &&
      (tbl_ask_s1 != {AW_PRICE_W{1'b0}}) && (tbl_bid_s1 < tbl_ask_s1);

  // s2: ram data registered
  always @(posedge clk) begin
    tbl_apb_s2 <= tbl_apb_s1;
    tbl_sweep_s2 <= tbl_sweep_s1;
    tbl_cmd_s2 <= tbl_cmd_s1;
    tbl_type_s2 <= tbl_type_s1;
    tbl_chan_s2 <= tbl_chan_s1;
    tbl_class_s2 <= tbl_class_s1;
    tbl_epoch_s2 <= tbl_epoch_s1;
    tbl_seq_s2 <= tbl_seq_s1;
    tbl_inst_s2 <= tbl_inst_s1;
    tbl_addr_s2 <= tbl_addr_s1;
    tbl_in_range_s2 <= tbl_in_range_s1;
    tbl_last_s2 <= tbl_last_s1;
    tbl_halt_s2 <= tbl_halt_s1;
    tbl_bid_s2 <= tbl_bid_s1;
    tbl_ask_s2 <= tbl_ask_s1;
    tbl_qv_s2 <= tbl_qv_s1;
    tbl_ram_s2 <= tbl_ram_rd_data;
    tbl_fwd_hit_s2 <= tbl_hit_s1 || tbl_fwd_hit_s1;
    tbl_fwd_s2 <= tbl_hit_s1 ? tbl_wr_data : tbl_fwd_s1;
  end

  // unknown check and class fraction
  assign tbl_base_s2 = tbl_fwd_hit_s2 ? tbl_fwd_s2 : tbl_ram_s2;
  assign tbl_entry_op_s2 = !tbl_apb_s2 && !tbl_sweep_s2 && ((tbl_type_s2 == AW_OP_QUOTE) ||
      (tbl_type_s2 == AW_OP_STATUS) || (tbl_type_s2 == AW_OP_SNAPSHOT));
  assign tbl_known_s2 = tbl_in_range_s2 && tbl_base_s2[AW_ENT_CONFIGURED] &&
      (tbl_base_s2[AW_ENT_CHAN_LSB+:AW_CHAN_W] == tbl_chan_s2);
  assign tbl_base_class_s2 = tbl_base_s2[AW_ENT_CLASS_LSB+:AW_CLASS_W];
  assign tbl_frac_s2 = cfg_class_band[tbl_base_class_s2*AW_BAND_W+:AW_BAND_W];

  aw_inst_tbl_band u_band (
      .clk           (clk),
      .rst_n         (rst_n),
      .band_bid_px_s2(tbl_bid_s2),
      .band_ask_px_s2(tbl_ask_s2),
      .band_frac_s2  (tbl_frac_s2),
      .band_lo_s5    (tbl_band_lo_s5),
      .band_hi_s5    (tbl_band_hi_s5)
  );

  // s3 to s5: band multiply, entry snooped on every write
  always @(posedge clk) begin
    tbl_apb_s3 <= tbl_apb_s2;
    tbl_sweep_s3 <= tbl_sweep_s2;
    tbl_cmd_s3 <= tbl_cmd_s2;
    tbl_type_s3 <= tbl_type_s2;
    tbl_chan_s3 <= tbl_chan_s2;
    tbl_class_s3 <= tbl_class_s2;
    tbl_epoch_s3 <= tbl_epoch_s2;
    tbl_seq_s3 <= tbl_seq_s2;
    tbl_inst_s3 <= tbl_inst_s2;
    tbl_addr_s3 <= tbl_addr_s2;
    tbl_last_s3 <= tbl_last_s2;
    tbl_halt_s3 <= tbl_halt_s2;
    tbl_bid_s3 <= tbl_bid_s2;
    tbl_ask_s3 <= tbl_ask_s2;
    tbl_qv_s3 <= tbl_qv_s2;
    tbl_known_s3 <= tbl_entry_op_s2 && tbl_known_s2;
    tbl_unknown_s3 <= tbl_entry_op_s2 && !tbl_known_s2;
    tbl_base_s3 <= tbl_hit_s2 ? tbl_wr_data : tbl_base_s2;

    tbl_apb_s4 <= tbl_apb_s3;
    tbl_sweep_s4 <= tbl_sweep_s3;
    tbl_cmd_s4 <= tbl_cmd_s3;
    tbl_type_s4 <= tbl_type_s3;
    tbl_chan_s4 <= tbl_chan_s3;
    tbl_class_s4 <= tbl_class_s3;
    tbl_epoch_s4 <= tbl_epoch_s3;
    tbl_seq_s4 <= tbl_seq_s3;
    tbl_inst_s4 <= tbl_inst_s3;
    tbl_addr_s4 <= tbl_addr_s3;
    tbl_last_s4 <= tbl_last_s3;
    tbl_halt_s4 <= tbl_halt_s3;
    tbl_bid_s4 <= tbl_bid_s3;
    tbl_ask_s4 <= tbl_ask_s3;
    tbl_qv_s4 <= tbl_qv_s3;
    tbl_known_s4 <= tbl_known_s3;
    tbl_unknown_s4 <= tbl_unknown_s3;
    tbl_base_s4 <= tbl_hit_s3 ? tbl_wr_data : tbl_base_s3;

    tbl_apb_s5 <= tbl_apb_s4;
    tbl_sweep_s5 <= tbl_sweep_s4;
    tbl_cmd_s5 <= tbl_cmd_s4;
    tbl_type_s5 <= tbl_type_s4;
    tbl_chan_s5 <= tbl_chan_s4;
    tbl_class_s5 <= tbl_class_s4;
    tbl_epoch_s5 <= tbl_epoch_s4;
    tbl_seq_s5 <= tbl_seq_s4;
    tbl_inst_s5 <= tbl_inst_s4;
    tbl_addr_s5 <= tbl_addr_s4;
    tbl_last_s5 <= tbl_last_s4;
    tbl_halt_s5 <= tbl_halt_s4;
    tbl_bid_s5 <= tbl_bid_s4;
    tbl_ask_s5 <= tbl_ask_s4;
    tbl_qv_s5 <= tbl_qv_s4;
    tbl_known_s5 <= tbl_known_s4;
    tbl_unknown_s5 <= tbl_unknown_s4;
    tbl_base_s5 <= tbl_hit_s4 ? tbl_wr_data : tbl_base_s4;
  end

  // s5: merge into the latest entry
  assign tbl_base_eff_s5 = tbl_hit_s5 ? tbl_wr_data : tbl_base_s5;
  assign tbl_quote_s5 = !tbl_apb_s5 && tbl_known_s5 &&
      ((tbl_type_s5 == AW_OP_QUOTE) || (tbl_type_s5 == AW_OP_SNAPSHOT));
  assign tbl_status_s5 = !tbl_apb_s5 && tbl_known_s5 && ((tbl_type_s5 == AW_OP_QUOTE) ||
      (tbl_type_s5 == AW_OP_STATUS) || (tbl_type_s5 == AW_OP_SNAPSHOT));
  assign tbl_configure_s5 = tbl_apb_s5 && (tbl_cmd_s5 == CMD_CONFIGURE);
  assign tbl_remove_s5 = tbl_apb_s5 && (tbl_cmd_s5 == CMD_REMOVE);
  assign tbl_sweep_mark_s5 = tbl_sweep_s5 && tbl_base_eff_s5[AW_ENT_CONFIGURED];

  always @(*) begin
    tbl_merged_s5 = tbl_base_eff_s5;
    if (tbl_configure_s5 || tbl_remove_s5) begin
      tbl_merged_s5 = {AW_ENTRY_W{1'b0}};
    end
    if (tbl_configure_s5) begin
      tbl_merged_s5[AW_ENT_CONFIGURED] = 1'b1;
      tbl_merged_s5[AW_ENT_CHAN_LSB+:AW_CHAN_W] = tbl_chan_s5;
      tbl_merged_s5[AW_ENT_CLASS_LSB+:AW_CLASS_W] = tbl_class_s5;
    end
    if (tbl_quote_s5) begin
      tbl_merged_s5[AW_ENT_QUOTE_VALID] = tbl_qv_s5;
      tbl_merged_s5[AW_ENT_EPOCH_LSB+:AW_EPOCH_W] = tbl_epoch_s5;
      tbl_merged_s5[AW_ENT_BID_LSB+:AW_PRICE_W] = tbl_bid_s5;
      tbl_merged_s5[AW_ENT_ASK_LSB+:AW_PRICE_W] = tbl_ask_s5;
      tbl_merged_s5[AW_ENT_BAND_LO_LSB+:AW_PRICE_W] = tbl_band_lo_s5;
      tbl_merged_s5[AW_ENT_BAND_HI_LSB+:AW_PRICE_W] = tbl_band_hi_s5;
    end
    if (tbl_status_s5) begin
      tbl_merged_s5[AW_ENT_HALTED] = tbl_halt_s5;
    end
  end

  // s6: write stage
  always @(posedge clk) begin
    tbl_apb_s6 <= tbl_apb_s5;
    tbl_sweep_s6 <= tbl_sweep_s5;
    tbl_type_s6 <= tbl_type_s5;
    tbl_chan_s6 <= tbl_chan_s5;
    tbl_epoch_s6 <= tbl_epoch_s5;
    tbl_seq_s6 <= tbl_seq_s5;
    tbl_inst_s6 <= tbl_inst_s5;
    tbl_addr_s6 <= tbl_addr_s5;
    tbl_last_s6 <= tbl_last_s5;
    tbl_unknown_s6 <= tbl_unknown_s5;
    tbl_entry_s6 <= tbl_merged_s5;
    tbl_write_s6 <= tbl_quote_s5 || tbl_status_s5 || tbl_configure_s5 || tbl_remove_s5 ||
        tbl_sweep_mark_s5;
    tbl_set_epoch_s6 <= tbl_configure_s5;
    tbl_set_stale_s6 <= tbl_quote_s5;
    tbl_sweep_mark_s6 <= tbl_sweep_mark_s5;
  end

  // epoch and stale flag use the channel epoch of the write cycle itself. A
  // quote sets the flag from the compare and a sweep visit only sets it.
  assign tbl_entry_chan_s6 = tbl_entry_s6[AW_ENT_CHAN_LSB+:AW_CHAN_W];
  assign tbl_chan_epoch_s6 = seq_chan_epoch[tbl_entry_chan_s6*AW_EPOCH_W+:AW_EPOCH_W];
  assign tbl_epoch_lags_s6 = (tbl_entry_s6[AW_ENT_EPOCH_LSB+:AW_EPOCH_W] != tbl_chan_epoch_s6);

  assign tbl_wr_data[AW_ENT_STALE-1:0] = tbl_entry_s6[AW_ENT_STALE-1:0];
  assign tbl_wr_data[AW_ENT_STALE] = tbl_set_stale_s6 ? tbl_epoch_lags_s6 :
      (tbl_entry_s6[AW_ENT_STALE] || (tbl_sweep_mark_s6 && tbl_epoch_lags_s6));
  assign tbl_wr_data[AW_ENT_EPOCH_LSB+:AW_EPOCH_W] = tbl_set_epoch_s6 ? tbl_chan_epoch_s6 :
      tbl_entry_s6[AW_ENT_EPOCH_LSB+:AW_EPOCH_W];
  assign tbl_wr_data[AW_ENTRY_W-1:AW_ENT_CHAN_LSB] = tbl_entry_s6[AW_ENTRY_W-1:AW_ENT_CHAN_LSB];

endmodule
