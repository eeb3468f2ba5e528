module aw_inst_tbl_sweep #(
    parameter integer N_INST = 16384
) (
    clk,
    rst_n,
    sweep_take,
    sweep_addr,
    sweep_last
);

  localparam integer INST_W = $clog2(N_INST);
  localparam integer INST_LAST_INT = N_INST - 1;
  localparam [INST_W-1:0] INST_LAST = INST_LAST_INT[INST_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire sweep_take;
  output wire [INST_W-1:0] sweep_addr;
  output wire sweep_last;

  // the next entry to visit, taken whenever the feed leaves the table idle
  reg [INST_W-1:0] sweep_addr_q;
  reg sweep_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr_q <= {INST_W{1'b0}};
      sweep_last_q <= 1'b0;
    end else if (sweep_take) begin
      if (sweep_last_q) begin
        sweep_addr_q <= {INST_W{1'b0}};
        sweep_last_q <= 1'b0;
      end else begin
        sweep_addr_q <= sweep_addr_q + 1'b1;
        sweep_last_q <= ((sweep_addr_q + 1'b1) == INST_LAST);
      end
    end
  end

  assign sweep_addr = sweep_addr_q;
  assign sweep_last = sweep_last_q;

endmodule
