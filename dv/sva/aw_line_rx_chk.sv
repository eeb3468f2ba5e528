module aw_line_rx_chk #(
    parameter int BUF_CELLS = 4096,
    parameter int CELL_W = $clog2(BUF_CELLS),
    parameter int LATENCY = 6
) (
    input logic clk,
    input logic rst_n,
    input logic sys_ready,
    input logic s_tvalid,
    input logic s_tready,
    input logic s_tlast,
    input logic pb_rx_free_valid,
    input logic [CELL_W-1:0] pb_rx_free_cell,
    input logic rx_free_take,
    input logic rx_cw_valid,
    input logic [CELL_W-1:0] rx_cw_cell,
    input logic rx_cw_link,
    input logic [CELL_W-1:0] rx_cw_prev,
    input logic rx_desc_valid,
    input logic [5:0] rx_desc_mcnt,
    input logic [CELL_W-1:0] rx_desc_first,
    input logic [CELL_W-1:0] rx_desc_last,
    input logic rx_drop_valid,
    input logic [3:0] rx_drop_cause,
    input logic rx_drop_free,
    input logic [CELL_W-1:0] rx_drop_first,
    input logic [CELL_W-1:0] rx_drop_last,
    input logic rx_frame
);

  logic [LATENCY:0] last_pipe;
  logic [7:0] write_window;
  logic [CELL_W-1:0] taken_cell;
  logic taken_open;
  logic chain_open;
  logic [CELL_W-1:0] chain_head;
  logic [CELL_W-1:0] chain_tail;
  int chain_cells;

  // ready follows the system state
  a_tready :
  assert property (@(posedge clk) disable iff (!rst_n) s_tready == sys_ready);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rx_free_take, rx_cw_valid, rx_desc_valid, rx_drop_valid, rx_frame}
  ));

  // one result per frame, at the fixed latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pipe <= '0;
    end else begin
      last_pipe <= {last_pipe[LATENCY-1:0], s_tvalid && s_tready && s_tlast};
    end
  end

  a_frame_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rx_frame == last_pipe[LATENCY]);

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_frame == (rx_desc_valid || rx_drop_valid) && !(rx_desc_valid && rx_drop_valid));

  a_cause_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_drop_valid |-> rx_drop_cause >= 4'd1 && rx_drop_cause <= 4'd11);

  a_free_with_drop :
  assert property (@(posedge clk) disable iff (!rst_n) rx_drop_free |-> rx_drop_valid);

  a_desc_mcnt :
  assert property (@(posedge clk) disable iff (!rst_n) rx_desc_valid |-> rx_desc_mcnt <= 6'd45);

  // free-cell take: only an offered cell, never twice running
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rx_free_take |-> pb_rx_free_valid && $past(
      pb_rx_free_valid
  ) && pb_rx_free_cell == $past(
      pb_rx_free_cell
  ));

  a_take_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) rx_free_take |=> !rx_free_take);

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rx_free_take |-> $past(sys_ready));

  // cell writes are spaced so the buffer can always absorb them
  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_cw_valid |=> !rx_cw_valid [* 3]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_window <= '0;
    end else begin
      write_window <= {write_window[6:0], rx_cw_valid};
    end
  end

  a_write_rate :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(write_window) <= 2);

  // writes use the held cell; links follow the open chain; reports close it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_open  <= 1'b0;
      chain_open  <= 1'b0;
      chain_cells <= 0;
    end else begin
      if (rx_cw_valid) begin
        a_write_taken :
        assert (taken_open && rx_cw_cell == taken_cell)
        else $error("aw_line_rx_chk: write of cell %0d that is not the held cell", rx_cw_cell);
        if (rx_cw_link) begin
          a_link_prev :
          assert (chain_open && rx_cw_prev == chain_tail)
          else $error("aw_line_rx_chk: link from %0d, open chain tail %0d", rx_cw_prev, chain_tail);
        end else begin
          a_chain_start :
          assert (!chain_open)
          else $error("aw_line_rx_chk: new chain while one is open");
        end
      end
      if (rx_cw_valid && !rx_free_take) begin
        taken_open <= 1'b0;
      end
      if (rx_free_take) begin
        a_take_single :
        assert (!taken_open || rx_cw_valid)
        else $error("aw_line_rx_chk: second cell taken while one is held");
        taken_open <= 1'b1;
        taken_cell <= pb_rx_free_cell;
      end

      if (rx_desc_valid) begin
        a_desc_chain :
        assert (chain_open && rx_desc_first == chain_head && rx_desc_last == chain_tail &&
                chain_cells == ((rx_desc_mcnt == 0) ? 1 : (int'(rx_desc_mcnt) + 1) / 2))
        else
          $error(
              "aw_line_rx_chk: descriptor chain %0d..%0d of %0d cells does not match",
              rx_desc_first,
              rx_desc_last,
              chain_cells
          );
      end
      if (rx_drop_valid) begin
        a_drop_chain :
        assert (rx_drop_free == chain_open &&
                (!rx_drop_free || (rx_drop_first == chain_head && rx_drop_last == chain_tail)))
        else $error("aw_line_rx_chk: drop chain does not match the cells written");
      end

      if (rx_desc_valid || rx_drop_valid) begin
        chain_open  <= 1'b0;
        chain_cells <= 0;
      end
      if (rx_cw_valid) begin
        chain_open <= 1'b1;
        chain_tail <= rx_cw_cell;
        if (!rx_cw_link) begin
          chain_head  <= rx_cw_cell;
          chain_cells <= 1;
        end else begin
          chain_cells <= chain_cells + 1;
        end
      end
    end
  end

  c_desc :
  cover property (@(posedge clk) disable iff (!rst_n) rx_desc_valid);

  c_drop_free :
  cover property (@(posedge clk) disable iff (!rst_n) rx_drop_free);

  c_no_cell :
  cover property (@(posedge clk) disable iff (!rst_n) rx_drop_valid && rx_drop_cause == 4'd11);

endmodule
