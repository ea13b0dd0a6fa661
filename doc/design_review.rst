Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and who were given only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. A second reading of the plan against the requirements added the cases P1 to P5, and writing the specification added F1. Each row gives the failing case, its severity, the fix (or the reason for none) and the test or run that covers it. Test names are those of ``dv/tests.list`` and the proofs those of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A collection window of W ticks let a later primitive (CAL_LO 5 ticks after TKR) complete the condition, so the accept left fewer than 40 ticks after that condition first held.
     - medium
     - No collection window. A request is formed on every tick on which an enabled condition bit rises, and that tick's word is judged. Coincidence comes from alignment delays and stretches.
     - ``tb_latency_large``, ``tb_latency_small``
   * - R2
     - The quiet test required no leading edge between the inputs and request formation, so a channel chattering every few ticks could hold off a switch forever, even under hold.
     - high
     - The quiet test reads only requests in flight and the readout window. After every switch, request ticks D to D+8 are blocked and counted as Config dead time.
     - ``tb_held_commit_large``, formal ``vt_cfg bound``
   * - R3
     - On a natural quiet tick an old-map ROI level still in the shield stages met a new menu setting that made EXTERNAL rise, forming a request that neither image alone would form.
     - medium
     - The post-switch block of 9 request ticks, so the first request after a switch compares two condition words computed wholly under the new image.
     - ``tb_stale_switch_large``, formal ``vt_cfg quiet``
   * - R4
     - Staging could be written by APB or by a monitor proposal while a commit was pending behind a long window, so an image that never passed the CRC was applied.
     - high
     - Staging is locked from arm until the arm fails, a disarm cancels it or the switch is applied. Locked writes complete with ``pslverr``. Only one switch can be pending.
     - ``tb_locked_staging_large``, ``vt_cfg``
   * - R5
     - A scrubber read-modify-write spanning a switch wrote a corrected old word into the new image, and a double error read before a switch could force a fallback over a good image.
     - high
     - A switch drops any scrubber transaction in flight and any result of a read issued before it.
     - ``vt_cfg`` (scrub read 1 to 5 ticks before a switch), ``tb_scrub_large``
   * - R6
     - A double error that stays in active with last-good invalid cancelled every recovery commit, and a commit from a corrupt active could make it last-good.
     - high
     - Sticky double-error flag for active and a valid bit for last-good. Pending switches are cancelled only when the flag is first set and last-good is valid. A commit from a flagged active marks last-good invalid.
     - ``tb_double_error_large``, ``tb_table_double_large``, ``vt_cfg``
   * - R7
     - Restarting every changed channel at a switch erased samples already inside it and counted the blind ticks as live, while counting them would break the 44-tick commit cost.
     - medium
     - Only a delay change restarts a channel, by reading its earlier samples as high, so it reports no edge until its delayed input is seen low. The blind span is treated like a mask and is not dead time.
     - ``tb_delay_change_large``, ``vt_in``
   * - R8
     - Small local rate counters swept through a one-port RAM wrap above about 26 MHz on the noisy channels they must measure.
     - medium
     - One one-read one-write RAM per bank, eight channels a word, and local counters of 6 bits (4 in the small build) that cannot wrap between sweeper visits every 73 ticks (17 small).
     - ``vt_mon``, ``vt_mon_small``
   * - R9
     - With a request possible on every tick, 28 requests can be in flight, and a smaller context ring gives a record another request's context.
     - medium
     - A 32-entry context ring behind the one-read one-write RAM wrapper, indexed by request tick.
     - ``tb_consecutive_large``
   * - R10
     - The record-port budget was wrong and not computed for the target case.
     - low
     - Corrected to 0.37% of the port in the target case and 16.7% of ready cycles at the 64-tick window.
     - ``tb_throughput_large``, ``tb_throughput_small`` (port occupancy printed)
   * - P1
     - A tracker stretch of 511 loaded before a switch to a stretch of 20 kept the pair active 200 ticks later, so three-in-a-row held under the new epoch where the new image would not trigger.
     - medium
     - Each line is driven by comparing the age since its last leading edge with the active image's stretch on every tick, so a switch re-evaluates running stretches at once.
     - ``tb_stretch_shrink_large``
   * - P2
     - A rollback restored a last-good word with an undetected double error, in-line decoding flagged it, and a fallback copied the same word again, every few ticks, so triggering stopped.
     - high
     - Every last-good ECC word is read and checked before a rollback or fallback is made pending. An uncorrectable word marks last-good invalid and cancels it, as does last-good turning invalid while the switch is pending.
     - ``vt_cfg`` (rollback over an uncorrectable last-good word)
   * - P3
     - A hold during a 60,000-tick window stopped request formation, so a second particle inside the window was never flagged as pile-up.
     - medium
     - During a hold rises still form pile-up requests, and only their decisions are blocked. The post-switch block forms neither.
     - ``tb_hold_pileup_large``
   * - P4
     - A tile unmasked by a commit had its hit cleared by the old input mask two ticks before the switch, so a proton arriving after the block was accepted under an image that would have vetoed it. A line high when unmasked gave a false edge.
     - medium
     - The mask acts only at the channel's outputs (line, edge and stale), so the stored history never depends on it.
     - ``tb_unmask_veto_large``
   * - P5
     - A PPS 50 ticks after a flywheel strobe overwrote a full second of captured counters before software could read it.
     - medium
     - Two snapshot sets, last and previous, and three rate monitor banks, so the earlier interval stays readable.
     - ``tb_pps_flywheel_large``, ``vt_mon``
   * - F1
     - The plan filtered each line before its alignment delay. With a delay of 15, a one-tick glitch passed by an old filter length of 1 sat in the delay line and came out as an edge 12 ticks after a switch to a filter length of 3, after the post-switch block.
     - medium
     - The alignment delay comes before the filter, and the filter keeps no state beyond its three samples, so every edge after the block is decided under the new image.
     - ``vt_in`` (filter and delay changes at commits), ``tb_delay_change_large``

