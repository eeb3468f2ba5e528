module aw_kill_map #(
    parameter integer N_INST  = 16384,
    parameter integer Q_DEPTH = 4,
    parameter integer Q_IDX_W = 2,
    parameter integer Q_CNT_W = 3
) (
    input wire clk,
    input wire rst_n,
    output wire map_init_done,
    input wire op_valid,
    input wire op_kind,
    input wire [$clog2(N_INST)-1:0] op_inst,
    input wire [1:0] pin_op_valid,
    input wire [2*$clog2(N_INST)-1:0] pin_op_inst,
    input wire [63:0] op_time,
    output wire [Q_CNT_W-1:0] map_count,
    output wire [1:0] head_src,
    input wire head_free,
    input wire rp_kc_rd_valid,
    input wire [$clog2(N_INST)-1:0] rp_kc_rd_inst,
    output wire kc_rp_inst_kill,
    input wire ctl_kq_req,
    input wire [$clog2(N_INST)-1:0] ctl_kq_inst,
    output wire kc_kq_valid,
    output wire kc_kq_hit,
    output wire res_valid,
    output wire res_kind,
    output wire res_old,
    output wire [1:0] res_src,
    output wire [$clog2(N_INST)-1:0] res_inst,
    output wire [7:0] res_cause,
    output wire [63:0] res_time
);

  `include "aw_defs.vh"

  localparam integer INST_W = $clog2(N_INST);

  // instrument map words of 64 kill bits
  localparam integer MAP_BIT_W = 6;
  localparam integer MAP_WORD_W = 64;
  localparam integer MAP_DEPTH = N_INST / MAP_WORD_W;
  localparam integer MAP_ADDR_W = INST_W - MAP_BIT_W;
  localparam integer MAP_LAST = MAP_DEPTH - 1;
  localparam OP_KILL = 1'b0;

  // staged ops of one cycle, in queue order: apb, pin 0, pin 1
  localparam integer N_PORT = 3;
  localparam [1:0] SRC_APB = 2'd0;
  localparam [1:0] SRC_PIN0 = 2'd1;
  localparam [1:0] SRC_PIN1 = 2'd2;

  // rmw states
  localparam [1:0] RMW_IDLE = 2'd0;
  localparam [1:0] RMW_DATA = 2'd1;
  localparam [1:0] RMW_WRITE = 2'd2;

  integer i;
  integer k;

  // init pass
  reg init_busy_q;
  reg init_done_q;
  reg [MAP_ADDR_W-1:0] init_addr_q;

  // the ops of a cycle are staged before they enter the queue, which keeps
  // the apb decode off the queue's write path. The apb port and both pins
  // can push in one cycle, so a pin never waits for the port. Reads see the
  // staged ops too.
  reg [N_PORT-1:0] st_valid_q;
  reg st_kind_q;
  reg [INST_W-1:0] st_inst_q[0:N_PORT-1];
  reg [AW_TIME_W-1:0] st_time_q;
  wire [1:0] st_src[0:N_PORT-1];
  wire [Q_CNT_W-1:0] st_count;

  // op queue, oldest at index 0
  reg [Q_DEPTH-1:0] q_valid_q;
  reg [Q_DEPTH-1:0] q_kind_q;
  reg [1:0] q_src_q[0:Q_DEPTH-1];
  reg [INST_W-1:0] q_inst_q[0:Q_DEPTH-1];
  reg [AW_TIME_W-1:0] q_time_q[0:Q_DEPTH-1];
  reg [Q_CNT_W-1:0] q_count_q;
  wire q_pop;
  wire [Q_CNT_W-1:0] q_base;
  reg [Q_CNT_W-1:0] q_push_index[0:N_PORT-1];
  reg [AW_CAUSE_W-1:0] head_cause;

  // map ram
  reg map_rd_en;
  reg [MAP_ADDR_W-1:0] map_rd_addr;
  wire [MAP_WORD_W-1:0] map_rd_data;
  reg map_wr_en;
  reg [MAP_ADDR_W-1:0] map_wr_addr;
  reg [MAP_WORD_W-1:0] map_wr_data;

  // queue head, or the first staged op while the queue is empty
  wire head_valid;
  reg [1:0] first_src;
  reg [MAP_ADDR_W-1:0] first_addr;
  wire [1:0] head_src_now;
  wire [MAP_ADDR_W-1:0] head_addr;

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
  wire rmw_write;
  wire [MAP_WORD_W-1:0] rmw_mask;

  // init pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_done_q <= 1'b0;
      init_addr_q <= {MAP_ADDR_W{1'b0}};
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == MAP_LAST[MAP_ADDR_W-1:0]) begin
        init_busy_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  // staged ops
  assign st_src[0] = SRC_APB;
  assign st_src[1] = SRC_PIN0;
  assign st_src[2] = SRC_PIN1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= {N_PORT{1'b0}};
    end else begin
      st_valid_q <= {pin_op_valid, op_valid};
    end
  end

  always @(posedge clk) begin
    if (op_valid) begin
      st_kind_q    <= op_kind;
      st_inst_q[0] <= op_inst;
    end
    if (pin_op_valid[0]) begin
      st_inst_q[1] <= pin_op_inst[0+:INST_W];
    end
    if (pin_op_valid[1]) begin
      st_inst_q[2] <= pin_op_inst[INST_W+:INST_W];
    end
    st_time_q <= op_time;
  end

  // op queue: the staged ops enter behind the entries that stay, in port
  // order
  assign q_pop  = (rmw_state_q == RMW_WRITE);
  assign q_base = q_count_q - {{(Q_CNT_W - 1) {1'b0}}, q_pop};

  always @(*) begin
    q_push_index[0] = q_base;
    q_push_index[1] = q_base + {{(Q_CNT_W - 1) {1'b0}}, st_valid_q[0]};
    q_push_index[2] = q_push_index[1] + {{(Q_CNT_W - 1) {1'b0}}, st_valid_q[1]};
  end

  assign st_count = {{(Q_CNT_W - 1) {1'b0}}, st_valid_q[0]} +
      {{(Q_CNT_W - 1) {1'b0}}, st_valid_q[1]} + {{(Q_CNT_W - 1) {1'b0}}, st_valid_q[2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_q <= {Q_DEPTH{1'b0}};
      q_count_q <= {Q_CNT_W{1'b0}};
    end else begin
      for (i = 0; i < Q_DEPTH; i = i + 1) begin
        q_valid_q[i] <= (i[Q_CNT_W-1:0] < q_base) || (st_valid_q[0] && (q_push_index[0] == i[Q_CNT_W-1:0])) ||
            (st_valid_q[1] && (q_push_index[1] == i[Q_CNT_W-1:0])) || (st_valid_q[2] && (q_push_index[2] == i[Q_CNT_W-1:0]));
      end
      q_count_q <= q_base + st_count;
    end
  end

  always @(posedge clk) begin
    if (q_pop) begin
      for (i = 0; i < Q_DEPTH - 1; i = i + 1) begin
        q_kind_q[i] <= q_kind_q[i+1];
        q_src_q[i]  <= q_src_q[i+1];
        q_inst_q[i] <= q_inst_q[i+1];
        q_time_q[i] <= q_time_q[i+1];
      end
    end
    for (k = 0; k < N_PORT; k = k + 1) begin
      if (st_valid_q[k]) begin
        q_kind_q[q_push_index[k][Q_IDX_W-1:0]] <= (k == 0) ? st_kind_q : OP_KILL;
        q_src_q[q_push_index[k][Q_IDX_W-1:0]]  <= st_src[k];
        q_inst_q[q_push_index[k][Q_IDX_W-1:0]] <= st_inst_q[k];
        q_time_q[q_push_index[k][Q_IDX_W-1:0]] <= st_time_q;
      end
    end
  end

  // an op staged into an empty queue starts its read-modify-write from the
  // stage, and enters the queue head at the edge its read returns
  always @(*) begin
    first_src  = SRC_PIN1;
    first_addr = st_inst_q[2][INST_W-1:MAP_BIT_W];
    if (st_valid_q[0]) begin
      first_src  = SRC_APB;
      first_addr = st_inst_q[0][INST_W-1:MAP_BIT_W];
    end else if (st_valid_q[1]) begin
      first_src  = SRC_PIN0;
      first_addr = st_inst_q[1][INST_W-1:MAP_BIT_W];
    end
  end

  assign head_valid = q_valid_q[0] || (st_valid_q != {N_PORT{1'b0}});
  assign head_src_now = q_valid_q[0] ? q_src_q[0] : first_src;
  assign head_addr = q_valid_q[0] ? q_inst_q[0][INST_W-1:MAP_BIT_W] : first_addr;

  // the risk pipe owns the read port in its sample cycle, then the queue
  // head once its result has somewhere to go, then an apb query
  assign rmw_issue = (rmw_state_q == RMW_IDLE) && head_valid && head_free && !rp_kc_rd_valid;
  assign kq_issue  = kq_pend_q && !rp_kc_rd_valid && !rmw_issue;

  always @(*) begin
    map_rd_en   = rp_kc_rd_valid || rmw_issue || kq_issue;
    map_rd_addr = kq_inst_q[INST_W-1:MAP_BIT_W];
    if (rp_kc_rd_valid) begin
      map_rd_addr = rp_kc_rd_inst[INST_W-1:MAP_BIT_W];
    end else if (rmw_issue) begin
      map_rd_addr = head_addr;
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

  // every op written at E + 1 or earlier is in the word. Queued and staged
  // ops not yet written override it, the youngest last.
  always @(*) begin
    rd_bit_s2 = rd_word_s2[rd_inst_s2[MAP_BIT_W-1:0]];
    for (i = 0; i < Q_DEPTH; i = i + 1) begin
      if (q_valid_q[i] && (q_inst_q[i] == rd_inst_s2)) begin
        rd_bit_s2 = (q_kind_q[i] == OP_KILL);
      end
    end
    if (st_valid_q[0] && (st_inst_q[0] == rd_inst_s2)) begin
      rd_bit_s2 = (st_kind_q == OP_KILL);
    end
    for (k = 1; k < N_PORT; k = k + 1) begin
      if (st_valid_q[k] && (st_inst_q[k] == rd_inst_s2)) begin
        rd_bit_s2 = 1'b1;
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

  // outputs
  assign map_init_done = init_done_q;
  always @(*) begin
    case (q_src_q[0])
      SRC_PIN0: head_cause = AW_CAUSE_PIN0;
      SRC_PIN1: head_cause = AW_CAUSE_PIN1;
      default:  head_cause = AW_CAUSE_APB;
    endcase
  end

  assign map_count = q_count_q + st_count;
  assign head_src = head_src_now;
  assign kc_rp_inst_kill = rp_inst_kill_q;
  assign kc_kq_valid = kq_valid_q;
  assign kc_kq_hit = kq_hit_q;
  // the result is known from the read word, a cycle ahead of the write
  assign res_valid = (rmw_state_q == RMW_DATA);
  assign res_kind = q_kind_q[0];
  assign res_old = map_rd_data[q_inst_q[0][MAP_BIT_W-1:0]];
  assign res_src = q_src_q[0];
  assign res_inst = q_inst_q[0];
  assign res_cause = head_cause;
  assign res_time = q_time_q[0];

endmodule
