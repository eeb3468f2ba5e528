module aw_gap_slots (
    input wire clk,
    input wire rst_n,
    input wire [4:0] key_chan,
    input wire [31:0] key_sess,
    input wire [63:0] key_seq,
    input wire [4:0] scan_chan,
    input wire [7:0] open_slot,
    input wire [4:0] open_chan,
    input wire [31:0] open_sess,
    input wire [63:0] open_first,
    input wire open_first_lo_max,
    input wire [12:0] open_count,
    input wire [63:0] open_due,
    input wire [63:0] deadline_now,
    input wire [7:0] fill_slot,
    input wire [7:0] clear_slot,
    input wire [7:0] retry_slot,
    input wire [7:0] sent_slot,
    input wire [7:0] start_slot,
    output wire [7:0] slot_valid,
    output wire [7:0] slot_owed,
    output wire [7:0] owed_oldest,
    output wire [7:0] key_match,
    output wire [7:0] key_lo_eq,
    output wire [7:0] key_hi_eq,
    output wire [7:0] scan_match,
    output wire [7:0] slot_oldest,
    output wire [7:0] slot_last,
    output wire [7:0] slot_retry_max,
    output wire [7:0] slot_write,
    output wire [39:0] slot_chan,
    output wire [255:0] slot_sess,
    output wire [511:0] slot_deadline,
    output wire [511:0] req_first,
    output wire [103:0] req_count
);

  `include "aw_defs.vh"

  localparam integer NG = AW_N_GAP;
  localparam integer RW = AW_GAP_RETRY_W;
  localparam [RW-1:0] RETRY_MAX = AW_RETRY_MAX[RW-1:0];
  localparam [AW_GAP_CNT_W-1:0] COUNT_ONE = 1;
  localparam [AW_GAP_CNT_W-1:0] COUNT_TWO = 2;
  localparam [31:0] LO_BEFORE_MAX = 32'hffff_fffe;

  reg [NG-1:0] valid_q;
  reg [NG-1:0] owed_q;
  reg [NG-1:0] older_q[0:NG-1];
  integer row;

  // A slot opens waiting for its first request, which falls due at open_due.
  // The due time is loaded as the slot's deadline, so its expiry is taken
  // like a retry's, only without counting a retry. Every later deadline is
  // loaded when the first beat of the slot's request frame leaves, and the
  // timer ignores the slot from the time it owes a request until then, so no
  // retry falls due before the request it follows.
  reg [NG-1:0] first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {NG{1'b0}};
      owed_q  <= {NG{1'b0}};
      first_q <= {NG{1'b0}};
    end else begin
      valid_q <= (valid_q | open_slot) & ~clear_slot;
      owed_q  <= ((owed_q & ~sent_slot) | retry_slot) & ~clear_slot;
      first_q <= (first_q | open_slot) & ~retry_slot & ~clear_slot;
    end
  end

  // age order: every open slot is older than the one being opened

  always @(posedge clk) begin
    for (row = 0; row < NG; row = row + 1) begin
      if (open_slot[row]) begin
        older_q[row] <= {NG{1'b0}};
      end else begin
        older_q[row] <= older_q[row] | (open_slot & {NG{valid_q[row]}});
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < NG; slot = slot + 1) begin : g_slot
      reg [AW_CHAN_W-1:0] chan_q;
      reg [AW_FSESS_W-1:0] sess_q;
      reg [AW_SEQ_W-1:0] next_q;
      reg lo_max_q;
      reg [AW_GAP_CNT_W-1:0] remain_q;
      reg last_q;
      reg [RW-1:0] retry_q;
      reg [AW_TIME_W-1:0] deadline_q;
      reg [AW_SEQ_W-1:0] req_first_q;
      reg [AW_GAP_CNT_W-1:0] req_count_q;
      wire [NG-1:0] older_col;
      genvar other;

      // slot fields
      always @(posedge clk) begin
        if (open_slot[slot]) begin
          chan_q   <= open_chan;
          sess_q   <= open_sess;
          next_q   <= open_first;
          lo_max_q <= open_first_lo_max;
          remain_q <= open_count;
          last_q   <= (open_count == COUNT_ONE);
        end else if (fill_slot[slot]) begin
          next_q   <= {next_q[63:32] + {31'd0, lo_max_q}, next_q[31:0] + 32'd1};
          lo_max_q <= (next_q[31:0] == LO_BEFORE_MAX);
          remain_q <= remain_q - COUNT_ONE;
          last_q   <= (remain_q == COUNT_TWO);
        end
      end

      // retry count and timer
      always @(posedge clk) begin
        if (open_slot[slot]) begin
          retry_q <= {RW{1'b0}};
          deadline_q <= open_due;
        end else begin
          if (retry_slot[slot]) begin
            retry_q <= retry_q + {{(RW - 1) {1'b0}}, !first_q[slot]};
          end
          if (start_slot[slot]) begin
            deadline_q <= deadline_now;
          end
        end
      end

      // range of the request owed, the part still missing when it falls due
      always @(posedge clk) begin
        if (retry_slot[slot]) begin
          req_first_q <= next_q;
          req_count_q <= remain_q;
        end
      end

      // fill candidate against the next awaited sequence, in halves
      assign key_match[slot]  = valid_q[slot] && (chan_q == key_chan) && (sess_q == key_sess);
      assign key_lo_eq[slot]  = (next_q[31:0] == key_seq[31:0]);
      assign key_hi_eq[slot]  = (next_q[63:32] == key_seq[63:32]);
      assign scan_match[slot] = valid_q[slot] && (chan_q == scan_chan);

      for (other = 0; other < NG; other = other + 1) begin : g_col
        assign older_col[other] = older_q[other][slot];
      end
      assign slot_oldest[slot] = valid_q[slot] && ((older_col & valid_q) == {NG{1'b0}});
      assign owed_oldest[slot] = owed_q[slot] && ((older_col & owed_q) == {NG{1'b0}});

      assign slot_last[slot] = last_q;
      assign slot_retry_max[slot] = !first_q[slot] && (retry_q == RETRY_MAX);
      assign slot_write[slot] = open_slot[slot] || fill_slot[slot] || clear_slot[slot] ||
          retry_slot[slot] || start_slot[slot];
      assign slot_chan[slot*AW_CHAN_W+:AW_CHAN_W] = chan_q;
      assign slot_sess[slot*AW_FSESS_W+:AW_FSESS_W] = sess_q;
      assign slot_deadline[slot*AW_TIME_W+:AW_TIME_W] = deadline_q;
      assign req_first[slot*AW_SEQ_W+:AW_SEQ_W] = req_first_q;
      assign req_count[slot*AW_GAP_CNT_W+:AW_GAP_CNT_W] = req_count_q;
    end
  endgenerate

  assign slot_valid = valid_q;
  assign slot_owed  = owed_q;

endmodule
