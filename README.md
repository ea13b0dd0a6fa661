# Vulpecula-TRG

Vulpecula-TRG is the first-level trigger block of a pair-conversion gamma-ray telescope. It samples 584 discriminator lines (16 tracker towers of 12 layer pairs, a 96-tile anticoincidence shield and 8 external lines), forms a three-in-a-row tracker coincidence in every tower, applies a region-of-interest veto through a reloadable tile geometry map, and decides through a menu of 16 engines whether to accept. A track-direction filter compares the first triggering layer pairs of the towers that trigger in a short span after each request, and an engine can remove, or only sample, requests of chosen filter classes. Every accept leaves on `trig_accept_o` exactly 40 ticks (at 480 MHz) after the tick on which its condition first held, together with the towers to read on `tower_read_o`, which the engine's readout scope and a tower enable word choose. The readout window grows with the number of towers read. Each accept produces an accept message at once and, when its readout window closes, an eight-beat summary record, both on 64-bit AXI4-Stream ports. Configuration is written through APB4 into a staging image, checked by CRC-32 and switched in only on a quiet tick, so every event is judged by one image and the record's epoch names it. Every configuration word without check bits is held in three copies, each refreshed from its own two-of-three voter on every tick, and copy disagreements are counted and flagged per unit and image.

A small build (4 towers of 8 layer pairs, 32 tiles, 136 lines) comes from the same RTL, selected by `rtl/vt_small.f`.

## Release 1.3

This tree is release 1.3 of the block, which the `VERSION` register reads as 0x00000103. Release 1.3 adds the triple-redundant configuration store to release 1.2: every image word without check bits, in all three images, and the configuration master's command and switch state are held in three-copy cells, each copy with its own voter. The units flag copy disagreement per image, and `CFG_UPSET_FLAGS` (0x00C), `CFG_UPSETS` (0x03C) and interrupt bit 10 report it. `INJ_CTRL[18:16]` names the copies that an injection flips, and the specification now gives the tick on which each field of an active word is read by an event in flight, so injections into active words with requests in flight are predicted exactly. Release 1.2 added partial readout (`tower_read_o`, readout scopes, the tower enable word and the per-tower window increment), and release 1.1 the track-direction filter. With no injection every decision, message, record and counter is that of release 1.2. The tree contains:

- the RTL of every unit in both builds, with the register header `sw/vt_regs.h`,
- the specification `doc/interface.rst`, the design review and the verification notes,
- the reference model, the top-level and unit testbenches, the proofs and the mutant table,
- the synthesis and layout scripts with their constraints, and the figures below.

Every check of the release passes: `make lint test elab coverage formal mutants` through `.ci/run`, and `make synth`, `make pnr` and `make long` outside CI. `.ci/run` takes 70 minutes pinned to two CPUs and 21 minutes on eight.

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

vt_l2 takes the towers and first pairs from vt_trk beside vt_menu and hands the menu each request's filter class and tower set, from which the menu works out the towers read and the window length. vt_ro gives the menu the readout settings of the image in use. The units vt_in, vt_trk, vt_l2, vt_acd, vt_menu, vt_ro and vt_pu each keep their own part of the staging, active and last-good images, which vt_cfg reads and writes over the image bus and switches in every unit on the same quiet tick. Each of them also sends vt_cfg one upset flag per image, which vt_cfg gathers with the flag of its own cells. vt_cfg also blocks or holds request formation in vt_menu and gives vt_evt the epoch. The accept also goes to vt_evt and vt_mon directly, and vt_pu takes the low-threshold tile edges from vt_in. vt_time sends the tick count and the snapshot strobe to vt_ro, vt_evt, vt_mon and vt_regs, and vt_regs reads the rate counters of vt_mon and sets its detector.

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
- A triple-redundant store: every image word without check bits and the configuration master's state in cells of three copies, each reloaded from its own voter on every tick and kept whole through synthesis, with per-unit, per-image upset flags, a saturating count of their rises, an interrupt, and injection into chosen copies.
- A rate monitor with per-channel and per-engine counters in three banks, and a noisy-channel detector that writes mask bits into staging only.
- An APB4 register block with interrupts and ID, BUILD and VERSION registers, and the C register header `sw/vt_regs.h`.

