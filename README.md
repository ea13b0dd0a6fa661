# Vulpecula-TRG

Vulpecula-TRG is the first-level trigger block of a pair-conversion gamma-ray telescope. It samples 584 discriminator lines (16 tracker towers of 12 layer pairs, a 96-tile anticoincidence shield and 8 external lines), forms a three-in-a-row tracker coincidence in every tower, applies a region-of-interest veto through a reloadable tile geometry map, and decides through a menu of 16 engines whether to accept. Every accept leaves on `trig_accept_o` exactly 40 ticks (at 480 MHz) after the tick on which its condition first held. Each accept produces an accept message at once and, when its readout window closes, an eight-beat summary record, both on 64-bit AXI4-Stream ports. Configuration is written through APB4 into a staging image, checked by CRC-32 and switched in only on a quiet tick, so every event is judged by one image and the record's epoch names it.

A small build (4 towers of 8 layer pairs, 32 tiles, 136 lines) comes from the same RTL, selected by `rtl/vt_small.f`.

## Release 1.0

This tree is release 1.0 of the block, which the `VERSION` register reads as 0x00000100. It contains:

- the RTL of every unit in both builds, with the register header `sw/vt_regs.h`,
- the specification `doc/interface.rst`, the design review and the verification notes,
- the reference model, the top-level and unit testbenches, the proofs and the mutant table,
- the synthesis and layout scripts with their constraints, and the figures below.

Every check of the release passes but one: `make pnr` fails because the rate monitor's unit layout does not route (see the known issues). The tree is therefore not tagged as a release yet.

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
   | towers    | shield     |                                    ^ mask proposals
   v           v            v                                    |
 +--------------------------------+        select          +-----------+
 | vt_menu  requests, 16 engines  |----------------------->|  vt_mon   |<-- raw edges
 +--------------------------------+                        +-----------+
   | slot, context
   v
 +--------------------------------+ accept  +-------+ pile-up +--------+
 | vt_ro  accept stage, window,   |-------->| vt_pu |-------->| vt_evt |==> acc_t* messages
 |        dead time, snapshots    |-+       +-------+         |        |==> rec_t* records
 +--------------------------------+ |           ^             +--------+
   ^ fe_busy_i, FIFO full           |           | tile edges
                                    +--> trig_accept_o
