// every includer uses only some of these
/* verilator lint_off UNUSEDPARAM */
// block sizes
localparam integer AW_N_CHAN = 32;
localparam integer AW_CHAN_W = 5;
localparam integer AW_N_LINE = 3;
localparam integer AW_LINE_W = 2;
localparam integer AW_N_SESS = 64;
localparam integer AW_SESS_W = 6;
localparam integer AW_N_CLIENT = 64;
localparam integer AW_CLIENT_W = 6;
localparam integer AW_N_CLASS = 8;
localparam integer AW_CLASS_W = 3;
localparam integer AW_N_GAP = 8;
localparam integer AW_GAP_W = 3;
localparam integer AW_N_CNT = 64;
localparam integer AW_CNT_IDX_W = 6;
localparam integer AW_EVT_DEPTH = 1024;
localparam integer AW_EVT_IDX_W = 10;

// line numbers
localparam [1:0] AW_LINE_A = 2'd0;
localparam [1:0] AW_LINE_B = 2'd1;
localparam [1:0] AW_LINE_R = 2'd2;

// common field widths
localparam integer AW_TIME_W = 64;
localparam integer AW_SEQ_W = 64;
localparam integer AW_FSESS_W = 32;
localparam integer AW_EPOCH_W = 4;
localparam integer AW_MCNT_W = 6;
localparam integer AW_INST_ID_W = 16;
localparam integer AW_PRICE_W = 32;
localparam integer AW_QTY_W = 32;
localparam integer AW_NOTIONAL_W = 64;
localparam integer AW_BAND_W = 16;
localparam integer AW_HOLD_GEN_W = 8;
localparam integer AW_STATUS_W = 8;

// stream widths
localparam integer AW_DATA_W = 64;
localparam integer AW_KEEP_W = 8;
localparam integer AW_CELL_BITS = 512;
localparam integer AW_CELL_BYTES = 64;

// reorder window and gap limits
localparam integer AW_WINDOW = 1024;
localparam integer AW_WINDOW_W = 10;
localparam integer AW_GAP_MAX = 4096;
localparam integer AW_HOLE_PER_CHAN = 32;
localparam integer AW_HOLE_OFS_W = 11;
localparam integer AW_JUMP_SUCC = 16;
localparam integer AW_RETRY_MAX = 3;

// ethernet, ipv4 and udp
localparam [15:0] AW_ETYPE_IPV4 = 16'h0800;
localparam [15:0] AW_ETYPE_VLAN = 16'h8100;
localparam [7:0] AW_IP_PROTO_UDP = 8'd17;
localparam integer AW_L2_HDR_BYTES = 14;
localparam integer AW_VLAN_TAG_BYTES = 4;
localparam integer AW_IP_HDR_BYTES = 20;
localparam integer AW_UDP_HDR_BYTES = 8;
localparam integer AW_FRAME_MIN_BYTES = 60;
localparam integer AW_FRAME_MAX_BYTES = 1514;
localparam integer AW_FRAME_MAX_VLAN_BYTES = 1518;

// feed packet header
localparam [7:0] AW_FEED_VERSION = 8'd1;
localparam integer AW_PKT_HDR_BYTES = 16;
localparam integer AW_MSG_BYTES = 32;
localparam integer AW_MSG_BITS = 256;
localparam integer AW_MSG_MAX = 45;
localparam integer AW_PKT_HDR_VER_OFS = 0;
localparam integer AW_PKT_HDR_CHAN_OFS = 1;
localparam integer AW_PKT_HDR_MCNT_OFS = 2;
localparam integer AW_PKT_HDR_SESS_OFS = 4;
localparam integer AW_PKT_HDR_SEQ_OFS = 8;

// feed message types
localparam [7:0] AW_MSG_QUOTE = 8'd1;
localparam [7:0] AW_MSG_STATUS = 8'd2;
localparam [7:0] AW_MSG_SNAPSHOT = 8'd3;
localparam [7:0] AW_MSG_HEARTBEAT = 8'd4;

// feed message fields, bit offsets within the 256-bit message
localparam integer AW_MSG_TYPE_LSB = 0;
localparam integer AW_MSG_LEN_LSB = 8;
localparam integer AW_MSG_INST_LSB = 16;
localparam integer AW_MSG_STATUS_LSB = 32;
localparam integer AW_MSG_BID_PX_LSB = 64;
localparam integer AW_MSG_BID_QTY_LSB = 96;
localparam integer AW_MSG_ASK_PX_LSB = 128;
localparam integer AW_MSG_ASK_QTY_LSB = 160;

// trading status values
localparam [7:0] AW_STATUS_TRADING = 8'd0;
localparam [7:0] AW_STATUS_HALTED = 8'd1;