Track-direction filter and partial readout
------------------------------------------

The plan of the track-direction filter and the partial readout was reviewed in the same way, by a reviewer who had no part in it and who read the requirements, the whole plan and the specification of release 1.0. The three findings below changed the plan before its RTL was written. L1 and L2 also bind the partial readout of release 1.2: its tower enable word 0x005 is one more range in the package's list, and its scopes 1 and 2 read the tower set of the settle span.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The class limits were placed at words 0x008 + k. In the large build class 8 landed on 0x010, the tracker class word, so vt_in's stretch, filter length and stale threshold changed with a filter setting, and two units answered the same read and walk word. The small build, with two classes, never showed it.
     - high
     - The class limits moved to 0x006 + k (0x006 to 0x00E in the large build). The package lists every unit's word range, and vt_top stops elaboration when two ranges share a word, in both builds. The walk visits the new words.
     - ``make lint`` and ``make elab`` (elaboration check of both builds, which was seen to stop the large build with the limits at 0x008), ``tb_filter_image_large``, ``tb_filter_image_small``, ``vt_cfg`` and ``vt_cfg_small`` (every word of every unit read back, word 0x005 included), ``vt_l2``
   * - L2
     - Both features judged a request on its single aligned tick. A proton crossing tower 0 (first pair 0) and tower 1 (first pair 9), with tower 1 rising one tick later, was judged single-tower, so it passed a filter set for crossed tracks, and its late rise formed a second request that was lost in the window.
     - high
     - The settle span ``C`` (0 to 15, default 0). A request's tower set is every tower triggering on aligned ticks ``a`` to ``a + C``, each with its first pair from its first triggering tick in the span. A second request formed inside the span sees the first tower while it still triggers. Readout scopes 1 and 2 read the same set.
     - ``tb_filter_settle_large``, ``tb_filter_settle_small``, ``tb_readout_settle_large`` and ``tb_readout_settle_small`` (towers of one track rising 0 to ``C`` ticks apart, ``tower_read_o`` compared with the model on every tick), ``tb_readout_scopes_large``, ``tb_readout_scopes_small``, ``vt_l2`` and ``vt_l2_small`` (the tower set checked on every tick)
   * - L3
     - The counting rules contradicted each other. A filtered request was never accepted, yet samples pass, and every passing request on a dead tick is counted as lost. With a sample value of 1 and 100 single-tower requests, ``filtered`` could read 100 or 0, and a removed request on a Window tick could count twice.
     - medium
     - Hits, samples and removals are defined apart. The sample count counts every hit, a sampled request passes and is counted like any other, and only a removed request is counted in ``filtered``, never as lost.
     - ``tb_filter_counter_large``, ``tb_filter_counter_small``, ``tb_filter_sampling_large``, ``tb_filter_sampling_small``

Triple-redundant configuration store
------------------------------------

