// Lint waivers

`verilator_config

// The package holds constants for both builds, software and the testbench, so a
// module or build that leaves some of them unused is expected.
lint_off -rule UNUSEDPARAM -file "*vt_pkg.sv"

// The assertion macros disable on the reset, which counts as a synchronous use of
// an asynchronous reset here. Assertions are not synthesized, so no flop sees it.
// Inside vt_top the internal reset is the reset synchronizer's output flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync.release_q'*"

// The last macro column can be wider than the word, and its spare read bits are
// left open.
lint_off -rule UNUSEDSIGNAL -file "*vt_ram_1r*.sv" -match "*'rdata_padded'*"
