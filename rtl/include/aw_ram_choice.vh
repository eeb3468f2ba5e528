  // macro choice shared by the ram wrappers; each wrapper defines MACRO_COUNT,
  // macro_depth, macro_width and macro_area before it includes this file
  function integer macro_tiles;
    input integer index;
    input integer depth;
    input integer width;
    begin
      macro_tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
    end
  endfunction

  function integer macro_cost;
    input integer index;
    input integer depth;
    input integer width;
    begin
      macro_cost = macro_tiles(index, depth, width) * (macro_area(index) + AW_RAM_TILE_COST);
    end
  endfunction

  // the macros cost about the same area per bit, so the choice mostly
  // minimizes unused rows and columns. Ties go to fewer tiles.
  function integer best_macro;
    input integer depth;
    input integer width;
    integer index;
    integer best;
    begin
      best = 0;
      for (index = 1; index < MACRO_COUNT; index = index + 1) begin
        if ((macro_cost(
                index, depth, width
            ) < macro_cost(
                best, depth, width
            )) || ((macro_cost(
                index, depth, width
            ) == macro_cost(
                best, depth, width
            )) && (macro_tiles(
                index, depth, width
            ) < macro_tiles(
                best, depth, width
            )))) begin
          best = index;
        end
      end
      best_macro = best;
    end
  endfunction
