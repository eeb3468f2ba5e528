module aw_inst_tbl_chk #(
    parameter int N_INST = 16384,
    parameter int ENTRY_W = 160,
    parameter int OP_W = 3,
    parameter int INST_ID_W = 16,
    parameter int CHAN_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic tbl_init_done,
    input logic dec_op_valid,
    input logic tbl_op_ready,
    input logic [OP_W-1:0] dec_op_type,
    input logic [CHAN_W-1:0] dec_op_chan,
    input logic [INST_ID_W-1:0] dec_op_inst,
    input logic [63:0] dec_op_seq,
    input logic dec_op_last,
    input logic rp_tbl_rd_valid,
    input logic ctl_tbl_req_valid,
    input logic tbl_ctl_req_ready,
    input logic [1:0] ctl_tbl_cmd,
    input logic tbl_ctl_rsp_valid,
    input logic tbl_cm_valid,
    input logic tbl_sweep_pass,
    input logic tbl_issue_s0,
    input logic tbl_issue_sweep_s0,
    input logic tbl_sweep_due,
    input logic tbl_opq_out_valid,
    input logic tbl_read_s0,
    input logic tbl_wr_en,
    input logic [ENTRY_W-1:0] tbl_wr_data,
    input logic tbl_valid_s6,
    input logic tbl_unknown_s6,
    input logic tbl_write_s6,
    input logic tbl_rp_hit_s0,
    input logic tbl_hit_s0,
    input logic tbl_hit_s5
);

  `include "aw_defs.vh"

  // queue, issue stage and six pipeline stages
  localparam int MAX_IN_FLIGHT = 4 + 1 + 6;
  localparam int SPARE_LSB = 16;
  localparam int SPARE_W = 16;

  int unsigned ops_in_flight;
  int unsigned apb_in_flight;

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        tbl_init_done,
        tbl_op_ready,
        tbl_ctl_req_ready,
        tbl_ctl_rsp_valid,
        tbl_cm_valid,
        tbl_sweep_pass
      }
  ));

  // init
  a_op_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !tbl_init_done |-> !tbl_op_ready);

  a_ctl_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !tbl_init_done |-> !tbl_ctl_req_ready);

  a_init_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_init_done |=> tbl_init_done);

  // the sweep takes only slots the feed leaves idle, and a pass visits
  // every entry, so its pulses are at least N_INST cycles apart
  int unsigned since_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pass <= N_INST;
    end else if (tbl_sweep_pass) begin
      since_pass <= 1;
    end else if (since_pass < N_INST) begin
      since_pass <= since_pass + 1;
    end
  end

  // a visit goes ahead of a waiting feed op only when it is due
  a_sweep_idle_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_issue_sweep_s0 && tbl_opq_out_valid) |-> tbl_sweep_due);

  a_sweep_pass_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_sweep_pass |-> since_pass >= N_INST);

  // sweeper share: a visit in every 16 cycles once initialized, so a pass
  // ends within 16 x N_INST cycles of the last, and of init plus the pipeline
  localparam int PASS_MAX = AW_TBL_SWEEP_SHARE * N_INST + 8;

  int unsigned since_visit;
  int unsigned pass_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_visit <= 0;
      pass_age <= 0;
    end else if (tbl_init_done) begin
      since_visit <= tbl_issue_sweep_s0 ? 0 : since_visit + 1;
      pass_age <= tbl_sweep_pass ? 0 : pass_age + 1;
    end
  end

  a_sweep_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_init_done |-> (since_visit < AW_TBL_SWEEP_SHARE));

  a_sweep_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pass_age < PASS_MAX);

  c_sweep_forced :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_issue_sweep_s0 && tbl_opq_out_valid);

  c_sweep_pass :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_sweep_pass);

  // handshakes held by the sources
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dec_op_valid && !tbl_op_ready) |=> dec_op_valid);

  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_op_valid && !tbl_op_ready) |=> $stable(
      {dec_op_type, dec_op_chan, dec_op_inst, dec_op_seq, dec_op_last}
  ));

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_tbl_req_valid && !tbl_ctl_req_ready) |=> ctl_tbl_req_valid && $stable(
      ctl_tbl_cmd
  ));

  // read port: the order read owns its cycle
  a_read_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) rp_tbl_rd_valid |-> !tbl_issue_s0);

  a_read_port_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(rp_tbl_rd_valid && tbl_read_s0));

  // one result per cycle, unknown ops never write, spare bits stay zero
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_cm_valid && tbl_ctl_rsp_valid));

  a_unknown_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tbl_valid_s6 && tbl_unknown_s6) |-> !tbl_write_s6);

  a_spare_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_wr_en |-> (tbl_wr_data[SPARE_LSB+:SPARE_W] == '0));

  // every op taken gives one commit, every request one response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_in_flight <= 0;
      apb_in_flight <= 0;
    end else begin
      ops_in_flight <= ops_in_flight + int'(dec_op_valid && tbl_op_ready) - int'(tbl_cm_valid);
      apb_in_flight <= apb_in_flight + int'(ctl_tbl_req_valid && tbl_ctl_req_ready) -
          int'(tbl_ctl_rsp_valid);
    end
  end

  a_commit_matches_op :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_cm_valid |-> (ops_in_flight != 0));

  a_ops_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ops_in_flight <= MAX_IN_FLIGHT);

  a_rsp_matches_req :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ctl_rsp_valid |-> (apb_in_flight == 1));

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) apb_in_flight <= 1);

  // forwarding corners reached
  c_order_read_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) rp_tbl_rd_valid && tbl_rp_hit_s0);

  c_feed_read_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_read_s0 && tbl_hit_s0);

  c_merge_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_hit_s5);

  c_feed_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) dec_op_valid && !tbl_op_ready);

endmodule
