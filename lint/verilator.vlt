// Lint waivers

`verilator_config

// The package holds constants for both builds, software and the testbench, so a
// module or build that leaves some of them unused is expected.
lint_off -rule UNUSEDPARAM -file "*vt_pkg.sv"

// The assertion macros disable on the reset, which counts as a synchronous use of
// an asynchronous reset here. Assertions are not synthesized, so no flop sees it.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
