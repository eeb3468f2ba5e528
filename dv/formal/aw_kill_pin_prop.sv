module aw_kill_pin_prop #(
    parameter integer N_INST = 128
) (
    input wire clk,
    input wire sys_ready,
    input wire [63:0] ptp_time,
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
    input wire [63:0] rp_dec_time
);

  `include "aw_defs.vh"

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

  aw_kill_ctl #(
      .N_INST(N_INST)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sys_ready      (sys_ready),
      .kc_init_done   (kc_init_done),
      .ptp_time       (ptp_time),
      .kill_pin       (kill_pin),
      .cfg_pin_scope  (cfg_pin_scope),
      .cfg_pin_target (cfg_pin_target),
      .seq_line_up    (seq_line_up),
      .cfg_kill_auto  (cfg_kill_auto),
      .cfg_rej_rate   (cfg_rej_rate),
      .cfg_rej_wr     (cfg_rej_wr),
      .ctl_kill_valid (ctl_kill_valid),
      .ctl_kill_scope (ctl_kill_scope),
      .ctl_kill_target(ctl_kill_target),
      .ctl_rearm_valid(ctl_rearm_valid),
      .ctl_rearm_scope(ctl_rearm_scope),
      .ctl_rearm_target(ctl_rearm_target),
      .ctl_apb_write  (ctl_apb_write),
      .ctl_kq_req     (ctl_kq_req),
      .ctl_kq_inst    (ctl_kq_inst),
      .kc_kq_valid    (),
      .kc_kq_hit      (),
      .kc_kill_global (kc_kill_global),
      .kc_kill_client (kc_kill_client),
      .kc_kill_chan   (kc_kill_chan),
      .rp_kc_rd_valid (rp_kc_rd_valid),
      .rp_kc_rd_inst  (rp_kc_rd_inst),
      .kc_rp_inst_kill(),
      .kc_mc_valid    (),
      .rp_mc_ready    (rp_mc_ready),
      .kc_mc_scope    (),
      .kc_mc_target   (),
      .kc_mc_cause    (),
      .kc_mc_time     (),
      .rp_dec_valid   (rp_dec_valid),
      .rp_dec_accept  (rp_dec_accept),
      .rp_dec_reason  (rp_dec_reason),
      .rp_dec_client  (rp_dec_client),
      .rp_dec_sess_en (rp_dec_sess_en),
      .rp_dec_time    (rp_dec_time),
      .kc_evt_valid   (),
      .kc_evt_code    (),
      .kc_evt_data    (),
      .kc_kill_room   (),
      .kc_pin_room    ()
  );

  // register block's side: a kill or rearm command is one apb write, never
  // both, and the block is ready only once the map's init pass has ended
  always @(*) begin
    if (rst_n) begin
      assume (!ctl_rearm_valid || ctl_apb_write);
      assume (!ctl_kill_valid || ctl_apb_write);
      assume (!(ctl_kill_valid && ctl_rearm_valid));
      assume (!sys_ready || kc_init_done);
    end
  end

  // a pin that rises once initialization has ended, and stays high with its
  // map unchanged, has latched its scalar kill by the seventh edge. The
  // history is kept in shift registers, so every bit of it comes from the
  // inputs of the last eight cycles.
  localparam integer LATCH_EDGES = 7;

  reg ready_seen_q;
  reg [3:0] scope_q;
  reg [31:0] target_q;
  reg [LATCH_EDGES:0] pin_hist_q[0:1];
  reg [LATCH_EDGES-1:0] stable_hist_q[0:1];
  reg [LATCH_EDGES:0] ready_hist_q;
  reg [1:0] stable_now;
  reg [1:0] kill_mapped;
  reg [1:0] latch_due;
  integer p;

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      stable_now[p] = (cfg_pin_scope[2*p+:2] == scope_q[2*p+:2]) &&
          (cfg_pin_target[16*p+:16] == target_q[16*p+:16]);
      latch_due[p] = (pin_hist_q[p] == {1'b0, {LATCH_EDGES{1'b1}}}) && ready_hist_q[LATCH_EDGES-1] &&
          stable_now[p] && (&stable_hist_q[p][LATCH_EDGES-2:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_seen_q <= 1'b0;
    end else if (sys_ready) begin
      ready_seen_q <= 1'b1;
    end
    if (!rst_n) begin
      ready_hist_q <= {(LATCH_EDGES + 1) {1'b0}};
    end else begin
      ready_hist_q <= {ready_hist_q[LATCH_EDGES-1:0], ready_seen_q};
    end
    for (p = 0; p < 2; p = p + 1) begin
      pin_hist_q[p] <= {pin_hist_q[p][LATCH_EDGES-1:0], kill_pin[p]};
      stable_hist_q[p] <= {stable_hist_q[p][LATCH_EDGES-2:0], stable_now[p]};
    end
    scope_q  <= cfg_pin_scope;
    target_q <= cfg_pin_target;
  end

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      case (cfg_pin_scope[2*p+:2])
        AW_SCOPE_GLOBAL: kill_mapped[p] = kc_kill_global;
        AW_SCOPE_CLIENT:
        kill_mapped[p] = (cfg_pin_target[16*p+6+:10] != 0) || kc_kill_client[cfg_pin_target[16*p+:6]];
        AW_SCOPE_CHANNEL:
        kill_mapped[p] = (cfg_pin_target[16*p+5+:11] != 0) || kc_kill_chan[cfg_pin_target[16*p+:5]];
        default: kill_mapped[p] = 1'b1;
      endcase
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (ready_seen_q == u_dut.ready_seen_q);
      for (p = 0; p < 2; p = p + 1) begin
        if (latch_due[p]) begin
          assert (kill_mapped[p]);
        end
        cover (latch_due[p]);
      end
    end
  end

endmodule
