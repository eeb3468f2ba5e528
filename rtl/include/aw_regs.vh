// every includer uses only some of these
/* verilator lint_off UNUSEDPARAM */
// included inside a module body after aw_defs.vh, so it has no guard

// identification
localparam [15:0] AW_REG_ID = 16'h0000;
localparam [15:0] AW_REG_VERSION = 16'h0004;
localparam [15:0] AW_REG_STATUS = 16'h0008;
localparam [15:0] AW_REG_PARAMS = 16'h000c;
localparam [31:0] AW_ID_VALUE = 32'h4157_5054;
localparam [31:0] AW_VERSION_VALUE = 32'h0001_0000;

// status fields
localparam integer AW_STATUS_INIT_DONE = 0;
localparam integer AW_STATUS_KILL_GLOBAL = 1;
localparam integer AW_STATUS_WATERMARK = 2;
localparam integer AW_STATUS_LINE_UP_LSB = 4;

// params fields
localparam integer AW_PARAMS_INST_LOG2_LSB = 0;
localparam integer AW_PARAMS_CELLS_LOG2_LSB = 8;

// interrupt
localparam [15:0] AW_REG_IRQ_STATUS = 16'h0010;
localparam [15:0] AW_REG_IRQ_ENABLE = 16'h0014;
localparam integer AW_N_IRQ = 3;
localparam integer AW_IRQ_KILL = 0;
localparam integer AW_IRQ_RESYNC = 1;
localparam integer AW_IRQ_LINE_DOWN = 2;

// timers and buffer
localparam [15:0] AW_REG_LINE_TIMEOUT = 16'h0020;
localparam [15:0] AW_REG_GAP_TIMER = 16'h0024;
localparam [15:0] AW_REG_RETRY_TIMER = 16'h0028;
localparam [15:0] AW_REG_BUF_USED = 16'h002c;

// kill and rearm
localparam [15:0] AW_REG_KILL_CMD = 16'h0040;
localparam [15:0] AW_REG_REARM = 16'h0044;
localparam [15:0] AW_REG_PIN0_MAP = 16'h0048;
localparam [15:0] AW_REG_PIN1_MAP = 16'h004c;
localparam [15:0] AW_REG_KILL_GLOBAL = 16'h0050;
localparam [15:0] AW_REG_KILL_CLIENT_LO = 16'h0054;
localparam [15:0] AW_REG_KILL_CLIENT_HI = 16'h0058;
localparam [15:0] AW_REG_KILL_CHAN = 16'h005c;
localparam [15:0] AW_REG_KILL_INST_SEL = 16'h0060;
localparam [15:0] AW_REG_KILL_INST = 16'h0064;
localparam [15:0] AW_REG_REARM_STATUS = 16'h0068;

// kill command and pin map fields
localparam integer AW_KILL_TARGET_LSB = 0;
localparam integer AW_KILL_SCOPE_LSB = 16;
localparam integer AW_REARM_STATUS_REFUSED = 0;
localparam integer AW_REARM_STATUS_OK = 1;

// indirect instrument table access
localparam [15:0] AW_REG_INST_ADDR = 16'h0080;
localparam [15:0] AW_REG_INST_DATA0 = 16'h0084;
localparam [15:0] AW_REG_INST_DATA4 = 16'h0094;
localparam [15:0] AW_REG_INST_CFG = 16'h0098;
localparam [15:0] AW_REG_INST_CMD = 16'h009c;
localparam integer AW_INST_DATA_WORDS = 5;
localparam integer AW_INST_CFG_CHAN_LSB = 0;
localparam integer AW_INST_CFG_CLASS_LSB = 8;
localparam [1:0] AW_TBL_CMD_READ = 2'd1;
localparam [1:0] AW_TBL_CMD_CONFIGURE = 2'd2;
localparam [1:0] AW_TBL_CMD_REMOVE = 2'd3;

// counters
localparam [15:0] AW_REG_COUNTER_BASE = 16'h0100;
localparam [15:0] AW_REG_COUNTER_CLEAR = 16'h0200;

// class parameters, 16 bytes per class
localparam [15:0] AW_REG_CLASS_BASE = 16'h0400;
localparam integer AW_CLASS_STRIDE = 16;
localparam [3:0] AW_CLASS_BAND_OFS = 4'h0;
localparam [3:0] AW_CLASS_MAX_QTY_OFS = 4'h4;
localparam [3:0] AW_CLASS_THRESH_OFS = 4'h8;
localparam [31:0] AW_CLASS_THRESH_RESET = 32'd1_000_000;

// session map
localparam [15:0] AW_REG_SESS_MAP_BASE = 16'h0800;
localparam integer AW_SESS_MAP_CLIENT_LSB = 0;
localparam integer AW_SESS_MAP_ENABLE = 31;

// line channel maps, 0x100 bytes per line and 8 bytes per channel
localparam [15:0] AW_REG_LINE_MAP_BASE = 16'h1000;
localparam integer AW_LINE_MAP_STRIDE = 256;
localparam integer AW_CHAN_MAP_STRIDE = 8;
localparam [2:0] AW_MAP_GROUP_OFS = 3'h0;
localparam [2:0] AW_MAP_PORT_OFS = 3'h4;
localparam integer AW_MAP_PORT_LSB = 0;
localparam integer AW_MAP_PORT_ENABLE = 31;

// counter index table
localparam [5:0] AW_CNT_RX_FRAMES_A = 6'd0;
localparam [5:0] AW_CNT_RX_FRAMES_B = 6'd1;
localparam [5:0] AW_CNT_RX_FRAMES_R = 6'd2;
// receiver drops summed over lines, index = AW_CNT_RX_DROP_BASE + cause (causes 1..11)
localparam [5:0] AW_CNT_RX_DROP_BASE = 6'd2;
localparam [5:0] AW_CNT_RX_DROP_MAC = 6'd3;
localparam [5:0] AW_CNT_RX_DROP_NO_CELL = 6'd13;
localparam [5:0] AW_CNT_TBL_APPLIED = 6'd14;
localparam [5:0] AW_CNT_TBL_UNKNOWN = 6'd15;
localparam [5:0] AW_CNT_TBL_HEARTBEAT = 6'd16;
localparam [5:0] AW_CNT_TBL_PACKETS = 6'd17;
localparam [5:0] AW_CNT_ORD_ACCEPTED = 6'd18;
localparam [5:0] AW_CNT_ORD_REJECTED = 6'd19;
// rejects by reason, index = AW_CNT_RSN_BASE + reason (reasons 1..12)
localparam [5:0] AW_CNT_RSN_BASE = 6'd19;
localparam [5:0] AW_CNT_RSN_MALFORMED = 6'd20;
localparam [5:0] AW_CNT_RSN_EXPOSURE = 6'd31;
// sequencer verdicts, index = AW_CNT_VERDICT_BASE + 8 * line + verdict
localparam [5:0] AW_CNT_VERDICT_BASE = 6'd32;
localparam [5:0] AW_CNT_KILLS = 6'd56;
localparam [5:0] AW_CNT_REARM_OK = 6'd57;
localparam [5:0] AW_CNT_REARM_REFUSED = 6'd58;
localparam [5:0] AW_CNT_RESYNCS = 6'd59;
localparam [5:0] AW_CNT_LINE_DOWN = 6'd60;
// not counted in this build, read 0
localparam [5:0] AW_CNT_EXE_REFUSED = 6'd61;
localparam [5:0] AW_CNT_RTX_REQUESTS = 6'd62;
localparam [5:0] AW_CNT_EVENT_LOST = 6'd63;
/* verilator lint_on UNUSEDPARAM */