The plan of the three-copy store was reviewed in the same way, by a reviewer who had no part in it and who read the requirements, the whole plan, the specification of release 1.1 and the three-image word, bank and configuration master. All five findings below changed the plan before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - One voter per bit fed all three copies, and synthesis would have merged three voters with the same inputs anyway. A transient on that voter at a clock edge (menu word 0x003, bit 0) loaded the wrong value into all three copies, with no disagreement, no count and no interrupt, and TKR never requested again. A check that counted three registers per bit passed on that netlist.
     - medium
     - Every copy reloads, and is loaded at a switch, through its own voter. Copy and voter form one module (``vt_tmr_copy``) that synthesis keeps whole, and the cell holds three of them.
     - ``make synth`` and every ``make pnr`` block, whose netlist check (``syn/copy_check.py`` over the synthesis tool's report of the drivers of every register) fails unless every stored bit has three registers, each fed by a voter of its own that reads the three copies of that bit. The proofs ``vt_tmr cell`` and ``vt_tmr word`` of ``make formal``, and ``wrap_tmr_cell``
   * - T2
     - The epoch and the configuration master's flags stayed single. One upset in the epoch mislabelled every later record and repeated an epoch at the next switch. One in the active double-error flag forced a fallback off a good image, and one in the staging lock let APB writes in after the CRC check.
     - medium
     - The epoch, the command state (from which the staging lock is decoded), the fallback mark, last-good valid and both double-error flags are three-copy cells, with a disagreement flag of their own (``CFG_UPSET_FLAGS`` bit 28).
     - ``vt_cfg`` and ``vt_cfg_small``, which force one copy of each of these cells for one tick in twelve states and find every other output of the configuration master equal, tick by tick, to a run without the force, with only the count, the flags and the interrupt moving. The proofs on the cell
   * - T3
     - A per-tick count fed by one chip-wide flag: a stuck copy counted on every tick, saturated the counter in 136 µs, held the interrupt (a set beats a clear) and hid every later upset anywhere, with no way to find the stuck unit.
     - medium
     - The count adds the rising edges of one flag per unit and image, and ``CFG_UPSET_FLAGS`` shows the flags. A stuck copy counts once and keeps only its own flag high.
     - ``vt_cfg`` and ``vt_cfg_small`` (one flag held high for 5,000 ticks counts once while rises of the other flags each count, two rises on one tick add two, and the count saturates at 65,535), ``tb_upset_one_copy_large`` and ``tb_upset_one_copy_small`` (every unit and image, flags read back)
   * - T4
     - A one-copy injection into a staging mask word, while a noisy-channel proposal waited between its read and its write, was taken as the word's new value by the proposal merge, so the flipped bit was written into all three copies.
     - low
     - A proposal takes the vote of the copies after a staging write, so a write that names one copy never changes what it writes. The table of requests that meet says so.
     - ``tb_upset_proposal_large``, ``tb_upset_proposal_small``, ``vt_cfg`` and ``vt_cfg_small`` (one-copy injections at 13 offsets around a waiting proposal, which writes the word it read with its bit set)
   * - T5
     - The plan said that nothing sees a two-copy upset, but its own rule counts the third copy's disagreement, so a test written from the plan would have failed against a correct design, and software would have been told of a repair that in fact changed a setting.
     - low
     - The specification says that a two-copy upset counts and interrupts exactly like a one-copy upset and leaves the wrong value, and the interrupt source is named copy disagreement.
     - ``tb_upset_masks_large`` and ``tb_upset_masks_small`` (copy masks 0 to 7 on words of every unit and image, with the model applying the vote and predicting the count, the flags and every decision)

Calorimeter energy-sum input
----------------------------

The plan of the calorimeter sum input was reviewed in the same way, by a reviewer who had no part in it and who read the requirements, the whole plan and the specification of release 1.3. Four of the five findings below changed the plan. The fifth (C1) changed what the plan and the specification say about using the sum.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - At a 10 MHz sample clock the sum reaches its aligned tick at least 48 ticks after the particle, and alignment delays of 0 to 15 cannot close the gap. A request formed on the TKR rise was judged with the CAL bits of an earlier pulse, and with TKR and a sum bit both in the request mask every shower formed two requests, the second lost in the first window.
     - medium
     - No common delay of every line, which would cost a memory of 584 lines by hundreds of ticks. The specification states the sum's lateness and the rule of use: a condition that combines the sum with other primitives forms its request on the sum's rise, with the tracker and shield lines stretched over the gap, and a selection on the absence of a sum bit means nothing on an earlier rise.
     - ``tb_cal_latency_large``, ``tb_cal_latency_small`` (10, 50 and 125 MHz, every source select, the tracker stretched over the gap, and TKR with the sum bit both in the mask)
   * - C2
     - The energy was taken on the request's aligned tick, which comes before the pulse's peak. Samples 2000, 8000, 30000 and 12000 with CAL_HI rising on 8000 recorded 8000, and a request formed by TKR, or with the low threshold left off, recorded 0.
     - medium
     - The energy is the peak moving sum over aligned ticks ``a`` to ``a + X`` (``X`` from 0 to 63, a new field), gathered in accept time like the late tiles and carried in the record only. It depends on no threshold.
     - ``tb_cal_sweep_large``, ``tb_cal_sweep_small`` (peaks at every offset from 0 to beyond ``X``, with ``X`` of 0, 7 and 63)
   * - C3
     - Asynchronous clock groups make the timer drop every maximum delay between the two clocks, so the Gray pointer and data crossings are neither repaired nor checked and layout still passes. Pointer bits that arrive 9 ns apart let the reader see a slot that is not yet written.
     - medium
     - No clock groups. The pointer and data crossings get a maximum delay of one ``clk_i`` period with clock latency ignored and a minimum delay. Only the reset synchronizer inputs get a false path.
     - ``make pnr`` of vt_cal and of the small build, whose report step fails unless the crossing paths are reported with their constraint
   * - C4
     - A bad sample counted as 0 split one pulse in two. At 10 MHz with a stretch of 16, a parity error on the middle of three samples of 6000 ended the line, and the next sample raised it again and formed a second request, lost in the window. An error on the crossing sample delayed the rise by a whole sample.
     - medium
     - A bad sample is counted and replaced by the last good sample, or by 0 when none has arrived since the link came up.
     - ``tb_cal_parity_large``, ``tb_cal_parity_small`` (errors on the first, middle and last sample of pulses and on the sample that crosses a threshold)
   * - C5
     - The planned proof (no sample lost, duplicated or reordered under any clock ratio and across either reset) contradicted the plan, which drops a sample when a fast writer fills the queue and empties the queue on a reset. It would have failed, or been weakened without saying so.
     - low
     - The proof assumes a ``cal_clk_i`` period of at least three ``clk_i`` periods, as the specification allows, and shows that the queue never fills, that a drop always marks the next sample, and that every sample written since the trigger reset's release, and not in flight at a reset, is read once and in order. The queue's pointers take the trigger reset alone, so a calorimeter reset only empties the input register. A unit test at a faster clock than allowed shows the mark.
     - ``make formal`` (the queue proofs), ``wrap_cdc_fifo_fast``, ``wrap_cdc_fifo_reset``, ``wrap_cdc_fifo_reset_small``

SpaceWire-class readout port
----------------------------

The plan of the SpaceWire port was reviewed by one reviewer who had no part in it and who read the requirements, the whole plan and the specification of release 1.3, with the SpaceWire standard in mind. All five findings below changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A message counted as done once its EOP left the transmitter. A peer that finds a parity error in byte 20 falls silent, and this end sees the silence only 408 ticks later, after bytes 21 to 23 and the EOP have gone at ``P_run`` = 5. The peer ends the cut packet with EEP, nothing is sent again, and the message is lost. The planned model could not reach the case, because both ends saw each error at once.
     - high
     - A message stays queued for the guard time ``G`` (3,456 ticks) after its EOP with the link in Run, and a link error rewinds the link's pointer to the oldest message it has not finished. Delivery over the link is at least once, in order apart from repeats, and the specification says that a router beyond the link can still lose a finished packet. In the link model each end detects errors on its own.
     - ``make model``, ``tb_spw_sweep_large``, ``tb_spw_sweep_small`` (parity, escape and disconnect errors at every character of a packet and inside ``G``), ``tb_spw_resend_*``, ``spw_unit_packets``
   * - S2
     - The Fifo class counted last-beat handshakes on ``acc_*``. With every message routed to the link nothing is handshaken, so after 8 accepts every tick was Fifo with the queue empty. With route 3 and a slow link, handshakes freed the count while 8 messages still waited for the link, and the ninth overwrote one.
     - high
     - The Fifo test counts releases: the accepts before ``t`` less the messages released up to ``t - 2``, against 8, where a message is released when every port in its route has finished it. ``EVT_LEVEL`` shows the same count.
     - ``tb_spw_slow_large``, ``tb_spw_slow_small`` (``P_run`` = 240, routes 2 and 3, a stopped sink: Fifo ticks, lost-fifo counts and accepts equal to the model, no message lost), ``tb_spw_routes_*``, formal ``vt_evt queue`` and ``vt_evt same``
   * - S3
     - With the link enabled and no peer, the link looped between ErrorReset and Started and never reached Run. The interrupt (leaving Run) never fired, the queue filled, every tick was Fifo, and neither the link enable nor the route freed anything, because the messages kept their latched route. A peer in Run that never returns credit did the same.
     - medium
     - While the link enable is clear the link counts as having finished every message routed to it, and those messages are abandoned and counted. The interrupt is also set by a start timeout, by abandoned messages and by a credit timeout.
     - ``tb_spw_no_peer_*``, ``tb_spw_withhold_*``, ``tb_spw_disable_*`` (the interrupt, the abandoned count and the trigger live again, as the model predicts)
   * - S4
     - The bit period of 48 ticks applied only until the link first reached Run. After an error in Run at ``P_run`` = 2 the link restarted at 240 Mb/s, which the standard forbids, and a peer limited to 200 Mb/s never saw a NULL.
     - medium
     - The bit period is 48 ticks in every state but Run, and the bit timer reloads 48 whenever the link leaves Run.
     - ``tb_spw_restart_rate_large``, ``tb_spw_restart_rate_small``, ``spw_unit_restart`` (the node model times every bit until Run at 10 Mb/s)
   * - S5
     - ``P_run`` up to 255 gave rates down to 1.88 Mb/s, below the standard's 2 Mb/s.
     - low
     - ``P_run`` runs from 2 to 240, and larger values act as 240.
     - ``tb_spw_rate_limits_large``, ``tb_spw_rate_limits_small``, ``spw_unit_rates`` (``P_run`` of 241 and 255 timed at 240 ticks a bit, 2 Mb/s)

SpaceWire time codes
--------------------

The plan of the time codes was reviewed by one reviewer who had no part in it and who read the requirements, the whole plan, the specification of release 1.5 and the port's RTL. It reported five faults and a lesser sixth, and all six changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TC1
     - A code queued while the link was down left at Run entry ahead of this end's first FCT. The peer, still in Connecting, took it as an error and the link restarted, on about half of the starts after an outage that spanned a strobe. A code held through ErrorReset and ErrorWait also left some 9,500 ticks after its strobe.
     - high
     - A waiting code is dropped and counted as lost on every tick on which the link is not in Run, and in Run no code leaves before this end has started an FCT since it last entered Connecting.
     - ``tb_spw_tc1_start_race_large``, ``tb_spw_tc1_start_race_small``, ``spw_unit_tc_start_2``, ``_5`` and ``_240`` (a strobe just before a link start, with the node's FCT arriving while the port still sends its NULL; the node model checks that no code comes before the port's FCT)
   * - TC2
     - With ``FLY_PERIOD`` at its reset value and ``clk_i`` 2 ppm fast, the flywheel strobe and the late PPS 480 ticks later each queued a code, so the network's count stepped twice a second, or a replaced code reached the peer out of step.
     - high
     - A PPS strobe less than half a flywheel period after a flywheel strobe neither steps the counter nor queues a code.
     - ``tb_spw_tc2_late_pps_large``, ``tb_spw_tc2_late_pps_small`` (a PPS a few hundred ticks after each flywheel strobe), ``spw_unit_tc_send_*`` (PPS strobes from one tick after the flywheel strobe to just past half the period)
   * - TC3
     - With ``P_run`` at 240 and a flywheel period of 3,000 ticks, a new code always waited when the last one ended and went ahead of everything, so no FCT or EOP left, the queue filled and every request was lost without an interrupt.
     - medium
     - After a time code at least one other character (NULL, FCT or N-character) leaves before the next time code.
     - ``tb_spw_tc3_close_strobes_large``, ``tb_spw_tc3_close_strobes_small``, ``spw_unit_tc_send_*`` (strobes closer together than a code takes, with packets still finished and FCTs still sent)
   * - TC4
     - The stated wait of about 2,400 ticks was exceeded behind a time code (3,359 ticks) and at Run entry behind a 48-tick bit, and "the character on the wire" allowed a code between the ESC and the FCT of a NULL, which the peer reads as an escape error.
     - low
     - The specification derives the bound from the longest units that can stand before a code, ``s + 3 + max(24 P_run, 48 + 11 P_run)``, and a NULL is one unit of 8 bits.
     - ``tb_spw_tc4_wait_large``, ``tb_spw_tc4_wait_small``, ``spw_unit_tc_send_*`` and ``spw_unit_tc_start_*`` (every code's wait measured against the bound)
   * - TC5
     - A received code with reserved flags (a broadcast code of a later revision of the standard) was taken as a time code, gave a false tick and could move the counter so that the next real tick was lost.
     - medium
     - Only flags 00 make a time code. A code with other flags is counted and changes nothing else.
     - ``tb_spw_tc5_reserved_large``, ``tb_spw_tc5_reserved_small``, ``spw_unit_tc_receive_*`` (codes with each reserved flag value between valid codes)
   * - TC6
     - A code's data bits are covered only by the parity bit of the next character, so a code with a flipped bit could give a valid-looking tick before the parity error took the link down.
     - low
     - The counter, the tick and the capture wait until the next character's parity has been checked (tick ``m = f + 3``), while the capture keeps the tick count of the code's last bit.
     - ``tb_spw_tc6_parity_large``, ``tb_spw_tc6_parity_small``, ``spw_unit_tc_receive_*`` (a parity error in the character after a code)

RMAP target
-----------

The plan of the RMAP target was reviewed before its RTL was written, against the requirements, the whole plan and the specification of release 1.6. All five findings below changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RM1
     - The FCT rule "room for the credit granted, 8 more and an EEP" let this end grant credit again after one character was read: at credit 55 with the queue empty (64 >= 55 + 9) it sent an FCT and the peer's credit passed 56, a credit error at the peer on every command.
     - critical
     - An FCT only while the receive credit is at most 48 and the queue has room for it, 8 more and an EEP. The link model caps credit at 56 at both ends, with a credit error in the receiver that sees more.
     - ``make model`` (the rejected rule gives this counterexample), ``spw_unit_queue_full`` (every FCT checked against the rule, the peer's credit never above 56), ``tb_rmap_queue_full_large``, ``tb_rmap_queue_full_small``, formal ``vt_spw_credit`` (receive side: the queue never overflows)
   * - RM2
     - Messages and RMAP replies reach one node, which tells packets apart by their second byte. A message with the address byte on whose first byte is 0x01 looked like an RMAP packet, so the node dropped a message that this end had already released.
     - high
     - ``SPW_CTRL`` gains a message protocol identifier from the user range (0xF0 to 0xFE) with an enable, off at reset, so the packets of release 1.5 are unchanged. When it is on, every message carries it after the address byte, 26 data characters in all.
     - ``tb_rmap_pid_large``, ``tb_rmap_pid_small`` (messages and replies to one node, dispatched by the identifier), ``tb_rmap_throughput_large``, ``tb_rmap_throughput_small`` (throughput with the identifier on), ``spw_unit_pid``
   * - RM3
     - A command cut by EOP or EEP inside its header got a status 5 or 7 reply built from an unchecked reply address and transaction identifier.
     - medium
     - A packet that ends before its header CRC byte is discarded like a header CRC error: counted, interrupt, no reply. Statuses 5, 6 and 7 apply only after the header CRC has passed.
     - ``rmap_unit_cuts`` (EOP and EEP after every header byte and after the header CRC), ``tb_rmap_cuts_large``, ``tb_rmap_cuts_small``
   * - RM4
     - Two RMAP transactions interleaved reads of ``TIME_LO`` and ``TIME_HI`` and shared the RMAP latch, so one got the other's high word.
     - medium
     - A latched pair is coherent over RMAP within one command, one incrementing read from the low word, and the specification and the register header say so. Each master has its own latch.
     - ``tb_rmap_meet_large``, ``tb_rmap_meet_small`` (interleaved 8-byte reads of ``TIME_LO`` and 12-byte reads of ``SPW_TC_TIME_LO`` beside APB reads of both pairs), and ``tb_rmap_wrap_large``, ``tb_rmap_wrap_small`` (one 8-byte and one 12-byte read whose words are taken on the ticks around a carry of the low word, beside APB reads of both pairs, after the testbench deposits a tick count 40,960 ticks short of the carry).
   * - RM5
     - An unverified write that cleared the link enable in ``SPW_CTRL`` cut its own command: the later words were not written, status 7 was counted and the interrupt raised, and the reply was dropped.
     - low
     - A link-enable clear written over RMAP takes effect when its command ends, after its reply has counted as sent.
     - ``tb_rmap_link_clear_large``, ``tb_rmap_link_clear_small`` (a write of several words with reply that clears the enable, and a later APB write that cancels the clear)