The ports, the image layout, the registers and every rule that the tests check are specified in `doc/interface.rst`. The review findings and the tests that cover them are in `doc/design_review.rst`, and the testbench, proofs and mutants are described in `doc/verification.rst`.

## Running

```
make lint test elab mutants
```

This is the command that CI runs through `.ci/run`, together with `make formal` and `make coverage`. Set `JOBS` to run tests and mutants side by side, and `TEST_OPT` to change the C++ optimization of the test models (`-O1` by default). `make long` runs the long throughput and commit runs of `dv/long.list`, which stay outside CI. `make synth` synthesizes the large build at the slow corner, and each of its units alone for the unit's own estimated paths. `make pnr` takes the small build whole and every unit of the large build through place and route, and ends with one table of the sign-off figures. The tools that run each step, and their versions, are listed in `tools/README.rst`.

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

The figures below are those of release 1.3. `make synth` ran on commit `881cd90`, `make pnr` on `28c0827`, `make long` on `a033921` and `.ci/run` on `2ae63b7`. The commits between them change the testbench, the model, the mutant table, the scripts of the copy check, the C++ optimization of the test models, the coverage stage of CI and the documents, so every run saw the same RTL.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency from the aligned tick of the condition to `trig_accept_o` | exactly 40 ticks in both builds | 40 ticks on every accept, both builds, over random legal settings and across commits, with and without the filter, under every readout scope | `make test` (`tb_latency_large`, `tb_latency_small`, every `tb_filter_*` and `tb_readout_*` test) |
| `tower_read_o` | high with the accept only, the towers of the accept's scope | equal to the model on every tick of every top-level test, both builds | `make test` |
| Decisions with no injection | release 1.2's decisions | every test of release 1.2 passes unchanged against the model. The long runs give the same requests and accepts as releases 1.1 and 1.2 | `make test`, `make long` |
| One-copy upsets | no decision changes, the count adds one per upset | no record, message, counter or `irq_o` level differs from the model over one-copy injections into words of every unit in every image, and `CFG_UPSETS` and `CFG_UPSET_FLAGS` read as predicted after each (`tb_upset_one_copy_*`). Copy masks 1 to 7 behave as the specification says (`tb_upset_masks_*`) | `make test` |
| Injections into active words with requests in flight | the tick of the specification | every field's read tick swept in both builds, with both outcomes seen, and random injections under traffic, all equal to the model (`tb_inflight_*`) | `make test` |
| Throughput at 250 kHz Poisson, 2 µs window, record sink ready 75% | no record lost or duplicated | none lost or duplicated over 10,559 requests and 7,028 accepts in the small build and 2,108 requests and 1,387 accepts in the large build. The record port carries beats on 0.3% of ticks, and the message port's `tvalid` is high on 0.12% (small) and 0.11% (large) | `make long` |
| Commit cost | at most 44 dead ticks per commit | at most 44 Config ticks on each of 1,000 random commits under 100 kHz traffic in each build (277 requests and 141 accepts in the large build, 182 and 92 in the small), and on a commit held behind a chattering channel | `make long`, `make test` (`tb_held_commit_large`) |
| Records judged by the image their epoch names | every record over 1,000 commits | every record of both 1,000-commit runs matches the model's prediction from that image, and so do the accepts around the commits of `tb_readout_commit_*` that change the scopes, enables and increment | `make long`, `make test` |
| Accounting | live plus dead equals elapsed at every PPS | exact at every snapshot that the tests read, with removed requests counted in `filtered` and per-accept windows up to 65,535 ticks | `make test` (`tb_accounting_small`, `tb_filter_counter_*`, `tb_readout_step_*`, `tb_readout_backpressure_*` and every snapshot check) |
| Clock of the large build, slow corner | 480 MHz (2,083 ps) | +115 ps in synthesis's estimate with wires, +409 ps setup and +12.5 ps hold without wires before clock-tree synthesis | `make synth` |
| Units synthesized alone, estimate with wires | 100 ps on every path | at least +101.2 ps on every unit (vt_evt +101.2 ps, vt_mon +101.8 ps, vt_l2 +103.2 ps, vt_in +106.2 ps, vt_cfg +113.6 ps, vt_acd +116.7 ps, vt_pu +173.0 ps, vt_menu +194.7 ps, vt_time +233.2 ps, vt_ro +377.6 ps, vt_trk +384.0 ps, vt_regs +408.1 ps). Synthesis aims at 1,983 ps, because it otherwise spends all spare time on area | `make synth` |
| Size of the large build | | 566,780 cells, 108,161 of them registers, 91,484 µm² (release 1.2: 347,705 cells, 84,495 registers, 62,533 µm²) | `make synth` |
| Three copies per stored bit | three registers, each fed by its own voter | 11,786 stored bits with 35,358 copies and 35,358 voters in the large build, as many as the RTL elaborates. The same check passed on every unit synthesized alone and on every routed block, the small build after the layout setting that the layout table below describes | `make synth`, `make pnr` |
| Proofs | proved | 11 of 11: switch only on a quiet tick, switch within its bound, no record or message lost or duplicated (small and large), the 64-bit tick counter through its carry, and the three-copy cell and word (one copy written with any value never changes what readers see, and the copies agree on the next tick), each with a cover trace where it has one | `make formal` |
| Mutants | every row killed, at most 2 waived | 51 killed, 2 waived with their reasons, out of 53 deliberate faults (7 of them drawn in release 1.3 from the three-copy cell, the image word and bank, the configuration master and the register block, all killed) | `make mutants` |
| Coverage of the RTL | 90% of lines and branches, every cover point | 98.1% of lines (2,130 of 2,171), 97.5% of branches (540 of 554), 251 of 251 cover points, and one cover point excluded with its reason (the tick counter's carry, proved instead). vt_tmr_copy, vt_ro and vt_ro_image have every line and branch | `make coverage` |
| CI on this 8-core machine | half an hour | 174 checks passed in 21 minutes on a clean clone with an empty HOME, with nothing else running (lint 42 s, elab 2 s, formal 149 s beside them, test 470 s, mutants 658 s, coverage 4 s) | `.ci/run` |
| CI pinned to two CPUs | well inside two hours | 174 checks passed in 70 minutes on a clean clone with an empty HOME, with nothing else running (lint 47 s, elab 3 s, formal 164 s beside them, test 1,677 s, mutants 2,371 s, coverage 4 s). The large top-level model took 745 s to compile | `.ci/run` |

Every test of `dv/tests.list` also passed in the simulator with the property checkers bound, as `doc/verification.rst` records.

Place and route (`make pnr`, one run of 97 minutes on this machine while the long runs, the mutants and the test list shared it) takes the small build whole and every unit of the large build from the one layout config and unit constraints, at 480 MHz with separate minimum and maximum port delays. Every block below has every net routed, no router violation, no negative setup or hold slack at WC and BC, and a routed netlist that the equivalence check proves equal to its RTL. The copy check passed on every unit of the large build. On the small build it first failed: the layout's timing repair had rebuilt one gate of the one-bit fallback cell of vt_cfg so that copies 0 and 1 read a gate inside copy 2. The layout config now sets `SKIP_PIN_SWAP`, which keeps that repair from rebuilding logic, and the small build's row below is from its second run with that setting (`tools/pnr.sh` on commit `368e2f9`, 39 minutes), which passed every step. The units were laid out before the setting. The small build's synthesized netlist leaves reset from X with every control output known and passes the `latency` test.

| Block | Cells | Area (µm²) | WC setup (ps) | BC hold (ps) | Router violations | Equivalence | Copy check |
|---|---|---|---|---|---|---|---|
| small build | 266,918 | 42,057.3 | +120.1 | +16.7 | 0 | proved | passed, 4,142 bits |
| vt_in | 332,807 | 46,119.6 | +351.7 | +16.5 | 0 | proved | passed, 9,000 bits |
| vt_trk | 28,629 | 3,798.8 | +876.0 | +19.0 | 0 | proved | passed, 960 bits |
| vt_l2 | 15,876 | 2,342.3 | +862.6 | +18.5 | 0 | proved | passed, 276 bits |
| vt_acd | 41,373 | 6,496.4 | +619.3 | +19.6 | 0 | proved | passed, 21 bits |
| vt_menu | 142,412 | 19,892.4 | +118.6 | +19.4 | 0 | proved | passed, 1,332 bits |
| vt_ro | 12,325 | 1,570.6 | +737.0 | +20.8 | 0 | proved | passed, 144 bits |
| vt_pu | 14,566 | 2,090.1 | +453.5 | +20.0 | 0 | proved | passed, 30 bits |
| vt_time | 1,007 | 142.5 | +573.9 | +23.0 | 0 | proved | passed, no cells |
| vt_evt | 17,465 | 2,323.3 | +384.2 | +29.5 | 0 | proved | passed, no cells |
| vt_cfg | 5,146 | 663.3 | +221.9 | +20.5 | 0 | proved | passed, 23 bits |
| vt_regs | 4,503 | 539.1 | +698.7 | +23.9 | 0 | proved | passed, no cells |
| vt_mon | 100,913 | 17,576.0 | +163.0 | +10.8 | 0 | proved | passed, no cells |

The rate monitor's 12 register files are placed by `syn/vt_mon_macros.tcl`, in back-to-back pairs with each pin edge facing its own channel of cells and every pin on an M4 track halfway between M5 tracks. The automatic macro placement left its pins off the tracks, and the router could not clear the pin edges.

## Known issues

- The specification bounds some ticks loosely, and the tests accept any tick inside the bound: the start of a fallback, the scrubber's schedule and its interrupts, the check of a rollback that meets a bad last-good word, and the end of an injection restarted by a switch. It gives no figure for how long an APB image access, a monitor window read, a walk or an injection delays a noisy-channel detector run, so after one of them the model checks only the order of the run's writes. The `detect_storm` tests make none of them during a run.
- The specification fixes the write of an injection on tick `x + 6` of its access tick `x`, but the model holds that tick exactly only for injections into active plain words. For staging, last-good and ECC words it still accepts any tick up to `x + 8`, and so the flags, count and interrupt of such an injection within the matching span. It would therefore take an arm made in the 6 ticks after an injection into staging, which the specification refuses, and no test makes one.
- The model refuses to judge a strobe that comes while a detector run may still be writing, so the top-level tests keep strobes apart from runs. The vt_mon unit testbench cuts runs with strobes.
- Copies are not placed apart in the layout, because the stock flow has no constraint that keeps them apart, so one ion track can upset two neighbouring copies of a bit. Such an upset changes the word and counts like a one-copy upset, as the specification says.
- A copy held stuck is checked in the vt_cfg unit testbench only, by holding a unit's flag input high for 5,000 ticks and one copy of the epoch for 300 ticks. From the ports an injection makes copies differ for one tick, so no top-level test holds a copy. For the same reason two flags cannot rise on one tick at the top level, and that cover point is hit in the unit testbench.
- No mutant row lies on the units' upset-flag registers. The rows of release 1.3 were drawn from the cell, the image word and bank, the configuration master and the register block, and the flag registers are checked by the top-level upset tests.
- The unit testbench of vt_l2 drives first pairs up to the build's highest layer pair (11 or 7), as the tracker reports them, so class limits of 12 to 15 are seen only as limits above every difference. Near a switch that changes the settle span, it accepts a tower set computed under either span in use, not only the one that the image of the request's tick gives. A stricter check of the same RTL, run once outside the suite over three seeds a build, found no difference.
- The menu has no unit testbench. Its readout stages are checked at the top level against the model, by their own assertions, and once by a bench outside the suite that compared them with an independent model over about 80,000 requests a build.
- The units of the large build were laid out before the layout config set `SKIP_PIN_SWAP`, and the small build after it. Each passed the copy check as it was run.
