module aw_pkt_held (
    clk,
    rst_n,
    rd_en,
    rd_addr,
    rd_capture,
    hold_en,
    move_en,
    clear_en,
    op_chan,
    op_pkt,
    op_last,
    op_cells,
    hd_valid,
    hd_head_first,
    hd_head_last,
    hd_tail_last,
    hd_cells,
    hn_wr_en,
    hn_wr_addr,
    hn_wr_data
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer LC_W = CELL_W + 1;
  localparam integer LINK_W = 2 * CELL_W;

  input wire clk;
  input wire rst_n;

  // link reads at accept, registered a cycle later
  input wire rd_en;
  input wire [CELL_W-1:0] rd_addr;
  input wire rd_capture;

  // update stage
  input wire hold_en;
  input wire move_en;
  input wire clear_en;
  input wire [AW_CHAN_W-1:0] op_chan;
  input wire [CELL_W-1:0] op_pkt;
  input wire [CELL_W-1:0] op_last;
  input wire [LC_W-1:0] op_cells;

  // the op channel's held list, for its free
  output wire hd_valid;
  output wire [CELL_W-1:0] hd_head_first;
  output wire [CELL_W-1:0] hd_head_last;
  output wire [CELL_W-1:0] hd_tail_last;
  output wire [LC_W-1:0] hd_cells;

  // next links, copied by the free list walker
  output wire hn_wr_en;
  output wire [CELL_W-1:0] hn_wr_addr;
  output wire [LINK_W-1:0] hn_wr_data;

  wire [LINK_W-1:0] hn_rdata;
  wire [LINK_W-1:0] hp_rdata;
  reg  [LINK_W-1:0] hn_raw_q;
  reg  [LINK_W-1:0] hp_raw_q;
  wire [LINK_W-1:0] op_hn;
  wire [LINK_W-1:0] op_hp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_raw_q <= {LINK_W{1'b0}};
      hp_raw_q <= {LINK_W{1'b0}};
    end else if (rd_capture) begin
      hn_raw_q <= hn_rdata;
      hp_raw_q <= hp_rdata;
    end
  end

  // list state per channel
  reg [AW_N_CHAN-1:0] valid_q;
  reg [AW_N_CHAN*CELL_W-1:0] head_first_q;
  reg [AW_N_CHAN*CELL_W-1:0] head_last_q;
  reg [AW_N_CHAN*CELL_W-1:0] tail_first_q;
  reg [AW_N_CHAN*CELL_W-1:0] tail_last_q;
  reg [AW_N_CHAN*LC_W-1:0] cells_q;
  reg [AW_N_CHAN-1:0] valid_n;
  reg [AW_N_CHAN*CELL_W-1:0] head_first_n;
  reg [AW_N_CHAN*CELL_W-1:0] head_last_n;
  reg [AW_N_CHAN*CELL_W-1:0] tail_first_n;
  reg [AW_N_CHAN*CELL_W-1:0] tail_last_n;
  reg [AW_N_CHAN*LC_W-1:0] cells_n;

  reg hn_c_en;
  reg [CELL_W-1:0] hn_c_addr;
  reg [LINK_W-1:0] hn_c_data;
  reg hp_c_en;
  reg [CELL_W-1:0] hp_c_addr;
  reg [LINK_W-1:0] hp_c_data;

  wire [CELL_W-1:0] ch_head_first = head_first_q[op_chan*CELL_W+:CELL_W];
  wire [CELL_W-1:0] ch_tail_first = tail_first_q[op_chan*CELL_W+:CELL_W];
  wire [CELL_W-1:0] ch_tail_last = tail_last_q[op_chan*CELL_W+:CELL_W];

  always @(*) begin
    valid_n = valid_q;
    head_first_n = head_first_q;
    head_last_n = head_last_q;
    tail_first_n = tail_first_q;
    tail_last_n = tail_last_q;
    cells_n = cells_q;
    hn_c_en = 1'b0;
    hn_c_addr = op_pkt;
    hn_c_data = {op_pkt, op_last};
    hp_c_en = 1'b0;
    hp_c_addr = op_pkt;
    hp_c_data = op_hp;

    if (hold_en) begin
      if (valid_q[op_chan]) begin
        hn_c_en   = 1'b1;
        hn_c_addr = ch_tail_first;
        hp_c_en   = 1'b1;
        hp_c_data = {ch_tail_first, ch_tail_last};
      end else begin
        head_first_n[op_chan*CELL_W+:CELL_W] = op_pkt;
        head_last_n[op_chan*CELL_W+:CELL_W]  = op_last;
      end
      valid_n[op_chan] = 1'b1;
      tail_first_n[op_chan*CELL_W+:CELL_W] = op_pkt;
      tail_last_n[op_chan*CELL_W+:CELL_W] = op_last;
      cells_n[op_chan*LC_W+:LC_W] = cells_q[op_chan*LC_W+:LC_W] + op_cells;
    end

    // unlink from anywhere in the list
    if (move_en) begin
      if ((ch_head_first == op_pkt) && (ch_tail_first == op_pkt)) begin
        valid_n[op_chan] = 1'b0;
      end else if (ch_head_first == op_pkt) begin
        head_first_n[op_chan*CELL_W+:CELL_W] = op_hn[CELL_W+:CELL_W];
        head_last_n[op_chan*CELL_W+:CELL_W]  = op_hn[0+:CELL_W];
      end else if (ch_tail_first == op_pkt) begin
        tail_first_n[op_chan*CELL_W+:CELL_W] = op_hp[CELL_W+:CELL_W];
        tail_last_n[op_chan*CELL_W+:CELL_W]  = op_hp[0+:CELL_W];
      end else begin
        hn_c_en   = 1'b1;
        hn_c_addr = op_hp[CELL_W+:CELL_W];
        hn_c_data = op_hn;
        hp_c_en   = 1'b1;
        hp_c_addr = op_hn[CELL_W+:CELL_W];
        hp_c_data = op_hp;
      end
      cells_n[op_chan*LC_W+:LC_W] = cells_q[op_chan*LC_W+:LC_W] - op_cells;
    end

    if (clear_en) begin
      valid_n[op_chan] = 1'b0;
      cells_n[op_chan*LC_W+:LC_W] = {LC_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {AW_N_CHAN{1'b0}};
      head_first_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      head_last_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      tail_first_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      tail_last_q <= {(AW_N_CHAN * CELL_W) {1'b0}};
      cells_q <= {(AW_N_CHAN * LC_W) {1'b0}};
    end else begin
      valid_q <= valid_n;
      head_first_q <= head_first_n;
      head_last_q <= head_last_n;
      tail_first_q <= tail_first_n;
      tail_last_q <= tail_last_n;
      cells_q <= cells_n;
    end
  end

  assign hd_valid = valid_q[op_chan];
  assign hd_head_first = ch_head_first;
  assign hd_head_last = head_last_q[op_chan*CELL_W+:CELL_W];
  assign hd_tail_last = ch_tail_last;
  assign hd_cells = cells_q[op_chan*LC_W+:LC_W];

  // link writes leave a cycle after the update, with forwarding
  wire hp_wr_en;
  wire [CELL_W-1:0] hp_wr_addr;
  wire [LINK_W-1:0] hp_wr_data;

  aw_pkt_link_fwd #(
      .ADDR_W(CELL_W),
      .DATA_W(LINK_W)
  ) u_next_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (hn_c_en),
      .wr_addr    (hn_c_addr),
      .wr_data    (hn_c_data),
      .rd_addr    (op_pkt),
      .rd_raw     (hn_raw_q),
      .rd_data    (op_hn),
      .ram_wr_en  (hn_wr_en),
      .ram_wr_addr(hn_wr_addr),
      .ram_wr_data(hn_wr_data)
  );

  aw_pkt_link_fwd #(
      .ADDR_W(CELL_W),
      .DATA_W(LINK_W)
  ) u_prev_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (hp_c_en),
      .wr_addr    (hp_c_addr),
      .wr_data    (hp_c_data),
      .rd_addr    (op_pkt),
      .rd_raw     (hp_raw_q),
      .rd_data    (op_hp),
      .ram_wr_en  (hp_wr_en),
      .ram_wr_addr(hp_wr_addr),
      .ram_wr_data(hp_wr_data)
  );

  // packet links of the held lists
  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(LINK_W)
  ) u_held_next_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(hn_rdata),
      .wr_en  (hn_wr_en),
      .wr_addr(hn_wr_addr),
      .wr_data(hn_wr_data)
  );

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(LINK_W)
  ) u_held_prev_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(hp_rdata),
      .wr_en  (hp_wr_en),
      .wr_addr(hp_wr_addr),
      .wr_data(hp_wr_data)
  );

endmodule
