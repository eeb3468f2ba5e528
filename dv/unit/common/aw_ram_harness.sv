// Drives one RAM wrapper with random traffic and checks it against an
// associative array. Every address is written once before reads are
// checked, since contents after power-up are unknown. Read data must appear
// the cycle after the read and hold until the next one. On the 1R1W RAM a
// read of the address written in the same cycle returns the old word.
module aw_ram_harness #(
    parameter bit IS_1RW = 1'b1,
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32
) (
    input logic clk,
    input logic start,
    input int unsigned cycles,
    output logic done,
    output int unsigned errors,
    output int unsigned reads
);

  import aw_common_tb_pkg::*;

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [WIDTH-1:0] word_t;

  logic en = 1'b0;
  logic we = 1'b0;
  logic [ADDR_WIDTH-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic rd_en = 1'b0;
  logic [ADDR_WIDTH-1:0] rd_addr = '0;
  logic wr_en = 1'b0;
  logic [ADDR_WIDTH-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;

  word_t model[int unsigned];
  int unsigned error_count = 0;
  int unsigned read_count = 0;
  logic finished = 1'b0;

  // device under test
  if (IS_1RW) begin : g_1rw
    aw_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_1r1w
    aw_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rdata),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end

  // address near the last one half the time, to meet recent writes
  function automatic int unsigned pick_address(int unsigned previous);
    if ($urandom_range(1) != 0) begin
      return (previous + $urandom_range(3)) % DEPTH;
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  // inputs change on the falling edge, the RAM samples on the rising one
  initial begin
    int unsigned address;
    int unsigned write_address;
    bit read_issued;
    bit read_seen;
    word_t expected;
    word_t word;

    read_seen = 1'b0;
    wait (start);

    // fill
    for (address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      word = word_t'(random_word());
      model[address] = word;
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_WIDTH'(address);
      wdata = word;
      wr_en = 1'b1;
      wr_addr = ADDR_WIDTH'(address);
      wr_data = word;
    end

    // random reads and writes
    address = 0;
    read_issued = 1'b0;
    repeat (cycles + 1) begin
      @(negedge clk);

      // result of the previous cycle
      if (read_issued) begin
        read_count++;
        if (rdata !== expected) begin
          error_count++;
          $error("%m: read %h, expected %h", rdata, expected);
        end
      end else if (read_seen && (rdata !== expected)) begin
        error_count++;
        $error("%m: rdata moved to %h without a read, held %h", rdata, expected);
      end
      read_seen = read_seen || read_issued;

      // next operation
      address = pick_address(address);
      write_address = pick_address(address);
      word = word_t'(random_word());
      if (IS_1RW) begin
        en = ($urandom_range(3) != 0);
        we = ($urandom_range(1) != 0);
        addr = ADDR_WIDTH'(address);
        wdata = word;
        read_issued = en && !we;
        if (read_issued) begin
          expected = model[address];
        end
        if (en && we) begin
          model[address] = word;
        end
      end else begin
        rd_en = ($urandom_range(3) != 0);
        rd_addr = ADDR_WIDTH'(address);
        wr_en = ($urandom_range(1) != 0);
        wr_addr = ADDR_WIDTH'(write_address);
        wr_data = word;
        read_issued = rd_en;
        if (read_issued) begin
          expected = model[address];
        end
        if (wr_en) begin
          model[write_address] = word;
        end
      end
    end

    en = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    finished = 1'b1;
  end

  assign done   = finished;
  assign errors = error_count;
  assign reads  = read_count;

endmodule
