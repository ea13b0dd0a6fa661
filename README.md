# Vulpecula-TRG

Vulpecula-TRG is the first-level trigger block of a pair-conversion gamma-ray telescope. It samples 584 discriminator lines (16 tracker towers of 12 layer pairs, a 96-tile anticoincidence shield and 8 external lines), forms a three-in-a-row tracker coincidence in every tower, applies a region-of-interest veto through a reloadable tile geometry map, and decides through a menu of 16 engines whether to accept. A track-direction filter compares the first triggering layer pairs of the towers that trigger in a short span after each request, and an engine can remove, or only sample, requests of chosen filter classes. Every accept leaves on `trig_accept_o` exactly 40 ticks (at 480 MHz) after the tick on which its condition first held, together with the towers to read on `tower_read_o`, which the engine's readout scope and a tower enable word choose. The readout window grows with the number of towers read. Each accept produces an accept message at once and, when its readout window closes, an eight-beat summary record, both on 64-bit AXI4-Stream ports. Configuration is written through APB4 into a staging image, checked by CRC-32 and switched in only on a quiet tick, so every event is judged by one image and the record's epoch names it. Every configuration word without check bits is held in three copies, each refreshed from its own two-of-three voter on every tick, and copy disagreements are counted and flagged per unit and image. The calorimeter's energy sum arrives on a clock of its own, crosses into the trigger through a small asynchronous queue and forms two more primitives, which can stand in for or be combined with the calorimeter's discriminator lines, and each record carries the peak sum of its event. The accept messages can leave on the AXI4-Stream port, on a SpaceWire link, or on both, by a route that each message latches at its accept, and the link resends every message that it cannot be sure has arrived. The link also carries SpaceWire time codes both ways: the block can be the link's time master, sending a code on every second, and it takes each valid code that it receives as a tick with its own tick count captured. The port is also an RMAP target, through which the far end of the link reads and writes every register.

A small build (4 towers of 8 layer pairs, 32 tiles, 136 lines) comes from the same RTL, selected by `rtl/vt_small.f`.

## Release 1.7

This tree is release 1.7 of the block, which the `VERSION` register reads as 0x00000107. Release 1.7 makes the SpaceWire port a target of the Remote Memory Access Protocol (ECSS-E-ST-50-52C), so an instrument computer on the far end of the link can read and write the register space as over APB. The new unit `vt_rmap` decodes one command at a time with the header CRC computed a byte per tick, runs each word as an access of a second register port, with the same side effects as an APB access, keeps a buffer of 64 words for verified writes and reads, and builds the reply with its data CRC. It answers every status of the standard that applies to it, discards a packet whose header fails or is cut before its CRC, and counts commands, errors, header errors, discarded packets and replies sent and dropped, with interrupt bit 14. The port gains a receive queue of 64 characters, whose FCT rule keeps the peer's credit at or below 56, and its packetizer sends replies and messages in turns without ever splitting a message. `SPW_CTRL` gains a message protocol identifier for nodes that take both. The register block serves the APB and the target one access at a time, taking turns, with a pair latch for each master and the link-enable clear of an RMAP write deferred to the end of its command. With no RMAP traffic and the identifier off, every decision, message, record and APB access is that of release 1.6 to the tick. Release 1.6 added time codes, release 1.5 the SpaceWire port, release 1.4 the calorimeter sum input, release 1.3 the triple-redundant configuration store, release 1.2 partial readout and release 1.1 the track-direction filter. The tree contains:

- the RTL of every unit in both builds, with the register header `sw/vt_regs.h`,
- the specification `doc/interface.rst`, the design review and the verification notes,
- the reference model, the top-level and unit testbenches, the proofs, the link model and the mutant table,
- the synthesis and layout scripts with their constraints, and the figures below.

Every stage of `.ci/run` passes, in 23 minutes on eight cores, and in 103 minutes pinned to two CPUs before the last changes. `make synth`, `make pnr` (for the small build and the units that the release changes), `make model` and every run of `make long` pass outside CI. Since the first landing of release 1.7 the saturating counts of the register block share one counter bank, the register masters' type is declared once in the package, the RMAP reads of the latched pairs run across a carry of the low word, the long link-error run passes with its test corrected, and the receive queue's longest stretch without a read and the head bytes of every message packet are checked. A staging write refused for the lock now delays an arm walk by one tick instead of dropping a word from it, an injection start is judged by the lock on its setup tick, the arm's command tick included, the calorimeter reset no longer reaches the trigger domain, the netlist reset check includes the link pins, and two of the four waived mutants are proved equivalent.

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
                                                   commands     |    ^ replies
                                                                v    |
                                                              +---------+  second port
                                                              | vt_rmap |------------> vt_regs
                                                              +---------+
