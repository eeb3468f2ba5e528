module aw_credit_rate (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [2047:0] cfg_rate,
    input  wire [  63:0] cfg_rate_wr,
    input  wire          ord_valid_s5,
    input  wire [   5:0] ord_client_s5,
    input  wire [  63:0] ord_time_s5,
    input  wire          ord_reach,
    input  wire          ord_accept,
    output reg           rt_bad_s12
);

  `include "aw_defs.vh"

  localparam integer TICK_W = AW_TIME_W - AW_RATE_TICK_SHIFT;
  localparam integer HALF = 32;
  localparam integer TICK_HI_W = TICK_W - HALF;
  localparam integer LEVEL_W = 24;
  localparam integer DELTA_W = 16;
  localparam integer PART_W = 8;
  localparam integer PRODUCT_W = 32;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer TOKEN_SHIFT = 8;
  localparam [LEVEL_W-1:0] ONE_TOKEN = 24'd256;
  localparam [DELTA_W-1:0] DELTA_MAX = AW_TICK_DELTA_MAX[DELTA_W-1:0];

  integer                      i;

  // level in 1/256 tokens and tick of the last refill, per client
  reg     [       LEVEL_W-1:0] level_q        [0:AW_N_CLIENT-1];
  reg     [        TICK_W-1:0] tick_q         [0:AW_N_CLIENT-1];
  reg     [   AW_N_CLIENT-1:0] tick_set_q;

  // order stages, by order edge
  reg     [              12:6] valid_q;
  reg     [   AW_CLIENT_W-1:0] client_q       [           6:12];
  reg     [              12:6] fill_q;
  reg                          on_q           [           6:12];
  reg     [       DELTA_W-1:0] rate_q         [           6:10];
  reg     [       LEVEL_W-1:0] cap_q          [           7:12];
  reg     [       LEVEL_W-1:0] cap_less_q     [           7:12];
  reg                          size_zero_q    [           7:12];
  reg     [       LEVEL_W-1:0] level_q6;
  reg     [        TICK_W-1:0] now_q          [           6:12];
  reg     [        TICK_W-1:0] prev_s6;
  reg                          prev_set_s6;
  reg     [       DELTA_W-1:0] size_s6;
  reg     [       LEVEL_W-1:0] level_pipe_q   [           7:11];
  reg     [         LEVEL_W:0] level_less_q   [           7:11];
  reg     [     TOKEN_SHIFT:0] need_q         [           7:11];
  reg     [          HALF-1:0] span_lo_s7;
  reg                          span_borrow_s7;
  reg     [     TICK_HI_W-1:0] prev_hi_s7;
  reg                          prev_set_s7;
  reg     [          HALF-1:0] span_lo_s8;
  reg     [     TICK_HI_W-1:0] span_hi_s8;
  reg                          span_neg_s8;
  reg                          prev_set_s8;
  reg     [       DELTA_W-1:0] delta_s9;
  reg     [DELTA_W+PART_W-1:0] part_lo_s10;
  reg     [DELTA_W+PART_W-1:0] part_hi_s10;
  reg     [     PRODUCT_W-1:0] product_s11;
  reg     [         SUM_W-1:0] sum_s12;
  reg     [       LEVEL_W-1:0] sum_less_s12;

  wire    [            HALF:0] span_lo;
  wire    [       TICK_HI_W:0] span_hi;
  wire                         span_big;
  wire                         write_back;
  wire                         over_cap;
  reg     [       LEVEL_W-1:0] level_next;

  // edge 6: the client's bucket and configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 7'd0;
    end else begin
      valid_q <= {valid_q[11:6], ord_valid_s5};
    end
  end

  always @(posedge clk) begin
    client_q[6] <= ord_client_s5;
    now_q[6] <= ord_time_s5[AW_TIME_W-1:AW_RATE_TICK_SHIFT];
    level_q6 <= level_q[ord_client_s5];
    prev_s6 <= tick_q[ord_client_s5];
    prev_set_s6 <= tick_set_q[ord_client_s5];
    rate_q[6] <= cfg_rate[ord_client_s5*32+:DELTA_W];
    size_s6 <= cfg_rate[ord_client_s5*32+DELTA_W+:DELTA_W];
    on_q[6] <= (cfg_rate[ord_client_s5*32+:32] != 32'd0);
    for (i = 7; i <= 12; i = i + 1) begin
      client_q[i] <= client_q[i-1];
      now_q[i] <= now_q[i-1];
      on_q[i] <= on_q[i-1];
    end
    for (i = 7; i <= 10; i = i + 1) begin
      rate_q[i] <= rate_q[i-1];
    end
  end

  // a fill of the client's bucket after edge 5 is not seen by the order, and
  // the order's update is dropped so that the fill stands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 7'd0;
    end else begin
      fill_q[6] <= cfg_rate_wr[ord_client_s5];
      for (i = 7; i <= 12; i = i + 1) begin
        fill_q[i] <= fill_q[i-1] || cfg_rate_wr[client_q[i-1]];
      end
    end
  end

  // edge 7: low half of the tick span, tokens short of one, the cap
  assign span_lo = {1'b0, now_q[6][HALF-1:0]} - {1'b0, prev_s6[HALF-1:0]};

  always @(posedge clk) begin
    span_lo_s7 <= span_lo[HALF-1:0];
    span_borrow_s7 <= span_lo[HALF];
    prev_hi_s7 <= prev_s6[TICK_W-1:HALF];
    prev_set_s7 <= prev_set_s6;
    level_pipe_q[7] <= level_q6;
    level_less_q[7] <= {1'b0, level_q6} - {1'b0, ONE_TOKEN};
    need_q[7] <= (level_q6 < ONE_TOKEN) ? ONE_TOKEN[TOKEN_SHIFT:0] - level_q6[TOKEN_SHIFT:0] :
        {(TOKEN_SHIFT + 1) {1'b0}};
    cap_q[7] <= {size_s6, {TOKEN_SHIFT{1'b0}}};
    cap_less_q[7] <= {size_s6, {TOKEN_SHIFT{1'b0}}} - ONE_TOKEN;
    size_zero_q[7] <= (size_s6 == {DELTA_W{1'b0}});
    for (i = 8; i <= 11; i = i + 1) begin
      level_pipe_q[i] <= level_pipe_q[i-1];
      level_less_q[i] <= level_less_q[i-1];
      need_q[i] <= need_q[i-1];
    end
    for (i = 8; i <= 12; i = i + 1) begin
      cap_q[i] <= cap_q[i-1];
      cap_less_q[i] <= cap_less_q[i-1];
      size_zero_q[i] <= size_zero_q[i-1];
    end
  end

  // edge 8: high half of the tick span
  assign span_hi = {1'b0, now_q[7][TICK_W-1:HALF]} - {1'b0, prev_hi_s7} -
      {{TICK_HI_W{1'b0}}, span_borrow_s7};

  always @(posedge clk) begin
    span_lo_s8  <= span_lo_s7;
    span_hi_s8  <= span_hi[TICK_HI_W-1:0];
    span_neg_s8 <= span_hi[TICK_HI_W];
    prev_set_s8 <= prev_set_s7;
  end

  // edge 9: ticks to credit, capped
  assign span_big = (span_hi_s8 != {TICK_HI_W{1'b0}}) ||
      (span_lo_s8[HALF-1:DELTA_W] != {(HALF - DELTA_W) {1'b0}});

  always @(posedge clk) begin
    if (!prev_set_s8 || span_neg_s8) begin
      delta_s9 <= {DELTA_W{1'b0}};
    end else if (span_big) begin
      delta_s9 <= DELTA_MAX;
    end else begin
      delta_s9 <= span_lo_s8[DELTA_W-1:0];
    end
  end

  // edges 10 and 11: rate times ticks, as two 16 x 8 parts
  always @(posedge clk) begin
    part_lo_s10 <= rate_q[9] * delta_s9[PART_W-1:0];
    part_hi_s10 <= rate_q[9] * delta_s9[DELTA_W-1:PART_W];
    product_s11 <= {{PART_W{1'b0}}, part_lo_s10} + {part_hi_s10, {PART_W{1'b0}}};
  end

  // edge 12: the verdict, and the refilled level with and without one token
  always @(posedge clk) begin
    rt_bad_s12 <= on_q[11] && (size_zero_q[11] || ((product_s11[PRODUCT_W-1:TOKEN_SHIFT+1] == 0) &&
        (product_s11[TOKEN_SHIFT:0] < need_q[11])));
    sum_s12 <= {1'b0, product_s11} + {{(SUM_W - LEVEL_W) {1'b0}}, level_pipe_q[11]};
    sum_less_s12 <= product_s11[LEVEL_W-1:0] + level_less_q[11][LEVEL_W-1:0];
  end

  // edge 13: an order that reached the check writes its bucket back
  assign over_cap = (sum_s12 > {{(SUM_W - LEVEL_W) {1'b0}}, cap_q[12]});
  assign write_back = valid_q[12] && on_q[12] && ord_reach && !fill_q[12] &&
      !cfg_rate_wr[client_q[12]];

  always @(*) begin
    if (ord_accept) begin
      level_next = over_cap ? cap_less_q[12] : sum_less_s12;
    end else begin
      level_next = over_cap ? cap_q[12] : sum_s12[LEVEL_W-1:0];
    end
  end

  // a fill wins over an order update of the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
        level_q[i] <= {LEVEL_W{1'b0}};
        tick_q[i]  <= {TICK_W{1'b0}};
      end
      tick_set_q <= {AW_N_CLIENT{1'b0}};
    end else begin
      for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
        if (cfg_rate_wr[i]) begin
          level_q[i] <= {cfg_rate[i*32+DELTA_W+:DELTA_W], {TOKEN_SHIFT{1'b0}}};
          tick_set_q[i] <= 1'b0;
        end else if (write_back && (client_q[12] == i[AW_CLIENT_W-1:0])) begin
          level_q[i] <= level_next;
          tick_q[i] <= now_q[12];
          tick_set_q[i] <= 1'b1;
        end
      end
    end
  end

  wire unused_time;
  assign unused_time = &{1'b0, ord_time_s5[AW_RATE_TICK_SHIFT-1:0]};

endmodule
