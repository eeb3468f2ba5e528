module aw_gap_timer (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_retry_timer,
    input wire [7:0] slot_armed,
    input wire [7:0] slot_write,
    input wire [511:0] slot_deadline,
    output wire [63:0] deadline_now,
    output wire [7:0] slot_expired
);

  `include "aw_defs.vh"

  localparam integer NG = AW_N_GAP;

  // ptp_time is registered before any logic, because a compare straight from
  // the port missed setup in layout behind the hold buffers of its input path.
  reg [63:0] time_s1;

  always @(posedge clk) begin
    time_s1 <= ptp_time;
  end

  // time plus the retry timer, three cycles late
  reg [32:0] now_lo_s2;
  reg [31:0] now_hi_s2;
  reg [63:0] now_s3;

  always @(posedge clk) begin
    now_lo_s2 <= {1'b0, time_s1[31:0]} + {1'b0, cfg_retry_timer};
    now_hi_s2 <= time_s1[63:32];
    now_s3 <= {now_hi_s2 + {31'd0, now_lo_s2[32]}, now_lo_s2[31:0]};
  end

  assign deadline_now = now_s3;

  // per slot: halves compared, then combined; a write to the slot discards both
  genvar slot;
  generate
    for (slot = 0; slot < NG; slot = slot + 1) begin : g_slot
      wire [63:0] deadline;
      reg fresh_s1;
      reg hi_gt_s1;
      reg hi_eq_s1;
      reg lo_ge_s1;
      reg expired_s2;

      assign deadline = slot_deadline[slot*64+:64];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fresh_s1   <= 1'b0;
          hi_gt_s1   <= 1'b0;
          hi_eq_s1   <= 1'b0;
          lo_ge_s1   <= 1'b0;
          expired_s2 <= 1'b0;
        end else begin
          fresh_s1 <= !slot_write[slot];
          hi_gt_s1 <= (time_s1[63:32] > deadline[63:32]);
          hi_eq_s1 <= (time_s1[63:32] == deadline[63:32]);
          lo_ge_s1 <= (time_s1[31:0] >= deadline[31:0]);
          expired_s2 <= fresh_s1 && !slot_write[slot] && slot_armed[slot] &&
              (hi_gt_s1 || (hi_eq_s1 && lo_ge_s1));
        end
      end

      assign slot_expired[slot] = expired_s2;
    end
  endgenerate

endmodule
