module aw_gap_epoch (
    input wire clk,
    input wire rst_n,
    input wire tbl_sweep_pass,
    input wire adv_valid,
    input wire [4:0] adv_chan,
    output wire [127:0] seq_chan_epoch,
    output wire [31:0] seq_rsy_pend
);

  `include "aw_defs.vh"

  localparam integer NC = AW_N_CHAN;
  localparam integer CW = AW_EPOCH_CNT_W;
  localparam [CW-1:0] ADV_MAX = AW_EPOCH_ADV_MAX[CW-1:0];
  localparam [CW-1:0] OWED_MAX = AW_EPOCH_OWED_MAX[CW-1:0];
  localparam [CW-1:0] CNT_ONE = {{(CW - 1) {1'b0}}, 1'b1};

  genvar chan;
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_chan
      reg [AW_EPOCH_W-1:0] epoch_q;
      reg [CW-1:0] pass_cnt_q;
      reg [CW-1:0] since_cnt_q;
      reg [CW-1:0] owed_q;
      reg pend_q;

      wire request;
      wire allowed;
      wire advance;
      reg [CW-1:0] owed_next;

      // an advance is made at once unless one is already owed or the sweep budget is spent
      assign request = adv_valid && (adv_chan == chan);
      assign allowed = (pass_cnt_q != ADV_MAX);
      assign advance = allowed && (request || (owed_q != {CW{1'b0}}));

      always @(*) begin
        owed_next = owed_q;
        // one owed advance fewer than the budget, so a packet stamped while advances are owed can never
        // see its stamp come round again before the sweep marks it
        if (request && !advance && (owed_q != OWED_MAX)) begin
          owed_next = owed_q + CNT_ONE;
        end else if (!request && advance) begin
          owed_next = owed_q - CNT_ONE;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          epoch_q <= {AW_EPOCH_W{1'b0}};
          pass_cnt_q <= {CW{1'b0}};
          since_cnt_q <= {CW{1'b0}};
          owed_q <= {CW{1'b0}};
          pend_q <= 1'b0;
        end else begin
          if (advance) begin
            epoch_q <= epoch_q + 1'b1;
          end

          // advances since the start of the last completed pass, and since its end
          if (tbl_sweep_pass) begin
            pass_cnt_q  <= since_cnt_q + {{(CW - 1) {1'b0}}, advance};
            since_cnt_q <= {{(CW - 1) {1'b0}}, advance};
          end else if (advance) begin
            pass_cnt_q  <= pass_cnt_q + CNT_ONE;
            since_cnt_q <= since_cnt_q + CNT_ONE;
          end

          owed_q <= owed_next;
          pend_q <= (owed_next != {CW{1'b0}});
        end
      end

      assign seq_chan_epoch[chan*AW_EPOCH_W+:AW_EPOCH_W] = epoch_q;
      assign seq_rsy_pend[chan] = pend_q;
    end
  endgenerate

endmodule
