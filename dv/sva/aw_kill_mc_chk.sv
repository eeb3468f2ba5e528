module aw_kill_mc_chk #(
    parameter int WAIT_MAX = 24
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_kill_valid,
    input logic ctl_rearm_valid,
    input logic ctl_apb_write,
    input logic [3:0] cfg_pin_scope,
    input logic [31:0] cfg_pin_target,
    input logic rp_dec_valid,
    input logic kc_kill_room,
    input logic kc_pin_room,
    input logic kill_global,
    input logic [63:0] kill_client,
    input logic [31:0] kill_chan,
    input logic kc_mc_valid,
    input logic rp_mc_ready,
    input logic [1:0] kc_mc_scope,
    input logic [15:0] kc_mc_target
);

  localparam logic [1:0] SCOPE_GLOBAL = 2'd0;
  localparam logic [1:0] SCOPE_CLIENT = 2'd1;
  localparam logic [1:0] SCOPE_CHANNEL = 2'd2;
  localparam int N_CLIENT = 64;
  localparam int N_CHAN = 32;
  localparam int N_KILL = 1 + N_CLIENT + N_CHAN;
  localparam int APB_CYCLES = 4;
  localparam int ORDER_CYCLES = 8;

  // the proof's environment: apb writes at least four cycles apart, kills,
  // rearms and pin map writes only with the room reported the cycle before,
  // decisions at most one per order slot
  logic kill_room_q;
  logic pin_room_q;
  logic [3:0] pin_scope_q;
  logic [31:0] pin_target_q;
  logic [APB_CYCLES-2:0] apb_hist_q;
  logic [ORDER_CYCLES-2:0] dec_hist_q;
  logic pin_map_change;
  logic env_ok;

  assign pin_map_change = (cfg_pin_scope != pin_scope_q) || (cfg_pin_target != pin_target_q);
  assign env_ok = (!ctl_apb_write || (apb_hist_q == '0)) &&
      (!(ctl_kill_valid || ctl_rearm_valid) || kill_room_q) &&
      (!pin_map_change || (ctl_apb_write && pin_room_q)) && (!rp_dec_valid || (dec_hist_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_room_q  <= 1'b0;
      pin_room_q   <= 1'b0;
      pin_scope_q  <= '0;
      pin_target_q <= '0;
      apb_hist_q   <= '0;
      dec_hist_q   <= '0;
    end else begin
      kill_room_q  <= kc_kill_room;
      pin_room_q   <= kc_pin_room;
      pin_scope_q  <= cfg_pin_scope;
      pin_target_q <= cfg_pin_target;
      apb_hist_q   <= {apb_hist_q[APB_CYCLES-3:0], ctl_apb_write};
      dec_hist_q   <= {dec_hist_q[ORDER_CYCLES-3:0], rp_dec_valid};
    end
  end

  // every scalar kill, from its latch to the offer of its mass-cancel
  logic [N_KILL-1:0] kill_now;

  assign kill_now = {kill_chan, kill_client, kill_global};

  genvar k;
  generate
    for (k = 0; k < N_KILL; k++) begin : g_kill
      logic offer_now;
      logic kill_q;
      logic pend_q;
      logic excused_q;
      logic [5:0] wait_q;

      if (k == 0) begin : g_global
        assign offer_now = kc_mc_valid && (kc_mc_scope == SCOPE_GLOBAL);
      end else if (k <= N_CLIENT) begin : g_client
        assign offer_now = kc_mc_valid && (kc_mc_scope == SCOPE_CLIENT) && (kc_mc_target == 16'(k - 1));
      end else begin : g_chan
        assign offer_now = kc_mc_valid && (kc_mc_scope == SCOPE_CHANNEL) &&
            (kc_mc_target == 16'(k - 1 - N_CLIENT));
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          kill_q <= 1'b0;
          pend_q <= 1'b0;
          excused_q <= 1'b0;
          wait_q <= '0;
        end else begin
          kill_q <= kill_now[k];
          if (pend_q) begin
            if (offer_now) begin
              pend_q <= 1'b0;
            end
            excused_q <= excused_q || !rp_mc_ready || !env_ok;
            if (wait_q != '1) begin
              wait_q <= wait_q + 1'b1;
            end
          end else if (kill_now[k] && !kill_q) begin
            pend_q <= 1'b1;
            excused_q <= !rp_mc_ready || !env_ok;
            wait_q <= 6'd1;
          end
        end
      end

      a_mass_cancel_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pend_q && !excused_q && rp_mc_ready && env_ok && !offer_now && (wait_q >= WAIT_MAX)));
    end
  endgenerate

endmodule
