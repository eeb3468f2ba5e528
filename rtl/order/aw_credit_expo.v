module aw_credit_expo (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [4095:0] cfg_limit,
    input  wire          ord_valid_s6,
    input  wire [   5:0] ord_client_s6,
    input  wire [  63:0] ord_notional_s6,
    input  wire          ord_commit,
    output reg           ex_bad_s12,
    input  wire          ep_rel_valid,
    input  wire [   5:0] ep_rel_client,
    input  wire [   5:0] ep_next_client,
    input  wire [  63:0] ep_next_amount,
    input  wire [  63:0] ep_rel_amount,
    output reg           ex_refuse_valid,
    output reg  [   5:0] ex_refuse_client,
    input  wire          ctl_expo_req,
    input  wire [   5:0] ctl_expo_client,
    output reg           rp_expo_valid,
    output reg  [  63:0] rp_expo_value
);

  `include "aw_defs.vh"

  localparam integer W = AW_NOTIONAL_W;
  localparam integer HALF = W / 2;
  localparam integer AGE_W = 3;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  integer                   i;

  // open exposure of every client
  reg     [          W-1:0] expo_q             [0:AW_N_CLIENT-1];

  // reservation stages, by order edge
  reg     [           12:7] res_valid_q;
  reg     [AW_CLIENT_W-1:0] res_client_q       [           7:10];
  reg     [          W-1:0] res_limit_s7;
  reg     [          W-1:0] res_notional_q     [           7:11];
  reg     [       HALF-1:0] res_head_lo_s8;
  reg     [       HALF-1:0] res_limit_hi_s8;
  reg                       res_head_borrow_s8;
  reg     [       HALF-1:0] res_head_lo_q      [           9:10];
  reg     [       HALF-1:0] res_head_hi_q      [           9:10];
  reg                       res_neg_q          [           9:11];
  reg                       res_gt_lo_s11;
  reg                       res_gt_hi_s11;
  reg                       res_eq_hi_s11;
  reg     [       HALF-1:0] res_sum_lo_s11;
  reg                       res_carry_s11;
  reg     [       HALF-1:0] res_expo_hi_s11;
  reg     [AW_CLIENT_W-1:0] res_client_s11;
  reg     [AW_CLIENT_W-1:0] res_client_s12;
  reg     [          W-1:0] res_sum_s12;

  wire    [          W-1:0] res_expo;
  wire                      res_pre_hit;
  reg     [          W-1:0] res_expo_q;
  wire    [         HALF:0] res_head_lo_diff;
  wire    [         HALF:0] res_head_hi_diff;
  wire    [         HALF:0] res_sum_lo;
  wire    [       HALF-1:0] res_sum_hi;
  wire                      res_write;

  // releases waiting for the engine, oldest in slot 0
  reg                       slot_valid_q       [            0:1];
  reg     [AW_CLIENT_W-1:0] slot_client_q      [            0:1];
  reg     [          W-1:0] slot_amount_q      [            0:1];
  reg     [      AGE_W-1:0] slot_age_q         [            0:1];

  wire                      head_valid;
  wire    [AW_CLIENT_W-1:0] head_client;
  wire    [          W-1:0] head_amount;
  wire    [      AGE_W-1:0] head_age;
  wire                      engine_busy;
  wire                      rel_go;

  // exposure of the head, read a cycle ahead
  wire                      pre_slot0;
  wire                      pre_slot1;
  wire                      pre_report;
  wire    [AW_CLIENT_W-1:0] pre_client;
  wire    [          W-1:0] pre_amount;
  reg     [          W-1:0] head_amount_q;
  wire                      pre_rel_hit;
  wire                      pre_res_hit;
  reg     [          W-1:0] head_expo_q;

  // release stages
  reg                       rel_valid_s1;
  reg     [AW_CLIENT_W-1:0] rel_client_s1;
  reg     [       HALF-1:0] rel_diff_lo_s1;
  reg                       rel_borrow_s1;
  reg     [         HALF:0] rel_hi_plain_s1;
  reg     [         HALF:0] rel_hi_borrow_s1;

  wire    [          W-1:0] rel_expo;
  wire    [         HALF:0] rel_diff_lo;
  wire    [         HALF:0] rel_hi_plain;
  wire    [         HALF:0] rel_hi_borrow;
  wire    [         HALF:0] rel_diff_hi;
  wire    [          W-1:0] rel_expo_new;
  wire                      rel_refuse;
  wire                      rel_write;

  // readback
  reg                       rb_pend_q;
  reg     [AW_CLIENT_W-1:0] rb_client_q;

  // headroom, the limit less the notional, over edges 7 to 9
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 6'd0;
    end else begin
      res_valid_q <= {res_valid_q[11:7], ord_valid_s6};
    end
  end

  assign res_head_lo_diff = {1'b0, res_limit_s7[HALF-1:0]} - {1'b0, res_notional_q[7][HALF-1:0]};
  assign res_head_hi_diff = {1'b0, res_limit_hi_s8} -
      {1'b0, res_notional_q[8][W-1:HALF]} - {{HALF{1'b0}}, res_head_borrow_s8};

  always @(posedge clk) begin
    res_client_q[7] <= ord_client_s6;
    res_notional_q[7] <= ord_notional_s6;
    res_limit_s7 <= cfg_limit[ord_client_s6*W+:W];
    for (i = 8; i <= 10; i = i + 1) begin
      res_client_q[i] <= res_client_q[i-1];
    end
    for (i = 8; i <= 11; i = i + 1) begin
      res_notional_q[i] <= res_notional_q[i-1];
    end

    res_head_lo_s8 <= res_head_lo_diff[HALF-1:0];
    res_limit_hi_s8 <= res_limit_s7[W-1:HALF];
    res_head_borrow_s8 <= res_head_lo_diff[HALF];
    res_head_lo_q[9] <= res_head_lo_s8;
    res_head_hi_q[9] <= res_head_hi_diff[HALF-1:0];
    res_neg_q[9] <= res_head_hi_diff[HALF];
    res_head_lo_q[10] <= res_head_lo_q[9];
    res_head_hi_q[10] <= res_head_hi_q[9];
    res_neg_q[10] <= res_neg_q[9];
    res_neg_q[11] <= res_neg_q[10];
  end

  // The exposure is read at edge 10 for the compare at edge 11. A release
  // that writes at edge 10 is forwarded into the read, and no order writes
  // then because orders are eight cycles apart.
  assign res_pre_hit = rel_write && (rel_client_s1 == res_client_q[9]);

  always @(posedge clk) begin
    if (res_pre_hit) begin
      res_expo_q <= rel_expo_new;
    end else begin
      res_expo_q <= expo_q[res_client_q[9]];
    end
  end

  // edge 11: the exposure as of every earlier operation against the headroom,
  // and the low half of the new exposure
  assign res_expo   = res_expo_q;
  assign res_sum_lo = {1'b0, res_expo[HALF-1:0]} + {1'b0, res_notional_q[10][HALF-1:0]};

  always @(posedge clk) begin
    res_gt_lo_s11   <= (res_expo[HALF-1:0] > res_head_lo_q[10]);
    res_gt_hi_s11   <= (res_expo[W-1:HALF] > res_head_hi_q[10]);
    res_eq_hi_s11   <= (res_expo[W-1:HALF] == res_head_hi_q[10]);
    res_sum_lo_s11  <= res_sum_lo[HALF-1:0];
    res_carry_s11   <= res_sum_lo[HALF];
    res_expo_hi_s11 <= res_expo[W-1:HALF];
    res_client_s11  <= res_client_q[10];
  end

  // edge 12: verdict and the high half
  assign res_sum_hi = res_expo_hi_s11 + res_notional_q[11][W-1:HALF] +
      {{(HALF - 1) {1'b0}}, res_carry_s11};

  always @(posedge clk) begin
    ex_bad_s12 <= res_neg_q[11] || res_gt_hi_s11 || (res_eq_hi_s11 && res_gt_lo_s11);
    res_sum_s12 <= {res_sum_hi, res_sum_lo_s11};
    res_client_s12 <= res_client_s11;
  end

  // edge 13: an accepted new or replace order adds its notional
  assign res_write = res_valid_q[12] && ord_commit;

  // release queue. A release is ready in the cycle that follows the report's
  // last beat (age 0), six cycles before its apply edge.
  assign head_valid = slot_valid_q[0] || ep_rel_valid;
  assign head_client = slot_valid_q[0] ? slot_client_q[0] : ep_rel_client;
  assign head_amount = head_amount_q;
  assign head_age = slot_valid_q[0] ? slot_age_q[0] : {AGE_W{1'b0}};

  // an order holds the engine from edge 10 to its write at edge 13, and a
  // release for two cycles. A release goes only where it cannot meet an order
  // and after every order whose decision point comes before its apply edge.
  assign engine_busy = rel_valid_s1 || (|res_valid_q[12:9]);
  assign rel_go = head_valid && !engine_busy && !(res_valid_q[7] && (head_age == 3'd0)) &&
      !(res_valid_q[8] && (head_age <= 3'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 2; i = i + 1) begin
        slot_valid_q[i] <= 1'b0;
        slot_age_q[i]   <= {AGE_W{1'b0}};
      end
    end else begin
      if (slot_valid_q[0] && !rel_go) begin
        slot_valid_q[0] <= 1'b1;
        slot_valid_q[1] <= slot_valid_q[1] || ep_rel_valid;
      end else if (slot_valid_q[0]) begin
        slot_valid_q[0] <= slot_valid_q[1] || ep_rel_valid;
        slot_valid_q[1] <= slot_valid_q[1] && ep_rel_valid;
      end else begin
        slot_valid_q[0] <= ep_rel_valid && !rel_go;
        slot_valid_q[1] <= 1'b0;
      end
      for (i = 0; i < 2; i = i + 1) begin
        if (slot_age_q[i] != AGE_MAX) begin
          slot_age_q[i] <= slot_age_q[i] + 1'b1;
        end
      end
      if (slot_valid_q[0] && rel_go) begin
        slot_age_q[0] <= slot_valid_q[1] ? slot_age_q[1] + 1'b1 : 3'd1;
        slot_age_q[1] <= 3'd1;
      end else if (slot_valid_q[0]) begin
        if (!slot_valid_q[1]) begin
          slot_age_q[1] <= 3'd1;
        end
      end else begin
        slot_age_q[0] <= 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_valid_q[0] && rel_go) begin
      slot_client_q[0] <= slot_valid_q[1] ? slot_client_q[1] : ep_rel_client;
      slot_amount_q[0] <= slot_valid_q[1] ? slot_amount_q[1] : ep_rel_amount;
      slot_client_q[1] <= ep_rel_client;
      slot_amount_q[1] <= ep_rel_amount;
    end else if (slot_valid_q[0]) begin
      if (!slot_valid_q[1]) begin
        slot_client_q[1] <= ep_rel_client;
        slot_amount_q[1] <= ep_rel_amount;
      end
    end else begin
      slot_client_q[0] <= ep_rel_client;
      slot_amount_q[0] <= ep_rel_amount;
    end
  end

  // The head's exposure and amount are taken in the cycle before, for the
  // release that will head the queue then, which is not always the current
  // head. A write at the same edge is forwarded into the read, so the read
  // sees every operation applied before the release would have read.
  assign pre_slot0 = slot_valid_q[0] && !rel_go;
  assign pre_slot1 = slot_valid_q[0] && slot_valid_q[1];
  assign pre_report = ep_rel_valid && (slot_valid_q[0] || !rel_go);
  assign pre_client = pre_slot0 ? slot_client_q[0] : pre_slot1 ? slot_client_q[1] :
      pre_report ? ep_rel_client : ep_next_client;
  assign pre_amount = pre_slot0 ? slot_amount_q[0] : pre_slot1 ? slot_amount_q[1] :
      pre_report ? ep_rel_amount : ep_next_amount;
  assign pre_rel_hit = rel_write && (rel_client_s1 == pre_client);
  assign pre_res_hit = res_write && (res_client_s12 == pre_client);

  always @(posedge clk) begin
    if (pre_rel_hit) begin
      head_expo_q <= rel_expo_new;
    end else if (pre_res_hit) begin
      head_expo_q <= res_sum_s12;
    end else begin
      head_expo_q <= expo_q[pre_client];
    end
    head_amount_q <= pre_amount;
  end

  // release, refused by the borrow of its high half. The high half is
  // taken with and without the low half's borrow a cycle early, so that the
  // write enable of the exposure array follows a 2:1 pick, not a subtract.
  assign rel_expo = head_expo_q;
  assign rel_diff_lo = {1'b0, rel_expo[HALF-1:0]} - {1'b0, head_amount[HALF-1:0]};
  assign rel_hi_plain = {1'b0, rel_expo[W-1:HALF]} - {1'b0, head_amount[W-1:HALF]};
  assign rel_hi_borrow = {1'b0, rel_expo[W-1:HALF]} + {1'b1, ~head_amount[W-1:HALF]};
  assign rel_diff_hi = rel_borrow_s1 ? rel_hi_borrow_s1 : rel_hi_plain_s1;
  assign rel_expo_new = {rel_diff_hi[HALF-1:0], rel_diff_lo_s1};
  assign rel_refuse = rel_diff_hi[HALF];
  assign rel_write = rel_valid_s1 && !rel_refuse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_s1 <= 1'b0;
      ex_refuse_valid <= 1'b0;
    end else begin
      rel_valid_s1 <= rel_go;
      ex_refuse_valid <= rel_valid_s1 && rel_refuse;
    end
  end

  always @(posedge clk) begin
    rel_client_s1 <= head_client;
    rel_diff_lo_s1 <= rel_diff_lo[HALF-1:0];
    rel_borrow_s1 <= rel_diff_lo[HALF];
    rel_hi_plain_s1 <= rel_hi_plain;
    rel_hi_borrow_s1 <= rel_hi_borrow;
    ex_refuse_client <= rel_client_s1;
  end

  // exposure array
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < AW_N_CLIENT; i = i + 1) begin
        expo_q[i] <= {W{1'b0}};
      end
    end else if (rel_write) begin
      expo_q[rel_client_s1] <= rel_expo_new;
    end else if (res_write) begin
      expo_q[res_client_s12] <= res_sum_s12;
    end
  end

  // readback for the exposure registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_pend_q <= 1'b0;
      rp_expo_valid <= 1'b0;
    end else begin
      rb_pend_q <= ctl_expo_req;
      rp_expo_valid <= rb_pend_q;
    end
  end

  always @(posedge clk) begin
    if (ctl_expo_req) begin
      rb_client_q <= ctl_expo_client;
    end
    if (rb_pend_q) begin
      rp_expo_value <= expo_q[rb_client_q];
    end
  end

endmodule
