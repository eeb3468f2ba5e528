  // cells of a packet of mcnt messages, two to a cell and at least one;
  // the includer defines CNT_W
  function [CNT_W-1:0] cells_of;
    input [AW_MCNT_W-1:0] mcnt;
    begin
      if (mcnt == {AW_MCNT_W{1'b0}}) begin
        cells_of = 1;
      end else begin
        cells_of = {1'b0, mcnt[AW_MCNT_W-1:1]} + {{(AW_MCNT_W - 1) {1'b0}}, mcnt[0]};
      end
    end
  endfunction
