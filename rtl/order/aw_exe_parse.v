module aw_exe_parse (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sys_ready,
    input  wire [63:0] s_tdata,
    input  wire [ 7:0] s_tkeep,
    input  wire        s_tlast,
    input  wire        s_tvalid,
    output wire        s_tready,
    output reg         ep_rel_valid,
    output reg  [ 5:0] ep_rel_client,
    output wire [ 5:0] ep_next_client,
    output wire [63:0] ep_next_amount,
    output reg  [63:0] ep_rel_amount,
    output reg         ep_bad_valid,
    output reg  [ 5:0] ep_bad_client
);

  `include "aw_defs.vh"

  localparam integer COUNT_W = 3;
  localparam integer BEATS_LAST = AW_EXE_BEATS - 1;
  localparam [COUNT_W-1:0] COUNT_LAST = BEATS_LAST[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_OVER = AW_EXE_BEATS[COUNT_W-1:0];
  localparam [7:0] KEEP_ALL = {AW_KEEP_W{1'b1}};
  localparam [7:0] CLIENT_LIMIT = AW_N_CLIENT[7:0];

  // frame state
  reg  [    COUNT_W-1:0] count_q;
  reg                    bad_q;
  reg  [AW_CLIENT_W-1:0] client_q;
  reg  [           63:0] amount_q;

  wire                   take;
  wire                   first;
  wire                   word0_bad;
  wire                   beat_bad;
  wire                   frame_bad;
  wire [            7:0] field_type;
  wire [            7:0] field_len;
  wire [            7:0] field_client;
  wire [           39:0] field_zero;

  assign take = s_tvalid && sys_ready;
  assign first = (count_q == {COUNT_W{1'b0}});
  assign s_tready = sys_ready;

  // field checks of the first beat
  assign field_type = s_tdata[7:0];
  assign field_len = s_tdata[15:8];
  assign field_client = s_tdata[23:16];
  assign field_zero = s_tdata[63:24];
  assign word0_bad = (field_type != AW_EXE_REPORT) || (field_len != AW_EXE_LEN) ||
      (field_client >= CLIENT_LIMIT) || (field_zero != 40'd0);

  assign beat_bad = (s_tkeep != KEEP_ALL) || (first && word0_bad);
  assign frame_bad = (!first && bad_q) || beat_bad || (count_q != COUNT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      bad_q   <= 1'b0;
    end else if (take) begin
      if (s_tlast) begin
        count_q <= {COUNT_W{1'b0}};
      end else if (count_q != COUNT_OVER) begin
        count_q <= count_q + 1'b1;
      end
      bad_q <= (!first && bad_q) || beat_bad;
    end
  end

  always @(posedge clk) begin
    if (take && first) begin
      client_q <= field_client[AW_CLIENT_W-1:0];
    end
    if (take && (count_q == 3'd1)) begin
      amount_q <= s_tdata;
    end
  end

  assign ep_next_client = client_q;
  assign ep_next_amount = amount_q;

  // report outcome, one cycle after the last beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_rel_valid <= 1'b0;
      ep_bad_valid <= 1'b0;
    end else begin
      ep_rel_valid <= take && s_tlast && !frame_bad;
      ep_bad_valid <= take && s_tlast && frame_bad;
    end
  end

  always @(posedge clk) begin
    if (take && s_tlast) begin
      ep_rel_client <= client_q;
      ep_bad_client <= first ? field_client[AW_CLIENT_W-1:0] : client_q;
      ep_rel_amount <= amount_q;
    end
  end

endmodule
