module aw_kill_clear_prop #(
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

  // rearm pairs as the interface defines them: two consecutive apb writes to
  // REARM naming the same scope and target, once initialization has ended
  reg ready_seen_q;
  reg pair_open_q;
  reg [1:0] pair_scope_q;
  reg [15:0] pair_target_q;
  wire rearm_write = ctl_rearm_valid && ready_seen_q;
  wire pair_second = rearm_write && pair_open_q && (ctl_rearm_scope == pair_scope_q) &&
      (ctl_rearm_target == pair_target_q);

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_seen_q  <= 1'b0;
      pair_open_q   <= 1'b0;
      pair_scope_q  <= 2'd0;
      pair_target_q <= 16'd0;
    end else begin
      if (sys_ready) begin
        ready_seen_q <= 1'b1;
      end
      if (rearm_write) begin
        pair_open_q   <= !pair_second;
        pair_scope_q  <= ctl_rearm_scope;
        pair_target_q <= ctl_rearm_target;
      end else if (ctl_apb_write) begin
        pair_open_q <= 1'b0;
      end
    end
  end

  // the pair model agrees with the unit's own pairing state
  always @(*) begin
    if (rst_n) begin
      assert (ready_seen_q == u_dut.ready_seen_q);
      assert (pair_open_q == u_dut.u_rearm.rearm_first_q);
      if (pair_open_q) begin
        assert (pair_scope_q == u_dut.u_rearm.rearm_scope_q);
        assert (pair_target_q == u_dut.u_rearm.rearm_target_q);
      end
    end
  end

  // a pin's cause of the rearm being written: the synchronized pin is high
  // and its map names the scope and target
  wire [1:0] pin_level = u_dut.pin_level;
  wire [1:0] pin_cause;
  reg pair_cause_q;

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pin
      assign pin_cause[p] = pin_level[p] &&
          (cfg_pin_scope[2*p+:2] == ctl_rearm_scope) &&
          ((ctl_rearm_scope == AW_SCOPE_GLOBAL) || (cfg_pin_target[16*p+:16] == ctl_rearm_target));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_cause_q <= 1'b0;
    end else if (rearm_write) begin
      pair_cause_q <= |pin_cause;
    end
  end

  wire pair_clean = pair_second && !pair_cause_q && !(|pin_cause);

  // the unit keeps a pin cause of the first write with the open pair
  always @(*) begin
    if (rst_n && pair_open_q && pair_cause_q) begin
      assert (u_dut.u_rearm.rearm_cause_q);
    end
  end

  // an instrument rearm reaches the map only as the second write of a pair
  // naming it while no pin holds its cause
  wire map_rearm = u_dut.q_push && (u_dut.q_push_kind == 1'b1);

  always @(*) begin
    if (rst_n) begin
      if (map_rearm) begin
        assert (pair_clean && (ctl_rearm_scope == AW_SCOPE_INST));
        assert (ctl_rearm_target == {{(16 - $clog2(N_INST)) {1'b0}}, u_dut.q_push_inst});
      end
      // the map takes ops only after its init pass
      if (u_dut.q_push || (|u_dut.pin_map_push) || ready_seen_q) begin
        assert (u_dut.map_init_done);
      end
    end
  end

  // the previous cycle
  reg past_valid_q;
  reg past_pair_q;
  reg [1:0] past_scope_q;
  reg [15:0] past_target_q;
  reg past_global_q;
  reg [63:0] past_client_q;
  reg [31:0] past_chan_q;

  always @(posedge clk) begin
    past_valid_q  <= rst_n;
    past_pair_q   <= pair_clean;
    past_scope_q  <= ctl_rearm_scope;
    past_target_q <= ctl_rearm_target;
    past_global_q <= kc_kill_global;
    past_client_q <= kc_kill_client;
    past_chan_q   <= kc_kill_chan;
  end

  // a scalar kill clears only at the edge of the second write of a pair
  // naming it, with no pin holding its cause at either write
  integer i;

  always @(*) begin
    if (rst_n && past_valid_q) begin
      if (past_global_q && !kc_kill_global) begin
        assert (past_pair_q && (past_scope_q == AW_SCOPE_GLOBAL));
      end
      for (i = 0; i < 64; i = i + 1) begin
        if (past_client_q[i] && !kc_kill_client[i]) begin
          assert (past_pair_q && (past_scope_q == AW_SCOPE_CLIENT) && (past_target_q == i));
        end
      end
      for (i = 0; i < 32; i = i + 1) begin
        if (past_chan_q[i] && !kc_kill_chan[i]) begin
          assert (past_pair_q && (past_scope_q == AW_SCOPE_CHANNEL) && (past_target_q == i));
        end
      end
    end
  end

endmodule
