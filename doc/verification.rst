Verification
============

The block is checked by a top-level testbench against a transaction-level reference model, by unit testbenches for the wrappers and the five hardest units, by formal proofs of the switch timing, the event streams and the message queue's two readers, the tick counter, the three-copy store, the asynchronous queue of the calorimeter input and the SpaceWire credit, by a Murphi model of both ends of the SpaceWire link, and by a table of deliberate one-line RTL faults. The model and the tests were written from ``doc/interface.rst`` and the top-level ports, not from the RTL. Where the two disagreed, the specification decided which side was changed.

Reference model
---------------

The model (``dv/model/vt_model.c``) is tick-accurate for both builds. The testbench steps it once per tick with the captured line vector, PPS, front-end busy and the last-beat handshakes of both streams, and hands it every APB transfer. It predicts ``trig_accept_o`` and ``irq_o`` on every tick, every accept message and record bit for bit, every register read and ``pslverr``, and the wait states of every APB access. It takes register offsets, fields and command codes from ``sw/vt_regs.h``, so a header that disagrees with the RTL fails a test. It holds three copies of every plain word of every image, applies one- and two-copy injections to the copies they name and reads the vote, and predicts the upset flags, ``CFG_UPSETS`` and the copy-disagreement interrupt. For injections into the active image it keeps the active images of its last eight changes with the tick each came into use, so each stage of a request in flight reads its word on its own read tick.

The testbench hands the model every calorimeter sample through ``vt_model_cal_capture`` on the sample's capture tick, before that tick's step. The model runs the sum of ``doc/interface.rst`` section Calorimeter energy sum on every aligned tick, with each field read on the tick that section Injections into active words gives it. It predicts the link state, timeouts and link losses, the replacement of a bad sample by the last good one, the history cleared while the link is down, the saturated moving sum, the edges, ages and stretches of both sum primitives, the energy in record beat 7 [51:36] and the link-down bit in message beat 2 [35] and record beat 7 [35]. It also predicts ``CAL_STATUS``, ``CAL_ERRORS``, interrupt bit 11 and the two monitor counts of sum edges. Image words 0x014 and 0x015 are held like every other plain word, in three copies with their upset flags in ``CFG_UPSET_FLAGS[31:29]``, and the arm walk and the CRC take them in, over 321 words in the large build and 188 in the small one.

The model also holds the SpaceWire port's side of the message queue. It latches each accept's route from ``SPW_CTRL``, passes the stream port over messages not routed to it, releases messages by the rule of ``doc/interface.rst`` section SpaceWire port, and counts the Fifo test of messages from releases. The link itself is not modelled bit by bit. The testbench tells the model of every whole packet that the node model takes, with the tick on which its EOP's last bit first showed on the pins (``vt_model_spw_packet``), and of every span in which the link left Run (``vt_model_spw_down``). The model then finishes each message ``G`` ticks after its EOP unless the link left Run in between, abandons one waiting message per tick while the link enable is clear, and predicts ``EVT_LEVEL``, ``SPW_RESENT[31:16]``, the interrupt bit of an abandon and every accept that the Fifo test decides. A link event whose tick is seen only within a span (an error, a start timeout, a credit timeout) is handed over with its span, and the count and the interrupt bit it sets are judged as bounded values.

The model also follows the time codes of ``doc/interface.rst`` section Time codes. For every code that the node model sends, the testbench hands it the tick ``k`` on which the last bit of its data character first reaches the first synchronizer flop, the tick ``f`` of the next character's flag and whether that flag carries a parity error, and the model predicts the receive counter, the last code, each tick with its capture on ``m = f + 3``, the three receive counts and interrupt bit 13. It steps the transmit counter on every snapshot strobe but a late PPS, takes APB writes of ``SPW_TC_TX``, and follows every queued code until it is sent, replaced or dropped. It fails a code that leaves later than the bound ``s + 3 + max(24 P_run, 48 + 11 P_run)``. Every read of a time-code count is judged against the model's counts on its own read tick. A code counts as sent from the tick its first bit starts, up to 3 ticks before the pins show it, and a count shows its event within 4 ticks, so the model allows either value only inside those bounds. A read on a tick on which a queued code may already have left, or may already have been dropped, is kept until that code is decided and then judged. The code is decided once the testbench has decoded it on the pins, or has told the model of its replacement or of the link exit that dropped it, which the testbench hears of up to 51 ticks late. The counts can therefore be read while codes are on the wire and while the link leaves Run. A range remains only across a link exit that the testbench cannot place, where the pins fall inside an ESC that may begin a waiting code. Exactly one of that code's sent and lost counts steps, and the first later read of either count that shows which one settles it, after which both are exact again. No count may fall between two reads. While a calorimeter capture is uncertain (see the calorimeter window below), the model keeps one state for each outcome, up to 16, and drops every state that a later read or ``irq_o`` contradicts. It stops with an error, rather than pick one, when the states disagree on an output that the testbench compares.

The model also runs the RMAP target of ``doc/interface.rst`` section RMAP target. The testbench hands it every data character, EOP and EEP that the port takes from the node, with the tick ``k`` on which its last bit first reaches the first synchronizer flop (``vt_model_rmap_char``), and every APB setup before that tick's step (``vt_model_apb_setup``). From these the model reads the queue from ``k + 3``, decodes the header with its own CRC-8, applies the checks in the specification's order, and runs every word access through its own register block on its setup tick, with the two masters taking turns, every side effect of the APB access, a pair latch per master and the window wait states. It predicts every reply byte for byte (``vt_model_rmap_reply``), the status and transaction identifier, the six counts, interrupt bit 14, the deferred link-enable clear, ``RMAP_CTRL`` from the next packet, the message protocol identifier of ``SPW_CTRL`` with its refusal, the head bytes of every message packet and the wait states of an APB access that met an RMAP access. A reply is dropped or sent by the link's exit spans and the enable. A sent tick inside an exit span stays open until a read of ``RMAP_COUNT2`` settles it. The model refuses to judge an RMAP read of a field that is bounded on its tick, of a time-code count, or of an image window during an injection, and the testbench counts each refusal as an error.

A carry of the low word of the tick count needs 2^32 ticks, so ``tb_top`` can deposit a tick count instead. With ``+TIME_PRESET`` it forces the three registers of the time unit's count (``low_q``, ``high_q`` and ``wrap_q`` of ``dut.u_time``) on tick 2, before any traffic, and releases them within the same cycle, so the count steps on from the deposit at the next edge. It tells the model the same (``vt_model_time_preset``), which from then on adds the offset to every tick count it predicts: ``TIME_LO``/``TIME_HI`` and their latches, the captures of time codes and snapshots, messages and records. The time unit's assertions are turned off from the deposit until three ticks later, because its step-by-one checks fail on the edge that takes the deposit. This is a testbench deposit and not a feature of the block. Only ``tb_rmap_wrap_*`` use it.

