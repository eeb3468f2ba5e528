// gap lists of the packet buffer: two per slot, so a slot can take a new gap
// while the list of its last one still drains; the includer includes
// aw_defs.vh first
localparam integer PB_GAP_LISTS = 2 * AW_N_GAP;
localparam integer PB_GAP_LIST_W = AW_GAP_W + 1;
