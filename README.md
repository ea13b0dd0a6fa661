# Vulpecula-TRG

Vulpecula-TRG is the first-level trigger block of a pair-conversion gamma-ray telescope. It samples 584 discriminator lines (16 tracker towers of 12 layer pairs, a 96-tile anticoincidence shield and 8 external lines), forms a three-in-a-row tracker coincidence in every tower, applies a region-of-interest veto through a reloadable tile geometry map, and decides through a menu of 16 engines whether to accept. A track-direction filter compares the first triggering layer pairs of the towers that trigger in a short span after each request, and an engine can remove, or only sample, requests of chosen filter classes. Every accept leaves on `trig_accept_o` exactly 40 ticks (at 480 MHz) after the tick on which its condition first held, together with the towers to read on `tower_read_o`, which the engine's readout scope and a tower enable word choose. The readout window grows with the number of towers read. Each accept produces an accept message at once and, when its readout window closes, an eight-beat summary record, both on 64-bit AXI4-Stream ports. Configuration is written through APB4 into a staging image, checked by CRC-32 and switched in only on a quiet tick, so every event is judged by one image and the record's epoch names it. Every configuration word without check bits is held in three copies, each refreshed from its own two-of-three voter on every tick, and copy disagreements are counted and flagged per unit and image. The calorimeter's energy sum arrives on a clock of its own, crosses into the trigger through a small asynchronous queue and forms two more primitives, which can stand in for or be combined with the calorimeter's discriminator lines, and each record carries the peak sum of its event. The accept messages can leave on the AXI4-Stream port, on a SpaceWire link, or on both, by a route that each message latches at its accept, and the link resends every message that it cannot be sure has arrived. The link also carries SpaceWire time codes both ways: the block can be the link's time master, sending a code on every second, and it takes each valid code that it receives as a tick with its own tick count captured.

A small build (4 towers of 8 layer pairs, 32 tiles, 136 lines) comes from the same RTL, selected by `rtl/vt_small.f`.

## Release 1.6

This tree is release 1.6 of the block, which the `VERSION` register reads as 0x00000106. Release 1.6 adds SpaceWire time codes to the port of release 1.5, through the time-code interface of ECSS-E-ST-50-12C. The port receives time codes in Run, keeps a receive counter, takes a code only once the parity of the character after it has been checked, counts valid, out-of-step and reserved-flag codes, and captures the 64-bit tick count of every valid tick, which you read coherently like `TIME_LO` and `TIME_HI`. As the time master it steps a transmit counter on every snapshot strobe but a late PPS and sends the code as one 14-bit unit ahead of FCTs and N-characters, never before this end's first FCT of a start and never twice in a row. The new block `vt_spw_time` holds the time master. Registers 0x144 to 0x164 and interrupt bit 13 control and report the time codes. With the time master off, every decision, message, record and counter is that of release 1.5, apart from the counts and capture of codes received from the peer, which release 1.5 ignored. The release also fixes the tick on which `CFG_STATUS` shows a command, gives the message and record streams one output register module, and adds tests of the calorimeter crossing with edges that meet and of samples in flight at either reset. Release 1.5 added the SpaceWire port, release 1.4 the calorimeter sum input, release 1.3 the triple-redundant configuration store, release 1.2 partial readout and release 1.1 the track-direction filter. The tree contains:

- the RTL of every unit in both builds, with the register header `sw/vt_regs.h`,
- the specification `doc/interface.rst`, the design review and the verification notes,
- the reference model, the top-level and unit testbenches, the proofs, the link model and the mutant table,
- the synthesis and layout scripts with their constraints, and the figures below.

Every check of `make lint test elab coverage formal mutants` passes through `.ci/run`, and so do `make synth`, `make pnr` (for the blocks that release 1.6 changed), `make long` and `make model` outside CI. `.ci/run` took 32 minutes on eight cores. The run pinned to two CPUs was not timed to its end, as the known issues say.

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
   ^ fe_busy_i, FIFO full           |           | tile edges    |    ^ start, sent,
                                    +--> trig_accept_o,         v    | finish, rewind
                                         tower_read_o         +--------+
                                                              | vt_spw |<=> spw_d/s_o, spw_d/s_i
                                                              +--------+
