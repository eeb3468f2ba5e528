package aw_common_tb_pkg;

  // random level for a valid or ready, with bursts
  class aw_flow_gate;
    int unsigned percent;
    int unsigned burst_left;
    bit burst_level;

    function new(int unsigned percent = 50);
      this.percent = percent;
      burst_left   = 0;
      burst_level  = 1'b0;
    endfunction

    function bit next();
      if ((percent == 0) || (percent >= 100)) begin
        burst_left = 0;
        return percent >= 100;
      end
      if (burst_left != 0) begin
        burst_left--;
        return burst_level;
      end
      if ($urandom_range(15) == 0) begin
        burst_left  = $urandom_range(12, 1);
        burst_level = 1'($urandom_range(1));
        return burst_level;
      end
      return $urandom_range(99) < percent;
    endfunction
  endclass

  // source and sink rates of one traffic phase
  class aw_phase;
    rand int unsigned in_percent;
    rand int unsigned out_percent;
    rand int unsigned cycles;

    constraint c_rates {
      in_percent dist {
        0 := 1,
        [1 : 99] :/ 6,
        100 := 2
      };
      out_percent dist {
        0 := 1,
        [1 : 99] :/ 6,
        100 := 2
      };
      in_percent <= 100;
      out_percent <= 100;
    }

    constraint c_length {cycles inside {[40 : 400]};}
  endclass

  // random word of any width
  function automatic logic [1023:0] random_word();
    logic [1023:0] word;
    for (int index = 0; index < 32; index++) begin
      word[index*32+:32] = $urandom();
    end
    return word;
  endfunction

  function automatic int unsigned plusarg_or(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) begin
      return value;
    end
    return fallback;
  endfunction

endpackage
