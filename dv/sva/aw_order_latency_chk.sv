module aw_order_latency_chk (
    input logic clk,
    input logic rst_n,
    input logic s_ord_tvalid,
    input logic s_ord_tready,
    input logic s_ord_tlast,
    input logic m_me_tvalid,
    input logic m_me_tready,
    input logic m_me_tlast,
    input logic m_ses_tvalid,
    input logic m_ses_tready,
    input logic m_ses_tlast
);

  localparam int LATENCY = 16;
  localparam int SPACING = 8;

  // Checked only while both outputs have been ready since reset, and quiet
  // for the rest of a run after the first stall. Mass-cancels are allowed
  // here, although the proof leaves them out.
  logic calm_q;
  logic [3:0] since_last_q;
  logic me_first_q;
  logic ses_first_q;
  logic last_beat;
  logic spaced;
  logic me_start;
  logic ses_start;

  assign last_beat = s_ord_tvalid && s_ord_tready && s_ord_tlast;
  assign spaced = (since_last_q >= SPACING);
  assign me_start = m_me_tvalid && me_first_q;
  assign ses_start = m_ses_tvalid && ses_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calm_q <= 1'b1;
      since_last_q <= 4'd15;
      me_first_q <= 1'b1;
      ses_first_q <= 1'b1;
    end else begin
      if (!m_me_tready || !m_ses_tready) calm_q <= 1'b0;
      if (last_beat) since_last_q <= 4'd1;
      else if (since_last_q != 4'd15) since_last_q <= since_last_q + 4'd1;
      if (m_me_tvalid && m_me_tready) me_first_q <= m_me_tlast;
      if (m_ses_tvalid && m_ses_tready) ses_first_q <= m_ses_tlast;
    end
  end

  // a frame ending a full order slot after the previous one is answered by a
  // message starting 16 cycles later. A mass-cancel may start on m_me in the
  // cycle a reject starts on m_ses, so only one message is not required here;
  // the scoreboard checks that each order gets exactly one.
  a_order_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_beat && spaced && calm_q) ##LATENCY calm_q |-> (me_start || ses_start));

  c_order_latency :
  cover property (@(posedge clk) disable iff (!rst_n)
      (last_beat && spaced && calm_q) ##LATENCY (calm_q && me_start));

endmodule
