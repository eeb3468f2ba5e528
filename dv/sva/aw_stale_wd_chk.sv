module aw_stale_wd_chk #(
    parameter int N_CHAN  = 32,
    parameter int LATENCY = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] ptp_time,
    input logic [31:0] cfg_line_timeout,
    input logic seq_ev_valid,
    input logic [1:0] seq_ev_line,
    input logic [4:0] seq_ev_chan,
    input logic [63:0] seq_ev_time,
    input logic [N_CHAN-1:0] wd_dark,
    input logic [N_CHAN-1:0] wd_open,
    input logic [64*N_CHAN-1:0] wd_since
);

  // shadow of the line-silence rule
  logic [2*N_CHAN-1:0] shadow_seen;
  logic [63:0] shadow_last[2*N_CHAN];
  logic [63:0] shadow_now;
  logic [31:0] shadow_timeout;
  logic [N_CHAN-1:0] shadow_dark;
  logic [N_CHAN-1:0] shadow_dark_q[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_seen <= '0;
    end else if (seq_ev_valid && (seq_ev_line <= 2'd1)) begin
      shadow_seen[{seq_ev_chan, seq_ev_line[0]}] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_ev_valid && (seq_ev_line <= 2'd1)) begin
      shadow_last[{seq_ev_chan, seq_ev_line[0]}] <= seq_ev_time;
    end
    shadow_now <= ptp_time;
    shadow_timeout <= cfg_line_timeout;
  end

  always_comb begin
    for (int chan = 0; chan < N_CHAN; chan++) begin
      shadow_dark[chan] = 1'b1;
      for (int line = 0; line < 2; line++) begin
        if (shadow_seen[2*chan+line] &&
            ((shadow_now - shadow_last[2*chan+line]) < {32'd0, shadow_timeout})) begin
          shadow_dark[chan] = 1'b0;
        end
      end
    end
  end

  // the shadow waits out the unit's latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) shadow_dark_q[stage] <= '1;
    end else begin
      shadow_dark_q[0] <= shadow_dark;
      for (int stage = 1; stage < LATENCY; stage++) shadow_dark_q[stage] <= shadow_dark_q[stage-1];
    end
  end

  // from the second edge in reset, so that a start in reset without a falling
  // edge is not flagged
  logic held_in_reset = 1'b0;

  always_ff @(posedge clk) held_in_reset <= !rst_n;

  a_dark_in_reset :
  assert property (@(posedge clk) (!rst_n && held_in_reset) |-> (wd_dark == '1));

  a_dark_needs_silence :
  assert property (@(posedge clk) disable iff (!rst_n) (wd_dark & ~shadow_dark_q[LATENCY-1]) == '0);

  a_silence_sets_dark :
  assert property (@(posedge clk) disable iff (!rst_n) (shadow_dark_q[LATENCY-1] & ~wd_dark) == '0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wd_dark, wd_open, wd_since}));

  // gap holes are not built yet
  a_gap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (wd_open == '0) && (wd_since == '0));

endmodule
