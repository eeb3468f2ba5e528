module aw_fakeregfile_model #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input wire rclk,
    input wire ren_in,
    input wire [ADDR_WIDTH-1:0] raddr_in,
    output reg [WIDTH-1:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [ADDR_WIDTH-1:0] waddr_in,
    input wire [WIDTH-1:0] wdata_in,
    input wire [WIDTH-1:0] wmask_in
);

  // behavioral register file macro with one read and one masked write port.
  // a read of the address being written returns the old word.

  reg [WIDTH-1:0] mem[0:DEPTH-1];

`ifndef SYNTHESIS
  // an SRAM powers up holding arbitrary data, never unknown values, so the
  // model starts from random contents.
  localparam integer FILL_WIDTH = ((WIDTH + 31) / 32) * 32;
  reg [FILL_WIDTH-1:0] fill;
  integer word;
  integer part;
  initial begin
    for (word = 0; word < DEPTH; word = word + 1) begin
      for (part = 0; part < FILL_WIDTH; part = part + 32) begin
        fill[part+:32] = $urandom;
      end
      mem[word] = fill[WIDTH-1:0];
    end
  end
`endif

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
