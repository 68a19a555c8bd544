// Lint waivers
// Every waiver carries its reason on the line above it.

`verilator_config

// Assertions take the asynchronous reset in disable iff, which is not a synchronous use.
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_ni'"

// The package keeps every derived size of the configuration, and not every unit uses each one.
lint_off -rule UNUSEDPARAM -file "*rtl/ol_pkg.sv"

// Index and tag hashes take the whole pc and use only the bits of their formula.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_pkg.sv" -match "*function variable*'pc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_pkg.sv" -match "*function variable*'start'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_pkg.sv" -match "*function variable*'ckpt'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_pkg.sv" -match "*function variable*'meta'*"

// The loop-buffer storage is not built yet, so its clock enable, bit 0 of the mask, has no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_bpu.sv" -match "*'clk_en'[0]*"

// The tagged tables and the indirect tables are cleared by their sweep, so their clear pulses have
// no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_bpu.sv" -match "*'clear'*"

// The bimodal and tagged tables are never swept by context, so they ignore its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_tage.sv" -match "*'sweep_i'*"

// Each array's training takes the whole update and uses only the fields of its own merge.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ol_update_*.sv" -match "*'push_upd_i'*"