``dv/model/selftest.c`` checks its building blocks on hand-worked cases (CRC-32, the SEC-DED code, the channel chain, latency, commit and rollback timing, interrupt timing, the tick of an injection and an injection restarted by a switch) and the track-direction filter (distance classes of chosen tower pairs in both builds, the class of hand-made tower sets and settle spans, the sample sequence for sample values of 0 to 3 and its restart at a switch, and the new image words with the CRC of the default image). It also covers the vote of the three copies, the ticks of the upset flags, count and interrupt, masks 0 to 7 on an active word, the count's saturation after 65,537 one-copy injections, the proposal rule T4, and the read tick of several fields of the active image for injections with requests in flight. For the calorimeter sum it checks hand-worked cases of ``K`` from 1 to 4 with saturation, ``W`` of 8, 256 and 0, thresholds of 0 and equal to the sum, ``S`` of 16, 4, 0 and 127, the four sources, the delay's restart at a switch, an injected ``d`` that gives one sample twice, the energy with ``X`` of 0, 7 and 63 and peaks on ``A + X`` and ``A + X + 1``, monitor strobes on ``a + 9`` and ``a + 10``, and the saturation of ``CAL_ERRORS``. The CRC of the default image is 0x9B6C79AC in the large build and 0x0B0B2183 in the small one, as zlib computes it. The saturation of the link-loss count and a link loss during a running sum stretch are not among the cases. The model shows a command in ``CFG_STATUS`` from the tick after its command tick, and the command tests read the status on the command tick and on the tick after, both against the model. For time codes the self-test has hand-worked cases of the receive counter, the capture and its latch, the late-PPS rule, replacement and drop, reads of the counts judged once their codes are decided (a read before a replacement's count can show, and reads before and after an exit that the model hears of late), and a code cut by an exit settled by a read of either count. ``make test`` builds it with gcc and runs it ahead of the simulations, and counts it as one more test (``model_selftest``), so a failure fails the target.

Where the specification gives a bound instead of a tick, the model keeps its own pick inside the bound, and for every register field that the event changes it keeps a span of ticks. Before the span the field must hold its old value, from the end of the span its new value, and inside the span either. A read inside a span must return one of the values that the open spans allow, and ``irq_o`` must lie between the level of the bits that are certainly set and the level of those that may be set. A read or an ``irq_o`` level that shows on which side of its span an event is pins the span, so a field that goes back to its old value, or reaches its new value after its bound, fails. The spans, and the readings that the testbench takes where the specification's words are loose, are listed below. ``w`` is the access tick of the injection and ``E`` the number of ECC words.

================================================  ==============================================================================================
Event                                             Span
================================================  ==============================================================================================
End of an injection                               No span in any image or word. The injection writes on ``w + 6``, so ``INJ_CTRL[31]`` reads 0 and the injected word holds its new value from ``w + 7``. Only an injection restarted by a switch has a span (see below)
Copy disagreement of such an injection            No span, with ``d = w + 7``. The flag is high on ``w + 9`` only, the count shows the step from ``w + 10``, and ``IRQ_STATUS[10]`` is set from ``w + 11``. After a restart each follows the injection's own span
Active map word made uncorrectable                The active double-error flag is set 0 to 16 ticks after the injection ends, and its interrupt bit 2 to 18 ticks after
Fallback that follows                             Verifying shows with the flag, and the walk ends (verifying clear, pending set) ``E + 4`` to ``E + 5`` ticks after the flag. The switch comes between the first quiet tick after the earliest end of the walk and the first quiet tick after the latest
Error found by the scrubber                       From the tick after the injection ends until the scrubber has had ``2E + 16`` ticks on which it may read (the fields of ``SCRUB_STATUS``, ``CFG_STATUS``, the corrected word, and the interrupt bit one tick later)
Uncorrectable words counted by the scrubber       After ``n`` such ticks each word has been counted at least ``(n - 8) / 2E`` times, less one for each switch that may have dropped a read, and at most ``n / 2E + 1`` times
Rollback over an uncorrectable last-good word     Error code 8, verifying clear and last-good invalid from 2 ticks after the walk reads the word until the tick a clean walk would end, and the interrupt bit one tick later
Switch inside an injection                        A switch whose decision tick is from ``w`` to ``w + 6`` restarts the injection on the new image, which ends from the tick after the decision tick up to ``w + 16``, so ``INJ_CTRL[31]`` may read 1 until ``w + 15``. The model's pick is the second tick after the decision tick. A later switch finds the word written
Noisy-channel detector run                        A staging mask word reads as its old value with a prefix of the run's proposals in ascending channel order, never a shorter prefix than a read before. ``MON_PROPOSALS`` lies between its old value and the old value plus every proposal, and never falls. A run from tick ``s`` that proposes ``P`` of the ``N`` channels is complete from tick ``s + 9 + 6P + (N - P) / 8``, and a staging read counts from its setup tick. Each tick the run waits on the lock adds one
================================================  ==============================================================================================

The scrubber's bound rests on the reading that it reads one ECC word on every tick on which the bus is idle, the two images in turn, so that every word is read once in every ``2E`` such ticks, and that a read shows in the registers within 8 ticks, which covers the result lag of the arm walk. The detector's bound is the specification's latest tick of the last mask write, with the lock read as delaying a run by one tick for every tick it is held. The specification gives no figure for the delay that an APB image access, a monitor window read, a rollback or fallback walk or an injection adds to a run, so after one of them the model checks only the order of the run's writes and no longer its end. The ``detect_storm`` test makes none of these accesses while its run writes. Each test reports how many of its reads fell inside an open span. The model refuses to judge what the specification does not bound, and the testbench counts each refusal as an error: a request formed while a fallback's switch tick is still open, an image access during an injection, an interrupt bit cleared inside its own span, a detector run that starts while the one before may still be writing, and a switch that meets an injection into an ECC word of active or last-good.

Top-level testbench
-------------------

The testbench (``dv/tb``) is class-based. It has seeded generators for straight proton tracks that cross shadowing tiles, gamma-like tracks that start mid-tower, calorimeter backsplash arriving late in the shield, heavy ions, noisy channels and Poisson trigger traffic, an APB driver, PPS and busy drivers, and two stream sinks with a random ``tready``. Inputs change on the falling edge, so every capture tick is exact. Both resets change one unit after the tick's checks, once every thread woken on that tick has run, so the order in which a simulator runs those threads cannot change where a reset lands or what it aborts. A reset marks every APB transfer that is queued or under way as aborted, so no thread waits for it. Only the ``reset_release`` test releases ``rst_ni`` at other phases of the cycle. Every tick it compares ``trig_accept_o``, ``tower_read_o`` and ``irq_o`` with the model, and checks that sequence numbers are contiguous with one message and one record per accept, that no accept falls inside a readout window, the AXI4-Stream and APB rules, and at every snapshot that live plus dead time equals the elapsed ticks. Every register read is compared with the model, inside bounded spans too. The tests that raise an interrupt source enable it, so its rise and its clear are seen at the pin. A cycle watchdog ends a hung run. Verilator runs it from a random initial state.

The ``clk_i`` period is 2080 time units (one unit stands for a picosecond), so that the calorimeter clock can be placed finely against it. With ``+CAL_MHZ`` the calorimeter clock runs at 10, 50 or 125 MHz, and with ``+CAL_DRIFT`` its frequency drifts between 40 and 60 MHz. Every rising edge of ``cal_clk_i`` is moved into the window from 260 to 1300 units after a rising edge of ``clk_i``, and the calorimeter inputs change on its falling edge. The testbench applies the capture rule of ``doc/interface.rst`` section Calorimeter energy sum to find the capture tick of every sample. Before a test asserts either reset, it holds ``cal_valid_i`` low until no sample is in flight, except in ``cal_flight``, which places samples in that span on purpose and hands the model each sample that the reset may lose as kept or lost. The ``cal_window`` test alone lets edges of ``cal_clk_i`` fall anywhere against ``clk_i``, exact meeting included, and the model then allows the capture window of the specification: a sample whose write edge falls from 100 units before a ``clk_i`` edge up to that edge may be captured one tick late, and every other sample must be exact.

Unless a calorimeter test or ``+CAL_MHZ`` starts it, the calorimeter clock is stopped and ``cal_valid_i`` is low, so the earlier tests run as before. The calorimeter side still gets three clock edges inside the first reset, because in Verilator's two-state random start a flop whose reset is already low when the run starts sees no falling edge of it and is reset only by a clock edge.

A digitizer model gives every generated event an energy: a shower for a gamma-like track, a minimum-ionizing deposit for a proton, a large deposit for a heavy ion or backsplash, and none for a noisy channel. It shapes each energy into a pulse of several samples after the digitizer's latency. It draws from a random generator of its own, so the trigger stimulus of the earlier tests is unchanged. ``+CAL_BAD_PER_MILLE`` sets the rate of parity errors. The testbench's cover points include each source select with a request formed through it, a bad sample, a link loss, each reset alone with traffic, and a record whose peak falls on the last aligned tick of its span with ``X`` above 0.

The SpaceWire node model (``dv/tb/vt_tb_spw_node.sv``) was written from the standard and the specification and plays the peer on the port's pins. It runs in continuous time with a bit period of its own and a settable skew between data and strobe, decodes the port's pins edge by edge, times every bit of the port (48 ticks before Run, ``P_run`` in Run), keeps its own link state machine and both credits, ends a cut packet with EEP, and records every packet with the tick of its EOP. On command it injects a disconnection, a parity error, an escape error (ESC followed by EOP, ESC or EEP), a time code, an EEP, too many FCTs or data without credit at a chosen character, withholds credit, falls silent or sends packets to the port. It sends time codes of any value at the next character boundary, with the first bit on a chosen tick, inside a packet or followed by a character with a wrong parity bit, in Started, Connecting and Run. It logs every code that the port sends with the ticks of its first and last bit, and checks that nothing stands between its ESC and its data character, that no code comes before the port's first FCT and that another character comes between two codes. The link scoreboard checks every packet against the model's message of its sequence number, and that every message routed to the link arrives whole at least once and in order apart from the repeats that follow a link error.

The node model also holds an RMAP initiator written from ECSS-E-ST-50-52C, with a CRC-8 of its own (a division of the byte stream, least significant bit first), checked against the standard's table and against the model's over thousands of random strings. It builds every command kind, read-modify-write, reserved codes and other packet types, with reply addresses of 0 to 12 bytes and transaction identifiers, and injects a bad header or data CRC, a cut at any byte by EOP or EEP, an early EOP, extra data and an EEP after the header. It checks every reply's header and data CRC and fields against its command, and dispatches every received packet by its leading bytes: 0x01 to the reply checker and the message protocol identifier to the message checks. These compare the address byte and identifier at the start of every message packet with the head that the model gives for a packet started on that tick (``vt_model_spw_head``). The port's start tick is not on the pins, so the head is taken over the 36 ``P_run`` + 6 ticks before the packet's first bit.

=========================  =====  ==================================================================================
Test                       Build  What it shows
=========================  =====  ==================================================================================
latency                    both   Every accept leaves exactly 40 ticks after the aligned tick of its condition, over random legal settings, every filter length and delay, and across commits (R1)
throughput                 both   250 kHz Poisson requests, a 960-tick window and a record sink ready on 75% of ticks lose and duplicate nothing, and the port occupancy is reported (R10)
commits                    both   Random commits under 100 kHz traffic each cost at most 44 Config ticks, and every record matches the image its epoch names (``+COMMITS=1000`` for the full count). The arm and switch interrupts are cleared after every commit
reset                      both   Reset in mid-traffic and mid-commit, with an APB access and a stream transfer in the first tick after reset, and ``irq_o`` high when the reset comes
reset_release              both   ``rst_ni`` released at seven phases of a cycle, from 1 unit after a ``clk_i`` edge to 1 unit before the next, with every line of a tower high from 4 ticks before tick 0 to 3 ticks after it, the PPS high from tick -2 and a busy line from tick -1. Each of the 56 pairs gets a reset of its own. The level at the edge that starts tick 0 must be captured on tick 0, so the accept comes on tick 40 for a track that is high on that edge, and the strobe of the PPS on tick 3. ``TIME_LO``, both snapshot sets with their dead-time classes, the accept, ``tower_read_o``, the message and the record are checked against the model, and four more resets come in mid-traffic
accounting                 small  Live plus dead equals elapsed at every PPS and flywheel strobe, with the strobe interrupts enabled and cleared
backpressure               small  Both streams stalled until the queues fill: accepts stop with Fifo dead time and nothing is dropped
monitor                    small  Rate counters after every strobe, and the noisy-channel detector's staging writes and proposal count read while its runs write
detect_storm               both   Most channels pulsed above a threshold of 1 in one interval: the detector's run, polled through ``MON_PROPOSALS`` only, is complete at its bound, and its staging mask is then armed and committed and the storm repeated under it
corner_commit_accept       large  A commit on the tick of an accept waits for the window
corner_map_pipeline        large  A tower's map entry changed while its coincidence is in the pipeline
corner_prescale            large  A prescale count restarts at every switch
corner_window_edge         large  An accept tick on A + L - 1 is lost and one on A + L is accepted
corner_stale_switch        large  Levels stretched across a natural switch form no request that neither image would form (R3)
corner_delay_change        large  A delay change loses exactly the predicted edges while an unchanged channel stays live (R7, F1)
corner_consecutive         large  Requests on 28 consecutive ticks, and the accepted record carries its own context (R9)
corner_held_commit         large  Bound 0 with a channel chattering every 2 ticks: the held switch costs at most 44 Config ticks (R2)
corner_locked_staging      large  Staging writes behind a 65,535-tick window get ``pslverr`` and the applied image is the checked one (R4)
corner_active_dbe          large  A double-bit upset in the active map during a window falls back to last-good, with the status polled through the fallback
corner_double_error        large  A double error in last-good and then in active: rollback refused, records flagged, a commit recovers, and the scrubber's count of uncorrectable reads lies in its range (R6)
corner_scrub               large  A single-bit error is scrubbed and counted (R5)
corner_stretch_shrink      large  A stretch started under the old image ends at the new, shorter length (P1)
corner_hold_pileup         large  A hold inside a long window still flags in-window pile-up (P3)
corner_unmask_veto         large  A tile unmasked by the new image vetoes a track right after the block (P4)
corner_pps_flywheel        large  A PPS just after a flywheel strobe keeps both intervals, with the strobe interrupts polled across both (P5)
corner_commands            both   Refused commands leave their error codes and interrupts, a rollback then goes through, and a rollback over an upset last-good word is polled through its check
corner_table_single        both   A single-bit error in the table word of a request is corrected in line, stays while the scrubber is off, and is then scrubbed and counted once
corner_table_double        both   A double-bit error in the table word of a request: the stored entry selects the engine, the record is flagged, and the fallback lands when the window closes
corner_inject_switch       both   Injections into active and last-good whose read and write a commit or a rollback falls between, each switch held behind a window to land one or two ticks after the injection's access. The injected word is then read in every image, once without polling ``INJ_CTRL``
filter_random              both   Poisson traffic of protons crossing neighbouring towers at random inclinations, gamma pairs starting mid-tower, backsplash, heavy ions, external lines and four noisy channels, with busy pulses and sinks ready on 60 to 80% of ticks, under five or six random filter images committed in traffic. Records of all four filter classes, a removed request and a sampled record must be seen
filter_classes             both   Each filter class removed, sampled (sample value 2) and passed in turn, and limits with minimum above maximum that make every pair crossed
filter_sampling            both   Sample values 0, 1 and 3 with hits on Live, Window, Busy and Fifo ticks, and the removed, sampled and lost counts that the test plans itself (L3)
filter_settle              both   Towers of one track rising 0, C and C + 1 ticks apart with settle spans of 0, 3 and 15, the late tower's own request inside and past the span, and a first pair taken from the tower's first tick in the span (L2)
filter_commit              both   A commit that changes the sample value, an engine's filter mask and a class limit while the sample count stands at 2 and a pair judged by the old image is in flight. The count restarts, and requests at random offsets around the decision tick follow
filter_pileup              both   Removed requests at the edges of another accept's pre-window and window count in its pile-up flags and in-count, and those just outside do not
filter_counter             both   Removals on Live, Window, Busy and Fifo ticks with a strobe one tick before, on and after each accept tick, and all eleven words of both snapshot sets read and summed (L3)
filter_image               both   Every filter word written with distinct values and unstored bits set, ``pslverr`` on the holes around them, and every word of all three images read back after two commits (L1)
readout_scopes             both   Every readout scope with random tower vectors and settle spans, inclined tracks whose towers rise on different ticks of the span, requests with no triggering tower, lone towers in corners, on edges and in the middle of the grid, a disabled tower that triggers, and accepts with every tower disabled
readout_settle             both   Towers of one track rising 0 to C ticks apart under scopes 1 and 2, with C = 0 keeping the single-tick set (L2)
readout_step               both   The per-tower increment at 0, at a typical value and at a value that saturates the window at 65,535, with requests arriving throughout the longer windows, and a window length below 64 that acts as 64
readout_edge               both   Requests whose accept tick is the last tick of a per-accept window (lost) and the tick after it (accepted), for several counts of towers read
readout_commit             both   Commits that change the scopes, the enables and the increment while requests are in flight and a window is open, with accepts of the old and the new epoch after the commit tick
readout_backpressure       both   The message port stalled until its queue fills, with stalls inside a three-beat message, and the Fifo ticks and losses compared with the model at every snapshot
readout_random             both   Random readout settings with traffic of every generator and a few commits
upset_one_copy             both   One-copy injections with random copy and data into words of every unit in every image under random traffic, busy lines and backpressure: ``CFG_UPSETS`` adds one for each, ``CFG_UPSET_FLAGS`` is read on a timed tick and after the injection ends, and the interrupt is cleared and seen again (T3)
upset_masks                both   Copy masks 0 to 7 on every unit, half of them on active, on quiet lines, then two-copy and full flips of the request mask, an engine's inhibit and prescale, a channel mask, a tower word and the readout window that probes then exercise (T5)
upset_switch               both   One-copy injections into active and last-good accessed from 8 ticks before to 3 ticks after a commit's or rollback's decision tick, one-copy injections into staging before an arm that must still match, and commits while one-copy injections run back to back
upset_proposal             both   A one-copy and a two-copy injection into a noisy channel's staging mask word, swept over the detector's read and write of that word: the proposal's bit lands, and the flip stays only after two copies (T4)
upset_ecc                  both   A non-zero copy mask into table and map words of every image gets ``pslverr`` and changes nothing, mask 0 there works, a mask into a hole has no effect, and writes to the two new registers are refused
upset_inject_arm           both   Injections into staging word 0x001, which the arm walk reads second, with the vote flipped and with one copy, each followed by an arm 2 to 10 ticks after the injection's access (the injection's own write takes the bus before that). Arms 2 to 5 ticks after are refused as busy with the command-error interrupt, and arms 6 to 10 ticks after arm. ``CFG_CRC`` holds the CRC with the injected word, and every arm is compared with the model (``tb_inject_arm_*``)
walk_refused_write         both   An arm walk with one image access whose access phase starts on walk tick 1, 2, 40 or ``N - 5``. A staging write refused for the lock gets ``pslverr``, the image still arms with its own CRC in ``CFG_LAST_CRC`` and the arm-done interrupt, and the result comes one tick later than without the write. Writes to the active and last-good windows, to a staging hole and with a partial strobe delay nothing, and an image read delays the result by one tick (``tb_walk_refused_write_*``)
inject_arm_tick            both   ``INJ_CTRL`` starts into staging word 0x001, a delay word and a map word, set up on an arm's command tick or the tick after, get ``pslverr``, and the commit that follows installs the checked image. The latest start ahead of the arm that the register block allows (set up three ticks before the command tick) is taken, and the arm is refused as busy (``tb_inject_arm_tick_*``)
inflight_menu              both   Injections into the request mask, an engine's inhibit and mode, a channel mask, a tower word, a delay and a spare enable, each with its write tick stepped across the field's read tick while a request is in flight
inflight_readout           both   The same for the tower enables, ``L``, ``Lt``, the busy enables and the pre-window
inflight_filter            both   The same for the class limits and the sample value, and a sample value lowered below a running count
inflight_random            both   Random traffic with random full, two-copy and one-copy injections into active words of every unit, most of them timed onto a request in flight
inflight_late              both   Tower enables cleared with the write on the read tick of a request in flight, whose accept must still read the tower
cal_latency                both   Every accept leaves exactly 40 ticks after the rise of the sum, at 10, 50 and 125 MHz and through every source select of both CAL bits, with the tracker stretched over the gap. With TKR and a sum bit both in the request mask, the second request is lost in the window of the first (C1)
cal_sweep                  both   Sweeps of ``K``, ``d``, ``S``, both thresholds, ``W`` and ``X``, with pulse peaks at every offset from 0 to beyond ``X`` and ``X`` of 0, 7 and 63. The requests are formed on the PERIODIC line so that every offset can be reached. Samples are at least 3 ticks apart, so a request formed by a sum primitive never sees a peak 1 or 2 ticks later (C2)
cal_parity                 both   Parity errors on the first, middle and last sample of pulses and on the sample that crosses a threshold. Each pulse forms one request on the predicted tick, and the bad samples are counted (C4)
cal_link                   both   Link loss and return, by stopping ``cal_clk_i`` and by holding ``cal_valid_i`` low, with ``CAL_STATUS`` and ``CAL_ERRORS`` read and the calorimeter interrupt enabled and cleared
cal_reset                  both   ``cal_rst_ni`` alone and ``rst_ni`` alone in mid-traffic, some shorter than one calorimeter clock period, a sample on the first calorimeter edge that takes one after each reset, and an APB access on the first tick after ``rst_ni``
cal_commit                 both   Commits that change every field of 0x014, 0x015 and the menu sources while pulses run and requests are in flight, with each record judged by its epoch's image
cal_upset                  both   One-copy and copy-mask injections into 0x014 and 0x015 in every image, with ``CFG_UPSET_FLAGS[31:29]`` and ``CFG_UPSETS`` read
cal_monitor                both   The two monitor counts of sum edges after strobes, against the testbench's own count of threshold crossings
cal_random                 both   Random sum settings and traffic of every generator with a drifting calorimeter clock, a few commits, front-end busy and backpressure
spw_routes                 both   Routes 1, 2 and 3 and route changes under traffic, with and without the address byte. Each port carries exactly the messages of its route, and releases, ``EVT_LEVEL`` and every accept equal the model's
spw_slow                   both   A link at ``P_run`` = 240 with route 2 and with route 3 and a stopped stream sink. The Fifo ticks, the lost-fifo count and every accept equal the model's, and no message is lost (S2)
spw_no_peer                both   The link enabled with no peer: start timeouts and their interrupt, and once the enable is cleared every waiting message is abandoned and counted and the trigger is live again (S3)
spw_withhold               both   A peer that grants no credit: the credit timeout and its interrupt, then the abandons once the enable is cleared (S3)
spw_reset                  both   ``rst_ni`` in mid-packet, with the pins low at once, the peer's EEP and an APB access on the first tick after reset
spw_disable                both   The link enable cleared in mid-packet: the peer ends the packet with EEP and the message is abandoned
spw_receive                both   Packets from the peer while the port sends are discarded and counted, the receive credit is never passed, and sending goes on
spw_resend                 both   A parity error in mid-packet and a disconnection inside a guard time. Every message that the link had not finished is sent again in order, and ``SPW_RESENT`` counts the packets
spw_throughput             both   250 kHz Poisson requests with a 2 us window and every message on the link at ``P_run`` = 2 (large) or 5 (small): no packet repeated or cut while the link stays up, sequence order, no record lost, and the Fifo dead time reported
spw_sweep                  both   Parity errors, escape errors and disconnections at character positions of a packet, after its EOP and at points inside and just after ``G``. Every message arrives whole at least once and in order apart from repeats, messages finished before the error are not sent again, and the rest are (S1). The CI rows take a few positions drawn by seed, and ``make long`` takes every one
spw_restart_rate           both   An error in Run at ``P_run`` = 2. The node model times every bit until Run again at 48 ticks and every bit in Run at 2 (S4)
spw_rate_limits            both   ``SPW_RATE`` written 241, 255, 0 and 1 reads back as written, and the node model times the bits at 240, 240, 2 and 2 ticks (S5)
cal_window                 both   The calorimeter clock swept through every phase of ``clk_i`` in steps of 1 to 40 units at 48 to 120 MHz, with at least 3 edges meeting exactly. Of 405 samples in the capture window of 350 ps, the 10 whose edges met exactly were captured a tick late, as the model allows, and every other sample was exact
cal_flight                 both   ``cal_rst_ni`` alone at 50 and 125 MHz and ``rst_ni`` alone at 50 MHz in mid-traffic, each landing with a sample in the input register, in the queue, on its capture tick, on the tick after and just after its span, with a register read and a sample in the first cycle after each reset. Only samples in flight may be lost, and none is changed, repeated or reordered. Three more ``cal_rst_ni`` of ``d + 8`` to ``d + 10`` ticks put the read of the sample in flight on the setup tick of the first access after the reset, so the read lands behind that access, and the test fails unless such a read is made
spw_tc_receive             both   Valid, out-of-step and reserved-flag codes from the node, with the capture, the counter, the last code, the counts and interrupt bit 13 read against the model, including a capture that lands between the reads of ``SPW_TC_TIME_LO`` and ``SPW_TC_TIME_HI``
spw_tc_send                both   The port as time master on flywheel strobes, with ``SPW_TC_TX`` written on a strobe's access tick and on the tick before, every code's value and wait checked on the pins
spw_tc1_start_race         both   Strobes from 34 ticks before to 76 ticks after the node's FCT, which reaches the port during the last bit of its first NULL. Codes before Run are lost, and the node sees no code ahead of the port's first FCT (TC1)
spw_tc2_late_pps           both   A PPS a few hundred ticks after each flywheel strobe, which neither steps the counter nor queues a code (TC2)
spw_tc3_close_strobes      both   Strobes closer together than a time code takes, with packets still finished, FCTs still sent and one other character between codes (TC3). The sent and lost counts are read on every other tick between the node's packets
spw_tc4_wait               both   The wait of every code against the specification's bound at several rates, 240 included (TC4). The sent and lost counts are read from every other code's strobe until it has left
spw_tc5_reserved           both   Codes with each reserved flag value between valid codes: counted, shown as the last code, and no tick or counter change (TC5)
spw_tc6_parity             both   A parity error in the character after a code: no tick, no counter change, the parity error counted (TC6)
spw_tc_random              both   Codes from the node at random ticks, inside packets, valid, out of step, with reserved flags and followed by parity errors, while the port is time master and APB writes the transmit counter. The node also sends codes with the port in Ready, ErrorWait, Started and Connecting, each a character sequence error after which the port restarts, and one as its first character, before the port has seen a NULL, which changes nothing. The link state is read before each of these codes, with interrupt bit 12 enabled. The sent and lost counts are read on every other tick after strobes and while the link leaves Run after a parity error, each against the model's counts of its tick. Only a code whose ESC the exit cuts on the pins is allowed as sent or lost, until a read shows which
spw_tc_throughput          both   The link throughput run with the port as time master, at ``P_run`` = 2 (large) and 5 (small)
spw_tc_sweep               both   The link sweep with the port as time master on strobes that the test places, so that every error point is taken once with the port's code waiting in the port when the link leaves Run and once with the code in flight on the pins. The node sends a code just ahead of each erroneous character, so the port takes it before an escape error and never before a parity error or a disconnection. Every check of ``spw_sweep``, the model's outcome of each code of the port against what the pins showed, one more strobe while the link starts again, and the time-code registers after every error. The CI rows take one position drawn by seed, and the small build also one guard point
rmap_commands              both   Every command kind and every status over the link, each reply compared with the model byte for byte and checked by the node, and two RMAP writes of ``SPW_RATE``, without and with verify, whose replies leave at the new bit period with every bit timed, followed by the later commands at that period
rmap_cuts                  both   Commands cut by EOP and by EEP after every header byte, with reply addresses of 0 and 4 bytes, and just after the header CRC: header errors counted with no reply, statuses 5 and 7 after the header (RM3)
rmap_link_errors           both   Commands and replies cut by link errors at random points. Cut commands end with the queue's EEP, and cut replies are dropped and counted
rmap_link_clear            both   An RMAP write of several words with reply that clears the link enable: every word written, the reply sent and counted as done before the link leaves Run, and a later APB write of ``SPW_CTRL`` that cancels the clear (RM5)
rmap_pid                   both   Messages and replies to one node with the message protocol identifier on, every packet dispatched by its second byte (RM2)
rmap_queue_full            both   Commands sent faster than they are answered, so the receive queue fills: the node's credit never passes 56, no character is lost and every command is answered (RM1). The longest stretch without a read of the queue is taken at its longest from the pins (from the earliest tick a command's EOP can be read to the tick its reply counts as sent) and judged against the specification's bound while the node holds credit
rmap_meet                  both   APB and RMAP accesses meeting on one register on one tick, with the APB wait states checked, and interleaved RMAP transactions of 8-byte reads of ``TIME_LO`` and 12-byte reads of ``SPW_TC_TIME_LO`` beside APB reads of both pairs (RM4, without a carry of the low word, which ``rmap_wrap`` makes)
rmap_image                 both   A whole staging image uploaded over RMAP, ``CFG_CRC`` set, armed and committed over RMAP under trigger traffic, with every record judged by the image its epoch names
rmap_throughput            both   The link throughput run with the identifier on at ``P_run`` = 2 (large) and 5 (small), while the node reads 16 words over RMAP every 100 us: every message whole and in order, no record lost, every reply correct, and 40 ticks on every accept
rmap_delay                 both   The delay from a command's EOP to the first bit and to the EOP of its reply, for reads and verified writes of 1 and 64 words in local registers, the staging window and the monitor window, against the specification's bounds
rmap_wrap                  both   One 8-byte RMAP read of ``TIME_LO`` and one 12-byte read of ``SPW_TC_TIME_LO`` whose words are taken on the ticks around a carry of the low word, with APB reads of both pairs on the same ticks, every word compared with the model (RM4). The row deposits a tick count 40,960 ticks short of the carry (``+TIME_PRESET``) on tick 2, see below
=========================  =====  ==================================================================================

