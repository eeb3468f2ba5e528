// watchdog hole records; the includer includes aw_defs.vh first
/* verilator lint_off UNUSEDPARAM */
localparam integer N_SLOT = AW_HOLE_PER_CHAN;
localparam integer SLOT_IDX_W = 5;

// slot fields: the low field holds the first missing sequence minus one
// while the hole is open, and its close sequence once it is filled
localparam integer F_VALID = 0;
localparam integer F_OPEN = 1;
localparam integer F_MEMBER = 2;
localparam integer F_NEXT_VALID = 3;
localparam integer F_NEXT = 4;
localparam integer F_LOW = F_NEXT + SLOT_IDX_W;
localparam integer F_HIGH = F_LOW + AW_SEQ_W;
localparam integer F_TIME = F_HIGH + AW_SEQ_W;
localparam integer SLOT_W = F_TIME + AW_TIME_W;
localparam integer ROW_W = N_SLOT * SLOT_W;
localparam [N_SLOT-1:0] SLOT_ONE = {{(N_SLOT - 1) {1'b0}}, 1'b1};

// operations: the hole event codes, an advance, and a merged entry
localparam [2:0] OP_ADV = 3'd0;
localparam [2:0] OP_MERGED = 3'd7;
localparam integer OP_W = 3;

// head chain entries in an update
localparam integer N_ENTRY = 4;
/* verilator lint_on UNUSEDPARAM */
