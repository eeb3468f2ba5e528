module aw_feed_arb_park #(
    parameter integer CELL_W = 12,
    parameter integer DEPTH  = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire odd,
    input wire in_valid,
    input wire [1:0] in_line,
    input wire [4:0] in_chan,
    input wire [31:0] in_chan_sel,
    input wire [31:0] in_sess,
    input wire [63:0] in_seq,
    input wire [CELL_W-1:0] in_cell,
    input wire [63:0] in_time,
    input wire [31:0] in_twin_sel,
    output wire in_take,
    output wire head_valid,
    output wire head_drop,
    output wire [1:0] head_line,
    output wire [4:0] head_chan,
    output wire [31:0] head_chan_sel,
    output wire [31:0] head_sess,
    output wire [63:0] head_seq,
    output wire [CELL_W-1:0] head_cell,
    output wire [63:0] head_time,
    output wire [31:0] head_twin_sel,
    input wire head_issue,
    input wire slot_take,
    input wire slot_park,
    output wire park_drop,
    input wire [31:0] wk_chan_sel,
    input wire wk_clear,
    output wire [31:0] div_mask,
    output wire [2:0] arb_park_drop,
    input wire judge_hole_valid,
    input wire [2:0] judge_hole_code,
    input wire [4:0] judge_hole_chan,
    input wire [63:0] judge_hole_lo,
    input wire [63:0] judge_hole_hi,
    input wire [63:0] judge_hole_time,
    input wire [63:0] judge_hole_high,
    output wire hole_valid,
    output wire [2:0] hole_code,
    output wire [4:0] hole_chan,
    output wire [63:0] hole_lo,
    output wire [63:0] hole_hi,
    output wire [63:0] hole_time,
    output wire [63:0] hole_high
);

  `include "aw_defs.vh"

  localparam integer NC = AW_N_CHAN;
  localparam integer AW = $clog2(DEPTH);
  localparam integer FW = AW + 1;
  localparam integer CW = AW_PARK_COUNT_W;
  localparam [FW-1:0] FILL_FULL = DEPTH[FW-1:0];
  localparam [FW-1:0] FILL_ONE = {{(FW - 1) {1'b0}}, 1'b1};
  localparam [FW-1:0] FILL_LAST = FILL_FULL - FILL_ONE;
  localparam [CW-1:0] CNT_ONE = {{(CW - 1) {1'b0}}, 1'b1};

  // entry fields
  localparam integer P_CHAN_LSB = 0;
  localparam integer P_LINE_LSB = P_CHAN_LSB + AW_CHAN_W;
  localparam integer P_TWIN_LSB = P_LINE_LSB + AW_LINE_W;
  localparam integer P_SESS_LSB = P_TWIN_LSB + 1;
  localparam integer P_SEQ_LSB = P_SESS_LSB + AW_FSESS_W;
  localparam integer P_CELL_LSB = P_SEQ_LSB + AW_SEQ_W;
  localparam integer P_TIME_LSB = P_CELL_LSB + CELL_W;
  localparam integer ENTRY_W = P_TIME_LSB + AW_TIME_W;

  integer i;

  reg [NC-1:0] blocked_q;
  reg [CW-1:0] count_q[0:NC-1];
  reg [NC-1:0] busy;
  reg [AW-1:0] wr_ptr_q;
  reg [AW-1:0] rd_ptr_q;
  reg [AW-1:0] rd_next_q;
  reg [FW-1:0] fill_q;
  reg [ENTRY_W-1:0] head_q;
  reg head_ok_q;
  reg spec_q;
  reg avail_q;
  reg src_in_s2;
  reg src_rep_s2;
  reg [NC-1:0] chan_sel_s2;
  reg drop_s2;
  reg [AW_N_LINE-1:0] drop_q;

  wire full;
  wire last;
  wire in_full;
  wire in_div;
  wire in_room_div;
  wire in_twin;
  wire use_in;
  wire use_rep;
  wire rep_ready;
  wire divert;
  wire park_append;
  wire append;
  wire pop;
  wire spec;
  wire dropped;
  wire [ENTRY_W-1:0] wr_data;
  wire [ENTRY_W-1:0] rd_data;
  wire head_load;
  wire [AW_CHAN_W-1:0] store_chan;
  wire [NC-1:0] store_chan_sel;
  wire [AW_N_LINE-1:0] in_line_sel;

  always @(*) begin
    for (i = 0; i < NC; i = i + 1) begin
      busy[i] = (count_q[i] != {CW{1'b0}});
    end
  end

  assign div_mask = blocked_q | busy;
  assign full = (fill_q == FILL_FULL);

  // even cycles: a diverted intake head goes to the store without a slot, and
  // the slot falls to the store head unless the store is full
  assign in_div = |(in_chan_sel & div_mask);
  assign in_twin = |(in_twin_sel & in_chan_sel);

  // a feed A head whose feed B twin follows is appended only while two
  // entries are free, because its twin flag declares by the twin's ingress
  // time and must never stand without the twin behind it. The even-cycle
  // test masks the twin's channel out of the divert mask instead, so it
  // adds no level after the channel select.
  assign last = (fill_q == FILL_LAST);
  assign in_full = full || (in_twin && last);
  assign in_room_div = |(in_chan_sel & div_mask & ~(in_twin_sel &{NC{last}}));
  assign store_chan = head_q[P_CHAN_LSB+:AW_CHAN_W];
  assign store_chan_sel = {{(NC - 1) {1'b0}}, 1'b1} << store_chan;
  assign rep_ready = head_ok_q && !(|(store_chan_sel & blocked_q));
  assign use_in = in_valid && (!in_room_div || full);
  assign use_rep = !use_in && rep_ready;
  assign divert = !odd && in_valid && in_room_div && !full;

  assign head_valid = use_in || use_rep;
  assign head_drop = use_in && in_div;
  assign head_line = use_in ? in_line : head_q[P_LINE_LSB+:AW_LINE_W];
  assign head_chan = use_in ? in_chan : store_chan;
  assign head_chan_sel = use_in ? in_chan_sel : store_chan_sel;
  assign head_sess = use_in ? in_sess : head_q[P_SESS_LSB+:AW_FSESS_W];
  assign head_seq = use_in ? in_seq : head_q[P_SEQ_LSB+:AW_SEQ_W];
  assign head_cell = use_in ? in_cell : head_q[P_CELL_LSB+:CELL_W];
  assign head_time = use_in ? in_time : head_q[P_TIME_LSB+:AW_TIME_W];
  assign head_twin_sel = use_in ? in_twin_sel : (store_chan_sel & {NC{head_q[P_TWIN_LSB]}});

  // the slot's source, kept to s2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_in_s2  <= 1'b0;
      src_rep_s2 <= 1'b0;
      drop_s2    <= 1'b0;
    end else begin
      src_in_s2  <= head_issue && use_in;
      src_rep_s2 <= head_issue && use_rep;
      drop_s2    <= head_issue && head_drop;
    end
  end

  always @(posedge clk) begin
    chan_sel_s2 <= head_chan_sel;
  end

  // odd cycles: the intake descriptor of a slot that parks is appended, and
  // freed instead when the store is full
  assign park_drop = src_in_s2 && in_full;
  assign park_append = odd && src_in_s2 && slot_park && !in_full;
  assign append = divert || park_append;
  assign pop = odd && src_rep_s2 && slot_take;
  assign dropped = odd && src_in_s2 && (drop_s2 || (slot_park && in_full));
  assign in_take = divert || (odd && src_in_s2 && (slot_take || slot_park));

  // the intake head is steady from its slot's s1 to its s2
  assign wr_data = {in_time, in_cell, in_seq, in_sess, in_twin, in_line, in_chan};

  // the store is read on even cycles into the head register at the odd
  // cycle after. A replay's slot reads the entry after it, which is loaded
  // only when the replay is popped, so the head register keeps an entry that
  // parks again and no slot is lost.
  wire [AW-1:0] rd_addr;

  assign spec = !odd && head_issue && use_rep;
  assign rd_addr = spec ? rd_next_q : rd_ptr_q;
  assign head_load = odd && !(spec_q && !slot_take);

  aw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_store (
      .clk(clk),
      .rd_en(!odd),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(append),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_data)
  );

  // pointers, fill and read status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {AW{1'b0}};
      rd_ptr_q <= {AW{1'b0}};
      rd_next_q <= {{(AW - 1) {1'b0}}, 1'b1};
      fill_q <= {FW{1'b0}};
      head_ok_q <= 1'b0;
      spec_q <= 1'b0;
      avail_q <= 1'b0;
    end else begin
      if (append) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q  <= rd_next_q;
        rd_next_q <= rd_next_q + 1'b1;
      end
      if (append && !pop) begin
        fill_q <= fill_q + FILL_ONE;
      end else if (pop && !append) begin
        fill_q <= fill_q - FILL_ONE;
      end
      // an entry written in the cycle of its read is not yet there
      if (!odd) begin
        spec_q  <= spec;
        avail_q <= (fill_q > {{(FW - 1) {1'b0}}, spec});
      end
      if (head_load) begin
        head_ok_q <= avail_q;
      end
    end
  end

  // per channel: entries in the store and the blocked flag. The walk clears
  // the flag on even cycles and slots set it on odd ones.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= {NC{1'b0}};
      for (i = 0; i < NC; i = i + 1) begin
        count_q[i] <= {CW{1'b0}};
      end
    end else begin
      for (i = 0; i < NC; i = i + 1) begin
        if (wk_clear && wk_chan_sel[i]) begin
          blocked_q[i] <= 1'b0;
        end
        if (odd && slot_park && (src_in_s2 || src_rep_s2) && chan_sel_s2[i]) begin
          blocked_q[i] <= 1'b1;
        end
        if (append && in_chan_sel[i]) begin
          count_q[i] <= count_q[i] + CNT_ONE;
        end else if (pop && chan_sel_s2[i]) begin
          count_q[i] <= count_q[i] - CNT_ONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_q <= rd_data;
    end
  end

  // freed descriptors, one bit per line
  assign in_line_sel = (in_line == AW_LINE_A) ? 3'b001 : ((in_line == AW_LINE_B) ? 3'b010 : 3'b100);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= {AW_N_LINE{1'b0}};
    end else begin
      drop_q <= dropped ? in_line_sel : {AW_N_LINE{1'b0}};
    end
  end

  assign arb_park_drop = drop_q;

  // set-aside records for the watchdog
  localparam integer REC_W = AW_CHAN_W + AW_TIME_W;
  localparam integer REC_COUNT_W = $clog2(NC + 1);

  reg [NC-1:0] count_one;
  reg [NC-1:0] shown_q;
  reg [NC-1:0] clear_s3_q;
  reg [NC-1:0] clear_pend_q;
  reg [NC-1:0] clear_free;
  reg clear_any;
  reg [AW_CHAN_W-1:0] clear_chan;
  reg rec_valid_q;
  reg rec_open_q;
  reg [AW_CHAN_W-1:0] rec_chan_q;
  reg [AW_TIME_W-1:0] rec_time_q;

  wire open_first;
  wire [NC-1:0] shown;
  wire [NC-1:0] reopen;
  wire open_push;
  wire [NC-1:0] clear_last;
  wire rec_take;
  wire rec_load;
  wire [NC-1:0] rec_chan_sel;
  wire opq_ready;
  wire opq_valid;
  wire opq_pop;
  wire [REC_W-1:0] opq_data;
  wire [REC_COUNT_W-1:0] opq_count;

  always @(*) begin
    for (i = 0; i < NC; i = i + 1) begin
      count_one[i] = (count_q[i] == CNT_ONE);
    end
  end

  // A channel's first entry opens its record, and its last pop closes it.
  // A channel that sets a descriptor aside again before its clear has left
  // drops that clear instead, so the watchdog keeps the earlier time. A clear
  // that leaves in the same cycle no longer counts as pending.
  assign rec_take = rec_valid_q && !judge_hole_valid;
  assign rec_chan_sel = {{(NC - 1) {1'b0}}, 1'b1} << rec_chan_q;
  assign shown = shown_q & ~(rec_chan_sel &{NC{rec_take && !rec_open_q}});
  assign open_first = append && !(|(in_chan_sel & busy));
  assign reopen = in_chan_sel & shown & {NC{open_first}};
  assign open_push = open_first && !(|(in_chan_sel & shown));
  assign clear_last = chan_sel_s2 & count_one & {NC{pop}};

  // opens wait in order, at most one per channel
  aw_fifo #(
      .DEPTH(NC),
      .WIDTH(REC_W)
  ) u_open_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(open_push),
      .in_ready(opq_ready),
      .in_data({in_chan, in_time}),
      .out_valid(opq_valid),
      .out_ready(opq_pop),
      .out_data(opq_data),
      .count(opq_count)
  );

  // a clear waits one cycle more than the hole event of the slot that
  // popped the entry, and leaves only behind every queued open
  always @(*) begin
    clear_free = clear_pend_q & ~reopen;
    clear_any  = 1'b0;
    clear_chan = {AW_CHAN_W{1'b0}};
    for (i = NC - 1; i >= 0; i = i - 1) begin
      if (clear_free[i]) begin
        clear_any  = 1'b1;
        clear_chan = i[AW_CHAN_W-1:0];
      end
    end
  end

  assign rec_load = !rec_valid_q || rec_take;
  assign opq_pop  = rec_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q <= {NC{1'b0}};
      clear_s3_q <= {NC{1'b0}};
      clear_pend_q <= {NC{1'b0}};
      rec_valid_q <= 1'b0;
      rec_open_q <= 1'b0;
      rec_chan_q <= {AW_CHAN_W{1'b0}};
      rec_time_q <= {AW_TIME_W{1'b0}};
    end else begin
      clear_s3_q   <= clear_last;
      clear_pend_q <= (clear_pend_q | clear_s3_q) & ~reopen;

      if (rec_load) begin
        if (opq_valid) begin
          rec_valid_q <= 1'b1;
          rec_open_q <= 1'b1;
          {rec_chan_q, rec_time_q} <= opq_data;
        end else if (clear_any) begin
          rec_valid_q <= 1'b1;
          rec_open_q <= 1'b0;
          rec_chan_q <= clear_chan;
          rec_time_q <= {AW_TIME_W{1'b0}};
          clear_pend_q[clear_chan] <= 1'b0;
        end else begin
          rec_valid_q <= 1'b0;
        end
      end else if (!rec_open_q && |(rec_chan_sel & reopen)) begin
        rec_valid_q <= 1'b0;
      end

      if (rec_take && !rec_open_q) begin
        shown_q[rec_chan_q] <= 1'b0;
      end
      if (open_push) begin
        shown_q <= (shown_q & ~(rec_chan_sel &{NC{rec_take && !rec_open_q}})) | in_chan_sel;
      end
    end
  end

  // the judge's events have no ready, so the records take the cycles it leaves
  assign hole_valid = judge_hole_valid || rec_valid_q;
  assign hole_code = judge_hole_valid ? judge_hole_code :
      (rec_open_q ? AW_HEV_PARK_OPEN : AW_HEV_PARK_CLEAR);
  assign hole_chan = judge_hole_valid ? judge_hole_chan : rec_chan_q;
  assign hole_time = judge_hole_valid ? judge_hole_time : rec_time_q;
  assign hole_lo = judge_hole_lo & {AW_SEQ_W{judge_hole_valid}};
  assign hole_hi = judge_hole_hi & {AW_SEQ_W{judge_hole_valid}};
  assign hole_high = judge_hole_high & {AW_SEQ_W{judge_hole_valid}};

  wire unused_rec;
  assign unused_rec = &{1'b0, opq_ready, opq_count};

endmodule
