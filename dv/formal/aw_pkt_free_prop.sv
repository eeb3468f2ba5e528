module aw_pkt_free_prop (
    input wire clk,
    input wire [2:0] rx_free_take,
    input wire st_spl_valid,
    input wire [2:0] st_spl_first,
    input wire [2:0] st_spl_last,
    input wire [5:0] st_spl_cells,
    input wire [2:0] rd_spl_valid,
    input wire [8:0] rd_spl_first,
    input wire [8:0] rd_spl_last,
    input wire [11:0] rd_spl_cells,
    input wire op_spl_valid,
    input wire [1:0] op_spl_kind,
    input wire [2:0] op_spl_head_first,
    input wire [2:0] op_spl_head_last,
    input wire [2:0] op_spl_tail_last,
    input wire [3:0] op_spl_cells,
    input wire lk_wr_en,
    input wire [2:0] lk_wr_addr,
    input wire [2:0] lk_wr_data,
    input wire hn_wr_en,
    input wire [2:0] hn_wr_addr,
    input wire [5:0] hn_wr_data,
    input wire an_wr_en,
    input wire [2:0] an_wr_addr,
    input wire [5:0] an_wr_data
);

  localparam integer BUF_CELLS = 8;
  localparam integer CELL_W = 3;
  localparam integer NL = 3;
  localparam [1:0] SEG_HELD = 2'd0;
  localparam [1:0] SEG_APPLY = 2'd1;

  // Only line 0 frees drop chains. The lines share one path into the splice
  // and differ only in a fixed priority, and each further requester deepens
  // every step of the search.
  localparam [NL-1:0] DROP_LINES = 3'b001;

  // one reset cycle, then run
  reg init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire [NL-1:0] pb_rx_free_valid;
  wire [NL*CELL_W-1:0] pb_rx_free_cell;
  wire [NL-1:0] rd_spl_grant;
  wire [NL-1:0] rd_valid = rd_spl_valid & DROP_LINES;
  wire op_spl_ready;
  wire [CELL_W:0] pb_used_cells;
  wire pb_watermark;

  aw_pkt_free #(
      .BUF_CELLS(BUF_CELLS)
  ) u_free (
      .clk              (clk),
      .rst_n            (rst_n),
      .pb_rx_free_valid (pb_rx_free_valid),
      .pb_rx_free_cell  (pb_rx_free_cell),
      .rx_free_take     (rx_free_take),
      .st_spl_valid     (st_spl_valid),
      .st_spl_first     (st_spl_first),
      .st_spl_last      (st_spl_last),
      .st_spl_cells     (st_spl_cells),
      .rd_spl_valid     (rd_valid),
      .rd_spl_first     (rd_spl_first),
      .rd_spl_last      (rd_spl_last),
      .rd_spl_cells     (rd_spl_cells),
      .rd_spl_grant     (rd_spl_grant),
      .op_spl_valid     (op_spl_valid),
      .op_spl_kind      (op_spl_kind),
      .op_spl_head_first(op_spl_head_first),
      .op_spl_head_last (op_spl_head_last),
      .op_spl_tail_last (op_spl_tail_last),
      .op_spl_cells     (op_spl_cells),
      .op_spl_ready     (op_spl_ready),
      .lk_wr_en         (lk_wr_en),
      .lk_wr_addr       (lk_wr_addr),
      .lk_wr_data       (lk_wr_data),
      .hn_wr_en         (hn_wr_en),
      .hn_wr_addr       (hn_wr_addr),
      .hn_wr_data       (hn_wr_data),
      .an_wr_en         (an_wr_en),
      .an_wr_addr       (an_wr_addr),
      .an_wr_data       (an_wr_data),
      .pb_used_cells    (pb_used_cells),
      .pb_watermark     (pb_watermark)
  );

  // Link copies as the callers wrote them. An entry is known once written,
  // because the unit's RAMs start from arbitrary contents.
  reg [BUF_CELLS*CELL_W-1:0] link_q;
  reg [BUF_CELLS*2*CELL_W-1:0] held_next_q;
  reg [BUF_CELLS*2*CELL_W-1:0] apply_next_q;
  reg [BUF_CELLS-1:0] link_known_q;
  reg [BUF_CELLS-1:0] held_known_q;
  reg [BUF_CELLS-1:0] apply_known_q;

  // entries are selected by compare, to keep out-of-range selects (and the
  // undefined bits they bring) out of the model
  always @(posedge clk) begin
    for (int entry = 0; entry < BUF_CELLS; entry++) begin
      if (lk_wr_en && (lk_wr_addr == entry)) begin
        link_q[entry*CELL_W+:CELL_W] <= lk_wr_data;
      end
      if (hn_wr_en && (hn_wr_addr == entry)) begin
        held_next_q[entry*2*CELL_W+:2*CELL_W] <= hn_wr_data;
      end
      if (an_wr_en && (an_wr_addr == entry)) begin
        apply_next_q[entry*2*CELL_W+:2*CELL_W] <= an_wr_data;
      end
    end
  end

  function automatic logic [CELL_W-1:0] link_at(input logic [CELL_W-1:0] index);
    link_at = '0;
    for (int entry = 0; entry < BUF_CELLS; entry++) begin
      if (index == entry) begin
        link_at = link_q[entry*CELL_W+:CELL_W];
      end
    end
  endfunction

  function automatic logic [2*CELL_W-1:0] next_at(input logic held, input logic [CELL_W-1:0] index);
    next_at = '0;
    for (int entry = 0; entry < BUF_CELLS; entry++) begin
      if (index == entry) begin
        next_at = held ? held_next_q[entry*2*CELL_W+:2*CELL_W] :
            apply_next_q[entry*2*CELL_W+:2*CELL_W];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_known_q  <= '0;
      held_known_q  <= '0;
      apply_known_q <= '0;
    end else begin
      if (lk_wr_en) begin
        link_known_q[lk_wr_addr] <= 1'b1;
      end
      if (hn_wr_en) begin
        held_known_q[hn_wr_addr] <= 1'b1;
      end
      if (an_wr_en) begin
        apply_known_q[an_wr_addr] <= 1'b1;
      end
    end
  end

  // The cells of a segment as the walker will visit them, from the head
  // chain through the packet links of its kind. A segment is well formed
  // when every link it follows is known, no cell repeats, its tail closes
  // the last chain and its count matches.
  function automatic logic [BUF_CELLS:0] segment_cells(input logic [1:0] kind,
                                                       input logic [CELL_W-1:0] head_first,
                                                       input logic [CELL_W-1:0] head_last,
                                                       input logic [CELL_W-1:0] tail_last,
                                                       input logic [CELL_W:0] count);
    logic [BUF_CELLS-1:0] cells;
    logic ok;
    logic done;
    logic [CELL_W-1:0] cur;
    logic [CELL_W-1:0] chain_first;
    logic [CELL_W-1:0] chain_last;
    logic [2*CELL_W-1:0] next;
    logic [CELL_W:0] seen;
    cells = '0;
    ok = (kind == SEG_HELD) || (kind == SEG_APPLY);
    done = 1'b0;
    cur = head_first;
    chain_first = head_first;
    chain_last = head_last;
    seen = '0;
    next = '0;
    for (int step = 0; step < BUF_CELLS; step++) begin
      if (!done) begin
        if (cells[cur]) begin
          ok = 1'b0;
        end
        cells[cur] = 1'b1;
        seen = seen + 1'b1;
        if (cur == chain_last) begin
          if (cur == tail_last) begin
            done = 1'b1;
          end else begin
            next = next_at(kind == SEG_HELD, chain_first);
            if (!((kind == SEG_HELD) ? held_known_q[chain_first] : apply_known_q[chain_first])) begin
              ok = 1'b0;
            end
            cur = next[CELL_W+:CELL_W];
            chain_first = next[CELL_W+:CELL_W];
            chain_last = next[0+:CELL_W];
          end
        end else begin
          if ((cur == tail_last) || !link_known_q[cur]) begin
            ok = 1'b0;
          end
          cur = link_at(cur);
        end
      end
    end
    return {ok && done && (seen == count), cells};
  endfunction

  // cell states: listed (on the free list), emitted (in the prefetch queue
  // or offered) or in use by a caller
  reg [BUF_CELLS-1:0] listed_q;
  reg [BUF_CELLS-1:0] emitted_q;
  wire [BUF_CELLS-1:0] in_use = ~(listed_q | emitted_q);

  // requests of every source, each well formed over cells in use and
  // apart from the others
  wire [BUF_CELLS:0] st_seg = segment_cells(
      SEG_APPLY, st_spl_first, st_spl_last, st_spl_last, st_spl_cells[CELL_W:0]
  );
  wire [BUF_CELLS:0] op_seg = segment_cells(
      op_spl_kind, op_spl_head_first, op_spl_head_last, op_spl_tail_last, op_spl_cells
  );
  wire [BUF_CELLS:0] rd_seg[NL];
  wire [BUF_CELLS-1:0] req_cells[NL+2];

  for (genvar line = 0; line < NL; line++) begin : g_rd
    assign rd_seg[line] = segment_cells(
        SEG_APPLY,
        rd_spl_first[line*CELL_W+:CELL_W],
        rd_spl_last[line*CELL_W+:CELL_W],
        rd_spl_last[line*CELL_W+:CELL_W],
        rd_spl_cells[line*(CELL_W+1)+:CELL_W+1]
    );
    assign req_cells[line] = rd_valid[line] ? rd_seg[line][BUF_CELLS-1:0] : '0;
  end

  assign req_cells[NL] = st_spl_valid ? st_seg[BUF_CELLS-1:0] : '0;
  assign req_cells[NL+1] = op_spl_valid ? op_seg[BUF_CELLS-1:0] : '0;

  // the granted request
  wire [BUF_CELLS-1:0] splice_cells = st_spl_valid ? req_cells[NL] :
      rd_spl_grant[2] ? req_cells[2] : rd_spl_grant[1] ? req_cells[1] :
      rd_spl_grant[0] ? req_cells[0] : op_spl_ready ? req_cells[NL+1] : '0;

  // walker output and caller takes
  wire [BUF_CELLS-1:0] emit_cell = u_free.emit ? (BUF_CELLS'(1) << u_free.wk_cur_q) : '0;
  logic [BUF_CELLS-1:0] take_cells;
  logic [BUF_CELLS-1:0] offer_cells;
  logic offers_apart;
  logic [2:0] offer_count;
  logic [3:0] emitted_count;
  logic [3:0] use_count;

  always @(*) begin
    take_cells = '0;
    offer_cells = '0;
    offers_apart = 1'b1;
    offer_count = '0;
    for (int line = 0; line < NL; line++) begin
      if (pb_rx_free_valid[line]) begin
        if (offer_cells[pb_rx_free_cell[line*CELL_W+:CELL_W]]) begin
          offers_apart = 1'b0;
        end
        offer_cells[pb_rx_free_cell[line*CELL_W+:CELL_W]] = 1'b1;
        offer_count = offer_count + 1'b1;
        if (rx_free_take[line]) begin
          take_cells[pb_rx_free_cell[line*CELL_W+:CELL_W]] = 1'b1;
        end
      end
    end
    emitted_count = '0;
    use_count = '0;
    for (int index = 0; index < BUF_CELLS; index++) begin
      emitted_count = emitted_count + emitted_q[index];
      use_count = use_count + in_use[index];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q  <= '1;
      emitted_q <= '0;
    end else begin
      listed_q  <= (listed_q & ~emit_cell) | splice_cells;
      emitted_q <= (emitted_q | emit_cell) & ~take_cells;
    end
  end

  // callers
  always @(*) begin
    if (rst_n) begin
      assume ((rx_free_take & ~pb_rx_free_valid) == '0);
      if (st_spl_valid) begin
        assume (st_spl_cells[5:CELL_W+1] == '0);
        assume (st_seg[BUF_CELLS] && ((st_seg[BUF_CELLS-1:0] & ~in_use) == '0));
      end
      for (int line = 0; line < NL; line++) begin
        if (rd_valid[line]) begin
          assume (rd_seg[line][BUF_CELLS] && ((rd_seg[line][BUF_CELLS-1:0] & ~in_use) == '0));
        end
      end
      if (op_spl_valid) begin
        assume (op_seg[BUF_CELLS] && ((op_seg[BUF_CELLS-1:0] & ~in_use) == '0));
      end
      for (int first = 0; first < NL + 2; first++) begin
        for (int second = first + 1; second < NL + 2; second++) begin
          assume ((req_cells[first] & req_cells[second]) == '0);
        end
      end

      // links are written only for cells a caller holds and has not offered back
      if (lk_wr_en) begin
        assume (in_use[lk_wr_addr] && !req_cells[0][lk_wr_addr] && !req_cells[1][lk_wr_addr] &&
                !req_cells[2][lk_wr_addr] && !req_cells[3][lk_wr_addr] &&
                !req_cells[4][lk_wr_addr]);
      end
      if (hn_wr_en) begin
        assume (in_use[hn_wr_addr] && !req_cells[0][hn_wr_addr] && !req_cells[1][hn_wr_addr] &&
                !req_cells[2][hn_wr_addr] && !req_cells[3][hn_wr_addr] &&
                !req_cells[4][hn_wr_addr]);
      end
      if (an_wr_en) begin
        assume (in_use[an_wr_addr] && !req_cells[0][an_wr_addr] && !req_cells[1][an_wr_addr] &&
                !req_cells[2][an_wr_addr] && !req_cells[3][an_wr_addr] &&
                !req_cells[4][an_wr_addr]);
      end
    end
  end

  // a waiting request holds
  reg [NL-1:0] rd_wait_q;
  reg [NL*CELL_W-1:0] rd_first_q;
  reg [NL*CELL_W-1:0] rd_last_q;
  reg [NL*(CELL_W+1)-1:0] rd_cells_q;
  reg op_wait_q;
  reg [1:0] op_kind_q;
  reg [3*CELL_W-1:0] op_ends_q;
  reg [CELL_W:0] op_cells_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= '0;
      op_wait_q <= 1'b0;
    end else begin
      rd_wait_q <= rd_valid & ~rd_spl_grant;
      op_wait_q <= op_spl_valid && !op_spl_ready;
    end
  end

  always @(posedge clk) begin
    rd_first_q <= rd_spl_first;
    rd_last_q <= rd_spl_last;
    rd_cells_q <= rd_spl_cells;
    op_kind_q <= op_spl_kind;
    op_ends_q <= {op_spl_head_first, op_spl_head_last, op_spl_tail_last};
    op_cells_q <= op_spl_cells;
  end

  always @(*) begin
    if (rst_n) begin
      for (int line = 0; line < NL; line++) begin
        if (rd_wait_q[line]) begin
          assume (rd_valid[line]);
          assume (rd_spl_first[line*CELL_W+:CELL_W] == rd_first_q[line*CELL_W+:CELL_W]);
          assume (rd_spl_last[line*CELL_W+:CELL_W] == rd_last_q[line*CELL_W+:CELL_W]);
          assume (rd_spl_cells[line*(CELL_W+1)+:CELL_W+1] ==
                  rd_cells_q[line*(CELL_W+1)+:CELL_W+1]);
        end
      end
      if (op_wait_q) begin
        assume (op_spl_valid);
        assume (op_spl_kind == op_kind_q);
        assume ({op_spl_head_first, op_spl_head_last, op_spl_tail_last} == op_ends_q);
        assume (op_spl_cells == op_cells_q);
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
      // the walker hands out only listed cells, each once
      if (u_free.emit) begin
        assert (listed_q[u_free.wk_cur_q]);
      end

      // every offer is a handed out cell, and no cell is offered twice
      assert ((offer_cells & ~emitted_q) == '0);
      assert (offers_apart);

      // nothing is lost between the walker and the offers
      assert (emitted_count == u_free.pf_count + offer_count);

      // an empty list holds no cell
      if (!u_free.wk_valid_q) begin
        assert (listed_q == '0);
      end

      // occupancy
      assert (pb_used_cells == use_count);
    end
  end

  // the walker restarts an empty list, moves to a later segment, and enters
  // a later packet of a held segment
  always @(*) begin
    if (rst_n) begin
      cover (!u_free.wk_valid_q && u_free.spl_fire);
      cover (u_free.rd_fnext_q);
      cover (u_free.rd_pnext_q && (u_free.wk_kind_q == SEG_HELD));
    end
  end

endmodule
