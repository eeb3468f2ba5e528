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

  // narrow entries are packed into lanes of a macro word. The write mask
  // confines a write to its own lane, so no read-modify-write is needed, and a
  // read of one lane while another lane of the word is written gets the old
  // word, whose lane is still current.

  `include "aw_common.vh"

  // register file macros of the asap7 platform, with a bit write mask
  localparam integer MACRO_COUNT = 3;
  localparam integer MACRO_LANES_MAX = 64;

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

  // outline in nm, from the macro abstracts
  function integer macro_size_x;
    input integer index;
    begin
      case (index)
        0: macro_size_x = 8360;
        1: macro_size_x = 8360;
        default: macro_size_x = 6080;
      endcase
    end
  endfunction

  function integer macro_size_y;
    input integer index;
    begin
      case (index)
        0: macro_size_y = 33600;
        1: macro_size_y = 28000;
        default: macro_size_y = 16800;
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

      localparam integer CHOICE = best_choice(DEPTH, WIDTH);
      localparam integer MACRO = CHOICE / CHOICE_LANE_CODES;
      localparam integer LANE_WIDTH = CHOICE % CHOICE_LANE_CODES;
      localparam integer LANES = 1 << LANE_WIDTH;
      localparam integer MACRO_DEPTH = macro_depth(MACRO);
      localparam integer MACRO_WIDTH = macro_width(MACRO);
      localparam integer MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam integer WORDS = (DEPTH + LANES - 1) / LANES;
      localparam integer ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLS = (LANES * WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer WORD_BITS = LANES * WIDTH;
      localparam integer ROW_BITS = COLS * MACRO_WIDTH;
      localparam integer SLOTS = ROWS * LANES;
      localparam integer ADDR_PAD_WIDTH =
          (ADDR_WIDTH > LANE_WIDTH + MACRO_ADDR_WIDTH) ? ADDR_WIDTH : LANE_WIDTH + MACRO_ADDR_WIDTH;
      localparam integer SEL_WIDTH = ADDR_PAD_WIDTH - MACRO_ADDR_WIDTH;

      wire [ADDR_PAD_WIDTH-1:0] rd_addr_pad;
      wire [ADDR_PAD_WIDTH-1:0] wr_addr_pad;
      wire [MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
      wire [MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
      wire [ROW_BITS-1:0] wr_data_pad;
      wire [ROWS*ROW_BITS-1:0] rd_data_rows;
      wire [SLOTS*WIDTH-1:0] rd_data_slots;
      wire [SLOTS-1:0] rd_slot_hit;
      wire [SLOTS-1:0] wr_slot_hit;

      // address and data padding
      if (ADDR_PAD_WIDTH > ADDR_WIDTH) begin : g_addr_pad
        assign rd_addr_pad = {{(ADDR_PAD_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
        assign wr_addr_pad = {{(ADDR_PAD_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
      end else begin : g_addr_full
        assign rd_addr_pad = rd_addr;
        assign wr_addr_pad = wr_addr;
      end

      if (ROW_BITS > WORD_BITS) begin : g_data_pad
        assign wr_data_pad = {{(ROW_BITS - WORD_BITS) {1'b0}}, {LANES{wr_data}}};
      end else begin : g_data_full
        assign wr_data_pad = {LANES{wr_data}};
      end

      assign macro_rd_addr = rd_addr_pad[LANE_WIDTH+:MACRO_ADDR_WIDTH];
      assign macro_wr_addr = wr_addr_pad[LANE_WIDTH+:MACRO_ADDR_WIDTH];

      // read data of every row and lane, row major
      genvar slot_row, slot_lane;
      for (slot_row = 0; slot_row < ROWS; slot_row = slot_row + 1) begin : g_slot_row
        if (ROW_BITS > WORD_BITS) begin : g_pad
          wire [ROW_BITS-WORD_BITS-1:0] unused_read_pad;

          assign unused_read_pad = rd_data_rows[(slot_row*ROW_BITS)+WORD_BITS+:ROW_BITS-WORD_BITS];
        end

        for (slot_lane = 0; slot_lane < LANES; slot_lane = slot_lane + 1) begin : g_slot_lane
          assign rd_data_slots[(slot_row*LANES+slot_lane)*WIDTH+:WIDTH] =
              rd_data_rows[(slot_row*ROW_BITS)+(slot_lane*WIDTH)+:WIDTH];
        end
      end

      // slot decode and read mux; the slot is the address without its macro
      // word bits, the row above the lane
      if (SEL_WIDTH > 0) begin : g_slots
        wire [SEL_WIDTH-1:0] rd_sel;
        wire [SEL_WIDTH-1:0] wr_sel;
        reg  [SEL_WIDTH-1:0] read_sel_q;
        genvar sel_bit, slot;

        for (sel_bit = 0; sel_bit < SEL_WIDTH; sel_bit = sel_bit + 1) begin : g_sel
          if (sel_bit < LANE_WIDTH) begin : g_lane_bit
            assign rd_sel[sel_bit] = rd_addr_pad[sel_bit];
            assign wr_sel[sel_bit] = wr_addr_pad[sel_bit];
          end else begin : g_row_bit
            assign rd_sel[sel_bit] = rd_addr_pad[sel_bit+MACRO_ADDR_WIDTH];
            assign wr_sel[sel_bit] = wr_addr_pad[sel_bit+MACRO_ADDR_WIDTH];
          end
        end

        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_hit
          assign rd_slot_hit[slot] = (rd_sel == slot);
          assign wr_slot_hit[slot] = (wr_sel == slot);
        end

        always @(posedge clk) begin
          if (rd_en) begin
            read_sel_q <= rd_sel;
          end
        end

        assign rd_data = rd_data_slots[read_sel_q*WIDTH+:WIDTH];
      end else begin : g_one_slot
        assign rd_slot_hit = 1'b1;
        assign wr_slot_hit = 1'b1;
        assign rd_data     = rd_data_slots;
      end

      // macro tiles; a tile is enabled only for the lanes it holds
      genvar row, col, lane, tile_bit;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [LANES-1:0] tile_rd_lanes;
          wire [LANES-1:0] tile_wr_lanes;
          wire tile_rd_enable;
          wire tile_wr_enable;
          wire [MACRO_WIDTH-1:0] tile_wr_data;
          wire [MACRO_WIDTH-1:0] tile_wr_mask;
          wire [MACRO_WIDTH-1:0] tile_rd_data;

          for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            if ((lane * WIDTH < (col + 1) * MACRO_WIDTH) &&
                ((lane + 1) * WIDTH > col * MACRO_WIDTH)) begin : g_held
              assign tile_rd_lanes[lane] = rd_slot_hit[row*LANES+lane];
              assign tile_wr_lanes[lane] = wr_slot_hit[row*LANES+lane];
            end else begin : g_other
              assign tile_rd_lanes[lane] = 1'b0;
              assign tile_wr_lanes[lane] = 1'b0;
            end
          end

          for (tile_bit = 0; tile_bit < MACRO_WIDTH; tile_bit = tile_bit + 1) begin : g_mask
            if (col * MACRO_WIDTH + tile_bit < WORD_BITS) begin : g_lane_bit
              assign tile_wr_mask[tile_bit] =
                  wr_slot_hit[row*LANES+(col*MACRO_WIDTH+tile_bit)/WIDTH];
            end else begin : g_pad_bit
              assign tile_wr_mask[tile_bit] = 1'b0;
            end
          end

          assign tile_rd_enable = rd_en && (|tile_rd_lanes);
          assign tile_wr_enable = wr_en && (|tile_wr_lanes);
          assign tile_wr_data = wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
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
