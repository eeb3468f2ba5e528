module aw_credit_prop (
    input wire clk,
    input wire sys_ready,
    input wire [4095:0] cfg_limit,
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
      .cfg_limit       (cfg_limit),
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
      .ex_refuse_valid (),
      .ex_refuse_client(),
      .ctl_expo_req    (ctl_expo_req),
      .ctl_expo_client (ctl_expo_client),
      .rp_expo_valid   (),
      .rp_expo_value   ()
  );

  // orders: a full order slot apart, and committed only at their decision
  // when the exposure check passed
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

  always @(*) begin
    if (rst_n) begin
      assume (!(ord_valid_s6 && (recent_q != 0)));
      assume (!ord_commit || (commit_due_q[5] && !ex_bad_s12));
    end
  end

  // each order's limit and client as sampled with it
  reg [W-1:0] limit_q[0:5];
  reg [5:0] client_q[0:5];
  integer k;

  always @(posedge clk) begin
    limit_q[0]  <= cfg_limit[ord_client_s6*W+:W];
    client_q[0] <= ord_client_s6;
    for (k = 1; k <= 5; k = k + 1) begin
      limit_q[k]  <= limit_q[k-1];
      client_q[k] <= client_q[k-1];
    end
  end

  wire res_write = u_expo.res_write;
  wire [W-1:0] res_value = u_expo.res_sum_s12;
  wire [5:0] res_client = u_expo.res_client_s12;
  wire [W-1:0] res_expo = u_expo.res_expo_q;

  // the exposure each order read, kept to its write
  reg [W-1:0] read_q[0:1];

  always @(posedge clk) begin
    read_q[0] <= res_expo;
    read_q[1] <= read_q[0];
  end

  always @(*) begin
    if (rst_n) begin
      // an accepted order's exposure stays within the limit sampled with it
      // and adds its notional without a carry out
      if (res_write) begin
        assert (res_client == client_q[5]);
        assert (res_value <= limit_q[5]);
        assert (res_value >= read_q[1]);
      end
    end
  end

endmodule
