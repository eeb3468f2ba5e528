module aw_inst_tbl #(
    parameter integer N_INST = 16384
) (
    clk,
    rst_n,
    tbl_init_done,
    cfg_class_band,
    seq_chan_epoch,
    dec_op_valid,
    tbl_op_ready,
    dec_op_type,
    dec_op_chan,
    dec_op_seq,
    dec_op_epoch,
    dec_op_inst,
    dec_op_status,
    dec_op_bid_px,
    dec_op_bid_qty,
    dec_op_ask_px,
    dec_op_ask_qty,
    dec_op_last,
    rp_tbl_rd_valid,
    rp_tbl_rd_inst,
    tbl_rp_rd_data,
    ctl_tbl_req_valid,
    tbl_ctl_req_ready,
    ctl_tbl_cmd,
    ctl_tbl_addr,
    ctl_tbl_chan,
    ctl_tbl_class,
    tbl_ctl_rsp_valid,
    tbl_ctl_rdata,
    tbl_cm_valid,
    tbl_cm_chan,
    tbl_cm_seq,
    tbl_cm_epoch,
    tbl_cm_inst,
    tbl_cm_op,
    tbl_cm_unknown,
    tbl_cm_last,
    tbl_sweep_pass
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);

  // apb commands, any other value reads
  localparam [1:0] CMD_CONFIGURE = 2'd2;
  localparam [1:0] CMD_REMOVE = 2'd3;

  // feed op as queued
  localparam integer OPQ_ASK_LSB = 0;
  localparam integer OPQ_BID_LSB = OPQ_ASK_LSB + AW_PRICE_W;
  localparam integer OPQ_INST_LSB = OPQ_BID_LSB + AW_PRICE_W;
  localparam integer OPQ_SEQ_LSB = OPQ_INST_LSB + AW_INST_ID_W;
  localparam integer OPQ_EPOCH_LSB = OPQ_SEQ_LSB + AW_SEQ_W;
  localparam integer OPQ_CHAN_LSB = OPQ_EPOCH_LSB + AW_EPOCH_W;
  localparam integer OPQ_TYPE_LSB = OPQ_CHAN_LSB + AW_CHAN_W;
  localparam integer OPQ_HALT = OPQ_TYPE_LSB + AW_OP_W;
  localparam integer OPQ_QTY_NZ = OPQ_HALT + 1;
  localparam integer OPQ_IN_RANGE = OPQ_QTY_NZ + 1;
  localparam integer OPQ_LAST = OPQ_IN_RANGE + 1;
  localparam integer OPQ_W = OPQ_LAST + 1;
  localparam integer OPQ_DEPTH = 3;
  localparam integer OPQ_COUNT_W = $clog2(OPQ_DEPTH + 1);

  // a configure or remove holds back the next read until its own write
  // edge, so that no later op computes with a stale channel or class.
  localparam integer CFG_BLOCK = 5;
  localparam integer BLOCK_W = 3;

  localparam integer EPOCHS_W = AW_N_CHAN * AW_EPOCH_W;
  localparam integer INST_LAST_INT = N_INST - 1;
  localparam [INST_W-1:0] INST_LAST = INST_LAST_INT[INST_W-1:0];
  localparam [AW_INST_ID_W:0] INST_COUNT = N_INST[AW_INST_ID_W:0];
  localparam integer SWEEP_DUE_AGE_INT = AW_TBL_SWEEP_DUE - 1;
  localparam [AW_TBL_SWEEP_AGE_W-1:0] SWEEP_DUE_AGE = SWEEP_DUE_AGE_INT[AW_TBL_SWEEP_AGE_W-1:0];

  input wire clk;
  input wire rst_n;
  output wire tbl_init_done;
  input wire [AW_N_CLASS*AW_BAND_W-1:0] cfg_class_band;
  input wire [EPOCHS_W-1:0] seq_chan_epoch;
  input wire dec_op_valid;
  output wire tbl_op_ready;
  input wire [AW_OP_W-1:0] dec_op_type;
  input wire [AW_CHAN_W-1:0] dec_op_chan;
  input wire [AW_SEQ_W-1:0] dec_op_seq;
  input wire [AW_EPOCH_W-1:0] dec_op_epoch;
  input wire [AW_INST_ID_W-1:0] dec_op_inst;
  input wire [AW_STATUS_W-1:0] dec_op_status;
  input wire [AW_PRICE_W-1:0] dec_op_bid_px;
  input wire [AW_QTY_W-1:0] dec_op_bid_qty;
  input wire [AW_PRICE_W-1:0] dec_op_ask_px;
  input wire [AW_QTY_W-1:0] dec_op_ask_qty;
  input wire dec_op_last;
  input wire rp_tbl_rd_valid;
  input wire [INST_W-1:0] rp_tbl_rd_inst;
  output reg [AW_ENTRY_W-1:0] tbl_rp_rd_data;
  input wire ctl_tbl_req_valid;
  output wire tbl_ctl_req_ready;
  input wire [1:0] ctl_tbl_cmd;
  input wire [INST_W-1:0] ctl_tbl_addr;
  input wire [AW_CHAN_W-1:0] ctl_tbl_chan;
  input wire [AW_CLASS_W-1:0] ctl_tbl_class;
  output reg tbl_ctl_rsp_valid;
  output reg [AW_ENTRY_W-1:0] tbl_ctl_rdata;
  output reg tbl_cm_valid;
  output reg [AW_CHAN_W-1:0] tbl_cm_chan;
  output reg [AW_SEQ_W-1:0] tbl_cm_seq;
  output reg [AW_EPOCH_W-1:0] tbl_cm_epoch;
  output reg [AW_INST_ID_W-1:0] tbl_cm_inst;
  output reg [AW_OP_W-1:0] tbl_cm_op;
  output reg tbl_cm_unknown;
  output reg tbl_cm_last;
  output wire tbl_sweep_pass;

  // init
  reg tbl_init_busy_q;
  reg tbl_init_done_q;
  reg [INST_W-1:0] tbl_init_addr_q;

  // apb request
  reg tbl_apb_ready_q;
  reg tbl_apb_busy_q;
  reg tbl_apb_pend_q;
  reg [1:0] tbl_apb_cmd_q;
  reg [INST_W-1:0] tbl_apb_addr_q;
  reg [AW_CHAN_W-1:0] tbl_apb_chan_q;
  reg [AW_CLASS_W-1:0] tbl_apb_class_q;
  reg [BLOCK_W-1:0] tbl_block_q;

  // feed op queue
  wire [OPQ_W-1:0] tbl_opq_in;
  wire tbl_opq_in_ready;
  wire tbl_opq_out_valid;
  wire [OPQ_W-1:0] tbl_opq_out;
  wire [OPQ_COUNT_W-1:0] tbl_opq_count_unused;
  wire tbl_op_in_range;

  // issue, s0
  wire tbl_issue_ok_s0;
  wire tbl_issue_apb_s0;
  wire tbl_issue_feed_s0;
  wire tbl_issue_s0;
  wire [AW_OP_W-1:0] tbl_type_s0;
  wire tbl_in_range_s0;
  wire tbl_entry_op_s0;
  wire tbl_apb_modify_s0;
  wire tbl_read_s0;
  wire [INST_W-1:0] tbl_addr_s0;

  // ram ports
  wire tbl_ram_rd_en;
  wire [INST_W-1:0] tbl_ram_rd_addr;
  wire [AW_ENTRY_W-1:0] tbl_ram_rd_data;
  wire tbl_wr_en;
  wire [INST_W-1:0] tbl_wr_addr;
  wire [AW_ENTRY_W-1:0] tbl_wr_data;
  wire tbl_ram_wr_en;
  wire [INST_W-1:0] tbl_ram_wr_addr;
  wire [AW_ENTRY_W-1:0] tbl_ram_wr_data;

  // pipeline control, s1 to s6
  reg tbl_valid_s1;
  reg tbl_valid_s2;
  reg tbl_valid_s3;
  reg tbl_valid_s4;
  reg tbl_valid_s5;
  reg tbl_valid_s6;

  // pipeline data at issue and at the write stage
  wire tbl_apb_s0;
  wire tbl_sweep_s0;
  wire tbl_last_s0;
  wire [AW_CHAN_W-1:0] tbl_chan_s0;
  wire tbl_apb_s6;
  wire tbl_sweep_s6;
  wire [AW_OP_W-1:0] tbl_type_s6;
  wire [AW_CHAN_W-1:0] tbl_chan_s6;
  wire [AW_EPOCH_W-1:0] tbl_epoch_s6;
  wire [AW_SEQ_W-1:0] tbl_seq_s6;
  wire [AW_INST_ID_W-1:0] tbl_inst_s6;
  wire tbl_last_s6;
  wire tbl_unknown_s6;

  // sweep
  reg [AW_TBL_SWEEP_AGE_W-1:0] tbl_sweep_age_q;
  reg tbl_sweep_due_q;
  wire tbl_issue_sweep_s0;
  wire [INST_W-1:0] tbl_sweep_addr;
  wire tbl_sweep_last;
  reg tbl_sweep_pass_q;

  // order read
  reg tbl_rp_valid_s1;
  reg tbl_rp_fwd_hit_s1;
  reg [AW_ENTRY_W-1:0] tbl_rp_fwd_s1;
  reg tbl_rp_valid_s2;
  reg tbl_rp_fwd_hit_s2;
  reg [AW_ENTRY_W-1:0] tbl_rp_fwd_s2;
  reg [AW_ENTRY_W-1:0] tbl_rp_ram_s2;
  wire tbl_rp_hit_s0;

  // init pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_init_busy_q <= 1'b1;
      tbl_init_done_q <= 1'b0;
      tbl_init_addr_q <= {INST_W{1'b0}};
    end else begin
      if (tbl_init_busy_q) begin
        tbl_init_addr_q <= tbl_init_addr_q + 1'b1;
        if (tbl_init_addr_q == INST_LAST) begin
          tbl_init_busy_q <= 1'b0;
        end
      end
      tbl_init_done_q <= !tbl_init_busy_q;
    end
  end

  assign tbl_init_done = tbl_init_done_q;

  // feed op queue
  assign tbl_op_in_range = ({1'b0, dec_op_inst} < INST_COUNT);

  assign tbl_opq_in[OPQ_ASK_LSB+:AW_PRICE_W] = dec_op_ask_px;
  assign tbl_opq_in[OPQ_BID_LSB+:AW_PRICE_W] = dec_op_bid_px;
  assign tbl_opq_in[OPQ_INST_LSB+:AW_INST_ID_W] = dec_op_inst;
  assign tbl_opq_in[OPQ_SEQ_LSB+:AW_SEQ_W] = dec_op_seq;
  assign tbl_opq_in[OPQ_EPOCH_LSB+:AW_EPOCH_W] = dec_op_epoch;
  assign tbl_opq_in[OPQ_CHAN_LSB+:AW_CHAN_W] = dec_op_chan;
  assign tbl_opq_in[OPQ_TYPE_LSB+:AW_OP_W] = dec_op_type;
  assign tbl_opq_in[OPQ_HALT] = (dec_op_status == AW_STATUS_HALTED);
  assign tbl_opq_in[OPQ_QTY_NZ] = (dec_op_bid_qty != {AW_QTY_W{1'b0}}) &&
      (dec_op_ask_qty != {AW_QTY_W{1'b0}});
  assign tbl_opq_in[OPQ_IN_RANGE] = tbl_op_in_range;
  assign tbl_opq_in[OPQ_LAST] = dec_op_last;

  assign tbl_op_ready = tbl_opq_in_ready && tbl_init_done_q;

  aw_fifo #(
      .DEPTH(OPQ_DEPTH),
      .WIDTH(OPQ_W)
  ) u_opq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_op_valid && tbl_op_ready),
      .in_ready (tbl_opq_in_ready),
      .in_data  (tbl_opq_in),
      .out_valid(tbl_opq_out_valid),
      .out_ready(tbl_issue_feed_s0),
      .out_data (tbl_opq_out),
      .count    (tbl_opq_count_unused)
  );

  // apb request, one at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_apb_ready_q <= 1'b0;
      tbl_apb_busy_q  <= 1'b0;
      tbl_apb_pend_q  <= 1'b0;
    end else begin
      if (ctl_tbl_req_valid && tbl_apb_ready_q) begin
        tbl_apb_busy_q  <= 1'b1;
        tbl_apb_pend_q  <= 1'b1;
        tbl_apb_ready_q <= 1'b0;
      end else begin
        if (tbl_issue_apb_s0) begin
          tbl_apb_pend_q <= 1'b0;
        end
        if (tbl_valid_s6 && tbl_apb_s6) begin
          tbl_apb_busy_q <= 1'b0;
        end
        tbl_apb_ready_q <= tbl_init_done_q && !tbl_apb_busy_q;
      end
    end
  end

  assign tbl_ctl_req_ready = tbl_apb_ready_q;

  always @(posedge clk) begin
    if (ctl_tbl_req_valid && tbl_apb_ready_q) begin
      tbl_apb_cmd_q   <= ctl_tbl_cmd;
      tbl_apb_addr_q  <= ctl_tbl_addr;
      tbl_apb_chan_q  <= ctl_tbl_chan;
      tbl_apb_class_q <= ctl_tbl_class;
    end
  end

  // issue: the order read owns the read port in its cycle, then a sweep
  // that is due, then apb, then feed, and the sweep takes any slot left over
  assign tbl_issue_ok_s0 = tbl_init_done_q && !rp_tbl_rd_valid && (tbl_block_q == {BLOCK_W{1'b0}});
  assign tbl_sweep_s0 = tbl_sweep_due_q || (!tbl_apb_pend_q && !tbl_opq_out_valid);
  assign tbl_apb_s0 = tbl_apb_pend_q && !tbl_sweep_due_q;
  assign tbl_issue_apb_s0 = tbl_issue_ok_s0 && tbl_apb_s0;
  assign tbl_issue_feed_s0 = tbl_issue_ok_s0 && !tbl_sweep_s0 && !tbl_apb_s0;
  assign tbl_issue_sweep_s0 = tbl_issue_ok_s0 && tbl_sweep_s0;
  assign tbl_issue_s0 = tbl_issue_apb_s0 || tbl_issue_feed_s0 || tbl_issue_sweep_s0;

  assign tbl_type_s0 = tbl_opq_out[OPQ_TYPE_LSB+:AW_OP_W];
  assign tbl_in_range_s0 = tbl_apb_s0 || tbl_opq_out[OPQ_IN_RANGE];
  assign tbl_entry_op_s0 = (tbl_type_s0 == AW_OP_QUOTE) || (tbl_type_s0 == AW_OP_STATUS) ||
      (tbl_type_s0 == AW_OP_SNAPSHOT);
  assign tbl_apb_modify_s0 = (tbl_apb_cmd_q == CMD_CONFIGURE) || (tbl_apb_cmd_q == CMD_REMOVE);
  assign tbl_addr_s0 = tbl_apb_s0 ? tbl_apb_addr_q :
      (tbl_sweep_s0 ? tbl_sweep_addr : tbl_opq_out[OPQ_INST_LSB+:INST_W]);
  assign tbl_read_s0 = tbl_issue_apb_s0 ? !tbl_apb_modify_s0 :
      ((tbl_issue_feed_s0 && tbl_opq_out[OPQ_IN_RANGE] && tbl_entry_op_s0) || tbl_issue_sweep_s0);
  assign tbl_last_s0 = tbl_sweep_s0 ? tbl_sweep_last : tbl_opq_out[OPQ_LAST];
  assign tbl_chan_s0 = tbl_apb_s0 ? tbl_apb_chan_q : tbl_opq_out[OPQ_CHAN_LSB+:AW_CHAN_W];

  aw_inst_tbl_sweep #(
      .N_INST(N_INST)
  ) u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_take(tbl_issue_sweep_s0),
      .sweep_addr(tbl_sweep_addr),
      .sweep_last(tbl_sweep_last)
  );

  // cycles since the last visit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_sweep_age_q <= {AW_TBL_SWEEP_AGE_W{1'b0}};
      tbl_sweep_due_q <= 1'b0;
    end else if (tbl_issue_sweep_s0) begin
      tbl_sweep_age_q <= {AW_TBL_SWEEP_AGE_W{1'b0}};
      tbl_sweep_due_q <= 1'b0;
    end else if (!tbl_sweep_due_q) begin
      tbl_sweep_age_q <= tbl_sweep_age_q + 1'b1;
      tbl_sweep_due_q <= (tbl_sweep_age_q == SWEEP_DUE_AGE);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_block_q <= {BLOCK_W{1'b0}};
    end else begin
      if (tbl_issue_apb_s0 && tbl_apb_modify_s0) begin
        tbl_block_q <= CFG_BLOCK[BLOCK_W-1:0];
      end else if (tbl_block_q != {BLOCK_W{1'b0}}) begin
        tbl_block_q <= tbl_block_q - 1'b1;
      end
    end
  end

  // ram
  assign tbl_ram_rd_en   = rp_tbl_rd_valid || tbl_read_s0;
  assign tbl_ram_rd_addr = rp_tbl_rd_valid ? rp_tbl_rd_inst : tbl_addr_s0;

  assign tbl_ram_wr_en   = tbl_wr_en || tbl_init_busy_q;
  assign tbl_ram_wr_addr = tbl_init_busy_q ? tbl_init_addr_q : tbl_wr_addr;
  assign tbl_ram_wr_data = tbl_init_busy_q ? {AW_ENTRY_W{1'b0}} : tbl_wr_data;

  aw_ram_1r1w #(
      .DEPTH(N_INST),
      .WIDTH(AW_ENTRY_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (tbl_ram_rd_en),
      .rd_addr(tbl_ram_rd_addr),
      .rd_data(tbl_ram_rd_data),
      .wr_en  (tbl_ram_wr_en),
      .wr_addr(tbl_ram_wr_addr),
      .wr_data(tbl_ram_wr_data)
  );

  // order read snoop
  assign tbl_rp_hit_s0 = tbl_wr_en && (tbl_wr_addr == rp_tbl_rd_inst);

  // valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_s1 <= 1'b0;
      tbl_valid_s2 <= 1'b0;
      tbl_valid_s3 <= 1'b0;
      tbl_valid_s4 <= 1'b0;
      tbl_valid_s5 <= 1'b0;
      tbl_valid_s6 <= 1'b0;
    end else begin
      tbl_valid_s1 <= tbl_issue_s0;
      tbl_valid_s2 <= tbl_valid_s1;
      tbl_valid_s3 <= tbl_valid_s2;
      tbl_valid_s4 <= tbl_valid_s3;
      tbl_valid_s5 <= tbl_valid_s4;
      tbl_valid_s6 <= tbl_valid_s5;
    end
  end

  // read-modify-write stages
  aw_inst_tbl_rmw #(
      .N_INST(N_INST)
  ) u_rmw (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_class_band (cfg_class_band),
      .seq_chan_epoch (seq_chan_epoch),
      .tbl_apb_s0     (tbl_apb_s0),
      .tbl_sweep_s0   (tbl_sweep_s0),
      .tbl_cmd_s0     (tbl_apb_cmd_q),
      .tbl_type_s0    (tbl_type_s0),
      .tbl_chan_s0    (tbl_chan_s0),
      .tbl_class_s0   (tbl_apb_class_q),
      .tbl_epoch_s0   (tbl_opq_out[OPQ_EPOCH_LSB+:AW_EPOCH_W]),
      .tbl_seq_s0     (tbl_opq_out[OPQ_SEQ_LSB+:AW_SEQ_W]),
      .tbl_inst_s0    (tbl_opq_out[OPQ_INST_LSB+:AW_INST_ID_W]),
      .tbl_addr_s0    (tbl_addr_s0),
      .tbl_in_range_s0(tbl_in_range_s0),
      .tbl_last_s0    (tbl_last_s0),
      .tbl_halt_s0    (tbl_opq_out[OPQ_HALT]),
      .tbl_qty_nz_s0  (tbl_opq_out[OPQ_QTY_NZ]),
      .tbl_bid_s0     (tbl_opq_out[OPQ_BID_LSB+:AW_PRICE_W]),
      .tbl_ask_s0     (tbl_opq_out[OPQ_ASK_LSB+:AW_PRICE_W]),
      .tbl_ram_rd_data(tbl_ram_rd_data),
      .tbl_valid_s6   (tbl_valid_s6),
      .tbl_wr_en      (tbl_wr_en),
      .tbl_wr_addr    (tbl_wr_addr),
      .tbl_wr_data    (tbl_wr_data),
      .tbl_apb_s6     (tbl_apb_s6),
      .tbl_sweep_s6   (tbl_sweep_s6),
      .tbl_type_s6    (tbl_type_s6),
      .tbl_chan_s6    (tbl_chan_s6),
      .tbl_epoch_s6   (tbl_epoch_s6),
      .tbl_seq_s6     (tbl_seq_s6),
      .tbl_inst_s6    (tbl_inst_s6),
      .tbl_last_s6    (tbl_last_s6),
      .tbl_unknown_s6 (tbl_unknown_s6)
  );

  // commit record and apb response, loaded at the write edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_cm_valid <= 1'b0;
      tbl_ctl_rsp_valid <= 1'b0;
    end else begin
      tbl_cm_valid <= tbl_valid_s6 && !tbl_apb_s6 && !tbl_sweep_s6;
      tbl_ctl_rsp_valid <= tbl_valid_s6 && tbl_apb_s6;
    end
  end

  always @(posedge clk) begin
    if (tbl_valid_s6 && !tbl_apb_s6 && !tbl_sweep_s6) begin
      tbl_cm_chan <= tbl_chan_s6;
      tbl_cm_seq <= tbl_seq_s6;
      tbl_cm_epoch <= tbl_epoch_s6;
      tbl_cm_inst <= tbl_inst_s6;
      tbl_cm_op <= tbl_type_s6;
      tbl_cm_unknown <= tbl_unknown_s6;
      tbl_cm_last <= tbl_last_s6;
    end
    if (tbl_valid_s6 && tbl_apb_s6) begin
      tbl_ctl_rdata <= tbl_wr_data;
    end
  end

  // order read: ram at edge R, write of edge R forwarded, data out at R+2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rp_valid_s1 <= 1'b0;
      tbl_rp_valid_s2 <= 1'b0;
    end else begin
      tbl_rp_valid_s1 <= rp_tbl_rd_valid;
      tbl_rp_valid_s2 <= tbl_rp_valid_s1;
    end
  end

  always @(posedge clk) begin
    tbl_rp_fwd_hit_s1 <= tbl_rp_hit_s0;
    tbl_rp_fwd_s1 <= tbl_wr_data;
    tbl_rp_fwd_hit_s2 <= tbl_rp_fwd_hit_s1;
    tbl_rp_fwd_s2 <= tbl_rp_fwd_s1;
    if (tbl_rp_valid_s1) begin
      tbl_rp_ram_s2 <= tbl_ram_rd_data;
    end
    if (tbl_rp_valid_s2) begin
      tbl_rp_rd_data <= tbl_rp_fwd_hit_s2 ? tbl_rp_fwd_s2 : tbl_rp_ram_s2;
    end
  end

  // a pass ends at the write edge of its last entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_sweep_pass_q <= 1'b0;
    end else begin
      tbl_sweep_pass_q <= tbl_valid_s6 && tbl_sweep_s6 && tbl_last_s6;
    end
  end

  assign tbl_sweep_pass = tbl_sweep_pass_q;

endmodule
