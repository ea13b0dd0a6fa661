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

// The calorimeter queue resets each side through a reset synchronizer in its own clock. Its
// reset nets feed the assertion macros as above, and the write side's synchronized reset also
// gates the write enable. A reset asserted next to a write edge can at worst write a slot that
// the same reset has just emptied, so this synchronous use is safe.
lint_off -rule SYNCASYNCNET -file "*" -match "*u_queue.queue_rst_n'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_queue.u_wr_rst_sync.release_q'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_queue.u_rd_rst_sync.release_q'*"