// update ops to the instrument table and on the commit interface
localparam integer AW_OP_W = 3;
localparam [2:0] AW_OP_NONE = 3'd0;
localparam [2:0] AW_OP_QUOTE = 3'd1;
localparam [2:0] AW_OP_STATUS = 3'd2;
localparam [2:0] AW_OP_SNAPSHOT = 3'd3;
localparam [2:0] AW_OP_HEARTBEAT = 3'd4;

// instrument table entry, 160 bits
localparam integer AW_ENTRY_W = 160;
localparam integer AW_ENT_CONFIGURED = 0;
localparam integer AW_ENT_HALTED = 1;
localparam integer AW_ENT_QUOTE_VALID = 2;
localparam integer AW_ENT_STALE = 3;
localparam integer AW_ENT_EPOCH_LSB = 4;
localparam integer AW_ENT_CHAN_LSB = 8;
localparam integer AW_ENT_CLASS_LSB = 13;
localparam integer AW_ENT_SPARE_LSB = 16;
localparam integer AW_ENT_BID_LSB = 32;
localparam integer AW_ENT_ASK_LSB = 64;
localparam integer AW_ENT_BAND_LO_LSB = 96;
localparam integer AW_ENT_BAND_HI_LSB = 128;

// table sweeper: a visit in every AW_TBL_SWEEP_SHARE cycles at the least. It
// goes ahead of the feed and APB once AW_TBL_SWEEP_DUE cycles pass without
// one, which leaves room for an APB block and an order read after that.
localparam integer AW_TBL_SWEEP_SHARE = 16;
localparam integer AW_TBL_SWEEP_DUE = 9;
localparam integer AW_TBL_SWEEP_AGE_W = 4;

// line receiver drop causes
localparam integer AW_RXERR_W = 4;
localparam [3:0] AW_RXERR_NONE = 4'd0;
localparam [3:0] AW_RXERR_MAC = 4'd1;
localparam [3:0] AW_RXERR_KEEP = 4'd2;
localparam [3:0] AW_RXERR_LENGTH = 4'd3;
localparam [3:0] AW_RXERR_PROTO = 4'd4;
localparam [3:0] AW_RXERR_IP_CSUM = 4'd5;
localparam [3:0] AW_RXERR_UDP_CSUM = 4'd6;
localparam [3:0] AW_RXERR_NO_MAP = 4'd7;
localparam [3:0] AW_RXERR_CHAN = 4'd8;
localparam [3:0] AW_RXERR_HEADER = 4'd9;
localparam [3:0] AW_RXERR_MSG = 4'd10;
localparam [3:0] AW_RXERR_NO_CELL = 4'd11;

// arbiter verdicts
localparam integer AW_VERDICT_W = 3;
localparam [2:0] AW_VERDICT_APPLY = 3'd0;
localparam [2:0] AW_VERDICT_HOLD = 3'd1;
localparam [2:0] AW_VERDICT_DUP = 3'd2;
localparam [2:0] AW_VERDICT_JUMP = 3'd3;
localparam [2:0] AW_VERDICT_SESSION = 3'd4;
localparam [2:0] AW_VERDICT_REC_DROP = 3'd5;
localparam [2:0] AW_VERDICT_FILL = 3'd6;
localparam [2:0] AW_VERDICT_START = 3'd7;

// packet list operations
localparam integer AW_LOP_W = 4;
localparam [3:0] AW_LOP_FREE_PKT = 4'd0;
localparam [3:0] AW_LOP_HOLD = 4'd1;
localparam [3:0] AW_LOP_APPLY = 4'd2;
localparam [3:0] AW_LOP_MOVE_HELD = 4'd3;
localparam [3:0] AW_LOP_FREE_HELD = 4'd4;
localparam [3:0] AW_LOP_FREE_APPLY = 4'd5;
localparam [3:0] AW_LOP_GAP_APPEND = 4'd6;
localparam [3:0] AW_LOP_FREE_GAP = 4'd7;
localparam [3:0] AW_LOP_GAP_OPEN = 4'd8;
localparam [3:0] AW_LOP_GAP_DONE = 4'd9;

// arbiter requests to gap recovery, beside the list operations above
localparam [3:0] AW_LOP_FILL_CAND = 4'd10;
localparam [3:0] AW_LOP_GAP_DECLARE = 4'd11;
localparam [3:0] AW_LOP_RESYNC = 4'd12;

// resync causes, as logged
localparam integer AW_RSY_W = 3;
localparam [2:0] AW_RSY_RETRIES = 3'd1;
localparam [2:0] AW_RSY_GAP_LARGE = 3'd2;
localparam [2:0] AW_RSY_NO_SLOT = 3'd3;
localparam [2:0] AW_RSY_HOLES = 3'd4;
localparam [2:0] AW_RSY_CLAIM = 3'd5;
localparam [2:0] AW_RSY_WATERMARK = 3'd6;
localparam [2:0] AW_RSY_BELOW_E = 3'd7;

