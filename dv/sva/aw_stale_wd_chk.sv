module aw_stale_wd_chk #(
    parameter int N_CHAN = 32,
    parameter int LATENCY = 3,
    parameter int MERGE_WAIT = 3 * N_CHAN + 4,
    parameter int PARK_COMPARE_WAIT = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] ptp_time,
    input logic [31:0] cfg_line_timeout,
    input logic [1:0] rx_desc_valid,
    input logic [9:0] rx_desc_chan,
    input logic [127:0] rx_desc_time,
    input logic [N_CHAN-1:0] seq_rsy_pend,
    input logic seq_hole_valid,
    input logic [2:0] seq_hole_code,
    input logic [4:0] seq_hole_chan,
    input logic [63:0] seq_hole_time,
    input logic [N_CHAN-1:0] park_set,
    input logic [63:0] park_time[N_CHAN],
    input logic [N_CHAN-1:0] open_q,
    input logic decide_valid,
    input logic decide_stale,
    input logic [4:0] decide_chan,
    input logic hev_push,
    input logic hev_room,
    input logic hev_hole,
    input logic hev_direct,
    input logic hev_merge,
    input logic hev_start,
    input logic [4:0] hev_chan,
    input logic mg_drain,
    input logic [4:0] mg_chan,
    input logic [N_CHAN-1:0] mg_pend,
    input logic upd_valid,
    input logic upd_head_valid,
    input logic upd_f0_valid,
    input logic [N_CHAN-1:0] wd_dark,
    input logic [N_CHAN-1:0] wd_open,
    input logic [64*N_CHAN-1:0] wd_since,
    input logic wd_evt_valid,
    input logic [7:0] wd_evt_code
);

  // shadow of the line-silence rule
  logic [2*N_CHAN-1:0] shadow_seen;
  logic [63:0] shadow_last[2*N_CHAN];
  logic [63:0] shadow_now;
  logic [31:0] shadow_timeout;
  logic [N_CHAN-1:0] shadow_pend;
  logic [N_CHAN-1:0] shadow_dark;
  logic [N_CHAN-1:0] shadow_dark_q[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_seen <= '0;
    end else begin
      for (int line = 0; line < 2; line++) begin
        if (rx_desc_valid[line]) shadow_seen[{rx_desc_chan[line*5+:5], line[0]}] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int line = 0; line < 2; line++) begin
      if (rx_desc_valid[line]) begin
        shadow_last[{rx_desc_chan[line*5+:5], line[0]}] <= rx_desc_time[line*64+:64];
      end
    end
    shadow_now <= ptp_time;
    shadow_timeout <= cfg_line_timeout;
    shadow_pend <= seq_rsy_pend;
  end

  always_comb begin
    for (int chan = 0; chan < N_CHAN; chan++) begin
      shadow_dark[chan] = 1'b1;
      for (int line = 0; line < 2; line++) begin
        if (shadow_seen[2*chan+line] &&
            ((shadow_now - shadow_last[2*chan+line]) < {32'd0, shadow_timeout})) begin
          shadow_dark[chan] = 1'b0;
        end
      end
      if (shadow_pend[chan]) shadow_dark[chan] = 1'b1;
    end
  end

  // the shadow waits out the unit's latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) shadow_dark_q[stage] <= '1;
    end else begin
      shadow_dark_q[0] <= shadow_dark;
      for (int stage = 1; stage < LATENCY; stage++) shadow_dark_q[stage] <= shadow_dark_q[stage-1];
    end
  end

  // from the second edge in reset, so that a start in reset without a falling
  // edge is not flagged
  logic held_in_reset = 1'b0;

  always_ff @(posedge clk) held_in_reset <= !rst_n;

  a_dark_in_reset :
  assert property (@(posedge clk) (!rst_n && held_in_reset) |-> (wd_dark == '1));

  a_dark_needs_silence :
  assert property (@(posedge clk) disable iff (!rst_n) (wd_dark & ~shadow_dark_q[LATENCY-1]) == '0);

  a_silence_sets_dark :
  assert property (@(posedge clk) disable iff (!rst_n) (shadow_dark_q[LATENCY-1] & ~wd_dark) == '0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wd_dark, wd_open, wd_since}));

  // hole queue and engine
  a_hole_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) hev_push |-> hev_room);

  // every hole event is queued or merged, exactly one way
  a_hole_taken :
  assert property (@(posedge clk) disable iff (!rst_n) hev_hole |-> $onehot(
      {hev_direct, hev_merge, hev_start}
  ));

  // a channel with a merged entry pending never queues an event of its own
  a_merged_order :
  assert property (@(posedge clk) disable iff (!rst_n) hev_direct |-> !mg_pend[hev_chan]);

  a_drain_pending :
  assert property (@(posedge clk) disable iff (!rst_n) mg_drain |-> mg_pend[mg_chan]);

  // the queue frees a place at least every third cycle while it is full and
  // merged entries leave round robin, so none waits for long
  for (genvar chan = 0; chan < N_CHAN; chan++) begin : g_merge_wait
    a_merge_wait :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        mg_pend[chan]
    ) |-> ##[1:MERGE_WAIT] !mg_pend[chan]);
  end

  a_head_entry_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) (upd_valid && upd_f0_valid) |-> upd_head_valid);

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n) wd_evt_valid |-> (wd_evt_code == 8'h0b));

  // set-aside records as the specification states them, in edges: a record
  // is presented in the cycle ending at edge R. An open counts from the
  // watchdog state loaded at edge R + 1 (sample point R - 2) with the time of
  // the first open since the channel last counted. A clear ends the count at
  // edge R + 259 (sample point R + 256), unless an open lands at that edge or
  // earlier.
  localparam int PARK_CLEAR_EDGES = 259;
  longint edge_n;
  logic [N_CHAN-1:0] shadow_open_pend;
  logic [63:0] shadow_open_time[N_CHAN];
  logic [N_CHAN-1:0] shadow_park;
  logic [63:0] shadow_park_time[N_CHAN];
  longint shadow_clear_at[N_CHAN];
  logic park_records_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_n <= 0;
      shadow_open_pend <= '0;
      shadow_park <= '0;
      for (int chan = 0; chan < N_CHAN; chan++) shadow_clear_at[chan] <= 0;
      park_records_ok <= 1'b1;
    end else begin
      edge_n <= edge_n + 1;
      park_records_ok <= 1'b1;
      for (int chan = 0; chan < N_CHAN; chan++) begin
        if (shadow_open_pend[chan]) begin
          shadow_park[chan] <= 1'b1;
          if (!shadow_park[chan]) shadow_park_time[chan] <= shadow_open_time[chan];
          shadow_clear_at[chan] <= 0;
        end else if (shadow_clear_at[chan] == edge_n) begin
          shadow_park[chan] <= 1'b0;
          shadow_clear_at[chan] <= 0;
        end
      end
      shadow_open_pend <= '0;
      if (seq_hole_valid && seq_hole_code == 3'd6) begin
        shadow_open_pend[seq_hole_chan] <= 1'b1;
        shadow_open_time[seq_hole_chan] <= seq_hole_time;
      end
      if (seq_hole_valid && seq_hole_code == 3'd7) begin
        if (!(shadow_park[seq_hole_chan] || shadow_open_pend[seq_hole_chan]) ||
            (shadow_clear_at[seq_hole_chan] != 0 && !shadow_open_pend[seq_hole_chan]))
          park_records_ok <= 1'b0;
        shadow_clear_at[seq_hole_chan] <= edge_n + PARK_CLEAR_EDGES;
      end
    end
  end

  // records of one channel alternate, starting with an open
  a_park_records :
  assert property (@(posedge clk) disable iff (!rst_n) park_records_ok);

  for (genvar chan = 0; chan < N_CHAN; chan++) begin : g_park
    a_park_state :
    assert property (@(posedge clk) disable iff (!rst_n) park_set[chan] == shadow_park[chan]);

    a_park_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        park_set[chan] |-> (park_time[chan] == shadow_park_time[chan]));

    // the outputs show the set-aside time when it is the oldest, and never
    // a younger one in place of an older
    a_park_open :
    assert property (@(posedge clk) disable iff (!rst_n) park_set[chan] |-> wd_open[chan]);

    // a new set-aside time is compared with the channel's other times by a
    // refresh well before it can be a threshold old
    a_park_compared :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        park_set[chan]
    ) |-> ##[1:PARK_COMPARE_WAIT] (decide_valid && !decide_stale && decide_chan == chan));

    a_park_since :
    assert property (@(posedge clk) disable iff (!rst_n)
        (park_set[chan] && !open_q[chan]) |-> (wd_since[chan*64+:64] == park_time[chan]));
  end

  for (genvar chan = 0; chan < N_CHAN; chan++) begin : g_closed
    a_closed_since :
    assert property (@(posedge clk) disable iff (!rst_n) !wd_open[chan] |-> (wd_since[chan*64+:64] == '0));
  end

endmodule
