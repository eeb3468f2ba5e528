  // macro choice shared by the ram wrappers. Each wrapper defines MACRO_COUNT,
  // MACRO_LANES_MAX, macro_depth, macro_width, macro_size_x and macro_size_y
  // before it includes this file.

  // choice code: macro index times CHOICE_LANE_CODES plus log2 of the lanes
  localparam integer CHOICE_LANE_CODES = 8;

  // placed area in um^2
  function integer macro_footprint;
    input integer index;
    begin
      macro_footprint = ((macro_size_x(index) + 2 * AW_RAM_HALO) / 10) *
          ((macro_size_y(index) + 2 * AW_RAM_HALO) / 10) / 10000;
    end
  endfunction

  function integer macro_tiles;
    input integer index;
    input integer lanes;
    input integer depth;
    input integer width;
    integer words;
    begin
      words = (depth + lanes - 1) / lanes;
      macro_tiles = ((words + macro_depth(index) - 1) / macro_depth(index)) *
          ((lanes * width + macro_width(index) - 1) / macro_width(index));
    end
  endfunction

  // entries may share a macro word in a power-of-two number of lanes, which
  // only a macro with a write mask allows. The choice takes the least placed
  // area, then the fewest tiles, then the fewest lanes.
  function integer best_choice;
    input integer depth;
    input integer width;
    integer index;
    integer lane_log;
    integer lanes;
    integer cost;
    integer tiles;
    integer best_cost;
    integer best_tiles;
    begin
      best_choice = 0;
      best_tiles  = macro_tiles(0, 1, depth, width);
      best_cost   = best_tiles * macro_footprint(0);
      for (index = 0; index < MACRO_COUNT; index = index + 1) begin
        for (lane_log = 0; lane_log < CHOICE_LANE_CODES; lane_log = lane_log + 1) begin
          lanes = 1 << lane_log;
          if ((lanes <= MACRO_LANES_MAX) && (lanes <= depth)) begin
            tiles = macro_tiles(index, lanes, depth, width);
            cost  = tiles * macro_footprint(index);
            if ((cost < best_cost) || ((cost == best_cost) && (tiles < best_tiles))) begin
              best_choice = index * CHOICE_LANE_CODES + lane_log;
              best_tiles  = tiles;
              best_cost   = cost;
            end
          end
        end
      end
    end
  endfunction
