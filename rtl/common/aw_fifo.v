module aw_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 32,
    parameter integer COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [COUNT_WIDTH-1:0] count
);

  // the head entry sits in the output register and the rest in a ring of
  // DEPTH-1 words, so DEPTH must be at least 2.
  localparam integer RING_DEPTH = DEPTH - 1;
  localparam integer PTR_WIDTH = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
  localparam integer RING_LAST = RING_DEPTH - 1;
  localparam [PTR_WIDTH-1:0] PTR_LAST = RING_LAST[PTR_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_FULL = DEPTH[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = {{(COUNT_WIDTH - 1) {1'b0}}, 1'b1};

  // the ring holds exactly RING_DEPTH words and is read by pointer match,
  // so no read passes its end
  reg [WIDTH-1:0] ring[0:RING_LAST];
  reg [WIDTH-1:0] ring_head;
  reg [PTR_WIDTH-1:0] wr_ptr_q;
  reg [PTR_WIDTH-1:0] rd_ptr_q;
  reg [COUNT_WIDTH-1:0] ring_count_q;
  reg [COUNT_WIDTH-1:0] count_q;
  reg in_ready_q;
  reg out_valid_q;
  reg [WIDTH-1:0] out_data_q;

  wire push;
  wire pop;
  wire head_load;
  wire ring_empty;
  wire bypass;
  wire ring_write;
  wire ring_read;
  reg [COUNT_WIDTH-1:0] ring_count_next;
  reg [COUNT_WIDTH-1:0] count_next;
  integer read_index;
  integer write_index;

  // handshakes
  assign push = in_valid && in_ready_q;
  assign pop = out_valid_q && out_ready;
  assign head_load = !out_valid_q || out_ready;
  assign ring_empty = (ring_count_q == {COUNT_WIDTH{1'b0}});
  assign bypass = push && head_load && ring_empty;
  assign ring_write = push && !bypass;
  assign ring_read = head_load && !ring_empty;

  // occupancy
  always @(*) begin
    ring_count_next = ring_count_q;
    if (ring_write && !ring_read) begin
      ring_count_next = ring_count_q + COUNT_ONE;
    end else if (ring_read && !ring_write) begin
      ring_count_next = ring_count_q - COUNT_ONE;
    end

    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + COUNT_ONE;
    end else if (pop && !push) begin
      count_next = count_q - COUNT_ONE;
    end
  end

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_WIDTH{1'b0}};
      rd_ptr_q <= {PTR_WIDTH{1'b0}};
      ring_count_q <= {COUNT_WIDTH{1'b0}};
      count_q <= {COUNT_WIDTH{1'b0}};
      in_ready_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (ring_write) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? {PTR_WIDTH{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (ring_read) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? {PTR_WIDTH{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (head_load) begin
        out_valid_q <= !ring_empty || push;
      end
      ring_count_q <= ring_count_next;
      count_q <= count_next;
      in_ready_q <= (count_next != COUNT_FULL);
    end
  end

  // ring read
  always @(*) begin
    ring_head = {WIDTH{1'b0}};
    for (read_index = 0; read_index < RING_DEPTH; read_index = read_index + 1) begin
      ring_head = ring_head | ({WIDTH{rd_ptr_q == read_index[PTR_WIDTH-1:0]}} & ring[read_index]);
    end
  end

  // storage
  always @(posedge clk) begin
    for (write_index = 0; write_index < RING_DEPTH; write_index = write_index + 1) begin
      if (ring_write && (wr_ptr_q == write_index[PTR_WIDTH-1:0])) begin
        ring[write_index] <= in_data;
      end
    end
    if (ring_read) begin
      out_data_q <= ring_head;
    end else if (bypass) begin
      out_data_q <= in_data;
    end
  end

  assign in_ready = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data = out_data_q;
  assign count = count_q;

endmodule
