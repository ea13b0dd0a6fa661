# Vulpecula-TRG

Vulpecula-TRG is the first-level trigger block of a pair-conversion gamma-ray telescope. It samples 584 discriminator lines (16 tracker towers of 12 layer pairs, a 96-tile anticoincidence shield and 8 external lines), forms a three-in-a-row tracker coincidence in every tower, applies a region-of-interest veto through a reloadable tile geometry map, and decides through a menu of 16 engines whether to accept. Every accept leaves on `trig_accept_o` exactly 40 ticks (at 480 MHz) after the tick on which its condition first held. Each accept produces an accept message at once and, when its readout window closes, an eight-beat summary record, both on 64-bit AXI4-Stream ports. Configuration is written through APB4 into a staging image, checked by CRC-32 and switched in only on a quiet tick, so every event is judged by one image and the record's epoch names it.

A small build (4 towers of 8 layer pairs, 32 tiles, 136 lines) comes from the same RTL, selected by `rtl/vt_small.f`.

```
 trk_i ─┐                    ┌─> vt_trk ── towers, first pairs ──┐
 acd_*  ┼─> vt_in ── lines ──┼─> vt_acd ── shadow, tiles, CNO ───┼─> vt_menu ── decision ──> vt_ro ──> trig_accept_o
 ext_i ─┘   edges, stale  │  └── external lines ─────────────────┘   requests,     │          │ dead-time counters
                          │                                           table,        │          v
                          └─> vt_mon (rates, noisy channels)         engines       │   vt_pu ──> vt_evt ──> acc_*, rec_*
 pps_i ───> vt_time (tick counter, PPS capture, strobe) ──> vt_ro, vt_mon           │
 fe_busy_i ─────────────────────────────────────────────────────────────────────────┘
 APB ─────> vt_regs <──> vt_cfg ══ config bus: staging, active, last-good images ══ vt_in, vt_trk, vt_acd, vt_menu, vt_ro, vt_pu
```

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
- An APB4 register block with interrupts, and the C register header `sw/vt_regs.h`.

The ports, the image layout, the registers and every rule that the tests check are specified in `doc/interface.rst`. The review findings and the tests that cover them are in `doc/design_review.rst`, and the testbench, proofs and mutants are described in `doc/verification.rst`.

## Running

```
make lint test elab mutants
```

This is the command that CI runs through `.ci/run`, together with `make formal` and `make coverage`. Set `JOBS` to run tests and mutants side by side. `make synth` synthesizes the large build at the slow corner, and each of its units alone for the unit's own estimated paths. `make pnr` takes the small build whole and every unit of the large build through place and route, and ends with one table of the sign-off figures. The tools that run each step, and their versions, are listed in `tools/README.rst`.

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one module per file, and the file lists of both builds |
| `rtl/asap7/` | simulation models of the ASAP7 register-file macros that the RAM wrapper uses |
| `sw/` | the register header |
| `dv/` | the reference model, the top-level and unit testbenches, the test list and the mutant table |
| `formal/` | the SymbiYosys proofs and their simulation checkers |
| `syn/` | timing constraints and layout settings |
| `doc/` | the specification, the design review and the verification notes |
| `tools/` | the make include and scripts that call the team's tools |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency from the aligned tick of the condition to `trig_accept_o` | exactly 40 ticks in both builds | 40 ticks on every accept, both builds, over random legal settings and across commits | `make test` (`tb_latency_large`, `tb_latency_small`) |
| Throughput at 250 kHz Poisson, 2 µs window, record sink ready 75% | no record lost or duplicated | none lost or duplicated; the record port carries beats on 0.3% of ticks | `make test` (`tb_throughput_large`, `tb_throughput_small`) |
| Commit cost | at most 44 dead ticks per commit | at most 44 Config ticks on each of 1,000 random commits under 100 kHz traffic in the small build and 10 in the large build; 37 for a commit held behind a chattering channel | `make test` (`tb_commits1000_small`, `tb_commits_large`, `tb_held_commit_large`) |
| Records judged by the image their epoch names | every record over 1,000 commits | every record of the 1,000-commit run matches the model's prediction from that image | `make test` (`tb_commits1000_small`) |
| Accounting | live plus dead equals elapsed at every PPS | exact at every snapshot that the tests read | `make test` (`tb_accounting_small` and every snapshot check) |
| Clock of the large build, slow corner | 480 MHz (2,083 ps) | +365 ps setup without wires, +14 ps in synthesis's estimate with wires, hold +27 ps without wires before clock-tree synthesis | `make synth` |
| Units synthesized alone, estimate with wires | 480 MHz | least slack in vt_menu (+18 ps), vt_mon (+27 ps), vt_acd (+55 ps) and vt_cfg (+59 ps), every other unit +100 ps or more | `make synth` |
| Size of the large build | | 327,110 cells, 80,386 of them registers, 59,368 µm² | `make synth` |
| Small build, place and route whole | routed, no router DRC, no negative slack at WC and BC | 242,810 cells, all 243,871 nets routed, 0 DRC, WC setup +296 ps, BC hold +15 ps, routed netlist equivalent to the RTL, netlist leaves reset with every control output known and passes `latency` | `make pnr` |
| Large build, units placed from one config | the same per unit | vt_in, vt_menu, vt_acd and vt_evt routed with 0 DRC and positive slack at both corners and proved equivalent; vt_mon not routed (see known issues) | `make pnr` |
| Proofs | proved | 5 of 5: switch only on a quiet tick, switch within its bound, no record or message lost or duplicated (small and large), with a cover trace | `make formal` |
| Mutants | every row killed, at most 2 waived | 28 killed, 2 waived with their reasons | `make mutants` |
| Coverage of the RTL | 90% of lines and branches, every cover point | 98.2% of lines (1,826 of 1,860), 97.5% of branches (474 of 486), 116 of 121 cover points, no exclusions | `make coverage` |
| CI | | 79 checks passed in 39 minutes on this 8-core machine | `.ci/run` |

## Known issues

- Five cover points are not reached, so `make coverage` fails its target and CI reports it without failing: a single-bit and a double-bit error in a looked-up table word, an injection restarted by a switch between its read and its write, the carry into the high half of the tick counter (2^32 ticks, about 9 s), and the cross of TKR low with ROI high in the accept messages, which cannot occur because ROI needs a triggering tower, and which the covergroup should leave out.
- The rate monitor (vt_mon) does not route in the large build's unit layout: the router leaves 1,864 violations around its 12 register-file macros, which the automatic placer packs into the top rows. It needs a floorplan (macro placement, utilization or halo), which has not been tried.
- The large build's units were placed from RTL a few commits older than main (before the shared image word), and the layout of every unit has to be run again on the current RTL. `make pnr` as a whole has not yet run end to end in one go.
- Hold repair after layout adds many buffers, because the constraints apply the 50 ps clock uncertainty to hold as well as setup.
- The CRC update in vt_cfg is the critical path of the large build and meets the clock by only 14 ps in synthesis's estimate with wires. A pipeline stage there would add one tick to the arm walk and change its specified timing.
- `irq_o` is checked only for being low in reset. The interrupt sources are checked through `IRQ_STATUS` reads against the model, not tick by tick at the pin.
- Where the specification bounds a time instead of fixing it (the end of an injection, the start of a fallback, the scrubber's schedule, the spread of the noisy-channel detector's writes), the tests do not compare register reads inside that span.
- CI takes longer than its half-hour aim on a two-core machine, because most of its time goes into building the simulation models. It uses every core it finds.
