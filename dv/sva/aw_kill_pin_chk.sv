module aw_kill_pin_chk #(
    parameter int N_INST = 16384
) (
    input logic clk,
    input logic rst_n,
    input logic sys_ready,
    input logic [1:0] kill_pin,
    input logic [3:0] cfg_pin_scope,
    input logic [31:0] cfg_pin_target,
    input logic kill_global,
    input logic [63:0] kill_client,
    input logic [31:0] kill_chan,
    input logic [3:0] pin_scope,
    input logic [31:0] pin_target,
    input logic [1:0] inst_sent
);

  localparam logic [1:0] SCOPE_GLOBAL = 2'd0;
  localparam logic [1:0] SCOPE_CLIENT = 2'd1;
  localparam logic [1:0] SCOPE_CHANNEL = 2'd2;
  localparam logic [1:0] SCOPE_INST = 2'd3;
  localparam int LATCH_EDGES = 7;

  // edges since a pin rose once initialization had ended, while it stays
  // high with its map unchanged
  logic ready_seen_q;
  logic [1:0] pin_q;
  logic [3:0] scope_q;
  logic [31:0] target_q;
  logic [3:0] age_q[2];
  logic [1:0] map_stable;
  logic [1:0] kill_mapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen_q <= 1'b0;
      pin_q <= 2'b11;
      age_q[0] <= '0;
      age_q[1] <= '0;
    end else begin
      if (sys_ready) ready_seen_q <= 1'b1;
      pin_q <= kill_pin;
      for (int p = 0; p < 2; p++) begin
        if (kill_pin[p] && !pin_q[p] && ready_seen_q) begin
          age_q[p] <= 4'd1;
        end else if ((age_q[p] != 0) && kill_pin[p] && map_stable[p] && (age_q[p] != 4'd15)) begin
          age_q[p] <= age_q[p] + 4'd1;
        end else begin
          age_q[p] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    scope_q  <= cfg_pin_scope;
    target_q <= cfg_pin_target;
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      map_stable[p] = (cfg_pin_scope[2*p+:2] == scope_q[2*p+:2]) &&
          (cfg_pin_target[16*p+:16] == target_q[16*p+:16]);
      case (cfg_pin_scope[2*p+:2])
        SCOPE_GLOBAL: kill_mapped[p] = kill_global;
        SCOPE_CLIENT:
        kill_mapped[p] = (cfg_pin_target[16*p+6+:10] != 0) || kill_client[cfg_pin_target[16*p+:6]];
        SCOPE_CHANNEL:
        kill_mapped[p] = (cfg_pin_target[16*p+5+:11] != 0) || kill_chan[cfg_pin_target[16*p+:5]];
        // an instrument kill has latched once the pin has put it in the map
        // queue, where reads see it
        default:
        kill_mapped[p] = (int'(cfg_pin_target[16*p+:16]) >= N_INST) ||
            ((pin_scope[2*p+:2] == SCOPE_INST) &&
            (pin_target[16*p+:16] == cfg_pin_target[16*p+:16]) && inst_sent[p]);
      endcase
    end
  end

  // a risen pin has latched its kill by the seventh edge. The map of the
  // cycle is compared only while it is the map the pin rose with.
  for (genvar p = 0; p < 2; p++) begin : g_pin
    a_pin_latch_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((age_q[p] >= LATCH_EDGES) && map_stable[p]) |-> kill_mapped[p]);

    c_pin_latch_bound :
    cover property (@(posedge clk) disable iff (!rst_n) age_q[p] == LATCH_EDGES);
  end

endmodule
