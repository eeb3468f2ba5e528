module aw_credit_ledger_chk (
    input logic clk,
    input logic rst_n,
    input logic ord_valid_s6,
    input logic [5:0] ord_client_s6,
    input logic [63:0] ord_notional_s6,
    input logic ord_commit,
    input logic ep_rel_valid,
    input logic [5:0] ep_rel_client,
    input logic [63:0] ep_rel_amount,
    input logic rel_pop,
    input logic res_write,
    input logic [5:0] res_client,
    input logic [63:0] res_value,
    input logic rel_write,
    input logic [5:0] rel_client,
    input logic [63:0] rel_value,
    input logic ex_refuse_valid,
    input logic [5:0] ex_refuse_client,
    input logic rb_pend,
    input logic [5:0] rb_client,
    input logic rp_expo_valid,
    input logic [63:0] rp_expo_value
);

  localparam int REL_DEPTH = 4;

  // each order's client and notional, kept to its commit
  logic [5:0] client_q[6];
  logic [63:0] notional_q[6];

  always_ff @(posedge clk) begin
    client_q[0]   <= ord_client_s6;
    notional_q[0] <= ord_notional_s6;
    for (int k = 1; k < 6; k++) begin
      client_q[k]   <= client_q[k-1];
      notional_q[k] <= notional_q[k-1];
    end
  end

  // reports in arrival order, until the engine takes them
  logic [REL_DEPTH-1:0] fifo_valid_q;
  logic [5:0] fifo_client_q[REL_DEPTH];
  logic [63:0] fifo_amount_q[REL_DEPTH];
  logic [REL_DEPTH-1:0] fifo_valid_next;
  logic [5:0] fifo_client_next[REL_DEPTH];
  logic [63:0] fifo_amount_next[REL_DEPTH];
  logic fifo_full;
  logic pushed;

  always_comb begin
    fifo_valid_next  = fifo_valid_q;
    fifo_client_next = fifo_client_q;
    fifo_amount_next = fifo_amount_q;
    if (rel_pop) begin
      for (int j = 0; j < REL_DEPTH - 1; j++) begin
        fifo_valid_next[j]  = fifo_valid_q[j+1];
        fifo_client_next[j] = fifo_client_q[j+1];
        fifo_amount_next[j] = fifo_amount_q[j+1];
      end
      fifo_valid_next[REL_DEPTH-1] = 1'b0;
    end
    fifo_full = fifo_valid_next[REL_DEPTH-1];
    pushed = 1'b0;
    if (ep_rel_valid) begin
      for (int j = 0; j < REL_DEPTH; j++) begin
        if (!pushed && !fifo_valid_next[j]) begin
          fifo_valid_next[j] = 1'b1;
          fifo_client_next[j] = ep_rel_client;
          fifo_amount_next[j] = ep_rel_amount;
          pushed = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_valid_q <= '0;
    end else begin
      fifo_valid_q <= fifo_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    fifo_client_q <= fifo_client_next;
    fifo_amount_q <= fifo_amount_next;
  end

  // the ledger: reservations of accepted orders less the releases applied.
  // A release larger than the open exposure is refused and leaves it alone.
  logic [63:0] ledger_q[64];
  logic release_fits;
  logic refuse_due_q;
  logic [5:0] refuse_client_q;
  logic [63:0] read_value_q;

  assign release_fits = fifo_amount_q[0] <= ledger_q[fifo_client_q[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 64; c++) ledger_q[c] <= '0;
      refuse_due_q <= 1'b0;
    end else begin
      if (ord_commit) begin
        ledger_q[client_q[5]] <= ledger_q[client_q[5]] + notional_q[5];
      end else if (rel_pop && fifo_valid_q[0] && release_fits) begin
        ledger_q[fifo_client_q[0]] <= ledger_q[fifo_client_q[0]] - fifo_amount_q[0];
      end
      refuse_due_q <= rel_pop && fifo_valid_q[0] && !release_fits;
    end
  end

  always_ff @(posedge clk) begin
    refuse_client_q <= fifo_client_q[0];
    if (rb_pend) begin
      read_value_q <= ledger_q[rb_client];
    end
  end

  a_ledger_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) ep_rel_valid |-> !fifo_full);

  a_ledger_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) rel_pop |-> fifo_valid_q[0]);

  a_ledger_one_change :
  assert property (@(posedge clk) disable iff (!rst_n) !(ord_commit && rel_pop));

  // every exposure write moves the client's exposure exactly as the ledger
  a_ledger_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      ord_commit |-> (res_write && (res_client == client_q[5]) &&
      (res_value == ledger_q[client_q[5]] + notional_q[5])));

  a_ledger_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_pop |-> ((rel_write == release_fits) && (rel_client == fifo_client_q[0])));

  a_ledger_release_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_write |-> (rel_value == ledger_q[rel_client] - fifo_amount_q[0]));

  a_ledger_no_other_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (res_write |-> ord_commit) and (rel_write |-> rel_pop));

  a_ledger_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ex_refuse_valid == refuse_due_q) && (!ex_refuse_valid || (ex_refuse_client == refuse_client_q)));

  a_ledger_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_expo_valid |-> (rp_expo_value == read_value_q));

endmodule