Unit testbenches
----------------

===========================  ==============================================================================================
Testbench                    What it shows
===========================  ==============================================================================================
``dv/unit/wrappers``         FIFO full, empty and back-pressure, the SEC-DED code on every single and double error, both RAMs, the image bank with one- and two-copy writes into every image, and the three-copy cell under 40,000 ticks of random full, one-copy and two-copy writes, loads and about 5,700 forced one-tick upsets of single copies (T1), and the asynchronous queue of the calorimeter input (see below)
``dv/unit/vt_in``            Random pulses against an independent channel model for every filter, delay and stretch, masks, delay changes at commits and restores (R7, F1), and a reset in traffic, after which the level held at the last edge in reset is the first sample, since the synchronizers capture in reset too
``dv/unit/vt_cfg``           Every command in every state, the races of the specification, bound 0 and the largest bound, reset in every state, the lock, scrubbing across a switch (R5), rollback over a bad last-good word (P2), mask proposals, the monitor registers, and every class-limit word written and every word of every unit read back, the tower enable word included (L1). For the copy store: one copy of each of its cells forced for one tick in twelve states with every other output equal, tick by tick, to a run without the force (T2), a flag held high for 5,000 ticks that counts once while the rises of other flags count, two rises on one tick, saturation of the count at 65,535 (T3), injection copy masks 0 to 7, and one-copy injections at 13 offsets around a waiting proposal (T4). A staging write refused for the lock on walk ticks 1, 2, 40 and ``N - 5`` of an arm, which must delay the walk by one tick and leave the arm done with the image's CRC, window writes refused for their address during a walk, which must not delay it, a refused staging write 2 to 8 ticks after the scrubber reads a word with a single error, whose correction must still land, and injection starts from the APB and from the RMAP port set up on the arm's command tick, which must be refused
``dv/unit/vt_mon``           Exact counts at the maximum edge rate across strobes a few ticks apart (R8, P5), saturation and the detector, and the two counts of sum-primitive edges at every rate up to one edge a tick
``dv/unit/vt_l2``            The filter class and the tower set on every tick against the testbench's own model, with random tower vectors and first pairs, settle spans of 0 to 15, random limits (minimum above, at and below maximum, at 0 and 15) for every distance class, read-back of all three images, and resets in traffic (L2)
``dv/unit/vt_cal``           Every output of vt_cal on every tick, its read data and its upset flags against the testbench's own model of the sum rules, written from the specification with each field read on its own tick. Calorimeter clocks of 125, 111, 50 and 10 MHz, and one phase above the limit (a 1500-unit period) in which the bench's model takes its samples from the queue's output, so that marked samples are checked. Parity errors, long gaps, frequent commits and restores, injections into every field, copy-mask writes, each reset alone, and a final section that saturates both counts. Each of ``vt_cal`` and ``vt_cal_small`` runs about 322,000 ticks, and together they reach every line of ``vt_cal.sv`` and ``vt_cal_port.sv``
``dv/unit/vt_spw``           vt_spw against the node model, with the testbench's own model of the queue's link pointer: the start at 10 Mb/s and every ``P_run`` from 0 to 255 timed bit by bit (S5), a restart at 10 Mb/s after an error at ``P_run`` = 2 (S4), every error kind in every state where it can arise with one count per trip to ErrorReset, the timers of every state, receive periods down to 4 ticks with a tick of skew, received packets discarded and counted, packets with and without the address byte, every guard finish exactly ``G`` after its EOP, rewinds, and the credit and start timeouts. For time codes (``spw_unit_tc_*`` at ``P_run`` of 2, 5 and 240) the bench drives the strobe, flywheel and period inputs as vt_time would and compares the port on every tick with its own reading of the specification: the receive side exact to the tick (``m = f + 3``, Run on every tick from ``k + 2`` to ``m``, capture of ``k + 2``), every reserved flag value, a parity error after a code, codes in every state, and on the send side each code's value and wait, the late-PPS rule from one tick after a flywheel strobe to past half the period, replacement, drop, writes of the counter, strobes closer than a code takes and the start race of TC1. The longest measured wait was 50, 121 and 5,759 ticks against bounds of 73, 123 and 5,763. ``spw_unit_tc_exit_*`` (``P_run`` of 2, 5 and 240, node bits of 4 to 7 ticks) clears the link enable so that the link first shows another state than Run on each tick from ``k - 2`` to ``m + 1`` around a received code, puts a parity error on the flag after a code (out of Run on ``m``) and makes the node fall silent after a code (out of Run 411 ticks after ``k``, with no flag). Each case is judged by the rule on the states seen from ``k + 2`` to ``m``, with the tick pulse, counter, last code and capture. Only the exit on ``m + 1`` lets the code through, and in no case was the link in Run from ``k + 2`` but not from ``k``. The node stops sending when the fall of the port's pins makes it find an error, so a case whose code or flag never came is tried again. ``spw_unit_rate_change`` changes ``P_run`` while a packet is sent and times every bit, and ``spw_unit_error_meet`` makes an escape error meet a credit error in Run and a character sequence error in Started and Connecting on one character, so the one-cause rule chooses the escape error. A disconnection cannot meet a parity or escape error, because both of those need a bit inside the silent 408 ticks
``dv/unit/vt_spw``           For the RMAP target the bench adds a queue reader that can stall and a reply source that drives the port as the target does. ``spw_unit_queue_full`` holds the queue at 56 characters with both credits at 0 and checks every FCT against the rule, with the peer's credit never above 56 and every character read in order (RM1). Once the queue drains, the node's credit must settle at 56 less the characters sent modulo 8, because the port grants an FCT only at a receive credit of 48 or less. ``spw_unit_queue_cut`` checks the EEP of a packet cut by an enable clear, a disconnection and a parity error, none between packets, and the EEP as the 64th character. ``spw_unit_reply_turns`` makes replies and messages meet at packet boundaries and times replies on an idle link against the bound, ``spw_unit_reply_drop`` drops replies while waiting, while sent and around their sending point, and ``spw_unit_pid`` sends messages of 25 and 26 characters, changes the identifier in a packet and resends with replies in between
``dv/unit/vt_rmap``          vt_rmap against the testbench's own model of the target, compared on every tick: every command code with reply addresses of 0 to 12 bytes, every status with the words written, cuts by EOP and EEP after every header byte and after the header CRC, length, address and extended-address limits, refused words in writes and reads, discarded packets, ``RMAP_CTRL`` changed around a first byte, a queue held full, wait states of 0 to 7, replies paced, confirmed or dropped at every point, and 1,500 random batches with resets in traffic in each build. Its CRC-8 is checked against the standard's table and against the package's function for all 65,536 inputs
===========================  ==============================================================================================

