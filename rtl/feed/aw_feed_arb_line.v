module aw_feed_arb_line (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire [31:0] cfg_line_timeout,
    input wire [2:0] rx_desc_valid,
    input wire [191:0] rx_desc_time,
    output wire [2:0] seq_line_up,
    output wire [2:0] arb_line_down_pulse,
    output wire [2:0] arb_line_up_pulse
);

  `include "aw_defs.vh"

  localparam integer NL = AW_N_LINE;

  reg [63:0] time_q;
  reg [NL-1:0] seen_q;
  reg [63:0] last_q[0:NL-1];
  reg [32:0] age_lo_q[0:NL-1];
  reg [32:0] age_hi_q[0:NL-1];
  reg [NL-1:0] seen_age_q;
  reg [NL-1:0] alive_q;
  reg [NL-1:0] up_q;
  reg [1:0] turn_q;
  reg [NL-1:0] up_evt_q;
  reg [NL-1:0] down_evt_q;

  wire [NL-1:0] alive_next;
  wire [NL-1:0] turn_sel;
  wire turn_alive;
  wire turn_up;

  // the time port arrives late in the cycle, so it is registered before the
  // subtract. Ages are one cycle old, well inside the timeout resolution.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= 64'd0;
    end else begin
      time_q <= ptp_time;
    end
  end

  genvar line;
  generate
    for (line = 0; line < NL; line = line + 1) begin : g_line
      wire age_hi_zero;

      // last delivery, by ingress time
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_q[line] <= 1'b0;
          last_q[line] <= 64'd0;
        end else if (rx_desc_valid[line]) begin
          seen_q[line] <= 1'b1;
          last_q[line] <= rx_desc_time[line*AW_TIME_W+:AW_TIME_W];
        end
      end

      // age split over two stages
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_lo_q[line] <= 33'd0;
          age_hi_q[line] <= 33'd0;
          seen_age_q[line] <= 1'b0;
          alive_q[line] <= 1'b0;
        end else begin
          age_lo_q[line] <= {1'b0, time_q[31:0]} - {1'b0, last_q[line][31:0]};
          age_hi_q[line] <= {1'b0, time_q[63:32]} - {1'b0, last_q[line][63:32]};
          seen_age_q[line] <= seen_q[line];
          alive_q[line] <= alive_next[line];
        end
      end

      assign age_hi_zero = ((age_hi_q[line] == 33'd0) && !age_lo_q[line][32]) ||
          ((age_hi_q[line] == 33'd1) && age_lo_q[line][32]);
      assign alive_next[line] = seen_age_q[line] && age_hi_zero &&
          (age_lo_q[line][31:0] < cfg_line_timeout);
    end
  endgenerate

  // one line per cycle, so at most one event per cycle
  assign turn_sel = {turn_q == 2'd2, turn_q == 2'd1, turn_q == 2'd0};
  assign turn_alive = |(alive_q & turn_sel);
  assign turn_up = |(up_q & turn_sel);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= {NL{1'b0}};
      turn_q <= 2'd0;
      up_evt_q <= {NL{1'b0}};
      down_evt_q <= {NL{1'b0}};
    end else begin
      turn_q <= (turn_q == 2'd2) ? 2'd0 : turn_q + 2'd1;
      up_evt_q <= turn_sel & {NL{turn_alive && !turn_up}};
      down_evt_q <= turn_sel & {NL{!turn_alive && turn_up}};
      up_q <= (up_q & ~turn_sel) | (alive_q & turn_sel);
    end
  end

  assign seq_line_up = up_q;
  assign arb_line_up_pulse = up_evt_q;
  assign arb_line_down_pulse = down_evt_q;

endmodule
