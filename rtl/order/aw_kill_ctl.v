module aw_kill_ctl #(
    parameter integer N_INST = 16384
) (
    input wire clk,
    input wire rst_n,
    input wire sys_ready,
    output wire kc_init_done,
    input wire [63:0] ptp_time,
    input wire [1:0] kill_pin,
    input wire [3:0] cfg_pin_scope,
    input wire [31:0] cfg_pin_target,
    input wire [2:0] seq_line_up,
    input wire ctl_kill_valid,
    input wire [1:0] ctl_kill_scope,
    input wire [15:0] ctl_kill_target,
    input wire ctl_rearm_valid,
    input wire [1:0] ctl_rearm_scope,
    input wire [15:0] ctl_rearm_target,
    input wire ctl_apb_write,
    input wire ctl_kq_req,
    input wire [$clog2(N_INST)-1:0] ctl_kq_inst,
    output wire kc_kq_valid,
    output wire kc_kq_hit,
    output wire kc_kill_global,
    output wire [63:0] kc_kill_client,
    output wire [31:0] kc_kill_chan,
    input wire rp_kc_rd_valid,
    input wire [$clog2(N_INST)-1:0] rp_kc_rd_inst,
    output wire kc_rp_inst_kill,
    output wire kc_mc_valid,
    input wire rp_mc_ready,
    output wire [1:0] kc_mc_scope,
    output wire [15:0] kc_mc_target,
    output wire [7:0] kc_mc_cause,
    output wire [63:0] kc_mc_time,
    output wire kc_kill_evt,
    output wire kc_rearm_ok,
    output wire kc_rearm_refused,
    output reg kc_kill_room
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);

  // instrument map words of 64 kill bits
  localparam integer MAP_BIT_W = 6;
  localparam integer MAP_WORD_W = 64;
  localparam integer MAP_DEPTH = N_INST / MAP_WORD_W;
  localparam integer MAP_ADDR_W = INST_W - MAP_BIT_W;
  localparam integer MAP_LAST = MAP_DEPTH - 1;

  // map op queue
  localparam integer Q_DEPTH = 4;
  localparam integer Q_IDX_W = 2;
  localparam integer Q_CNT_W = 3;
  localparam integer Q_SAFE = 1;
  localparam OP_KILL = 1'b0;
  localparam OP_REARM = 1'b1;

  // mass-cancel request fifo, sized so that its ring is a power of two
  localparam integer MC_DEPTH = 17;
  localparam integer MC_CNT_W = 5;
  localparam integer MC_W = AW_SCOPE_W + AW_KILL_TARGET_W + AW_CAUSE_W + AW_TIME_W;
  localparam integer MC_SAFE = MC_DEPTH - 2;
  localparam integer MC_ROOM = MC_DEPTH - 4;
  localparam integer MC_PIN_ROOM = MC_SAFE - 1;

  // rmw states
  localparam [1:0] RMW_IDLE = 2'd0;
  localparam [1:0] RMW_DATA = 2'd1;
  localparam [1:0] RMW_WRITE = 2'd2;

  integer i;

  // pins
  wire [1:0] pin_level;
  reg [1:0] pin_done_q;
  reg [1:0] pin_pend_q;
  reg [AW_SCOPE_W-1:0] pin_scope_q[0:1];
  reg [AW_KILL_TARGET_W-1:0] pin_target_q[0:1];
  wire [AW_SCOPE_W-1:0] pin_scope[0:1];
  wire [AW_KILL_TARGET_W-1:0] pin_target[0:1];
  wire [1:0] pin_map_change;
  wire [1:0] pin_arm;
  wire [1:0] pin_req;
  wire [1:0] pin_take;
  wire pin_slot;

  // init and reset kill
  reg init_busy_q;
  reg init_done_q;
  reg [MAP_ADDR_W-1:0] init_addr_q;
  reg ready_seen_q;
  wire reset_kill;
  wire apb_kill;
  wire apb_rearm;

  // kill state
  reg global_q;
  reg [AW_N_CLIENT-1:0] client_q;
  reg [AW_N_CHAN-1:0] chan_q;

  // intake op
  reg kill_valid;
  reg [AW_SCOPE_W-1:0] kill_scope;
  reg [AW_KILL_TARGET_W-1:0] kill_target;
  reg [AW_CAUSE_W-1:0] kill_cause;
  wire target_client_ok;
  wire target_chan_ok;
  wire target_inst_ok;
  reg scalar_new;
  wire kill_inst_push;

  // rearm pairing
  reg rearm_first_q;
  reg [AW_SCOPE_W-1:0] rearm_scope_q;
  reg [AW_KILL_TARGET_W-1:0] rearm_target_q;
  reg rearm_cause_q;
  wire rearm_cause_now;
  wire rearm_pair;
  wire rearm_absent;
  wire rearm_client_ok;
  wire rearm_chan_ok;
  wire rearm_inst_ok;
  reg rearm_latched;
  wire rearm_scalar;
  wire rearm_inst_push;
  wire scalar_ok;
  wire scalar_refused;

  // map op queue
  reg [Q_DEPTH-1:0] q_valid_q;
  reg [Q_DEPTH-1:0] q_kind_q;
  reg [INST_W-1:0] q_inst_q[0:Q_DEPTH-1];
  reg [AW_CAUSE_W-1:0] q_cause_q[0:Q_DEPTH-1];
  reg [AW_TIME_W-1:0] q_time_q[0:Q_DEPTH-1];
  reg [Q_CNT_W-1:0] q_count_q;
  wire q_push;
  wire q_push_kind;
  wire [INST_W-1:0] q_push_inst;
  wire q_pop;
  wire [Q_IDX_W-1:0] q_push_index;

  // map ram
  reg map_rd_en;
  reg [MAP_ADDR_W-1:0] map_rd_addr;
  wire [MAP_WORD_W-1:0] map_rd_data;
  reg map_wr_en;
  reg [MAP_ADDR_W-1:0] map_wr_addr;
  reg [MAP_WORD_W-1:0] map_wr_data;

  // read port users
  wire rmw_issue;
  wire kq_issue;
  reg rd_rp_q;
  reg rd_kq_q;
  reg [INST_W-1:0] rd_inst_q;
  reg kq_pend_q;
  reg [INST_W-1:0] kq_inst_q;
  reg [MAP_WORD_W-1:0] rd_word_s1;
  reg rd_rp_s2;
  reg rd_kq_s2;
  reg [INST_W-1:0] rd_inst_s2;
  reg [MAP_WORD_W-1:0] rd_word_s2;
  reg rd_bit_s2;
  reg rp_inst_kill_q;
  reg kq_valid_q;
  reg kq_hit_q;

  // last write, seen by reads sampled at the write edge, forwarded at the
  // edge after
  reg lw_valid_q;
  reg [MAP_ADDR_W-1:0] lw_addr_q;
  reg [MAP_WORD_W-1:0] lw_data_q;

  // read-modify-write of the queue head
  reg [1:0] rmw_state_q;
  reg [MAP_WORD_W-1:0] rmw_word_q;
  wire rmw_old;
  wire rmw_write;
  wire [MAP_WORD_W-1:0] rmw_mask;

  // instrument results
  reg hold_valid_q;
  reg [MC_W-1:0] hold_data_q;
  reg rr_valid_q;
  reg rr_ok_q;
  wire hold_emit;
  wire rr_emit;

  // mass-cancel fifo
  wire mc_in_valid;
  wire [AW_KILL_TARGET_W-1:0] mc_target;
  wire mc_in_ready;
  wire [MC_W-1:0] mc_in_data;
  wire [MC_W-1:0] mc_out_data;
  wire [MC_CNT_W-1:0] mc_count;
  reg mc_pin_room_q;

  // event pulses
  reg kill_evt_q;
  reg rearm_ok_q;
  reg rearm_refused_q;

  // pin synchronizer
  aw_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_pin_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (kill_pin),
      .q    (pin_level)
  );

  // pin maps
  assign pin_scope[0] = cfg_pin_scope[0+:AW_SCOPE_W];
  assign pin_scope[1] = cfg_pin_scope[AW_SCOPE_W+:AW_SCOPE_W];
  assign pin_target[0] = cfg_pin_target[0+:AW_KILL_TARGET_W];
  assign pin_target[1] = cfg_pin_target[AW_KILL_TARGET_W+:AW_KILL_TARGET_W];
  assign pin_map_change[0] = (pin_scope[0] != pin_scope_q[0]) || (pin_target[0] != pin_target_q[0]);
  assign pin_map_change[1] = (pin_scope[1] != pin_scope_q[1]) || (pin_target[1] != pin_target_q[1]);

  // init pass and the reset kill
  assign reset_kill = sys_ready && !ready_seen_q;
  assign apb_kill = ctl_kill_valid && ready_seen_q;
  assign apb_rearm = ctl_rearm_valid && ready_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q  <= 1'b1;
      init_done_q  <= 1'b0;
      init_addr_q  <= {MAP_ADDR_W{1'b0}};
      ready_seen_q <= 1'b0;
    end else begin
      if (init_busy_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (init_addr_q == MAP_LAST[MAP_ADDR_W-1:0]) begin
          init_busy_q <= 1'b0;
          init_done_q <= 1'b1;
        end
      end
      if (sys_ready) begin
        ready_seen_q <= 1'b1;
      end
    end
  end

  // pins wait for a free intake cycle. They are also held off while the map
  // queue or the mass-cancel fifo is nearly full, because an APB command must
  // always find room in the cycle it arrives.
  assign pin_slot = ready_seen_q && !reset_kill && !apb_kill && !apb_rearm && !hold_valid_q &&
      (q_count_q <= Q_SAFE[Q_CNT_W-1:0]) && mc_pin_room_q;
  assign pin_arm = pin_level & (~pin_done_q | pin_map_change) & ~pin_pend_q;
  assign pin_req = pin_pend_q;
  assign pin_take[0] = pin_req[0] && pin_slot;
  assign pin_take[1] = pin_req[1] && pin_slot && !pin_req[0];

  // an asserted pin arms a request with the map of that cycle, once per
  // assertion and again whenever its map changes. The request stays pending
  // until an intake cycle takes it, so a short pulse is never lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_done_q <= 2'b00;
      pin_pend_q <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        pin_scope_q[i]  <= AW_SCOPE_GLOBAL;
        pin_target_q[i] <= {AW_KILL_TARGET_W{1'b0}};
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (pin_arm[i]) begin
          pin_done_q[i]   <= 1'b1;
          pin_pend_q[i]   <= 1'b1;
          pin_scope_q[i]  <= pin_scope[i];
          pin_target_q[i] <= pin_target[i];
        end else begin
          if (!pin_level[i]) begin
            pin_done_q[i] <= 1'b0;
          end
          if (pin_take[i]) begin
            pin_pend_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // intake select
  always @(*) begin
    kill_valid  = 1'b1;
    kill_scope  = AW_SCOPE_GLOBAL;
    kill_target = {AW_KILL_TARGET_W{1'b0}};
    kill_cause  = AW_CAUSE_RESET;
    if (reset_kill) begin
      kill_cause = AW_CAUSE_RESET;
    end else if (apb_kill) begin
      kill_scope  = ctl_kill_scope;
      kill_target = ctl_kill_target;
      kill_cause  = AW_CAUSE_APB;
    end else if (pin_take[0]) begin
      kill_scope  = pin_scope_q[0];
      kill_target = pin_target_q[0];
      kill_cause  = AW_CAUSE_PIN0;
    end else if (pin_take[1]) begin
      kill_scope  = pin_scope_q[1];
      kill_target = pin_target_q[1];
      kill_cause  = AW_CAUSE_PIN1;
    end else begin
      kill_valid = 1'b0;
    end
  end

  assign target_client_ok = (kill_target[AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0);
  assign target_chan_ok   = (kill_target[AW_KILL_TARGET_W-1:AW_CHAN_W] == 0);
  assign target_inst_ok   = (kill_target[AW_KILL_TARGET_W-1:INST_W] == 0);

  always @(*) begin
    scalar_new = 1'b0;
    if (kill_valid) begin
      case (kill_scope)
        AW_SCOPE_GLOBAL: scalar_new = !global_q;
        AW_SCOPE_CLIENT: scalar_new = target_client_ok && !client_q[kill_target[AW_CLIENT_W-1:0]];
        AW_SCOPE_CHANNEL: scalar_new = target_chan_ok && !chan_q[kill_target[AW_CHAN_W-1:0]];
        default: scalar_new = 1'b0;
      endcase
    end
  end

  assign kill_inst_push = kill_valid && (kill_scope == AW_SCOPE_INST) && target_inst_ok;

  // rearm pairing and cause check
  assign rearm_cause_now =
      (pin_level[0] && (pin_scope[0] == ctl_rearm_scope) &&
       ((ctl_rearm_scope == AW_SCOPE_GLOBAL) || (pin_target[0] == ctl_rearm_target))) ||
      (pin_level[1] && (pin_scope[1] == ctl_rearm_scope) &&
       ((ctl_rearm_scope == AW_SCOPE_GLOBAL) || (pin_target[1] == ctl_rearm_target)));
  assign rearm_pair = apb_rearm && rearm_first_q && (ctl_rearm_scope == rearm_scope_q) &&
      (ctl_rearm_target == rearm_target_q);
  assign rearm_absent = !rearm_cause_now && !rearm_cause_q;
  assign rearm_client_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:AW_CLIENT_W] == 0);
  assign rearm_chan_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:AW_CHAN_W] == 0);
  assign rearm_inst_ok = (ctl_rearm_target[AW_KILL_TARGET_W-1:INST_W] == 0);

  always @(*) begin
    case (ctl_rearm_scope)
      AW_SCOPE_GLOBAL: rearm_latched = global_q;
      AW_SCOPE_CLIENT:
      rearm_latched = rearm_client_ok && client_q[ctl_rearm_target[AW_CLIENT_W-1:0]];
      AW_SCOPE_CHANNEL: rearm_latched = rearm_chan_ok && chan_q[ctl_rearm_target[AW_CHAN_W-1:0]];
      default: rearm_latched = 1'b0;
    endcase
  end

  // an instrument rearm is judged by its map read, so its result comes later.
  assign rearm_scalar = rearm_pair && (ctl_rearm_scope != AW_SCOPE_INST);
  assign rearm_inst_push = rearm_pair && (ctl_rearm_scope == AW_SCOPE_INST) && rearm_absent &&
      rearm_inst_ok;
  assign scalar_ok = rearm_scalar && rearm_absent && rearm_latched;
  assign scalar_refused = rearm_pair && !scalar_ok && !rearm_inst_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_first_q  <= 1'b0;
      rearm_scope_q  <= AW_SCOPE_GLOBAL;
      rearm_target_q <= {AW_KILL_TARGET_W{1'b0}};
      rearm_cause_q  <= 1'b0;
    end else if (apb_rearm) begin
      rearm_first_q <= !rearm_pair;
      if (!rearm_pair) begin
        rearm_scope_q  <= ctl_rearm_scope;
        rearm_target_q <= ctl_rearm_target;
        rearm_cause_q  <= rearm_cause_now;
      end
    end else if (ctl_apb_write) begin
      rearm_first_q <= 1'b0;
    end
  end

  // scalar kill state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_q <= 1'b0;
      client_q <= {AW_N_CLIENT{1'b0}};
      chan_q   <= {AW_N_CHAN{1'b0}};
    end else begin
      if (kill_valid) begin
        case (kill_scope)
          AW_SCOPE_GLOBAL: global_q <= 1'b1;
          AW_SCOPE_CLIENT: begin
            if (target_client_ok) begin
              client_q[kill_target[AW_CLIENT_W-1:0]] <= 1'b1;
            end
          end
          AW_SCOPE_CHANNEL: begin
            if (target_chan_ok) begin
              chan_q[kill_target[AW_CHAN_W-1:0]] <= 1'b1;
            end
          end
          default: ;
        endcase
      end else if (scalar_ok) begin
        case (ctl_rearm_scope)
          AW_SCOPE_GLOBAL: global_q <= 1'b0;
          AW_SCOPE_CLIENT: client_q[ctl_rearm_target[AW_CLIENT_W-1:0]] <= 1'b0;
          AW_SCOPE_CHANNEL: chan_q[ctl_rearm_target[AW_CHAN_W-1:0]] <= 1'b0;
          default: ;
        endcase
      end
    end
  end

  // map op queue, oldest at index 0
  assign q_push = kill_inst_push || rearm_inst_push;
  assign q_push_kind = rearm_inst_push ? OP_REARM : OP_KILL;
  assign q_push_inst = rearm_inst_push ? ctl_rearm_target[INST_W-1:0] : kill_target[INST_W-1:0];
  assign q_pop = (rmw_state_q == RMW_WRITE);
  assign q_push_index = q_pop ? q_count_q[Q_IDX_W-1:0] - 1'b1 : q_count_q[Q_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_q <= {Q_DEPTH{1'b0}};
      q_count_q <= {Q_CNT_W{1'b0}};
    end else begin
      if (q_pop) begin
        q_valid_q <= {1'b0, q_valid_q[Q_DEPTH-1:1]};
      end
      if (q_push) begin
        q_valid_q[q_push_index] <= 1'b1;
      end
      if (q_push && !q_pop) begin
        q_count_q <= q_count_q + 1'b1;
      end else if (q_pop && !q_push) begin
        q_count_q <= q_count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (q_pop) begin
      for (i = 0; i < Q_DEPTH - 1; i = i + 1) begin
        q_kind_q[i]  <= q_kind_q[i+1];
        q_inst_q[i]  <= q_inst_q[i+1];
        q_cause_q[i] <= q_cause_q[i+1];
        q_time_q[i]  <= q_time_q[i+1];
      end
    end
    if (q_push) begin
      q_kind_q[q_push_index]  <= q_push_kind;
      q_inst_q[q_push_index]  <= q_push_inst;
      q_cause_q[q_push_index] <= kill_cause;
      q_time_q[q_push_index]  <= ptp_time;
    end
  end

  // the risk pipe owns the read port in its sample cycle, then the queue
  // head, then an APB query.
  assign rmw_issue = (rmw_state_q == RMW_IDLE) && q_valid_q[0] && !hold_valid_q && !rr_valid_q &&
      !rp_kc_rd_valid;
  assign kq_issue = kq_pend_q && !rp_kc_rd_valid && !rmw_issue;

  always @(*) begin
    map_rd_en   = rp_kc_rd_valid || rmw_issue || kq_issue;
    map_rd_addr = kq_inst_q[INST_W-1:MAP_BIT_W];
    if (rp_kc_rd_valid) begin
      map_rd_addr = rp_kc_rd_inst[INST_W-1:MAP_BIT_W];
    end else if (rmw_issue) begin
      map_rd_addr = q_inst_q[0][INST_W-1:MAP_BIT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rp_q   <= 1'b0;
      rd_kq_q   <= 1'b0;
      kq_pend_q <= 1'b0;
    end else begin
      rd_rp_q <= rp_kc_rd_valid;
      rd_kq_q <= kq_issue;
      if (ctl_kq_req) begin
        kq_pend_q <= 1'b1;
      end else if (kq_issue) begin
        kq_pend_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rp_kc_rd_valid) begin
      rd_inst_q <= rp_kc_rd_inst;
    end else if (kq_issue) begin
      rd_inst_q <= kq_inst_q;
    end
    if (ctl_kq_req) begin
      kq_inst_q <= ctl_kq_inst;
    end
  end

  // a map read sampled at edge E registers the ram word at E + 1, with the
  // writes of edges E and E + 1 forwarded (the ram returns the old word for a
  // write at its own read edge), and loads its bit at E + 2. The risk pipe
  // samples at edge 10 and takes its answer at edge 12.
  always @(*) begin
    rd_word_s1 = map_rd_data;
    if (lw_valid_q && (lw_addr_q == rd_inst_q[INST_W-1:MAP_BIT_W])) begin
      rd_word_s1 = lw_data_q;
    end
    if (map_wr_en && (map_wr_addr == rd_inst_q[INST_W-1:MAP_BIT_W])) begin
      rd_word_s1 = map_wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rp_s2 <= 1'b0;
      rd_kq_s2 <= 1'b0;
    end else begin
      rd_rp_s2 <= rd_rp_q;
      rd_kq_s2 <= rd_kq_q;
    end
  end

  always @(posedge clk) begin
    if (rd_rp_q || rd_kq_q) begin
      rd_inst_s2 <= rd_inst_q;
      rd_word_s2 <= rd_word_s1;
    end
  end

  // every op written at E + 1 or earlier is in the word. Queue ops not yet
  // written override it, the youngest first.
  always @(*) begin
    rd_bit_s2 = rd_word_s2[rd_inst_s2[MAP_BIT_W-1:0]];
    for (i = 0; i < Q_DEPTH; i = i + 1) begin
      if (q_valid_q[i] && (q_inst_q[i] == rd_inst_s2)) begin
        rd_bit_s2 = (q_kind_q[i] == OP_KILL);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_inst_kill_q <= 1'b0;
      kq_valid_q <= 1'b0;
      kq_hit_q <= 1'b0;
    end else begin
      if (rd_rp_s2) begin
        rp_inst_kill_q <= rd_bit_s2;
      end
      kq_valid_q <= rd_kq_s2;
      if (rd_kq_s2) begin
        kq_hit_q <= rd_bit_s2;
      end
    end
  end

  // read-modify-write of the queue head
  assign rmw_old   = rmw_word_q[q_inst_q[0][MAP_BIT_W-1:0]];
  assign rmw_mask  = {{(MAP_WORD_W - 1) {1'b0}}, 1'b1} << q_inst_q[0][MAP_BIT_W-1:0];
  assign rmw_write = (rmw_state_q == RMW_WRITE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_state_q <= RMW_IDLE;
    end else begin
      case (rmw_state_q)
        RMW_IDLE: begin
          if (rmw_issue) begin
            rmw_state_q <= RMW_DATA;
          end
        end
        RMW_DATA: rmw_state_q <= RMW_WRITE;
        default:  rmw_state_q <= RMW_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rmw_state_q == RMW_DATA) begin
      rmw_word_q <= map_rd_data;
    end
  end

  always @(*) begin
    map_wr_en   = 1'b0;
    map_wr_addr = q_inst_q[0][INST_W-1:MAP_BIT_W];
    map_wr_data = rmw_word_q;
    if (init_busy_q) begin
      map_wr_en   = 1'b1;
      map_wr_addr = init_addr_q;
      map_wr_data = {MAP_WORD_W{1'b0}};
    end else if (rmw_write) begin
      map_wr_en = 1'b1;
      if (q_kind_q[0] == OP_KILL) begin
        map_wr_data = rmw_word_q | rmw_mask;
      end else begin
        map_wr_data = rmw_word_q & ~rmw_mask;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_valid_q <= 1'b0;
    end else begin
      lw_valid_q <= map_wr_en;
    end
  end

  always @(posedge clk) begin
    lw_addr_q <= map_wr_addr;
    lw_data_q <= map_wr_data;
  end

  aw_ram_1r1w #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_WORD_W)
  ) u_map (
      .clk    (clk),
      .rd_en  (map_rd_en),
      .rd_addr(map_rd_addr),
      .rd_data(map_rd_data),
      .wr_en  (map_wr_en),
      .wr_addr(map_wr_addr),
      .wr_data(map_wr_data)
  );

  // instrument results wait for a cycle free of intake results
  assign hold_emit = hold_valid_q && !scalar_new && mc_in_ready;
  assign rr_emit   = rr_valid_q && !rearm_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      rr_valid_q   <= 1'b0;
      rr_ok_q      <= 1'b0;
    end else begin
      if (rmw_write && (q_kind_q[0] == OP_KILL) && !rmw_old) begin
        hold_valid_q <= 1'b1;
      end else if (hold_emit) begin
        hold_valid_q <= 1'b0;
      end
      if (rmw_write && (q_kind_q[0] == OP_REARM)) begin
        rr_valid_q <= 1'b1;
        rr_ok_q    <= rmw_old;
      end else if (rr_emit) begin
        rr_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rmw_write) begin
      hold_data_q <= {
        AW_SCOPE_INST, {(AW_KILL_TARGET_W - INST_W) {1'b0}}, q_inst_q[0], q_cause_q[0], q_time_q[0]
      };
    end
  end

  // mass-cancel requests
  assign mc_in_valid = scalar_new || hold_emit;
  assign mc_target   = (kill_scope == AW_SCOPE_GLOBAL) ? {AW_KILL_TARGET_W{1'b0}} : kill_target;
  assign mc_in_data  = scalar_new ? {kill_scope, mc_target, kill_cause, ptp_time} : hold_data_q;

  aw_fifo #(
      .DEPTH(MC_DEPTH),
      .WIDTH(MC_W)
  ) u_mc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mc_in_valid),
      .in_ready (mc_in_ready),
      .in_data  (mc_in_data),
      .out_valid(kc_mc_valid),
      .out_ready(rp_mc_ready),
      .out_data (mc_out_data),
      .count    (mc_count)
  );

  // event pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_evt_q      <= 1'b0;
      rearm_ok_q      <= 1'b0;
      rearm_refused_q <= 1'b0;
    end else begin
      kill_evt_q      <= mc_in_valid && mc_in_ready;
      rearm_ok_q      <= scalar_ok || (rr_emit && rr_ok_q);
      rearm_refused_q <= scalar_refused || (rr_emit && !rr_ok_q);
    end
  end

  // the fifo grows by at most one entry a cycle, so a room flag taken one
  // count early keeps the fifo's count compare off the pin intake path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_pin_room_q <= 1'b0;
    end else begin
      mc_pin_room_q <= (mc_count < MC_PIN_ROOM[MC_CNT_W-1:0]);
    end
  end

  // an APB kill waits in pready while the mass-cancel fifo is nearly full.
  // the margin covers the kill the APB command itself adds and one request
  // from each pin taken before the command arrives.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kc_kill_room <= 1'b0;
    end else begin
      kc_kill_room <= (mc_count <= MC_ROOM[MC_CNT_W-1:0]);
    end
  end

  // outputs
  assign kc_init_done = init_done_q;
  assign kc_kill_global = global_q;
  assign kc_kill_client = client_q;
  assign kc_kill_chan = chan_q;
  assign kc_rp_inst_kill = rp_inst_kill_q;
  assign kc_kq_valid = kq_valid_q;
  assign kc_kq_hit = kq_hit_q;
  assign kc_mc_scope = mc_out_data[MC_W-1-:AW_SCOPE_W];
  assign kc_mc_target = mc_out_data[AW_CAUSE_W+AW_TIME_W+:AW_KILL_TARGET_W];
  assign kc_mc_cause = mc_out_data[AW_TIME_W+:AW_CAUSE_W];
  assign kc_mc_time = mc_out_data[AW_TIME_W-1:0];
  assign kc_kill_evt = kill_evt_q;
  assign kc_rearm_ok = rearm_ok_q;
  assign kc_rearm_refused = rearm_refused_q;

endmodule
