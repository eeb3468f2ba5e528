module aw_gap_request_chk #(
    parameter int OPS_MAX = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] ptp_time,
    input logic arb_lop_valid,
    input logic rec_lop_ready,
    input logic arb_hole_valid,
    input logic pb_lop_ready,
    input logic [7:0] slot_valid,
    input logic [7:0] slot_armed,
    input logic [7:0] slot_retry_max,
    input logic [511:0] slot_deadline,
    input logic [7:0] fill_slot,
    input logic [7:0] owed_oldest,
    input logic [7:0] frame_slot,
    input logic req_take,
    input logic frame_busy,
    input logic frame_head,
    input logic m_rtx_tvalid,
    input logic m_rtx_tready
);

  localparam int NG = 8;
  localparam int WAIT_MAX = 16;
  localparam int OPS_WINDOW = 8;

  // the proof's environment: the arbiter offers at most OPS_MAX new operations
  // and OPS_MAX hole events in any eight cycles, ptp_time does not step back
  // and the list port is ready
  logic lop_wait_q;
  logic [OPS_WINDOW-2:0] offer_hist_q;
  logic [OPS_WINDOW-2:0] hole_hist_q;
  logic [63:0] ptp_last_q;
  logic lop_offer;
  logic env_ok;

  assign lop_offer = arb_lop_valid && !lop_wait_q;
  assign env_ok = pb_lop_ready && (ptp_time >= ptp_last_q) && (($countones(
      offer_hist_q
  ) + int'(lop_offer)) <= OPS_MAX) && (($countones(
      hole_hist_q
  ) + int'(arb_hole_valid)) <= OPS_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lop_wait_q   <= 1'b0;
      offer_hist_q <= '0;
      hole_hist_q  <= '0;
      ptp_last_q   <= '0;
    end else begin
      lop_wait_q   <= arb_lop_valid && !rec_lop_ready;
      offer_hist_q <= {offer_hist_q[OPS_WINDOW-3:0], lop_offer};
      hole_hist_q  <= {hole_hist_q[OPS_WINDOW-3:0], arb_hole_valid};
      ptp_last_q   <= ptp_time;
    end
  end

  // per slot, the cycles from a request falling due to the first beat of its
  // frame, while m_rtx is ready and no other frame is sent
  genvar s;
  generate
    for (s = 0; s < NG; s++) begin : g_slot
      logic due_now;
      logic head_now;
      logic excuse_now;
      logic pend_q;
      logic excused_q;
      logic [4:0] wait_q;

      assign due_now = slot_valid[s] && slot_armed[s] && !slot_retry_max[s] &&
          (ptp_time >= slot_deadline[s*64+:64]);
      assign head_now = m_rtx_tvalid && frame_head && frame_slot[s];
      assign excuse_now = !m_rtx_tready || !env_ok || fill_slot[s] || (req_take && !owed_oldest[s]) ||
          (frame_busy && !frame_slot[s]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q <= 1'b0;
          excused_q <= 1'b0;
          wait_q <= '0;
        end else if (pend_q) begin
          if (head_now || !slot_valid[s]) begin
            pend_q <= 1'b0;
          end
          excused_q <= excused_q || excuse_now;
          if (wait_q != '1) begin
            wait_q <= wait_q + 1'b1;
          end
        end else if (due_now && !head_now) begin
          pend_q <= 1'b1;
          excused_q <= excuse_now;
          wait_q <= 5'd1;
        end
      end

      a_request_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pend_q && !excused_q && !excuse_now && slot_valid[s] && !head_now && (wait_q >= WAIT_MAX)));
    end
  endgenerate

endmodule
