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

  // a read and a write of the same address in one cycle return the old data.
  // callers that need the new data forward it themselves.

  `include "aw_common.vh"

  // register file macros of the asap7 platform
  localparam integer MACRO_COUNT = 3;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  // liberty area in um^2, rounded up
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 276;
        1: macro_area = 230;
        default: macro_area = 83;
      endcase
    end
  endfunction

  `include "aw_ram_choice.vh"

  generate
    if (DEPTH * WIDTH <= AW_RAM_FLOP_MAX_BITS) begin : g_flop

      // flop array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;

    end else begin : g_macro

      localparam integer MACRO = best_macro(DEPTH, WIDTH);
      localparam integer MACRO_DEPTH = macro_depth(MACRO);
      localparam integer MACRO_WIDTH = macro_width(MACRO);
      localparam integer MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_BITS = COLS * MACRO_WIDTH;
      localparam integer ADDR_PAD_WIDTH =
          (ADDR_WIDTH > MACRO_ADDR_WIDTH) ? ADDR_WIDTH : MACRO_ADDR_WIDTH;

      wire [ADDR_PAD_WIDTH-1:0] rd_addr_pad;
      wire [ADDR_PAD_WIDTH-1:0] wr_addr_pad;
      wire [MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
      wire [MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
      wire [ROW_BITS-1:0] wr_data_pad;
      wire [ROW_BITS-1:0] wr_mask;
      wire [ROWS*ROW_BITS-1:0] rd_data_rows;
      wire [ROWS-1:0] rd_row_hit;
      wire [ROWS-1:0] wr_row_hit;

      // address and data padding
      if (ADDR_PAD_WIDTH > ADDR_WIDTH) begin : g_addr_pad
        assign rd_addr_pad = {{(ADDR_PAD_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
        assign wr_addr_pad = {{(ADDR_PAD_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
      end else begin : g_addr_full
        assign rd_addr_pad = rd_addr;
        assign wr_addr_pad = wr_addr;
      end

      if (ROW_BITS > WIDTH) begin : g_data_pad
        assign wr_data_pad = {{(ROW_BITS - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_full
        assign wr_data_pad = wr_data;
      end

      assign macro_rd_addr = rd_addr_pad[MACRO_ADDR_WIDTH-1:0];
      assign macro_wr_addr = wr_addr_pad[MACRO_ADDR_WIDTH-1:0];
      assign wr_mask = {ROW_BITS{1'b1}};

      // row decode and read mux
      if (ROWS > 1) begin : g_rows
        localparam integer ROW_SEL_WIDTH = ADDR_PAD_WIDTH - MACRO_ADDR_WIDTH;

        wire [ROW_SEL_WIDTH-1:0] rd_row_sel;
        wire [ROW_SEL_WIDTH-1:0] wr_row_sel;
        reg  [ROW_SEL_WIDTH-1:0] read_row_q;
        genvar row_index;

        assign rd_row_sel = rd_addr_pad[ADDR_PAD_WIDTH-1:MACRO_ADDR_WIDTH];
        assign wr_row_sel = wr_addr_pad[ADDR_PAD_WIDTH-1:MACRO_ADDR_WIDTH];

        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_hit
          assign rd_row_hit[row_index] = (rd_row_sel == row_index);
          assign wr_row_hit[row_index] = (wr_row_sel == row_index);
        end

        always @(posedge clk) begin
          if (rd_en) begin
            read_row_q <= rd_row_sel;
          end
        end

        assign rd_data = rd_data_rows[read_row_q*ROW_BITS+:WIDTH];
      end else begin : g_one_row
        assign rd_row_hit = 1'b1;
        assign wr_row_hit = 1'b1;
        assign rd_data    = rd_data_rows[WIDTH-1:0];
      end

      // macro tiles
      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_rd_enable;
        wire tile_wr_enable;

        assign tile_rd_enable = rd_en && rd_row_hit[row];
        assign tile_wr_enable = wr_en && wr_row_hit[row];

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wr_data;
          wire [MACRO_WIDTH-1:0] tile_wr_mask;
          wire [MACRO_WIDTH-1:0] tile_rd_data;

          assign tile_wr_data = wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
          assign tile_wr_mask = wr_mask[col*MACRO_WIDTH+:MACRO_WIDTH];
          assign rd_data_rows[(row*ROW_BITS)+(col*MACRO_WIDTH)+:MACRO_WIDTH] = tile_rd_data;

          case (MACRO)
            0: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_rd_enable),
                  .raddr_in(macro_rd_addr),
                  .rdata_out(tile_rd_data),
                  .wclk(clk),
                  .wen_in(tile_wr_enable),
                  .waddr_in(macro_wr_addr),
                  .wdata_in(tile_wr_data),
                  .wmask_in(tile_wr_mask)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_rd_enable),
                  .raddr_in(macro_rd_addr),
                  .rdata_out(tile_rd_data),
                  .wclk(clk),
                  .wen_in(tile_wr_enable),
                  .waddr_in(macro_wr_addr),
                  .wdata_in(tile_wr_data),
                  .wmask_in(tile_wr_mask)
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk(clk),
                  .ren_in(tile_rd_enable),
                  .raddr_in(macro_rd_addr),
                  .rdata_out(tile_rd_data),
                  .wclk(clk),
                  .wen_in(tile_wr_enable),
                  .waddr_in(macro_wr_addr),
                  .wdata_in(tile_wr_data),
                  .wmask_in(tile_wr_mask)
              );
            end
          endcase
        end
      end
    end
  endgenerate

endmodule
