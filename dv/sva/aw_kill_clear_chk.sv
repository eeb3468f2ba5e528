module aw_kill_clear_chk (
    input logic clk,
    input logic rst_n,
    input logic sys_ready,
    input logic ctl_kill_valid,
    input logic ctl_rearm_valid,
    input logic [1:0] ctl_rearm_scope,
    input logic [15:0] ctl_rearm_target,
    input logic ctl_apb_write,
    input logic kill_global,
    input logic [63:0] kill_client,
    input logic [31:0] kill_chan
);

  localparam logic [1:0] SCOPE_GLOBAL = 2'd0;
  localparam logic [1:0] SCOPE_CLIENT = 2'd1;
  localparam logic [1:0] SCOPE_CHANNEL = 2'd2;

  // rearm pairs: two consecutive apb writes to REARM naming the same scope and
  // target, once initialization has ended
  logic ready_seen_q;
  logic pair_open_q;
  logic [1:0] pair_scope_q;
  logic [15:0] pair_target_q;
  logic rearm_write;
  logic pair_second;

  assign rearm_write = ctl_rearm_valid && ready_seen_q;
  assign pair_second = rearm_write && pair_open_q && (ctl_rearm_scope == pair_scope_q) &&
      (ctl_rearm_target == pair_target_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen_q  <= 1'b0;
      pair_open_q   <= 1'b0;
      pair_scope_q  <= 2'd0;
      pair_target_q <= 16'd0;
    end else begin
      if (sys_ready) ready_seen_q <= 1'b1;
      if (rearm_write) begin
        pair_open_q   <= !pair_second;
        pair_scope_q  <= ctl_rearm_scope;
        pair_target_q <= ctl_rearm_target;
      end else if (ctl_apb_write) begin
        pair_open_q <= 1'b0;
      end
    end
  end

  // register block's side
  a_command_is_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid) |-> ctl_apb_write);

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_kill_valid && ctl_rearm_valid));

  // a scalar kill clears only at the second write of a pair naming it
  a_global_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(kill_global) |-> $past(pair_second && (ctl_rearm_scope == SCOPE_GLOBAL)));

  for (genvar client = 0; client < 64; client++) begin : g_client
    a_client_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        $fell(kill_client[client]) |->
        $past(pair_second && (ctl_rearm_scope == SCOPE_CLIENT) && (ctl_rearm_target == client)));
  end

  for (genvar chan = 0; chan < 32; chan++) begin : g_chan
    a_chan_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        $fell(kill_chan[chan]) |->
        $past(pair_second && (ctl_rearm_scope == SCOPE_CHANNEL) && (ctl_rearm_target == chan)));
  end

  c_global_rearm :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(kill_global));

endmodule