The image bank test (``wrap_img_bank``) runs six benches of ``vt_img_bank`` side by side, each against its own model of the staging, active and last-good images. They cover the held and the look-ahead active view, the registered and the same-tick read, 32-bit words with undefined bits, 39-bit words as the shield map holds them, a single word at address 0, and five words that end at the last image address. Every bench drives seeded random writes and reads of all three images, commits, restores, addresses outside the bank and random read data from the unit's other words on every tick that reads no word of the bank, and compares ``active_o`` and ``cfg_rdata_o`` with the model on every tick. Directed steps put a commit or a restore right after a write to each image, read a word right after a write to active and right after every switch, and reset the bank in mid-traffic with an access on the first tick out of reset. The benches take the simulator's seed unless you give one with ``+seed=N``.

The queue test (``tb_vt_cdc_fifo``) runs ``vt_cdc_fifo`` against its own scoreboard, with a read clock period of 2083 units. Its runs differ in the write clock: 10, 50 and 125 MHz (``wrap_cdc_fifo_10``, ``_50`` and ``_125``), 125 MHz on the small build (``wrap_cdc_fifo_small``), a period drifting from 6.4 to 30 ns (``wrap_cdc_fifo_drift``), and a period of 1.5 ns, faster than the read clock (``wrap_cdc_fifo_fast``). For every word it checks the exact capture tick ``k`` and ``rd_valid_o`` on tick ``k + 1``. It asserts each reset alone three times in mid-traffic, with writes on the edges around the release and on the third edge with both resets high, and expects the words already in the queue at a write reset alone to be read. In the fast run about 190 words are dropped and 172 marked words are read (C5). The test binds the queue's property checker.

