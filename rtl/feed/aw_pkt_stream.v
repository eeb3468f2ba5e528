module aw_pkt_stream (
    clk,
    rst_n,
    job_valid,
    job_first,
    job_last,
    job_chan,
    job_seq,
    job_mcnt,
    job_epoch,
    job_count,
    lk_wr_en,
    lk_wr_addr,
    lk_wr_data,
    cw_busy,
    cr_en,
    cr_cell,
    cr_data,
    pb_cell_valid,
    dec_cell_ready,
    pb_cell_data,
    pb_cell_first,
    pb_cell_last,
    pb_cell_chan,
    pb_cell_seq,
    pb_cell_epoch,
    pb_cell_mcnt,
    st_spl_valid,
    st_spl_first,
    st_spl_last,
    st_spl_cells
);

  parameter integer BUF_CELLS = 4096;

  `include "aw_defs.vh"

  localparam integer CELL_W = $clog2(BUF_CELLS);
  localparam integer CNT_W = AW_MCNT_W;

  input wire clk;
  input wire rst_n;

  // popped packets
  input wire job_valid;
  input wire [CELL_W-1:0] job_first;
  input wire [CELL_W-1:0] job_last;
  input wire [AW_CHAN_W-1:0] job_chan;
  input wire [AW_SEQ_W-1:0] job_seq;
  input wire [AW_MCNT_W-1:0] job_mcnt;
  input wire [AW_EPOCH_W-1:0] job_epoch;
  output wire [2:0] job_count;

  // cell links, written by the receivers
  input wire lk_wr_en;
  input wire [CELL_W-1:0] lk_wr_addr;
  input wire [CELL_W-1:0] lk_wr_data;

  // cell ram read slot
  input wire cw_busy;
  output wire cr_en;
  output wire [CELL_W-1:0] cr_cell;
  input wire [AW_CELL_BITS-1:0] cr_data;

  // cell stream
  output wire pb_cell_valid;
  input wire dec_cell_ready;
  output wire [AW_CELL_BITS-1:0] pb_cell_data;
  output wire pb_cell_first;
  output wire pb_cell_last;
  output wire [AW_CHAN_W-1:0] pb_cell_chan;
  output wire [AW_SEQ_W-1:0] pb_cell_seq;
  output wire [AW_EPOCH_W-1:0] pb_cell_epoch;
  output wire [AW_MCNT_W-1:0] pb_cell_mcnt;

  // frees of streamed packets
  output reg st_spl_valid;
  output reg [CELL_W-1:0] st_spl_first;
  output reg [CELL_W-1:0] st_spl_last;
  output reg [CNT_W-1:0] st_spl_cells;

  localparam integer JOB_W = 2 * CELL_W + AW_CHAN_W + AW_SEQ_W + AW_MCNT_W + AW_EPOCH_W;
  localparam integer REQ_W = CELL_W + 2 + JOB_W;
  localparam integer OUT_W = AW_CELL_BITS + 2 + JOB_W;
  localparam integer FIFO_DEPTH = 4;
  localparam [3:0] OUT_CREDIT = 4'd4;

  `include "aw_pkt_cells.vh"

  // job queue
  wire jq_in_ready;
  wire jq_valid;
  wire [JOB_W-1:0] jq_data;
  reg jq_pop;

  aw_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(JOB_W)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_valid),
      .in_ready (jq_in_ready),
      .in_data  ({job_first, job_last, job_chan, job_seq, job_mcnt, job_epoch}),
      .out_valid(jq_valid),
      .out_ready(jq_pop),
      .out_data (jq_data),
      .count    (job_count)
  );

  // link walker: one cell of a chain per two cycles, a new packet's first
  // cell in the cycle after the previous packet's last
  reg sw_active_q;
  reg sw_wait_q;
  reg [CELL_W-1:0] sw_cur_q;
  reg [JOB_W-1:0] sw_job_q;
  wire [CELL_W-1:0] link_rdata;
  wire rq_in_ready;
  reg rq_push;
  reg [REQ_W-1:0] rq_in_data;
  reg sw_read;
  reg [CELL_W-1:0] sw_read_addr;

  wire [CELL_W-1:0] jq_first = jq_data[JOB_W-1-:CELL_W];
  wire [CELL_W-1:0] jq_last = jq_data[JOB_W-1-CELL_W-:CELL_W];
  wire [CELL_W-1:0] sw_last = sw_job_q[JOB_W-1-CELL_W-:CELL_W];

  always @(*) begin
    rq_push = 1'b0;
    rq_in_data = {jq_first, 1'b1, (jq_first == jq_last), jq_data};
    jq_pop = 1'b0;
    sw_read = 1'b0;
    sw_read_addr = jq_first;
    if (!sw_active_q) begin
      if (jq_valid && rq_in_ready) begin
        rq_push = 1'b1;
        jq_pop  = 1'b1;
        sw_read = (jq_first != jq_last);
      end
    end else if (!sw_wait_q && rq_in_ready) begin
      rq_push = 1'b1;
      rq_in_data = {sw_cur_q, 1'b0, (sw_cur_q == sw_last), sw_job_q};
      sw_read = (sw_cur_q != sw_last);
      sw_read_addr = sw_cur_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_active_q <= 1'b0;
      sw_wait_q <= 1'b0;
      sw_cur_q <= {CELL_W{1'b0}};
      sw_job_q <= {JOB_W{1'b0}};
    end else begin
      if (sw_wait_q) begin
        sw_wait_q <= 1'b0;
        sw_cur_q  <= link_rdata;
      end else if (rq_push) begin
        sw_active_q <= sw_read;
        sw_wait_q   <= sw_read;
        if (!sw_active_q) begin
          sw_job_q <= jq_data;
        end
      end
    end
  end

  aw_ram_1r1w #(
      .DEPTH(BUF_CELLS),
      .WIDTH(CELL_W)
  ) u_link_ram (
      .clk    (clk),
      .rd_en  (sw_read),
      .rd_addr(sw_read_addr),
      .rd_data(link_rdata),
      .wr_en  (lk_wr_en),
      .wr_addr(lk_wr_addr),
      .wr_data(lk_wr_data)
  );

  // cell reads in cycles the receivers leave free. The cell RAM port is
  // registered, so read data returns two cycles after the request.
  wire rq_valid;
  wire [REQ_W-1:0] rq_data;
  wire [2:0] rq_count;
  wire out_in_ready;
  wire [2:0] out_count;
  wire unused_fifo_flags = ^{jq_in_ready, rq_count, out_in_ready};
  wire out_valid;
  wire [OUT_W-1:0] out_data;
  reg rd_valid_q;
  reg [REQ_W-CELL_W-1:0] rd_meta_q;
  reg rd_valid2_q;
  reg [REQ_W-CELL_W-1:0] rd_meta2_q;
  wire rd_go;

  aw_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(REQ_W)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rq_push),
      .in_ready (rq_in_ready),
      .in_data  (rq_in_data),
      .out_valid(rq_valid),
      .out_ready(rd_go),
      .out_data (rq_data),
      .count    (rq_count)
  );

  assign rd_go = rq_valid && !cw_busy &&
      (({1'b0, out_count} + {3'b000, rd_valid_q} + {3'b000, rd_valid2_q}) < OUT_CREDIT);
  assign cr_en = rd_go;
  assign cr_cell = rq_data[REQ_W-1-:CELL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_meta_q   <= {(REQ_W - CELL_W) {1'b0}};
      rd_valid2_q <= 1'b0;
      rd_meta2_q  <= {(REQ_W - CELL_W) {1'b0}};
    end else begin
      rd_valid_q  <= rd_go;
      rd_valid2_q <= rd_valid_q;
      if (rd_go) begin
        rd_meta_q <= rq_data[0+:REQ_W-CELL_W];
      end
      if (rd_valid_q) begin
        rd_meta2_q <= rd_meta_q;
      end
    end
  end

  aw_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(OUT_W)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid2_q),
      .in_ready (out_in_ready),
      .in_data  ({cr_data, rd_meta2_q}),
      .out_valid(out_valid),
      .out_ready(dec_cell_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign pb_cell_valid = out_valid;
  assign pb_cell_data  = out_data[OUT_W-1-:AW_CELL_BITS];
  assign pb_cell_first = out_data[JOB_W+1];
  assign pb_cell_last  = out_data[JOB_W];
  assign pb_cell_chan  = out_data[AW_SEQ_W+AW_MCNT_W+AW_EPOCH_W+:AW_CHAN_W];
  assign pb_cell_seq   = out_data[AW_MCNT_W+AW_EPOCH_W+:AW_SEQ_W];
  assign pb_cell_mcnt  = out_data[AW_EPOCH_W+:AW_MCNT_W];
  assign pb_cell_epoch = out_data[0+:AW_EPOCH_W];

  // free a packet once its last cell is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_spl_valid <= 1'b0;
      st_spl_first <= {CELL_W{1'b0}};
      st_spl_last  <= {CELL_W{1'b0}};
      st_spl_cells <= {CNT_W{1'b0}};
    end else begin
      st_spl_valid <= out_valid && dec_cell_ready && out_data[JOB_W];
      st_spl_first <= out_data[JOB_W-1-:CELL_W];
      st_spl_last  <= out_data[JOB_W-1-CELL_W-:CELL_W];
      st_spl_cells <= cells_of(out_data[AW_EPOCH_W+:AW_MCNT_W]);
    end
  end

endmodule
