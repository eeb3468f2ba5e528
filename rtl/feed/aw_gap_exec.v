module aw_gap_exec #(
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire b_valid_q,
    input wire b_int_q,
    input wire [1:0] b_kind_q,
    input wire b_rsy_q,
    input wire b_close_q,
    input wire b_wm_q,
    input wire [2:0] b_slot_q,
    input wire [3:0] b_code_q,
    input wire [$clog2(BUF_CELLS)-1:0] b_pkt_q,
    input wire [4:0] b_chan_q,
    input wire [63:0] b_seq_q,
    input wire [1:0] b_line_q,
    input wire [63:0] b_time_q,
    input wire [63:0] b_high_q,
    input wire [12:0] b_count_q,
    input wire [2:0] b_cause_q,
    input wire b_large_q,
    input wire [63:0] b_e_base_q,
    input wire [12:0] b_e_add_q,
    input wire [7:0] hit_vec,
    input wire [2:0] hit_idx,
    input wire [7:0] scan_vec,
    input wire [2:0] scan_idx,
    input wire [2:0] free_idx,
    input wire [7:0] slot_valid,
    input wire [7:0] slot_expired,
    input wire [7:0] slot_retry_max,
    input wire [7:0] slot_last,
    input wire [4:0] b_slot_chan,
    input wire [3:0] chan_epoch,
    input wire [63:0] chan_e_base,
    input wire [12:0] chan_e_add,
    input wire hole_room,
    input wire wm_start,
    output reg b_done,
    output reg to_rsy,
    output reg [2:0] to_rsy_cause,
    output reg [63:0] to_rsy_base,
    output reg [12:0] to_rsy_add,
    output reg to_close,
    output reg [7:0] open_slot,
    output reg [7:0] fill_slot,
    output reg [7:0] clear_slot,
    output reg [7:0] retry_slot,
    output reg e_write,
    output reg [63:0] e_base_in,
    output reg [12:0] e_add_in,
    output reg hole_push,
    output reg [2:0] hole_code,
    output reg [63:0] hole_base,
    output reg [12:0] hole_add,
    output reg [63:0] hole_time,
    output reg [63:0] hole_high,
    output reg rsy_push,
    output reg gap_push,
    output reg gap_closed,
    output reg [2:0] gap_slot,
    output reg decl_taken,
    output wire [4:0] lists_free,
    output reg wm_busy_q,
    output wire seq_lop_valid,
    input wire pb_lop_ready,
    output wire [3:0] seq_lop_code,
    output wire [$clog2(BUF_CELLS)-1:0] seq_lop_pkt,
    output wire [4:0] seq_lop_chan,
    output wire [3:0] seq_lop_epoch,
    output wire [2:0] seq_lop_slot,
    input wire [4:0] pb_gap_idle,
    input wire pb_gap_opened,
    output wire rec_ev_valid,
    output wire [2:0] rec_ev_code,
    output wire [1:0] rec_ev_line,
    output wire [4:0] rec_ev_chan
);

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer NG = AW_N_GAP;
  localparam integer CNT_W = AW_GAP_CNT_W;
  localparam integer OUT_W = AW_LOP_W + CELL_W + AW_CHAN_W + AW_EPOCH_W + AW_GAP_W;
  localparam integer OUT_CNT_W = $clog2(AW_GAP_OUT_DEPTH + 1);
  localparam [CNT_W-1:0] ADD_ONE = 1;
  localparam [OUT_CNT_W-1:0] OUT_ONE = 1;
  localparam [AW_GAP_WM_SETTLE_W-1:0] WM_SETTLE = AW_GAP_WM_SETTLE[AW_GAP_WM_SETTLE_W-1:0];
  localparam integer LISTS_W = 5;
  localparam [LISTS_W-1:0] LISTS_ONE = {{(LISTS_W - 1) {1'b0}}, 1'b1};

  reg out_push;
  reg [AW_LOP_W-1:0] out_code;
  reg [CELL_W-1:0] out_pkt;
  reg [AW_EPOCH_W-1:0] out_epoch;
  reg [AW_GAP_W-1:0] out_slot;
  reg ev_push;
  reg [AW_VERDICT_W-1:0] ev_code;
  wire out_ready;
  wire out_pop;
  wire [OUT_W-1:0] out_data;
  wire [OUT_CNT_W-1:0] out_count;
  wire free_any;
  wire stamped;
  wire rsy_final;
  wire rsy_own;
  reg wm_drain_q;
  reg [OUT_CNT_W-1:0] wm_left_q;
  reg [AW_GAP_WM_SETTLE_W-1:0] wm_settle_q;
  reg rec_ev_valid_q;
  reg [AW_VERDICT_W-1:0] rec_ev_code_q;
  reg [AW_LINE_W-1:0] rec_ev_line_q;
  reg [AW_CHAN_W-1:0] rec_ev_chan_q;

  // a slot is free only while the buffer has an idle gap list for it. Lists
  // whose GAP_OPEN has left but not yet reached the buffer are counted out.
  reg [LISTS_W-1:0] lists_sent_q;
  wire list_idle;
  wire list_sent;

  assign list_sent = out_push && (out_code == AW_LOP_GAP_OPEN);
  assign list_idle = (pb_gap_idle > lists_sent_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lists_sent_q <= {LISTS_W{1'b0}};
    end else if (list_sent && !pb_gap_opened) begin
      lists_sent_q <= lists_sent_q + LISTS_ONE;
    end else if (!list_sent && pb_gap_opened) begin
      lists_sent_q <= lists_sent_q - LISTS_ONE;
    end
  end

  assign free_any   = (slot_valid != {NG{1'b1}}) && list_idle;
  assign lists_free = list_idle ? (pb_gap_idle - lists_sent_q) : {LISTS_W{1'b0}};

  // hole event fields depend on the mode only, to keep the slot scan off the adder's path
  always @(*) begin
    if (b_rsy_q) begin
      hole_code = AW_HEV_RESYNC;
      hole_base = b_e_base_q;
      hole_add  = b_e_add_q;
      hole_high = {AW_SEQ_W{1'b0}};
    end else begin
      hole_code = AW_HEV_FILL;
      hole_base = b_seq_q;
      hole_add  = {CNT_W{1'b0}};
      hole_high = b_high_q;
    end
    hole_time = b_time_q;
  end

  // execution
  assign stamped   = (b_code_q == AW_LOP_APPLY) || (b_code_q == AW_LOP_MOVE_HELD);
  assign rsy_final = b_valid_q && b_rsy_q && (scan_vec == {NG{1'b0}}) && out_ready && hole_room;

  // the arbiter tells the watchdog of its own resyncs, in judge order
  assign rsy_own   = b_int_q || (b_code_q != AW_LOP_RESYNC);

  always @(*) begin
    b_done = 1'b0;
    to_rsy = 1'b0;
    to_rsy_cause = b_cause_q;
    to_rsy_base = b_seq_q;
    to_rsy_add = {CNT_W{1'b0}};
    to_close = 1'b0;
    out_push = 1'b0;
    out_code = b_code_q;
    out_pkt = {CELL_W{1'b0}};
    out_epoch = {AW_EPOCH_W{1'b0}};
    out_slot = {AW_GAP_W{1'b0}};
    ev_push = 1'b0;
    ev_code = AW_VERDICT_FILL;
    hole_push = 1'b0;
    rsy_push = 1'b0;
    gap_push = 1'b0;
    gap_closed = 1'b0;
    gap_slot = b_slot_q;
    decl_taken = 1'b0;
    e_write = 1'b0;
    e_base_in = b_seq_q;
    e_add_in = {CNT_W{1'b0}};
    open_slot = {NG{1'b0}};
    fill_slot = {NG{1'b0}};
    clear_slot = {NG{1'b0}};
    retry_slot = {NG{1'b0}};

    if (b_valid_q && b_rsy_q) begin
      // resync: every slot of the channel, then its apply queue
      if (scan_vec != {NG{1'b0}}) begin
        if (out_ready) begin
          out_push = 1'b1;
          out_code = AW_LOP_FREE_GAP;
          out_slot = scan_idx;
          clear_slot[scan_idx] = 1'b1;
        end
      end else if (rsy_final) begin
        out_push = 1'b1;
        out_code = AW_LOP_FREE_APPLY;
        rsy_push = 1'b1;
        hole_push = rsy_own;
        e_write = 1'b1;
        e_base_in = b_e_base_q;
        e_add_in = b_e_add_q;
        b_done = 1'b1;
      end
    end else if (b_valid_q && b_close_q) begin
      // the gap's last packet is appended
      if (out_ready) begin
        out_push = 1'b1;
        out_code = AW_LOP_GAP_DONE;
        out_slot = b_slot_q;
        gap_push = 1'b1;
        gap_closed = 1'b1;
        clear_slot[b_slot_q] = 1'b1;
        b_done = 1'b1;
      end
    end else if (b_valid_q && b_int_q) begin
      to_rsy_base = chan_e_base;
      to_rsy_add  = chan_e_add;
      case (b_kind_q)
        AW_GAP_INT_RETRY: begin
          // the expiry is taken again here, because a write to the slot clears it
          if (slot_expired[b_slot_q] && !slot_retry_max[b_slot_q]) begin
            retry_slot[b_slot_q] = 1'b1;
          end
          b_done = 1'b1;
        end
        AW_GAP_INT_RSY_RETRIES: begin
          if (slot_expired[b_slot_q] && slot_retry_max[b_slot_q] && (b_slot_chan == b_chan_q)) begin
            to_rsy = 1'b1;
            to_rsy_cause = AW_RSY_RETRIES;
          end else begin
            b_done = 1'b1;
          end
        end
        default: begin
          to_rsy = 1'b1;
          to_rsy_cause = AW_RSY_WATERMARK;
        end
      endcase
    end else if (b_valid_q) begin
      case (b_code_q)
        AW_LOP_FILL_CAND: begin
          if (hit_vec != {NG{1'b0}}) begin
            if (out_ready && hole_room) begin
              out_push = 1'b1;
              out_code = AW_LOP_GAP_APPEND;
              out_pkt = b_pkt_q;
              out_epoch = chan_epoch;
              out_slot = hit_idx;
              ev_push = 1'b1;
              ev_code = AW_VERDICT_FILL;
              hole_push = 1'b1;
              fill_slot[hit_idx] = 1'b1;
              if (slot_last[hit_idx]) begin
                to_close = 1'b1;
              end else begin
                b_done = 1'b1;
              end
            end
          end else if (out_ready) begin
            out_push = 1'b1;
            out_code = AW_LOP_FREE_PKT;
            out_pkt  = b_pkt_q;
            ev_push  = 1'b1;
            ev_code  = (b_line_q == AW_LINE_R) ? AW_VERDICT_REC_DROP : AW_VERDICT_DUP;
            b_done   = 1'b1;
          end
        end
        AW_LOP_GAP_DECLARE: begin
          to_rsy_add = b_count_q;
          if (b_large_q) begin
            to_rsy = 1'b1;
            to_rsy_cause = AW_RSY_GAP_LARGE;
            decl_taken = 1'b1;
          end else if (!free_any) begin
            to_rsy = 1'b1;
            to_rsy_cause = AW_RSY_NO_SLOT;
            decl_taken = 1'b1;
          end else if (out_ready) begin
            decl_taken = 1'b1;
            out_push = 1'b1;
            out_code = AW_LOP_GAP_OPEN;
            out_slot = free_idx;
            gap_push = 1'b1;
            gap_slot = free_idx;
            open_slot[free_idx] = 1'b1;
            e_write = 1'b1;
            e_add_in = b_count_q;
            b_done = 1'b1;
          end
        end
        AW_LOP_RESYNC: begin
          to_rsy = 1'b1;
        end
        default: begin
          if (out_ready) begin
            out_push = 1'b1;
            out_pkt = b_pkt_q;
            out_epoch = stamped ? chan_epoch : {AW_EPOCH_W{1'b0}};
            e_write = stamped;
            e_add_in = ADD_ONE;
            b_done = 1'b1;
          end
        end
      endcase
    end
  end

  // watermark resyncs: the next waits until the last one's frees have left and settled
  assign out_pop = seq_lop_valid && pb_lop_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_busy_q   <= 1'b0;
      wm_drain_q  <= 1'b0;
      wm_left_q   <= {OUT_CNT_W{1'b0}};
      wm_settle_q <= {AW_GAP_WM_SETTLE_W{1'b0}};
    end else begin
      if (wm_start) begin
        wm_busy_q <= 1'b1;
      end else if (wm_busy_q && !wm_drain_q && b_wm_q && rsy_final) begin
        wm_drain_q  <= 1'b1;
        wm_left_q   <= out_count + OUT_ONE - {{(OUT_CNT_W - 1) {1'b0}}, out_pop};
        wm_settle_q <= WM_SETTLE;
      end else if (wm_drain_q) begin
        if (wm_left_q != {OUT_CNT_W{1'b0}}) begin
          wm_left_q <= wm_left_q - {{(OUT_CNT_W - 1) {1'b0}}, out_pop};
        end else if (wm_settle_q != {AW_GAP_WM_SETTLE_W{1'b0}}) begin
          wm_settle_q <= wm_settle_q - 1'b1;
        end else begin
          wm_busy_q  <= 1'b0;
          wm_drain_q <= 1'b0;
        end
      end
    end
  end

  // list operations to the packet buffer
  aw_fifo #(
      .DEPTH(AW_GAP_OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push),
      .in_ready(out_ready),
      .in_data({out_code, out_pkt, b_chan_q, out_epoch, out_slot}),
      .out_valid(seq_lop_valid),
      .out_ready(pb_lop_ready),
      .out_data(out_data),
      .count(out_count)
  );

  assign {seq_lop_code, seq_lop_pkt, seq_lop_chan, seq_lop_epoch, seq_lop_slot} = out_data;

  // outcome of each fill candidate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_ev_valid_q <= 1'b0;
    end else begin
      rec_ev_valid_q <= ev_push;
    end
  end

  always @(posedge clk) begin
    if (ev_push) begin
      rec_ev_code_q <= ev_code;
      rec_ev_line_q <= b_line_q;
      rec_ev_chan_q <= b_chan_q;
    end
  end

  assign rec_ev_valid = rec_ev_valid_q;
  assign rec_ev_code  = rec_ev_code_q;
  assign rec_ev_line  = rec_ev_line_q;
  assign rec_ev_chan  = rec_ev_chan_q;

endmodule