The reset test (``tb_vt_cdc_fifo_reset``, rows ``wrap_cdc_fifo_reset`` and ``wrap_cdc_fifo_reset_small``) runs the input register and the queue at 480 and 125 MHz with jitter, behind a consumer register that only the read side's reset clears, as the first stage of vt_cal's delay line. The consumer has a setup window of 40 ps, and an input that changes inside it is taken as a random mix of old and new and counted as an error. A checker also flags every change of the consumer's valid-gated input that does not follow a ``clk_i`` rising edge. ``cal_rst_ni`` falls alone 62 times in traffic (42 of them inside the window) and ``rst_ni`` 8 times, and the case of an empty queue at pointer 5 with ``cal_rst_ni`` falling 15 ps before a ``clk_i`` edge runs twice. The bench forces 30 ps of skew on the reset of the write pointer's synchronizer in the ``clk_i`` domain. Every sample written must be read once, in order and unchanged, and only a sample in flight may be lost. On the queue of release 1.7, which reset the read side by either reset, the test failed with 181 errors in the large build and 171 in the small one, among them samples read twice.

Formal proofs
-------------

``make formal`` proves, with SymbiYosys, what simulation reaches least easily. A proof that fails, is undecided or takes longer than 5 minutes fails the run.

.. list-table::
   :header-rows: 1
   :widths: 14 62 12 12

   * - Proof
     - Property
     - Engine
     - Depth
   * - vt_cfg quiet
     - A commit or restore comes only on a tick with the menu and window busy flags low, and the post-switch block covers that tick and the 8 after it
     - PDR
     - unbounded
   * - vt_cfg bound
     - A pending switch is made no later than B + 29 + W ticks after it starts, where W is the longest window run since then
     - k-induction
     - unbounded
   * - vt_evt prove
     - The k-th message and the k-th record carry sequence number k, record beat 7 [51:36] carries the energy of its own accept, ``tlast`` marks the last beat, neither queue overflows, and a held entry completes within 2 or 8 ready ticks (small build)
     - k-induction
     - unbounded
   * - vt_evt large
     - The same on the large build
     - k-induction
     - unbounded
   * - vt_evt cover
     - A record is delivered, the queues fill and an accept meets a done strobe
     - BMC
     - 16
   * - vt_time time
     - The tick count reads 0 on the first tick after reset and on every later tick one more than on the tick before, modulo 2^64, through the carry into the high half
     - k-induction
     - unbounded
   * - vt_time cover
     - The count steps from a full low half into the high half, and from all ones to 0
     - BMC
     - 8
   * - vt_tmr cell
     - In a cell of two bits with every input free, a write that names one copy never changes the vote, the vote equals a one-register model driven by the writes that name two or more copies and the loads, every copy equals that model on the tick after a tick with no one-copy write, and a load wins over a write (T1)
     - PDR
     - unbounded
   * - vt_tmr word
     - The same for a three-image word of four bits with one undefined bit, with commits and restores free and any image written with any copy mask, beside a one-copy word
     - PDR
     - unbounded
   * - vt_tmr cell_cover, word_cover
     - A one-copy write repaired, a load that wins over a write, and a commit or restore right behind a one-copy upset
     - BMC
     - 6
   * - vt_cdc legal
     - With at least three read edges strictly between write edges, the queue never fills, and a tracked word with capture tick k is read exactly on tick k + 1 with its data and no mark (C5)
     - PDR
     - unbounded
   * - vt_cdc free
     - With any clock periods and either reset free, a drop marks the next word written, every word written since the read reset's release is read once, in order, with its data and mark, within 8 read edges, a write reset alone included, each side of the queue is reset by the read reset alone, and the slot that the reader shows is never written (C5)
     - PDR
     - unbounded
   * - vt_cdc cover
     - With any clock periods, a word read, a marked word read, a read with two words held, a word dropped, the queue full and a tracked marked word read, all six by step 22
     - BMC
     - 30
   * - vt_cdc legal_cover
     - A word read on its tick under the period assumption, so the assumption is not vacuous
     - BMC
     - 30
   * - vt_evt queue
     - Against a model of its entries, the message queue releases the oldest message only when both its ports have finished it, at most one a tick, keeps the count of the Fifo test at or below 8 and equal to ``EVT_LEVEL``, gives the stream port its messages in order, and gives the link its messages in order after every rewind, with the started flag and every abandon (S2)
     - k-induction
     - unbounded
   * - vt_evt queue_cover
     - A skip by each reader, a rewind, an abandon, a release that waits on the link and a full queue with route 2
     - BMC
     - 24
   * - vt_evt same
     - With every route at 1, the new queue and the queue of release 1.4 give the same stream, full flag and count on every tick
     - k-induction
     - unbounded
   * - vt_spw_credit prove
     - With every input of the port free, the queue's pop and the reply inputs included, no data character or EOP is taken without transmit credit or outside Run, both credits stay within 0 to 56, the receive queue never overflows and holds at most 64 characters, and its level, the receive credit and an open packet's EEP together never exceed 64 (RM1)
     - PDR
     - unbounded

The vt_cfg proofs assume that the menu's busy flag falls once formation has been stopped for 28 ticks, and that a window opens only if formation was stopped for fewer than 29 ticks before. They take bounds up to 3 and windows up to 63 ticks, and leave every other input free, mask proposals included. The SEC-DED decoder inside vt_cfg is cut out and its outputs left free. The vt_evt proofs assume that accepts come only while ``fifo_full_o`` is low and never inside a window, and their induction needs an added invariant on the slots of the record queue to hold each record's energy. ``formal/run --slow`` also shows that the bound is tight: a switch at B + 29 + W is found.

The vt_time proof also shows that the registered carry is set exactly on the ticks whose low half reads all ones, which the induction needs. A carry from reset takes 2^32 ticks, so the cover task starts four ticks before one, with the high half free, from the counter and checker state that the proof shows on such a tick. Simulation never reaches the carry, and its cover point in vt_time is waived with a reference to this proof.

In the vt_cdc harness both clocks are free inputs with multiclock on, so a step can raise either clock, both or neither. The resets are free too, and held low until each clock has risen once. A bound of 7 read edges fails the free task, so its bound of 8 is tight. The queue's depth of 4 is the smallest power of two that never fills at legal clocks. A one-off run at depth 2 found the queue full at step 28.