// hole events from the sequencer to the watchdog
localparam integer AW_HEV_W = 3;
localparam [2:0] AW_HEV_OPEN = 3'd1;
localparam [2:0] AW_HEV_FILL = 3'd2;
localparam [2:0] AW_HEV_RESYNC = 3'd3;
localparam [2:0] AW_HEV_CLAIM_OPEN = 3'd4;
localparam [2:0] AW_HEV_CLAIM_CLEAR = 3'd5;
localparam [2:0] AW_HEV_PARK_OPEN = 3'd6;
localparam [2:0] AW_HEV_PARK_CLEAR = 3'd7;
// edges from a park clear's landing in the watchdog to its effect, longer
// than any hole event waits in the watchdog's queue
localparam integer AW_WD_PARK_HOLD = 258;

// orders
localparam integer AW_ORD_BEATS = 8;
localparam [7:0] AW_ORD_NEW = 8'd1;
localparam [7:0] AW_ORD_CANCEL = 8'd2;
localparam [7:0] AW_ORD_REPLACE = 8'd3;
localparam [7:0] AW_ORD_LEN = 8'd64;
localparam [7:0] AW_SIDE_BUY = 8'd0;
localparam [7:0] AW_SIDE_SELL = 8'd1;

// messages on m_me and m_ses
localparam integer AW_ME_BEATS = 8;
localparam integer AW_SES_BEATS = 4;
localparam integer AW_ABORT_BEATS = 9;
localparam [7:0] AW_ME_MASS_CANCEL = 8'h10;
localparam [7:0] AW_SES_REJECT = 8'h20;
localparam [7:0] AW_SES_REJECT_LEN = 8'd32;
localparam [63:0] AW_ABORT_WORD = 64'hffff_ffff_ffff_ffff;

// execution reports
localparam integer AW_EXE_BEATS = 4;
localparam [7:0] AW_EXE_REPORT = 8'h30;
localparam [7:0] AW_EXE_LEN = 8'd32;

// reject reasons, lowest value wins
localparam integer AW_REASON_W = 8;
localparam [7:0] AW_RSN_NONE = 8'h00;
localparam [7:0] AW_RSN_MALFORMED = 8'h01;
localparam [7:0] AW_RSN_SESSION = 8'h02;
localparam [7:0] AW_RSN_KILLED = 8'h03;
localparam [7:0] AW_RSN_UNKNOWN = 8'h04;
localparam [7:0] AW_RSN_HALTED = 8'h05;
localparam [7:0] AW_RSN_QUOTE = 8'h06;
localparam [7:0] AW_RSN_EPOCH = 8'h07;
localparam [7:0] AW_RSN_STALE = 8'h08;
localparam [7:0] AW_RSN_COLLAR = 8'h09;
localparam [7:0] AW_RSN_MAX_QTY = 8'h0a;
localparam [7:0] AW_RSN_RATE = 8'h0b;
localparam [7:0] AW_RSN_EXPOSURE = 8'h0c;
localparam integer AW_N_REASON = 12;

// kill scopes and causes
localparam integer AW_SCOPE_W = 2;
localparam [1:0] AW_SCOPE_GLOBAL = 2'd0;
localparam [1:0] AW_SCOPE_CLIENT = 2'd1;
localparam [1:0] AW_SCOPE_CHANNEL = 2'd2;
localparam [1:0] AW_SCOPE_INST = 2'd3;
localparam integer AW_KILL_TARGET_W = 16;
localparam integer AW_CAUSE_W = 8;
localparam [7:0] AW_CAUSE_APB = 8'd1;
localparam [7:0] AW_CAUSE_PIN0 = 8'd2;
localparam [7:0] AW_CAUSE_PIN1 = 8'd3;
localparam [7:0] AW_CAUSE_LINES_DOWN = 8'd4;
localparam [7:0] AW_CAUSE_REJECT_RATE = 8'd5;
localparam [7:0] AW_CAUSE_RESET = 8'd6;

// order pipeline timing, in cycles after the edge that takes the last beat
localparam integer AW_RP_SAMPLE_EDGE = 4;
localparam integer AW_RP_KILL_EDGE = 12;
localparam integer AW_RP_LATENCY = 16;
localparam integer AW_ORD_SPACING = 8;

// receiver timing, in cycles after the edge that takes the last beat
localparam integer AW_RX_DESC_LATENCY = 6;

// timer defaults in nanoseconds
localparam [31:0] AW_LINE_TIMEOUT_NS = 32'd1_000_000;
localparam [31:0] AW_GAP_TIMER_NS = 32'd20_000;
localparam [31:0] AW_RETRY_TIMER_NS = 32'd250_000;
localparam [31:0] AW_STALE_MIN_NS = 32'd1_000;

