# Vulpecula-TRG

Vulpecula-TRG is the first-level trigger block of a pair-conversion gamma-ray telescope. It samples 584 discriminator lines (16 tracker towers of 12 layer pairs, a 96-tile anticoincidence shield and 8 external lines), forms a three-in-a-row tracker coincidence in every tower, applies a region-of-interest veto through a reloadable tile geometry map, and decides through a menu of 16 engines whether to accept. A track-direction filter compares the first triggering layer pairs of the towers that trigger in a short span after each request, and an engine can remove, or only sample, requests of chosen filter classes. Every accept leaves on `trig_accept_o` exactly 40 ticks (at 480 MHz) after the tick on which its condition first held, together with the towers to read on `tower_read_o`, which the engine's readout scope and a tower enable word choose. The readout window grows with the number of towers read. Each accept produces an accept message at once and, when its readout window closes, an eight-beat summary record, both on 64-bit AXI4-Stream ports. Configuration is written through APB4 into a staging image, checked by CRC-32 and switched in only on a quiet tick, so every event is judged by one image and the record's epoch names it.

A small build (4 towers of 8 layer pairs, 32 tiles, 136 lines) comes from the same RTL, selected by `rtl/vt_small.f`.

## Release 1.2

This tree is release 1.2 of the block, which the `VERSION` register reads as 0x00000102. Release 1.2 adds partial readout to release 1.1: the output `tower_read_o`, a readout scope in every engine word, the tower enable word (image word 0x005), a per-tower increment of the readout window, and a third beat of the accept message, which record beat 7 repeats. Release 1.1 added the track-direction filter (the unit vt_l2, the filter gate and sample count in vt_menu, the `filtered` counter and the record's filter fields) to release 1.0. With the default image every decision and counter is that of release 1.1, and messages and records differ only by the towers read and the window length that message beat 2 and record beat 7 carry. The tree contains:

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
                                    +--> trig_accept_o, tower_read_o
```

vt_l2 takes the towers and first pairs from vt_trk beside vt_menu and hands the menu each request's filter class and tower set, from which the menu works out the towers read and the window length. vt_ro gives the menu the readout settings of the image in use. The units vt_in, vt_trk, vt_l2, vt_acd, vt_menu, vt_ro and vt_pu each keep their own part of the staging, active and last-good images, which vt_cfg reads and writes over the image bus and switches in every unit on the same quiet tick. vt_cfg also blocks or holds request formation in vt_menu and gives vt_evt the epoch. The accept also goes to vt_evt and vt_mon directly, and vt_pu takes the low-threshold tile edges from vt_in. vt_time sends the tick count and the snapshot strobe to vt_ro, vt_evt, vt_mon and vt_regs, and vt_regs reads the rate counters of vt_mon and sets its detector.

## Features

- Channel conditioning: two-flop synchronizers, alignment delay of 0 to 15 ticks, a glitch filter of 1 to 3 ticks with fixed latency, output mask, leading edges, stretch by age comparison (tracker up to 511 ticks, shield and external up to 127) and stale flags.
- Tracker n-in-a-row (n from 2 to 4) with an AND or OR pair condition and per-layer masks, and the first triggering pair of every tower.
- Shield geometry map with SEC-DED on every word, decoded in line every tick, ROI veto, CNO tag and multiplicity.
- A 256-entry engine table with SEC-DED, 16 engines with prescaler, readout mode and inhibit, and fixed priority.
- A track-direction filter over the towers that trigger within a settle span of 0 to 15 ticks after each request: every pair of towers is tested on every tick against the first-pair limits of its distance class on the tower grid, and each request gets one of four filter classes (no track, single tower, aligned, crossed). Each engine's filter mask removes the requests of chosen classes, and a sample value lets every n-th of them through with a flag.
- Partial readout: each engine reads every enabled tower, the request's tower set, that set and its neighbours on the grid, or no tower, masked by a tower enable word. The towers read leave on `tower_read_o` with the accept, and each accept's window is `min(65,535, max(L, 64) + n * Lt)` for `n` towers read, computed in the spare ticks ahead of the accept stage.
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

The figures below are those of release 1.2. `make synth` ran on commit `bd810f7`, `make pnr` on `ad45dca`, `make long` on `26cc68f` and `.ci/run` on `95c4195`. The commits after `bd810f7` change the testbench, the mutant table and the documents, and the last RTL change moves the window formula of two assertions into a package function, so every run saw the same synthesized design. That last change passed `make lint`, `make elab`, `tb_readout_step_small` and `tb_readout_random_large` after the CI run.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency from the aligned tick of the condition to `trig_accept_o` | exactly 40 ticks in both builds | 40 ticks on every accept, both builds, over random legal settings and across commits, with and without the filter, under every readout scope | `make test` (`tb_latency_large`, `tb_latency_small`, every `tb_filter_*` and `tb_readout_*` test) |
| `tower_read_o` | high with the accept only, the towers of the accept's scope | equal to the model on every tick of every top-level test, both builds | `make test` |
| Defaults of the filter and the partial readout | release 1.1's decisions | every test of release 1.1 passes against the model, whose default image removes nothing, reads every tower and adds nothing to the window. The long runs give the same requests and accepts as release 1.1 | `make test`, `make long` |
| Throughput at 250 kHz Poisson, 2 µs window, record sink ready 75% | no record lost or duplicated | none lost or duplicated over 10,559 requests and 7,028 accepts in the small build and 2,108 requests and 1,387 accepts in the large build, with three-beat messages. The record port carries beats on 0.3% of ticks, and the message port's `tvalid` is high on 0.12% (small) and 0.11% (large) | `make long` |
| Commit cost | at most 44 dead ticks per commit | at most 44 Config ticks on each of 1,000 random commits under 100 kHz traffic in each build (277 requests and 141 accepts in the large build, 182 and 92 in the small), and on a commit held behind a chattering channel | `make long`, `make test` (`tb_held_commit_large`) |
| Records judged by the image their epoch names | every record over 1,000 commits | every record of both 1,000-commit runs matches the model's prediction from that image, and so do the accepts around the commits of `tb_readout_commit_*` that change the scopes, enables and increment | `make long`, `make test` |
| Accounting | live plus dead equals elapsed at every PPS | exact at every snapshot that the tests read, with removed requests counted in `filtered` and per-accept windows up to 65,535 ticks | `make test` (`tb_accounting_small`, `tb_filter_counter_*`, `tb_readout_step_*`, `tb_readout_backpressure_*` and every snapshot check) |
| Clock of the large build, slow corner | 480 MHz (2,083 ps) | +114 ps in synthesis's estimate with wires, +389 ps setup and +26 ps hold without wires before clock-tree synthesis | `make synth` |
| Units synthesized alone, estimate with wires | 100 ps on every path | at least +101.2 ps on every unit (vt_evt +101.2 ps, vt_mon +101.8 ps, vt_cfg +113.9 ps, vt_in +140.3 ps, every other unit more, vt_menu +247.9 ps, vt_l2 +583.5 ps). Synthesis aims at 1,983 ps, because it otherwise spends all spare time on area | `make synth` |
| Size of the large build | | 347,705 cells, 84,495 of them registers, 62,533 µm² | `make synth` |
| Proofs | proved | 7 of 7: switch only on a quiet tick, switch within its bound, no record or message lost or duplicated (small and large, with the three-beat message and its readout beat followed for a freely chosen accept), the 64-bit tick counter through its carry, each with a cover trace where it has one | `make formal` |
| Mutants | every row killed, at most 2 waived | 44 killed, 2 waived with their reasons, out of 46 deliberate faults (8 of them drawn in release 1.2 from the readout stages and image, the accept stage and the event streams, all killed) | `make mutants` |
| Coverage of the RTL | 90% of lines and branches, every cover point | 98.5% of lines (2,036 of 2,068), 97.7% of branches (514 of 526), 184 of 184 cover points, and one cover point excluded with its reason (the tick counter's carry, proved instead). vt_menu_readout has 68 of its 69 lines and every branch, and vt_ro and vt_ro_image every line and branch | `make coverage` |
| CI on six cores of this 8-core machine | half an hour | 142 checks passed in 32 minutes on a clean clone with an empty HOME, pinned to six of the eight cores while the two-CPU run below took the other two (lint 29 s, elab 2 s, formal 122 s beside them, test 698 s, mutants 966 s, coverage 116 s) | `.ci/run` |
| CI pinned to two CPUs | well inside two hours | 142 checks passed in 81 minutes on a clean clone with an empty HOME, pinned to two CPUs while the six-core run above took the others (lint 29 s, elab 2 s, formal 129 s beside them, test 1,944 s, mutants 2,535 s, coverage 258 s) | `.ci/run` |

Every test of `dv/tests.list` also passed in the simulator with the property checkers bound, as `doc/verification.rst` records.

Place and route (`make pnr PNR_UNITS="vt_l2 vt_menu vt_ro vt_evt vt_cfg vt_regs"`, one run of 32 minutes on this machine while the long runs shared it) takes the small build whole and each unit of the large build whose RTL changed in release 1.2 from the one layout config and unit constraints, at 480 MHz with separate minimum and maximum port delays. The other six units (vt_in, vt_trk, vt_acd, vt_pu, vt_time, vt_mon) have the same RTL as in release 1.1, and the package types that they use are unchanged, so their rows are those of its run on `98fbc07`. Every block below has every net routed, no router violation, no negative setup or hold slack at WC and BC, and a routed netlist that the equivalence check proves equal to its RTL. The small build's synthesized netlist leaves reset from X with every control output known and passes the `latency` test.

| Block | Cells | Area (µm²) | WC setup (ps) | BC hold (ps) | Router violations | Equivalence | Release of the run |
|---|---|---|---|---|---|---|---|
| small build | 186,958 | 31,473.4 | +119.5 | +15.9 | 0 | proved | 1.2 |
| vt_in | 141,237 | 22,053.6 | +321.4 | +15.3 | 0 | proved | 1.1 |
| vt_trk | 8,992 | 1,289.4 | +997.9 | +19.4 | 0 | proved | 1.1 |
| vt_l2 | 10,895 | 1,623.0 | +959.9 | +18.7 | 0 | proved | 1.2 |
| vt_acd | 40,122 | 6,382.3 | +610.3 | +19.7 | 0 | proved | 1.1 |
| vt_menu | 106,119 | 15,721.2 | +173.0 | +18.0 | 0 | proved | 1.2 |
| vt_ro | 9,169 | 1,187.3 | +668.8 | +20.8 | 0 | proved | 1.2 |
| vt_pu | 13,940 | 2,008.6 | +456.0 | +20.1 | 0 | proved | 1.1 |
| vt_time | 1,007 | 142.5 | +573.9 | +23.0 | 0 | proved | 1.1 |
| vt_evt | 17,465 | 2,323.3 | +384.2 | +29.5 | 0 | proved | 1.2 |
| vt_cfg | 4,255 | 550.7 | +206.3 | +19.9 | 0 | proved | 1.2 |
| vt_regs | 4,325 | 523.1 | +627.7 | +22.9 | 0 | proved | 1.2 |
| vt_mon | 100,913 | 17,576.0 | +163.0 | +10.8 | 0 | proved | 1.1 |

The rate monitor's 12 register files are placed by `syn/vt_mon_macros.tcl`, in back-to-back pairs with each pin edge facing its own channel of cells and every pin on an M4 track halfway between M5 tracks. The automatic macro placement left its pins off the tracks, and the router could not clear the pin edges.

## Known issues

- The specification bounds some ticks loosely, and the tests accept any tick inside the bound: the end of an injection, the start of a fallback, the scrubber's schedule and its interrupts, and the check of a rollback that meets a bad last-good word. It gives no figure for how long an APB image access, a monitor window read, a walk or an injection delays a noisy-channel detector run, so after one of them the model checks only the order of the run's writes. The `detect_storm` tests make none of them during a run.
- The specification refuses an arm made while an injection is still running, but no test makes one. The model cannot tell on which tick within its bound an injection ends, and the vt_cfg unit testbench waits out every injection.
- The model refuses to judge a strobe that comes while a detector run may still be writing, so the top-level tests keep strobes apart from runs. The vt_mon unit testbench cuts runs with strobes.
- The specification does not say from which tick an injection into an active filter, class-limit, engine, readout or tower enable word acts on a request that is already in flight, and no test makes one. The model reads those words at the request's accept stage, while the RTL reads the settle span and class limits as the filter class is formed, the filter mask and the readout scope at the grant, the sample value at the gate, the tower enables on request tick + 20, and `L` and `Lt` on request tick + 22.
- The unit testbench of vt_l2 drives first pairs up to the build's highest layer pair (11 or 7), as the tracker reports them, so class limits of 12 to 15 are seen only as limits above every difference. Near a switch that changes the settle span, it accepts a tower set computed under either span in use, not only the one that the image of the request's tick gives. A stricter check of the same RTL, run once outside the suite over three seeds a build, found no difference.
- The menu has no unit testbench. Its readout stages are checked at the top level against the model, by their own assertions, and once by a bench outside the suite that compared them with an independent model over about 80,000 requests a build.
- `.ci/run` took 32 minutes for release 1.2 on six of this machine's eight cores, beside the two-CPU run, which is above the half-hour aim. It was not timed alone on all eight cores.