```

vt_l2 takes the towers and first pairs from vt_trk beside vt_menu and hands the menu each request's filter class and tower set, from which the menu works out the towers read and the window length. vt_ro gives the menu the readout settings of the image in use. The units vt_in, vt_trk, vt_l2, vt_acd, vt_menu, vt_ro and vt_pu each keep their own part of the staging, active and last-good images, which vt_cfg reads and writes over the image bus and switches in every unit on the same quiet tick. Each of them also sends vt_cfg one upset flag per image, which vt_cfg gathers with the flag of its own cells. vt_cfg also blocks or holds request formation in vt_menu and gives vt_evt the epoch. The accept also goes to vt_evt and vt_mon directly, and vt_pu takes the low-threshold tile edges from vt_in. vt_time sends the tick count and the snapshot strobe to vt_ro, vt_evt, vt_mon, vt_regs and vt_spw, and vt_regs reads the rate counters of vt_mon and sets its detector. vt_cal holds the only logic on `cal_clk_i`, an input register and the write side of its queue. In the trigger domain it hands the menu the two sum primitives on the same tick as the shield's, vt_pu the moving sum in accept time for the energy, vt_mon the edges of both primitives and vt_regs its status, error counts and interrupt event. It keeps its own images like the other banked units.

vt_spw reads the message at the link's pointer in vt_evt and tells vt_evt when a packet starts, when its EOP is taken, when its guard time is over and when the link leaves Run. vt_regs holds its settings and counts its events. It keeps no image words, since its settings are plain registers. Inside vt_spw the time master `vt_spw_time` steps the transmit counter on the strobes and hands the transmitter each waiting code, and the link unit takes received codes and captures the tick count for each tick.

## Features

- Channel conditioning: two-flop synchronizers, alignment delay of 0 to 15 ticks, a glitch filter of 1 to 3 ticks with fixed latency, output mask, leading edges, stretch by age comparison (tracker up to 511 ticks, shield and external up to 127) and stale flags.
- Tracker n-in-a-row (n from 2 to 4) with an AND or OR pair condition and per-layer masks, and the first triggering pair of every tower.
- Shield geometry map with SEC-DED on every word, decoded in line every tick, ROI veto, CNO tag and multiplicity.
- A 256-entry engine table with SEC-DED, 16 engines with prescaler, readout mode and inhibit, and fixed priority.
- A track-direction filter over the towers that trigger within a settle span of 0 to 15 ticks after each request: every pair of towers is tested on every tick against the first-pair limits of its distance class on the tower grid, and each request gets one of four filter classes (no track, single tower, aligned, crossed). Each engine's filter mask removes the requests of chosen classes, and a sample value lets every n-th of them through with a flag.
- Partial readout: each engine reads every enabled tower, the request's tower set, that set and its neighbours on the grid, or no tower, masked by a tower enable word. The towers read leave on `tower_read_o` with the accept, and each accept's window is `min(65,535, max(L, 64) + n * Lt)` for `n` towers read, computed in the spare ticks ahead of the accept stage.
- An accept stage with five tick classes (window, busy, FIFO, config, live), a readout window of 64 to 65,535 ticks, exact live and dead-time accounting, and counts of lost and filtered requests, in two snapshot sets.
- Pile-up flags: pre-window, in-window with a count, late tiles and stale layers.
- Accept messages and records with contiguous sequence numbers and queue space reserved at the accept, each message on the stream port, the link or both.
- Safe reconfiguration: CRC-checked staging, arm, keyed commit, rollback over a checked last-good image, a quiet-tick switch with bound and hold, epoch, scrubber, double-error fallback and error injection.
- A triple-redundant store: every image word without check bits and the configuration master's state in cells of three copies, each reloaded from its own voter on every tick and kept whole through synthesis, with per-unit, per-image upset flags, a saturating count of their rises, an interrupt, and injection into chosen copies.
- A calorimeter energy-sum input on its own clock of 10 to 125 MHz, through an asynchronous queue with Gray pointers and a mark after a dropped sample, each side reset by either reset. The sum has an alignment delay, a link test with a timeout, odd parity with a bad sample replaced by the last good one, a moving sum of 1 to 4 samples, low and high thresholds with edges and stretches, source selects for CAL_LO and CAL_HI, and the peak moving sum over a span of 0 to 63 ticks in every record.
- A SpaceWire-class readout port: data-strobe encoding with parity, NULL, FCT and EOP, the link state machine with its timers and five error kinds, credit-based flow control, a start at 10 Mb/s and 2 to 240 Mb/s in Run, a receiver that takes bit periods down to 4 ticks, an optional address byte, a route per message, a guard time after each EOP, resend from the oldest unfinished message after a link error, abandon while the link is disabled, and counts of every error kind, resent, abandoned, received and sent packets.
- SpaceWire time codes both ways: a receive counter with the validity rule, a take after the next character's parity check, counts of valid, out-of-step and reserved-flag codes, a 64-bit capture of each tick read coherently, an interrupt, and a time master that steps on every strobe but a late PPS, sends each code as one unit ahead of FCTs and N-characters after the first FCT of a start, keeps another character between two codes, and counts codes sent and lost.
- A rate monitor with per-channel and per-engine counters in three banks, and a noisy-channel detector that writes mask bits into staging only.
- An APB4 register block with interrupts and ID, BUILD and VERSION registers, and the C register header `sw/vt_regs.h`.

The ports, the image layout, the registers and every rule that the tests check are specified in `doc/interface.rst`. The review findings and the tests that cover them are in `doc/design_review.rst`, and the testbench, proofs and mutants are described in `doc/verification.rst`.

## Running

```
make lint test elab mutants
```

This is the command that CI runs through `.ci/run`, together with `make formal` and `make coverage`. Set `JOBS` to run tests and mutants side by side, and `TEST_OPT` to change the C++ optimization of the test models (`-O1` by default). `make long` runs the long throughput, commit and link runs of `dv/long.list`, and `make model` the model check of the SpaceWire link rules (it needs the Debian package `rumur`), both outside CI. `make synth` synthesizes the large build at the slow corner, and each of its units alone for the unit's own estimated paths. `make pnr` takes the small build whole and every unit of the large build through place and route, and ends with one table of the sign-off figures. The tools that run each step, and their versions, are listed in `tools/README.rst`.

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

The figures below are those of release 1.6 unless a row names release 1.5. `make synth` ran on commit `a20fe2d`, and `make pnr` on commit `b77ff16`, for the small build, vt_evt, vt_regs and vt_spw. Their RTL is that of the final commit: the commits after `b77ff16` change only the testbench, the model, the mutant table and the documents. The other units of the large build were laid out in release 1.5, on the RTL of commit `90820cd`, and their RTL has not changed since, so their rows are those of release 1.5. `make long` ran as one call on commit `f3da9ee`, whose testbench differs from the final one only in the reads of the `cal_flight` test, which no long run uses. `make model` ran on the final tree. `.ci/run` ran on commit `937bed9`, on eight cores and pinned to two CPUs at the same time. The commits after `937bed9` change the documents and make the mutant script remove the tree copy of every killed or waived row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency from the aligned tick of the condition to `trig_accept_o` | exactly 40 ticks in both builds | 40 ticks on every accept, both builds, over random legal settings and across commits, with and without the filter, under every readout scope, through every CAL source select, with messages on the link and with the port as time master | `make test` (`tb_latency_*`, every `tb_filter_*`, `tb_readout_*`, `tb_cal_latency_*`, `tb_spw_*` and `tb_spw_tc_*` test) |
| Decisions with the time master off | release 1.5's decisions | every test of release 1.5 passes against the model in both builds. The only changes to those tests are the VERSION value, an unmapped address that moved past 0x164, the new ports tied off in the vt_cfg unit testbench, the command tests that now read `CFG_STATUS` on the command tick, and the sweep's scoreboard, which no longer counts a time code's data character as a packet byte. The long throughput and commit runs give the same requests and accepts as in release 1.5 (10,552 and 7,026 small, 2,221 and 1,447 large; 113 and 147 accepts around the 1,000 commits) | `make test`, `make long` |
| Link delivery without errors, time codes on | every message whole, none repeated, in sequence order, no record lost | every message whole and once, in order, no record lost: 7,055 accepts (`P_run` = 2) and 7,022 (`P_run` = 5) in the small build, 1,455 and 1,495 in the large build, under 250 kHz Poisson requests with a 2 µs window, every message on the link, the port as time master on a flywheel period of 6,000 ticks with a late PPS after every flywheel strobe, and codes from the node. No tick was Fifo and no request was lost to it | `make long` (`spw_throughput_*`), `make test` (`tb_spw_tc_throughput_*`) |
| Link delivery under errors | every message whole at least once, in order apart from repeats | every message whole at least once and in order apart from repeats, no record lost: 93 errors in each build (parity, escape and disconnection at all 26 character positions of a packet and at 5 points around the end of `G`, with the 99 repeats predicted and seen), and 58 and 11 random link errors in throughput runs of 6,966 (small, `P_run` = 2) and 1,466 accepts (large, `P_run` = 5) with the port as time master | `make test` (`tb_spw_sweep_*`, `tb_spw_resend_*`), `make long` |
| Time codes received (TC5, TC6) | a tick for each valid code on `m = f + 3`, the capture of `k + 2`, reserved flags and a code before a parity error changing nothing | exact to the tick in the unit testbench at `P_run` of 2, 5 and 240, and equal to the model at the top level in both builds, a capture between the two reads included | `make test` (`spw_unit_tc_receive_*`, `tb_spw_tc_receive_*`, `tb_spw_tc5_reserved_*`, `tb_spw_tc6_parity_*`, `tb_spw_tc_random_*`) |
| Time codes sent (TC1, TC2, TC3) | no code before the first FCT of a start, none for a late PPS, another character between two codes | as required in every test: strobes around a link start with the node's FCT racing the port's NULL, a PPS one tick to half a period after a flywheel strobe, and strobes closer than a code takes with packets finished and FCTs sent | `make test` (`spw_unit_tc_send_*`, `spw_unit_tc_start_*`, `tb_spw_tc1_start_race_*`, `tb_spw_tc2_late_pps_*`, `tb_spw_tc3_close_strobes_*`) |
| Wait of a queued code (TC4) | at most `s + 3 + max(24 P_run, 48 + 11 P_run)` | longest wait 50, 121 and 5,759 ticks against bounds of 73, 123 and 5,763 at `P_run` of 2, 5 and 240 in the unit testbench, and 3,373 against 5,763 at the top level | `make test` (`spw_unit_tc_*`, `tb_spw_tc4_wait_*`) |
| Calorimeter capture window | `k` or `k + 1` only for samples whose edge falls in the window, `k` exactly for every other | of 177 samples in the window in each build, the 10 whose edges met a `clk_i` edge exactly were captured a tick late, and every other sample was exact | `make test` (`tb_cal_window_*`) |
| Samples at a reset of either domain | only samples in flight lost, none changed, repeated or reordered | with each reset alone at every point of a sample's span and just after it: the 8 samples in flight at `cal_rst_ni` lost as allowed, every other sample read | `make test` (`tb_cal_flight_*`) |
| Fifo class with a slow link (S2) | the model's Fifo ticks, losses and accepts, no message lost | equal to the model at `P_run` = 240 with routes 2 and 3 and a stopped sink, both builds | `make test` (`tb_spw_slow_*`) |
| Dead link (S3) | the queue freed once the link is disabled | with no peer and with a peer that grants no credit, the interrupt, the abandoned count and the live trigger after the enable is cleared all equal the model's | `make test` (`tb_spw_no_peer_*`, `tb_spw_withhold_*`) |
| Bit rates (S4, S5) | 10 Mb/s until Run, 2 to 240 Mb/s in Run | every bit before Run timed at 48 ticks, after a restart from `P_run` = 2 too, and `P_run` of 241 and 255 timed at 240 ticks | `make test` (`spw_unit_*`, `tb_spw_restart_rate_*`, `tb_spw_rate_limits_*`) |
| Link rules | at-least-once, in order apart from repeats, no character without credit, no deadlock | all 11,645 states of the Murphi model of both ends checked in 1 s, with up to two errors detected by each end on its own | `make model` |
| Credit | no character without credit, credits within 56 | proved without a bound with every input of the port free | `make formal` (`vt_spw_credit`) |
| Throughput at 250 kHz Poisson, 2 µs window, record sink ready 75% | no record lost or duplicated | none lost or duplicated over 10,552 requests and 7,026 accepts in the small build and 2,221 requests and 1,447 accepts in the large build, with calorimeter samples at 50 MHz and drifting between 40 and 60 MHz | `make long` |
| Commit cost | at most 44 dead ticks per commit | at most 44 Config ticks on each of 1,000 random commits under 100 kHz traffic in each build, with calorimeter samples at 125 MHz and 10 MHz | `make long`, `make test` (`tb_held_commit_large`) |
| Records judged by the image their epoch names | every record over 1,000 commits | every record of both 1,000-commit runs (147 and 113 accepts) matches the model's prediction from that image | `make long`, `make test` |
| Accounting | live plus dead equals elapsed at every PPS | exact at every snapshot that the tests read | `make test` |
| Clock of the large build, slow corner | 480 MHz (2,083 ps) | +103 ps in synthesis's estimate with wires, +405.3 ps setup and +13.6 ps hold without wires before clock-tree synthesis. The worst estimated path is in vt_mon, which release 1.6 did not change | `make synth` |
| Units synthesized alone, estimate with wires | 100 ps on every path | at least +102.7 ps on every unit (vt_pu +102.7 ps, vt_l2 +103.2 ps, vt_cal +105.3 ps, vt_mon +105.6 ps, vt_in +106.2 ps, vt_cfg +109.6 ps, vt_acd +116.7 ps, vt_ro +121.2 ps, vt_evt +123.0 ps, vt_menu +181.0 ps, vt_spw +232.6 ps, vt_time +233.2 ps, vt_regs +297.5 ps, vt_trk +384.0 ps) | `make synth` |
| Size of the large build | | 585,707 cells, 111,335 of them registers, 93,632 µm² (release 1.5: 580,858 cells, 110,985 registers, 93,085 µm²) | `make synth` |
| Three copies per stored bit | three registers, each fed by its own voter | 11,981 stored bits with 35,943 copies and 35,943 voters in the large build, as many as the RTL elaborates, and the same check on every unit and every routed block | `make synth`, `make pnr` |
| Proofs | proved | 19 of 19, the same proofs as release 1.5, with the time master and the new inputs of the port free in the credit proof | `make formal` |
| Mutants | every row killed, at most 2 waived | 102 killed, 2 waived with their reasons, out of 104 deliberate faults (18 of them drawn in release 1.6 from the lines that time codes changed in the port and its registers, all killed) | `make mutants` |
| Coverage of the RTL | 90% of lines and branches, every cover point | 98.1% of lines (3,000 of 3,058), 97.9% of branches (744 of 760), 366 of 366 cover points, among them a valid tick, an out-of-step code, each reserved flag value, a code followed by a parity error, a code sent inside a packet, a code dropped, a code replaced and a late PPS ignored. Excluded with their reasons: the tick counter's carry and the queue's drop arm (two lines), each proved instead | `make coverage` |
| CI on this 8-core machine | half an hour | 328 checks passed in 32 minutes on a clean clone of `937bed9` with an empty HOME, while the two-CPU run below shared the machine (lint 27 s, elab 1 s, formal 368 s beside them, test 647 s, mutants 926 s, coverage 5 s). The large top-level model took 418 s to compile | `.ci/run` |
| CI pinned to two CPUs | well inside two hours | not measured to the end. The run of `937bed9` passed lint, elab, formal (342 s) and test (1,819 s, while the eight-core run shared its CPUs for the first half hour), and its mutant stage had killed or waived 69 of the 104 rows when the disk filled with the mutant copies of both runs and rows failed to build, so it was stopped. Release 1.5 took 67 minutes | `.ci/run` |

The whole test list also ran once in the simulator (`make test SIM=poppy SIM_JOBS_poppy=3`, outside CI) on commit `6ebd4a7`, whose RTL is the final RTL: 198 of 199 passed, model self-test included. The one failure, `tb_cal_flight_large`, was a race between two processes of its testbench, which the two simulators ordered differently, and commit `937bed9` removed it. After that, `tb_cal_flight_large` and `tb_cal_flight_small` passed in the simulator, and `tb_cal_flight_large` also passed with ten more seeds there. The rest of the list was not run in the simulator again.

Place and route (`make pnr PNR_UNITS="vt_evt vt_regs vt_spw"`, one run of 17 minutes while tests shared the machine) takes the small build whole and the three units of the large build whose RTL changed since release 1.5 from the one layout config and unit constraints, at 480 MHz with separate minimum and maximum port delays, and the small build with `cal_clk_i` at 125 MHz. The other rows are those of release 1.5. Every block below has every net routed, no router violation, no negative setup or hold slack at WC and BC, is proved equal to its RTL, and passed the copy check. The crossings column says whether the timing report shows every path between the two clocks under its delay limit. The small build's synthesized netlist leaves reset from X with every control output known. Its `latency` test on the netlist failed inside that run, because the testbench of commit `b77ff16` still expected VERSION 0x00000105, and it passed when run again by hand on the same netlist with the final testbench.

| Block | Cells | Area (µm²) | WC setup (ps) | BC hold (ps) | Router violations | Crossings | Equivalence | Copy check |
|---|---|---|---|---|---|---|---|---|
| small build | 284,852 | 44,584.4 | +171.6 | +13.2 | 0 | limited | proved | passed, 4,337 bits |
| vt_in | 330,983 | 46,020.5 | +387.8 | +16.6 | 0 | none | proved | passed, 9,000 bits |
| vt_trk | 28,599 | 3,792.5 | +760.7 | +19.0 | 0 | none | proved | passed, 960 bits |
| vt_l2 | 15,879 | 2,343.0 | +876.7 | +18.3 | 0 | none | proved | passed, 276 bits |
| vt_acd | 41,329 | 6,489.3 | +594.4 | +19.5 | 0 | none | proved | passed, 21 bits |
| vt_menu | 137,245 | 19,572.8 | +191.6 | +19.2 | 0 | none | proved | passed, 1,344 bits |
| vt_ro | 12,295 | 1,568.9 | +699.7 | +20.8 | 0 | none | proved | passed, 144 bits |
| vt_pu | 14,878 | 2,119.9 | +343.0 | +20.0 | 0 | none | proved | passed, 30 bits |
| vt_time | 1,007 | 142.5 | +573.9 | +23.0 | 0 | none | proved | passed, no cells |
| vt_evt | 19,281 | 2,515.1 | +413.3 | +28.2 | 0 | none | proved | passed, no cells |
| vt_cfg | 5,134 | 669.0 | +200.2 | +20.4 | 0 | none | proved | passed, 23 bits |
| vt_regs | 6,995 | 864.3 | +559.1 | +31.5 | 0 | none | proved | passed, no cells |
| vt_mon | 98,606 | 17,360.0 | +90.2 | +13.3 | 0 | none | proved | passed, no cells |
| vt_cal | 8,447 | 1,292.1 | +764.3 | +18.1 | 0 | limited | proved | passed, 183 bits |
| vt_spw | 4,524 | 603.8 | +391.2 | +20.9 | 0 | none | proved | passed, no cells |

The rate monitor's 12 register files are placed by `syn/vt_mon_macros.tcl`, in back-to-back pairs with each pin edge facing its own channel of cells and every pin on an M4 track halfway between M5 tracks. The automatic macro placement left its pins off the tracks, and the router could not clear the pin edges.

## Known issues

- The specification bounds some ticks loosely, and the tests accept any tick inside the bound: the start of a fallback, the scrubber's schedule and its interrupts, the check of a rollback that meets a bad last-good word, and the end of an injection restarted by a switch. It gives no figure for how long an APB image access, a monitor window read, a walk or an injection delays a noisy-channel detector run, so after one of them the model checks only the order of the run's writes. The `detect_storm` tests make none of them during a run.
- The model refuses to judge a strobe that comes while a detector run may still be writing, so the top-level tests keep strobes apart from runs. The vt_mon unit testbench cuts runs with strobes.
- Copies are not placed apart in the layout, because the stock flow has no constraint that keeps them apart, so one ion track can upset two neighbouring copies of a bit. Such an upset changes the word and counts like a one-copy upset, as the specification says.
- A copy held stuck is checked in the vt_cfg unit testbench only, by holding a unit's flag input high for 5,000 ticks and one copy of the epoch for 300 ticks. From the ports an injection makes copies differ for one tick, so no top-level test holds a copy. For the same reason two flags cannot rise on one tick at the top level, and that cover point is hit in the unit testbench.
- No mutant row lies on the units' upset-flag registers. The rows of release 1.3 were drawn from the cell, the image word and bank, the configuration master and the register block, and the flag registers are checked by the top-level upset tests.
- The unit testbench of vt_l2 drives first pairs up to the build's highest layer pair (11 or 7), as the tracker reports them, so class limits of 12 to 15 are seen only as limits above every difference. Near a switch that changes the settle span, it accepts a tower set computed under either span in use, not only the one that the image of the request's tick gives. A stricter check of the same RTL, run once outside the suite over three seeds a build, found no difference.
- The menu has no unit testbench. Its readout stages are checked at the top level against the model, by their own assertions, and once by a bench outside the suite that compared them with an independent model over about 80,000 requests a build.
- A router beyond the link can still lose a packet that this end has finished, which the port cannot recover, as the specification says.
- The reference model does not follow the link bit by bit. The testbench hands it the tick of every EOP that the node model takes and the span in which the link left Run, and the model judges the counts and interrupt bit of link events inside bounded spans. The testbench tells the model of a link exit only after 51 ticks of silence, and the model refuses to judge an exit whose span holds the end of a guard time, so the top-level tests keep their errors at least about 55 ticks before those ends (the sweep's latest point is 3,350 ticks after the EOP). The vt_spw unit testbench checks the guard's end to the tick.
- The link scoreboard knows a packet by its sequence number, so a packet cut before its fourth byte is not tied to a message, and `SPW_RESENT` is judged by the model only where every cut packet can be placed. The sweep tests place them from the pins.
- The model checks `SPW_STATUS` from reset until the link is first enabled. After that the tests judge the state against the node model's and both credits against their bounds, not tick by tick.
- The Murphi model leaves out the link enable and abandons, routes, the release rule and the Fifo test, the message bytes, time codes, counters and the interrupt, and packets sent by the peer. The tests cover these.
- The calorimeter crossing's constraint allows the pointer up to one tick of delay, while the specification's capture window is 100 ps. The layout's actual crossing delay was not measured against the window.
- With strobes closer together than a time code takes and a peer that sends faster than this end, the one other character between two codes can be an FCT every time, because FCTs go first, so the port's own packets can wait until the strobes space out. The specification allows this, and the close-strobe tests throttle the node's traffic. At the flywheel periods of normal use (one second) it cannot happen.
- The specification asks the link to be in Run from a received code to the tick it is taken. The RTL checks this from the tick the code reaches the link (`k + 2`), and the unit testbench's reading from `k`. No test could tell the two apart, because the port is already in Run a few ticks before any code that the node can send after its first FCT.
- The tests accept a code that the link cuts as it leaves Run as either sent or lost, and the top-level tests check the time-code counts against a range and never falling, not to the tick. They read those counts at quiet times, away from a link exit that the testbench has not yet seen.
- A disconnection cannot meet a parity or escape error on one tick, because both need a bit inside the 408 silent ticks, so `spw_unit_error_meet` makes the escape error meet a credit error in Run and a character sequence error in Started and Connecting instead.
- The top-level random time-code test covers codes from the node in its Run state and in Started with the port in Ready, not in every state. The link sweeps run without time codes, and the throughput runs under link errors have time codes from the port only.
- The calorimeter tests show the kept outcome of a sample in flight at a reset only in the model's self-test, because the RTL lost every such sample that the tests placed.
- In the simulator, `tb_cal_flight_large` with `+SEED=9` and the testbench before commit `937bed9` also showed accepts that the model predicted and the design did not give 40 ticks after a `rst_ni`, followed by missing records. Verilator on the same testbench and seed showed only the two access-timing errors of the race. With the final testbench that seed passes in the simulator, but its stimulus after the reset is no longer the same, so the mismatch was not explained.
- Verilator's line coverage counts no hits inside the link's functions (the timer load, the credit update that both credits now share, and the legal-step check of its assertion), so those 17 lines of `vt_spw_link.sv` show as not hit although every call of them runs.
- `.ci/run` pinned to two CPUs was not timed to its end in release 1.6. Its run filled the disk together with the eight-core run, whose mutant copies took about 24 GB, and was stopped in its mutant stage after its other stages had passed. The mutant script now removes the copy of every killed or waived row. The two-CPU figure of release 1.5 was 67 minutes, and release 1.6 adds 18 mutant rows and 23 tests.
- In `cal_flight`, a timed read of a sample whose capture is open steps aside for the first access after `cal_rst_ni` and lands behind it when their setup ticks meet. No seed that was run made such a read step aside, so that path of the testbench has not run.
