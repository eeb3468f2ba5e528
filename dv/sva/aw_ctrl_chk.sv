module aw_ctrl_chk #(
    parameter int INST_W = 14
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic irq,
    input logic pb_init_done,
    input logic seq_init_done,
    input logic tbl_init_done,
    input logic kc_init_done,
    input logic sys_ready,
    input logic ctl_tbl_req_valid,
    input logic tbl_ctl_req_ready,
    input logic [1:0] ctl_tbl_cmd,
    input logic [INST_W-1:0] ctl_tbl_addr,
    input logic [4:0] ctl_tbl_chan,
    input logic [2:0] ctl_tbl_class,
    input logic ctl_kill_valid,
    input logic ctl_rearm_valid,
    input logic ctl_apb_write,
    input logic ctl_kq_req,
    input logic kc_kill_room,
    input logic ctl_expo_req,
    input logic rp_expo_valid,
    input logic [63:0] cfg_rate_wr,
    input logic [63:0] cfg_rej_wr
);

  // apb completion
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pready,
        pslverr,
        irq,
        sys_ready,
        ctl_tbl_req_valid,
        ctl_kill_valid,
        ctl_rearm_valid,
        ctl_apb_write,
        ctl_kq_req
      }
  ));

  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable && pready) |=> !pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !$isunknown(prdata));

  // init gate
  a_sys_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (sys_ready == $past(
      pb_init_done && seq_init_done && tbl_init_done && kc_init_done
  )));

  a_gated_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid || ctl_kq_req || ctl_tbl_req_valid) |-> sys_ready);

  // command pulses
  a_cmd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid) |=> !(ctl_kill_valid || ctl_rearm_valid) [* 3]);

  a_cmd_is_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid) |-> ctl_apb_write);

  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_apb_write || ctl_kq_req) |=> !ctl_apb_write && !ctl_kq_req);

  // table request handshake
  a_tbl_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_tbl_req_valid && !tbl_ctl_req_ready) |=> ctl_tbl_req_valid &&
      $stable(
      {ctl_tbl_cmd, ctl_tbl_addr, ctl_tbl_chan, ctl_tbl_class}
  ));

  a_tbl_cmd_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_tbl_req_valid |-> (ctl_tbl_cmd != 2'd0));

  // partial strobes
  a_strobe_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pready && pwrite && (pstrb != 4'hf)) |-> pslverr);

  a_strobe_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pready && pwrite && (pstrb != 4'hf)) |=>
      !ctl_apb_write && (cfg_rate_wr == 0) && (cfg_rej_wr == 0));

  // kill and rearm writes leave only with room at the kill controller
  a_kill_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_kill_valid || ctl_rearm_valid) |-> $past(
      kc_kill_room, 2
  ));

  // exposure readback: one request, answered within four cycles
  a_expo_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_expo_req |=> !ctl_expo_req);

  a_expo_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_expo_req |-> ##[0:4] rp_expo_valid);

  // bucket pulses name one client
  a_rate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      cfg_rate_wr
  ) && $onehot0(
      cfg_rej_wr
  ));

  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  c_expo_wait :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_expo_req ##1 !rp_expo_valid [* 3]);

  c_room_wait :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready && !kc_kill_room);

endmodule