```

The units vt_in, vt_trk, vt_acd, vt_menu, vt_ro and vt_pu each keep their own part of the staging, active and last-good images, which vt_cfg reads and writes over the image bus and switches in every unit on the same quiet tick. vt_cfg also blocks or holds request formation in vt_menu and gives vt_evt the epoch. The accept also goes to vt_evt and vt_mon directly, and vt_pu takes the low-threshold tile edges from vt_in. vt_time sends the tick count and the snapshot strobe to vt_ro, vt_evt, vt_mon and vt_regs, and vt_regs reads the rate counters of vt_mon and sets its detector.

## Features

- Channel conditioning: two-flop synchronizers, alignment delay of 0 to 15 ticks, a glitch filter of 1 to 3 ticks with fixed latency, output mask, leading edges, stretch by age comparison (tracker up to 511 ticks, shield and external up to 127) and stale flags.
- Tracker n-in-a-row (n from 2 to 4) with an AND or OR pair condition and per-layer masks, and the first triggering pair of every tower.
- Shield geometry map with SEC-DED on every word, decoded in line every tick, ROI veto, CNO tag and multiplicity.
- A 256-entry engine table with SEC-DED, 16 engines with prescaler, readout mode and inhibit, and fixed priority.
- An accept stage with five tick classes (window, busy, FIFO, config, live), a readout window of 64 to 65,535 ticks, and exact live and dead-time accounting in two snapshot sets.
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

The figures below were taken on commit `b2cc8b6` for synthesis, layout and the long runs, and on commit `692d150` for CI. The RTL, the constraints, the layout settings, the scripts and the top-level testbench are the same on both, and later commits change only documents.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency from the aligned tick of the condition to `trig_accept_o` | exactly 40 ticks in both builds | 40 ticks on every accept, both builds, over random legal settings and across commits | `make test` (`tb_latency_large`, `tb_latency_small`) |
| Throughput at 250 kHz Poisson, 2 µs window, record sink ready 75% | no record lost or duplicated | none lost or duplicated over 10,559 requests and 7,028 accepts in the small build and 2,188 requests and 1,473 accepts in the large build. The record port carries beats on 0.3% of ticks | `make long` |
| Commit cost | at most 44 dead ticks per commit | at most 44 Config ticks on each of 1,000 random commits under 100 kHz traffic in each build (257 requests and 120 accepts in the large build, 199 and 98 in the small), and on a commit held behind a chattering channel | `make long`, `make test` (`tb_held_commit_large`) |
| Records judged by the image their epoch names | every record over 1,000 commits | every record of both 1,000-commit runs matches the model's prediction from that image | `make long` |
| Accounting | live plus dead equals elapsed at every PPS | exact at every snapshot that the tests read | `make test` (`tb_accounting_small` and every snapshot check) |
| Clock of the large build, slow corner | 480 MHz (2,083 ps) | +112 ps in synthesis's estimate with wires, +378 ps setup and +20 ps hold without wires before clock-tree synthesis | `make synth` |
| Units synthesized alone, estimate with wires | 100 ps on every path | at least +101.8 ps on every unit (vt_mon +101.8 ps, vt_cfg +104.1 ps, every other unit more). Synthesis aims at 1,983 ps, because it otherwise spends all spare time on area | `make synth` |
| Size of the large build | | 332,112 cells, 80,962 of them registers, 59,895 µm² | `make synth` |
| Proofs | proved | 7 of 7: switch only on a quiet tick, switch within its bound, no record or message lost or duplicated (small and large), the 64-bit tick counter through its carry, each with a cover trace where it has one | `make formal` |
| Mutants | every row killed, at most 2 waived | 28 killed, 2 waived with their reasons, out of 30 deliberate faults | `make mutants` |
| Coverage of the RTL | 90% of lines and branches, every cover point | 98.5% of lines (1,805 of 1,833), 97.5% of branches (462 of 474), 124 of 124 cover points, and one cover point excluded with its reason (the tick counter's carry, proved instead) | `make coverage` |
| CI on this 8-core machine | half an hour | 87 checks passed in 40 minutes, pinned to six of the eight CPUs while the run below held the other two | `.ci/run` |
| CI pinned to two CPUs | well inside two hours | not measured whole: lint, elab, formal and test took 34 minutes (test 1,928 s), and the mutants had not finished when these figures were written | `.ci/run` |

Place and route (`make pnr`, one run of 54 minutes on this machine) takes the small build whole and each unit of the large build from the one layout config and unit constraints, at 480 MHz with separate minimum and maximum port delays. Every block below, but vt_mon, has every net routed, no router violation, no negative setup or hold slack at WC and BC, and a routed netlist that the equivalence check proves equal to its RTL. The small build's synthesized netlist leaves reset from X with every control output known and passes the `latency` test.

| Block | Cells | Area (µm²) | WC setup (ps) | BC hold (ps) | Router violations | Equivalence |
|---|---|---|---|---|---|---|
| small build | 174,912 | 30,329.0 | +153.7 | +17.8 | 0 | proved |
| vt_in | 141,237 | 22,053.6 | +321.4 | +15.3 | 0 | proved |
| vt_trk | 9,269 | 1,300.0 | +933.3 | +19.4 | 0 | proved |
| vt_acd | 40,637 | 6,447.0 | +689.9 | +19.8 | 0 | proved |
| vt_menu | 101,344 | 15,109.0 | +281.8 | +18.8 | 0 | proved |
| vt_ro | 7,591 | 964.2 | +562.1 | +20.1 | 0 | proved |
| vt_pu | 13,957 | 2,004.0 | +448.1 | +20.1 | 0 | proved |
| vt_time | 1,007 | 142.5 | +573.9 | +23.0 | 0 | proved |
| vt_evt | 15,261 | 2,037.0 | +445.5 | +25.4 | 0 | proved |
| vt_cfg | 4,196 | 542.7 | +183.6 | +19.8 | 0 | proved |
| vt_regs | 4,362 | 522.0 | +651.3 | +24.9 | 0 | proved |
| vt_mon | not routed | | | | 616 | not run |

## Known issues

- The rate monitor (vt_mon) does not route in the large build's unit layout. Its 12 register-file macros each have about 200 pins on one M4 edge beside their own power straps, and with the two floorplans tried (40% utilization with a 10 by 4 µm halo, then 30% with a 10 by 2 µm halo kept free of cells) the router left 1,206 and then 391 violations, and 616 in the run of the table above. A third try at 20% with a 20 by 10 µm halo left 2,221. It needs a placement of each macro that keeps its pin edge clear of the straps, which the one layout config does not give. Its equivalence check cannot run without a routed netlist.
- The specification bounds some ticks loosely, and the tests accept any tick inside the bound: the end of an injection, the start of a fallback, the scrubber's schedule and its interrupts, the check of a rollback that meets a bad last-good word, and the noisy-channel detector's writes. The detector's "up to about a thousand ticks" cannot hold for a run that proposes more than about 160 channels, and the tests never propose that many.
- The reference model does not follow an injection that a switch restarts. That case is checked only in the vt_cfg unit testbench.
- The model's self-test (`dv/model/selftest.c`) is built and run by hand, not by `make test`.
- CI took 40 minutes on six CPUs, over its half-hour aim, and half of that time goes into the mutant builds. Its time pinned to two CPUs has not been measured whole.
