module aw_gap_slots_prop (
    input wire clk,
    input wire [4:0] key_chan,
    input wire [31:0] key_sess,
    input wire [63:0] key_seq,
    input wire [4:0] scan_chan,
    input wire [7:0] open_slot,
    input wire [4:0] open_chan,
    input wire [31:0] open_sess,
    input wire [63:0] open_first,
    input wire open_first_lo_max,
    input wire [12:0] open_count,
    input wire [63:0] open_due,
    input wire [63:0] deadline_now,
    input wire [7:0] fill_slot,
    input wire [7:0] clear_slot,
    input wire [7:0] retry_slot,
    input wire [7:0] sent_slot
);

  localparam integer NG = 8;

  // one reset cycle, then run
  reg init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire [NG-1:0] slot_valid;
  wire [NG-1:0] slot_owed;
  wire [NG-1:0] owed_oldest;
  wire [NG-1:0] slot_oldest;

  aw_gap_slots u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .key_chan(key_chan),
      .key_sess(key_sess),
      .key_seq(key_seq),
      .scan_chan(scan_chan),
      .open_slot(open_slot),
      .open_chan(open_chan),
      .open_sess(open_sess),
      .open_first(open_first),
      .open_first_lo_max(open_first_lo_max),
      .open_count(open_count),
      .open_due(open_due),
      .deadline_now(deadline_now),
      .fill_slot(fill_slot),
      .clear_slot(clear_slot),
      .retry_slot(retry_slot),
      .sent_slot(sent_slot),
      .slot_valid(slot_valid),
      .slot_owed(slot_owed),
      .owed_oldest(owed_oldest),
      .key_match(),
      .key_lo_eq(),
      .key_hi_eq(),
      .scan_match(),
      .slot_oldest(slot_oldest),
      .slot_last(),
      .slot_retry_max(),
      .slot_write(),
      .slot_chan(),
      .slot_sess(),
      .slot_deadline(),
      .req_first(),
      .req_count()
  );

  // age order of the open slots, read back from the unit
  wire [NG-1:0] older[0:NG-1];

  genvar row;
  generate
    for (row = 0; row < NG; row = row + 1) begin : g_row
      assign older[row] = u_dut.older_q[row];
    end
  endgenerate

  // caller's side: one slot opens at a time and only a free one, and only
  // open slots are retried
  always @(*) begin
    if (rst_n) begin
      assume ((open_slot & (open_slot - 8'd1)) == 8'd0);
      assume ((open_slot & slot_valid) == 8'd0);
      assume ((retry_slot & ~slot_valid) == 8'd0);
    end
  end

  integer i;
  integer j;
  reg order_ok;

  always @(*) begin
    order_ok = 1'b1;
    for (i = 0; i < NG; i = i + 1) begin
      for (j = 0; j < NG; j = j + 1) begin
        if (slot_valid[i] && slot_valid[j] && (i != j) && (older[i][j] == older[j][i])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
      assert (order_ok);
      assert ((slot_owed & ~slot_valid) == 8'd0);
      assert ((u_dut.first_q & ~slot_valid) == 8'd0);
      assert ((slot_oldest & (slot_oldest - 8'd1)) == 8'd0);
      assert ((slot_valid == 8'd0) || (slot_oldest != 8'd0));
      assert ((owed_oldest & (owed_oldest - 8'd1)) == 8'd0);
      assert ((slot_owed == 8'd0) || (owed_oldest != 8'd0));
    end
  end

endmodule
