module aw_ram_1rw #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [ADDR_WIDTH-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  `include "aw_common.vh"

  // single-port macros of the asap7 platform, none with a write mask
  localparam integer MACRO_COUNT = 15;
  localparam integer MACRO_LANES_MAX = 1;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 2048;
        1: macro_depth = 256;
        2: macro_depth = 256;
        3: macro_depth = 256;
        4: macro_depth = 128;
        5: macro_depth = 64;
        6: macro_depth = 64;
        7: macro_depth = 64;
        8: macro_depth = 64;
        9: macro_depth = 256;
        10: macro_depth = 256;
        11: macro_depth = 512;
        12: macro_depth = 32;
        13: macro_depth = 64;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 39;
        1: macro_width = 256;
        2: macro_width = 32;
        3: macro_width = 34;
        4: macro_width = 64;
        5: macro_width = 256;
        6: macro_width = 21;
        7: macro_width = 25;
        8: macro_width = 28;
        9: macro_width = 128;
        10: macro_width = 64;
        11: macro_width = 8;
        12: macro_width = 46;
        13: macro_width = 20;
        default: macro_width = 22;
      endcase
    end
  endfunction

  // outline in nm, from the macro abstracts
  function integer macro_size_x;
    input integer index;
    begin
      case (index)
        0: macro_size_x = 20330;
        1: macro_size_x = 33250;
        2: macro_size_x = 8360;
        3: macro_size_x = 8930;
        4: macro_size_x = 16720;
        5: macro_size_x = 33250;
        6: macro_size_x = 5510;
        7: macro_size_x = 13110;
        8: macro_size_x = 14630;
        9: macro_size_x = 16720;
        10: macro_size_x = 16720;
        11: macro_size_x = 4180;
        12: macro_size_x = 6080;
        13: macro_size_x = 5320;
        default: macro_size_x = 5890;
      endcase
    end
  endfunction

  function integer macro_size_y;
    input integer index;
    begin
      case (index)
        0: macro_size_y = 166600;
        1: macro_size_y = 84000;
        2: macro_size_y = 42000;
        3: macro_size_y = 42000;
        4: macro_size_y = 21600;
        5: macro_size_y = 46800;
        6: macro_size_y = 11200;
        7: macro_size_y = 6000;
        8: macro_size_y = 6000;
        9: macro_size_y = 84000;
        10: macro_size_y = 42000;
        11: macro_size_y = 42000;
        12: macro_size_y = 11200;
        13: macro_size_y = 11200;
        default: macro_size_y = 11200;
      endcase
    end
  endfunction

  `include "aw_ram_choice.vh"

  generate
    if (DEPTH * WIDTH <= AW_RAM_FLOP_MAX_BITS) begin : g_flop

      // flop array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macro

      localparam integer MACRO = best_choice(DEPTH, WIDTH) / CHOICE_LANE_CODES;
      localparam integer MACRO_DEPTH = macro_depth(MACRO);
      localparam integer MACRO_WIDTH = macro_width(MACRO);
      localparam integer MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_BITS = COLS * MACRO_WIDTH;
      localparam integer ADDR_PAD_WIDTH =
          (ADDR_WIDTH > MACRO_ADDR_WIDTH) ? ADDR_WIDTH : MACRO_ADDR_WIDTH;

      wire [ADDR_PAD_WIDTH-1:0] addr_pad;
      wire [MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [ROW_BITS-1:0] wdata_pad;
      wire [ROWS*ROW_BITS-1:0] rdata_rows;
      wire [ROWS-1:0] row_hit;

      // address and data padding
      if (ADDR_PAD_WIDTH > ADDR_WIDTH) begin : g_addr_pad
        assign addr_pad = {{(ADDR_PAD_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end else begin : g_addr_full
        assign addr_pad = addr;
      end

      if (ROW_BITS > WIDTH) begin : g_wdata_pad
        assign wdata_pad = {{(ROW_BITS - WIDTH) {1'b0}}, wdata};
      end else begin : g_wdata_full
        assign wdata_pad = wdata;
      end

      assign macro_addr = addr_pad[MACRO_ADDR_WIDTH-1:0];

      // row decode and read mux
      if (ROWS > 1) begin : g_rows
        localparam integer ROW_SEL_WIDTH = ADDR_PAD_WIDTH - MACRO_ADDR_WIDTH;

        wire [ROW_SEL_WIDTH-1:0] row_sel;
        reg  [ROW_SEL_WIDTH-1:0] read_row_q;
        genvar row_index;

        assign row_sel = addr_pad[ADDR_PAD_WIDTH-1:MACRO_ADDR_WIDTH];

        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_hit
          assign row_hit[row_index] = (row_sel == row_index);
        end

        always @(posedge clk) begin
          if (en && !we) begin
            read_row_q <= row_sel;
          end
        end

        assign rdata = rdata_rows[read_row_q*ROW_BITS+:WIDTH];
      end else begin : g_one_row
        assign row_hit = 1'b1;
        assign rdata   = rdata_rows[WIDTH-1:0];
      end

      // macro tiles
      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_enable;

        assign tile_enable = en && row_hit[row];

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata;
          wire [MACRO_WIDTH-1:0] tile_rdata;

          assign tile_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
          assign rdata_rows[(row*ROW_BITS)+(col*MACRO_WIDTH)+:MACRO_WIDTH] = tile_rdata;

          case (MACRO)
            0: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            1: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            2: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            3: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            4: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            5: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            6: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            7: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            8: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            9: begin : g_256x128
              fakeram_256x128 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            10: begin : g_256x64
              fakeram_256x64 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            11: begin : g_512x8
              fakeram_512x8 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            12: begin : g_32x46
              fakeram_32x46 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            13: begin : g_64x20
              fakeram_64x20 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            default:
            begin : g_64x22
              fakeram_64x22 u_macro (
                  .clk(clk),
                  .ce_in(tile_enable),
                  .we_in(we),
                  .addr_in(macro_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
          endcase
        end
      end
    end
  endgenerate

endmodule
