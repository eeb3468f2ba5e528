`verilator_config

// Waivers for Verilator -Wall on the shipped file list. Each waiver names
// one rule and one file, and the comment above it gives the reason.

// commit record fields that only the testbench observes
lint_off -rule UNUSEDSIGNAL -file "*aw_ptr_top.v" -match "*tbl_cm_epoch*"
lint_off -rule UNUSEDSIGNAL -file "*aw_ptr_top.v" -match "*tbl_cm_inst*"
// the three receivers share one logic; the line number only names the instance
lint_off -rule UNUSEDPARAM -file "*aw_line_rx.v" -match "*'LINE'*"
