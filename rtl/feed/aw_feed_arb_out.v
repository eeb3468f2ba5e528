module aw_feed_arb_out #(
    parameter integer CELL_W = 12,
    parameter integer OP_W   = 64
) (
    input wire clk,
    input wire rst_n,
    input wire ev_en_s2,
    input wire [2:0] verdict_s2,
    input wire op1_en_s2,
    input wire [3:0] op1_code_s2,
    input wire op2_en_s2,
    input wire [3:0] op2_code_s2,
    input wire [1:0] line_s2,
    input wire [4:0] chan_s2,
    input wire [CELL_W-1:0] cell_s2,
    input wire [63:0] op_seq_s2,
    input wire [12:0] op1_count_s2,
    input wire [63:0] seq_s2,
    input wire [31:0] op_sess_s2,
    input wire [63:0] time_s2,
    input wire [32:0] thr_ptp,
    input wire due_sel_s2,
    input wire [63:0] due_time_s2,
    input wire [63:0] hp_s2,
    input wire [2:0] cause_s2,
    input wire hev_en_s2,
    input wire [2:0] hev_code_s2,
    input wire hev_all_s2,
    input wire cev_en_s2,
    input wire [2:0] cev_code_s2,
    input wire [63:0] cev_time_s2,
    output wire op_first_valid,
    output wire [OP_W-1:0] op_first_data,
    output wire op_second_valid,
    output wire [OP_W-1:0] op_second_data,
    output wire ev_valid,
    output wire [2:0] ev_code,
    output wire [1:0] ev_line,
    output wire [4:0] ev_chan,
    output wire hole_valid,
    output wire [2:0] hole_code,
    output wire [4:0] hole_chan,
    output wire [63:0] hole_lo,
    output wire [63:0] hole_hi,
    output wire [63:0] hole_time,
    output wire [63:0] hole_high
);

  `include "aw_defs.vh"

  localparam integer CNT_W = AW_GAP_COUNT_W;

  // s3
  reg ev_s3;
  reg [2:0] verdict_s3;
  reg op1_s3;
  reg op2_s3;
  reg [AW_LOP_W-1:0] op1_code_s3;
  reg [AW_LOP_W-1:0] op2_code_s3;
  reg [1:0] line_s3;
  reg [AW_CHAN_W-1:0] c_s3;
  reg [CELL_W-1:0] cell_s3;
  reg [AW_SEQ_W-1:0] seq_s3;
  reg [CNT_W-1:0] count_s3;
  reg [AW_SEQ_W-1:0] s_s3;
  reg [AW_FSESS_W-1:0] sess_s3;
  reg [AW_TIME_W-1:0] t_s3;
  reg [32:0] req_lo_s3;
  reg [31:0] req_hi_s3;
  reg due_sel_s3;
  reg [AW_TIME_W-1:0] due_time_s3;
  reg [AW_SEQ_W-1:0] hp_s3;
  reg [AW_RSY_W-1:0] cause_s3;
  reg hev_s3;
  reg [2:0] hev_code_s3;
  reg hev_all_s3;
  reg cev_s3;
  reg [2:0] cev_code_s3;
  reg [AW_TIME_W-1:0] cev_time_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_s3  <= 1'b0;
      op1_s3 <= 1'b0;
      op2_s3 <= 1'b0;
      hev_s3 <= 1'b0;
      cev_s3 <= 1'b0;
    end else begin
      ev_s3  <= ev_en_s2;
      op1_s3 <= op1_en_s2;
      op2_s3 <= op2_en_s2;
      hev_s3 <= hev_en_s2;
      cev_s3 <= cev_en_s2;
    end
  end

  always @(posedge clk) begin
    verdict_s3 <= verdict_s2;
    op1_code_s3 <= op1_code_s2;
    op2_code_s3 <= op2_code_s2;
    line_s3 <= line_s2;
    c_s3 <= chan_s2;
    cell_s3 <= cell_s2;
    seq_s3 <= op_seq_s2;
    count_s3 <= op1_count_s2;
    s_s3 <= seq_s2;
    sess_s3 <= op_sess_s2;
    t_s3 <= time_s2;
    req_lo_s3 <= {1'b0, time_s2[31:0]} + {1'b0, thr_ptp[31:0]};
    req_hi_s3 <= time_s2[63:32] + {31'd0, thr_ptp[32]};
    due_sel_s3 <= due_sel_s2;
    due_time_s3 <= due_time_s2;
    hp_s3 <= hp_s2;
    cause_s3 <= cause_s2;
    hev_code_s3 <= hev_code_s2;
    hev_all_s3 <= hev_all_s2;
    cev_code_s3 <= cev_code_s2;
    cev_time_s3 <= cev_time_s2;
  end

  // highest sequence seen and the top of a new hole, one below HP and S
  wire [32:0] hp_dec_lo;
  wire [32:0] s_dec_lo;
  wire [AW_SEQ_W-1:0] high_s3;
  wire [AW_SEQ_W-1:0] s_dec_s3;

  assign hp_dec_lo = {1'b0, hp_s3[31:0]} - 33'd1;
  assign s_dec_lo  = {1'b0, s_s3[31:0]} - 33'd1;
  assign high_s3   = {(hp_dec_lo[32] ? (hp_s3[63:32] - 32'd1) : hp_s3[63:32]), hp_dec_lo[31:0]};
  assign s_dec_s3  = {(s_dec_lo[32] ? (s_s3[63:32] - 32'd1) : s_s3[63:32]), s_dec_lo[31:0]};

  reg op1_s4;
  reg op2_s4;
  reg [AW_LOP_W-1:0] op1_code_s4;
  reg [AW_LOP_W-1:0] op2_code_s4;
  reg [1:0] line_s4;
  reg [AW_CHAN_W-1:0] c_s4;
  reg [CELL_W-1:0] cell_s4;
  reg [AW_SEQ_W-1:0] seq_s4;
  reg [CNT_W-1:0] count_s4;
  reg [AW_FSESS_W-1:0] sess_s4;
  reg [AW_TIME_W-1:0] op_t_s4;
  reg [AW_SEQ_W-1:0] high_s4;
  reg [AW_RSY_W-1:0] cause_s4;
  reg cev_s4;
  reg [2:0] cev_code_s4;
  reg [AW_TIME_W-1:0] cev_time_s4;

  reg ev_valid_q;
  reg [2:0] ev_code_q;
  reg [1:0] ev_line_q;
  reg [AW_CHAN_W-1:0] ev_chan_q;
  reg hole_valid_q;
  reg [2:0] hole_code_q;
  reg [AW_CHAN_W-1:0] hole_chan_q;
  reg [AW_SEQ_W-1:0] hole_lo_q;
  reg [AW_SEQ_W-1:0] hole_hi_q;
  reg [AW_TIME_W-1:0] hole_time_q;
  reg [AW_SEQ_W-1:0] hole_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op1_s4 <= 1'b0;
      op2_s4 <= 1'b0;
      cev_s4 <= 1'b0;
      ev_valid_q <= 1'b0;
      hole_valid_q <= 1'b0;
    end else begin
      op1_s4 <= op1_s3;
      op2_s4 <= op2_s3;
      cev_s4 <= cev_s3;
      ev_valid_q <= ev_s3;
      hole_valid_q <= hev_s3 || cev_s4;
    end
  end

  always @(posedge clk) begin
    op1_code_s4 <= op1_code_s3;
    op2_code_s4 <= op2_code_s3;
    line_s4 <= line_s3;
    c_s4 <= c_s3;
    cell_s4 <= cell_s3;
    seq_s4 <= seq_s3;
    count_s4 <= count_s3;
    sess_s4 <= sess_s3;
    // a declaration made by its slot carries the time of its first request,
    // which a hole declared at once brings from its record
    if (op1_code_s3 == AW_LOP_GAP_DECLARE && due_sel_s3) begin
      op_t_s4 <= due_time_s3;
    end else if (op1_code_s3 == AW_LOP_GAP_DECLARE) begin
      op_t_s4 <= {req_hi_s3 + {31'd0, req_lo_s3[32]}, req_lo_s3[31:0]};
    end else begin
      op_t_s4 <= t_s3;
    end
    high_s4 <= high_s3;
    cause_s4 <= cause_s3;
    cev_code_s4 <= cev_code_s3;
    cev_time_s4 <= cev_time_s3;

    ev_code_q <= verdict_s3;
    ev_line_q <= line_s3;
    ev_chan_q <= c_s3;

    // the hole event of a slot leaves at s4, its claim event at s5
    if (hev_s3) begin
      hole_code_q <= hev_code_s3;
      hole_chan_q <= c_s3;
      hole_time_q <= t_s3;
      case (hev_code_s3)
        AW_HEV_OPEN: begin
          hole_lo_q   <= hp_s3;
          hole_hi_q   <= s_dec_s3;
          hole_high_q <= high_s3;
        end
        AW_HEV_RESYNC: begin
          hole_lo_q   <= seq_s3 | {AW_SEQ_W{hev_all_s3}};
          hole_hi_q   <= seq_s3 | {AW_SEQ_W{hev_all_s3}};
          hole_high_q <= {AW_SEQ_W{1'b0}};
        end
        default: begin
          hole_lo_q   <= s_s3;
          hole_hi_q   <= s_s3;
          hole_high_q <= high_s3;
        end
      endcase
    end else begin
      hole_code_q <= cev_code_s4;
      hole_chan_q <= c_s4;
      hole_lo_q   <= seq_s4;
      hole_hi_q   <= seq_s4;
      hole_time_q <= cev_time_s4;
      hole_high_q <= high_s4;
    end
  end

  // op fields: code, cell, channel, seq, line, time, session, high, count, cause
  assign op_first_valid = op1_s4;
  assign op_second_valid = op2_s4;
  assign op_first_data = {
    op1_code_s4, cell_s4, c_s4, seq_s4, line_s4, op_t_s4, sess_s4, high_s4, count_s4, cause_s4
  };
  assign op_second_data = {
    op2_code_s4, cell_s4, c_s4, seq_s4, line_s4, op_t_s4, sess_s4, high_s4, {CNT_W{1'b0}}, cause_s4
  };

  assign ev_valid = ev_valid_q;
  assign ev_code = ev_code_q;
  assign ev_line = ev_line_q;
  assign ev_chan = ev_chan_q;
  assign hole_valid = hole_valid_q;
  assign hole_code = hole_code_q;
  assign hole_chan = hole_chan_q;
  assign hole_lo = hole_lo_q;
  assign hole_hi = hole_hi_q;
  assign hole_time = hole_time_q;
  assign hole_high = hole_high_q;

endmodule
