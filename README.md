# Vulpecula-TRG

Vulpecula-TRG is the first-level trigger block of a pair-conversion gamma-ray telescope. It samples 584 discriminator lines (16 tracker towers of 12 layer pairs, a 96-tile anticoincidence shield and 8 external lines), forms a three-in-a-row tracker coincidence in every tower, applies a region-of-interest veto through a reloadable tile geometry map, and decides through a menu of 16 engines whether to accept. A track-direction filter compares the first triggering layer pairs of the towers that trigger in a short span after each request, and an engine can remove, or only sample, requests of chosen filter classes. Every accept leaves on `trig_accept_o` exactly 40 ticks (at 480 MHz) after the tick on which its condition first held. Each accept produces an accept message at once and, when its readout window closes, an eight-beat summary record, both on 64-bit AXI4-Stream ports. Configuration is written through APB4 into a staging image, checked by CRC-32 and switched in only on a quiet tick, so every event is judged by one image and the record's epoch names it.

A small build (4 towers of 8 layer pairs, 32 tiles, 136 lines) comes from the same RTL, selected by `rtl/vt_small.f`.

## Release 1.1

This tree is release 1.1 of the block, which the `VERSION` register reads as 0x00000101. Release 1.1 adds the track-direction filter (the unit vt_l2, the filter gate and sample count in vt_menu, the `filtered` counter and the record's filter fields) to release 1.0. With the default image every decision, message, record and counter is that of release 1.0, apart from the filter class that the record's beat 7 now carries. The tree contains:

- the RTL of every unit in both builds, with the register header `sw/vt_regs.h`,
- the specification `doc/interface.rst`, the design review and the verification notes,
- the reference model, the top-level and unit testbenches, the proofs and the mutant table,
- the synthesis and layout scripts with their constraints, and the figures below.

Every check of the release passes: `make lint test elab coverage formal mutants` through `.ci/run`, and `make synth`, `make pnr` and `make long` outside CI.

## Block diagram

```
 trk_i  acd_lo_i  acd_hi_i  ext_i      pps_i              APB4 (paddr_i, ...)
   |       |         |        |          |                        |
   v       v         v        v          v                        v
 +--------------------------------+  +---------+            +-----------+
 | vt_in   channel conditioning   |  | vt_time |            |  vt_regs  |--> irq_o
 +--------------------------------+  +---------+            +-----------+
   | tracker   | tiles      | external   tick, strobe             | image access, commands
   v           v            |                                    v
 +--------+  +--------+     |                              +-----------+
 | vt_trk |  | vt_acd |     |                              |  vt_cfg   |==> image bus
 +--------+  +--------+     |                              +-----------+
   |  | towers | shield     |                                    ^ mask proposals
   |  v        |            |                                    |
   | +-------+ |            |                                    |
   | | vt_l2 | |            |                                    |
   | +-------+ |            |                                    |
   |  | class  |            |                                    |
   v  v        v            v                                    |
 +--------------------------------+        select          +-----------+
 | vt_menu  requests, 16 engines, |----------------------->|  vt_mon   |<-- raw edges
 |          filter gate           |                        +-----------+
 +--------------------------------+
   | slot, context
   v
 +--------------------------------+ accept  +-------+ pile-up +--------+
 | vt_ro  accept stage, window,   |-------->| vt_pu |-------->| vt_evt |==> acc_t* messages
 |        dead time, snapshots    |-+       +-------+         |        |==> rec_t* records
 +--------------------------------+ |           ^             +--------+
   ^ fe_busy_i, FIFO full           |           | tile edges
                                    +--> trig_accept_o
```

vt_l2 takes the towers and first pairs from vt_trk beside vt_menu and hands the menu each request's filter class. The units vt_in, vt_trk, vt_l2, vt_acd, vt_menu, vt_ro and vt_pu each keep their own part of the staging, active and last-good images, which vt_cfg reads and writes over the image bus and switches in every unit on the same quiet tick. vt_cfg also blocks or holds request formation in vt_menu and gives vt_evt the epoch. The accept also goes to vt_evt and vt_mon directly, and vt_pu takes the low-threshold tile edges from vt_in. vt_time sends the tick count and the snapshot strobe to vt_ro, vt_evt, vt_mon and vt_regs, and vt_regs reads the rate counters of vt_mon and sets its detector.

## Features

- Channel conditioning: two-flop synchronizers, alignment delay of 0 to 15 ticks, a glitch filter of 1 to 3 ticks with fixed latency, output mask, leading edges, stretch by age comparison (tracker up to 511 ticks, shield and external up to 127) and stale flags.
- Tracker n-in-a-row (n from 2 to 4) with an AND or OR pair condition and per-layer masks, and the first triggering pair of every tower.
- Shield geometry map with SEC-DED on every word, decoded in line every tick, ROI veto, CNO tag and multiplicity.
- A 256-entry engine table with SEC-DED, 16 engines with prescaler, readout mode and inhibit, and fixed priority.
- A track-direction filter over the towers that trigger within a settle span of 0 to 15 ticks after each request: every pair of towers is tested on every tick against the first-pair limits of its distance class on the tower grid, and each request gets one of four filter classes (no track, single tower, aligned, crossed). Each engine's filter mask removes the requests of chosen classes, and a sample value lets every n-th of them through with a flag.
- An accept stage with five tick classes (window, busy, FIFO, config, live), a readout window of 64 to 65,535 ticks, exact live and dead-time accounting, and counts of lost and filtered requests, in two snapshot sets.
- Pile-up flags: pre-window, in-window with a count, late tiles and stale layers.
- Accept messages and records with contiguous sequence numbers and queue space reserved at the accept.
- Safe reconfiguration: CRC-checked staging, arm, keyed commit, rollback over a checked last-good image, a quiet-tick switch with bound and hold, epoch, scrubber, double-error fallback and error injection.
- A rate monitor with per-channel and per-engine counters in three banks, and a noisy-channel detector that writes mask bits into staging only.
- An APB4 register block with interrupts and ID, BUILD and VERSION registers, and the C register header `sw/vt_regs.h`.

The ports, the image layout, the registers and every rule that the tests check are specified in `doc/interface.rst`. The review findings and the tests that cover them are in `doc/design_review.rst`, and the testbench, proofs and mutants are described in `doc/verification.rst`.

## Running

```
make lint test elab mutants
```

This is the command that CI runs through `.ci/run`, together with `make formal` and `make coverage`. Set `JOBS` to run tests and mutants side by side. `make long` runs the long throughput and commit runs of `dv/long.list`, which stay outside CI. `make synth` synthesizes the large build at the slow corner, and each of its units alone for the unit's own estimated paths. `make pnr` takes the small build whole and every unit of the large build through place and route, and ends with one table of the sign-off figures. The tools that run each step, and their versions, are listed in `tools/README.rst`.

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one module per file, and the file lists of both builds |
| `rtl/asap7/` | simulation models of the ASAP7 RAM and register-file macros that the RAM wrappers use |
| `lint/` | the lint waivers of Verilator and slang, each with its reason |
| `sw/` | the register header |
| `dv/` | the reference model, the top-level and unit testbenches, the test list and the mutant table |
| `formal/` | the SymbiYosys proofs and their simulation checkers |
| `syn/` | timing constraints and layout settings |
| `doc/` | the specification, the design review and the verification notes |
| `tools/` | the make include and scripts that call the team's tools |

## Measured results

The figures below are those of release 1.1. `make synth` and `make pnr` ran on commit `98fbc07`, `make long` on `6d9f23a`, and `.ci/run` on `ff179ea`. The commits between them change the testbench, the mutant table and the documents, and move a function that only vt_l2's assertions use, so the synthesized logic is the same in all of them. The layout run's own gate-level latency test used the testbench of `98fbc07`, which predates the filter's image words, so its arm was refused and the test failed. The small build was therefore laid out again on `a7777f2` with `make pnr PNR_UNITS=` (20 minutes), with the same figures, and its netlist passed the latency test.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency from the aligned tick of the condition to `trig_accept_o` | exactly 40 ticks in both builds | 40 ticks on every accept, both builds, over random legal settings and across commits, with and without the filter | `make test` (`tb_latency_large`, `tb_latency_small`, every `tb_filter_*` test) |
| Defaults of the filter | release 1.0's decisions | every test of release 1.0 passes against the model, whose default image removes nothing | `make test` |
| Throughput at 250 kHz Poisson, 2 µs window, record sink ready 75% | no record lost or duplicated | none lost or duplicated over 10,559 requests and 7,028 accepts in the small build and 2,108 requests and 1,387 accepts in the large build. The record port carries beats on 0.3% of ticks | `make long` |
| Commit cost | at most 44 dead ticks per commit | at most 44 Config ticks on each of 1,000 random commits under 100 kHz traffic in each build (277 requests and 141 accepts in the large build, 182 and 92 in the small), and on a commit held behind a chattering channel | `make long`, `make test` (`tb_held_commit_large`) |
| Records judged by the image their epoch names | every record over 1,000 commits | every record of both 1,000-commit runs matches the model's prediction from that image | `make long` |
| Accounting | live plus dead equals elapsed at every PPS | exact at every snapshot that the tests read, with removed requests counted in `filtered` on Live, Window, Busy and Fifo ticks | `make test` (`tb_accounting_small`, `tb_filter_counter_*` and every snapshot check) |
| Clock of the large build, slow corner | 480 MHz (2,083 ps) | +104 ps in synthesis's estimate with wires, +423 ps setup and +13 ps hold without wires before clock-tree synthesis | `make synth` |
| Units synthesized alone, estimate with wires | 100 ps on every path | at least +101.0 ps on every unit (vt_menu +101.0 ps, vt_mon +101.8 ps, vt_evt +119.5 ps, every other unit more, vt_l2 +601.8 ps). Synthesis aims at 1,983 ps, because it otherwise spends all spare time on area | `make synth` |
| Size of the large build | | 343,192 cells, 83,492 of them registers, 61,927 µm² | `make synth` |
| Proofs | proved | 7 of 7: switch only on a quiet tick, switch within its bound, no record or message lost or duplicated (small and large), the 64-bit tick counter through its carry, each with a cover trace where it has one | `make formal` |
| Mutants | every row killed, at most 2 waived | 36 killed, 2 waived with their reasons, out of 38 deliberate faults (8 of them in vt_l2 and the filter gate, all killed) | `make mutants` |
| Coverage of the RTL | 90% of lines and branches, every cover point | 98.4% of lines (1,917 of 1,949), 97.6% of branches (486 of 498), 159 of 159 cover points, and one cover point excluded with its reason (the tick counter's carry, proved instead). vt_l2 has 92.4% of its lines and every branch, and vt_menu_gate every line and branch | `make coverage` |
| CI on this 8-core machine | half an hour | 120 checks passed in 37 minutes on a clean clone with an empty HOME, while the layout run took four of the cores (lint 100 s, elab 6 s, formal 270 s beside them, test 821 s, mutants 981 s, coverage 111 s) | `.ci/run` |
| CI pinned to two CPUs | well inside two hours | not measured whole for release 1.1. On two CPUs of this machine, beside other work, lint (40 s), elab (2 s), formal (148 s) and test (1,606 s, 69 passed) passed, and the run had not ended its mutants when this release was written. Release 1.0 passed 94 checks in 44 minutes | `.ci/run` |

Every test of `dv/tests.list` also passed in the simulator with the property checkers bound, as `doc/verification.rst` records.

Place and route (`make pnr`, one run of 98 minutes on this machine while the test list, the mutants and the long runs shared it) takes the small build whole and each unit of the large build from the one layout config and unit constraints, at 480 MHz with separate minimum and maximum port delays. Every block below has every net routed, no router violation, no negative setup or hold slack at WC and BC, and a routed netlist that the equivalence check proves equal to its RTL. The small build's synthesized netlist leaves reset from X with every control output known and passes the `latency` test (in the second run of the small build, as said above).

| Block | Cells | Area (µm²) | WC setup (ps) | BC hold (ps) | Router violations | Equivalence |
|---|---|---|---|---|---|---|
| small build | 182,090 | 31,105.1 | +99.7 | +18.2 | 0 | proved |
| vt_in | 141,237 | 22,053.6 | +321.4 | +15.3 | 0 | proved |
| vt_trk | 8,992 | 1,289.4 | +997.9 | +19.4 | 0 | proved |
| vt_l2 | 10,749 | 1,595.0 | +941.3 | +19.2 | 0 | proved |
| vt_acd | 40,122 | 6,382.3 | +610.3 | +19.7 | 0 | proved |
| vt_menu | 105,205 | 15,477.4 | +336.2 | +16.8 | 0 | proved |
| vt_ro | 7,901 | 1,032.6 | +515.5 | +20.6 | 0 | proved |
| vt_pu | 13,940 | 2,008.6 | +456.0 | +20.1 | 0 | proved |
| vt_time | 1,007 | 142.5 | +573.9 | +23.0 | 0 | proved |
| vt_evt | 15,537 | 2,056.5 | +476.0 | +23.4 | 0 | proved |
| vt_cfg | 4,223 | 549.8 | +195.6 | +19.4 | 0 | proved |
| vt_regs | 4,478 | 533.2 | +610.1 | +25.2 | 0 | proved |
| vt_mon | 100,913 | 17,576.0 | +163.0 | +10.8 | 0 | proved |

The rate monitor's 12 register files are placed by `syn/vt_mon_macros.tcl`, in back-to-back pairs with each pin edge facing its own channel of cells and every pin on an M4 track halfway between M5 tracks. The automatic macro placement left its pins off the tracks, and the router could not clear the pin edges.

## Known issues

- The specification bounds some ticks loosely, and the tests accept any tick inside the bound: the end of an injection, the start of a fallback, the scrubber's schedule and its interrupts, and the check of a rollback that meets a bad last-good word. It gives no figure for how long an APB image access, a monitor window read, a walk or an injection delays a noisy-channel detector run, so after one of them the model checks only the order of the run's writes. The `detect_storm` tests make none of them during a run.
- The specification refuses an arm made while an injection is still running, but no test makes one. The model cannot tell on which tick within its bound an injection ends, and the vt_cfg unit testbench waits out every injection.
- The model refuses to judge a strobe that comes while a detector run may still be writing, so the top-level tests keep strobes apart from runs. The vt_mon unit testbench cuts runs with strobes.
- The specification does not say from which tick an injection into an active filter, class-limit or engine word acts on a request that is already in flight, and no test makes one. The model reads those words at the request's accept stage, while the RTL reads the settle span and class limits as the filter class is formed, the filter mask at the grant and the sample value at the gate.
- The unit testbench of vt_l2 drives first pairs up to the build's highest layer pair (11 or 7), as the tracker reports them, so class limits of 12 to 15 are seen only as limits above every difference.
- `.ci/run` was timed whole only once for release 1.1, on eight cores beside the layout run, at 37 minutes, which is above the half-hour aim. It was not timed alone, and the two-CPU run was not waited for past its test target.
