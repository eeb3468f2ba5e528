// every includer uses only some of these
/* verilator lint_off UNUSEDPARAM */
// included inside a module body, so it has no guard

// ram mapping
localparam integer AW_RAM_FLOP_MAX_BITS = 4096;

// keep-out that layout places around every macro, in nm. A macro is costed at
// its outline grown by this halo, so that small macros are not tiled by the
// hundred.
localparam integer AW_RAM_HALO = 10000;
/* verilator lint_on UNUSEDPARAM */
