// Lint waivers
// Every waiver carries its reason on the line above it.

`verilator_config

// Assertions take the asynchronous reset in disable iff, which is not a synchronous use.
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_ni'"
