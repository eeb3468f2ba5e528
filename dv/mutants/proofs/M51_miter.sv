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
  integer i;

  always @(posedge clk) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    if (first_q) begin
      assume (u_orig.g_macro.rdata_rows == u_mut.g_macro.rdata_rows);
      for (i = 0; i < 128; i = i + 1) begin
        assume (u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.u_model.mem[i] == u_mut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.u_model.mem[i]);
      end
    end
  end

  // every output after the first cycle
  always @(*) begin
    if (!first_q) begin
      assert (rdata_orig == rdata_mut);
    end
  end

  // induction helpers: equal state apart from g_macro.rdata_rows, and memory words equal in
  // their low 40 bits
  always @(*) begin
    for (i = 0; i < 128; i = i + 1) begin
      assert (u_orig.g_macro.g_row[0].g_col[0].g_128x64.u_macro.u_model.mem[i][39:0] == u_mut.g_macro.g_row[0].g_col[0].g_128x64.u_macro.u_model.mem[i][39:0]);
    end
  end

  // the mutant writes ones instead of zeros into the pad bits of the macro
  // word above WIDTH. At 128 entries of 40 bits the wrapper uses one
  // 128x64 macro, and the read data is taken from the low 40 bits of the
  // macro output alone, so only the pad bits of the memory and of the
  // output register may differ.
  always @(*) begin
    assert (u_orig.g_macro.rdata_rows[39:0] == u_mut.g_macro.rdata_rows[39:0]);
  end

endmodule
