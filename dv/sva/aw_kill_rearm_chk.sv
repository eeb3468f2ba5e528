module aw_kill_rearm_chk #(
    parameter int N_INST = 16384
) (
    input logic clk,
    input logic rst_n,
    input logic sys_ready,
    input logic kc_init_done,
    input logic ctl_rearm_valid,
    input logic [1:0] ctl_rearm_scope,
    input logic [15:0] ctl_rearm_target,
    input logic ctl_apb_write,
    input logic [1:0] pin_level,
    input logic [3:0] cfg_pin_scope,
    input logic [31:0] cfg_pin_target,
    input logic map_rearm,
    input logic [$clog2(N_INST)-1:0] map_inst,
    input logic kill_global,
    input logic [63:0] kill_client,
    input logic [31:0] kill_chan
);

  localparam logic [1:0] SCOPE_GLOBAL = 2'd0;
  localparam logic [1:0] SCOPE_CLIENT = 2'd1;
  localparam logic [1:0] SCOPE_CHANNEL = 2'd2;
  localparam logic [1:0] SCOPE_INST = 2'd3;

  // rearm pairs, with the pin causes of each write
  logic ready_seen_q;
  logic pair_open_q;
  logic [1:0] pair_scope_q;
  logic [15:0] pair_target_q;
  logic pair_cause_q;
  logic rearm_write;
  logic pair_second;
  logic [1:0] pin_cause;
  logic pair_clean;

  assign rearm_write = ctl_rearm_valid && ready_seen_q;
  assign pair_second = rearm_write && pair_open_q && (ctl_rearm_scope == pair_scope_q) &&
      (ctl_rearm_target == pair_target_q);

  for (genvar p = 0; p < 2; p++) begin : g_pin
    assign pin_cause[p] = pin_level[p] && (cfg_pin_scope[2*p+:2] == ctl_rearm_scope) &&
        ((ctl_rearm_scope == SCOPE_GLOBAL) || (cfg_pin_target[16*p+:16] == ctl_rearm_target));
  end

  assign pair_clean = pair_second && !pair_cause_q && !(|pin_cause);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen_q  <= 1'b0;
      pair_open_q   <= 1'b0;
      pair_scope_q  <= 2'd0;
      pair_target_q <= 16'd0;
      pair_cause_q  <= 1'b0;
    end else begin
      if (sys_ready) ready_seen_q <= 1'b1;
      if (rearm_write) begin
        pair_open_q   <= !pair_second;
        pair_scope_q  <= ctl_rearm_scope;
        pair_target_q <= ctl_rearm_target;
        pair_cause_q  <= |pin_cause;
      end else if (ctl_apb_write) begin
        pair_open_q <= 1'b0;
      end
    end
  end

  // the register block's side
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) sys_ready |-> kc_init_done);

  // an instrument rearm reaches the map only as the second write of a pair
  // naming it while no pin holds its cause
  a_inst_rearm_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rearm |-> (pair_clean && (ctl_rearm_scope == SCOPE_INST) &&
      (ctl_rearm_target == 16'(map_inst))));

  // a scalar kill is never cleared while a pin held its cause at either write
  a_global_clear_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(kill_global) |-> $past(pair_clean));

  a_client_clear_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (($past(kill_client) & ~kill_client) != '0) |-> $past(pair_clean));

  a_chan_clear_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (($past(kill_chan) & ~kill_chan) != '0) |-> $past(pair_clean));

endmodule
