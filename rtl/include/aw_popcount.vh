// set bits of a vector; the including module declares POP_IN_W and
// POP_OUT_W ahead of the include
function [POP_OUT_W-1:0] popcount;
  input [POP_IN_W-1:0] bits;
  integer bit_index;
  begin
    popcount = {POP_OUT_W{1'b0}};
    for (bit_index = 0; bit_index < POP_IN_W; bit_index = bit_index + 1) begin
      popcount = popcount + {{(POP_OUT_W - 1) {1'b0}}, bits[bit_index]};
    end
  end
endfunction
