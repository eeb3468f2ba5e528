module aw_ctrl_evt (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire [15:0] reg_addr,
    input wire reg_wr,
    output reg [31:0] reg_rdata,
    output reg reg_hit,
    output wire reg_busy,
    input wire [8:0] evt_valid,
    input wire [71:0] evt_code,
    input wire [287:0] evt_data,
    output wire [3:0] evt_lost
);

  `include "aw_defs.vh"
  `include "aw_regs.vh"

  // The ring takes one event per cycle. A port queue holds four events, so
  // four cycles in a row with all nine ports reporting are logged whole, and
  // the record queue keeps the stamps of 16 such cycles. Every source reports
  // far less than one event per cycle on average, so in normal operation the
  // queues drain within a few cycles and nothing is lost here.
  localparam integer PORT_DEPTH = 4;
  localparam integer REC_DEPTH = 16;

  localparam integer N_PORT = AW_N_EVT_PORT;
  localparam integer ITEM_W = AW_EVT_CODE_W + AW_EVT_DATA_W;
  localparam integer ENTRY_W = AW_TIME_W + ITEM_W;
  localparam integer REC_W = N_PORT + AW_TIME_W;
  localparam integer PORT_COUNT_W = $clog2(PORT_DEPTH + 1);
  localparam integer REC_COUNT_W = $clog2(REC_DEPTH + 1);
  localparam integer COUNT_W = AW_EVT_IDX_W + 1;
  localparam [COUNT_W-1:0] RING_FULL = AW_EVT_DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = {{AW_EVT_IDX_W{1'b0}}, 1'b1};
  localparam integer POP_IN_W = N_PORT;
  localparam integer POP_OUT_W = 4;

  `include "aw_popcount.vh"

  integer p;

  // capture queue
  wire [N_PORT-1:0] port_ready;
  wire [N_PORT-1:0] port_valid;
  wire [N_PORT*ITEM_W-1:0] port_item;
  wire [N_PORT-1:0] port_pop;
  wire [N_PORT*PORT_COUNT_W-1:0] port_count_unused;
  wire [REC_COUNT_W-1:0] rec_count_unused;
  wire rec_ready;
  wire rec_valid;
  wire [REC_W-1:0] rec_out;
  wire [N_PORT-1:0] rec_mask;
  wire [AW_TIME_W-1:0] rec_time;
  wire [N_PORT-1:0] capture;
  wire [N_PORT-1:0] lost_capture;
  wire rec_push;
  wire rec_pop;
  reg [N_PORT-1:0] lost_capture_q;

  // drain, one event per cycle in port order
  reg [N_PORT-1:0] drained_q;
  wire [N_PORT-1:0] left;
  wire [N_PORT-1:0] pick;
  wire pick_last;
  reg [ITEM_W-1:0] pick_item;

  // ring write stage
  reg wr_valid_s1;
  reg [ENTRY_W-1:0] wr_entry_s1;
  wire room;
  wire ring_write;
  wire ring_drop;
  reg drop_q;

  // ring and oldest entry
  reg [COUNT_W-1:0] count_q;
  reg [AW_EVT_IDX_W-1:0] wr_ptr_q;
  reg [AW_EVT_IDX_W-1:0] rd_ptr_q;
  reg pop_q;
  reg head_valid_q;
  reg head_load_q;
  reg [ENTRY_W-1:0] head_q;
  wire [ENTRY_W-1:0] ram_rd_data;
  wire ram_rd_en;
  wire [AW_EVT_IDX_W-1:0] ram_rd_addr;
  wire [ENTRY_W-1:0] head_shown;
  wire pop_req;
  wire head_from_write;

  // capture: a port's event is lost only when its own queue or the record
  // queue is full, so every other event of the cycle is still logged
  assign capture = rec_ready ? (evt_valid & port_ready) : {N_PORT{1'b0}};
  assign lost_capture = evt_valid & ~capture;
  assign rec_push = |capture;

  genvar g;
  generate
    for (g = 0; g < N_PORT; g = g + 1) begin : g_port
      aw_fifo #(
          .DEPTH(PORT_DEPTH),
          .WIDTH(ITEM_W)
      ) u_port_q (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(capture[g]),
          .in_ready(port_ready[g]),
          .in_data({
            evt_code[g*AW_EVT_CODE_W+:AW_EVT_CODE_W], evt_data[g*AW_EVT_DATA_W+:AW_EVT_DATA_W]
          }),
          .out_valid(port_valid[g]),
          .out_ready(port_pop[g]),
          .out_data(port_item[g*ITEM_W+:ITEM_W]),
          .count(port_count_unused[g*PORT_COUNT_W+:PORT_COUNT_W])
      );
    end
  endgenerate

  aw_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_W)
  ) u_rec_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_push),
      .in_ready (rec_ready),
      .in_data  ({capture, ptp_time}),
      .out_valid(rec_valid),
      .out_ready(rec_pop),
      .out_data (rec_out),
      .count    (rec_count_unused)
  );

  assign rec_mask = rec_out[AW_TIME_W+:N_PORT];
  assign rec_time = rec_out[AW_TIME_W-1:0];

  // drain
  assign left = rec_valid ? (rec_mask & ~drained_q) : {N_PORT{1'b0}};
  assign pick = left & (~left + 1'b1);
  assign pick_last = ((left & ~pick) == {N_PORT{1'b0}});
  assign port_pop = pick;
  assign rec_pop = rec_valid && pick_last;

  always @(*) begin
    pick_item = {ITEM_W{1'b0}};
    for (p = 0; p < N_PORT; p = p + 1) begin
      pick_item = pick_item | (port_item[p*ITEM_W+:ITEM_W] & {ITEM_W{pick[p]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= {N_PORT{1'b0}};
      wr_valid_s1 <= 1'b0;
      lost_capture_q <= {N_PORT{1'b0}};
      drop_q <= 1'b0;
    end else begin
      if (rec_pop) begin
        drained_q <= {N_PORT{1'b0}};
      end else begin
        drained_q <= drained_q | pick;
      end
      wr_valid_s1 <= rec_valid;
      lost_capture_q <= lost_capture;
      drop_q <= ring_drop;
    end
  end

  always @(posedge clk) begin
    if (rec_valid) begin
      wr_entry_s1 <= {rec_time, pick_item};
    end
  end

  // ring occupancy; a pop in the same cycle makes room for the write
  assign room = (count_q != RING_FULL) || pop_q;
  assign ring_write = wr_valid_s1 && room;
  assign ring_drop = wr_valid_s1 && !room;

  // the pop request is registered, and a pop waits while the oldest entry is
  // still being loaded, so a pop always removes the entry that was shown
  assign pop_req = reg_wr && (reg_addr == AW_REG_EVT_POP) && (count_q != {COUNT_W{1'b0}});

  // the next oldest entry is read only when it was written at an earlier edge;
  // an entry written in the pop's own cycle goes to the head directly
  assign ram_rd_en = pop_q && (count_q > COUNT_ONE);
  assign ram_rd_addr = rd_ptr_q + 1'b1;
  assign head_from_write = ring_write &&
      ((count_q == {COUNT_W{1'b0}}) || (pop_q && (count_q == COUNT_ONE)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      wr_ptr_q <= {AW_EVT_IDX_W{1'b0}};
      rd_ptr_q <= {AW_EVT_IDX_W{1'b0}};
      pop_q <= 1'b0;
      head_valid_q <= 1'b0;
      head_load_q <= 1'b0;
    end else begin
      pop_q <= pop_req;
      if (ring_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_q) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (ring_write && !pop_q) begin
        count_q <= count_q + COUNT_ONE;
      end else if (pop_q && !ring_write) begin
        count_q <= count_q - COUNT_ONE;
      end

      head_load_q <= ram_rd_en;
      if (head_load_q) begin
        head_valid_q <= 1'b1;
      end else if (head_from_write) begin
        head_valid_q <= 1'b1;
      end else if (pop_q) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= {ENTRY_W{1'b0}};
    end else if (head_load_q) begin
      head_q <= ram_rd_data;
    end else if (head_from_write) begin
      head_q <= wr_entry_s1;
    end
  end

  aw_ram_1r1w #(
      .DEPTH(AW_EVT_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ring (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ring_write),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_entry_s1)
  );

  // registers
  assign head_shown = head_valid_q ? head_q : {ENTRY_W{1'b0}};
  assign reg_busy   = pop_q || head_load_q;

  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit   = 1'b1;
    case (reg_addr)
      AW_REG_EVT_COUNT: reg_rdata[COUNT_W-1:0] = count_q;
      AW_REG_EVT_TIME_LO: reg_rdata = head_shown[ITEM_W+:32];
      AW_REG_EVT_TIME_HI: reg_rdata = head_shown[ITEM_W+32+:32];
      AW_REG_EVT_CODE: reg_rdata[AW_EVT_CODE_W-1:0] = head_shown[AW_EVT_DATA_W+:AW_EVT_CODE_W];
      AW_REG_EVT_DATA: reg_rdata = head_shown[AW_EVT_DATA_W-1:0];
      AW_REG_EVT_POP: reg_rdata = 32'd0;
      default: reg_hit = 1'b0;
    endcase
  end

  // losses of this cycle, at most one per port and one at the ring
  assign evt_lost = {3'd0, drop_q} + popcount(lost_capture_q);

endmodule
