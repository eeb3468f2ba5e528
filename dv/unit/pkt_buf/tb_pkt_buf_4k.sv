`timescale 1ns / 1ps

module tb_pkt_buf_4k;

  tb_pkt_buf #(.BUF_CELLS(4096)) u_tb ();

endmodule
