module aw_ctrl_cnt (
    input wire clk,
    input wire rst_n,
    input wire [15:0] reg_addr,
    input wire reg_wr,
    output reg [31:0] reg_rdata,
    output reg reg_hit,
    input wire [2:0] rx_frame,
    input wire [2:0] seq_park_drop,
    input wire [2:0] rx_drop_valid,
    input wire [11:0] rx_drop_cause,
    input wire [1:0] seq_ev_valid,
    input wire [5:0] seq_ev_code,
    input wire [3:0] seq_ev_line,
    input wire tbl_cm_valid,
    input wire tbl_cm_unknown,
    input wire [2:0] tbl_cm_op,
    input wire tbl_cm_last,
    input wire rp_dec_valid,
    input wire rp_dec_accept,
    input wire [7:0] rp_dec_reason,
    input wire [8:0] evt_valid,
    input wire evt_line_down,
    input wire seq_rtx_sent,
    input wire [3:0] evt_lost
);

  `include "aw_defs.vh"
  `include "aw_regs.vh"

  // the lost-event count of one cycle reaches ten, NO_CELL six, every other
  // counter three
  localparam integer INC_W = 4;
  localparam integer N_OUTCOME_PORT = 2;
  localparam [AW_CNT_IDX_W-1:0] RX_DROP_BASE = AW_CNT_RX_DROP_MAC - {2'b00, AW_RXERR_MAC};
  localparam [AW_CNT_IDX_W-1:0] RSN_BASE =
      AW_CNT_RSN_MALFORMED - AW_RSN_MALFORMED[AW_CNT_IDX_W-1:0];

  integer k;
  integer line;
  integer port;

  reg [INC_W-1:0] inc;
  reg [INC_W-1:0] inc_next[0:AW_N_CNT-1];
  reg [AW_CNT_IDX_W-1:0] idx;
  reg [INC_W-1:0] inc_q[0:AW_N_CNT-1];
  reg [31:0] cnt_q[0:AW_N_CNT-1];
  reg wd_inc_q;
  reg [31:0] wd_overflow_q;
  wire clear;
  wire in_cnt;
  wire [AW_CNT_IDX_W-1:0] rd_idx;
  wire tbl_write_op;
  wire [AW_CNT_IDX_W-1:0] outcome_idx[0:N_OUTCOME_PORT-1];

  // counter of each sequencer outcome port; line 3 falls past the outcome block
  genvar g;
  generate
    for (g = 0; g < N_OUTCOME_PORT; g = g + 1) begin : g_outcome
      assign outcome_idx[g] = AW_CNT_VERDICT_A +
          {1'b0, seq_ev_line[g*AW_LINE_W+:AW_LINE_W], seq_ev_code[g*AW_VERDICT_W+:AW_VERDICT_W]};
    end
  endgenerate

  assign tbl_write_op = (tbl_cm_op == AW_OP_QUOTE) || (tbl_cm_op == AW_OP_STATUS) ||
      (tbl_cm_op == AW_OP_SNAPSHOT);

  // increment amounts are registered first, one per counter, so the adders
  // below see a single small operand
  always @(*) begin
    for (k = 0; k < AW_N_CNT; k = k + 1) begin
      inc = {INC_W{1'b0}};
      idx = k[AW_CNT_IDX_W-1:0];

      // receivers
      if (idx <= AW_CNT_RX_FRAMES_R) begin
        inc = {{(INC_W - 1) {1'b0}}, rx_frame[idx[AW_LINE_W-1:0]]};
      end
      if ((idx >= AW_CNT_RX_DROP_MAC) && (idx <= AW_CNT_RX_DROP_NO_CELL)) begin
        for (line = 0; line < AW_N_LINE; line = line + 1) begin
          if (rx_drop_valid[line] &&
              ({2'b00, rx_drop_cause[line*AW_RXERR_W+:AW_RXERR_W]} == idx - RX_DROP_BASE))
          begin
            inc = inc + 1'b1;
          end
        end
      end

      // descriptors freed for a full deferred store
      if (idx == AW_CNT_RX_DROP_NO_CELL) begin
        for (line = 0; line < AW_N_LINE; line = line + 1) begin
          inc = inc + {{(INC_W - 1) {1'b0}}, seq_park_drop[line]};
        end
      end

      // table commits
      if (idx == AW_CNT_TBL_APPLIED) begin
        inc = {{(INC_W - 1) {1'b0}}, tbl_cm_valid && !tbl_cm_unknown && tbl_write_op};
      end
      if (idx == AW_CNT_TBL_UNKNOWN) begin
        inc = {{(INC_W - 1) {1'b0}}, tbl_cm_valid && tbl_cm_unknown && tbl_write_op};
      end
      if (idx == AW_CNT_TBL_HEARTBEAT) begin
        inc = {{(INC_W - 1) {1'b0}}, tbl_cm_valid && (tbl_cm_op == AW_OP_HEARTBEAT)};
      end
      if (idx == AW_CNT_TBL_PACKETS) begin
        inc = {{(INC_W - 1) {1'b0}}, tbl_cm_valid && tbl_cm_last};
      end

      // decisions
      if (idx == AW_CNT_ORD_ACCEPTED) begin
        inc = {{(INC_W - 1) {1'b0}}, rp_dec_valid && rp_dec_accept};
      end
      if (idx == AW_CNT_ORD_REJECTED) begin
        inc = {{(INC_W - 1) {1'b0}}, rp_dec_valid && !rp_dec_accept};
      end
      if ((idx >= AW_CNT_RSN_MALFORMED) && (idx <= AW_CNT_RSN_EXPOSURE)) begin
        inc = {
          {(INC_W - 1) {1'b0}},
          rp_dec_valid && !rp_dec_accept && (rp_dec_reason == {2'b00, idx - RSN_BASE})
        };
      end

      // sequencer outcomes, one port from the arbiter and one from gap recovery
      if ((idx >= AW_CNT_VERDICT_A) && (idx < AW_CNT_KILLS)) begin
        for (port = 0; port < N_OUTCOME_PORT; port = port + 1) begin
          if (seq_ev_valid[port] && (outcome_idx[port] == idx)) begin
            inc = inc + 1'b1;
          end
        end
      end

      // event ports
      if (idx == AW_CNT_KILLS) begin
        inc = {{(INC_W - 1) {1'b0}}, evt_valid[AW_EVP_KILL]};
      end
      if (idx == AW_CNT_REARM_OK) begin
        inc = {{(INC_W - 1) {1'b0}}, evt_valid[AW_EVP_REARM]};
      end
      if (idx == AW_CNT_REARM_REFUSED) begin
        inc = {{(INC_W - 1) {1'b0}}, evt_valid[AW_EVP_REARM_REFUSED]};
      end
      if (idx == AW_CNT_RESYNCS) begin
        inc = {{(INC_W - 1) {1'b0}}, evt_valid[AW_EVP_RESYNC]};
      end
      if (idx == AW_CNT_LINE_DOWN) begin
        inc = {{(INC_W - 1) {1'b0}}, evt_line_down};
      end
      if (idx == AW_CNT_EXE_REFUSED) begin
        inc = {{(INC_W - 1) {1'b0}}, evt_valid[AW_EVP_EXE]};
      end
      if (idx == AW_CNT_RTX_REQUESTS) begin
        inc = {{(INC_W - 1) {1'b0}}, seq_rtx_sent};
      end
      if (idx == AW_CNT_EVENT_LOST) begin
        inc = evt_lost;
      end

      inc_next[k] = inc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_inc_q <= 1'b0;
      for (k = 0; k < AW_N_CNT; k = k + 1) begin
        inc_q[k] <= {INC_W{1'b0}};
      end
    end else begin
      wd_inc_q <= evt_valid[AW_EVP_WD];
      for (k = 0; k < AW_N_CNT; k = k + 1) begin
        inc_q[k] <= inc_next[k];
      end
    end
  end

  // a clear drops the increments still in flight, so every event sampled at
  // or after the clear's completion edge is counted
  assign clear = reg_wr && (reg_addr == AW_REG_COUNTER_CLEAR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < AW_N_CNT; k = k + 1) begin
        cnt_q[k] <= 32'd0;
      end
    end else begin
      for (k = 0; k < AW_N_CNT; k = k + 1) begin
        if (clear) begin
          cnt_q[k] <= 32'd0;
        end else begin
          cnt_q[k] <= cnt_q[k] + {{(32 - INC_W) {1'b0}}, inc_q[k]};
        end
      end
    end
  end

  // watchdog overflow register, not a counter of the table, so no clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_overflow_q <= 32'd0;
    end else if (wd_inc_q) begin
      wd_overflow_q <= wd_overflow_q + 32'd1;
    end
  end

  // read mux
  assign in_cnt = (reg_addr[15:8] == AW_REG_COUNTER[15:8]) && (reg_addr[1:0] == 2'b00);
  assign rd_idx = reg_addr[7:2];

  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit   = 1'b0;
    if (in_cnt) begin
      reg_rdata = cnt_q[rd_idx];
      reg_hit   = 1'b1;
    end else if (reg_addr == AW_REG_COUNTER_CLEAR) begin
      reg_hit = 1'b1;
    end else if (reg_addr == AW_REG_WD_OVERFLOW) begin
      reg_rdata = wd_overflow_q;
      reg_hit   = 1'b1;
    end
  end

endmodule
