module aw_feed_arb_walk #(
    parameter integer PAY_W = 12
) (
    input wire clk,
    input wire rst_n,
    input wire walk_issue_ok,
    input wire wq_valid,
    input wire [4:0] wq_chan,
    output wire wq_ready,
    output wire [4:0] wk_chan,
    output wire [31:0] wk_chan_sel,
    input wire [63:0] wk_ch_e,
    input wire [10:0] wk_ch_r,
    output wire wk_ring_re,
    output wire [14:0] wk_ring_addr_next,
    input wire [PAY_W:0] ring_rdata,
    output wire wk_emit,
    output wire wk_emit_gap,
    output wire [PAY_W-1:0] wk_emit_pay,
    output wire [63:0] wk_emit_seq,
    output wire [10:0] wk_r_dec,
    output wire wk_done,
    output wire wk_busy
);

  `include "aw_defs.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_START = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;
  localparam [1:0] MAX_IN_FLIGHT = 2'd2;
  localparam integer RW = AW_WINDOW_W + 1;
  localparam [RW-1:0] R_ONE = {{(RW - 1) {1'b0}}, 1'b1};

  reg [1:0] state_q;
  reg [AW_CHAN_W-1:0] chan_q;
  reg [AW_N_CHAN-1:0] chan_sel_q;
  reg [63:0] start_e_q;
  reg [RW-1:0] start_r_q;
  reg [31:0] pos_lo_q;
  reg [31:0] pos_hi_q;
  reg [RW-1:0] room_r_q;

  reg v_w1;
  reg v_w2;
  reg v_w3;
  reg [63:0] seq_w1;
  reg [63:0] seq_w2;
  reg [63:0] seq_w3;
  reg gap_w2;
  reg gap_w3;
  reg [PAY_W-1:0] pay_w2;
  reg [PAY_W-1:0] pay_w3;
  reg [32:0] skip_lo_w3;
  reg [31:0] skip_hi_w3;
  reg [31:0] skip_hi_inc_w3;

  wire [1:0] in_flight;
  wire issue;
  wire emit;
  wire [RW-1:0] dec;
  wire last;
  wire flush;
  wire [32:0] start_sub;
  wire [31:0] start_hi_dec;
  wire [32:0] pos_inc;
  wire [31:0] skip_hi;

  assign wq_ready = (state_q == ST_IDLE);
  assign start_sub = {1'b0, start_e_q[31:0]} - {22'd0, start_r_q};
  assign start_hi_dec = start_e_q[63:32] - 32'd1;

  // issues fall on odd cycles and emits on even ones
  assign in_flight = {1'b0, v_w1} + {1'b0, v_w2} + {1'b0, v_w3};
  assign issue = (state_q == ST_RUN) && walk_issue_ok && (in_flight < MAX_IN_FLIGHT) &&
      ({9'd0, in_flight} < room_r_q);
  assign pos_inc = {1'b0, pos_lo_q} + 33'd1;

  // a gap mark covers its whole hole, so reads behind it are dropped and the
  // walk restarts past the hole
  assign emit = v_w3;
  assign dec = gap_w3 ? pay_w3[RW-1:0] : R_ONE;
  assign last = emit && (wk_ch_r == dec);
  assign flush = emit && (gap_w3 || last);
  assign skip_hi = skip_lo_w3[32] ? skip_hi_inc_w3 : skip_hi_w3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      chan_q <= {AW_CHAN_W{1'b0}};
      chan_sel_q <= {{(AW_N_CHAN - 1) {1'b0}}, 1'b1};
      v_w1 <= 1'b0;
      v_w2 <= 1'b0;
      v_w3 <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (wq_valid) begin
            chan_q <= wq_chan;
            chan_sel_q <= {{(AW_N_CHAN - 1) {1'b0}}, 1'b1} << wq_chan;
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          state_q <= ST_START;
        end
        ST_START: begin
          state_q <= ST_RUN;
        end
        default: begin
          if (last) begin
            state_q <= ST_IDLE;
          end
        end
      endcase

      v_w1 <= issue;
      v_w2 <= v_w1 && !flush;
      v_w3 <= v_w2 && !flush;
    end
  end

  // the count is seen one cycle late with this cycle's step taken off, to
  // keep the channel select off the ring address
  always @(posedge clk) begin
    room_r_q <= wk_ch_r - (emit ? dec : {RW{1'b0}});
  end

  // start position is E less the positions left
  always @(posedge clk) begin
    if (state_q == ST_LOAD) begin
      start_e_q <= wk_ch_e;
      start_r_q <= wk_ch_r;
    end
    if (state_q == ST_START) begin
      pos_lo_q <= start_sub[31:0];
      pos_hi_q <= start_sub[32] ? start_hi_dec : start_e_q[63:32];
    end else if (emit && gap_w3) begin
      pos_lo_q <= skip_lo_w3[31:0];
      pos_hi_q <= skip_hi;
    end else if (issue) begin
      pos_lo_q <= pos_inc[31:0];
      if (pos_inc[32]) begin
        pos_hi_q <= pos_hi_q + 32'd1;
      end
    end
  end

  // ring data, then the decision
  always @(posedge clk) begin
    seq_w1 <= {pos_hi_q, pos_lo_q};
    seq_w2 <= seq_w1;
    gap_w2 <= ring_rdata[PAY_W];
    pay_w2 <= ring_rdata[PAY_W-1:0];
    seq_w3 <= seq_w2;
    gap_w3 <= gap_w2;
    pay_w3 <= pay_w2;
    skip_lo_w3 <= {1'b0, seq_w2[31:0]} + {{(33 - RW) {1'b0}}, pay_w2[RW-1:0]};
    skip_hi_w3 <= seq_w2[63:32];
    skip_hi_inc_w3 <= seq_w2[63:32] + 32'd1;
  end

  assign wk_chan = chan_q;
  assign wk_chan_sel = chan_sel_q;
  assign wk_ring_re = issue;

  // ring address of the next cycle, for the registered ring port
  wire [AW_WINDOW_W-1:0] pos_next;
  assign pos_next = (state_q == ST_START) ? start_sub[AW_WINDOW_W-1:0] :
      ((emit && gap_w3) ? skip_lo_w3[AW_WINDOW_W-1:0] :
      (issue ? pos_inc[AW_WINDOW_W-1:0] : pos_lo_q[AW_WINDOW_W-1:0]));
  assign wk_ring_addr_next = {chan_q, pos_next};

  assign wk_emit = emit;
  assign wk_emit_gap = gap_w3;
  assign wk_emit_pay = pay_w3;
  assign wk_emit_seq = seq_w3;
  assign wk_r_dec = emit ? dec : {RW{1'b0}};
  assign wk_done = last;
  assign wk_busy = (state_q != ST_IDLE);

endmodule
