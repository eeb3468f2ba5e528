module aw_feed_arb_scan (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire [32:0] thr_scan,
    input wire [2047:0] front_time_flat,
    input wire [31:0] front_valid,
    input wire [31:0] front_loading,
    input wire [31:0] skip_mask,
    output wire req_valid,
    output wire [4:0] req_chan,
    output wire [63:0] ptp_now,
    input wire req_take
);

  `include "aw_defs.vh"
  `include "aw_feed_arith.vh"

  localparam integer NC = AW_N_CHAN;

  integer i;

  reg [63:0] time_q;
  reg [AW_CHAN_W-1:0] idx_q;
  reg [NC-1:0] sel_q;
  reg [AW_TIME_W-1:0] ftime_a;
  reg cand_b_q;
  reg [AW_CHAN_W-1:0] chan_b_q;
  reg [32:0] age_lo_b_q;
  reg [32:0] age_hi_b_q;
  reg req_valid_q;
  reg [AW_CHAN_W-1:0] req_chan_q;
  wire age_hi_zero;
  wire expired_b;

  // due channels, as the last look found them. The lowest is loaded in the
  // cycle the request ahead of it is taken, so that none waits for the next
  // round, and one that cannot declare now is passed over until its next
  // look.
  reg [NC-1:0] due_q;
  reg [AW_CHAN_W-1:0] pick;
  wire [NC-1:0] looked;
  wire [NC-1:0] found;
  wire [NC-1:0] held;
  wire [NC-1:0] waiting;

  assign looked = {{(NC - 1) {1'b0}}, 1'b1} << chan_b_q;
  assign found = looked & {NC{cand_b_q && expired_b}};
  assign held = ({{(NC - 1) {1'b0}}, 1'b1} << req_chan_q) & {NC{req_valid_q}};
  assign waiting = due_q & ~held & ~skip_mask;

  always @(*) begin
    pick = {AW_CHAN_W{1'b0}};
    for (i = NC - 1; i >= 0; i = i - 1) begin
      if (waiting[i]) begin
        pick = i[AW_CHAN_W-1:0];
      end
    end
  end

  // one channel per cycle; the time port is registered before the subtract
  always @(*) begin
    ftime_a = {AW_TIME_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      ftime_a = ftime_a | (front_time_flat[i*AW_TIME_W+:AW_TIME_W] & {AW_TIME_W{sel_q[i]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= 64'd0;
      idx_q <= {AW_CHAN_W{1'b0}};
      sel_q <= {{(NC - 1) {1'b0}}, 1'b1};
      cand_b_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_chan_q <= {AW_CHAN_W{1'b0}};
      due_q <= {NC{1'b0}};
    end else begin
      time_q <= ptp_time;
      idx_q <= idx_q + 1'b1;
      sel_q <= {sel_q[NC-2:0], sel_q[NC-1]};
      // no request for a channel that cannot declare now
      cand_b_q <= |(front_valid & ~front_loading & ~skip_mask & sel_q);
      due_q <= (due_q & ~looked & ~(held & {NC{req_take}})) | found;
      if (!req_valid_q || req_take) begin
        req_valid_q <= (waiting != {NC{1'b0}});
        req_chan_q  <= pick;
      end
    end
  end

  always @(posedge clk) begin
    chan_b_q   <= idx_q;
    age_lo_b_q <= sub_fast(time_q[31:0], ftime_a[31:0]);
    age_hi_b_q <= sub_fast(time_q[63:32], ftime_a[63:32]);
  end

  assign age_hi_zero = ((age_hi_b_q == 33'd0) && !age_lo_b_q[32]) ||
      ((age_hi_b_q == 33'd1) && age_lo_b_q[32]);
  assign expired_b = !age_hi_zero || ({1'b0, age_lo_b_q[31:0]} > thr_scan);

  assign req_valid = req_valid_q;
  assign req_chan = req_chan_q;
  assign ptp_now = time_q;

endmodule
