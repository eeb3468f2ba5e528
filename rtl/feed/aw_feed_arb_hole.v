module aw_feed_arb_hole (
    input wire clk,
    input wire rst_n,
    input wire [31:0] sel_s1,
    input wire [63:0] time_s1,
    input wire [63:0] head_time_s1,
    input wire [10:0] s_lo_s1,
    input wire [31:0] thr_gap,
    input wire [32:0] thr_ptp,
    input wire [4:0] chan_s2,
    input wire [10:0] s_lo_s2,
    input wire [10:0] hp_lo_s2,
    input wire line_b_s2,
    input wire [63:0] time_s2,
    input wire do_clear_s2,
    input wire do_drop_s2,
    input wire do_inc_s2,
    input wire do_fill_s2,
    input wire do_reveal_s2,
    output wire front_valid_s2,
    output wire front_single_s2,
    output wire front_line_b_s2,
    output wire front_late_s2,
    output wire front_due_s2,
    output wire front_head_past_s2,
    output wire [63:0] front_req_time_s2,
    output wire [10:0] front_hi_s2,
    output wire next_valid_s2,
    output wire [10:0] next_lo_s2,
    output wire loading_s2,
    output wire in_hole_s2,
    output wire split_s2,
    output wire full_s2,
    output wire [2047:0] front_time_flat,
    output wire [31:0] front_valid,
    output wire [31:0] front_loading
);

  `include "aw_defs.vh"
  `include "aw_feed_arith.vh"

  localparam integer NC = AW_N_CHAN;
  localparam integer NR = AW_HOLE_PER_CHAN;
  localparam integer OW = AW_HOLE_OFS_W;
  localparam integer IW = AW_HOLE_IDX_W;
  localparam integer TW = AW_TIME_W + 1;
  localparam [OW-1:0] OFS_ONE = {{(OW - 1) {1'b0}}, 1'b1};

  integer i;
  integer j;

  // records of every channel, kept in sequence order from index 0
  reg [NR-1:0] v_q[0:NC-1];
  reg [NR*OW-1:0] lo_q[0:NC-1];
  reg [NR*OW-1:0] hi_q[0:NC-1];
  reg [NR*IW-1:0] t_q[0:NC-1];
  reg [NR-1:0] tfree_q[0:NC-1];
  reg [AW_TIME_W-1:0] ftime_q[0:NC-1];
  reg [NC-1:0] fline_q;
  reg [NC-1:0] load_q;

  // s1 select
  reg [NR-1:0] v_s1;
  reg [NR*OW-1:0] lo_s1;
  reg [NR*OW-1:0] hi_s1;
  reg [NR*IW-1:0] t_s1;
  reg [NR-1:0] tfree_s1;
  reg [AW_TIME_W-1:0] ftime_s1;

  reg [NR-1:0] v_s2;
  reg [NR*OW-1:0] lo_s2;
  reg [NR*OW-1:0] hi_s2;
  reg [NR*IW-1:0] t_s2;
  reg [NR-1:0] tfree_s2;
  reg fline_s2;
  reg load_s2;
  reg [32:0] age_lo_s2;
  reg [32:0] age_hi_s2;
  reg [32:0] head_lo_s2;
  reg [32:0] head_hi_s2;
  reg [32:0] req_lo_s2;
  reg [31:0] req_hi_s2;

  always @(*) begin
    v_s1 = {NR{1'b0}};
    lo_s1 = {NR * OW{1'b0}};
    hi_s1 = {NR * OW{1'b0}};
    t_s1 = {NR * IW{1'b0}};
    tfree_s1 = {NR{1'b0}};
    ftime_s1 = {AW_TIME_W{1'b0}};
    for (i = 0; i < NC; i = i + 1) begin
      v_s1 = v_s1 | (v_q[i] & {NR{sel_s1[i]}});
      lo_s1 = lo_s1 | (lo_q[i] & {NR * OW{sel_s1[i]}});
      hi_s1 = hi_s1 | (hi_q[i] & {NR * OW{sel_s1[i]}});
      t_s1 = t_s1 | (t_q[i] & {NR * IW{sel_s1[i]}});
      tfree_s1 = tfree_s1 | (tfree_q[i] & {NR{sel_s1[i]}});
      ftime_s1 = ftime_s1 | (ftime_q[i] & {AW_TIME_W{sel_s1[i]}});
    end
  end

  // s1: search. Every record lies in [E, E + 1023], so 11-bit differences
  // order them.
  reg [NR-1:0] in_s1;
  reg [NR-1:0] eq_lo_s1;
  reg [NR-1:0] eq_hi_s1;
  reg [OW-1:0] diff_lo;
  reg [OW-1:0] diff_hi;
  reg [IW-1:0] alloc_s1;
  reg alloc_found_s1;

  always @(*) begin
    for (j = 0; j < NR; j = j + 1) begin
      diff_lo = s_lo_s1 - lo_s1[j*OW+:OW];
      diff_hi = hi_s1[j*OW+:OW] - s_lo_s1;
      in_s1[j] = v_s1[j] && !diff_lo[OW-1] && !diff_hi[OW-1];
      eq_lo_s1[j] = (diff_lo == {OW{1'b0}});
      eq_hi_s1[j] = (diff_hi == {OW{1'b0}});
    end

    alloc_s1 = {IW{1'b0}};
    alloc_found_s1 = 1'b0;
    for (j = NR - 1; j >= 0; j = j - 1) begin
      if (tfree_s1[j]) begin
        alloc_s1 = j[IW-1:0];
        alloc_found_s1 = 1'b1;
      end
    end
  end

  reg [NR-1:0] in_rec;
  reg [NR-1:0] eq_lo;
  reg [NR-1:0] eq_hi;
  reg [IW-1:0] alloc;
  reg alloc_found;

  always @(posedge clk) begin
    v_s2 <= v_s1;
    lo_s2 <= lo_s1;
    hi_s2 <= hi_s1;
    t_s2 <= t_s1;
    tfree_s2 <= tfree_s1;
    in_rec <= in_s1;
    eq_lo <= eq_lo_s1;
    eq_hi <= eq_hi_s1;
    alloc <= alloc_s1;
    alloc_found <= alloc_found_s1;
    fline_s2 <= |(fline_q & sel_s1);
    load_s2 <= |(load_q & sel_s1);
    age_lo_s2 <= sub_fast(time_s1[31:0], ftime_s1[31:0]);
    age_hi_s2 <= sub_fast(time_s1[63:32], ftime_s1[63:32]);
    head_lo_s2 <= sub_fast(head_time_s1[31:0], ftime_s1[31:0]);
    head_hi_s2 <= sub_fast(head_time_s1[63:32], ftime_s1[63:32]);
    req_lo_s2 <= {1'b0, ftime_s1[31:0]} + {1'b0, thr_ptp[31:0]};
    req_hi_s2 <= ftime_s1[63:32] + {31'd0, thr_ptp[32]};
  end

  // s2: the record that holds S, the records above it and the first free one
  reg [NR-1:0] above;
  reg [NR-1:0] app;
  reg [OW-1:0] k_hi;
  reg [IW-1:0] k_t;
  reg [NR-1:0] ref_k;
  reg [NR-1:0] ref_0;

  always @(*) begin
    k_hi = {OW{1'b0}};
    k_t  = {IW{1'b0}};
    for (j = 0; j < NR; j = j + 1) begin
      k_hi = k_hi | (hi_s2[j*OW+:OW] & {OW{in_rec[j]}});
      k_t  = k_t | (t_s2[j*IW+:IW] & {IW{in_rec[j]}});
    end
    above[0] = 1'b0;
    app[0]   = !v_s2[0];
    for (j = 1; j < NR; j = j + 1) begin
      above[j] = above[j-1] | in_rec[j-1];
      app[j]   = !v_s2[j] && v_s2[j-1];
    end

    // a freed time slot must not be named by another record
    for (j = 0; j < NR; j = j + 1) begin
      ref_k[j] = v_s2[j] && !in_rec[j] && (t_s2[j*IW+:IW] == k_t);
      ref_0[j] = v_s2[j] && (j != 0) && (t_s2[j*IW+:IW] == t_s2[0+:IW]);
    end
  end

  wire fill_both;
  wire fill_lo;
  wire fill_hi;
  wire [OW-1:0] s_inc;
  wire [OW-1:0] s_dec;

  assign fill_both = |(in_rec & eq_lo & eq_hi);
  assign fill_lo = |(in_rec & eq_lo);
  assign fill_hi = |(in_rec & eq_hi);
  assign s_inc = s_lo_s2 + OFS_ONE;
  assign s_dec = s_lo_s2 - OFS_ONE;

  assign in_hole_s2 = |in_rec;
  assign split_s2 = !fill_lo && !fill_hi;
  assign full_s2 = v_s2[NR-1];
  assign front_valid_s2 = v_s2[0];
  assign front_single_s2 = (lo_s2[0+:OW] == hi_s2[0+:OW]);
  assign front_hi_s2 = hi_s2[0+:OW];
  assign front_line_b_s2 = fline_s2;
  assign next_valid_s2 = v_s2[1];
  assign next_lo_s2 = lo_s2[OW+:OW];
  assign loading_s2 = load_s2;

  // age of the front hole at the slot's time (a packet's ingress time, or
  // ptp_time for a declaration slot) and at the intake head's ingress time,
  // both halves joined
  wire age_hi_zero;
  wire head_hi_zero;
  assign age_hi_zero = ((age_hi_s2 == 33'd0) && !age_lo_s2[32]) ||
      ((age_hi_s2 == 33'd1) && age_lo_s2[32]);
  assign head_hi_zero = ((head_hi_s2 == 33'd0) && !head_lo_s2[32]) ||
      ((head_hi_s2 == 33'd1) && head_lo_s2[32]);
  assign front_late_s2 = !age_hi_zero || (age_lo_s2[31:0] > thr_gap);
  assign front_due_s2 = !age_hi_zero || ({1'b0, age_lo_s2[31:0]} > thr_ptp);
  assign front_head_past_s2 = !head_hi_zero || ({1'b0, head_lo_s2[31:0]} > thr_ptp);

  // first request time of the front hole: reveal time plus GAP_TIMER plus the
  // declaration slack
  assign front_req_time_s2 = {req_hi_s2 + {31'd0, req_lo_s2[32]}, req_lo_s2[31:0]};

  // s2: next records of the channel
  reg [NR-1:0] v_new;
  reg [NR*OW-1:0] lo_new;
  reg [NR*OW-1:0] hi_new;
  reg [NR*IW-1:0] t_new;
  reg [NR-1:0] tfree_new;

  always @(*) begin
    v_new = v_s2;
    lo_new = lo_s2;
    hi_new = hi_s2;
    t_new = t_s2;
    tfree_new = tfree_s2;
    if (do_clear_s2) begin
      v_new = {NR{1'b0}};
      tfree_new = {NR{1'b1}};
    end else if (do_drop_s2) begin
      v_new  = {1'b0, v_s2[NR-1:1]};
      lo_new = {{OW{1'b0}}, lo_s2[NR*OW-1:OW]};
      hi_new = {{OW{1'b0}}, hi_s2[NR*OW-1:OW]};
      t_new  = {{IW{1'b0}}, t_s2[NR*IW-1:IW]};
      if (ref_0 == {NR{1'b0}}) begin
        tfree_new[t_s2[0+:IW]] = 1'b1;
      end
    end else if (do_inc_s2) begin
      lo_new[0+:OW] = lo_s2[0+:OW] + OFS_ONE;
    end else if (do_reveal_s2) begin
      for (j = 0; j < NR; j = j + 1) begin
        if (app[j]) begin
          v_new[j] = 1'b1;
          lo_new[j*OW+:OW] = hp_lo_s2;
          hi_new[j*OW+:OW] = s_dec;
          t_new[j*IW+:IW] = alloc;
        end
      end
      tfree_new[alloc] = 1'b0;
    end else if (do_fill_s2) begin
      for (j = 0; j < NR; j = j + 1) begin
        if (fill_both) begin
          // remove record k
          if (above[j] || in_rec[j]) begin
            v_new[j] = (j < NR - 1) ? v_s2[(j+1)%NR] : 1'b0;
            lo_new[j*OW+:OW] = lo_s2[((j+1)%NR)*OW+:OW];
            hi_new[j*OW+:OW] = hi_s2[((j+1)%NR)*OW+:OW];
            t_new[j*IW+:IW] = t_s2[((j+1)%NR)*IW+:IW];
          end
        end else if (fill_lo) begin
          if (in_rec[j]) begin
            lo_new[j*OW+:OW] = s_inc;
          end
        end else if (fill_hi) begin
          if (in_rec[j]) begin
            hi_new[j*OW+:OW] = s_dec;
          end
        end else begin
          // split record k: the lower part stays at k, the upper part
          // moves in above it
          if (in_rec[j]) begin
            hi_new[j*OW+:OW] = s_dec;
          end else if (above[j] && in_rec[(j+NR-1)%NR]) begin
            v_new[j] = 1'b1;
            lo_new[j*OW+:OW] = s_inc;
            hi_new[j*OW+:OW] = k_hi;
            t_new[j*IW+:IW] = k_t;
          end else if (above[j]) begin
            v_new[j] = v_s2[(j+NR-1)%NR];
            lo_new[j*OW+:OW] = lo_s2[((j+NR-1)%NR)*OW+:OW];
            hi_new[j*OW+:OW] = hi_s2[((j+NR-1)%NR)*OW+:OW];
            t_new[j*IW+:IW] = t_s2[((j+NR-1)%NR)*IW+:IW];
          end
        end
      end
      if (fill_both && (ref_k == {NR{1'b0}})) begin
        tfree_new[k_t] = 1'b1;
      end
    end
  end

  wire upd_s2;
  assign upd_s2 = do_clear_s2 || do_drop_s2 || do_inc_s2 || do_reveal_s2 || do_fill_s2;

  // reveal times: written at s3, and the next front's time read back after
  // its front is dropped
  reg tram_we_q;
  reg [AW_CHAN_W+IW-1:0] tram_waddr_q;
  reg [TW-1:0] tram_wdata_q;
  reg tram_re_q;
  reg [AW_CHAN_W+IW-1:0] tram_raddr_q;
  reg tram_rvalid_q;
  reg [AW_CHAN_W-1:0] tram_rchan_q;
  wire [TW-1:0] tram_rdata;
  wire load_start;
  wire front_new;

  assign load_start = do_drop_s2 && v_s2[1];
  assign front_new  = do_reveal_s2 && !v_s2[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tram_we_q <= 1'b0;
      tram_re_q <= 1'b0;
      tram_rvalid_q <= 1'b0;
    end else begin
      tram_we_q <= do_reveal_s2;
      tram_re_q <= load_start;
      tram_rvalid_q <= tram_re_q;
    end
  end

  always @(posedge clk) begin
    tram_waddr_q <= {chan_s2, alloc};
    tram_wdata_q <= {line_b_s2, time_s2};
    tram_raddr_q <= {chan_s2, t_s2[IW+:IW]};
    tram_rchan_q <= tram_raddr_q[IW+:AW_CHAN_W];
  end

  aw_ram_1r1w #(
      .DEPTH(NC * NR),
      .WIDTH(TW)
  ) u_time_ram (
      .clk(clk),
      .rd_en(tram_re_q),
      .rd_addr(tram_raddr_q),
      .rd_data(tram_rdata),
      .wr_en(tram_we_q),
      .wr_addr(tram_waddr_q),
      .wr_data(tram_wdata_q)
  );

  // record store: the slot's channel is written at s2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fline_q <= {NC{1'b0}};
      load_q  <= {NC{1'b0}};
      for (i = 0; i < NC; i = i + 1) begin
        v_q[i] <= {NR{1'b0}};
        lo_q[i] <= {NR * OW{1'b0}};
        hi_q[i] <= {NR * OW{1'b0}};
        t_q[i] <= {NR * IW{1'b0}};
        tfree_q[i] <= {NR{1'b1}};
        ftime_q[i] <= {AW_TIME_W{1'b0}};
      end
    end else begin
      if (upd_s2) begin
        v_q[chan_s2] <= v_new;
        lo_q[chan_s2] <= lo_new;
        hi_q[chan_s2] <= hi_new;
        t_q[chan_s2] <= t_new;
        tfree_q[chan_s2] <= tfree_new;
      end
      if (front_new) begin
        ftime_q[chan_s2] <= time_s2;
        fline_q[chan_s2] <= line_b_s2;
      end
      if (load_start) begin
        load_q[chan_s2] <= 1'b1;
      end
      if (do_clear_s2) begin
        load_q[chan_s2] <= 1'b0;
      end
      if (tram_rvalid_q) begin
        ftime_q[tram_rchan_q] <= tram_rdata[AW_TIME_W-1:0];
        fline_q[tram_rchan_q] <= tram_rdata[AW_TIME_W];
        load_q[tram_rchan_q]  <= 1'b0;
      end
    end
  end

  genvar chan;
  generate
    for (chan = 0; chan < NC; chan = chan + 1) begin : g_front
      assign front_time_flat[chan*AW_TIME_W+:AW_TIME_W] = ftime_q[chan];
      assign front_valid[chan] = v_q[chan][0];
    end
  endgenerate

  assign front_loading = load_q;

  wire unused_alloc;
  assign unused_alloc = &{1'b0, alloc_found};

endmodule
