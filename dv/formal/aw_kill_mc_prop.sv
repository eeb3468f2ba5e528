module aw_kill_mc_prop #(
    parameter integer N_INST   = 128,
    parameter integer WAIT_MAX = 24,
    parameter integer TIME_W   = 8
) (
    input wire clk,
    input wire sys_ready,
    input wire [TIME_W-1:0] ptp_low,
    input wire [1:0] kill_pin,
    input wire [3:0] cfg_pin_scope,
    input wire [31:0] cfg_pin_target,
    input wire [2:0] seq_line_up,
    input wire cfg_kill_auto,
    input wire [2047:0] cfg_rej_rate,
    input wire [63:0] cfg_rej_wr,
    input wire ctl_kill_valid,
    input wire [1:0] ctl_kill_scope,
    input wire [15:0] ctl_kill_target,
    input wire ctl_rearm_valid,
    input wire [1:0] ctl_rearm_scope,
    input wire [15:0] ctl_rearm_target,
    input wire ctl_apb_write,
    input wire ctl_kq_req,
    input wire [$clog2(N_INST)-1:0] ctl_kq_inst,
    input wire rp_kc_rd_valid,
    input wire [$clog2(N_INST)-1:0] rp_kc_rd_inst,
    input wire rp_mc_ready,
    input wire rp_dec_valid,
    input wire rp_dec_accept,
    input wire [7:0] rp_dec_reason,
    input wire [5:0] rp_dec_client,
    input wire rp_dec_sess_en,
    input wire [63:0] rp_dec_time,
    input wire [1:0] watch_scope,
    input wire [15:0] watch_target
);

  `include "aw_defs.vh"

  localparam integer APB_CYCLES = 4;
  localparam integer ORDER_CYCLES = 8;
  localparam integer WAIT_W = 6;

  // the kill time only travels with the records, so it is kept narrow
  wire [63:0] ptp_time = {{(64 - TIME_W) {1'b0}}, ptp_low};

  // one reset cycle, then run
  reg init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire kc_init_done;
  wire kc_kill_global;
  wire [63:0] kc_kill_client;
  wire [31:0] kc_kill_chan;
  wire kc_mc_valid;
  wire [1:0] kc_mc_scope;
  wire [15:0] kc_mc_target;
  wire kc_kill_room;
  wire kc_pin_room;

  aw_kill_ctl #(
      .N_INST(N_INST)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sys_ready       (sys_ready),
      .kc_init_done    (kc_init_done),
      .ptp_time        (ptp_time),
      .kill_pin        (kill_pin),
      .cfg_pin_scope   (cfg_pin_scope),
      .cfg_pin_target  (cfg_pin_target),
      .seq_line_up     (seq_line_up),
      .cfg_kill_auto   (cfg_kill_auto),
      .cfg_rej_rate    (cfg_rej_rate),
      .cfg_rej_wr      (cfg_rej_wr),
      .ctl_kill_valid  (ctl_kill_valid),
      .ctl_kill_scope  (ctl_kill_scope),
      .ctl_kill_target (ctl_kill_target),
      .ctl_rearm_valid (ctl_rearm_valid),
      .ctl_rearm_scope (ctl_rearm_scope),
      .ctl_rearm_target(ctl_rearm_target),
      .ctl_apb_write   (ctl_apb_write),
      .ctl_kq_req      (ctl_kq_req),
      .ctl_kq_inst     (ctl_kq_inst),
      .kc_kq_valid     (),
      .kc_kq_hit       (),
      .kc_kill_global  (kc_kill_global),
      .kc_kill_client  (kc_kill_client),
      .kc_kill_chan    (kc_kill_chan),
      .rp_kc_rd_valid  (rp_kc_rd_valid),
      .rp_kc_rd_inst   (rp_kc_rd_inst),
      .kc_rp_inst_kill (),
      .kc_mc_valid     (kc_mc_valid),
      .rp_mc_ready     (rp_mc_ready),
      .kc_mc_scope     (kc_mc_scope),
      .kc_mc_target    (kc_mc_target),
      .kc_mc_cause     (),
      .kc_mc_time      (),
      .rp_dec_valid    (rp_dec_valid),
      .rp_dec_accept   (rp_dec_accept),
      .rp_dec_reason   (rp_dec_reason),
      .rp_dec_client   (rp_dec_client),
      .rp_dec_sess_en  (rp_dec_sess_en),
      .rp_dec_time     (rp_dec_time),
      .kc_evt_valid    (),
      .kc_evt_code     (),
      .kc_evt_data     (),
      .kc_kill_room    (kc_kill_room),
      .kc_pin_room     (kc_pin_room)
  );

  // register block's side: a kill or rearm command is one apb write, never
  // both, an apb write takes at least four cycles, a kill, rearm or pin map
  // write passes only with the room the controller reported the cycle
  // before, the block is ready only once the map's init pass has ended, and
  // decisions come at most one per order slot
  reg [1:0] watch_scope_q;
  reg [15:0] watch_target_q;
  reg kill_room_q;
  reg pin_room_q;
  reg [3:0] pin_scope_q;
  reg [31:0] pin_target_q;
  reg [APB_CYCLES-2:0] apb_hist_q;
  reg [ORDER_CYCLES-2:0] dec_hist_q;

  always @(posedge clk) begin
    watch_scope_q <= watch_scope;
    watch_target_q <= watch_target;
    kill_room_q <= kc_kill_room;
    pin_room_q <= kc_pin_room;
    pin_scope_q <= cfg_pin_scope;
    pin_target_q <= cfg_pin_target;
    if (!rst_n) begin
      apb_hist_q <= {(APB_CYCLES - 1) {1'b0}};
      dec_hist_q <= {(ORDER_CYCLES - 1) {1'b0}};
    end else begin
      apb_hist_q <= {apb_hist_q[APB_CYCLES-3:0], ctl_apb_write};
      dec_hist_q <= {dec_hist_q[ORDER_CYCLES-3:0], rp_dec_valid};
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (watch_scope == watch_scope_q);
      assume (watch_target == watch_target_q);
      assume (watch_scope != AW_SCOPE_INST);
      assume (!ctl_rearm_valid || ctl_apb_write);
      assume (!ctl_kill_valid || ctl_apb_write);
      assume (!(ctl_kill_valid && ctl_rearm_valid));
      assume (!sys_ready || kc_init_done);
      assume (!ctl_apb_write || (apb_hist_q == {(APB_CYCLES - 1) {1'b0}}));
      assume (!(ctl_kill_valid || ctl_rearm_valid) || kill_room_q);
      if ((cfg_pin_scope != pin_scope_q) || (cfg_pin_target != pin_target_q)) begin
        assume (ctl_apb_write && pin_room_q && !ctl_kill_valid && !ctl_rearm_valid);
      end
      assume (!rp_dec_valid || (dec_hist_q == {(ORDER_CYCLES - 1) {1'b0}}));
    end
  end

  // the watched kill, from the cycle it latches to the cycle its
  // mass-cancel is offered
  reg watch_kill;

  always @(*) begin
    case (watch_scope)
      AW_SCOPE_GLOBAL: watch_kill = kc_kill_global;
      AW_SCOPE_CLIENT:
      watch_kill = (watch_target[15:6] == 10'd0) && kc_kill_client[watch_target[5:0]];
      default: watch_kill = (watch_target[15:5] == 11'd0) && kc_kill_chan[watch_target[4:0]];
    endcase
  end

  wire offer_now = kc_mc_valid && (kc_mc_scope == watch_scope) &&
      ((watch_scope == AW_SCOPE_GLOBAL) || (kc_mc_target == watch_target));

  reg kill_q;
  reg pend_q;
  reg excused_q;
  reg [WAIT_W-1:0] wait_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_q <= 1'b0;
      pend_q <= 1'b0;
      excused_q <= 1'b0;
      wait_q <= {WAIT_W{1'b0}};
    end else begin
      kill_q <= watch_kill;
      if (pend_q) begin
        if (offer_now) begin
          pend_q <= 1'b0;
        end
        excused_q <= excused_q || !rp_mc_ready;
        if (wait_q != {WAIT_W{1'b1}}) begin
          wait_q <= wait_q + 1'b1;
        end
      end else if (watch_kill && !kill_q) begin
        pend_q <= 1'b1;
        excused_q <= !rp_mc_ready;
        wait_q <= 1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (pend_q && !excused_q && rp_mc_ready) begin
        assert (offer_now || (wait_q < WAIT_MAX));
      end
      cover (pend_q && offer_now && !excused_q);
    end
  end

endmodule