```

vt_l2 takes the towers and first pairs from vt_trk beside vt_menu and hands the menu each request's filter class and tower set, from which the menu works out the towers read and the window length. vt_ro gives the menu the readout settings of the image in use. The units vt_in, vt_trk, vt_l2, vt_acd, vt_menu, vt_ro and vt_pu each keep their own part of the staging, active and last-good images, which vt_cfg reads and writes over the image bus and switches in every unit on the same quiet tick. Each of them also sends vt_cfg one upset flag per image, which vt_cfg gathers with the flag of its own cells. vt_cfg also blocks or holds request formation in vt_menu and gives vt_evt the epoch. The accept also goes to vt_evt and vt_mon directly, and vt_pu takes the low-threshold tile edges from vt_in. vt_time sends the tick count and the snapshot strobe to vt_ro, vt_evt, vt_mon, vt_regs and vt_spw, and vt_regs reads the rate counters of vt_mon and sets its detector. vt_cal holds the only logic on `cal_clk_i`, an input register and the write side of its queue. In the trigger domain it hands the menu the two sum primitives on the same tick as the shield's, vt_pu the moving sum in accept time for the energy, vt_mon the edges of both primitives and vt_regs its status, error counts and interrupt event. It keeps its own images like the other banked units.

vt_spw reads the message at the link's pointer in vt_evt and tells vt_evt when a packet starts, when its EOP is taken, when its guard time is over and when the link leaves Run. vt_regs holds its settings and counts its events. It keeps no image words, since its settings are plain registers. Inside vt_spw the time master `vt_spw_time` steps the transmit counter on the strobes and hands the transmitter each waiting code, and the link unit takes received codes and captures the tick count for each tick. The port writes every character it receives in Run into its receive queue, which vt_rmap reads, and vt_rmap hands its replies back to the port's packetizer a character at a time. vt_rmap's word accesses go to vt_regs on a second register port beside the APB, and vt_regs holds the target's settings and counts its events.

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
- An RMAP target on the link: reads and writes of 4 to 256 bytes, verified or not, with or without reply, single address or incrementing, the header and data CRC-8, every status that applies, header errors and cut headers discarded without a reply, a logical address, key and enable, a receive queue of 64 characters with a credit rule that never passes 56, replies and messages in turns, a message protocol identifier, and counts with an interrupt.
- An APB4 register block, shared with the RMAP target one access at a time, with interrupts and ID, BUILD and VERSION registers, and the C register header `sw/vt_regs.h`.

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

The figures below are those of release 1.7 unless a row names an earlier release. `make synth` and `make pnr` ran on commit `bc61a1b`, whose RTL differs from the final RTL only in one assertion, which synthesis leaves out. The throughput and commit runs of `make long` (`throughput_long_*`, `commits1000_*`) ran on commit `7ed81d6`, with the same difference, and gave the figures of release 1.6. The long RMAP runs ran on commit `f3e444d`, and `rmap_link_errors_long_large` again with its corrected test on the testbench of commit `0090bb5`. The other rows of `dv/long.list` ran on commit `6cda098`, before the counter bank, and gave the figures of release 1.6, and their units' RTL has not changed since. `make model` ran on the final link model. `.ci/run` ran on commit `c241c8f` on eight cores, and the commit after it changes only this README.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency from the aligned tick of the condition to `trig_accept_o` | exactly 40 ticks in both builds | 40 ticks on every accept, both builds, over random legal settings and across commits, with and without the filter, under every readout scope, through every CAL source select, with messages on the link and with the port as time master | `make test` (`tb_latency_*`, every `tb_filter_*`, `tb_readout_*`, `tb_cal_latency_*`, `tb_spw_*` and `tb_spw_tc_*` test) |
| Decisions with no RMAP traffic and the identifier off | release 1.6's decisions and APB timing | every test of release 1.6 passes against the model in both builds (all 240 rows of the test list and the model self-test pass in the two-CPU run of `.ci/run` on commit `9b42d1e`). The only changes to those tests are the VERSION value, an unmapped address that moved past 0x178, the new ports tied off in the vt_cfg unit testbench, a read of `IRQ_STATUS` after each reset of the reset test, and wait states added to an APB access only for the ticks it met an RMAP access, which only the RMAP tests make. With no reply offered and the identifier off the 22 older vt_spw unit tests pass unchanged | `make test` |
| Link delivery without errors, time codes on | every message whole, none repeated, in sequence order, no record lost | every message whole and once, in order, no record lost: 7,055 accepts (`P_run` = 2) and 7,022 (`P_run` = 5) in the small build, 1,455 and 1,495 in the large build, under 250 kHz Poisson requests with a 2 µs window, every message on the link, the port as time master on a flywheel period of 6,000 ticks with a late PPS after every flywheel strobe, and codes from the node. No tick was Fifo and no request was lost to it | `make long` (`spw_throughput_*`), `make test` (`tb_spw_tc_throughput_*`) |
| Link delivery under errors | every message whole at least once, in order apart from repeats | every message whole at least once and in order apart from repeats, no record lost: 93 errors in each build (parity, escape and disconnection at all 26 character positions of a packet and at 5 points around the end of `G`, with the 99 repeats predicted and seen), and 58 and 11 random link errors in throughput runs of 6,966 (small, `P_run` = 2) and 1,466 accepts (large, `P_run` = 5) with the port as time master. With time codes, the sweeps made 188 errors in each build, every point once with the port's code waiting and once with it on the wire and the node's code just ahead of the error, and saw the 200 repeats that they predicted, and the port's counts of codes sent and lost were the model's, with the 45 (small) and 51 (large) codes that the model left open all counted as sent | `make test` (`tb_spw_sweep_*`, `tb_spw_tc_sweep_*`, `tb_spw_resend_*`), `make long` (`spw_sweep_*`, `spw_tc_sweep_*`) |
| Time codes received (TC5, TC6) | a tick for each valid code on `m = f + 3`, the capture of `k + 2`, reserved flags and a code before a parity error changing nothing | exact to the tick in the unit testbench at `P_run` of 2, 5 and 240, and equal to the model at the top level in both builds, a capture between the two reads included | `make test` (`spw_unit_tc_receive_*`, `tb_spw_tc_receive_*`, `tb_spw_tc5_reserved_*`, `tb_spw_tc6_parity_*`, `tb_spw_tc_random_*`) |
| Time codes sent (TC1, TC2, TC3) | no code before the first FCT of a start, none for a late PPS, another character between two codes | as required in every test: strobes around a link start with the node's FCT racing the port's NULL, a PPS one tick to half a period after a flywheel strobe, and strobes closer than a code takes with packets finished and FCTs sent | `make test` (`spw_unit_tc_send_*`, `spw_unit_tc_start_*`, `tb_spw_tc1_start_race_*`, `tb_spw_tc2_late_pps_*`, `tb_spw_tc3_close_strobes_*`) |
| Wait of a queued code (TC4) | at most `s + 3 + max(24 P_run, 48 + 11 P_run)` | longest wait 50, 121 and 5,759 ticks against bounds of 73, 123 and 5,763 at `P_run` of 2, 5 and 240 in the unit testbench, and 3,373 against 5,763 at the top level | `make test` (`spw_unit_tc_*`, `tb_spw_tc4_wait_*`) |
| Calorimeter capture window | `k` or `k + 1` only for samples whose edge falls in the 350 ps window, `k` exactly for every other | of 405 samples in the window in each build, the 10 whose edges met a `clk_i` edge exactly were captured a tick late, and the 395 before an edge and every sample outside the window were exact | `make test` (`tb_cal_window_*`) |
| Capture window in the layout | the write pointer captured late only for edges from 350 ps before a `clk_i` edge up to the edge | the pointer can miss a `clk_i` edge only for write edges from 289.9 ps (WC) and 106.6 ps (BC) before it in the small build in the last layout (307.0 ps in the layout before the queue's reset change), and from 207.2 ps and 91.0 ps before it in vt_cal, and never for a write edge after it. The `clk_i` tree arrives 307 to 327 ps after the `cal_clk_i` tree at WC in the small build | `make pnr` |
| Capture at the end of a reset | the level at the edge that starts tick 0 captured on tick 0 | 56 releases of `rst_ni` at seven points of a cycle, with a tower's lines high from 4 ticks before tick 0 to 3 after it and the PPS and a busy line high across the release, all accepted on tick 40 with the snapshots, messages and records of the model, in both builds and both simulators. On the RTL before the fix 35 of them were accepted on tick 41 and the PPS strobe came a tick late | `make test` (`tb_reset_release_*`) |
| Samples at a reset of either domain | only samples in flight lost, none changed, repeated or reordered | with each reset alone at every point of a sample's span and just after it, every sample read once and in order, and the 11 samples in flight at `cal_rst_ni` kept, which is allowed. In the queue's reset test, with a consumer register that has a setup window of 40 ps and 30 ps of skew on one reset branch, 62 falls of `cal_rst_ni` (42 of them next to a `clk_i` edge) and 8 of `rst_ni` in traffic gave no sample changed, repeated or taken from a change between `clk_i` edges in either build. The queue before the change failed the same test with samples read twice | `make test` (`tb_cal_flight_*`, `wrap_cdc_fifo_reset*`) |
| Fifo class with a slow link (S2) | the model's Fifo ticks, losses and accepts, no message lost | equal to the model at `P_run` = 240 with routes 2 and 3 and a stopped sink, both builds | `make test` (`tb_spw_slow_*`) |
| Dead link (S3) | the queue freed once the link is disabled | with no peer and with a peer that grants no credit, the interrupt, the abandoned count and the live trigger after the enable is cleared all equal the model's | `make test` (`tb_spw_no_peer_*`, `tb_spw_withhold_*`) |
| Bit rates (S4, S5) | 10 Mb/s until Run, 2 to 240 Mb/s in Run | every bit before Run timed at 48 ticks, after a restart from `P_run` = 2 too, and `P_run` of 241 and 255 timed at 240 ticks | `make test` (`spw_unit_*`, `tb_spw_restart_rate_*`, `tb_spw_rate_limits_*`) |
| RMAP commands and statuses | every command kind and every status of the specification's table, each with what it writes, and every reply byte | every reply equal to the model byte for byte and checked by the node's own decoder, statuses 0, 2, 3, 4, 5, 6, 7 and 10 all seen at the top level in both builds, and in the vt_rmap unit testbench every command code, every status with the words written and 1,500 random batches a build with resets in traffic, compared on every tick | `make test` (`tb_rmap_commands_*`, `rmap_unit_*`) |
| Cut headers (RM3) | discarded without a reply, counted, interrupt | cuts by EOP and by EEP after every header byte and just after the header CRC: 128 header errors and 16 discarded packets counted as the model says, no reply for any of them, statuses 5 and 7 only after the header CRC | `make test` (`tb_rmap_cuts_*`, `rmap_unit_cuts`) |
| Receive queue held full (RM1) | the peer's credit never above 56, no character lost | the node's credit at most 55 and the queue at most 63 at the top level, every command answered; in the unit testbench the queue held at 56 with both credits at 0 and every one of 63 FCTs checked against the rule | `make test` (`tb_rmap_queue_full_*`, `spw_unit_queue_full`), `make formal` (`vt_spw_credit`), `make model` |
| Longest stretch without a read of the receive queue | at most `64 (2 + w) + 3121 P_run` ticks (12,612 at `P_run` = 4 with local registers) | at most 1,835 ticks (small) and 1,575 (large) while the node held credit, each stretch taken at its longest from the pins (from the earliest tick a command's EOP can be read to the tick its reply counts as sent), so the real stretches are shorter | `make test` (`tb_rmap_queue_full_*`) |
| Messages and replies to one node (RM2) | every packet told apart by its protocol identifier | every message and reply dispatched by its second byte, 12 messages a build with the identifier, and the throughput runs with it on | `make test` (`tb_rmap_pid_*`, `tb_rmap_throughput_*`) |
| Two masters (RM4) | APB timing of release 1.6 with the target idle, one access at a time, a pair latch per master | every test of release 1.6 passes unchanged apart from the VERSION value and the new registers. 43 (small) and 61 (large) APB accesses waited behind RMAP accesses with the wait states and values of the model, and interleaved 8-byte reads of `TIME_LO` and 12-byte reads of `SPW_TC_TIME_LO` were coherent beside APB reads of both pairs. Across a carry of the low word, reached by a tick count that the testbench deposits, an 8-byte read whose low word was taken one tick before the carry returned 0x1_FFFFFFFF, and a 12-byte read returned the whole capture taken 27 ticks before the carry although a later code was captured between its words, each equal to the model, with APB reads of both pairs on the same ticks | `make test` (`tb_rmap_meet_*`, `tb_rmap_wrap_*` and every older test) |
| Link enable cleared over RMAP (RM5) | the command written whole and answered before the link leaves Run | every word written, the reply counted as sent and the command as done before the link left Run, and a later APB write cancelled the clear | `make test` (`tb_rmap_link_clear_*`) |
| Reply delay, link idle, no APB access | the specification's bounds (first bit by `k + 27 + 36 P_run` for one word and `k + 453 + 36 P_run` for 64) | at `P_run` = 2 in both builds, with the ready tick of all 10 commands the specification's: first bit of a one-word read of a local register at `k + 21` (bound `k + 79`), of a 64-word read at `k + 141` (`k + 205`), of 64 staging words at `k + 405` (`k + 461`) and of 64 monitor words at `k + 457` (`k + 525`), and the last of them counted as sent at `k + 5,847` (`k + 5,915`). The bounds' allowances for FCTs, a waiting message and a time code were not used | `make test` (`tb_rmap_delay_*`) |
| Throughput with RMAP reads | every message whole and in order, no record lost, every reply correct, 40 ticks on every accept | every message whole and once, in order, no record lost, 40 ticks on every accept: 1,327 accepts at `P_run` = 2 (large) and 1,320 at `P_run` = 5 (small) under 250 kHz Poisson requests with a 2 µs window, every message on the link with the protocol identifier, while the node read 16 words over RMAP 80 times, each reply whole and equal to the model's. No tick was Fifo and no request was lost. The long run of 1,000 random commands (small) passed with every reply equal to the model's | `make test` (`tb_rmap_throughput_*`), `make long` (`rmap_throughput_*`) |
| Link rules with RMAP | at-least-once, in order apart from repeats, no message split by a reply, no queue overflow, both credits within the cap, no deadlock | all 2,669,598 states of the Murphi model checked, with the peer's commands, the receive queue, replies and messages in turns and up to two errors, in 186 s on two threads. The rule of the review's first draft, without the cap of 48, gives the counterexample of RM1 | `make model` |
| Credit | no character without credit, credits within 56 | proved without a bound with every input of the port free | `make formal` (`vt_spw_credit`) |
| Throughput at 250 kHz Poisson, 2 µs window, record sink ready 75% | no record lost or duplicated | none lost or duplicated over 10,552 requests and 7,026 accepts in the small build and 2,221 requests and 1,447 accepts in the large build, with calorimeter samples at 50 MHz and drifting between 40 and 60 MHz | `make long` |
| Commit cost | at most 44 dead ticks per commit | at most 44 Config ticks on each of 1,000 random commits under 100 kHz traffic in each build, with calorimeter samples at 125 MHz and 10 MHz | `make long`, `make test` (`tb_held_commit_large`) |
| Records judged by the image their epoch names | every record over 1,000 commits | every record of both 1,000-commit runs (147 and 113 accepts) matches the model's prediction from that image | `make long`, `make test` |
| Accounting | live plus dead equals elapsed at every PPS | exact at every snapshot that the tests read | `make test` |
| Clock of the large build, slow corner | 480 MHz (2,083 ps) | +133 ps in synthesis's estimate with wires, +137.7 ps setup and +12.7 ps hold without wires before clock-tree synthesis. The worst estimated path runs from `psel_i` into the register block's read data | `make synth` |
| Units synthesized alone, estimate with wires | 100 ps on every path | at least +100.1 ps on every unit (vt_in +100.1 ps, vt_pu +102.7 ps, vt_l2 +103.2 ps, vt_mon +105.6 ps, vt_ro +107.6 ps, vt_acd +116.7 ps, vt_evt +123.0 ps, vt_cfg +127.1 ps, vt_spw +134.5 ps, vt_regs +136.0 ps, vt_menu +181.0 ps, vt_rmap +218.0 ps, vt_time +242.9 ps, vt_cal +254.0 ps, vt_trk +384.0 ps). The worst path of vt_cfg alone is the new one from the key to the staging lock, which the register block now reads | `make synth` |
| Size of the large build | | 597,370 cells, 114,707 of them registers, 95,380.7 µm² (release 1.6: 583,248 cells, 111,335 registers, 93,341.7 µm²). vt_rmap alone has 9,322 cells, 2,459 of them registers, most of them its buffer of 64 words | `make synth` |
| Three copies per stored bit | three registers, each fed by its own voter | 11,981 stored bits with 35,943 copies and 35,943 voters in the large build, as many as the RTL elaborates, and the same check on every unit and every routed block | `make synth`, `make pnr` |
| Proofs | proved | 19 of 19, the proofs of release 1.6 with the credit proof extended to the receive side (the queue never overflows and its level, the receive credit and an open packet's EEP never exceed 64, with the queue's pop and the reply inputs free), and the calorimeter queue's proofs extended to its resets: each side of the queue is reset by the trigger reset alone, a calorimeter reset loses no word already written, and the slot that the reader shows is never written | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | met: of 141 deliberate faults, 137 killed, M23 and M129 proved equivalent and M30 and M121 waived with their reasons, on commit `c241c8f`. Release 1.7 adds M111 to M137 from vt_rmap and the changed lines of the port and the register block, M138 to M141 from the counter bank and the port's changed register lines, and M142 to M147 from the changed lines of the calorimeter queue, the bus arbitration and the injection lock. M23 and M129, reset values that cannot show at the ports, are proved equivalent from reset with eqy, and M30 and M121 are the two waived rows | `make mutants` |
| Coverage of the RTL | 90% of lines and branches, every cover point | 98.4% of lines (3,572 of 3,631), 98.2% of branches (872 of 888) and 408 of 408 cover points with nothing excluded, on commit `c241c8f`, among them every RMAP status, a discarded packet, a header error, a reply dropped, a reply and a message taking turns, the receive queue full, both masters meeting, an APB access waiting for an RMAP access and the reverse, and the deferred link-enable clear applied and cancelled. the carry of the tick counter, hit by `tb_rmap_wrap_*`. The calorimeter queue and its input register have every line and branch hit | `make coverage` |
| CI on this 8-core machine | half an hour | met: on a clean clone of `c241c8f` with an empty HOME, in 23 minutes, lint 24 s, elab 2 s, formal 336 s beside them and the tests, test 728 s (247 passed), mutants 581 s (137 killed, 2 proved, 2 waived, of 141) and coverage 7 s, 413 checks passed. An earlier run on `9eab6e2`, whose RTL and tests are the same, took 28 minutes while long runs used two other CPUs | `.ci/run` |
| CI pinned to two CPUs | well inside two hours | inside by 17 minutes, short of the margin asked for: on a clean clone of `9b42d1e` with an empty HOME, in 103 minutes, lint 38 s, elab 2 s, formal 561 s beside them and the tests, test 3,596 s (241 passed), mutants 2,537 s (133 killed, 4 waived, of 137) and coverage 15 s, 403 checks passed, while synthesis, a layout and tests used the other six CPUs for the first hour. Release 1.6 took 130 minutes. See the known issues Not run again pinned to two CPUs after that commit | `.ci/run` |

The whole test list ran once more in the simulator (`make test` with the simulator that `tools/README.rst` names, outside CI) on commit `f28bb0a`, whose RTL is the final RTL: 202 of 204 passed, model self-test included. The two failures, `vt_in` and `vt_in_small`, were of the unit testbench, which still expected the line synchronizers to take nothing in reset, and commit `5d07c5d` changed it. On the final testbench (commit `1733006`) the simulator then ran the 22 rows whose tests changed after `f28bb0a` (`vt_in`, `vt_in_small`, `vt_cfg`, `vt_cfg_small`, `wrap_sync`, `spw_unit_tc_exit_*`, and both builds of `tb_spw_tc_random`, `tb_spw_tc3_close_strobes`, `tb_spw_tc4_wait`, `tb_spw_tc_sweep`, `tb_cal_window`, `tb_cal_flight` and `tb_reset_release`) and the self-test, and all passed. The rest of the list was not run in the simulator on the final testbench. In release 1.7 the simulator ran every `tb_rmap_*` row of both builds, every `spw_unit_*` row and the self-test on commit `6cda098`: all passed but `spw_unit_queue_full`, whose check of the node's credit after the queue drains was wrong for most seeds and was corrected (commit `023bc93`). The `tb_rmap_wrap_*` rows and the RMAP and SpaceWire rows whose tests changed later then passed in it on the final testbench, as `tools/README.rst` lists.

Place and route takes the small build whole and the units of the large build that a release adds or changes, from the one layout config and unit constraints, at 480 MHz with separate minimum and maximum port delays, and the small build with `cal_clk_i` at 125 MHz. The last run was `make pnr PNR_UNITS="vt_cfg vt_regs vt_cal"` on commit `bc61a1b`, whose RTL is the final RTL, in 20 minutes, after the changes to the bus arbitration, the injection lock and the calorimeter queue's resets. vt_rmap and vt_spw were laid out on commit `3ac248f` (`make pnr PNR_UNITS="vt_rmap vt_spw vt_regs"`, 54 minutes), and their RTL has not changed since. vt_in, vt_time and vt_ro were laid out in release 1.6 on commit `c47a309`, vt_evt in release 1.6 on commit `b77ff16`, and the other units in release 1.5 on commit `90820cd`, and their RTL has not changed since. Every block below has every net routed, no router violation, no negative setup or hold slack at WC and BC, is proved equal to its RTL, and passed the copy check. The crossings column says whether the timing report shows every path between the two clocks under its delay limit, and the window column gives the span over both corners, in ps from a `clk_i` edge at the pins, in which a write edge of `cal_clk_i` can either make or miss that `clk_i` edge. A write edge before the span always makes it, and one after the span, up to the `clk_i` edge, always misses it. The small build's synthesized netlist leaves reset from X with every control output known, the link outputs `spw_d_o` and `spw_s_o` among them with the receive pair held low, and passes the `latency` test. The rows of units that release 1.7 did not lay out again are those of their last layout.

| Block | Cells | Area (µm²) | WC setup (ps) | BC hold (ps) | Router violations | Crossings | Window (ps) | Equivalence | Copy check |
|---|---|---|---|---|---|---|---|---|---|
| small build | 298,377 | 46,685.4 | +50.1 | +13.8 | 0 | limited | -289.9 to -68.2 | proved | passed, 4,337 bits |
| vt_in | 323,136 | 45,346.8 | +360.5 | +16.5 | 0 | none | none | proved | passed, 9,000 bits |
| vt_trk | 28,599 | 3,792.5 | +760.7 | +19.0 | 0 | none | none | proved | passed, 960 bits |
| vt_l2 | 15,879 | 2,343.0 | +876.7 | +18.3 | 0 | none | none | proved | passed, 276 bits |
| vt_acd | 41,329 | 6,489.3 | +594.4 | +19.5 | 0 | none | none | proved | passed, 21 bits |
| vt_menu | 137,245 | 19,572.8 | +191.6 | +19.2 | 0 | none | none | proved | passed, 1,344 bits |
| vt_ro | 11,759 | 1,555.5 | +718.1 | +20.6 | 0 | none | none | proved | passed, 144 bits |
| vt_pu | 14,878 | 2,119.9 | +343.0 | +20.0 | 0 | none | none | proved | passed, 30 bits |
| vt_time | 1,021 | 142.6 | +576.3 | +23.1 | 0 | none | none | proved | passed, no cells |
| vt_evt | 19,281 | 2,515.1 | +413.3 | +28.2 | 0 | none | none | proved | passed, no cells |
| vt_cfg | 5,053 | 660.3 | +237.1 | +19.9 | 0 | none | none | proved | passed, 23 bits |
| vt_regs | 8,628 | 1,079.5 | +518.8 | +29.1 | 0 | none | none | proved | passed, no cells |
| vt_mon | 98,606 | 17,360.0 | +90.2 | +13.3 | 0 | none | none | proved | passed, no cells |
| vt_cal | 8,417 | 1,287.5 | +132.8 | +19.2 | 0 | limited | -207.2 to -41.1 | proved | passed, 183 bits |
| vt_spw | 7,587 | 1,018.2 | +269.8 | +21.0 | 0 | none | none | proved | passed, no cells |
| vt_rmap | 10,476 | 1,492.6 | +404.8 | +24.5 | 0 | none | none | proved | passed, no cells |

The rate monitor's 12 register files are placed by `syn/vt_mon_macros.tcl`, in back-to-back pairs with each pin edge facing its own channel of cells and every pin on an M4 track halfway between M5 tracks. The automatic macro placement left its pins off the tracks, and the router could not clear the pin edges.

## Known issues

- The specification bounds some ticks loosely, and the tests accept any tick inside the bound: the start of a fallback, the scrubber's schedule and its interrupts, the check of a rollback that meets a bad last-good word, and the end of an injection restarted by a switch. It gives no figure for how long an APB image access, a monitor window read, a walk or an injection delays a noisy-channel detector run, so after one of them the model checks only the order of the run's writes. The `detect_storm` tests make none of them during a run.
- The model refuses to judge a strobe that comes while a detector run may still be writing, so the top-level tests keep strobes apart from runs. The vt_mon unit testbench cuts runs with strobes.
- Copies are not placed apart in the layout, because the stock flow has no constraint that keeps them apart, so one ion track can upset two neighbouring copies of a bit. Such an upset changes the word and counts like a one-copy upset, as the specification says.
- A copy held stuck is checked in the vt_cfg unit testbench only, by holding a unit's flag input high for 5,000 ticks and one copy of the epoch for 300 ticks. From the ports an injection makes copies differ for one tick, so no top-level test holds a copy. For the same reason two flags cannot rise on one tick at the top level, and that cover point is hit in the unit testbench.
- The port's, the time codes' and the RMAP target's saturating counts share one counter bank, so the mutant rows M83 and M106, which stopped the port's and the time codes' counts, are now one fault on the bank's increment, run against two tests, and no row shows a test catching a fault in one bank alone. The change to the bank was proved equal to the register block before it only by way of a netlist of the new RTL (the equivalence checker takes no RTL as the candidate), with registers free, in the large build.
- No mutant row lies on the units' upset-flag registers. The rows of release 1.3 were drawn from the cell, the image word and bank, the configuration master and the register block, and the flag registers are checked by the top-level upset tests.
- The unit testbench of vt_l2 drives first pairs up to the build's highest layer pair (11 or 7), as the tracker reports them, so class limits of 12 to 15 are seen only as limits above every difference. Near a switch that changes the settle span, it accepts a tower set computed under either span in use, not only the one that the image of the request's tick gives. A stricter check of the same RTL, run once outside the suite over three seeds a build, found no difference.
- The menu has no unit testbench. Its readout stages are checked at the top level against the model, by their own assertions, and once by a bench outside the suite that compared them with an independent model over about 80,000 requests a build.
- A router beyond the link can still lose a packet that this end has finished, which the port cannot recover, as the specification says.
- The reference model does not follow the link bit by bit. The testbench hands it the tick of every EOP that the node model takes and the span in which the link left Run, and the model judges the counts and interrupt bit of link events inside bounded spans. The testbench tells the model of a link exit only after 51 ticks of silence, and the model refuses to judge an exit whose span holds the end of a guard time, so the top-level tests keep their errors at least about 55 ticks before those ends (the sweep's latest point is 3,350 ticks after the EOP). The vt_spw unit testbench checks the guard's end to the tick.
- The link scoreboard knows a packet by its sequence number, so a packet cut before its fourth byte is not tied to a message, and `SPW_RESENT` is judged by the model only where every cut packet can be placed. The sweep tests place them from the pins.
- The model checks `SPW_STATUS` from reset until the link is first enabled. After that the tests judge the state against the node model's and both credits against their bounds, not tick by tick.
- The Murphi model leaves out the link enable and abandons, routes, the release rule and the Fifo test, the message bytes and the protocol identifier, the RMAP header, CRCs and statuses, commands without a reply, the initiator's timeouts, time codes, counters and the interrupt. It counts no ticks, so the longest stretch without a read of the receive queue and the longest wait of a reply are left to the specification's derivation and the tests. The tests cover the rest. On a machine at a load average of about 23 `make model` came within about 30 s of its limit of 300 s, most of it in the single-threaded liveness check.
- The calorimeter capture window could not be held at 100 ps. In two layouts with limits of 100 ps and 300 ps the small build missed them at the slow corner, by 26.3 ps and 21.7 ps. The `clk_i` tree reaches the synchronizer about 250 ps after the `cal_clk_i` tree, and the hold buffers that make up that difference on the write pointer grow more from the fast corner to the slow one than the trees do. The specification now gives a window of 350 ps, which the small build held with 16.1 ps to spare in release 1.6, with 12.1 ps in the first layout of release 1.7 with 43.0 ps in the layout before the queue's reset change and with 60.1 ps in the last (span from 289.9 ps before the edge), and vt_cal with more. The large build was not laid out whole, and its longer `clk_i` tree would widen the window.
- With strobes closer together than a time code takes and a peer that sends faster than this end, the one other character between two codes can be an FCT every time, because FCTs go first, so the port's own packets can wait until the strobes space out. The specification allows this, and the close-strobe tests throttle the node's traffic. At the flywheel periods of normal use (one second) it cannot happen.
- A time code whose ESC the pins cut as the link leaves Run counts as sent or lost, because the testbench cannot place the exit within its span. The model allows both until a read of either count shows which. It judges every other read of the time-code counts against the counts of its own tick, so the tests read them while codes leave and while the link leaves Run. No run of the random, close-strobe or wait tests cut such a code, so settling it by a read has run only in the model's self-test. `spw_tc_send`, TC1, TC2, TC5 and TC6 still read the counts at quiet times only.
- In the link sweeps with time codes a code in flight whose pins fall before the third bit of its data character is accepted as sent or lost, and each such code is not judged on its own (45 and 51 codes in the long runs). The sweep tells the model itself of a unit cut in its first character, because the link scoreboard takes the fall of the pins as the last bit of a control character. A change to the scoreboard that would make this unnecessary was written but not applied.
- A disconnection cannot meet a parity or escape error on one tick, because both need a bit inside the 408 silent ticks, so `spw_unit_error_meet` makes the escape error meet a credit error in Run and a character sequence error in Started and Connecting instead.
- The random time-code test sends codes from the node with the port in ErrorWait, Ready, Started, Connecting and Run. The node is then in Started or Connecting, and never in Run while the port is outside it. The link sweeps with time codes put the node's code just ahead of its erroneous character, because the node cannot put a code on the wire as the port leaves Run. The throughput runs under link errors have time codes from the port only, because the node model logs a parity error that it injects right after its own code as good parity.
- The calorimeter tests show the lost outcome of a sample in flight at `cal_rst_ni` only for the sample in the input register, because the queue now keeps every sample already written (11 kept in `tb_cal_flight_*`). RTL simulation cannot show metastability. The queue's safety at a calorimeter reset rests on its structure (a push moves one bit of the Gray write pointer, and the slot write depends on no reset) and on synthesis keeping the pointer update bit by bit, which no netlist check looks at. The reset test models 30 ps of reset skew by forcing the flops of one synchronizer by name, so it depends on those names.
- With the queue full, which only a `cal_clk_i` above 125 MHz can cause, a `cal_rst_ni` next to a write edge can leave the mark of a dropped sample set or clear.
- The reference model judges the lock of a staging write on the tick of its `pready_o`, while the specification judges it on the tick on which the write is issued. The two differ only when the lock is released on one of the write's two ticks, after a failed arm or a switch, and no test makes such a write.
- Mutants M30 and M121 are waived, the two that the requirements allow. The proof of M129 holds under the rule that the target's reply valid is low on the first tick after reset, which the target's reset gives, and the proof of M23 compares `tdata` and `tlast` only while `tvalid` is high. M129's proof took 115 to 173 s of its limit of 300 s on this machine, so a slow machine can fail it by time.
- Verilator's line coverage counts no hits inside the link's functions (the timer load, the credit update that both credits now share, and the legal-step check of its assertion), so those 17 lines of `vt_spw_link.sv` show as not hit although every call of them runs.
- The small build's setup slack at the slow corner moves a lot between layouts of nearly the same netlist: 6.1 ps in release 1.6, 2.1 ps in the first layout of release 1.7, 33.0 ps after the counter bank changed only the register block's structure, and 50.1 ps in the last, after the changes to the bus arbitration, the injection lock and the calorimeter queue. Any of these is little room for later changes near its worst path.
- The RMAP reads of the latched pairs across a carry of `TIME_LO` (RM4) run in `tb_rmap_wrap_*`, which deposit a tick count 40,960 ticks short of the carry in the time unit's registers by a force in the testbench and tell the model the same. The time unit's assertions are off for the three ticks around the deposit, because its step-by-one checks fail on the edge that takes it. The 12-byte read's two captures lie 27 ticks before and 1,351 ticks after the carry, because a code taken between that read's words can only arrive after its EOP. The test takes nothing from its seed. Replacing the latched high word of `TIME_HI` by the live one, applied by hand to a copy of the RTL, made `tb_rmap_wrap_small` fail with four errors, and no mutant row lies on the latches.
- The port's tick of starting a packet is not on the pins, so the message checks take the model's head bytes (address byte and protocol identifier) of each packet over the 36 `P_run` + 6 ticks before its first bit, and accept the head after which the bytes name a message that the model routed. A wrong head was not planted to show that the check fails. The link sweeps still take the head from the testbench's own `SPW_CTRL`, which is right while they leave the identifier off.
- The model refuses to judge an RMAP read of a register field whose value is only bounded on its tick, an RMAP read of a time-code count and an RMAP image window access during an injection, and the testbench counts each refusal as an error, so the RMAP tests make none of them. A reply whose sent tick falls inside a link exit's span counts as sent or dropped until a read of `RMAP_COUNT2` shows which. A command that the node still held whole when the link broke is sent again once the link is back in Run, and its reply is awaited and checked. The first round of the link-error test breaks the link at once, so every run takes that path.
- The longest stretch in which the target does not read the receive queue is measured from the pins, which show neither the tick on which the target reads a command's EOP nor its reads. Each stretch is taken at its longest, which the bound must hold, so the figures overstate the real stretches. The bound does not apply while the peer withholds credit, and that stretch is only printed (about 19,800 ticks in `tb_rmap_queue_full_*`).
- The FCT rule's mutant that allows a level plus credit of 56 is caught by simulation (`spw_unit_queue_full`, `spw_unit_queue_cut`) but not by the credit proof, which gave no verdict on it in 600 s, because its counterexample needs a whole link start.
- The vt_rmap unit testbench stands in for contention with APB by wait states of 0 to 7 ticks, and its reply sink can confirm a reply one tick after its EOP, faster than the port.
- `.ci/run` pinned to two CPUs took 103 minutes on commit `9b42d1e` (release 1.6: 130 minutes) and was not run pinned again after the later changes, which add six rows to the test list, four rows to the mutant table and two proofs of about 10 s and 120 s to the mutant stage, inside CI's two hours but not well inside them, after two attempts at its speed. The test stage, 60 minutes, is the largest part, and its first 18 minutes go to compiling the two top-level models with coverage side by side (927 s and 1,109 s). The runner keeps each unit of `vt_top` in a C++ class of its own, renames Verilator's model-wide numbered names and coverage counters per class, and gives a mutant's model the test model's header where its fault only drops members, so a mutant row rebuilds only its unit's files (30 to 289 s on two CPUs). M85 still rebuilds the whole model (454 s), because its fault adds a data member to vt_evt. The proofs run beside the tests at a higher priority, and `vt_cdc free` took 139 s of its 300 s. A machine whose two cores are slower than these, or which shares them, can still pass the limit.
- The vt_spw unit testbench asserts its reset on a falling clock edge, on which its other loops also wake, and the `spw_reset` test draws its reset length while other threads may run on the same tick. Neither was changed when the top-level resets were moved to one point of the cycle. Away from resets, two threads that draw from the shared random generator on one tick still depend on the simulator's process order, so the two simulators can give different stimulus for the same seed.
