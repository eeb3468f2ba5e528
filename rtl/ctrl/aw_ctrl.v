module aw_ctrl #(
    parameter integer N_INST    = 16384,
    parameter integer BUF_CELLS = 4096
) (
    input wire clk,
    input wire rst_n,
    input wire [63:0] ptp_time,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire [2:0] pprot,
    output wire pready,
    output wire [31:0] prdata,
    output wire pslverr,
    output wire irq,
    input wire pb_init_done,
    input wire seq_init_done,
    input wire tbl_init_done,
    input wire kc_init_done,
    output wire sys_ready,
    output wire [3071:0] cfg_map_group,
    output wire [1535:0] cfg_map_port,
    output wire [95:0] cfg_map_en,
    output wire [31:0] cfg_line_timeout,
    output wire [31:0] cfg_gap_timer,
    output wire [31:0] cfg_retry_timer,
    output wire [127:0] cfg_class_band,
    output wire [255:0] cfg_class_max_qty,
    output wire [255:0] cfg_class_thresh,
    output wire [383:0] cfg_sess_client,
    output wire [63:0] cfg_sess_en,
    output wire [3:0] cfg_pin_scope,
    output wire [31:0] cfg_pin_target,
    output wire cfg_kill_auto,
    output wire [47:0] cfg_rtx_dst_mac,
    output wire [47:0] cfg_rtx_src_mac,
    output wire [31:0] cfg_rtx_src_ip,
    output wire [31:0] cfg_rtx_dst_ip,
    output wire [15:0] cfg_rtx_src_port,
    output wire [15:0] cfg_rtx_dst_port,
    output wire [4095:0] cfg_limit,
    output wire [2047:0] cfg_rate,
    output wire [63:0] cfg_rate_wr,
    output wire [2047:0] cfg_rej_rate,
    output wire [63:0] cfg_rej_wr,
    output wire ctl_expo_req,
    output wire [5:0] ctl_expo_client,
    input wire rp_expo_valid,
    input wire [63:0] rp_expo_value,
    output wire ctl_tbl_req_valid,
    input wire tbl_ctl_req_ready,
    output wire [1:0] ctl_tbl_cmd,
    output wire [$clog2(N_INST)-1:0] ctl_tbl_addr,
    output wire [4:0] ctl_tbl_chan,
    output wire [2:0] ctl_tbl_class,
    input wire tbl_ctl_rsp_valid,
    input wire [159:0] tbl_ctl_rdata,
    output wire ctl_kill_valid,
    output wire [1:0] ctl_kill_scope,
    output wire [15:0] ctl_kill_target,
    output wire ctl_rearm_valid,
    output wire [1:0] ctl_rearm_scope,
    output wire [15:0] ctl_rearm_target,
    output wire ctl_apb_write,
    output wire ctl_kq_req,
    output wire [$clog2(N_INST)-1:0] ctl_kq_inst,
    input wire kc_kq_valid,
    input wire kc_kq_hit,
    input wire kc_kill_global,
    input wire [63:0] kc_kill_client,
    input wire [31:0] kc_kill_chan,
    input wire kc_kill_room,
    input wire kc_pin_room,
    input wire [2:0] seq_line_up,
    input wire [$clog2(BUF_CELLS):0] pb_used_cells,
    input wire [2:0] rx_drop_valid,
    input wire [11:0] rx_drop_cause,
    input wire [2:0] rx_frame,
    input wire [2:0] seq_park_drop,
    input wire [1:0] seq_ev_valid,
    input wire [5:0] seq_ev_code,
    input wire [3:0] seq_ev_line,
    input wire seq_rtx_sent,
    input wire [8:0] evt_valid,
    input wire [71:0] evt_code,
    input wire [287:0] evt_data,
    input wire tbl_cm_valid,
    input wire tbl_cm_unknown,
    input wire [2:0] tbl_cm_op,
    input wire tbl_cm_last,
    input wire rp_dec_valid,
    input wire rp_dec_accept,
    input wire [7:0] rp_dec_reason
);

  `include "aw_defs.vh"
  `include "aw_regs.vh"

  localparam [3:0] STRB_ALL = 4'hf;

  // apb transfer states
  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_DECODE = 4'd1;
  localparam [ST_W-1:0] ST_HOLD = 4'd2;
  localparam [ST_W-1:0] ST_TBL_REQ = 4'd3;
  localparam [ST_W-1:0] ST_TBL_RSP = 4'd4;
  localparam [ST_W-1:0] ST_KQ = 4'd5;
  localparam [ST_W-1:0] ST_DONE = 4'd6;
  localparam [ST_W-1:0] ST_READ = 4'd7;
  localparam [ST_W-1:0] ST_EXPO = 4'd8;

  // apb slave
  reg [ST_W-1:0] state_q;
  reg [15:0] addr_q;
  reg write_q;
  reg strb_ok_q;
  reg [31:0] wdata_q;
  reg pready_q;
  reg [31:0] prdata_q;
  reg pslverr_q;
  wire complete;
  wire reg_wr;
  wire gated;
  wire kill_write;
  wire pin_map_write;
  wire wdata_cmd_ok;
  wire in_expo;
  wire expo_lo;

  // read mux
  wire [31:0] own_rdata;
  wire own_hit;
  wire [31:0] cfg_rdata;
  wire cfg_hit;
  wire [31:0] cnt_rdata;
  wire cnt_hit;
  wire [31:0] credit_rdata;
  wire credit_hit;
  wire [31:0] evt_rdata;
  wire evt_hit;
  wire evt_busy;
  wire rd_hit;

  // read groups registered ahead of the final mux
  reg [31:0] own_rdata_s1;
  reg own_hit_s1;
  reg [31:0] cfg_rdata_s1;
  reg cfg_hit_s1;
  reg [31:0] cnt_rdata_s1;
  reg cnt_hit_s1;
  reg [31:0] credit_rdata_s1;
  reg credit_hit_s1;
  reg [31:0] evt_rdata_s1;
  reg evt_hit_s1;
  wire [31:0] rd_data_s1;
  wire rd_hit_s1;

  // exposure readback
  reg expo_req_q;
  reg [AW_CLIENT_W-1:0] expo_client_q;

  // table and kill map requests
  reg tbl_req_q;
  reg [1:0] tbl_cmd_q;
  reg kq_req_q;

  // own register updates
  wire tbl_read_done;
  wire expo_done;

  // interrupt sources and losses
  wire evt_line_down;
  wire [3:0] evt_lost;

  // accesses that reach a ram, a kill or a rearm wait for sys_ready, so
  // nothing written during init can be erased by the init pass.
  assign gated = (addr_q == AW_REG_KILL_CMD) || (addr_q == AW_REG_REARM) ||
      (addr_q == AW_REG_KILL_INST) || (addr_q == AW_REG_INST_CMD);
  assign kill_write = write_q && ((addr_q == AW_REG_KILL_CMD) || (addr_q == AW_REG_REARM));
  assign pin_map_write = write_q && ((addr_q == AW_REG_PIN0_MAP) || (addr_q == AW_REG_PIN1_MAP));
  assign wdata_cmd_ok = (wdata_q[1:0] != 2'd0) && (wdata_q[31:2] == 30'd0);
  assign in_expo = (addr_q[15:9] == AW_REG_EXPOSURE_LO[15:9]) && (addr_q[1:0] == 2'b00);
  assign expo_lo = in_expo && (addr_q[2] == AW_REG_EXPOSURE_LO[2]);

  // a write with a partial strobe completes with an error and no effect
  assign complete = (state_q == ST_DONE) && psel && penable;
  assign reg_wr = complete && write_q && strb_ok_q;

  // apb transfer sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      addr_q    <= 16'd0;
      write_q   <= 1'b0;
      strb_ok_q <= 1'b0;
      wdata_q   <= 32'd0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      tbl_req_q <= 1'b0;
      tbl_cmd_q <= 2'd0;
      kq_req_q  <= 1'b0;
      expo_req_q <= 1'b0;
      expo_client_q <= {AW_CLIENT_W{1'b0}};
    end else begin
      if (state_q == ST_IDLE) begin
        addr_q    <= paddr;
        write_q   <= pwrite;
        strb_ok_q <= (pstrb == STRB_ALL);
        wdata_q   <= pwdata;
      end
      kq_req_q   <= 1'b0;
      expo_req_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (psel) begin
            state_q <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          if (write_q && !strb_ok_q) begin
            pready_q  <= 1'b1;
            pslverr_q <= 1'b1;
            state_q   <= ST_DONE;
          end else if (gated) begin
            state_q <= ST_HOLD;
          end else if ((evt_hit && evt_busy) || (pin_map_write && !kc_pin_room)) begin
            state_q <= ST_DECODE;
          end else if (!write_q && expo_lo) begin
            expo_req_q    <= 1'b1;
            expo_client_q <= addr_q[AW_CLIENT_W+2:3];
            state_q       <= ST_EXPO;
          end else if (write_q) begin
            pready_q  <= 1'b1;
            pslverr_q <= !rd_hit;
            state_q   <= ST_DONE;
          end else begin
            state_q <= ST_READ;
          end
        end
        ST_READ: begin
          pready_q  <= 1'b1;
          pslverr_q <= !rd_hit_s1;
          state_q   <= ST_DONE;
        end
        ST_HOLD: begin
          if (sys_ready && !(kill_write && !kc_kill_room)) begin
            if (write_q && (addr_q == AW_REG_INST_CMD) && wdata_cmd_ok) begin
              tbl_req_q <= 1'b1;
              tbl_cmd_q <= wdata_q[1:0];
              state_q   <= ST_TBL_REQ;
            end else if (!write_q && (addr_q == AW_REG_KILL_INST)) begin
              kq_req_q <= 1'b1;
              state_q  <= ST_KQ;
            end else begin
              pready_q <= 1'b1;
              state_q  <= ST_DONE;
            end
          end
        end
        ST_TBL_REQ: begin
          if (tbl_ctl_req_ready) begin
            tbl_req_q <= 1'b0;
            state_q   <= ST_TBL_RSP;
          end
        end
        ST_TBL_RSP: begin
          if (tbl_ctl_rsp_valid) begin
            pready_q <= 1'b1;
            state_q  <= ST_DONE;
          end
        end
        ST_KQ: begin
          if (kc_kq_valid) begin
            pready_q <= 1'b1;
            state_q  <= ST_DONE;
          end
        end
        ST_EXPO: begin
          if (rp_expo_valid) begin
            pready_q <= 1'b1;
            state_q  <= ST_DONE;
          end
        end
        default: begin
          if (complete) begin
            pready_q  <= 1'b0;
            pslverr_q <= 1'b0;
            state_q   <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= 32'd0;
    end else if (state_q == ST_READ) begin
      prdata_q <= rd_data_s1;
    end else if ((state_q == ST_KQ) && kc_kq_valid && !write_q) begin
      prdata_q <= {31'd0, kc_kq_hit};
    end else if ((state_q == ST_EXPO) && rp_expo_valid) begin
      prdata_q <= rp_expo_value[31:0];
    end else if (complete) begin
      prdata_q <= 32'd0;
    end
  end

  // line-down events raise an interrupt and a counter
  assign evt_line_down = evt_valid[AW_EVP_LINE] &&
      (evt_code[AW_EVP_LINE*AW_EVT_CODE_W+:AW_EVT_CODE_W] == AW_EVT_LINE_DOWN);

  // own registers: status, interrupt, kill commands and table access
  assign tbl_read_done = (state_q == ST_TBL_RSP) && tbl_ctl_rsp_valid &&
      (tbl_cmd_q == AW_INST_CMD_READ);
  assign expo_done = (state_q == ST_EXPO) && rp_expo_valid;

  aw_ctrl_regs #(
      .N_INST   (N_INST),
      .BUF_CELLS(BUF_CELLS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_addr        (addr_q),
      .reg_wr          (reg_wr),
      .reg_wdata       (wdata_q),
      .reg_rdata       (own_rdata),
      .reg_hit         (own_hit),
      .pb_init_done    (pb_init_done),
      .seq_init_done   (seq_init_done),
      .tbl_init_done   (tbl_init_done),
      .kc_init_done    (kc_init_done),
      .sys_ready       (sys_ready),
      .irq             (irq),
      .evt_valid       (evt_valid),
      .evt_line_down   (evt_line_down),
      .seq_line_up     (seq_line_up),
      .pb_used_cells   (pb_used_cells),
      .kc_kill_global  (kc_kill_global),
      .kc_kill_client  (kc_kill_client),
      .kc_kill_chan    (kc_kill_chan),
      .ctl_kill_valid  (ctl_kill_valid),
      .ctl_kill_scope  (ctl_kill_scope),
      .ctl_kill_target (ctl_kill_target),
      .ctl_rearm_valid (ctl_rearm_valid),
      .ctl_rearm_scope (ctl_rearm_scope),
      .ctl_rearm_target(ctl_rearm_target),
      .ctl_apb_write   (ctl_apb_write),
      .ctl_kq_inst     (ctl_kq_inst),
      .ctl_tbl_addr    (ctl_tbl_addr),
      .ctl_tbl_chan    (ctl_tbl_chan),
      .ctl_tbl_class   (ctl_tbl_class),
      .tbl_read_done   (tbl_read_done),
      .tbl_ctl_rdata   (tbl_ctl_rdata),
      .expo_done       (expo_done),
      .expo_value_hi   (rp_expo_value[63:32])
  );

  assign rd_hit = own_hit || cfg_hit || cnt_hit || credit_hit || evt_hit;

  // reads take one more cycle: each group's word is registered in the decode
  // cycle and the groups are merged into prdata in the next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_rdata_s1 <= 32'd0;
      own_hit_s1 <= 1'b0;
      cfg_rdata_s1 <= 32'd0;
      cfg_hit_s1 <= 1'b0;
      cnt_rdata_s1 <= 32'd0;
      cnt_hit_s1 <= 1'b0;
      credit_rdata_s1 <= 32'd0;
      credit_hit_s1 <= 1'b0;
      evt_rdata_s1 <= 32'd0;
      evt_hit_s1 <= 1'b0;
    end else if ((state_q == ST_DECODE) && !write_q) begin
      own_rdata_s1 <= own_rdata;
      own_hit_s1 <= own_hit;
      cfg_rdata_s1 <= cfg_rdata;
      cfg_hit_s1 <= cfg_hit;
      cnt_rdata_s1 <= cnt_rdata;
      cnt_hit_s1 <= cnt_hit;
      credit_rdata_s1 <= credit_rdata;
      credit_hit_s1 <= credit_hit;
      evt_rdata_s1 <= evt_rdata;
      evt_hit_s1 <= evt_hit;
    end
  end

  // the groups decode disjoint addresses, so at most one hit is set
  assign rd_data_s1 = (own_rdata_s1 & {32{own_hit_s1}}) | (cfg_rdata_s1 & {32{cfg_hit_s1}}) |
      (cnt_rdata_s1 & {32{cnt_hit_s1}}) | (credit_rdata_s1 & {32{credit_hit_s1}}) |
      (evt_rdata_s1 & {32{evt_hit_s1}});
  assign rd_hit_s1 = own_hit_s1 || cfg_hit_s1 || cnt_hit_s1 || credit_hit_s1 || evt_hit_s1;

  // configuration registers
  aw_ctrl_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_addr         (addr_q),
      .reg_wr           (reg_wr),
      .reg_wdata        (wdata_q),
      .reg_rdata        (cfg_rdata),
      .reg_hit          (cfg_hit),
      .cfg_map_group    (cfg_map_group),
      .cfg_map_port     (cfg_map_port),
      .cfg_map_en       (cfg_map_en),
      .cfg_line_timeout (cfg_line_timeout),
      .cfg_gap_timer    (cfg_gap_timer),
      .cfg_retry_timer  (cfg_retry_timer),
      .cfg_class_band   (cfg_class_band),
      .cfg_class_max_qty(cfg_class_max_qty),
      .cfg_class_thresh (cfg_class_thresh),
      .cfg_sess_client  (cfg_sess_client),
      .cfg_sess_en      (cfg_sess_en),
      .cfg_pin_scope    (cfg_pin_scope),
      .cfg_pin_target   (cfg_pin_target),
      .cfg_kill_auto    (cfg_kill_auto),
      .cfg_rtx_dst_mac  (cfg_rtx_dst_mac),
      .cfg_rtx_src_mac  (cfg_rtx_src_mac),
      .cfg_rtx_src_ip   (cfg_rtx_src_ip),
      .cfg_rtx_dst_ip   (cfg_rtx_dst_ip),
      .cfg_rtx_src_port (cfg_rtx_src_port),
      .cfg_rtx_dst_port (cfg_rtx_dst_port)
  );

  // client limits and rates
  aw_ctrl_credit u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_addr    (addr_q),
      .reg_wr      (reg_wr),
      .reg_wdata   (wdata_q),
      .reg_rdata   (credit_rdata),
      .reg_hit     (credit_hit),
      .cfg_limit   (cfg_limit),
      .cfg_rate    (cfg_rate),
      .cfg_rate_wr (cfg_rate_wr),
      .cfg_rej_rate(cfg_rej_rate),
      .cfg_rej_wr  (cfg_rej_wr)
  );

  // event ring
  aw_ctrl_evt u_evt (
      .clk      (clk),
      .rst_n    (rst_n),
      .ptp_time (ptp_time),
      .reg_addr (addr_q),
      .reg_wr   (reg_wr),
      .reg_rdata(evt_rdata),
      .reg_hit  (evt_hit),
      .reg_busy (evt_busy),
      .evt_valid(evt_valid),
      .evt_code (evt_code),
      .evt_data (evt_data),
      .evt_lost (evt_lost)
  );

  // counters
  aw_ctrl_cnt u_cnt (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_addr      (addr_q),
      .reg_wr        (reg_wr),
      .reg_rdata     (cnt_rdata),
      .reg_hit       (cnt_hit),
      .rx_frame      (rx_frame),
      .seq_park_drop (seq_park_drop),
      .rx_drop_valid (rx_drop_valid),
      .rx_drop_cause (rx_drop_cause),
      .seq_ev_valid  (seq_ev_valid),
      .seq_ev_code   (seq_ev_code),
      .seq_ev_line   (seq_ev_line),
      .tbl_cm_valid  (tbl_cm_valid),
      .tbl_cm_unknown(tbl_cm_unknown),
      .tbl_cm_op     (tbl_cm_op),
      .tbl_cm_last   (tbl_cm_last),
      .rp_dec_valid  (rp_dec_valid),
      .rp_dec_accept (rp_dec_accept),
      .rp_dec_reason (rp_dec_reason),
      .evt_valid     (evt_valid),
      .evt_line_down (evt_line_down),
      .seq_rtx_sent  (seq_rtx_sent),
      .evt_lost      (evt_lost)
  );

  // outputs
  assign pready = pready_q;
  assign prdata = prdata_q;
  assign pslverr = pslverr_q;
  assign ctl_tbl_req_valid = tbl_req_q;
  assign ctl_tbl_cmd = tbl_cmd_q;
  assign ctl_kq_req = kq_req_q;
  assign ctl_expo_req = expo_req_q;
  assign ctl_expo_client = expo_client_q;

endmodule
