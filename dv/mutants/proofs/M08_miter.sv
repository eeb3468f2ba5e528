// generated from the RTL by dv/mutants/proofs/gen_miter.py with 'python3 gen_miter.py M08' in that folder, do not edit
module M08_miter (
    input wire clk,
    input wire rst_n,
    input wire seq_lop_valid,
    input wire [3:0] seq_lop_code,
    input wire [11:0] seq_lop_pkt,
    input wire [4:0] seq_lop_chan,
    input wire [3:0] seq_lop_epoch,
    input wire [2:0] seq_lop_slot,
    input wire fw_hit,
    input wire [5:0] fw_cells,
    input wire [11:0] fw_last,
    input wire dw_en,
    input wire [11:0] dw_addr,
    input wire [4:0] dw_chan,
    input wire [63:0] dw_seq,
    input wire [5:0] dw_mcnt,
    input wire [5:0] dw_cells,
    input wire [11:0] dw_last,
    input wire dec_pop_valid,
    input wire [4:0] dec_pop_chan,
    input wire [2:0] job_count,
    input wire op_spl_ready
);

  // outputs of both copies
  wire pb_lop_ready_orig;
  wire pb_lop_ready_mut;
  wire [11:0] fw_pkt_orig;
  wire [11:0] fw_pkt_mut;
  wire [31:0] pb_chan_ready_orig;
  wire [31:0] pb_chan_ready_mut;
  wire pb_pop_ready_orig;
  wire pb_pop_ready_mut;
  wire job_valid_orig;
  wire job_valid_mut;
  wire [11:0] job_first_orig;
  wire [11:0] job_first_mut;
  wire [11:0] job_last_orig;
  wire [11:0] job_last_mut;
  wire [4:0] job_chan_orig;
  wire [4:0] job_chan_mut;
  wire [63:0] job_seq_orig;
  wire [63:0] job_seq_mut;
  wire [5:0] job_mcnt_orig;
  wire [5:0] job_mcnt_mut;
  wire [3:0] job_epoch_orig;
  wire [3:0] job_epoch_mut;
  wire hn_wr_en_orig;
  wire hn_wr_en_mut;
  wire [11:0] hn_wr_addr_orig;
  wire [11:0] hn_wr_addr_mut;
  wire [23:0] hn_wr_data_orig;
  wire [23:0] hn_wr_data_mut;
  wire an_wr_en_orig;
  wire an_wr_en_mut;
  wire [11:0] an_wr_addr_orig;
  wire [11:0] an_wr_addr_mut;
  wire [23:0] an_wr_data_orig;
  wire [23:0] an_wr_data_mut;
  wire op_spl_valid_orig;
  wire op_spl_valid_mut;
  wire [1:0] op_spl_kind_orig;
  wire [1:0] op_spl_kind_mut;
  wire [11:0] op_spl_head_first_orig;
  wire [11:0] op_spl_head_first_mut;
  wire [11:0] op_spl_head_last_orig;
  wire [11:0] op_spl_head_last_mut;
  wire [11:0] op_spl_tail_last_orig;
  wire [11:0] op_spl_tail_last_mut;
  wire [12:0] op_spl_cells_orig;
  wire [12:0] op_spl_cells_mut;
  wire [4:0] pb_gap_idle_orig;
  wire [4:0] pb_gap_idle_mut;
  wire pb_gap_opened_orig;
  wire pb_gap_opened_mut;

  aw_pkt_lists #(
      .BUF_CELLS(4096)
  ) u_orig (
      .clk(clk),
      .rst_n(rst_n),
      .seq_lop_valid(seq_lop_valid),
      .seq_lop_code(seq_lop_code),
      .seq_lop_pkt(seq_lop_pkt),
      .seq_lop_chan(seq_lop_chan),
      .seq_lop_epoch(seq_lop_epoch),
      .seq_lop_slot(seq_lop_slot),
      .fw_hit(fw_hit),
      .fw_cells(fw_cells),
      .fw_last(fw_last),
      .dw_en(dw_en),
      .dw_addr(dw_addr),
      .dw_chan(dw_chan),
      .dw_seq(dw_seq),
      .dw_mcnt(dw_mcnt),
      .dw_cells(dw_cells),
      .dw_last(dw_last),
      .dec_pop_valid(dec_pop_valid),
      .dec_pop_chan(dec_pop_chan),
      .job_count(job_count),
      .op_spl_ready(op_spl_ready),
      .pb_lop_ready(pb_lop_ready_orig),
      .fw_pkt(fw_pkt_orig),
      .pb_chan_ready(pb_chan_ready_orig),
      .pb_pop_ready(pb_pop_ready_orig),
      .job_valid(job_valid_orig),
      .job_first(job_first_orig),
      .job_last(job_last_orig),
      .job_chan(job_chan_orig),
      .job_seq(job_seq_orig),
      .job_mcnt(job_mcnt_orig),
      .job_epoch(job_epoch_orig),
      .hn_wr_en(hn_wr_en_orig),
      .hn_wr_addr(hn_wr_addr_orig),
      .hn_wr_data(hn_wr_data_orig),
      .an_wr_en(an_wr_en_orig),
      .an_wr_addr(an_wr_addr_orig),
      .an_wr_data(an_wr_data_orig),
      .op_spl_valid(op_spl_valid_orig),
      .op_spl_kind(op_spl_kind_orig),
      .op_spl_head_first(op_spl_head_first_orig),
      .op_spl_head_last(op_spl_head_last_orig),
      .op_spl_tail_last(op_spl_tail_last_orig),
      .op_spl_cells(op_spl_cells_orig),
      .pb_gap_idle(pb_gap_idle_orig),
      .pb_gap_opened(pb_gap_opened_orig)
  );

  aw_pkt_lists_m08 #(
      .BUF_CELLS(4096)
  ) u_mut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_lop_valid(seq_lop_valid),
      .seq_lop_code(seq_lop_code),
      .seq_lop_pkt(seq_lop_pkt),
      .seq_lop_chan(seq_lop_chan),
      .seq_lop_epoch(seq_lop_epoch),
      .seq_lop_slot(seq_lop_slot),
      .fw_hit(fw_hit),
      .fw_cells(fw_cells),
      .fw_last(fw_last),
      .dw_en(dw_en),
      .dw_addr(dw_addr),
      .dw_chan(dw_chan),
      .dw_seq(dw_seq),
      .dw_mcnt(dw_mcnt),
      .dw_cells(dw_cells),
      .dw_last(dw_last),
      .dec_pop_valid(dec_pop_valid),
      .dec_pop_chan(dec_pop_chan),
      .job_count(job_count),
      .op_spl_ready(op_spl_ready),
      .pb_lop_ready(pb_lop_ready_mut),
      .fw_pkt(fw_pkt_mut),
      .pb_chan_ready(pb_chan_ready_mut),
      .pb_pop_ready(pb_pop_ready_mut),
      .job_valid(job_valid_mut),
      .job_first(job_first_mut),
      .job_last(job_last_mut),
      .job_chan(job_chan_mut),
      .job_seq(job_seq_mut),
      .job_mcnt(job_mcnt_mut),
      .job_epoch(job_epoch_mut),
      .hn_wr_en(hn_wr_en_mut),
      .hn_wr_addr(hn_wr_addr_mut),
      .hn_wr_data(hn_wr_data_mut),
      .an_wr_en(an_wr_en_mut),
      .an_wr_addr(an_wr_addr_mut),
      .an_wr_data(an_wr_data_mut),
      .op_spl_valid(op_spl_valid_mut),
      .op_spl_kind(op_spl_kind_mut),
      .op_spl_head_first(op_spl_head_first_mut),
      .op_spl_head_last(op_spl_head_last_mut),
      .op_spl_tail_last(op_spl_tail_last_mut),
      .op_spl_cells(op_spl_cells_mut),
      .pb_gap_idle(pb_gap_idle_mut),
      .pb_gap_opened(pb_gap_opened_mut)
  );

  // reset in the first cycle, and the same power-up state in both copies
  // apart from p1_chan_q, which shows its own reset value there
  reg first_q = 1'b1;
  integer i;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    if (first_q) begin
      assume (!rst_n);
      assume (u_orig.an_wr_word == u_mut.an_wr_word);
      assume (u_orig.b_chan_q == u_mut.b_chan_q);
      assume (u_orig.b_code_q == u_mut.b_code_q);
      assume (u_orig.b_epoch_q == u_mut.b_epoch_q);
      assume (u_orig.b_fw_cells_q == u_mut.b_fw_cells_q);
      assume (u_orig.b_fw_hit_q == u_mut.b_fw_hit_q);
      assume (u_orig.b_fw_last_q == u_mut.b_fw_last_q);
      assume (u_orig.b_pkt_q == u_mut.b_pkt_q);
      assume (u_orig.b_slot_q == u_mut.b_slot_q);
      assume (u_orig.b_valid_q == u_mut.b_valid_q);
      assume (u_orig.c_cells_q == u_mut.c_cells_q);
      assume (u_orig.c_chan_q == u_mut.c_chan_q);
      assume (u_orig.c_code_q == u_mut.c_code_q);
      assume (u_orig.c_epoch_q == u_mut.c_epoch_q);
      assume (u_orig.c_last_q == u_mut.c_last_q);
      assume (u_orig.c_pkt_q == u_mut.c_pkt_q);
      assume (u_orig.c_slot_q == u_mut.c_slot_q);
      assume (u_orig.c_valid_q == u_mut.c_valid_q);
      assume (u_orig.gap_idle_q == u_mut.gap_idle_q);
      assume (u_orig.gap_opened_q == u_mut.gap_opened_q);
      assume (u_orig.lop_ready_q == u_mut.lop_ready_q);
      assume (u_orig.p1_first_q == u_mut.p1_first_q);
      assume (u_orig.p1_fwd_q == u_mut.p1_fwd_q);
      assume (u_orig.p1_fwd_word_q == u_mut.p1_fwd_word_q);
      assume (u_orig.p1_gap_q == u_mut.p1_gap_q);
      assume (u_orig.p1_last_q == u_mut.p1_last_q);
      assume (u_orig.p1_list_q == u_mut.p1_list_q);
      assume (u_orig.p1_more_q == u_mut.p1_more_q);
      assume (u_orig.p1_valid_q == u_mut.p1_valid_q);
      assume (u_orig.pop_ready_q == u_mut.pop_ready_q);
      assume (u_orig.u_apply.cells_q == u_mut.u_apply.cells_q);
      assume (u_orig.u_apply.head_cells_q == u_mut.u_apply.head_cells_q);
      assume (u_orig.u_apply.head_first_q == u_mut.u_apply.head_first_q);
      assume (u_orig.u_apply.head_last_q == u_mut.u_apply.head_last_q);
      assume (u_orig.u_apply.npkt_q == u_mut.u_apply.npkt_q);
      assume (u_orig.u_apply.pend_q == u_mut.u_apply.pend_q);
      assume (u_orig.u_apply.single_q == u_mut.u_apply.single_q);
      assume (u_orig.u_apply.tail_first_q == u_mut.u_apply.tail_first_q);
      assume (u_orig.u_apply.tail_last_q == u_mut.u_apply.tail_last_q);
      assume (u_orig.u_apply.valid_q == u_mut.u_apply.valid_q);
      assume (u_orig.u_desc.an_wr_addr == u_mut.u_desc.an_wr_addr);
      assume (u_orig.u_desc.an_wr_en == u_mut.u_desc.an_wr_en);
      assume (u_orig.u_gap.cells_q == u_mut.u_gap.cells_q);
      assume (u_orig.u_gap.head_cells_q == u_mut.u_gap.head_cells_q);
      assume (u_orig.u_gap.head_first_q == u_mut.u_gap.head_first_q);
      assume (u_orig.u_gap.head_last_q == u_mut.u_gap.head_last_q);
      assume (u_orig.u_gap.npkt_q == u_mut.u_gap.npkt_q);
      assume (u_orig.u_gap.pend_q == u_mut.u_gap.pend_q);
      assume (u_orig.u_gap.single_q == u_mut.u_gap.single_q);
      assume (u_orig.u_gap.tail_first_q == u_mut.u_gap.tail_first_q);
      assume (u_orig.u_gap.tail_last_q == u_mut.u_gap.tail_last_q);
      assume (u_orig.u_gap.valid_q == u_mut.u_gap.valid_q);
      assume (u_orig.u_held.cells_q == u_mut.u_held.cells_q);
      assume (u_orig.u_held.head_first_q == u_mut.u_held.head_first_q);
      assume (u_orig.u_held.head_last_q == u_mut.u_held.head_last_q);
      assume (u_orig.u_held.hn_raw_q == u_mut.u_held.hn_raw_q);
      assume (u_orig.u_held.hp_raw_q == u_mut.u_held.hp_raw_q);
      assume (u_orig.u_held.tail_first_q == u_mut.u_held.tail_first_q);
      assume (u_orig.u_held.tail_last_q == u_mut.u_held.tail_last_q);
      assume (u_orig.u_held.u_next_fwd.w1_addr_q == u_mut.u_held.u_next_fwd.w1_addr_q);
      assume (u_orig.u_held.u_next_fwd.w1_data_q == u_mut.u_held.u_next_fwd.w1_data_q);
      assume (u_orig.u_held.u_next_fwd.w1_en_q == u_mut.u_held.u_next_fwd.w1_en_q);
      assume (u_orig.u_held.u_next_fwd.w2_addr_q == u_mut.u_held.u_next_fwd.w2_addr_q);
      assume (u_orig.u_held.u_next_fwd.w2_data_q == u_mut.u_held.u_next_fwd.w2_data_q);
      assume (u_orig.u_held.u_next_fwd.w2_en_q == u_mut.u_held.u_next_fwd.w2_en_q);
      assume (u_orig.u_held.u_next_fwd.w3_addr_q == u_mut.u_held.u_next_fwd.w3_addr_q);
      assume (u_orig.u_held.u_next_fwd.w3_data_q == u_mut.u_held.u_next_fwd.w3_data_q);
      assume (u_orig.u_held.u_next_fwd.w3_en_q == u_mut.u_held.u_next_fwd.w3_en_q);
      assume (u_orig.u_held.u_prev_fwd.w1_addr_q == u_mut.u_held.u_prev_fwd.w1_addr_q);
      assume (u_orig.u_held.u_prev_fwd.w1_data_q == u_mut.u_held.u_prev_fwd.w1_data_q);
      assume (u_orig.u_held.u_prev_fwd.w1_en_q == u_mut.u_held.u_prev_fwd.w1_en_q);
      assume (u_orig.u_held.u_prev_fwd.w2_addr_q == u_mut.u_held.u_prev_fwd.w2_addr_q);
      assume (u_orig.u_held.u_prev_fwd.w2_data_q == u_mut.u_held.u_prev_fwd.w2_data_q);
      assume (u_orig.u_held.u_prev_fwd.w2_en_q == u_mut.u_held.u_prev_fwd.w2_en_q);
      assume (u_orig.u_held.u_prev_fwd.w3_addr_q == u_mut.u_held.u_prev_fwd.w3_addr_q);
      assume (u_orig.u_held.u_prev_fwd.w3_data_q == u_mut.u_held.u_prev_fwd.w3_data_q);
      assume (u_orig.u_held.u_prev_fwd.w3_en_q == u_mut.u_held.u_prev_fwd.w3_en_q);
      assume (u_orig.u_held.valid_q == u_mut.u_held.valid_q);
      assume (u_orig.u_order.ahead_q == u_mut.u_order.ahead_q);
      assume (u_orig.u_order.before_q == u_mut.u_order.before_q);
      assume (u_orig.u_order.chan_q == u_mut.u_order.chan_q);
      assume (u_orig.u_order.done_q == u_mut.u_order.done_q);
      assume (u_orig.u_order.drop_q == u_mut.u_order.drop_q);
      assume (u_orig.u_order.from_gap_q == u_mut.u_order.from_gap_q);
      assume (u_orig.u_order.list_q == u_mut.u_order.list_q);
      assume (u_orig.u_order.map_list_q == u_mut.u_order.map_list_q);
      assume (u_orig.u_order.map_valid_q == u_mut.u_order.map_valid_q);
      assume (u_orig.u_order.open_q == u_mut.u_order.open_q);
      assume (u_orig.u_order.ready_q == u_mut.u_order.ready_q);
      assume (u_orig.u_order.zero_q == u_mut.u_order.zero_q);
      assume (u_orig.u_release.u_free_queue.count_q == u_mut.u_release.u_free_queue.count_q);
      assume (u_orig.u_release.u_free_queue.in_ready_q == u_mut.u_release.u_free_queue.in_ready_q);
      assume (u_orig.u_release.u_free_queue.out_data_q == u_mut.u_release.u_free_queue.out_data_q);
      assume (u_orig.u_release.u_free_queue.out_valid_q == u_mut.u_release.u_free_queue.out_valid_q);
      assume (u_orig.u_release.u_free_queue.rd_ptr_q == u_mut.u_release.u_free_queue.rd_ptr_q);
      assume (u_orig.u_release.u_free_queue.ring_count_q == u_mut.u_release.u_free_queue.ring_count_q);
      assume (u_orig.u_release.u_free_queue.wr_ptr_q == u_mut.u_release.u_free_queue.wr_ptr_q);
      for (i = 0; i < 3; i = i + 1) begin
        assume (u_orig.u_release.u_free_queue.ring[i] == u_mut.u_release.u_free_queue.ring[i]);
      end
    end
  end

  // ram read data is free and the same in both copies, which is sound
  // because the helpers below prove that both copies issue the same requests
  always @(*) begin
    assume (u_orig.u_desc.u_apply_next_ram.rd_data == u_mut.u_desc.u_apply_next_ram.rd_data);
    assume (u_orig.u_desc.u_desc_info_ram.rd_data == u_mut.u_desc.u_desc_info_ram.rd_data);
    assume (u_orig.u_desc.u_desc_last_ram.rd_data == u_mut.u_desc.u_desc_last_ram.rd_data);
    assume (u_orig.u_desc.u_epoch_ram.rd_data == u_mut.u_desc.u_epoch_ram.rd_data);
    assume (u_orig.u_held.u_held_next_ram.rd_data == u_mut.u_held.u_held_next_ram.rd_data);
    assume (u_orig.u_held.u_held_prev_ram.rd_data == u_mut.u_held.u_held_prev_ram.rd_data);
  end

  // every output after the first cycle
  always @(*) begin
    if (!first_q) begin
      assert (pb_lop_ready_orig == pb_lop_ready_mut);
      assert (fw_pkt_orig == fw_pkt_mut);
      assert (pb_chan_ready_orig == pb_chan_ready_mut);
      assert (pb_pop_ready_orig == pb_pop_ready_mut);
      assert (job_valid_orig == job_valid_mut);
      assert (job_first_orig == job_first_mut);
      assert (job_last_orig == job_last_mut);
      assert (job_chan_orig == job_chan_mut);
      assert (job_seq_orig == job_seq_mut);
      assert (job_mcnt_orig == job_mcnt_mut);
      assert (job_epoch_orig == job_epoch_mut);
      assert (hn_wr_en_orig == hn_wr_en_mut);
      assert (hn_wr_addr_orig == hn_wr_addr_mut);
      assert (hn_wr_data_orig == hn_wr_data_mut);
      assert (an_wr_en_orig == an_wr_en_mut);
      assert (an_wr_addr_orig == an_wr_addr_mut);
      assert (an_wr_data_orig == an_wr_data_mut);
      assert (op_spl_valid_orig == op_spl_valid_mut);
      assert (op_spl_kind_orig == op_spl_kind_mut);
      assert (op_spl_head_first_orig == op_spl_head_first_mut);
      assert (op_spl_head_last_orig == op_spl_head_last_mut);
      assert (op_spl_tail_last_orig == op_spl_tail_last_mut);
      assert (op_spl_cells_orig == op_spl_cells_mut);
      assert (pb_gap_idle_orig == pb_gap_idle_mut);
      assert (pb_gap_opened_orig == pb_gap_opened_mut);
    end
  end

  // induction helpers: equal state apart from p1_chan_q
  always @(*) begin
    assert (u_orig.an_wr_word == u_mut.an_wr_word);
    assert (u_orig.b_chan_q == u_mut.b_chan_q);
    assert (u_orig.b_code_q == u_mut.b_code_q);
    assert (u_orig.b_epoch_q == u_mut.b_epoch_q);
    assert (u_orig.b_fw_cells_q == u_mut.b_fw_cells_q);
    assert (u_orig.b_fw_hit_q == u_mut.b_fw_hit_q);
    assert (u_orig.b_fw_last_q == u_mut.b_fw_last_q);
    assert (u_orig.b_pkt_q == u_mut.b_pkt_q);
    assert (u_orig.b_slot_q == u_mut.b_slot_q);
    assert (u_orig.b_valid_q == u_mut.b_valid_q);
    assert (u_orig.c_cells_q == u_mut.c_cells_q);
    assert (u_orig.c_chan_q == u_mut.c_chan_q);
    assert (u_orig.c_code_q == u_mut.c_code_q);
    assert (u_orig.c_epoch_q == u_mut.c_epoch_q);
    assert (u_orig.c_last_q == u_mut.c_last_q);
    assert (u_orig.c_pkt_q == u_mut.c_pkt_q);
    assert (u_orig.c_slot_q == u_mut.c_slot_q);
    assert (u_orig.c_valid_q == u_mut.c_valid_q);
    assert (u_orig.gap_idle_q == u_mut.gap_idle_q);
    assert (u_orig.gap_opened_q == u_mut.gap_opened_q);
    assert (u_orig.lop_ready_q == u_mut.lop_ready_q);
    assert (u_orig.p1_first_q == u_mut.p1_first_q);
    assert (u_orig.p1_fwd_q == u_mut.p1_fwd_q);
    assert (u_orig.p1_fwd_word_q == u_mut.p1_fwd_word_q);
    assert (u_orig.p1_gap_q == u_mut.p1_gap_q);
    assert (u_orig.p1_last_q == u_mut.p1_last_q);
    assert (u_orig.p1_list_q == u_mut.p1_list_q);
    assert (u_orig.p1_more_q == u_mut.p1_more_q);
    assert (u_orig.p1_valid_q == u_mut.p1_valid_q);
    assert (u_orig.pop_ready_q == u_mut.pop_ready_q);
    assert (u_orig.u_apply.cells_q == u_mut.u_apply.cells_q);
    assert (u_orig.u_apply.head_cells_q == u_mut.u_apply.head_cells_q);
    assert (u_orig.u_apply.head_first_q == u_mut.u_apply.head_first_q);
    assert (u_orig.u_apply.head_last_q == u_mut.u_apply.head_last_q);
    assert (u_orig.u_apply.npkt_q == u_mut.u_apply.npkt_q);
    assert (u_orig.u_apply.pend_q == u_mut.u_apply.pend_q);
    assert (u_orig.u_apply.single_q == u_mut.u_apply.single_q);
    assert (u_orig.u_apply.tail_first_q == u_mut.u_apply.tail_first_q);
    assert (u_orig.u_apply.tail_last_q == u_mut.u_apply.tail_last_q);
    assert (u_orig.u_apply.valid_q == u_mut.u_apply.valid_q);
    assert (u_orig.u_desc.an_wr_addr == u_mut.u_desc.an_wr_addr);
    assert (u_orig.u_desc.an_wr_en == u_mut.u_desc.an_wr_en);
    assert (u_orig.u_gap.cells_q == u_mut.u_gap.cells_q);
    assert (u_orig.u_gap.head_cells_q == u_mut.u_gap.head_cells_q);
    assert (u_orig.u_gap.head_first_q == u_mut.u_gap.head_first_q);
    assert (u_orig.u_gap.head_last_q == u_mut.u_gap.head_last_q);
    assert (u_orig.u_gap.npkt_q == u_mut.u_gap.npkt_q);
    assert (u_orig.u_gap.pend_q == u_mut.u_gap.pend_q);
    assert (u_orig.u_gap.single_q == u_mut.u_gap.single_q);
    assert (u_orig.u_gap.tail_first_q == u_mut.u_gap.tail_first_q);
    assert (u_orig.u_gap.tail_last_q == u_mut.u_gap.tail_last_q);
    assert (u_orig.u_gap.valid_q == u_mut.u_gap.valid_q);
    assert (u_orig.u_held.cells_q == u_mut.u_held.cells_q);
    assert (u_orig.u_held.head_first_q == u_mut.u_held.head_first_q);
    assert (u_orig.u_held.head_last_q == u_mut.u_held.head_last_q);
    assert (u_orig.u_held.hn_raw_q == u_mut.u_held.hn_raw_q);
    assert (u_orig.u_held.hp_raw_q == u_mut.u_held.hp_raw_q);
    assert (u_orig.u_held.tail_first_q == u_mut.u_held.tail_first_q);
    assert (u_orig.u_held.tail_last_q == u_mut.u_held.tail_last_q);
    assert (u_orig.u_held.u_next_fwd.w1_addr_q == u_mut.u_held.u_next_fwd.w1_addr_q);
    assert (u_orig.u_held.u_next_fwd.w1_data_q == u_mut.u_held.u_next_fwd.w1_data_q);
    assert (u_orig.u_held.u_next_fwd.w1_en_q == u_mut.u_held.u_next_fwd.w1_en_q);
    assert (u_orig.u_held.u_next_fwd.w2_addr_q == u_mut.u_held.u_next_fwd.w2_addr_q);
    assert (u_orig.u_held.u_next_fwd.w2_data_q == u_mut.u_held.u_next_fwd.w2_data_q);
    assert (u_orig.u_held.u_next_fwd.w2_en_q == u_mut.u_held.u_next_fwd.w2_en_q);
    assert (u_orig.u_held.u_next_fwd.w3_addr_q == u_mut.u_held.u_next_fwd.w3_addr_q);
    assert (u_orig.u_held.u_next_fwd.w3_data_q == u_mut.u_held.u_next_fwd.w3_data_q);
    assert (u_orig.u_held.u_next_fwd.w3_en_q == u_mut.u_held.u_next_fwd.w3_en_q);
    assert (u_orig.u_held.u_prev_fwd.w1_addr_q == u_mut.u_held.u_prev_fwd.w1_addr_q);
    assert (u_orig.u_held.u_prev_fwd.w1_data_q == u_mut.u_held.u_prev_fwd.w1_data_q);
    assert (u_orig.u_held.u_prev_fwd.w1_en_q == u_mut.u_held.u_prev_fwd.w1_en_q);
    assert (u_orig.u_held.u_prev_fwd.w2_addr_q == u_mut.u_held.u_prev_fwd.w2_addr_q);
    assert (u_orig.u_held.u_prev_fwd.w2_data_q == u_mut.u_held.u_prev_fwd.w2_data_q);
    assert (u_orig.u_held.u_prev_fwd.w2_en_q == u_mut.u_held.u_prev_fwd.w2_en_q);
    assert (u_orig.u_held.u_prev_fwd.w3_addr_q == u_mut.u_held.u_prev_fwd.w3_addr_q);
    assert (u_orig.u_held.u_prev_fwd.w3_data_q == u_mut.u_held.u_prev_fwd.w3_data_q);
    assert (u_orig.u_held.u_prev_fwd.w3_en_q == u_mut.u_held.u_prev_fwd.w3_en_q);
    assert (u_orig.u_held.valid_q == u_mut.u_held.valid_q);
    assert (u_orig.u_order.ahead_q == u_mut.u_order.ahead_q);
    assert (u_orig.u_order.before_q == u_mut.u_order.before_q);
    assert (u_orig.u_order.chan_q == u_mut.u_order.chan_q);
    assert (u_orig.u_order.done_q == u_mut.u_order.done_q);
    assert (u_orig.u_order.drop_q == u_mut.u_order.drop_q);
    assert (u_orig.u_order.from_gap_q == u_mut.u_order.from_gap_q);
    assert (u_orig.u_order.list_q == u_mut.u_order.list_q);
    assert (u_orig.u_order.map_list_q == u_mut.u_order.map_list_q);
    assert (u_orig.u_order.map_valid_q == u_mut.u_order.map_valid_q);
    assert (u_orig.u_order.open_q == u_mut.u_order.open_q);
    assert (u_orig.u_order.ready_q == u_mut.u_order.ready_q);
    assert (u_orig.u_order.zero_q == u_mut.u_order.zero_q);
    assert (u_orig.u_release.u_free_queue.count_q == u_mut.u_release.u_free_queue.count_q);
    assert (u_orig.u_release.u_free_queue.in_ready_q == u_mut.u_release.u_free_queue.in_ready_q);
    assert (u_orig.u_release.u_free_queue.out_data_q == u_mut.u_release.u_free_queue.out_data_q);
    assert (u_orig.u_release.u_free_queue.out_valid_q == u_mut.u_release.u_free_queue.out_valid_q);
    assert (u_orig.u_release.u_free_queue.rd_ptr_q == u_mut.u_release.u_free_queue.rd_ptr_q);
    assert (u_orig.u_release.u_free_queue.ring_count_q == u_mut.u_release.u_free_queue.ring_count_q);
    assert (u_orig.u_release.u_free_queue.wr_ptr_q == u_mut.u_release.u_free_queue.wr_ptr_q);
    for (i = 0; i < 3; i = i + 1) begin
      assert (u_orig.u_release.u_free_queue.ring[i] == u_mut.u_release.u_free_queue.ring[i]);
    end
    assert (u_orig.u_desc.u_apply_next_ram.rd_en == u_mut.u_desc.u_apply_next_ram.rd_en);
    assert (!u_orig.u_desc.u_apply_next_ram.rd_en || u_orig.u_desc.u_apply_next_ram.rd_addr == u_mut.u_desc.u_apply_next_ram.rd_addr);
    assert (u_orig.u_desc.u_apply_next_ram.wr_en == u_mut.u_desc.u_apply_next_ram.wr_en);
    assert (!u_orig.u_desc.u_apply_next_ram.wr_en || u_orig.u_desc.u_apply_next_ram.wr_addr == u_mut.u_desc.u_apply_next_ram.wr_addr);
    assert (!u_orig.u_desc.u_apply_next_ram.wr_en || u_orig.u_desc.u_apply_next_ram.wr_data == u_mut.u_desc.u_apply_next_ram.wr_data);
    assert (u_orig.u_desc.u_desc_info_ram.rd_en == u_mut.u_desc.u_desc_info_ram.rd_en);
    assert (!u_orig.u_desc.u_desc_info_ram.rd_en || u_orig.u_desc.u_desc_info_ram.rd_addr == u_mut.u_desc.u_desc_info_ram.rd_addr);
    assert (u_orig.u_desc.u_desc_info_ram.wr_en == u_mut.u_desc.u_desc_info_ram.wr_en);
    assert (!u_orig.u_desc.u_desc_info_ram.wr_en || u_orig.u_desc.u_desc_info_ram.wr_addr == u_mut.u_desc.u_desc_info_ram.wr_addr);
    assert (!u_orig.u_desc.u_desc_info_ram.wr_en || u_orig.u_desc.u_desc_info_ram.wr_data == u_mut.u_desc.u_desc_info_ram.wr_data);
    assert (u_orig.u_desc.u_desc_last_ram.rd_en == u_mut.u_desc.u_desc_last_ram.rd_en);
    assert (!u_orig.u_desc.u_desc_last_ram.rd_en || u_orig.u_desc.u_desc_last_ram.rd_addr == u_mut.u_desc.u_desc_last_ram.rd_addr);
    assert (u_orig.u_desc.u_desc_last_ram.wr_en == u_mut.u_desc.u_desc_last_ram.wr_en);
    assert (!u_orig.u_desc.u_desc_last_ram.wr_en || u_orig.u_desc.u_desc_last_ram.wr_addr == u_mut.u_desc.u_desc_last_ram.wr_addr);
    assert (!u_orig.u_desc.u_desc_last_ram.wr_en || u_orig.u_desc.u_desc_last_ram.wr_data == u_mut.u_desc.u_desc_last_ram.wr_data);
    assert (u_orig.u_desc.u_epoch_ram.rd_en == u_mut.u_desc.u_epoch_ram.rd_en);
    assert (!u_orig.u_desc.u_epoch_ram.rd_en || u_orig.u_desc.u_epoch_ram.rd_addr == u_mut.u_desc.u_epoch_ram.rd_addr);
    assert (u_orig.u_desc.u_epoch_ram.wr_en == u_mut.u_desc.u_epoch_ram.wr_en);
    assert (!u_orig.u_desc.u_epoch_ram.wr_en || u_orig.u_desc.u_epoch_ram.wr_addr == u_mut.u_desc.u_epoch_ram.wr_addr);
    assert (!u_orig.u_desc.u_epoch_ram.wr_en || u_orig.u_desc.u_epoch_ram.wr_data == u_mut.u_desc.u_epoch_ram.wr_data);
    assert (u_orig.u_held.u_held_next_ram.rd_en == u_mut.u_held.u_held_next_ram.rd_en);
    assert (!u_orig.u_held.u_held_next_ram.rd_en || u_orig.u_held.u_held_next_ram.rd_addr == u_mut.u_held.u_held_next_ram.rd_addr);
    assert (u_orig.u_held.u_held_next_ram.wr_en == u_mut.u_held.u_held_next_ram.wr_en);
    assert (!u_orig.u_held.u_held_next_ram.wr_en || u_orig.u_held.u_held_next_ram.wr_addr == u_mut.u_held.u_held_next_ram.wr_addr);
    assert (!u_orig.u_held.u_held_next_ram.wr_en || u_orig.u_held.u_held_next_ram.wr_data == u_mut.u_held.u_held_next_ram.wr_data);
    assert (u_orig.u_held.u_held_prev_ram.rd_en == u_mut.u_held.u_held_prev_ram.rd_en);
    assert (!u_orig.u_held.u_held_prev_ram.rd_en || u_orig.u_held.u_held_prev_ram.rd_addr == u_mut.u_held.u_held_prev_ram.rd_addr);
    assert (u_orig.u_held.u_held_prev_ram.wr_en == u_mut.u_held.u_held_prev_ram.wr_en);
    assert (!u_orig.u_held.u_held_prev_ram.wr_en || u_orig.u_held.u_held_prev_ram.wr_addr == u_mut.u_held.u_held_prev_ram.wr_addr);
    assert (!u_orig.u_held.u_held_prev_ram.wr_en || u_orig.u_held.u_held_prev_ram.wr_data == u_mut.u_held.u_held_prev_ram.wr_data);
  end

  // the mutant resets the channel of the second pop cycle to all ones.
  // The channel is loaded with every pop and read only while p1_valid_q is
  // set, so the copies agree on it whenever it is read.
  always @(*) begin
    assert (!u_orig.p1_valid_q || u_orig.p1_chan_q == u_mut.p1_chan_q);
  end

endmodule

// the ram wrapper without contents, whose read data the solver leaves free
module aw_ram_1r1w #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire rd_en,
    input wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data,
    input wire wr_en,
    input wire [ADDR_WIDTH-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data
);
endmodule