The same properties are written as concurrent assertions in ``formal/*_check.sv``, and ``formal/vt_bind.sv`` binds them into vt_cfg, vt_evt and vt_time, and into every instance of ``vt_tmr_cell`` and ``vt_img_word``. ``formal/vt_cdc_bind.sv`` binds the queue's checker into every instance of ``vt_cdc_fifo``. The top-level testbench's file list takes in ``formal/sva.f``, so every top-level test runs them in both builds, in Verilator and in the simulator. The checkers state the general case. Only the proof harnesses (``formal/*_formal.sv``) limit the bound and the window length or pin the reset, and in simulation the checkers' own assumptions are checked like assertions. Of the unit tests, only the queue test takes a checker, through the same bind file.

The SpaceWire credit proof needs three more facts to close, each proved with it: the state code is always legal, the transmit credit is 0 outside Run, and the receive credit is 0 outside Connecting and Run. The transmitter reads and lowers the credit on one tick, so no cycle-level model of its pipeline is needed. A counterexample reaches Run only after about 9,800 ticks, beyond any bounded search, so the proof has no cover task, and the unit and top-level tests reach every state instead.

Link model
----------

``make model`` checks the link rules of the SpaceWire port with Rumur, outside CI, and fails on any error, on a run that does not finish within 5 minutes, or when a tool is missing. You need the Debian package ``rumur``. ``formal/spw_link.m`` holds both ends of a link at the exchange and packet levels, with the port's RMAP replies and receive queue.

One end is the port. It has two messages of a data character and an EOP each, the link pointer that moves on at the EOP, the guard time and the rewind. Commands from the peer pass through the receive queue to the RMAP target, which reads one character per step while no command executes and no reply waits or leaves. A command's EOP starts its execution, and its reply (a data character and an EOP) then waits for the packetizer if the link is in Run and is dropped if it is not. A command cut by EEP is answered in some runs and discarded in others, as after and before a good header CRC. At each packet boundary the packetizer sends a waiting reply or message, and when both wait it takes the one that did not start the last packet. A link exit rewinds the messages, drops a waiting or cut reply, and ends a command cut in the queue with EEP.

The other end is an initiator. It sends two commands of two data characters and an EOP each, takes messages and replies, and gives up a command that the link cuts. It takes a character once the next one shows good parity and ends a cut packet with EEP. Each wire holds two characters, and up to two parity errors, escape errors or silent transmitters are injected at any step. Each end detects its own errors, and an end sees the other's error only as a disconnection.

The sizes are scaled so that the FCT rule keeps its arithmetic. An FCT grants 2 characters, the credit cap is 4 and the queue holds 6, so the queue holds the cap and one FCT more, as 64 = 56 + 8 does in the port. The port sends an FCT only while its receive credit is at most 2 and the queue has room for that credit, one more FCT and an EEP. The character that waits for its parity check counts as taking room. The port sends no data character or EOP before its first FCT since it last entered Connecting. The initiator grants credit up to the cap. An FCT that would take either end's transmit credit above 4 is a credit error in the end that receives it, and the model fails on it.

The guard time is a rule of the model: the port finishes its oldest message only while both ends are in Run and the peer has taken its EOP. The timers are steps in any order, with two timing rules that the specification gives: an end leaves ErrorReset only after the other end has seen its silence and the wire is empty, and ErrorWait ends only once a NULL has been received while the peer is sending. Without the second rule the model found a peer that missed every NULL, and without the first a stale FCT that started the next Run. Both are stated in the specification.

The model fails unless every reachable state meets these checks:

* The initiator gets whole messages in order, apart from the repeats that follow an error, and every finished message has arrived.
* No packet holds characters of two packets, so a reply never splits a message and a message never splits a reply.
* No reply arrives twice, ahead of a later command's reply or for a command never sent, and a waiting reply lets at most one message start ahead of it.
* The queue never overflows, and while the port has credit granted the queue has room for all of it and an EEP.
* Neither end sends beyond the credit granted, receives an FCT beyond the cap, or takes a character that its state does not expect.
* A reply waits or leaves only in Run.
* No state is a deadlock, and from every state the port can finish both messages, the initiator can send both commands and the target can empty the queue and go idle, with every command answered if no error has struck.

The model leaves out the link enable and abandons, routes, the release rule and the Fifo test, the address byte, protocol identifier and message bytes, the RMAP header, CRCs and statuses, commands without a reply, the initiator's timeouts and retries, time codes, counters and the interrupt. It counts no ticks, so a command's execution, a reply's wait and a full queue that holds the peer's credit at zero last any number of steps, and the longest of each is left to the tests.

Two runs of ``make model`` checked all 2,669,598 reachable states in 186 s and 245 s on two threads (213 s and 267 s in all), on a shared machine with load averages of about 15 and 23. A run takes about 115 s of CPU time, of which about 50 s is the liveness check that runs on one thread after the search, so a more heavily loaded machine can push it past the limit. Keeping a reply that waits across a link exit, and dropping only a reply that has started, also passed (2,715,471 states). Deliberate faults in the model each failed: messages always ahead of a waiting reply, no EEP at a link exit, a target that reads while its reply waits, no rewind, and an initiator that grants one FCT beyond the cap.

Three switches in the model, all false in the passing model, restore rules that the model rejected. Each gives a counterexample when you set it in a copy of the model and run that copy as ``formal/spw_model`` runs the model.

===================  ===============================================================  ======================================================================================================================================================================================================================================================================================================================================
Switch               Rule restored                                                    Counterexample
===================  ===============================================================  ======================================================================================================================================================================================================================================================================================================================================
``FCT_ROOM_ONLY``    the first FCT rule of the design review, room without the cap    The port has granted 4. The initiator sends one character, and the target reads it. With credit 3 and an empty queue (0 + 3 + 2 + 1 = 6) the port sends an FCT, which takes the initiator's credit to 5, a credit error. In the port's sizes this is credit 55 and an FCT to 63.
``HELD_UNCOUNTED``   room that leaves out the character waiting for its parity check  With one character in the queue, one held and credit 2, the port sends an FCT (1 + 2 + 2 + 1 = 6) and has promised 7 places in a queue of 6. In the port's sizes 8 in the queue, 1 held and credit 47 promise 65. The model's two short commands cannot fill the queue that far, so it fails on the room check and not on an overflow.
``DATA_BEFORE_FCT``  data characters and EOPs in Run before the port's first FCT      A link exit leaves 5 characters in the queue, so the port cannot send an FCT in Connecting. The initiator's FCT takes it to Run, and its message's first data character reaches the initiator in Connecting, a character sequence error.
===================  ===============================================================  ======================================================================================================================================================================================================================================================================================================================================

Simulator run
-------------

The tests also run in the simulator, which is four-state, so every register starts at X instead of the random value that Verilator gives it. You run the whole list with ``make test`` and ``SIM`` set to the simulator's name, as given in ``tools/README.rst``. The simulator takes one job. To run a subset, you call ``dv/run_tests --only`` with the command template of ``tools/tools.mk``, as the Makefile does.

Every test of ``dv/tests.list`` passed in the simulator on release 1.3's RTL and testbench (commit ``a9ef3f3``), with the property checkers bound into the top-level tests, the checkers of every three-copy cell and three-image word among them, and so did the model's self-test, which ``make test`` runs first. The unit tests of that run took no checkers. Times are wall-clock seconds per test, elaboration included, on a shared 8-core machine. The table remains the record of release 1.3, whose tests were not run in the simulator again on release 1.4.

On the tree of commit ``5b877bb``, whose RTL is that of release 1.4, the new tests ran in the simulator with the property checkers bound, one at a time, and all 29 passed: the nine ``tb_cal_*`` tests and ``tb_inject_arm_*`` in both builds, ``tb_latency_small``, ``vt_cal`` and ``vt_cal_small``, and the six ``wrap_cdc_fifo_*`` tests. Each took 0.1 s to 12.4 s, elaboration included. The model's self-test did not run in that pass.

The new tests of release 1.5 ran in the simulator as they were written, each passing: the eight ``spw_unit_*`` tests (1 s to 3 s each) and the 18 rows of the first nine top-level SpaceWire tests in both builds (3 s to 9 s each) on the RTL before commit ``e8f032d`` removed the transmitter's unreachable EEP code and reload, and the six rows of ``tb_spw_sweep_*``, ``tb_spw_restart_rate_*`` and ``tb_spw_rate_limits_*`` (6 s to 30 s each) on the final RTL. The tests of release 1.4 and earlier, and the two vt_mon tests that now drive the sum edges, were not run in the simulator again.

==============================  =====  =======  ========
Test                            Build  Outcome  Time (s)
==============================  =====  =======  ========
wrap_sync                       large  passed        0.1
wrap_ram                        large  passed        0.2
wrap_fifo                       large  passed        0.4
wrap_fifo_small                 small  passed        0.2
wrap_secded                     large  passed        0.2
wrap_img_bank                   large  passed        1.2
wrap_tmr_cell                   large  passed        0.2
vt_in                           large  passed        4.8
vt_in_small                     small  passed        1.2
vt_cfg                          large  passed        2.8
vt_cfg_small                    small  passed        1.8
vt_mon                          large  passed        6.1
vt_mon_small                    small  passed        1.3
vt_l2                           large  passed        1.0
vt_l2_small                     small  passed        0.5
tb_latency_large                large  passed        8.7
tb_throughput_large             large  passed        8.6
tb_commits_large                large  passed        5.6
tb_reset_large                  large  passed        5.9
tb_commit_accept_large          large  passed        3.9
tb_map_pipeline_large           large  passed        4.9
tb_prescale_large               large  passed        5.0
tb_window_edge_large            large  passed        4.3
tb_stale_switch_large           large  passed        4.3
tb_delay_change_large           large  passed        4.2
tb_consecutive_large            large  passed        3.1
tb_held_commit_large            large  passed        5.1
tb_locked_staging_large         large  passed        7.4
tb_active_dbe_large             large  passed        4.6
tb_double_error_large           large  passed        5.4
tb_scrub_large                  large  passed        5.6
tb_stretch_shrink_large         large  passed        4.3
tb_hold_pileup_large            large  passed        6.5
tb_unmask_veto_large            large  passed        5.6
tb_pps_flywheel_large           large  passed        7.3
tb_commands_large               large  passed        6.2
tb_table_single_large           large  passed        5.6
tb_table_double_large           large  passed        5.1
tb_inject_switch_large          large  passed        4.9
tb_latency_small                small  passed        6.7
tb_throughput_small             small  passed        9.5
tb_commits_small                small  passed        7.2
tb_commits1000_small            small  passed       25.5
tb_accounting_small             small  passed        6.8
tb_reset_small                  small  passed        5.3
tb_backpressure_small           small  passed        5.5
tb_monitor_small                small  passed        5.0
tb_table_single_small           small  passed        3.9
tb_table_double_small           small  passed        4.6
tb_commands_small               small  passed        4.2
tb_detect_storm_large           large  passed        9.1
tb_detect_storm_small           small  passed        4.9
tb_inject_switch_small          small  passed        4.6
tb_filter_random_large          large  passed       10.3
tb_filter_classes_large         large  passed        6.5
tb_filter_sampling_large        large  passed        7.3
tb_filter_settle_large          large  passed        5.9
tb_filter_commit_large          large  passed        5.0
tb_filter_pileup_large          large  passed        5.4
tb_filter_counter_large         large  passed        7.5
tb_filter_image_large           large  passed        7.4
tb_filter_random_small          small  passed        7.6
tb_filter_classes_small         small  passed        4.3
tb_filter_sampling_small        small  passed        4.8
tb_filter_settle_small          small  passed        4.5
tb_filter_commit_small          small  passed        4.2
tb_filter_pileup_small          small  passed        3.4
tb_filter_counter_small         small  passed        4.8
tb_filter_image_small           small  passed        5.0
tb_readout_scopes_large         large  passed        9.6
tb_readout_settle_large         large  passed        7.7
tb_readout_step_large           large  passed       12.0
tb_readout_edge_large           large  passed        5.4
tb_readout_commit_large         large  passed        6.4
tb_readout_backpressure_large   large  passed        7.4
tb_readout_random_large         large  passed        8.5
tb_readout_scopes_small         small  passed        5.4
tb_readout_settle_small         small  passed        5.6
tb_readout_step_small           small  passed        7.1
tb_readout_edge_small           small  passed        5.2
tb_readout_commit_small         small  passed        4.9
tb_readout_backpressure_small   small  passed        6.0
tb_readout_random_small         small  passed        8.6
tb_upset_one_copy_large         large  passed        6.7
tb_upset_masks_large            large  passed       14.2
tb_upset_switch_large           large  passed        7.2
tb_upset_proposal_large         large  passed        7.3
tb_upset_ecc_large              large  passed        4.8
tb_upset_one_copy_small         small  passed        6.2
tb_upset_masks_small            small  passed        9.4
tb_upset_switch_small           small  passed        5.4
tb_upset_proposal_small         small  passed        5.3
tb_upset_ecc_small              small  passed        5.3
tb_inflight_menu_large          large  passed        6.0
tb_inflight_readout_large       large  passed        6.5
tb_inflight_filter_large        large  passed        5.0
tb_inflight_random_large        large  passed        8.1
tb_inflight_menu_small          small  passed        5.5
tb_inflight_readout_small       small  passed        5.9
tb_inflight_filter_small        small  passed        5.0
tb_inflight_random_small        small  passed        6.9
tb_inflight_late_large          large  passed        8.3
tb_inflight_late_small          small  passed        5.7
==============================  =====  =======  ========

Long runs
---------

``make long`` runs the tests of ``dv/long.list``, which are too long for CI, in both builds. It ends with the same count of passed and failed runs as ``make test``, and passes each test's notes and counts on while it runs. The throughput runs take their length from ``+REQUESTS``, which the test turns into that many mean Poisson gaps, so the rows set it a few standard deviations above the wanted count. ``+MAX_TICKS`` lifts the testbench's watchdog above each run's length, and ``LONG_TIMEOUT`` (4 hours) bounds each run's wall-clock time. ``+CAL_MHZ`` runs the calorimeter clock with a sample on every edge and an energy for every event, and makes every random image draw its sum words too.

=======================  =====  ===============================================================
Run                      Build  Settings
=======================  =====  ===============================================================
throughput_long_small    small  at least 10,000 requests at 250 kHz, a 960-tick window, record sink ready on 75% of ticks, calorimeter clock at 50 MHz
throughput_long_large    large  the same with at least 2,000 requests and a calorimeter clock drifting between 40 and 60 MHz
commits1000_large        large  1,000 random commits under 100 kHz traffic, calorimeter clock at 125 MHz with a parity error rate of 1 in 1,000
commits1000_long_small   small  1,000 random commits under 100 kHz traffic with another seed, calorimeter clock at 10 MHz and no bad samples
spw_throughput_2_small   small  at least 10,000 requests at 250 kHz, a 960-tick window, every message on the link at ``P_run`` = 2
spw_throughput_5_small   small  the same at ``P_run`` = 5
spw_throughput_2_large   large  at least 2,000 requests, every message on the link at ``P_run`` = 2
spw_throughput_5_large   large  the same at ``P_run`` = 5
spw_sweep_small          small  parity, escape and disconnect errors at all 26 character positions of a packet and at 5 points around the end of ``G`` (S1)
spw_sweep_large          large  the same with another seed
spw_tc_sweep_small       small  the same points with time codes, each point once with the port's code waiting and once with it in flight
spw_tc_sweep_large       large  the same with another seed
spw_throughput_errors_*  both   the link throughput runs with a random link error every 50 to 200 packets (``P_run`` = 2 small, 5 large)
=======================  =====  ===============================================================

The results below are those of release 1.3, and the long runs of releases 1.4 and 1.5 are reported in ``README.md``. In release 1.5 every run of ``dv/long.list`` passed. The twelve runs ran in three groups through ``dv/run_tests`` with the list's rows, as ``make long`` runs them, while the link tests were still being added, not in one call of ``make long``. The four earlier runs ran again on the RTL of commit ``754b496`` and gave the same requests and accepts as in release 1.4: 10,552 requests and 7,026 accepts (small) and 2,221 and 1,447 (large) in the throughput runs, and 147 and 113 accepts around the 1,000 commits. In the four link throughput runs every message arrived whole, once and in order, no packet was cut, and no tick was a Fifo tick.

=======================  ==========  ========  =======  ========
Run                      Ticks       Requests  Accepts  Run time
=======================  ==========  ========  =======  ========
spw_throughput_2_small   20,173,044  10,442    7,000    1,667 s
spw_throughput_5_small   20,173,153  10,469    6,984    1,648 s
spw_throughput_2_large   4,231,148   2,122     1,461    925 s
spw_throughput_5_large   4,234,793   2,246     1,514    989 s
spw_throughput_errors_2  20,170,395  10,507    7,039    1,784 s
spw_throughput_errors_5  4,236,612   2,142     1,440    835 s
=======================  ==========  ========  =======  ========

The runs under link errors are ``spw_throughput_errors_2_small`` (53 random link errors) and ``spw_throughput_errors_5_large`` (10). Every message arrived whole at least once and in order apart from repeats, and no record was lost. Each sweep (``spw_sweep_small`` in 166 s and ``spw_sweep_large`` in 318 s, each over 1,729,252 ticks) made 93 errors, every one of the 78 positions and the 15 guard points, and saw the 99 repeats that it predicted. The sweeps and the runs under errors ran on the final RTL. The port left Run 4 to 9 ticks after the node's bad character for a parity error, 28 to 33 for an escape error and 404 to 409 for a disconnection.

The sweeps with time codes ran once in release 1.6, on commit ``f28bb0a`` while other runs shared the machine: ``spw_tc_sweep_small`` in 358 s over 3,465,249 ticks and ``spw_tc_sweep_large`` in 1,016 s over 3,463,478 ticks. Each made 188 errors and reached all 78 positions and 15 guard points both with the port's code waiting and with it in flight, and saw the 200 repeats that it predicted. Two trials in each run found the code already sent whole at the fall and were aimed again. The node's code ahead of the error was taken as a valid tick before each of the 62 escape errors and never before a parity error or a disconnection. Of the port's 376 codes, one at each error and one while the link started again, the model counted 194 sent, 137 lost and 45 either way in the small build and 181, 144 and 51 in the large build. The port's counts read 239 sent and 137 lost, and 232 and 144, so every code that the model left open counted as sent. The longest wait of a code was 51 ticks against its bound of 123. The port's code was in flight in 93 trials of each run, and in 45 (small) and 51 (large) of them the pins fell before the third bit of its data character, where the link scoreboard cannot tell it from a NULL and the model takes either outcome.


Every run of release 1.3 passed (commit ``a033921``, whose RTL is that of the release), with as many messages and records as accepts and no error. No run injects, so the three copies never differ, and the runs drew the same requests and gave the same accepts as in releases 1.1 and 1.2. Each test prints how many Poisson requests it drew, and in the throughput runs the accepts are about two thirds of them, which is what a 960-tick window allows at a 1,920-tick mean gap. In both throughput runs the record port's ``tvalid`` was high on 0.4% of ticks and its beats moved on 0.3%, and the message port's ``tvalid`` was high on 0.11% (large) and 0.12% (small). The runs took 30 minutes side by side with ``JOBS=2``, on a machine that was also running the layout, the mutants and the test list.

=======================  ==========  ========  =======  =======  ========
Run                      Ticks       Requests  Accepts  Commits  Run time
=======================  ==========  ========  =======  =======  ========
throughput_long_small    20,160,962  10,559    7,028    0        1,386 s
throughput_long_large    4,222,486   2,108     1,387    0        956 s
commits1000_large        1,322,894   277       141      1,000    250 s
commits1000_long_small   937,572     182       92       1,000    83 s
=======================  ==========  ========  =======  =======  ========

Mutants
-------

``dv/mutants/mutants.tsv`` holds 141 one-line faults, drawn with ``shuf`` by ``dv/mutants/mutants draw``, 79 of them in control logic and 62 in data. These are deliberate test bugs. The 30 rows of release 1.0 were drawn across the units. Release 1.1 added M34 to M41, four from vt_l2 (run against ``vt_l2_small``) and four from the filter gate and sample count in ``vt_menu_gate`` (run against ``tb_filter_sampling_small``). The gate's rows were drawn as unit vt_menu with the other three vt_menu lines of ``dv/mutants/units.tsv`` left out for that draw, so that every row came from the gate. Release 1.2 added M42 to M49: four from the new unit vt_readout (the readout stages of ``vt_menu_readout`` against ``tb_readout_random_small`` and the readout image against ``tb_readout_step_small``), two from vt_ro and two from vt_evt, whose files changed. The draw asked for six rows from vt_readout and found only one line of data logic there, so it gave four. Rows whose lines moved in release 1.2 were moved with them, and rows M20 and M21, whose statements were realigned or now read the slot's window length, keep their fault on the new text. Release 1.3 added M50 to M56: two from the new unit vt_tmr (the copy and the cell, against ``wrap_tmr_cell``), two from vt_img (the image bank and word, against ``wrap_img_bank``), two from vt_cfg and one from vt_regs (against ``vt_cfg_small``), the units whose files the store changed most. The draw asked for three rows from vt_tmr and found only one line of control logic there, so it gave two. Rows whose lines moved in release 1.3 were moved with them. In the CI runs of release 1.3 (commits ``3d25767`` and ``2ae63b7``) 51 rows were killed and the 2 waived rows survived as their reasons say.

Release 1.4 added M57 to M70: four from the queue (unit vt_cdc, against ``wrap_cdc_fifo_drift``), six from vt_cal (against ``vt_cal_small``), and four from the lines that the calorimeter input changed in vt_menu, vt_pu, vt_mon_engine and vt_regs (unit vt_calsum). The last four were drawn with the script's ``--since`` option, which draws only from lines changed since a given revision, and each runs against the small calorimeter test that exercises its line (``tb_cal_latency_small``, ``tb_cal_sweep_small``, ``tb_cal_monitor_small`` or ``tb_cal_link_small``). Rows whose lines moved in release 1.4 were moved with them (M07 to M10, M12 to M15, M22, M29, M30, M49 and M54 to M56).

Release 1.5 added M71 to M90. M71 to M82 were drawn from the SpaceWire port (unit vt_spw, every ``rtl/vt_spw*.sv`` file) and run against ``spw_unit_errors``, which kills all twelve. One of them (M82, a credit timeout raised on any tick without credit) first survived, and the unit testbench now checks the tick of every credit timeout against ``SPW_CREDIT_TO``. M83 to M90 were drawn with ``--since`` from the lines that the port changed in the message queue, vt_evt and vt_regs (unit vt_queue) and run against the small SpaceWire tests. Three of them first survived their unit's default test and name the test that kills them: M88 (a write to ``SPW_STATUS`` taken) runs against ``tb_spw_routes_small``, which now writes every read-only register of the port and expects ``pslverr``, M89 (an unmapped address answered) against ``vt_cfg_small``, and M90 (the started flag never set, so no packet counts as sent again) against ``tb_spw_resend_small``. Rows whose lines moved in release 1.5 were moved with them (M14, M15, M22, M49, M56, M63, M73, M77, M79 and M81).

Release 1.6 added M91 to M108, drawn with ``--since`` from the lines that release 1.6 changed. M91 to M104 come from the port's time master, transmitter, link and receiver (unit vt_tc) and run against ``spw_unit_tc_send_5`` or ``spw_unit_tc_receive_5``, and M105 to M108 from the register module of the port (unit vt_tcregs) against ``tb_spw_tc_receive_small``. All 18 were killed at their first run. The single clear of the receiver and transmitter, the shared credit update of the link, the split of the register block and the shared stream output register moved or rewrote the lines of 25 older rows (M14, M15, M23, M48, M56, M63, M71 to M79 and M81 to M90), which were moved with them. Where the statement was rewritten or realigned (M48, M72, M75 to M77, M79, M81, M88, M89) the row keeps its fault on the new text. M80, the receiver's escape error flag set in reset, left the table, because the single clear removed its line. In the eight-core CI run of commit ``937bed9`` 102 rows were killed and the 2 waived rows survived as their reasons say.

Release 1.7 added M111 to M137. M111 to M122 come from the new unit vt_rmap and run against ``rmap_unit_random``. M123 to M130 were drawn with ``--since`` from the lines of the port that the receive queue and the reply source changed (unit vt_rmapq) and run against the port's unit tests of the queue and the replies, and M131 to M137 from the changed lines of the register block and its new RMAP registers (unit vt_rmapregs) against ``tb_rmap_meet_small``, ``tb_rmap_link_clear_small`` or ``tb_rmap_commands_small``. At their first run 22 were killed and 5 survived. M123 (the open-packet flag cleared on every tick) and M127 (a reply never dropped) had been drawn against a test of the same unit that never cuts a packet or drops a reply, and each was killed by the test that does (``spw_unit_queue_cut`` and ``spw_unit_reply_drop``). M137 (the RMAP interrupt event set in reset) was killed by ``tb_reset_small`` once the reset test read ``IRQ_STATUS`` after each reset. M121 and M129 set in reset a write enable of the buffer and a drop flag whose effect on the first tick after reset can never show at the ports. M129 is proved equivalent (see below), and M121 is waived with that reason. The RMAP changes moved the lines of 26 older rows, which were moved with them, and M56 and M71 keep their fault on the rewritten text.

After release 1.7 the saturating counts of the port, the time codes and the RMAP target moved into one counter bank, ``vt_count_bank``. M83 and M106, whose faults stopped the port's and the time codes' counts, now apply the same fault to the bank's one increment, which all three instances share, so they no longer show a test that catches a fault in one bank alone. M137 keeps its fault on the reformatted text, M132 now inverts the reset of the RMAP interrupt event only, and the other rows of the register block moved with their lines. M138 and M139 were drawn from the bank (unit vt_count, run against ``tb_spw_no_peer_small``), and M140 and M141 with ``--since`` from the port's changed register lines. M140 (the link-enable clear of an RMAP write deferred on the wrong data bit) was drawn against ``tb_spw_tc_receive_small``, which makes no RMAP write, and runs against ``tb_rmap_link_clear_small``. All four are killed. M109 now runs against ``wrap_sync`` and M52 against ``vt_l2_small``, which kill them in less time than their first tests.

The calorimeter queue's change to its resets removed the lines of M57 (the queue reset formed from both resets) and M60 (the mark cleared on a push), which left the table. M58 moved with its line, and M59 keeps its fault on the realigned reset of the mark. M142 to M145 were drawn with ``--since`` from the changed lines of the queue and the input register (unit vt_cdcrst, against ``wrap_cdc_fifo_reset_small``), and M146 and M147 from the changed lines of the bus arbitration and the injection lock (unit vt_cfglock, against ``vt_cfg_small``). All six and the two moved rows were killed at their first run.

A row whose fault cannot show at the ports under the interface specification is proved equivalent from reset with eqy instead of being run against a test. Its test column names the proof (``formal/mutant_M23.eqy``, ``formal/mutant_M129.eqy``), and ``formal/mutant_proof`` runs it on the mutant's copy within the row's time limit. The row counts as proved only when eqy exits 0 with PASS, and a proof that cannot run or gives no answer fails. Each harness resets both copies on the first tick and allows a reset on any later tick, and eqy's sby strategy proves every partition by k-induction (depth 4 for M23 and 5 for M129), so both proofs are unbounded. M23 (``tlast`` set in reset) is compared over both stream registers with ``tdata`` and ``tlast`` read only while ``tvalid`` is high, as AXI4-Stream reads them. M129 (the packetizer's drop flag set in reset) is compared with the target's reply valid low in reset and on the first tick after it, because the target's valid is a register that the same reset clears, and no legal test can offer a reply on that tick. Each proof failed on a copy whose fault does show (``tvalid`` also set in reset, and a drop flag held until the link runs). M30 and M121 are the two waived rows. A proof of M121 needs the rule that every command writes a buffer word before it reads it, which eqy's partitions cannot carry, because the buffer is a RAM with no reset.

The draw skips the code under ```ifndef SYNTHESIS`` and every line of a ``VT_ASSERT`` or ``VT_COVER`` macro, continuation lines included, which hold only assertion and cover logic and never reach a port. Each row is applied to a copy of the RTL under ``build/mutants`` and run against the test named in its row. The copy of a killed or waived row is removed once the row is judged, and the copy of any other row is kept to be looked at, because the copies of all 104 rows took about 24 GB. A build error or a wall-clock time-out is not a kill. Only the model of the row's test is built, with coverage on like the test models. The test runner keeps each unit of ``vt_top`` in a C++ class of its own and sorts the data members and module includes of the generated headers before the C++ build, because Verilator changes their order for faults far from them and every object file includes every header. A mutant's model then shares every object file with the test model except those of its fault's unit, unless the fault changes which signals that unit keeps, and ccache serves the rest. Rows of top-level tests start first.

Coverage
--------

``make test`` builds its Verilator models with line and user coverage and writes each test's data. ``make coverage`` runs the test list again on the same models, which Verilator does not rebuild while no source has changed, merges the runs and reports the lines and branches of every RTL file and the cover points (covergroups of the testbench and ``VT_COVER`` properties of the RTL). With ``COVERAGE_FLAGS=--no-run`` it reports on the data of the last ``make test`` instead, which is how ``.ci/run`` calls it. It still fails when a test of the list left no data. The target is 90% of lines and branches and every cover point.

An exclusion needs an entry in ``dv/coverage_waivers.txt`` with its reason of at least three words, as ``<file>:<line> line|branch|cover <reason>``. A ``line`` or ``branch`` entry removes the line or the branches on that line from the counts, and a ``cover`` entry removes the cover point on that line, which the report then lists apart with its reason. An entry that matches no point fails the run.

The file holds no entry. The queue's drop of a full queue, which the proof ``vt_cdc legal`` shows unreachable at legal clocks and which had the only two entries, is now a plain assignment with no arm of its own.

The carry into the high half of the tick counter (``HighHalfCarry``) is hit only in ``tb_rmap_wrap_*``, from the count that their testbench deposits. It was excluded up to release 1.7, when it needed 2^32 ticks, and the proof in ``make formal`` still covers it from reset.

Run time in CI
--------------

``.ci/run`` must finish well inside CI's two-hour limit on a two-core machine, and should take about half an hour on eight cores. Most of that time goes into compiling the Verilator models. The test runner compiles up to ``JOBS`` models at once and hands out their C++ jobs from one make jobserver with ``JOBS`` slots. It starts the large build's top-level model first, and that model takes the cores that the smaller ones leave. Each model's run-once code (reset values, static set-up and the coverage points) is compiled at ``-O0`` and the rest at ``TEST_OPT``, which is ``-O1``. The coverage stage of ``.ci/run`` reports on the data that the test stage has just written and runs no test again.

``TEST_OPT`` was ``-O2`` up to the first CI runs of release 1.3. GCC then spent most of the large top-level model's build on two generated files, the channel registers of vt_in and the ECC decoders of the image words, and the model (verilation and C++) took 1,641 s on two CPUs with no other build on them. The same model takes 342 s at ``-O1`` and 215 s at ``-O0``. Its tests ran about 15% faster at ``-O1`` than at ``-O2`` and five to six times slower at ``-O0``, where the longest small test (``tb_commits1000_small``) passes the runner's limit of 600 s. The logs and coverage data of the eleven tests compared, five small and six large, were the same at the three settings. These builds were timed by hand with the runner's Verilator options, pinned to two CPUs, and not by a make target.

The runner allows each model an hour to compile and fails a test whose model takes longer.

ccache keeps the objects in ``build/ccache``. A mutant's model is built with the same options as the test models, so only the files that its fault changes are compiled again. Verilator numbers many of its own names across the whole model (delayed assignments, sampled values, the temporaries of its dataflow pass and the coverage counters), so a one-line fault used to shift names in the headers of units far from it, and every object file includes every header. After verilation the runner therefore renames each family of these names in each class from zero, numbers the coverage counters in the order of their points' file, line and kind, gives the debug messages one indent and sorts the data members and includes of each header. A family used from outside its class is left as it is. A mutant's header that only lacks some data members of the test model's header is replaced by that header, whose extra members are never used. With these steps a row whose fault stays inside one unit compiles only that unit's files again. A fault that adds a data member still changes every object file, which M85 does in vt_evt.

The mutant stage reads the test stage's build and run times from ``results.json`` and starts the rows of top-level tests first, longest first, and then the others. Each row's test may run five times as long as it ran in the test stage, and at least 300 s, because a mutant that a watchdog kills late can take much longer than the test on a slow machine (M135 took 346 s on two CPUs). ``.ci/run`` runs lint, elab and the test stage beside the proofs at the lowest priority, so the proofs keep a core of their own, and starts the mutant stage once the proofs are done. The test runner keeps its jobs in its own session so that the priority applies to them.

Verilator's hierarchical build, which would compile each unit apart and so rebuild only the unit of a fault, was tried on the small top-level model and is not used. Verilator refuses a block's library while the file list holds the testbench package, whose classes have delays under ``--timing``. With that worked around by editing its generated files, the generated main crashed while writing coverage because it deletes the blocks first, the checkers bound into vt_evt could not reach into a block, and the one test timed ran 2.3 times as slowly.

The run below is of ``.ci/run`` on a clean clone of commit ``9b42d1e`` with an empty HOME, pinned to two CPUs. For its first hour synthesis, a layout and test runs used the other six CPUs (load average 11 to 25), and for the rest only long runs at the lowest priority. The proofs ran beside lint, elab and the test stage, and ``vt_cdc free`` took 139 s of its 300 s. The commits after it change the testbench only where the layout's netlist run and the other simulator needed it, and the documents. The eight-core figures are those of the run of release 1.7 on commit ``85705b2``, before these changes to the runner.

==================  ======  ====  ======  =======  =======  ========  ========  ================
CPUs                lint    elab  formal  test     mutants  coverage  total     checks
==================  ======  ====  ======  =======  =======  ========  ========  ================
2 (pinned)          38 s    2 s   561 s   3,596 s  2,537 s  15 s      103 min   403 passed
8                   50 s    3 s   593 s   880 s    985 s    15 s      42 min    397 passed
==================  ======  ====  ======  =======  =======  ========  ========  ================

In the two-CPU run the small and large top-level models took 927 s and 1,109 s to compile. The 52 mutant rows of top-level tests took 30 s to 289 s, apart from M85 (454 s), whose fault adds a data member, and the 85 rows of unit testbenches 6 s to 187 s.
