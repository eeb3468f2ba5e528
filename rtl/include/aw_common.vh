// every includer uses only some of these
/* verilator lint_off UNUSEDPARAM */
// included inside a module body, so it has no guard

// ram mapping
localparam integer AW_RAM_FLOP_MAX_BITS = 4096;

// rough area of a macro's halo and its share of the read mux, in um^2. It is
// added to each tile so that tiny macros are not tiled by the hundred.
localparam integer AW_RAM_TILE_COST = 100;
/* verilator lint_on UNUSEDPARAM */
