module aw_gap_rec #(
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire arb_lop_valid,
    output wire rec_lop_ready,
    input wire [3:0] arb_lop_code,
    input wire [$clog2(BUF_CELLS)-1:0] arb_lop_pkt,
    input wire [4:0] arb_lop_chan,
    output wire seq_lop_valid,
    input wire pb_lop_ready,
    output wire [3:0] seq_lop_code,
    output wire [$clog2(BUF_CELLS)-1:0] seq_lop_pkt,
    output wire [4:0] seq_lop_chan,
    output wire [3:0] seq_lop_epoch,
    output wire [2:0] seq_lop_slot,
    output wire [127:0] seq_chan_epoch,
    output wire seq_resync_evt,
    output wire [4:0] seq_resync_chan,
    output wire [63:0] m_rtx_tdata,
    output wire [7:0] m_rtx_tkeep,
    output wire m_rtx_tlast,
    output wire m_rtx_tvalid
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer NC = AW_N_CHAN;
  localparam integer LOP_W = AW_LOP_W + CELL_W + AW_CHAN_W + AW_EPOCH_W;

  integer i;

  reg [AW_EPOCH_W-1:0] epoch_q[0:NC-1];
  wire [AW_EPOCH_W-1:0] stamp;
  wire [LOP_W-1:0] lop_data;

  // gap slots, requests, retries and resync are not in this build, so the
  // epochs keep their reset value and m_rtx stays idle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NC; i = i + 1) begin
        epoch_q[i] <= {AW_EPOCH_W{1'b0}};
      end
    end
  end

  genvar chan;
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_epoch
      assign seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] = epoch_q[chan];
    end
  endgenerate

  // epoch stamp on entry to an apply queue
  assign stamp = ((arb_lop_code == AW_LOP_APPLY) || (arb_lop_code == AW_LOP_MOVE_HELD)) ?
      epoch_q[arb_lop_chan] : {AW_EPOCH_W{1'b0}};

  aw_skid #(
      .WIDTH(LOP_W)
  ) u_lop_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(arb_lop_valid),
      .in_ready(rec_lop_ready),
      .in_data({arb_lop_code, arb_lop_pkt, arb_lop_chan, stamp}),
      .out_valid(seq_lop_valid),
      .out_ready(pb_lop_ready),
      .out_data(lop_data)
  );

  assign seq_lop_code = lop_data[LOP_W-1-:AW_LOP_W];
  assign seq_lop_pkt = lop_data[AW_CHAN_W+AW_EPOCH_W+:CELL_W];
  assign seq_lop_chan = lop_data[AW_EPOCH_W+:AW_CHAN_W];
  assign seq_lop_epoch = lop_data[AW_EPOCH_W-1:0];
  assign seq_lop_slot = {AW_GAP_W{1'b0}};

  // no resync and no requests in this build
  assign seq_resync_evt = 1'b0;
  assign seq_resync_chan = {AW_CHAN_W{1'b0}};
  assign m_rtx_tdata = {AW_DATA_W{1'b0}};
  assign m_rtx_tkeep = {AW_KEEP_W{1'b0}};
  assign m_rtx_tlast = 1'b0;
  assign m_rtx_tvalid = 1'b0;

endmodule
