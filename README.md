# Vulpecula-TRG

Vulpecula-TRG is the first-level trigger block of a pair-conversion gamma-ray telescope. It samples 584 discriminator lines (16 tracker towers of 12 layer pairs, a 96-tile anticoincidence shield and 8 external lines), forms a three-in-a-row tracker coincidence in every tower, applies a region-of-interest veto through a reloadable tile geometry map, and decides through a menu of 16 engines whether to accept. A track-direction filter compares the first triggering layer pairs of the towers that trigger in a short span after each request, and an engine can remove, or only sample, requests of chosen filter classes. Every accept leaves on `trig_accept_o` exactly 40 ticks (at 480 MHz) after the tick on which its condition first held, together with the towers to read on `tower_read_o`, which the engine's readout scope and a tower enable word choose. The readout window grows with the number of towers read. Each accept produces an accept message at once and, when its readout window closes, an eight-beat summary record, both on 64-bit AXI4-Stream ports. Configuration is written through APB4 into a staging image, checked by CRC-32 and switched in only on a quiet tick, so every event is judged by one image and the record's epoch names it. Every configuration word without check bits is held in three copies, each refreshed from its own two-of-three voter on every tick, and copy disagreements are counted and flagged per unit and image. The calorimeter's energy sum arrives on a clock of its own, crosses into the trigger through a small asynchronous queue and forms two more primitives, which can stand in for or be combined with the calorimeter's discriminator lines, and each record carries the peak sum of its event.

A small build (4 towers of 8 layer pairs, 32 tiles, 136 lines) comes from the same RTL, selected by `rtl/vt_small.f`.

## Release 1.4

