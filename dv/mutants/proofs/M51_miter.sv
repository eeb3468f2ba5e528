// generated from the RTL by dv/mutants/proofs/gen_miter.py with 'python3 gen_miter.py M51' in that folder, do not edit
module M51_miter (
    input wire clk,
    input wire en,
    input wire we,
    input wire [6:0] addr,
    input wire [39:0] wdata
);

  // outputs of both copies
  wire [39:0] rdata_orig;
  wire [39:0] rdata_mut;

  aw_ram_1rw #(
      .DEPTH(128),
      .WIDTH(40)
  ) u_orig (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata_orig)
  );

  aw_ram_1rw_m51 #(
      .DEPTH(128),
      .WIDTH(40)
  ) u_mut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata_mut)
  );

  // the same power-up state in both copies
  reg first_q = 1'b1;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    if (first_q) begin
    end
  end

  // ram read data is free and the same in both copies, which is sound
  // because the helpers below prove that both copies issue the same requests
  always @(*) begin
    assume (u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.rd_out[39:0] == u_mut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.rd_out[39:0]);
  end

  // every output after the first cycle
  always @(*) begin
    if (!first_q) begin
      assert (rdata_orig == rdata_mut);
    end
  end

  // induction helpers: equal state apart from nothing
  always @(*) begin
    assert (u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.ce_in == u_mut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.ce_in);
    assert (!u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.ce_in || u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.addr_in == u_mut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.addr_in);
    assert (u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.we_in == u_mut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.we_in);
    assert (!u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.we_in || u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.addr_in == u_mut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.addr_in);
    assert (!u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.we_in || u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.wd_in[39:0] == u_mut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.wd_in[39:0]);
  end

  // the mutant writes ones instead of zeros into the pad bits of the macro
  // word above WIDTH. At 128 entries of 40 bits the wrapper uses one
  // 128x64 macro and takes its read data from the low 40 bits of the
  // macro output alone, so the copies need to agree only on those bits.

endmodule

// the ram wrapper without contents, whose read data the solver leaves free
module fakeram7_128x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [6:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);
endmodule
