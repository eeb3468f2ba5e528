module aw_skid #(
    parameter integer WIDTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg in_ready_q;
  reg out_valid_q;
  reg [WIDTH-1:0] out_data_q;
  reg skid_valid_q;
  reg [WIDTH-1:0] skid_data_q;

  wire push;
  wire head_load;
  wire skid_load;

  // handshakes
  assign push = in_valid && in_ready_q;
  assign head_load = !out_valid_q || out_ready;
  assign skid_load = push && !head_load;

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (head_load) begin
        out_valid_q  <= skid_valid_q || push;
        skid_valid_q <= 1'b0;
        in_ready_q   <= 1'b1;
      end else if (skid_load) begin
        skid_valid_q <= 1'b1;
        in_ready_q   <= 1'b0;
      end
    end
  end

  // data
  always @(posedge clk) begin
    if (head_load && (skid_valid_q || push)) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
