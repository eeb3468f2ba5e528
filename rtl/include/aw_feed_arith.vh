// 33-bit difference whose borrow (bit 32, set when a < b) is formed by a
// prefix tree rather than a ripple chain, for subtracts that follow a
// channel select in the same cycle
function [32:0] sub_fast;
  input [31:0] a;
  input [31:0] b;
  reg [32:0] gen;
  reg [32:0] prop;
  reg [31:0] half;
  integer bit_index;
  integer span;
  begin
    half = a ^ ~b;
    gen  = {a & ~b, 1'b1};
    prop = {half, 1'b0};
    for (span = 1; span < 33; span = span * 2) begin
      for (bit_index = 32; bit_index >= span; bit_index = bit_index - 1) begin
        gen[bit_index]  = gen[bit_index] | (prop[bit_index] & gen[bit_index-span]);
        prop[bit_index] = prop[bit_index] & prop[bit_index-span];
      end
    end
    sub_fast = {!gen[32], half ^ gen[31:0]};
  end
endfunction

// 33-bit increment with the carries formed by a prefix tree
function [32:0] inc_fast;
  input [31:0] a;
  reg [32:0] all_ones;
  integer bit_index;
  integer span;
  begin
    all_ones = {a, 1'b1};
    for (span = 1; span < 33; span = span * 2) begin
      for (bit_index = 32; bit_index >= span; bit_index = bit_index - 1) begin
        all_ones[bit_index] = all_ones[bit_index] & all_ones[bit_index-span];
      end
    end
    inc_fast = {all_ones[32], a ^ all_ones[31:0]};
  end
endfunction
