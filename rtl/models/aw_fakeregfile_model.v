// Behavioral register file macro with one read and one masked write port.
// A read of the address being written returns the old word.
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

  reg [WIDTH-1:0] mem[0:DEPTH-1];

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
