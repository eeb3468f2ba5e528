module aw_credit_ledger_prop (
    input wire clk,
    input wire sys_ready,
    input wire [5:0] watch,
    input wire ord_valid_s6,
    input wire [5:0] ord_client_s6,
    input wire [63:0] ord_notional_s6,
    input wire ord_commit,
    input wire [63:0] s_exe_tdata,
    input wire [7:0] s_exe_tkeep,
    input wire s_exe_tlast,
    input wire s_exe_tvalid,
    input wire ctl_expo_req,
    input wire [5:0] ctl_expo_client
);

  localparam integer W = 64;
  localparam integer SPACING = 8;
  localparam integer REL_DEPTH = 4;

  // one reset cycle, then run
  reg init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire ex_bad_s12;
  wire ep_rel_valid;
  wire [5:0] ep_rel_client;
  wire [5:0] ep_next_client;
  wire [63:0] ep_next_amount;
  wire [63:0] ep_rel_amount;
  wire ex_refuse_valid;
  wire [5:0] ex_refuse_client;
  wire rp_expo_valid;
  wire [63:0] rp_expo_value;

  aw_exe_parse u_exe (
      .clk           (clk),
      .rst_n         (rst_n),
      .sys_ready     (sys_ready),
      .s_tdata       (s_exe_tdata),
      .s_tkeep       (s_exe_tkeep),
      .s_tlast       (s_exe_tlast),
      .s_tvalid      (s_exe_tvalid),
      .s_tready      (),
      .ep_rel_valid  (ep_rel_valid),
      .ep_rel_client (ep_rel_client),
      .ep_next_client(ep_next_client),
      .ep_next_amount(ep_next_amount),
      .ep_rel_amount (ep_rel_amount),
      .ep_bad_valid  (),
      .ep_bad_client ()
  );

  aw_credit_expo u_expo (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_limit       ({4096{1'b0}}),
      .ord_valid_s6    (ord_valid_s6),
      .ord_client_s6   (ord_client_s6),
      .ord_notional_s6 (ord_notional_s6),
      .ord_commit      (ord_commit),
      .ex_bad_s12      (ex_bad_s12),
      .ep_rel_valid    (ep_rel_valid),
      .ep_rel_client   (ep_rel_client),
      .ep_next_client  (ep_next_client),
      .ep_next_amount  (ep_next_amount),
      .ep_rel_amount   (ep_rel_amount),
      .ex_refuse_valid (ex_refuse_valid),
      .ex_refuse_client(ex_refuse_client),
      .ctl_expo_req    (ctl_expo_req),
      .ctl_expo_client (ctl_expo_client),
      .rp_expo_valid   (rp_expo_valid),
      .rp_expo_value   (rp_expo_value)
  );

  // one watched client, any of the 64, fixed for the run
  reg [5:0] watch_q;

  always @(posedge clk) begin
    watch_q <= watch;
  end

  always @(*) begin
    if (rst_n) begin
      assume (watch == watch_q);
    end
  end

  // orders: a full order slot apart, and committed only at their decision.
  // The exposure check and the limits are left out, because the ledger holds
  // whatever the pipeline commits.
  reg [SPACING-2:0] recent_q;
  reg [5:0] commit_due_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_q <= {(SPACING - 1) {1'b0}};
      commit_due_q <= 6'd0;
    end else begin
      recent_q <= {recent_q[SPACING-3:0], ord_valid_s6};
      commit_due_q <= {commit_due_q[4:0], ord_valid_s6};
    end
  end

  // a report never finds both release slots full. The engine's own checker
  // asserts this in simulation (a_release_queue_room), because it rests on
  // the report and order rates over many slots and does not close by
  // induction.
  always @(*) begin
    if (rst_n) begin
      assume (!(u_expo.slot_valid_q[1] && ep_rel_valid) || u_expo.rel_go);
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!(ord_valid_s6 && (recent_q != 0)));
      assume (!ord_commit || commit_due_q[5]);
    end
  end

  // each order's client and notional, kept to its commit
  reg [5:0] client_q[0:5];
  reg [W-1:0] notional_q[0:5];
  integer k;

  always @(posedge clk) begin
    client_q[0]   <= ord_client_s6;
    notional_q[0] <= ord_notional_s6;
    for (k = 1; k <= 5; k = k + 1) begin
      client_q[k]   <= client_q[k-1];
      notional_q[k] <= notional_q[k-1];
    end
  end

  // reports in arrival order, until the engine takes them
  reg [REL_DEPTH-1:0] rel_valid_q;
  reg [REL_DEPTH-1:0] rel_watch_q;
  reg [W-1:0] rel_amount_q[0:REL_DEPTH-1];
  wire rel_pop = u_expo.rel_valid_s1;
  reg [REL_DEPTH-1:0] rel_valid_next;
  reg [REL_DEPTH-1:0] rel_watch_next;
  reg [W-1:0] rel_amount_next[0:REL_DEPTH-1];
  reg rel_full;
  integer j;

  always @(*) begin
    for (j = 0; j < REL_DEPTH; j = j + 1) begin
      rel_valid_next[j]  = rel_valid_q[j];
      rel_watch_next[j]  = rel_watch_q[j];
      rel_amount_next[j] = rel_amount_q[j];
    end
    if (rel_pop) begin
      for (j = 0; j < REL_DEPTH - 1; j = j + 1) begin
        rel_valid_next[j]  = rel_valid_q[j+1];
        rel_watch_next[j]  = rel_watch_q[j+1];
        rel_amount_next[j] = rel_amount_q[j+1];
      end
      rel_valid_next[REL_DEPTH-1] = 1'b0;
    end
    rel_full = rel_valid_next[REL_DEPTH-1];
    if (ep_rel_valid) begin
      for (j = REL_DEPTH - 1; j >= 0; j = j - 1) begin
        if (!rel_valid_next[j] && ((j == 0) || rel_valid_next[j-1])) begin
          rel_valid_next[j]  = 1'b1;
          rel_watch_next[j]  = (ep_rel_client == watch);
          rel_amount_next[j] = ep_rel_amount;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_q <= {REL_DEPTH{1'b0}};
    end else begin
      rel_valid_q <= rel_valid_next;
    end
    rel_watch_q <= rel_watch_next;
    for (j = 0; j < REL_DEPTH; j = j + 1) begin
      rel_amount_q[j] <= rel_amount_next[j];
    end
  end

  // the ledger: reservations of accepted orders less the releases applied.
  // A release larger than the open exposure is refused and leaves it alone.
  reg [W-1:0] ledger_q;
  wire reserve = ord_commit && (client_q[5] == watch);
  wire release_due = rel_pop && rel_watch_q[0];
  wire release_fits = rel_amount_q[0] <= ledger_q;
  reg refuse_due_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ledger_q <= {W{1'b0}};
      refuse_due_q <= 1'b0;
    end else begin
      if (reserve) begin
        ledger_q <= ledger_q + notional_q[5];
      end else if (release_due && release_fits) begin
        ledger_q <= ledger_q - rel_amount_q[0];
      end
      refuse_due_q <= release_due && !release_fits;
    end
  end

  // readback of the watched client
  reg read_watch_q;
  reg [W-1:0] read_ledger_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_watch_q <= 1'b0;
    end else begin
      read_watch_q <= u_expo.rb_pend_q && (u_expo.rb_client_q == watch);
    end
    read_ledger_q <= ledger_q;
  end

  // at most one order in the last slot, as the engine's stages hold it, and
  // the reports held match the engine's own: the one in its release stage,
  // then its two queue slots, oldest first
  wire s1_valid = u_expo.rel_valid_s1;
  wire [1:0] slot_valid = {u_expo.slot_valid_q[1], u_expo.slot_valid_q[0]};
  wire [2:0] held_count = {2'd0, s1_valid} + {2'd0, slot_valid[0]} + {2'd0, slot_valid[1]};
  wire [REL_DEPTH:0] held_fill = ({{REL_DEPTH{1'b0}}, 1'b1} << held_count) - 1'b1;
  wire [W-1:0] s1_amount = rel_amount_q[0];
  wire [W/2:0] s1_diff_lo = {1'b0, ledger_q[W/2-1:0]} - {1'b0, s1_amount[W/2-1:0]};
  wire [W/2:0] s1_diff_hi = {1'b0, ledger_q[W-1:W/2]} - {1'b0, s1_amount[W-1:W/2]};
  integer m;

  always @(*) begin
    if (rst_n) begin
      assert (commit_due_q == u_expo.res_valid_q[12:7]);
      assert (recent_q[5:0] == commit_due_q);
      assert ((recent_q & (recent_q - 1'b1)) == 0);
      assert (!(slot_valid[1] && !slot_valid[0]));
      assert (rel_valid_q == held_fill[REL_DEPTH-1:0]);
      if (s1_valid) begin
        assert (rel_watch_q[0] == (u_expo.rel_client_s1 == watch));
        assert (u_expo.rel_hi_plain_s1 - u_expo.rel_hi_borrow_s1 == {{(W / 2) {1'b0}}, 1'b1});
        if (rel_watch_q[0]) begin
          assert (u_expo.rel_hi_plain_s1 == s1_diff_hi);
          assert ({u_expo.rel_borrow_s1, u_expo.rel_diff_lo_s1} == s1_diff_lo);
        end
      end
      for (m = 0; m < 2; m = m + 1) begin
        if (slot_valid[m]) begin
          assert (rel_watch_q[m+s1_valid] == (u_expo.slot_client_q[m] == watch));
          assert (rel_amount_q[m+s1_valid] == u_expo.slot_amount_q[m]);
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (!(rel_pop && !rel_valid_q[0]));
      assert (!(ep_rel_valid && rel_full));
      assert (!(reserve && release_due));
      assert (u_expo.expo_q[watch] == ledger_q);
      assert ((ex_refuse_valid && (ex_refuse_client == watch)) == refuse_due_q);
      if (rp_expo_valid && read_watch_q) begin
        assert (rp_expo_value == read_ledger_q);
      end
      cover (reserve);
      cover (release_due && release_fits && (rel_amount_q[0] != 0));
      cover (release_due && !release_fits);
    end
  end

endmodule
