package aw_kill_tb_pkg;

  localparam bit [1:0] SCOPE_GLOBAL = 2'd0;
  localparam bit [1:0] SCOPE_CLIENT = 2'd1;
  localparam bit [1:0] SCOPE_CHANNEL = 2'd2;
  localparam bit [1:0] SCOPE_INST = 2'd3;
  localparam bit [7:0] CAUSE_APB = 8'd1;
  localparam bit [7:0] CAUSE_PIN0 = 8'd2;
  localparam bit [7:0] CAUSE_PIN1 = 8'd3;
  localparam bit [7:0] CAUSE_LINES = 8'd4;
  localparam bit [7:0] CAUSE_REJECT = 8'd5;
  localparam bit [7:0] CAUSE_RESET = 8'd6;

  // one expected mass-cancel; pin kills have a time window and may name either pin
  class kill_mc;
    bit [1:0] scope;
    bit [15:0] target;
    bit [7:0] causes[$];
    longint unsigned time_min;
    longint unsigned time_max;

    function new(bit [1:0] scope, bit [15:0] target, bit [7:0] cause, longint unsigned time_min,
                 longint unsigned time_max);
      this.scope  = scope;
      this.target = target;
      causes.push_back(cause);
      this.time_min = time_min;
      this.time_max = time_max;
    endfunction

    function bit fits(bit [1:0] scope, bit [15:0] target, bit [7:0] cause, longint unsigned stamp);
      if ((scope != this.scope) || (target != this.target)) return 0;
      if ((stamp < time_min) || (stamp > time_max)) return 0;
      foreach (causes[index]) if (causes[index] == cause) return 1;
      return 0;
    endfunction

    function string show();
      return $sformatf("scope %0d target %0d cause %p time [%0d,%0d]", scope, target, causes,
                       time_min, time_max);
    endfunction

    // a kill event names the cause, scope and target, without the time
    function bit fits_event(bit [31:0] data);
      if ((data[17:16] != scope) || (data[15:0] != target) || (data[23:18] != 0)) return 0;
      foreach (causes[index]) if (causes[index] == data[31:24]) return 1;
      return 0;
    endfunction

    function kill_mc copy();
      kill_mc other;
      other = new(scope, target, causes[0], time_min, time_max);
      other.causes = causes;
      return other;
    endfunction
  endclass

  // expected rearm result
  class kill_result;
    bit ok;
    longint unsigned deadline;
    bit [1:0] scope;
    bit [15:0] target;
    function new(bit ok, longint unsigned deadline, bit [1:0] scope = 0, bit [15:0] target = 0);
      this.ok = ok;
      this.deadline = deadline;
      this.scope = scope;
      this.target = target;
    endfunction
  endclass

  // Reference of the kill state written from the specification: scopes,
  // latching, the rearm pairing rule, and one mass-cancel per new latch.
  class kill_model;
    int n_inst;
    bit global_kill;
    bit [63:0] client;
    bit [31:0] chan;
    bit inst_map[];
    bit first_valid;
    bit [1:0] first_scope;
    bit [15:0] first_target;
    bit first_cause;
    kill_mc mcs[$];
    kill_mc evts[$];
    kill_result results[$];
    int unsigned mc_total;

    function new(int n_inst);
      this.n_inst = n_inst;
      inst_map = new[n_inst];
      reset();
    endfunction

    function void reset();
      global_kill = 0;
      client = '0;
      chan = '0;
      foreach (inst_map[index]) inst_map[index] = 0;
      first_valid = 0;
      mcs.delete();
      evts.delete();
      results.delete();
      mc_total = 0;
    endfunction

    function bit target_valid(bit [1:0] scope, bit [15:0] target);
      case (scope)
        SCOPE_GLOBAL: return 1;
        SCOPE_CLIENT: return target < 64;
        SCOPE_CHANNEL: return target < 32;
        default: return target < n_inst;
      endcase
    endfunction

    function bit latched(bit [1:0] scope, bit [15:0] target);
      if (!target_valid(scope, target)) return 0;
      case (scope)
        SCOPE_GLOBAL: return global_kill;
        SCOPE_CLIENT: return client[target[5:0]];
        SCOPE_CHANNEL: return chan[target[4:0]];
        default: return inst_map[target];
      endcase
    endfunction

    function void put(bit [1:0] scope, bit [15:0] target, bit value);
      if (!target_valid(scope, target)) return;
      case (scope)
        SCOPE_GLOBAL: global_kill = value;
        SCOPE_CLIENT: client[target[5:0]] = value;
        SCOPE_CHANNEL: chan[target[4:0]] = value;
        default: inst_map[target] = value;
      endcase
    endfunction

    // a kill latches; only a new latch asks for a mass-cancel
    function void kill(bit [1:0] scope, bit [15:0] target, bit [7:0] cause, longint unsigned stamp);
      kill_mc mc;
      if (!target_valid(scope, target) || latched(scope, target)) return;
      put(scope, target, 1);
      // a global mass-cancel names no target
      mc = new(scope, (scope == SCOPE_GLOBAL) ? 16'd0 : target, cause, stamp, stamp);
      add_mc(mc);
    endfunction

    // a new latch owes one mass-cancel and one kill event
    function void add_mc(kill_mc mc);
      mcs.push_back(mc);
      evts.push_back(mc.copy());
      mc_total++;
    endfunction

    function int find_event(bit [31:0] data);
      foreach (evts[index]) if (evts[index].fits_event(data)) return index;
      return -1;
    endfunction

    // every apb write; a rearm write pairs with the rearm write just before it
    function void apb_write(bit is_rearm, bit [1:0] scope, bit [15:0] target, bit cause_now,
                            longint unsigned edge_now);
      kill_result result;
      bit ok;
      if (!is_rearm) begin
        first_valid = 0;
        return;
      end
      if (first_valid && (scope == first_scope) && (target == first_target)) begin
        ok = latched(scope, target) && !cause_now && !first_cause;
        if (ok) put(scope, target, 0);
        result = new(ok, edge_now + 64, scope, target);
        results.push_back(result);
        first_valid = 0;
      end else begin
        first_valid  = 1;
        first_scope  = scope;
        first_target = target;
        first_cause  = cause_now;
      end
    endfunction

    function int find_mc(bit [1:0] scope, bit [15:0] target, bit [7:0] cause,
                         longint unsigned stamp);
      foreach (mcs[index]) if (mcs[index].fits(scope, target, cause, stamp)) return index;
      return -1;
    endfunction
  endclass

endpackage
