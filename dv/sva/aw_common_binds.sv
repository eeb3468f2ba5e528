bind aw_fifo aw_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_aw_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);

bind aw_skid aw_skid_chk #(
    .WIDTH(WIDTH)
) u_aw_skid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);
