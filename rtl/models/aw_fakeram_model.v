module aw_fakeram_model #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer ADDR_WIDTH = $clog2(DEPTH)
) (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [ADDR_WIDTH-1:0] addr_in,
    input wire [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);

  // behavioral single-port macro. Read data appears after the clock edge that
  // samples the address and holds until the next read. A write leaves rd_out
  // unchanged.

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

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