This tree is release 1.4 of the block, which the `VERSION` register reads as 0x00000104. Release 1.4 adds the calorimeter energy-sum input to release 1.3: the ports `cal_clk_i`, `cal_rst_ni`, `cal_sum_i`, `cal_par_i` and `cal_valid_i` (the block's second clock domain), the queue `vt_cdc_fifo`, and the unit `vt_cal` with its delay, link test, bad-sample substitution, moving sum, two thresholds, edges and stretches. Menu word bits [15:12] select the source of CAL_LO and CAL_HI (line, sum, OR, AND). Messages and records carry the link state, and records the energy, the peak moving sum over a span of 0 to 63 ticks. `CAL_STATUS` (0x054), `CAL_ERRORS` (0x058), interrupt bit 11 and two more monitor counters report the sum. With the new image words at their defaults every decision, message, record and counter is that of release 1.3 apart from the new fields. Release 1.3 added the triple-redundant configuration store, release 1.2 partial readout and release 1.1 the track-direction filter. The tree contains:

- the RTL of every unit in both builds, with the register header `sw/vt_regs.h`,
- the specification `doc/interface.rst`, the design review and the verification notes,
- the reference model, the top-level and unit testbenches, the proofs and the mutant table,
- the synthesis and layout scripts with their constraints, and the figures below.

Every check of `make lint test elab coverage formal mutants` passes through `.ci/run`, and so do `make synth` and `make long` outside CI. `make pnr` passes on every block but one step: the small build's routed netlist is not yet proved equal to its RTL, as the known issues say. `.ci/run` takes 61 minutes pinned to two CPUs and 24 minutes on eight.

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
 +--------+  +--------+     |   cal_clk_i, cal_sum_i ...   +-----------+
 | vt_trk |  | vt_acd |     |          |                   |  vt_cfg   |==> image bus
 +--------+  +--------+     |          v                   +-----------+
   |  | towers | shield     |   +-------------------+            ^ mask proposals
   |  v        |            |   | vt_cal  queue,    |            |
   | +-------+ |            |   |  sum, primitives  |            |
   | | vt_l2 | |            |   +-------------------+            |
   | +-------+ |            |     | CAL_LO, CAL_HI  | energy     |
   |  | class  |            |     | sums            |            |
   v  v        v            v     v                 |            |
 +--------------------------------+        select   |      +-----------+
 | vt_menu  requests, 16 engines, |-----------------|----->|  vt_mon   |<-- raw edges
 |          filter gate           |                 |      +-----------+
 +--------------------------------+                 |
   | slot, context                                  v
   v
 +--------------------------------+ accept  +-------+ pile-up +--------+
 | vt_ro  accept stage, window,   |-------->| vt_pu |-------->| vt_evt |==> acc_t* messages
 |        dead time, snapshots    |-+       +-------+         |        |==> rec_t* records
 +--------------------------------+ |           ^             +--------+
   ^ fe_busy_i, FIFO full           |           | tile edges
                                    +--> trig_accept_o, tower_read_o
```

vt_l2 takes the towers and first pairs from vt_trk beside vt_menu and hands the menu each request's filter class and tower set, from which the menu works out the towers read and the window length. vt_ro gives the menu the readout settings of the image in use. The units vt_in, vt_trk, vt_l2, vt_acd, vt_menu, vt_ro and vt_pu each keep their own part of the staging, active and last-good images, which vt_cfg reads and writes over the image bus and switches in every unit on the same quiet tick. Each of them also sends vt_cfg one upset flag per image, which vt_cfg gathers with the flag of its own cells. vt_cfg also blocks or holds request formation in vt_menu and gives vt_evt the epoch. The accept also goes to vt_evt and vt_mon directly, and vt_pu takes the low-threshold tile edges from vt_in. vt_time sends the tick count and the snapshot strobe to vt_ro, vt_evt, vt_mon and vt_regs, and vt_regs reads the rate counters of vt_mon and sets its detector. vt_cal holds the only logic on `cal_clk_i`, an input register and the write side of its queue. In the trigger domain it hands the menu the two sum primitives on the same tick as the shield's, vt_pu the moving sum in accept time for the energy, vt_mon the edges of both primitives and vt_regs its status, error counts and interrupt event. It keeps its own images like the other banked units.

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
- A calorimeter energy-sum input on its own clock of 10 to 125 MHz, through an asynchronous queue with Gray pointers and a mark after a dropped sample, each side reset by either reset. The sum has an alignment delay, a link test with a timeout, odd parity with a bad sample replaced by the last good one, a moving sum of 1 to 4 samples, low and high thresholds with edges and stretches, source selects for CAL_LO and CAL_HI, and the peak moving sum over a span of 0 to 63 ticks in every record.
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

The figures below are those of release 1.4. `make synth` ran on the RTL of commit `f26f436`, the layout of the large build's units and `make long` on the same RTL, and `.ci/run` on commit `f26f436` itself. The small build's layout ran on the RTL of commit `a2341d3`, whose vt_cal still cleared the whole calorimeter delay line at a restart instead of its valid bits (commit `2b77801`). The commits after `f26f436` change the testbench's closing report, the layout settings and scripts and the documents.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency from the aligned tick of the condition to `trig_accept_o` | exactly 40 ticks in both builds | 40 ticks on every accept, both builds, over random legal settings and across commits, with and without the filter, under every readout scope, and through every CAL source select at 10, 50 and 125 MHz | `make test` (`tb_latency_*`, every `tb_filter_*`, `tb_readout_*` and `tb_cal_latency_*` test) |
| `tower_read_o` | high with the accept only, the towers of the accept's scope | equal to the model on every tick of every top-level test, both builds | `make test` |
| Decisions with the new words at their defaults | release 1.3's decisions | every test of release 1.3 passes against the model in both builds. One list of image holes in `tb_upset_ecc_*` lost 0x014, which is now a word | `make test` |
| Calorimeter sum | the specification's rules and ticks | every decision, message, record, register read and `irq_o` level equal to the model over sweeps of every sum field, parity errors on every sample of a pulse, link losses, each reset alone, commits and injections in both builds (`tb_cal_*`), and every output of vt_cal equal to its unit testbench's own model on every tick (`vt_cal`, `vt_cal_small`) | `make test` |
| Asynchronous queue | never fills at legal clocks, a drop marks the next sample, every sample read once and in order | proved without a bound, both clocks and resets free, the period assumed where the specification allows it. Exact capture ticks at 10, 50 and 125 MHz and drifting, and drops and marks at a clock faster than allowed (`wrap_cdc_fifo_*`) | `make formal`, `make test` |
| One-copy upsets | no decision changes, the count adds one per upset | no record, message, counter or `irq_o` level differs from the model over one-copy injections into words of every unit in every image, vt_cal's included (`tb_upset_one_copy_*`, `tb_cal_upset_*`). Copy masks 1 to 7 behave as the specification says (`tb_upset_masks_*`) | `make test` |
| Injections | the tick of the specification | every injection, into every image and word, writes on `x + 6`, and arms made 2 to 5 ticks after an injection into staging are refused while later ones arm (`tb_inject_arm_*`). Every field's read tick swept with both outcomes seen (`tb_inflight_*`) | `make test` |
| Throughput at 250 kHz Poisson, 2 µs window, record sink ready 75% | no record lost or duplicated | none lost or duplicated over 10,552 requests and 7,026 accepts in the small build and 2,221 requests and 1,447 accepts in the large build, with calorimeter samples at 50 MHz in the small build and drifting between 40 and 60 MHz in the large build (421,297 samples). The record port carries beats on 0.3% of ticks, and the message port's `tvalid` is high on 0.12% (small) and 0.11% (large) | `make long` |
| Commit cost | at most 44 dead ticks per commit | at most 44 Config ticks on each of 1,000 random commits under 100 kHz traffic in each build, with random sum words and calorimeter samples at 125 MHz (large, 346,285 samples, 334 of them bad) and 10 MHz (small, 19,607 samples), and on a commit held behind a chattering channel | `make long`, `make test` (`tb_held_commit_large`) |
| Records judged by the image their epoch names | every record over 1,000 commits | every record of both 1,000-commit runs (147 and 113 accepts) matches the model's prediction from that image, and so do the accepts around the commits of `tb_cal_commit_*` and `tb_readout_commit_*` | `make long`, `make test` |
| Accounting | live plus dead equals elapsed at every PPS | exact at every snapshot that the tests read | `make test` (`tb_accounting_small`, `tb_filter_counter_*`, `tb_readout_step_*`, `tb_readout_backpressure_*` and every snapshot check) |
| Clock of the large build, slow corner | 480 MHz (2,083 ps) | +157 ps in synthesis's estimate with wires, +455 ps setup and +13.6 ps hold without wires before clock-tree synthesis | `make synth` |
| Units synthesized alone, estimate with wires | 100 ps on every path | at least +102.7 ps on every unit (vt_pu +102.7 ps, vt_l2 +103.2 ps, vt_cal +105.3 ps, vt_mon +105.6 ps, vt_in +106.2 ps, vt_cfg +109.6 ps, vt_acd +116.7 ps, vt_ro +121.2 ps, vt_menu +181.0 ps, vt_regs +188.7 ps, vt_evt +208.3 ps, vt_time +233.2 ps, vt_trk +384.0 ps). Synthesis aims at 1,983 ps, because it otherwise spends all spare time on area | `make synth` |
| Size of the large build | | 578,838 cells, 110,318 of them registers, 92,708 µm² (release 1.3: 566,780 cells, 108,161 registers, 91,484 µm²) | `make synth` |
| Three copies per stored bit | three registers, each fed by its own voter | 11,981 stored bits with 35,943 copies and 35,943 voters in the large build, as many as the RTL elaborates. The same check passed on every unit synthesized alone and on every routed block | `make synth`, `make pnr` |
| Proofs | proved | 15 of 15: the eleven of release 1.3, and four of the calorimeter queue (it never fills at legal clocks and each sample is read on its tick, a drop marks the next sample and every sample is read once and in order at any clocks, and two cover traces) | `make formal` |
| Mutants | every row killed, at most 2 waived | 65 killed, 2 waived with their reasons, out of 67 deliberate faults (14 of them drawn in release 1.4 from the queue, vt_cal and the lines that the calorimeter changed, all killed) | `make mutants` |
| Coverage of the RTL | 90% of lines and branches, every cover point | 98.2% of lines (2,353 of 2,395), 97.7% of branches (606 of 620), 283 of 283 cover points. Excluded with their reasons: the tick counter's carry and the queue's drop arm (two lines), each proved instead | `make coverage` |
| CI on this 8-core machine | half an hour | 220 checks passed in 24 minutes on a clean clone of `8575842` with an empty HOME, while an equivalence check ran beside it at the lowest priority (lint 51 s, elab 2 s, formal 375 s beside them, test 448 s, mutants 639 s, coverage 2 s). The large top-level model took 372 s to compile | `.ci/run` |
| CI pinned to two CPUs | well inside two hours | 220 checks passed in 61 minutes on a clean clone of `f26f436` with an empty HOME, pinned to two CPUs while other runs used the other six (lint 35 s, elab 1 s, formal 292 s beside them, test 1,065 s, mutants 2,285 s, coverage 4 s). The large top-level model took 470 s to compile | `.ci/run` |

Every test of release 1.3's `dv/tests.list` passed in the simulator with the property checkers bound on release 1.3's RTL, and the 29 tests that release 1.4 adds passed in it on release 1.4's RTL, as `doc/verification.rst` records. The tests of release 1.3 were not run in the simulator again.

Place and route (`make pnr`, one run of 53 minutes on six of the eight CPUs while test, coverage, mutant and long runs shared them) takes the small build whole and every unit of the large build from the one layout config and unit constraints, at 480 MHz with separate minimum and maximum port delays, and the small build and vt_cal with `cal_clk_i` at 125 MHz. Every block below has every net routed, no router violation, no negative setup or hold slack at WC and BC, and passed the copy check. The crossings column says whether the timing report shows every path between the two clocks under its delay limit. The register block's first run stopped at pin placement, because its 1,624 pins no longer fitted the die's edge. The layout config now gives it a larger die, and its row below is from a second run of that block alone (`tools/pnr.sh`). The small build's equivalence check ended with no answer after 38 minutes, because with two clocks and two resets it found no relation between the registers. A second run of the check alone on the same netlists, with its job naming both resets held for four ticks as the check's own diagnosis proposed, had not ended after 97 minutes when this release was closed. The small build's synthesized netlist leaves reset from X with every control output known and passes the `latency` test.

| Block | Cells | Area (µm²) | WC setup (ps) | BC hold (ps) | Router violations | Crossings | Equivalence | Copy check |
|---|---|---|---|---|---|---|---|---|
| small build | 278,208 | 43,756.0 | +163.2 | +18.1 | 0 | limited | no answer | passed, 4,337 bits |
| vt_in | 330,983 | 46,020.5 | +387.8 | +16.6 | 0 | none | proved | passed, 9,000 bits |
| vt_trk | 28,599 | 3,792.5 | +760.7 | +19.0 | 0 | none | proved | passed, 960 bits |
| vt_l2 | 15,879 | 2,343.0 | +876.7 | +18.3 | 0 | none | proved | passed, 276 bits |
| vt_acd | 41,329 | 6,489.3 | +594.4 | +19.5 | 0 | none | proved | passed, 21 bits |
| vt_menu | 137,245 | 19,572.8 | +191.6 | +19.2 | 0 | none | proved | passed, 1,344 bits |
| vt_ro | 12,295 | 1,568.9 | +699.7 | +20.8 | 0 | none | proved | passed, 144 bits |
| vt_pu | 14,878 | 2,119.9 | +343.0 | +20.0 | 0 | none | proved | passed, 30 bits |
| vt_time | 1,007 | 142.5 | +573.9 | +23.0 | 0 | none | proved | passed, no cells |
| vt_evt | 17,923 | 2,383.8 | +582.7 | +30.8 | 0 | none | proved | passed, no cells |
| vt_cfg | 5,134 | 669.0 | +200.2 | +20.4 | 0 | none | proved | passed, 23 bits |
| vt_regs | 4,592 | 551.3 | +593.8 | +21.1 | 0 | none | proved | passed, no cells |
| vt_mon | 98,606 | 17,360.0 | +90.2 | +13.3 | 0 | none | proved | passed, no cells |
| vt_cal | 8,447 | 1,292.1 | +764.3 | +18.1 | 0 | limited | proved | passed, 183 bits |

The rate monitor's 12 register files are placed by `syn/vt_mon_macros.tcl`, in back-to-back pairs with each pin edge facing its own channel of cells and every pin on an M4 track halfway between M5 tracks. The automatic macro placement left its pins off the tracks, and the router could not clear the pin edges.

## Known issues

- The specification bounds some ticks loosely, and the tests accept any tick inside the bound: the start of a fallback, the scrubber's schedule and its interrupts, the check of a rollback that meets a bad last-good word, and the end of an injection restarted by a switch. It gives no figure for how long an APB image access, a monitor window read, a walk or an injection delays a noisy-channel detector run, so after one of them the model checks only the order of the run's writes. The `detect_storm` tests make none of them during a run.
- The model refuses to judge a strobe that comes while a detector run may still be writing, so the top-level tests keep strobes apart from runs. The vt_mon unit testbench cuts runs with strobes.
- Copies are not placed apart in the layout, because the stock flow has no constraint that keeps them apart, so one ion track can upset two neighbouring copies of a bit. Such an upset changes the word and counts like a one-copy upset, as the specification says.
- A copy held stuck is checked in the vt_cfg unit testbench only, by holding a unit's flag input high for 5,000 ticks and one copy of the epoch for 300 ticks. From the ports an injection makes copies differ for one tick, so no top-level test holds a copy. For the same reason two flags cannot rise on one tick at the top level, and that cover point is hit in the unit testbench.
- No mutant row lies on the units' upset-flag registers. The rows of release 1.3 were drawn from the cell, the image word and bank, the configuration master and the register block, and the flag registers are checked by the top-level upset tests.
- The unit testbench of vt_l2 drives first pairs up to the build's highest layer pair (11 or 7), as the tracker reports them, so class limits of 12 to 15 are seen only as limits above every difference. Near a switch that changes the settle span, it accepts a tower set computed under either span in use, not only the one that the image of the request's tick gives. A stricter check of the same RTL, run once outside the suite over three seeds a build, found no difference.
- The menu has no unit testbench. Its readout stages are checked at the top level against the model, by their own assertions, and once by a bench outside the suite that compared them with an independent model over about 80,000 requests a build.
- The specification does not say on which tick `CFG_STATUS` first shows a command. A read whose setup tick is the command tick shows it in the model and not yet in the RTL, so the tests read the status from the tick after.
- The small build's layout ran on the RTL before vt_cal's restart was narrowed to the valid bits of its delay line, as the measured results say. The layout was not run again on the final RTL.
- The small build's routed netlist is not proved equal to its RTL. The check ended with no answer once, and a second run that names both resets had not ended after 97 minutes, as the layout results say. Every unit of the large build, vt_cal with its two clocks included, is proved.
- The tests of release 1.3 were not run in the simulator on release 1.4's RTL, only the 29 new ones. Verilator runs every test with the property checkers bound.
- The vt_mon unit testbench ties the calorimeter edge inputs to zero, so the two new counters are checked at the top level only (`tb_cal_monitor_*`, `tb_cal_random_*`).
- The testbench keeps the edges of `cal_clk_i` apart from those of `clk_i` so that every capture tick is exact. When the two clocks' rising edges nearly meet, the capture can slip by one tick, and no test makes that happen.
- A sample in flight when a reset is asserted may be lost, and the tests keep samples out of that span, so no test judges such a sample.
- The SpaceWire-class readout port, the last of the later features that the requirements list, is not built yet. The accept messages leave only on the AXI4-Stream port.
