module aw_risk_ser #(
    parameter integer BEATS  = 8,
    parameter integer USER_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              sys_ready,
    input  wire              head_valid,
    output wire              head_pop,
    output wire [       2:0] beat_index,
    input  wire [      63:0] beat_data,
    input  wire [USER_W-1:0] beat_user,
    output reg  [      63:0] m_tdata,
    output wire [       7:0] m_tkeep,
    output reg               m_tlast,
    output reg  [USER_W-1:0] m_tuser,
    output reg               m_tvalid,
    input  wire              m_tready
);

  `include "aw_defs.vh"

  localparam integer ABORT_W = 4;
  localparam integer ABORT_FINAL = AW_ABORT_BEATS - 1;
  localparam integer BEAT_FINAL = BEATS - 1;
  localparam [ABORT_W-1:0] ABORT_LAST = ABORT_FINAL[ABORT_W-1:0];
  localparam [2:0] BEAT_LAST = BEAT_FINAL[2:0];

  reg                abort_pend_q;
  reg  [ABORT_W-1:0] abort_count_q;
  reg  [        2:0] beat_q;

  wire               advance;
  wire               abort_send;
  wire               head_send;

  // output slot free or being taken
  assign advance = !m_tvalid || m_tready;
  assign abort_send = advance && abort_pend_q && sys_ready;
  assign head_send = advance && !abort_pend_q && head_valid;
  assign head_pop = head_send && (beat_q == BEAT_LAST);
  assign beat_index = beat_q;
  assign m_tkeep = {AW_KEEP_W{1'b1}};

  // abort frame first, then messages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pend_q <= 1'b1;
      abort_count_q <= {ABORT_W{1'b0}};
      beat_q <= 3'd0;
      m_tvalid <= 1'b0;
      m_tlast <= 1'b0;
    end else if (advance) begin
      m_tvalid <= abort_send || head_send;
      if (abort_send) begin
        m_tlast <= (abort_count_q == ABORT_LAST);
        abort_count_q <= abort_count_q + 1'b1;
        if (abort_count_q == ABORT_LAST) begin
          abort_pend_q <= 1'b0;
        end
      end else if (head_send) begin
        m_tlast <= (beat_q == BEAT_LAST);
        beat_q  <= (beat_q == BEAT_LAST) ? 3'd0 : beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_tdata <= {AW_DATA_W{1'b0}};
      m_tuser <= {USER_W{1'b0}};
    end else if (abort_send) begin
      m_tdata <= AW_ABORT_WORD;
      m_tuser <= {USER_W{1'b0}};
    end else if (head_send) begin
      m_tdata <= beat_data;
      m_tuser <= beat_user;
    end
  end

endmodule
