module aw_pkt_order (
    clk,
    rst_n,
    open_en,
    open_slot,
    open_chan,
    open_ahead,
    open_ahead_zero,
    done_en,
    done_slot,
    free_en,
    free_slot,
    flush_en,
    flush_chan,
    apop_en,
    apop_chan,
    gap_valid,
    gap_avail_next,
    apply_avail_next,
    slot_open,
    chan_ready,
    chan_from_gap,
    chan_slot
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer LC_W = CELL_W + 1;
  localparam [LC_W-1:0] LC_ONE = {{(LC_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // list ops of the update stage
  input wire open_en;
  input wire [AW_GAP_W-1:0] open_slot;
  input wire [AW_CHAN_W-1:0] open_chan;
  input wire [LC_W-1:0] open_ahead;
  input wire open_ahead_zero;
  input wire done_en;
  input wire [AW_GAP_W-1:0] done_slot;
  input wire free_en;
  input wire [AW_GAP_W-1:0] free_slot;
  input wire flush_en;
  input wire [AW_CHAN_W-1:0] flush_chan;

  // pop of an apply queue head
  input wire apop_en;
  input wire [AW_CHAN_W-1:0] apop_chan;

  // list state
  input wire [AW_N_GAP-1:0] gap_valid;
  input wire [AW_N_GAP-1:0] gap_avail_next;
  input wire [AW_N_CHAN-1:0] apply_avail_next;

  // per slot and per channel
  output wire [AW_N_GAP-1:0] slot_open;
  output wire [AW_N_CHAN-1:0] chan_ready;
  output wire [AW_N_CHAN-1:0] chan_from_gap;
  output wire [AW_N_CHAN*AW_GAP_W-1:0] chan_slot;

  // per slot: channel, done mark, packets of the channel's apply queue
  // ahead of the gap, and the open slots of the channel opened before it
  reg [AW_N_GAP-1:0] open_q;
  reg [AW_N_GAP-1:0] done_q;
  reg [AW_N_GAP-1:0] zero_q;
  reg [AW_N_GAP*AW_CHAN_W-1:0] chan_q;
  reg [AW_N_GAP*LC_W-1:0] ahead_q;
  reg [AW_N_GAP*AW_N_GAP-1:0] before_q;

  reg [AW_N_GAP-1:0] open_n;
  reg [AW_N_GAP-1:0] done_n;
  reg [AW_N_GAP-1:0] zero_n;
  reg [AW_N_GAP*AW_CHAN_W-1:0] chan_n;
  reg [AW_N_GAP*LC_W-1:0] ahead_n;
  reg [AW_N_GAP*AW_N_GAP-1:0] before_n;
  reg [AW_N_GAP-1:0] remove;
  reg [AW_N_GAP-1:0] keep;
  reg [AW_N_GAP-1:0] same_chan;
  reg [AW_N_GAP-1:0] head_n;

  integer s;
  integer t;
  integer c;

  // a done slot whose list is empty lifts, and so does a freed one
  always @(*) begin
    for (s = 0; s < AW_N_GAP; s = s + 1) begin
      remove[s] = (open_q[s] && done_q[s] && !gap_valid[s]) ||
          (free_en && (free_slot == s[AW_GAP_W-1:0]));
    end
    keep = open_q & ~remove;
    for (t = 0; t < AW_N_GAP; t = t + 1) begin
      same_chan[t] = (chan_q[t*AW_CHAN_W+:AW_CHAN_W] == open_chan);
    end
  end

  always @(*) begin
    open_n   = keep;
    done_n   = done_q;
    zero_n   = zero_q;
    chan_n   = chan_q;
    ahead_n  = ahead_q;
    before_n = before_q;
    for (s = 0; s < AW_N_GAP; s = s + 1) begin
      before_n[s*AW_N_GAP+:AW_N_GAP] = before_q[s*AW_N_GAP+:AW_N_GAP] & ~remove;

      if (done_en && (done_slot == s[AW_GAP_W-1:0])) begin
        done_n[s] = 1'b1;
      end

      // every apply pop of the channel passes one packet ahead of the gap
      if (apop_en && open_q[s] && !zero_q[s] && (chan_q[s*AW_CHAN_W+:AW_CHAN_W] == apop_chan)) begin
        ahead_n[s*LC_W+:LC_W] = ahead_q[s*LC_W+:LC_W] - LC_ONE;
        zero_n[s] = (ahead_q[s*LC_W+:LC_W] == LC_ONE);
      end

      if (flush_en && (chan_q[s*AW_CHAN_W+:AW_CHAN_W] == flush_chan)) begin
        ahead_n[s*LC_W+:LC_W] = {LC_W{1'b0}};
        zero_n[s] = 1'b1;
      end

      if (open_en && (open_slot == s[AW_GAP_W-1:0])) begin
        open_n[s] = 1'b1;
        done_n[s] = 1'b0;
        zero_n[s] = open_ahead_zero;
        chan_n[s*AW_CHAN_W+:AW_CHAN_W] = open_chan;
        ahead_n[s*LC_W+:LC_W] = open_ahead;
        before_n[s*AW_N_GAP+:AW_N_GAP] = keep & same_chan;
        before_n[s*AW_N_GAP+s] = 1'b0;
      end
    end

    // the first open slot of a channel with nothing ahead holds its head
    for (s = 0; s < AW_N_GAP; s = s + 1) begin
      head_n[s] = open_n[s] && zero_n[s] && (before_n[s*AW_N_GAP+:AW_N_GAP] == {AW_N_GAP{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= {AW_N_GAP{1'b0}};
      done_q   <= {AW_N_GAP{1'b0}};
      zero_q   <= {AW_N_GAP{1'b0}};
      chan_q   <= {(AW_N_GAP * AW_CHAN_W) {1'b0}};
      ahead_q  <= {(AW_N_GAP * LC_W) {1'b0}};
      before_q <= {(AW_N_GAP * AW_N_GAP) {1'b0}};
    end else begin
      open_q   <= open_n;
      done_q   <= done_n;
      zero_q   <= zero_n;
      chan_q   <= chan_n;
      ahead_q  <= ahead_n;
      before_q <= before_n;
    end
  end

  // channel readiness and the source of its next pop
  reg [AW_N_CHAN-1:0] blocked;
  reg [AW_N_CHAN-1:0] gap_ready;
  reg [AW_N_CHAN*AW_GAP_W-1:0] head_slot;
  reg [AW_N_CHAN-1:0] ready_q;
  reg [AW_N_CHAN-1:0] from_gap_q;
  reg [AW_N_CHAN*AW_GAP_W-1:0] slot_q;

  always @(*) begin
    blocked   = {AW_N_CHAN{1'b0}};
    gap_ready = {AW_N_CHAN{1'b0}};
    head_slot = {(AW_N_CHAN * AW_GAP_W) {1'b0}};
    for (c = 0; c < AW_N_CHAN; c = c + 1) begin
      for (s = 0; s < AW_N_GAP; s = s + 1) begin
        if (head_n[s] && (chan_n[s*AW_CHAN_W+:AW_CHAN_W] == c[AW_CHAN_W-1:0])) begin
          blocked[c] = 1'b1;
          gap_ready[c] = gap_avail_next[s];
          head_slot[c*AW_GAP_W+:AW_GAP_W] = s[AW_GAP_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {AW_N_CHAN{1'b0}};
      from_gap_q <= {AW_N_CHAN{1'b0}};
      slot_q <= {(AW_N_CHAN * AW_GAP_W) {1'b0}};
    end else begin
      ready_q <= gap_ready | (~blocked & apply_avail_next);
      from_gap_q <= blocked;
      slot_q <= head_slot;
    end
  end

  assign slot_open = open_q;
  assign chan_ready = ready_q;
  assign chan_from_gap = from_gap_q;
  assign chan_slot = slot_q;

endmodule
