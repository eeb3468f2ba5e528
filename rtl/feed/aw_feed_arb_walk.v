module aw_feed_arb_walk #(
    parameter integer CELL_W = 12,
    parameter integer META_W = 111,
    parameter integer META_HELD = 0,
    parameter integer META_DIRECT = 1,
    parameter integer META_CHAN_LSB = 2,
    parameter integer META_SESS_LSB = 7,
    parameter integer META_SEQ_LSB = 39,
    parameter integer META_GEN_LSB = 103
) (
    input wire clk,
    input wire rst_n,
    input wire walk_enable,
    input wire walk_issue_ok,
    input wire walk_hold_off,
    input wire wq_valid,
    input wire [4:0] wq_chan,
    output wire wq_ready,
    output wire [4:0] wk_chan,
    output wire [31:0] wk_chan_sel,
    input wire [63:0] wk_ch_e,
    input wire [10:0] wk_ch_r,
    input wire wk_ch_known,
    input wire wk_ch_last,
    input wire wk_ch_exact,
    input wire [31:0] wk_ch_sess,
    input wire [7:0] wk_ch_gen,
    output wire wk_ring_re,
    output wire [14:0] wk_ring_addr_next,
    input wire [CELL_W-1:0] ring_rdata,
    output wire wk_meta_re,
    input wire [META_W-1:0] meta_rdata,
    output wire wk_hit,
    output wire wk_hit_direct,
    output wire [CELL_W-1:0] wk_hit_cell,
    output wire [CELL_W-1:0] wk_hit_cell_next,
    output wire [63:0] wk_hit_seq,
    output wire wk_r_dec,
    output wire wk_e_we,
    output wire [63:0] wk_e_value,
    output wire wk_done,
    output wire wk_miss_known,
    output wire wk_busy
);

  `include "aw_defs.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_START = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;
  localparam [1:0] MAX_IN_FLIGHT = 2'd3;

  reg [1:0] state_q;
  reg [4:0] chan_q;
  reg [AW_N_CHAN-1:0] chan_sel_q;
  reg [63:0] start_e_q;
  reg [10:0] start_r_q;
  reg [31:0] issue_lo_q;
  reg [31:0] issue_hi_q;
  reg issue_lo_max_q;
  reg [10:0] room_r_q;
  reg room_exact_q;

  // stage valids and payload
  reg v_w1;
  reg v_w2;
  reg v_w3;
  reg v_w4;
  reg v_w5;
  reg [63:0] seq_w1;
  reg [63:0] seq_w2;
  reg [63:0] seq_w3;
  reg [63:0] seq_w4;
  reg [63:0] seq_w5;
  reg [CELL_W-1:0] cell_w2;
  reg [CELL_W-1:0] cell_w3;
  reg [CELL_W-1:0] cell_w4;
  reg [CELL_W-1:0] cell_w5;
  reg [META_W-1:0] meta_w4;
  reg held_w5;
  reg direct_w5;
  reg chan_eq_w5;
  reg sess_eq_w5;
  reg seq_lo_eq_w5;
  reg seq_hi_eq_w5;
  reg gen_eq_w5;
  reg [32:0] seq_inc_lo_w5;

  wire [1:0] in_flight;
  wire known_room;
  wire issue;
  wire flush;
  wire hit_w5;
  wire known_phase;
  wire last_known;
  wire done;
  wire retry;
  wire [32:0] start_sub;
  wire [31:0] start_hi_dec;
  wire [31:0] issue_inc;
  wire [AW_WINDOW_W-1:0] issue_low_next;

  // activation
  assign wq_ready = walk_enable && (state_q == ST_IDLE);
  assign start_sub = {1'b0, start_e_q[31:0]} - {22'd0, start_r_q};
  assign start_hi_dec = start_e_q[63:32] - 32'd1;

  // issue on odd cycles while the ring port is free
  assign in_flight = {1'b0, v_w1} + {1'b0, v_w2} + {1'b0, v_w3} + {1'b0, v_w4};
  assign known_room = ({9'd0, in_flight} < room_r_q);
  // issues fall on odd cycles and decisions on even ones, so a flush never
  // meets an issue
  assign issue = (state_q == ST_RUN) && walk_issue_ok && (in_flight < MAX_IN_FLIGHT) &&
      (known_room || !room_exact_q);
  assign issue_inc = issue_lo_q + 32'd1;

  // below the known count every position is a certain hit. Past it the walk
  // ends at the first position not held, unless a recent write may hide it.
  assign hit_w5 = held_w5 && chan_eq_w5 && sess_eq_w5 && seq_lo_eq_w5 && seq_hi_eq_w5 && gen_eq_w5;
  assign known_phase = wk_ch_known;
  assign last_known = wk_ch_last;
  assign retry = v_w5 && !hit_w5 && !known_phase && walk_hold_off;
  assign done = v_w5 && !retry && (!hit_w5 || (known_phase && last_known && wk_ch_exact));
  assign flush = done || retry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      chan_q <= 5'd0;
      chan_sel_q <= {{(AW_N_CHAN - 1) {1'b0}}, 1'b1};
      v_w1 <= 1'b0;
      v_w2 <= 1'b0;
      v_w3 <= 1'b0;
      v_w4 <= 1'b0;
      v_w5 <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (wq_valid && wq_ready) begin
            chan_q <= wq_chan;
            chan_sel_q <= {{(AW_N_CHAN - 1) {1'b0}}, 1'b1} << wq_chan;
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          state_q <= ST_START;
        end
        ST_START: begin
          state_q <= ST_RUN;
        end
        default: begin
          if (done) begin
            state_q <= ST_IDLE;
          end
        end
      endcase

      v_w1 <= issue;
      v_w2 <= v_w1 && !flush;
      v_w3 <= v_w2 && !flush;
      v_w4 <= v_w3 && !flush;
      v_w5 <= v_w4 && !flush;
    end
  end

  // issue looks at the known count one cycle late, with this cycle's step
  // taken off, to keep the channel mux off the ring address path. A count
  // raised by intake in the same cycle is seen one issue later.
  always @(posedge clk) begin
    room_r_q <= wk_ch_r - {10'd0, wk_r_dec};
    room_exact_q <= wk_ch_exact;
  end

  // start position: next undecided sequence is E minus the known count. E
  // and the count are taken in one cycle and subtracted in the next, to keep
  // the channel select and the borrow chain in separate cycles.
  always @(posedge clk) begin
    if (state_q == ST_LOAD) begin
      start_e_q <= wk_ch_e;
      start_r_q <= wk_ch_r;
    end
    if (state_q == ST_START) begin
      issue_lo_q <= start_sub[31:0];
      issue_hi_q <= start_sub[32] ? start_hi_dec : start_e_q[63:32];
      issue_lo_max_q <= (start_sub[31:0] == 32'hffff_ffff);
    end else if (retry) begin
      issue_lo_q <= seq_w5[31:0];
      issue_hi_q <= seq_w5[63:32];
      issue_lo_max_q <= (seq_w5[31:0] == 32'hffff_ffff);
    end else if (issue) begin
      issue_lo_q <= issue_inc;
      issue_lo_max_q <= (issue_lo_q == 32'hffff_fffe);
      if (issue_lo_max_q) begin
        issue_hi_q <= issue_hi_q + 32'd1;
      end
    end
  end

  // ring data is registered, then used as the meta address
  always @(posedge clk) begin
    seq_w1 <= {issue_hi_q, issue_lo_q};
    seq_w2 <= seq_w1;
    cell_w2 <= ring_rdata;
    seq_w3 <= seq_w2;
    cell_w3 <= cell_w2;
    seq_w4 <= seq_w3;
    cell_w4 <= cell_w3;
    meta_w4 <= meta_rdata;
    seq_w5 <= seq_w4;
    cell_w5 <= cell_w4;
    held_w5 <= meta_w4[META_HELD];
    direct_w5 <= meta_w4[META_DIRECT];
    chan_eq_w5 <= (meta_w4[META_CHAN_LSB+:AW_CHAN_W] == chan_q);
    sess_eq_w5 <= (meta_w4[META_SESS_LSB+:AW_FSESS_W] == wk_ch_sess);
    seq_lo_eq_w5 <= (meta_w4[META_SEQ_LSB+:32] == seq_w4[31:0]);
    seq_hi_eq_w5 <= (meta_w4[META_SEQ_LSB+32+:32] == seq_w4[63:32]);
    gen_eq_w5 <= (meta_w4[META_GEN_LSB+:AW_HOLD_GEN_W] == wk_ch_gen);
    seq_inc_lo_w5 <= {1'b0, seq_w4[31:0]} + 33'd1;
  end

  assign wk_chan = chan_q;
  assign wk_chan_sel = chan_sel_q;
  assign wk_ring_re = issue;

  // ring address of the next cycle, for the registered ring port. The channel
  // is loaded two cycles before the first issue.
  assign issue_low_next = (state_q == ST_START) ? start_sub[AW_WINDOW_W-1:0] :
      (retry ? seq_w5[AW_WINDOW_W-1:0] :
      (issue ? issue_inc[AW_WINDOW_W-1:0] : issue_lo_q[AW_WINDOW_W-1:0]));
  assign wk_ring_addr_next = {chan_q, issue_low_next};

  assign wk_meta_re = v_w2;

  assign wk_hit = v_w5 && hit_w5;
  assign wk_hit_direct = direct_w5;
  assign wk_hit_cell = cell_w5;
  assign wk_hit_cell_next = cell_w4;
  assign wk_hit_seq = seq_w5;
  assign wk_r_dec = v_w5 && hit_w5 && known_phase;
  assign wk_e_we = v_w5 && hit_w5 && !known_phase;
  assign wk_e_value = {seq_w5[63:32] + {31'd0, seq_inc_lo_w5[32]}, seq_inc_lo_w5[31:0]};
  assign wk_done = done;
  assign wk_miss_known = v_w5 && !hit_w5 && known_phase;

  assign wk_busy = (state_q != ST_IDLE);

endmodule
