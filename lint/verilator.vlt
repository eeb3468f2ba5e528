`verilator_config

// Waivers for Verilator -Wall on the shipped file list. Each waiver names
// one rule and one file, and the comment above it gives the reason.

// commit record fields that only the testbench observes
lint_off -rule UNUSEDSIGNAL -file "*aw_ptr_top.v" -match "*tbl_cm_epoch*"
lint_off -rule UNUSEDSIGNAL -file "*aw_ptr_top.v" -match "*tbl_cm_inst*"
// the three receivers share one logic; the line number only names the instance
lint_off -rule UNUSEDPARAM -file "*aw_line_rx.v" -match "*'LINE'*"
// the specification ignores the protection bits
lint_off -rule UNUSEDSIGNAL -file "*aw_ctrl.v" -match "*'pprot'*"
// event port queue state that only the bound checker reads
lint_off -rule UNUSEDSIGNAL -file "*aw_ctrl_evt.v" -match "*'port_valid'*"
// padding columns of a ram whose width is not a multiple of the macro width
lint_off -rule UNUSEDSIGNAL -file "*aw_ram_1r1w.v" -match "*'rd_data_rows'*"
// the macro models fill whole 32-bit words of random power-up data and keep the macro's width
lint_off -rule UNUSEDSIGNAL -file "*aw_fakeram_model.v" -match "*'fill'*"
lint_off -rule UNUSEDSIGNAL -file "*aw_fakeregfile_model.v" -match "*'fill'*"
