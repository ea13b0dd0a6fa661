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

// The calorimeter queue resets its input and each side through reset synchronizers in their
// own clocks. Their reset nets feed the assertion macros as above, and the input's synchronized
// reset also gates the push. A push withdrawn next to a write edge can move only one bit of the
// Gray write pointer, and the slot that it publishes does not depend on the reset, so this
// synchronous use is safe.
lint_off -rule SYNCASYNCNET -file "*" -match "*u_queue.input_rst_src_n'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_queue.u_input_rst_sync.release_q'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_queue.u_wr_rst_sync.release_q'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_queue.u_rd_rst_sync.release_q'*"
