package aw_inst_tbl_tb_pkg;

  `include "aw_defs.vh"

  localparam logic [1:0] CMD_READ = 2'd1;
  localparam logic [1:0] CMD_CONFIGURE = 2'd2;
  localparam logic [1:0] CMD_REMOVE = 2'd3;

  typedef logic [AW_ENTRY_W-1:0] entry_t;
  typedef logic [AW_N_CHAN*AW_EPOCH_W-1:0] epochs_t;

  typedef struct {
    logic [AW_OP_W-1:0] op;
    logic [AW_CHAN_W-1:0] chan;
    logic [AW_SEQ_W-1:0] seq;
    logic [AW_EPOCH_W-1:0] epoch;
    logic [AW_INST_ID_W-1:0] inst;
    logic [AW_STATUS_W-1:0] status;
    logic [AW_PRICE_W-1:0] bid_px;
    logic [AW_QTY_W-1:0] bid_qty;
    logic [AW_PRICE_W-1:0] ask_px;
    logic [AW_QTY_W-1:0] ask_qty;
    logic last;
  } feed_op_t;

  typedef struct {
    logic [1:0] cmd;
    int unsigned addr;
    logic [AW_CHAN_W-1:0] chan;
    logic [AW_CLASS_W-1:0] cls;
  } apb_cmd_t;

  function automatic string entry_str(entry_t entry);
    return $sformatf(
        "cfg %0d halt %0d qv %0d stale %0d epoch %0d chan %0d class %0d spare %h bid %0d ask %0d lo %0d hi %0d",
        entry[AW_ENT_CONFIGURED],
        entry[AW_ENT_HALTED],
        entry[AW_ENT_QUOTE_VALID],
        entry[AW_ENT_STALE],
        entry[AW_ENT_EPOCH_LSB+:AW_EPOCH_W],
        entry[AW_ENT_CHAN_LSB+:AW_CHAN_W],
        entry[AW_ENT_CLASS_LSB+:AW_CLASS_W],
        entry[AW_ENT_SPARE_LSB+:16],
        entry[AW_ENT_BID_LSB+:32],
        entry[AW_ENT_ASK_LSB+:32],
        entry[AW_ENT_BAND_LO_LSB+:32],
        entry[AW_ENT_BAND_HI_LSB+:32]
    );
  endfunction

  // reference table, applied one op at a time in commit order
  class tbl_model;
    int unsigned n_inst;
    entry_t mem[];
    logic [AW_BAND_W-1:0] band[AW_N_CLASS];

    function new(int unsigned n_inst);
      this.n_inst = n_inst;
      mem = new[n_inst];
      clear();
    endfunction

    function void clear();
      foreach (mem[index]) mem[index] = '0;
    endfunction

    static function logic [AW_EPOCH_W-1:0] chan_epoch(epochs_t epochs, int unsigned chan);
      return epochs[chan*AW_EPOCH_W+:AW_EPOCH_W];
    endfunction

    function bit is_entry_op(logic [AW_OP_W-1:0] op);
      return (op == AW_OP_QUOTE) || (op == AW_OP_STATUS) || (op == AW_OP_SNAPSHOT);
    endfunction

    function bit known(feed_op_t op);
      entry_t entry;
      if (op.inst >= n_inst) return 1'b0;
      entry = mem[op.inst];
      return entry[AW_ENT_CONFIGURED] && (entry[AW_ENT_CHAN_LSB+:AW_CHAN_W] == op.chan);
    endfunction

    // quote fields as the rule defines them
    function void quote(ref entry_t entry, input feed_op_t op, input epochs_t epochs);
      logic [32:0] sum;
      logic [31:0] mid;
      logic [47:0] product;
      logic [31:0] width;
      logic [32:0] high;
      logic [AW_CLASS_W-1:0] cls;
      cls = entry[AW_ENT_CLASS_LSB+:AW_CLASS_W];
      sum = {1'b0, op.bid_px} + {1'b0, op.ask_px};
      mid = sum[32:1];
      product = 48'(mid) * 48'(band[cls]);
      width = product[47:16];
      high = {1'b0, mid} + {1'b0, width};
      entry[AW_ENT_QUOTE_VALID] = (op.bid_px != 0) && (op.ask_px != 0) && (op.bid_qty != 0) &&
          (op.ask_qty != 0) && (op.bid_px < op.ask_px);
      entry[AW_ENT_BID_LSB+:32] = op.bid_px;
      entry[AW_ENT_ASK_LSB+:32] = op.ask_px;
      entry[AW_ENT_BAND_LO_LSB+:32] = (width > mid) ? 32'd0 : mid - width;
      entry[AW_ENT_BAND_HI_LSB+:32] = high[32] ? 32'hffff_ffff : high[31:0];
      entry[AW_ENT_EPOCH_LSB+:AW_EPOCH_W] = op.epoch;
      entry[AW_ENT_STALE] = (op.epoch != chan_epoch(epochs, op.chan));
    endfunction

    // returns 1 when the op is unknown; epochs are those of the write cycle
    function bit apply_feed(feed_op_t op, epochs_t epochs, output bit wrote);
      entry_t entry;
      wrote = 1'b0;
      if (!is_entry_op(op.op)) return 1'b0;
      if (!known(op)) return 1'b1;
      entry = mem[op.inst];
      if ((op.op == AW_OP_QUOTE) || (op.op == AW_OP_SNAPSHOT)) quote(entry, op, epochs);
      // every entry op carries the trading status, and only 1 halts
      entry[AW_ENT_HALTED] = (op.status == AW_STATUS_HALTED);
      mem[op.inst] = entry;
      wrote = 1'b1;
      return 1'b0;
    endfunction

    // a sweep visit marks a configured entry stale when its epoch lags;
    // returns 1 when it set the flag
    function bit sweep(int unsigned inst, epochs_t epochs);
      entry_t entry;
      entry = mem[inst];
      if (!entry[AW_ENT_CONFIGURED]) return 1'b0;
      if (entry[AW_ENT_EPOCH_LSB+:AW_EPOCH_W] == chan_epoch(
              epochs, entry[AW_ENT_CHAN_LSB+:AW_CHAN_W]
          )) begin
        return 1'b0;
      end
      if (entry[AW_ENT_STALE]) return 1'b0;
      entry[AW_ENT_STALE] = 1'b1;
      mem[inst] = entry;
      return 1'b1;
    endfunction

    function entry_t apply_apb(apb_cmd_t cmd, epochs_t epochs);
      entry_t entry;
      entry = mem[cmd.addr];
      case (cmd.cmd)
        CMD_CONFIGURE: begin
          entry = '0;
          entry[AW_ENT_CONFIGURED] = 1'b1;
          entry[AW_ENT_CHAN_LSB+:AW_CHAN_W] = cmd.chan;
          entry[AW_ENT_CLASS_LSB+:AW_CLASS_W] = cmd.cls;
          entry[AW_ENT_EPOCH_LSB+:AW_EPOCH_W] = chan_epoch(epochs, cmd.chan);
          mem[cmd.addr] = entry;
        end
        CMD_REMOVE: begin
          entry = '0;
          mem[cmd.addr] = entry;
        end
        default: ;
      endcase
      return entry;
    endfunction
  endclass

  // prices and quantities with edge values
  class price_gen;
    static function logic [31:0] price();
      case ($urandom_range(
          9
      ))
        0: return 32'd0;
        1: return 32'hffff_ffff;
        2: return 32'hffff_fff0 + 32'($urandom_range(15));
        3: return 32'd1 + 32'($urandom_range(3));
        4, 5: return 32'd100_000 + 32'($urandom_range(1000));
        default: return $urandom();
      endcase
    endfunction

    static function logic [31:0] qty();
      case ($urandom_range(
          7
      ))
        0: return 32'd0;
        1: return 32'hffff_ffff;
        default: return 32'($urandom_range(1, 100_000));
      endcase
    endfunction

    // bid and ask: ordered, locked, crossed or independent
    static function void pair(output logic [31:0] bid, output logic [31:0] ask);
      logic [31:0] first;
      logic [31:0] second;
      first  = price();
      second = price();
      case ($urandom_range(
          7
      ))
        0: begin
          bid = first;
          ask = first;
        end
        1: begin
          bid = (first > second) ? first : second;
          ask = (first > second) ? second : first;
        end
        2, 3: begin
          bid = (first < second) ? first : second;
          ask = (first < second) ? second : first;
        end
        default: begin
          bid = first;
          ask = second;
        end
      endcase
    endfunction
  endclass

endpackage
