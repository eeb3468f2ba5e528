module aw_pkt_lists (
    clk,
    rst_n,
    seq_lop_valid,
    pb_lop_ready,
    seq_lop_code,
    seq_lop_pkt,
    seq_lop_chan,
    seq_lop_epoch,
    seq_lop_slot,
    fw_pkt,
    fw_hit,
    fw_cells,
    fw_last,
    dw_en,
    dw_addr,
    dw_chan,
    dw_seq,
    dw_mcnt,
    dw_cells,
    dw_last,
    pb_chan_ready,
    dec_pop_valid,
    pb_pop_ready,
    dec_pop_chan,
    job_valid,
    job_first,
    job_last,
    job_chan,
    job_seq,
    job_mcnt,
    job_epoch,
    job_count,
    hn_wr_en,
    hn_wr_addr,
    hn_wr_data,
    an_wr_en,
    an_wr_addr,
    an_wr_data,
    op_spl_valid,
    op_spl_kind,
    op_spl_head_first,
    op_spl_head_last,
    op_spl_tail_last,
    op_spl_cells,
    op_spl_ready
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer CNT_W = AW_MCNT_W;

  // segment kinds
  localparam [1:0] SEG_HELD = 2'd0;
  localparam [1:0] SEG_APPLY = 2'd1;

  input wire clk;
  input wire rst_n;

  // list ops
  input wire seq_lop_valid;
  output wire pb_lop_ready;
  input wire [AW_LOP_W-1:0] seq_lop_code;
  input wire [CELL_W-1:0] seq_lop_pkt;
  input wire [AW_CHAN_W-1:0] seq_lop_chan;
  input wire [AW_EPOCH_W-1:0] seq_lop_epoch;
  input wire [AW_GAP_W-1:0] seq_lop_slot;

  // pending descriptor lookup
  output wire [CELL_W-1:0] fw_pkt;
  input wire fw_hit;
  input wire [CNT_W-1:0] fw_cells;
  input wire [CELL_W-1:0] fw_last;

  // descriptor writes
  input wire dw_en;
  input wire [CELL_W-1:0] dw_addr;
  input wire [AW_CHAN_W-1:0] dw_chan;
  input wire [AW_SEQ_W-1:0] dw_seq;
  input wire [AW_MCNT_W-1:0] dw_mcnt;
  input wire [CNT_W-1:0] dw_cells;
  input wire [CELL_W-1:0] dw_last;

  // decoder pops
  output wire [AW_N_CHAN-1:0] pb_chan_ready;
  input wire dec_pop_valid;
  output wire pb_pop_ready;
  input wire [AW_CHAN_W-1:0] dec_pop_chan;

  // popped packets to the cell stream
  output wire job_valid;
  output wire [CELL_W-1:0] job_first;
  output wire [CELL_W-1:0] job_last;
  output wire [AW_CHAN_W-1:0] job_chan;
  output wire [AW_SEQ_W-1:0] job_seq;
  output wire [AW_MCNT_W-1:0] job_mcnt;
  output wire [AW_EPOCH_W-1:0] job_epoch;
  input wire [2:0] job_count;

  // packet link writes, copied by the free list
  output wire hn_wr_en;
  output wire [CELL_W-1:0] hn_wr_addr;
  output wire [2*CELL_W-1:0] hn_wr_data;
  output reg an_wr_en;
  output reg [CELL_W-1:0] an_wr_addr;
  output wire [2*CELL_W-1:0] an_wr_data;

  // list frees
  output wire op_spl_valid;
  output wire [1:0] op_spl_kind;
  output wire [CELL_W-1:0] op_spl_head_first;
  output wire [CELL_W-1:0] op_spl_head_last;
  output wire [CELL_W-1:0] op_spl_tail_last;
  output wire [CELL_W:0] op_spl_cells;
  input wire op_spl_ready;

  localparam integer SPL_W = 2 + 3 * CELL_W + CELL_W + 1;
  localparam integer SPL_DEPTH = 4;
  localparam integer JOB_DEPTH = 4;
  localparam integer LC_W = CELL_W + 1;
  localparam [3:0] JOB_CREDIT = JOB_DEPTH[3:0];
  localparam [2:0] SPL_CREDIT = SPL_DEPTH[2:0];

  function is_free_op;
    input [AW_LOP_W-1:0] code;
    begin
      is_free_op = (code == AW_LOP_FREE_PKT) || (code == AW_LOP_FREE_HELD) ||
          (code == AW_LOP_FREE_APPLY) || (code == AW_LOP_FREE_GAP);
    end
  endfunction

  // stage a: accept and read
  reg  lop_ready_q;
  wire lop_accept;

  assign lop_accept = seq_lop_valid && lop_ready_q;
  assign pb_lop_ready = lop_ready_q;
  assign fw_pkt = seq_lop_pkt;

  wire [CNT_W+CELL_W-1:0] dl_rdata;
  wire [2*CELL_W-1:0] hn_rdata;
  wire [2*CELL_W-1:0] hp_rdata;

  reg b_valid_q;
  reg [AW_LOP_W-1:0] b_code_q;
  reg [CELL_W-1:0] b_pkt_q;
  reg [AW_CHAN_W-1:0] b_chan_q;
  reg [AW_EPOCH_W-1:0] b_epoch_q;
  reg [AW_GAP_W-1:0] b_slot_q;
  reg b_fw_hit_q;
  reg [CNT_W-1:0] b_fw_cells_q;
  reg [CELL_W-1:0] b_fw_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_code_q <= {AW_LOP_W{1'b0}};
      b_pkt_q <= {CELL_W{1'b0}};
      b_chan_q <= {AW_CHAN_W{1'b0}};
      b_epoch_q <= {AW_EPOCH_W{1'b0}};
      b_slot_q <= {AW_GAP_W{1'b0}};
      b_fw_hit_q <= 1'b0;
      b_fw_cells_q <= {CNT_W{1'b0}};
      b_fw_last_q <= {CELL_W{1'b0}};
    end else begin
      b_valid_q <= lop_accept;
      if (lop_accept) begin
        b_code_q <= seq_lop_code;
        b_pkt_q <= seq_lop_pkt;
        b_chan_q <= seq_lop_chan;
        b_epoch_q <= seq_lop_epoch;
        b_slot_q <= seq_lop_slot;
        b_fw_hit_q <= fw_hit;
        b_fw_cells_q <= fw_cells;
        b_fw_last_q <= fw_last;
      end
    end
  end

  // stage b: register the reads
  reg c_valid_q;
  reg [AW_LOP_W-1:0] c_code_q;
  reg [CELL_W-1:0] c_pkt_q;
  reg [AW_CHAN_W-1:0] c_chan_q;
  reg [AW_EPOCH_W-1:0] c_epoch_q;
  reg [AW_GAP_W-1:0] c_slot_q;
  reg [CNT_W-1:0] c_cells_q;
  reg [CELL_W-1:0] c_last_q;
  reg [2*CELL_W-1:0] c_hn_raw_q;
  reg [2*CELL_W-1:0] c_hp_raw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_code_q <= {AW_LOP_W{1'b0}};
      c_pkt_q <= {CELL_W{1'b0}};
      c_chan_q <= {AW_CHAN_W{1'b0}};
      c_epoch_q <= {AW_EPOCH_W{1'b0}};
      c_slot_q <= {AW_GAP_W{1'b0}};
      c_cells_q <= {CNT_W{1'b0}};
      c_last_q <= {CELL_W{1'b0}};
      c_hn_raw_q <= {(2 * CELL_W) {1'b0}};
      c_hp_raw_q <= {(2 * CELL_W) {1'b0}};
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_code_q <= b_code_q;
        c_pkt_q <= b_pkt_q;
        c_chan_q <= b_chan_q;
        c_epoch_q <= b_epoch_q;
        c_slot_q <= b_slot_q;
        c_cells_q <= b_fw_hit_q ? b_fw_cells_q : dl_rdata[CELL_W+:CNT_W];
        c_last_q <= b_fw_hit_q ? b_fw_last_q : dl_rdata[0+:CELL_W];
        c_hn_raw_q <= hn_rdata;
        c_hp_raw_q <= hp_rdata;
      end
    end
  end

  // held link writes leave from the w1 registers a cycle after stage c, so
  // the writes of the three ops ahead may land after this op read the links
  // and are forwarded here.
  reg hn_w1_en_q;
  reg [CELL_W-1:0] hn_w1_addr_q;
  reg [2*CELL_W-1:0] hn_w1_data_q;
  reg hn_w2_en_q;
  reg [CELL_W-1:0] hn_w2_addr_q;
  reg [2*CELL_W-1:0] hn_w2_data_q;
  reg hn_w3_en_q;
  reg [CELL_W-1:0] hn_w3_addr_q;
  reg [2*CELL_W-1:0] hn_w3_data_q;
  reg hp_w1_en_q;
  reg [CELL_W-1:0] hp_w1_addr_q;
  reg [2*CELL_W-1:0] hp_w1_data_q;
  reg hp_w2_en_q;
  reg [CELL_W-1:0] hp_w2_addr_q;
  reg [2*CELL_W-1:0] hp_w2_data_q;
  reg hp_w3_en_q;
  reg [CELL_W-1:0] hp_w3_addr_q;
  reg [2*CELL_W-1:0] hp_w3_data_q;
  reg [2*CELL_W-1:0] c_hn;
  reg [2*CELL_W-1:0] c_hp;

  always @(*) begin
    c_hn = c_hn_raw_q;
    if (hn_w1_en_q && (hn_w1_addr_q == c_pkt_q)) begin
      c_hn = hn_w1_data_q;
    end else if (hn_w2_en_q && (hn_w2_addr_q == c_pkt_q)) begin
      c_hn = hn_w2_data_q;
    end else if (hn_w3_en_q && (hn_w3_addr_q == c_pkt_q)) begin
      c_hn = hn_w3_data_q;
    end
    c_hp = c_hp_raw_q;
    if (hp_w1_en_q && (hp_w1_addr_q == c_pkt_q)) begin
      c_hp = hp_w1_data_q;
    end else if (hp_w2_en_q && (hp_w2_addr_q == c_pkt_q)) begin
      c_hp = hp_w2_data_q;
    end else if (hp_w3_en_q && (hp_w3_addr_q == c_pkt_q)) begin
      c_hp = hp_w3_data_q;
    end
  end

  // list state: held lists and apply queues per channel, gap lists per slot
  reg [AW_N_CHAN-1:0] hd_valid_q;
  reg [AW_N_CHAN*CELL_W-1:0] hd_head_first_q;
  reg [AW_N_CHAN*CELL_W-1:0] hd_head_last_q;
  reg [AW_N_CHAN*CELL_W-1:0] hd_tail_first_q;
  reg [AW_N_CHAN*CELL_W-1:0] hd_tail_last_q;
  reg [AW_N_CHAN*LC_W-1:0] hd_cells_q;
  reg [AW_N_CHAN-1:0] ap_valid_q;
  reg [AW_N_CHAN*CELL_W-1:0] ap_head_first_q;
  reg [AW_N_CHAN*CELL_W-1:0] ap_head_last_q;
  reg [AW_N_CHAN*CELL_W-1:0] ap_tail_first_q;
  reg [AW_N_CHAN*CELL_W-1:0] ap_tail_last_q;
  reg [AW_N_CHAN*LC_W-1:0] ap_cells_q;
  reg [AW_N_CHAN-1:0] ap_pend_q;
  reg [AW_N_CHAN*CNT_W-1:0] ap_head_cells_q;
  reg [AW_N_GAP-1:0] gp_valid_q;
  reg [AW_N_GAP*CELL_W-1:0] gp_head_first_q;
  reg [AW_N_GAP*CELL_W-1:0] gp_head_last_q;
  reg [AW_N_GAP*CELL_W-1:0] gp_tail_first_q;
  reg [AW_N_GAP*CELL_W-1:0] gp_tail_last_q;
  reg [AW_N_GAP*LC_W-1:0] gp_cells_q;

  reg [AW_N_CHAN-1:0] hd_valid_n;
  reg [AW_N_CHAN*CELL_W-1:0] hd_head_first_n;
  reg [AW_N_CHAN*CELL_W-1:0] hd_head_last_n;
  reg [AW_N_CHAN*CELL_W-1:0] hd_tail_first_n;
  reg [AW_N_CHAN*CELL_W-1:0] hd_tail_last_n;
  reg [AW_N_CHAN*LC_W-1:0] hd_cells_n;
  reg [AW_N_CHAN-1:0] ap_valid_n;
  reg [AW_N_CHAN*CELL_W-1:0] ap_head_first_n;
  reg [AW_N_CHAN*CELL_W-1:0] ap_head_last_n;
  reg [AW_N_CHAN*CELL_W-1:0] ap_tail_first_n;
  reg [AW_N_CHAN*CELL_W-1:0] ap_tail_last_n;
  reg [AW_N_CHAN*LC_W-1:0] ap_cells_n;
  reg [AW_N_CHAN-1:0] ap_pend_n;
  reg [AW_N_CHAN*CNT_W-1:0] ap_head_cells_n;
  reg [AW_N_GAP-1:0] gp_valid_n;
  reg [AW_N_GAP*CELL_W-1:0] gp_head_first_n;
  reg [AW_N_GAP*CELL_W-1:0] gp_head_last_n;
  reg [AW_N_GAP*CELL_W-1:0] gp_tail_first_n;
  reg [AW_N_GAP*CELL_W-1:0] gp_tail_last_n;
  reg [AW_N_GAP*LC_W-1:0] gp_cells_n;

  // pop, first cycle
  reg [AW_N_CHAN-1:0] ap_single_q;
  reg pop_ready_q;
  wire pop_fire;
  wire [CELL_W-1:0] pop_head_first;
  wire [CELL_W-1:0] pop_head_last;
  wire pop_single;

  assign pop_fire = dec_pop_valid && pop_ready_q;
  assign pop_head_first = ap_head_first_q[dec_pop_chan*CELL_W+:CELL_W];
  assign pop_head_last = ap_head_last_q[dec_pop_chan*CELL_W+:CELL_W];
  assign pop_single = ap_single_q[dec_pop_chan];

  // pop, second cycle
  reg p1_valid_q;
  reg p1_more_q;
  reg [AW_CHAN_W-1:0] p1_chan_q;
  reg [CELL_W-1:0] p1_first_q;
  reg [CELL_W-1:0] p1_last_q;
  reg p1_fwd_q;
  reg [2*CELL_W+CNT_W-1:0] an_wr_word;
  reg [2*CELL_W+CNT_W-1:0] p1_fwd_word_q;
  wire [2*CELL_W+CNT_W-1:0] an_rdata;
  wire [2*CELL_W+CNT_W-1:0] p1_next;
  wire [AW_CHAN_W+AW_SEQ_W+AW_MCNT_W-1:0] di_rdata;
  wire [AW_EPOCH_W-1:0] ep_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_more_q <= 1'b0;
      p1_chan_q <= {AW_CHAN_W{1'b0}};
      p1_first_q <= {CELL_W{1'b0}};
      p1_last_q <= {CELL_W{1'b0}};
      p1_fwd_q <= 1'b0;
      p1_fwd_word_q <= {(2 * CELL_W + CNT_W) {1'b0}};
    end else begin
      p1_valid_q <= pop_fire;
      if (pop_fire) begin
        p1_more_q <= !pop_single;
        p1_chan_q <= dec_pop_chan;
        p1_first_q <= pop_head_first;
        p1_last_q <= pop_head_last;
        p1_fwd_q <= an_wr_en && (an_wr_addr == pop_head_first);
        p1_fwd_word_q <= an_wr_word;
      end
    end
  end

  // the head's link may be in the write register while the pop reads it
  assign p1_next   = p1_fwd_q ? p1_fwd_word_q : an_rdata;

  assign job_valid = p1_valid_q;
  assign job_first = p1_first_q;
  assign job_last  = p1_last_q;
  assign job_chan  = di_rdata[AW_SEQ_W+AW_MCNT_W+:AW_CHAN_W];
  assign job_seq   = di_rdata[AW_MCNT_W+:AW_SEQ_W];
  assign job_mcnt  = di_rdata[0+:AW_MCNT_W];
  assign job_epoch = ep_rdata;

  // stage c: list update
  reg [AW_CHAN_W-1:0] ch;
  reg [AW_GAP_W-1:0] sl;
  reg [CNT_W-1:0] c_cells;
  reg [LC_W-1:0] c_cells_ext;
  reg ep_wr_en;
  reg an_c_en;
  reg [CELL_W-1:0] an_c_addr;
  reg [2*CELL_W+CNT_W-1:0] an_c_word;
  reg hn_c_en;
  reg [CELL_W-1:0] hn_c_addr;
  reg [2*CELL_W-1:0] hn_c_data;
  reg hp_c_en;
  reg [CELL_W-1:0] hp_c_addr;
  reg [2*CELL_W-1:0] hp_c_data;
  reg spl_push;
  reg [SPL_W-1:0] spl_in_data;

  always @(*) begin
    ch = c_chan_q;
    sl = c_slot_q;
    c_cells = c_cells_q;
    c_cells_ext = {{(LC_W - CNT_W) {1'b0}}, c_cells};
    hd_valid_n = hd_valid_q;
    hd_head_first_n = hd_head_first_q;
    hd_head_last_n = hd_head_last_q;
    hd_tail_first_n = hd_tail_first_q;
    hd_tail_last_n = hd_tail_last_q;
    hd_cells_n = hd_cells_q;
    ap_valid_n = ap_valid_q;
    ap_head_first_n = ap_head_first_q;
    ap_head_last_n = ap_head_last_q;
    ap_tail_first_n = ap_tail_first_q;
    ap_tail_last_n = ap_tail_last_q;
    ap_cells_n = ap_cells_q;
    ap_pend_n = ap_pend_q;
    ap_head_cells_n = ap_head_cells_q;
    gp_valid_n = gp_valid_q;
    gp_head_first_n = gp_head_first_q;
    gp_head_last_n = gp_head_last_q;
    gp_tail_first_n = gp_tail_first_q;
    gp_tail_last_n = gp_tail_last_q;
    gp_cells_n = gp_cells_q;
    hn_c_en = 1'b0;
    hn_c_addr = c_pkt_q;
    hn_c_data = {c_pkt_q, c_last_q};
    hp_c_en = 1'b0;
    hp_c_addr = c_pkt_q;
    hp_c_data = c_hp;
    an_c_en = 1'b0;
    an_c_addr = ap_tail_first_q[ch*CELL_W+:CELL_W];
    an_c_word = {c_pkt_q, c_last_q, c_cells};
    ep_wr_en = 1'b0;
    spl_push = 1'b0;
    spl_in_data = {SEG_APPLY, c_pkt_q, c_last_q, c_last_q, c_cells_ext};

    // pop takes the head; the next head arrives a cycle later
    if (pop_fire) begin
      if (pop_single) begin
        ap_valid_n[dec_pop_chan] = 1'b0;
      end else begin
        ap_pend_n[dec_pop_chan] = 1'b1;
      end
      ap_cells_n[dec_pop_chan*LC_W+:LC_W] = ap_cells_q[dec_pop_chan*LC_W+:LC_W] -
          {{(LC_W - CNT_W) {1'b0}}, ap_head_cells_q[dec_pop_chan*CNT_W+:CNT_W]};
    end
    if (p1_valid_q && p1_more_q) begin
      ap_pend_n[p1_chan_q] = 1'b0;
      ap_head_first_n[p1_chan_q*CELL_W+:CELL_W] = p1_next[CNT_W+CELL_W+:CELL_W];
      ap_head_last_n[p1_chan_q*CELL_W+:CELL_W] = p1_next[CNT_W+:CELL_W];
      ap_head_cells_n[p1_chan_q*CNT_W+:CNT_W] = p1_next[0+:CNT_W];
    end

    if (c_valid_q) begin
      case (c_code_q)
        AW_LOP_FREE_PKT: begin
          spl_push = 1'b1;
        end
        AW_LOP_HOLD: begin
          if (hd_valid_q[ch]) begin
            hn_c_en   = 1'b1;
            hn_c_addr = hd_tail_first_q[ch*CELL_W+:CELL_W];
            hp_c_en   = 1'b1;
            hp_c_data = {hd_tail_first_q[ch*CELL_W+:CELL_W], hd_tail_last_q[ch*CELL_W+:CELL_W]};
          end else begin
            hd_head_first_n[ch*CELL_W+:CELL_W] = c_pkt_q;
            hd_head_last_n[ch*CELL_W+:CELL_W]  = c_last_q;
          end
          hd_valid_n[ch] = 1'b1;
          hd_tail_first_n[ch*CELL_W+:CELL_W] = c_pkt_q;
          hd_tail_last_n[ch*CELL_W+:CELL_W] = c_last_q;
          hd_cells_n[ch*LC_W+:LC_W] = hd_cells_q[ch*LC_W+:LC_W] + c_cells_ext;
        end
        AW_LOP_MOVE_HELD: begin
          // unlink from the held list
          if ((hd_head_first_q[ch*CELL_W+:CELL_W] == c_pkt_q) &&
              (hd_tail_first_q[ch*CELL_W+:CELL_W] == c_pkt_q)) begin
            hd_valid_n[ch] = 1'b0;
          end else if (hd_head_first_q[ch*CELL_W+:CELL_W] == c_pkt_q) begin
            hd_head_first_n[ch*CELL_W+:CELL_W] = c_hn[CELL_W+:CELL_W];
            hd_head_last_n[ch*CELL_W+:CELL_W]  = c_hn[0+:CELL_W];
          end else if (hd_tail_first_q[ch*CELL_W+:CELL_W] == c_pkt_q) begin
            hd_tail_first_n[ch*CELL_W+:CELL_W] = c_hp[CELL_W+:CELL_W];
            hd_tail_last_n[ch*CELL_W+:CELL_W]  = c_hp[0+:CELL_W];
          end else begin
            hn_c_en   = 1'b1;
            hn_c_addr = c_hp[CELL_W+:CELL_W];
            hn_c_data = c_hn;
            hp_c_en   = 1'b1;
            hp_c_addr = c_hn[CELL_W+:CELL_W];
            hp_c_data = c_hp;
          end
          hd_cells_n[ch*LC_W+:LC_W] = hd_cells_q[ch*LC_W+:LC_W] - c_cells_ext;
        end
        AW_LOP_FREE_HELD: begin
          spl_push = hd_valid_q[ch];
          spl_in_data = {
            SEG_HELD,
            hd_head_first_q[ch*CELL_W+:CELL_W],
            hd_head_last_q[ch*CELL_W+:CELL_W],
            hd_tail_last_q[ch*CELL_W+:CELL_W],
            hd_cells_q[ch*LC_W+:LC_W]
          };
          hd_valid_n[ch] = 1'b0;
          hd_cells_n[ch*LC_W+:LC_W] = {LC_W{1'b0}};
        end
        AW_LOP_FREE_APPLY: begin
          spl_push = ap_valid_q[ch];
          spl_in_data = {
            SEG_APPLY,
            ap_head_first_q[ch*CELL_W+:CELL_W],
            ap_head_last_q[ch*CELL_W+:CELL_W],
            ap_tail_last_q[ch*CELL_W+:CELL_W],
            ap_cells_q[ch*LC_W+:LC_W]
          };
          ap_valid_n[ch] = 1'b0;
          ap_cells_n[ch*LC_W+:LC_W] = {LC_W{1'b0}};
        end
        AW_LOP_FREE_GAP: begin
          spl_push = gp_valid_q[sl];
          spl_in_data = {
            SEG_APPLY,
            gp_head_first_q[sl*CELL_W+:CELL_W],
            gp_head_last_q[sl*CELL_W+:CELL_W],
            gp_tail_last_q[sl*CELL_W+:CELL_W],
            gp_cells_q[sl*LC_W+:LC_W]
          };
          gp_valid_n[sl] = 1'b0;
          gp_cells_n[sl*LC_W+:LC_W] = {LC_W{1'b0}};
        end
        default: begin
        end
      endcase

      // append to an apply queue, after any pop of this cycle
      if ((c_code_q == AW_LOP_APPLY) || (c_code_q == AW_LOP_MOVE_HELD)) begin
        ep_wr_en = 1'b1;
        if (ap_valid_n[ch]) begin
          an_c_en = 1'b1;
        end else begin
          ap_head_first_n[ch*CELL_W+:CELL_W] = c_pkt_q;
          ap_head_last_n[ch*CELL_W+:CELL_W]  = c_last_q;
          ap_head_cells_n[ch*CNT_W+:CNT_W]   = c_cells;
        end
        ap_valid_n[ch] = 1'b1;
        ap_tail_first_n[ch*CELL_W+:CELL_W] = c_pkt_q;
        ap_tail_last_n[ch*CELL_W+:CELL_W] = c_last_q;
        ap_cells_n[ch*LC_W+:LC_W] = ap_cells_n[ch*LC_W+:LC_W] + c_cells_ext;
      end

      // append to a gap list
      if (c_code_q == AW_LOP_GAP_APPEND) begin
        ep_wr_en = 1'b1;
        if (gp_valid_q[sl]) begin
          an_c_en   = 1'b1;
          an_c_addr = gp_tail_first_q[sl*CELL_W+:CELL_W];
        end else begin
          gp_head_first_n[sl*CELL_W+:CELL_W] = c_pkt_q;
          gp_head_last_n[sl*CELL_W+:CELL_W]  = c_last_q;
        end
        gp_valid_n[sl] = 1'b1;
        gp_tail_first_n[sl*CELL_W+:CELL_W] = c_pkt_q;
        gp_tail_last_n[sl*CELL_W+:CELL_W] = c_last_q;
        gp_cells_n[sl*LC_W+:LC_W] = gp_cells_q[sl*LC_W+:LC_W] + c_cells_ext;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid_q <= {AW_N_CHAN{1'b0}};
      hd_head_first_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      hd_head_last_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      hd_tail_first_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      hd_tail_last_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      hd_cells_q <= {(AW_N_CHAN * LC_W) {1'b0}};
      ap_valid_q <= {AW_N_CHAN{1'b0}};
      ap_head_first_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      ap_head_last_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      ap_tail_first_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      ap_tail_last_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      ap_cells_q <= {(AW_N_CHAN * LC_W) {1'b0}};
      ap_pend_q <= {AW_N_CHAN{1'b0}};
      ap_head_cells_q <= {(AW_N_CHAN * CNT_W) {1'b0}};
      gp_valid_q <= {AW_N_GAP{1'b0}};
      gp_head_first_q <= {(AW_N_GAP * CELL_W) {1'b0}};
      gp_head_last_q <= {(AW_N_GAP * CELL_W) {1'b0}};
      gp_tail_first_q <= {(AW_N_GAP * CELL_W) {1'b0}};
      gp_tail_last_q <= {(AW_N_GAP * CELL_W) {1'b0}};
      gp_cells_q <= {(AW_N_GAP * LC_W) {1'b0}};
    end else begin
      hd_valid_q <= hd_valid_n;
      hd_head_first_q <= hd_head_first_n;
      hd_head_last_q <= hd_head_last_n;
      hd_tail_first_q <= hd_tail_first_n;
      hd_tail_last_q <= hd_tail_last_n;
      hd_cells_q <= hd_cells_n;
      ap_valid_q <= ap_valid_n;
      ap_head_first_q <= ap_head_first_n;
      ap_head_last_q <= ap_head_last_n;
      ap_tail_first_q <= ap_tail_first_n;
      ap_tail_last_q <= ap_tail_last_n;
      ap_cells_q <= ap_cells_n;
      ap_pend_q <= ap_pend_n;
      ap_head_cells_q <= ap_head_cells_n;
      gp_valid_q <= gp_valid_n;
      gp_head_first_q <= gp_head_first_n;
      gp_head_last_q <= gp_head_last_n;
      gp_tail_first_q <= gp_tail_first_n;
      gp_tail_last_q <= gp_tail_last_n;
      gp_cells_q <= gp_cells_n;
    end
  end

  // write history for forwarding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_w1_en_q   <= 1'b0;
      hn_w1_addr_q <= {CELL_W{1'b0}};
      hn_w1_data_q <= {(2 * CELL_W) {1'b0}};
      hn_w2_en_q   <= 1'b0;
      hn_w2_addr_q <= {CELL_W{1'b0}};
      hn_w2_data_q <= {(2 * CELL_W) {1'b0}};
      hn_w3_en_q   <= 1'b0;
      hn_w3_addr_q <= {CELL_W{1'b0}};
      hn_w3_data_q <= {(2 * CELL_W) {1'b0}};
      hp_w1_en_q   <= 1'b0;
      hp_w1_addr_q <= {CELL_W{1'b0}};
      hp_w1_data_q <= {(2 * CELL_W) {1'b0}};
      hp_w2_en_q   <= 1'b0;
      hp_w2_addr_q <= {CELL_W{1'b0}};
      hp_w2_data_q <= {(2 * CELL_W) {1'b0}};
      hp_w3_en_q   <= 1'b0;
      hp_w3_addr_q <= {CELL_W{1'b0}};
      hp_w3_data_q <= {(2 * CELL_W) {1'b0}};
    end else begin
      hn_w1_en_q   <= hn_c_en;
      hn_w1_addr_q <= hn_c_addr;
      hn_w1_data_q <= hn_c_data;
      hn_w2_en_q   <= hn_w1_en_q;
      hn_w2_addr_q <= hn_w1_addr_q;
      hn_w2_data_q <= hn_w1_data_q;
      hn_w3_en_q   <= hn_w2_en_q;
      hn_w3_addr_q <= hn_w2_addr_q;
      hn_w3_data_q <= hn_w2_data_q;
      hp_w1_en_q   <= hp_c_en;
      hp_w1_addr_q <= hp_c_addr;
      hp_w1_data_q <= hp_c_data;
      hp_w2_en_q   <= hp_w1_en_q;
      hp_w2_addr_q <= hp_w1_addr_q;
      hp_w2_data_q <= hp_w1_data_q;
      hp_w3_en_q   <= hp_w2_en_q;
      hp_w3_addr_q <= hp_w2_addr_q;
      hp_w3_data_q <= hp_w2_data_q;
    end
  end

  assign hn_wr_en   = hn_w1_en_q;
  assign hn_wr_addr = hn_w1_addr_q;
  assign hn_wr_data = hn_w1_data_q;

  // list frees
  wire spl_in_ready;
  wire unused_spl_in_ready = spl_in_ready;
  wire [2:0] spl_count;
  wire [SPL_W-1:0] spl_out_data;

  aw_fifo #(
      .DEPTH(SPL_DEPTH),
      .WIDTH(SPL_W)
  ) u_free_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spl_push),
      .in_ready (spl_in_ready),
      .in_data  (spl_in_data),
      .out_valid(op_spl_valid),
      .out_ready(op_spl_ready),
      .out_data (spl_out_data),
      .count    (spl_count)
  );

  assign op_spl_kind = spl_out_data[SPL_W-1-:2];
  assign op_spl_head_first = spl_out_data[LC_W+2*CELL_W+:CELL_W];
  assign op_spl_head_last = spl_out_data[LC_W+CELL_W+:CELL_W];
  assign op_spl_tail_last = spl_out_data[LC_W+:CELL_W];
  assign op_spl_cells = spl_out_data[0+:LC_W];

  // ops are never stalled once accepted, so ready is withheld while the
  // free queue could not take every free op in flight.
  reg [2:0] free_inflight;

  always @(*) begin
    free_inflight = spl_count;
    if (lop_accept && is_free_op(seq_lop_code)) begin
      free_inflight = free_inflight + 3'd1;
    end
    if (b_valid_q && is_free_op(b_code_q)) begin
      free_inflight = free_inflight + 3'd1;
    end
    if (spl_push) begin
      free_inflight = free_inflight + 3'd1;
    end
  end

  // a FREE_APPLY reads its queue head in stage c, so pops pause while one
  // is in stages b and c.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lop_ready_q <= 1'b0;
      pop_ready_q <= 1'b0;
    end else begin
      lop_ready_q <= (free_inflight < SPL_CREDIT);
      pop_ready_q <= !pop_fire && (({1'b0, job_count} + {3'b000, p1_valid_q}) < JOB_CREDIT) &&
          !(lop_accept && (seq_lop_code == AW_LOP_FREE_APPLY)) &&
          !(b_valid_q && (b_code_q == AW_LOP_FREE_APPLY));
    end
  end

  assign pb_pop_ready = pop_ready_q;
  // apply link writes leave from a register, a cycle after stage c

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      an_wr_en   <= 1'b0;
      an_wr_addr <= {CELL_W{1'b0}};
      an_wr_word <= {(2 * CELL_W + CNT_W) {1'b0}};
    end else begin
      an_wr_en <= an_c_en;
      if (an_c_en) begin
        an_wr_addr <= an_c_addr;
        an_wr_word <= an_c_word;
      end
    end
  end

  assign an_wr_data = an_wr_word[CNT_W+:2*CELL_W];

  // packets per apply queue, so a pop knows ahead whether it empties one
  reg [AW_N_CHAN*LC_W-1:0] ap_npkt_q;
  reg [AW_N_CHAN*LC_W-1:0] ap_npkt_n;
  reg [AW_N_CHAN-1:0] ap_single_n;
  reg [AW_N_CHAN-1:0] pop_dec;
  reg [AW_N_CHAN-1:0] app_inc;
  reg [AW_N_CHAN-1:0] app_clr;
  integer k;

  always @(*) begin
    pop_dec = {AW_N_CHAN{1'b0}};
    app_inc = {AW_N_CHAN{1'b0}};
    app_clr = {AW_N_CHAN{1'b0}};
    pop_dec[dec_pop_chan] = pop_fire;
    app_inc[c_chan_q] = c_valid_q && ((c_code_q == AW_LOP_APPLY) || (c_code_q == AW_LOP_MOVE_HELD));
    app_clr[c_chan_q] = c_valid_q && (c_code_q == AW_LOP_FREE_APPLY);
    ap_npkt_n = ap_npkt_q;
    for (k = 0; k < AW_N_CHAN; k = k + 1) begin
      if (app_clr[k]) begin
        ap_npkt_n[k*LC_W+:LC_W] = {LC_W{1'b0}};
      end else if (app_inc[k] && !pop_dec[k]) begin
        ap_npkt_n[k*LC_W+:LC_W] = ap_npkt_q[k*LC_W+:LC_W] + 1'b1;
      end else if (pop_dec[k] && !app_inc[k]) begin
        ap_npkt_n[k*LC_W+:LC_W] = ap_npkt_q[k*LC_W+:LC_W] - 1'b1;
      end
      ap_single_n[k] = (ap_npkt_n[k*LC_W+:LC_W] == {{(LC_W - 1) {1'b0}}, 1'b1});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_npkt_q   <= {(AW_N_CHAN * LC_W) {1'b0}};
      ap_single_q <= {AW_N_CHAN{1'b0}};
    end else begin
      ap_npkt_q   <= ap_npkt_n;
      ap_single_q <= ap_single_n;
    end
  end

  reg [AW_N_CHAN-1:0] chan_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_ready_q <= {AW_N_CHAN{1'b0}};
    end else begin
      chan_ready_q <= ap_valid_n & ~ap_pend_n;
    end
  end

  assign pb_chan_ready = chan_ready_q;

  // descriptor rams
  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(CNT_W + CELL_W)
  ) u_desc_last_ram (
      .clk    (clk),
      .rd_en  (lop_accept),
      .rd_addr(seq_lop_pkt),
      .rd_data(dl_rdata),
      .wr_en  (dw_en),
      .wr_addr(dw_addr),
      .wr_data({dw_cells, dw_last})
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(AW_CHAN_W + AW_SEQ_W + AW_MCNT_W)
  ) u_desc_info_ram (
      .clk    (clk),
      .rd_en  (pop_fire),
      .rd_addr(pop_head_first),
      .rd_data(di_rdata),
      .wr_en  (dw_en),
      .wr_addr(dw_addr),
      .wr_data({dw_chan, dw_seq, dw_mcnt})
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(AW_EPOCH_W)
  ) u_epoch_ram (
      .clk    (clk),
      .rd_en  (pop_fire),
      .rd_addr(pop_head_first),
      .rd_data(ep_rdata),
      .wr_en  (ep_wr_en),
      .wr_addr(c_pkt_q),
      .wr_data(c_epoch_q)
  );

  // packet links
  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(2 * CELL_W)
  ) u_held_next_ram (
      .clk    (clk),
      .rd_en  (lop_accept),
      .rd_addr(seq_lop_pkt),
      .rd_data(hn_rdata),
      .wr_en  (hn_w1_en_q),
      .wr_addr(hn_w1_addr_q),
      .wr_data(hn_w1_data_q)
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(2 * CELL_W)
  ) u_held_prev_ram (
      .clk    (clk),
      .rd_en  (lop_accept),
      .rd_addr(seq_lop_pkt),
      .rd_data(hp_rdata),
      .wr_en  (hp_w1_en_q),
      .wr_addr(hp_w1_addr_q),
      .wr_data(hp_w1_data_q)
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(2 * CELL_W + CNT_W)
  ) u_apply_next_ram (
      .clk    (clk),
      .rd_en  (pop_fire),
      .rd_addr(pop_head_first),
      .rd_data(an_rdata),
      .wr_en  (an_wr_en),
      .wr_addr(an_wr_addr),
      .wr_data(an_wr_word)
  );

endmodule
