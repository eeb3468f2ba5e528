interface line_rx_if (
    input logic clk
);
  localparam int CELL_W = 6;

  logic rst_n;
  logic sys_ready;
  logic [63:0] ptp_time;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic [0:0] tuser;
  logic tvalid;
  logic tready;
  logic [1023:0] map_group;
  logic [511:0] map_port;
  logic [31:0] map_en;
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  logic free_take;
  logic cw_valid;
  logic [CELL_W-1:0] cw_cell;
  logic [511:0] cw_data;
  logic cw_link;
  logic [CELL_W-1:0] cw_prev;
  logic desc_valid;
  logic [4:0] desc_chan;
  logic [31:0] desc_sess;
  logic [63:0] desc_seq;
  logic [5:0] desc_mcnt;
  logic [CELL_W-1:0] desc_first;
  logic [CELL_W-1:0] desc_last;
  logic [63:0] desc_time;
  logic drop_valid;
  logic [3:0] drop_cause;
  logic drop_free;
  logic [CELL_W-1:0] drop_first;
  logic [CELL_W-1:0] drop_last;
  logic frame;
endinterface