// event codes
localparam integer AW_EVT_CODE_W = 8;
localparam [7:0] AW_EVT_KILL = 8'h01;
localparam [7:0] AW_EVT_REARM = 8'h02;
localparam [7:0] AW_EVT_REARM_REFUSED = 8'h03;
localparam [7:0] AW_EVT_RESYNC = 8'h04;
localparam [7:0] AW_EVT_LINE_DOWN = 8'h05;
localparam [7:0] AW_EVT_LINE_UP = 8'h06;
localparam [7:0] AW_EVT_GAP_DECLARED = 8'h07;
localparam [7:0] AW_EVT_GAP_CLOSED = 8'h08;
localparam [7:0] AW_EVT_EXE_REFUSED = 8'h09;
localparam [7:0] AW_EVT_MASS_CANCEL = 8'h0a;
localparam [7:0] AW_EVT_WD_OVERFLOW = 8'h0b;
localparam integer AW_EVT_DATA_W = 32;

// event ports into the control unit, in the order of their codes
localparam integer AW_N_EVT_PORT = 9;
localparam integer AW_EVP_KILL = 0;
localparam integer AW_EVP_REARM = 1;
localparam integer AW_EVP_REARM_REFUSED = 2;
localparam integer AW_EVP_RESYNC = 3;
localparam integer AW_EVP_LINE = 4;
localparam integer AW_EVP_GAP = 5;
localparam integer AW_EVP_EXE = 6;
localparam integer AW_EVP_MASS_CANCEL = 7;
localparam integer AW_EVP_WD = 8;

// reject reasons of execution reports
localparam [7:0] AW_EXE_RSN_MALFORMED = 8'd1;
localparam [7:0] AW_EXE_RSN_NEGATIVE = 8'd2;

// execution report apply latency, and the credit and rate time bases
localparam integer AW_EXE_APPLY_EDGE = 6;
localparam integer AW_RATE_TICK_SHIFT = 10;
localparam integer AW_REJ_TICK_SHIFT = 20;
localparam integer AW_TICK_DELTA_MAX = 65535;
localparam integer AW_REJ_LEVEL_MAX = 65536;

// gap recovery
localparam integer AW_GAP_CNT_W = 13;
localparam integer AW_GAP_RETRY_W = 2;
localparam integer AW_EPOCH_ADV_MAX = 15;
localparam integer AW_EPOCH_OWED_MAX = 14;
localparam integer AW_EPOCH_CNT_W = 4;
localparam integer AW_GAP_WM_SETTLE = 16;
localparam integer AW_GAP_WM_SETTLE_W = 5;
localparam integer AW_GAP_HOLE_DEPTH = 4;
localparam integer AW_GAP_OUT_DEPTH = 4;

// internal operations of gap recovery, run in place of an arbiter operation
localparam integer AW_GAP_INT_W = 2;
localparam [1:0] AW_GAP_INT_RETRY = 2'd0;
localparam [1:0] AW_GAP_INT_RSY_RETRIES = 2'd1;
localparam [1:0] AW_GAP_INT_RSY_WATERMARK = 2'd2;

// retransmission request frame
localparam integer AW_RTX_BEATS = 8;
localparam [7:0] AW_RTX_LAST_KEEP = 8'h0f;
localparam [7:0] AW_RTX_IP_VER_IHL = 8'h45;
localparam [15:0] AW_RTX_IP_TOTAL_LEN = 16'd44;
localparam [15:0] AW_RTX_IP_FLAGS_DF = 16'h4000;
localparam [7:0] AW_RTX_IP_TTL = 8'd64;
localparam [15:0] AW_RTX_UDP_LEN = 16'd24;
localparam integer AW_RTX_COUNT_W = 16;

/* verilator lint_on UNUSEDPARAM */

// feed arbiter
/* verilator lint_off UNUSEDPARAM */
localparam integer AW_HOLE_IDX_W = 5;
localparam integer AW_GAP_COUNT_W = 13;
localparam [12:0] AW_GAP_COUNT_OVER = 13'd4097;
localparam [31:0] AW_DECLARE_SLACK_NS = 32'd1_000;
localparam [31:0] AW_SCAN_MARGIN_NS = 32'd40;
localparam integer AW_CLAIM_CNT_W = 4;
localparam integer AW_CLAIM_RUN_W = 12;
localparam integer AW_CLAIM_RUN_MAX = 3072;
localparam integer AW_CLAIM_DEPTH_W = 12;
localparam integer AW_CLAIM_SLOTS = 4;
localparam integer AW_ARB_IN_DEPTH = 8;
localparam integer AW_PARK_DEPTH = 1024;
localparam integer AW_PARK_COUNT_W = 11;
localparam integer AW_DECL_PEND_W = 6;
/* verilator lint_on UNUSEDPARAM */
