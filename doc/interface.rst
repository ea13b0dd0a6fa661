Vulpecula-TRG interface specification
=====================================

Vulpecula-TRG is the first-level trigger of a pair-conversion gamma-ray telescope. Every tick it samples the discriminator lines of the tracker towers, the anticoincidence shield and the external inputs, conditions each line, forms tracker, shield and calorimeter-sum primitives, folds them into an 8-bit condition word and decides through a menu of 16 engines, with a track-direction filter over the triggering towers, whether to accept. An accept leaves on ``trig_accept_o`` exactly 40 ticks after the tick on which its condition first held. Each accept names the towers to be read on ``tower_read_o`` and produces a three-beat accept message at once and an eight-beat summary record when its readout window closes. Configuration is held in three images (staging, active and last-good), and the active image changes only on a quiet tick, so every event is judged by one image.

This page states everything that can be seen at the ports and registers. The reference model and the tests are written from it.

Builds
------

Both builds come from one RTL tree. The small build is selected by the define ``VT_BUILD_SMALL``, which ``rtl/vt_small.f`` sets. The RAM wrappers ``vt_ram_1rw`` and ``vt_ram_1r1w`` show a read's word from the clock edge that takes the read, return the old word when a 1R1W read meets a write of the same address on one edge, and keep their contents through ``rst_ni``.

========================================  =======  =======
Parameter                                 Large    Small
========================================  =======  =======
Towers                                    16       4
Layer pairs per tower                     12       8
Tracker lines (x and y per pair)          384      64
Shield tiles (low and high threshold)     96       32
External lines                            8        8
Front-end busy lines                      4        4
Discriminator lines in all                584      136
========================================  =======  =======

Ports
-----

=====================  ==================  =========  ==================================================
Port                   Width               Direction  Description
=====================  ==================  =========  ==================================================
``clk_i``              1                   in         480 MHz clock, one tick per cycle
``rst_ni``             1                   in         active-low reset, asserted asynchronously
``trk_i``              towers x pairs x 2  in         tracker fast-OR per plane, asynchronous
``acd_lo_i``           tiles               in         shield low threshold per tile, asynchronous
``acd_hi_i``           tiles               in         shield high threshold per tile, asynchronous
``ext_i``              8                   in         external lines, asynchronous
``pps_i``              1                   in         pulse per second, asynchronous
``fe_busy_i``          4                   in         front-end busy, asynchronous
``trig_accept_o``      1                   out        high for one tick per accept
``tower_read_o``       towers              out        towers to read, high with ``trig_accept_o`` only
``acc_tdata_o``        64                  out        accept-message stream
``acc_tvalid_o``       1                   out
``acc_tready_i``       1                   in
``acc_tlast_o``        1                   out        high on the third beat
``rec_tdata_o``        64                  out        record stream
``rec_tvalid_o``       1                   out
``rec_tready_i``       1                   in
``rec_tlast_o``        1                   out        high on the eighth beat
``paddr_i``            16                  in         APB4 slave, byte address
``psel_i``             1                   in
``penable_i``          1                   in
``pwrite_i``           1                   in
``pwdata_i``           32                  in
``pstrb_i``            4                   in
``pprot_i``            3                   in         ignored
``pready_o``           1                   out
``prdata_o``           32                  out
``pslverr_o``          1                   out
``irq_o``              1                   out        level interrupt
``cal_clk_i``          1                   in         calorimeter sample clock, 10 to 125 MHz, asynchronous to ``clk_i``
``cal_rst_ni``         1                   in         active-low reset of the calorimeter input register, asserted asynchronously
``cal_sum_i``          16                  in         energy sum, unsigned, synchronous to ``cal_clk_i``
``cal_par_i``          1                   in         odd parity over ``cal_sum_i``
``cal_valid_i``        1                   in         a sample on this ``cal_clk_i`` edge
``spw_d_o``            1                   out        SpaceWire transmit data, registered, low in reset
``spw_s_o``            1                   out        SpaceWire transmit strobe, registered, low in reset
``spw_d_i``            1                   in         SpaceWire receive data, asynchronous
``spw_s_i``            1                   in         SpaceWire receive strobe, asynchronous
=====================  ==================  =========  ==================================================

Tracker line ``trk_i[(t * P + p) * 2 + q]`` belongs to tower ``t``, layer pair ``p`` (``P`` pairs per tower) and plane ``q`` (0 for x, 1 for y). External line 0 is CAL_LO, 1 is CAL_HI, 2 is PERIODIC, 3 is SOLICITED and 4 to 7 are spares.

Inside the block every line is a channel. Channel numbers run over the tracker lines first (channel ``c`` is ``trk_i[c]``), then the low-threshold tiles, the high-threshold tiles and the external lines. In the large build the low tiles are channels 384 to 479, the high tiles 480 to 575 and the external lines 576 to 583. In the small build they are 64 to 95, 96 to 127 and 128 to 135. Settings are indexed by channel number.

Clock, reset and tick numbering
-------------------------------

Everything but the calorimeter sample input runs on ``clk_i``, with one reset, ``rst_ni``. It is asserted asynchronously and released through a two-flop synchronizer. While the block is in reset ``pready_o``, ``acc_tvalid_o``, ``rec_tvalid_o``, ``trig_accept_o``, ``tower_read_o`` and ``irq_o`` are low, so no port accepts a transfer. A reset returns every register, counter and all three configuration images to their reset values.

The calorimeter sample input is a second clock domain, on ``cal_clk_i``. It holds only the input register, which both ``cal_rst_ni`` and ``rst_ni`` reset, and the write side of the queue that carries samples into the ``clk_i`` domain, which only ``rst_ni`` resets. Section Calorimeter energy sum gives the capture rule and what a reset of each domain alone does.

A register holds a value "on tick t" during the clock cycle that follows clock edge ``t``. Tick 0 is the first tick on which the block is out of reset: if ``rst_ni`` is high at two consecutive rising edges ``e`` and ``e+1``, tick 0 follows edge ``e+1``. The tick counter reads ``t`` on tick ``t``.

An asynchronous input whose level is present at rising edge ``k`` is said to be captured on tick ``k``. The testbench drives inputs away from the clock edge, so capture is exact.

Channel conditioning
--------------------

Each channel passes a two-flop synchronizer, an alignment delay, a glitch filter, leading-edge detection and an age counter. The mask acts only on the channel's outputs.

Let ``r(k)`` be the sample of the channel captured on tick ``k`` and ``d`` its alignment delay (0 to 15). The delayed sample of aligned tick ``a`` is ``u(a) = r(a - d)``. Times inside the trigger are counted in aligned ticks.

The glitch filter has a length ``F`` of 1 to 3 ticks (a setting of 0 acts as 1). Its level is ``y(a) = u(a) & u(a+1) & u(a+2)``, where the terms ``u(a+1)`` and ``u(a+2)`` are present only when ``F`` is at least 2 and 3. A pulse shorter than ``F`` samples is removed, and a pulse that passes keeps the aligned tick of its first sample whatever ``F`` is.

A leading edge occurs on aligned tick ``a`` when ``y(a) = 1`` and ``y(a-1) = 0``. The age counter is 9 bits wide. It is 0 on the tick of a leading edge, otherwise it adds one per tick and saturates at 511. Its reset value is 511.

======================  =====================================================
Output of channel       Value on aligned tick ``a``
======================  =====================================================
line                    not masked and ``age(a) < S``
leading edge            not masked and a leading edge on ``a``
stale                   line and ``age(a) >= H``
======================  =====================================================

``S`` is the stretch length of the channel's class, read from the active image on every tick, so a running stretch always follows the active setting. It is 9 bits for tracker channels (0 to 511) and 7 bits for shield and external channels (0 to 127). A stretch of 0 keeps the line low. ``H`` is the class's stale threshold. The mask never changes the delay line, the filter or the age.

Tracker coincidence
-------------------

For tower ``t`` and layer pair ``p`` the pair is hit when it is not masked in the tower's layer mask and its x and y lines are both active (or either one, when the tower's OR mode is set). A tower triggers when ``n`` consecutive pairs are hit, where ``n`` is the tower's run length (values below 2 act as 2 and above 4 act as 4). The tower's first pair is the lowest ``p`` that starts such a run, and 0 when the tower does not trigger.

A layer pair is stale when, in some triggering tower, the stale output of its x or y channel is set.

Shield
------

A tile is hit low (or high) when its low-threshold (or high-threshold) line is active. The geometry map holds one shadow mask per tower, with one bit per tile. The shadow of tower ``t`` is set when its mask meets a tile hit low. The multiplicity is the number of tiles hit low. The CNO (heavy-ion) tag is set when the number of tiles hit high is at least the CNO threshold, and a threshold of 0 disables it.

The map is stored with SEC-DED check bits. Every map word is decoded on every tick, single-bit errors are corrected in line, and while any map word has an uncorrectable error, every decision carries the ECC flag, whatever towers trigger.

Calorimeter energy sum
----------------------

The calorimeter's digitizer sends the energy sum of its crystals on its own clock, ``cal_clk_i``. The block turns the sum into two more detector primitives, the sum primitives CAL_LO and CAL_HI, which can stand in for, or be combined with, the calorimeter's discriminator lines on ``ext_i[1:0]`` (see Condition word and requests). With the default image the sum primitives are off and the condition word is that of release 1.3.

Sample input and capture
~~~~~~~~~~~~~~~~~~~~~~~~

``cal_clk_i`` runs at 10 to 125 MHz and is asynchronous to ``clk_i``. On every rising edge of ``cal_clk_i`` at which ``cal_valid_i`` is high the digitizer presents a sample: the sum ``cal_sum_i`` in ADC counts (unsigned) and ``cal_par_i``, set so that the 17 bits of ``cal_sum_i`` and ``cal_par_i`` hold an odd number of ones. A bus stuck at zero therefore shows as a parity error. While ``cal_valid_i`` is low, ``cal_sum_i`` and ``cal_par_i`` are ignored.

The calorimeter side of the block is an input register and the write side of a queue of 4 samples that crosses into the ``clk_i`` domain. A sample presented on ``cal_clk_i`` edge ``e`` is taken by the input register on ``e`` and written into the queue on edge ``e + 1``. Its capture tick ``k`` is the first ``clk_i`` rising edge after edge ``e + 1``, counted as a tick as for every other input. When edge ``e + 1`` falls in the capture window of a ``clk_i`` rising edge, from 350 ps before that edge up to and including the edge itself, the write pointer may reach the first synchronizer flop after that edge, and the capture falls on the next tick instead. The edges are taken as they reach the pins. The window allows for the setup and hold times of the synchronizer flop and for the pointer's crossing delay, which the layout lengthens to make up for the later insertion delay of the ``clk_i`` tree at both the slow and the fast corner. In an RTL simulation only edges that meet exactly fall one tick later. Outside the window ``k`` is exact. The trigger reads at most one sample per tick, and at 125 MHz or below every sample is captured on a tick of its own, at least 3 ticks after the one before.

A ``cal_clk_i`` above 125 MHz is outside the specification. Samples can then be captured on consecutive ticks and later than the rule above, and the queue can fill. A sample presented while the queue is full is dropped, and the next sample written carries a mark, so it counts as a bad sample. No counter crosses between the clocks.

The aligned tick of a sample is ``a = k + d``, where ``d`` (0 to 15) is the sum's alignment delay. On each aligned tick the delayed stream holds the sample whose aligned tick it is, if any. A sample is bad when its parity is even or it carries the mark.

Link, bad samples and the moving sum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every rule below is stated on aligned ticks and works on the delayed stream under the image fields read on the ticks given in Injections into active words.

The link is up on aligned tick ``a`` when a sample has arrived in the delayed stream since reset and the latest one arrived on ``a - g`` with ``g <= W``, where ``W`` (0 to 1,023) is the timeout. Otherwise it is down. The link is down after reset and comes up on the aligned tick of the first sample. A link loss is an aligned tick on which the link is down and was up on the tick before. Every sample counts as an arrival, good or bad, so a bad sample keeps the link up.

While the link is up, the block keeps the last good sample, which is the value of the latest good sample since the link came up, or 0 when there is none. Each sample enters the history as its own value when it is good, and as the last good sample of the tick before when it is bad. So one bad sample neither splits a pulse into two leading edges nor delays its rise. The history holds the last 4 entries and is cleared, like the last good sample, on every aligned tick on which the link is down.

The moving sum ``m(a)`` is the sum of the latest ``K`` entries of the history (``K`` of 1 to 4), saturated at 65,535, on a tick on which the link is up, and 0 on a tick on which it is down. Entries that the history has not yet filled since the link came up count as 0. The sum changes only on the aligned ticks of samples, on link losses and when ``K`` changes.

Sum primitives
~~~~~~~~~~~~~~

Each sum primitive has a threshold (``T_lo`` or ``T_hi``). Its level is set on aligned tick ``a`` when its threshold is not 0 and ``m(a) >= T``, so a threshold of 0 turns the primitive off. A leading edge, an age counter and a stretch follow each level exactly as for a shield channel (see Channel conditioning) with the stretch ``S`` of 0 to 127 ticks, shared by both primitives. The sum primitive is active on ``a`` when ``age(a) < S``. There is no glitch filter and no mask.

A sum primitive whose threshold is 0 never rises, so with source 1 or 3 its CAL bit stays 0 once a stretch that was running when the threshold was set to 0 has ended. The sum primitives reach the condition word on the same tick as the shield's, so a condition that first holds on aligned tick ``a`` through a sum primitive is accepted on ``a + 40``, as every other condition.

Timing against the tracker and the shield
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sum is late against the tracker and the shield. A particle's sum comes out of the digitizer after its own latency and up to one sample period, and its capture takes one more period and up to one tick. At 10 MHz this is more than 48 ticks, and alignment delays of 0 to 15 cannot close the gap. Two rules follow from this.

* A condition that combines a sum primitive with other primitives must form its request on the rise of the sum primitive. Put only the CAL bit in the request mask, and stretch the tracker and shield lines (up to 511 and 127 ticks) over the gap, so that they are still active when the sum rises.
* A request formed on an earlier rise, such as a TKR rise, is judged with the CAL bits of its own tick, before the sum of its particle can be there. A selection on the absence of a sum primitive therefore means nothing at that tick. With TKR and a CAL bit both in the request mask, one particle forms two requests, and the second is lost in the window of the first.

Energy and link state in the record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record of a request on aligned tick ``a`` carries the energy ``E``, the peak moving sum over the aligned ticks ``a`` to ``a + X``, where ``X`` (0 to 63) is the peak span. It is gathered in accept time, over the accept ticks ``A`` to ``A + X``, and it is complete long before the record leaves, because ``L(A)`` is at least 64. It does not depend on either threshold, so the pulse's peak is recorded whichever primitive, if any, formed the request. With ``X = 0`` the energy is ``m(a)``, and a tick of the span on which the link is down adds 0. The message and the record also carry the link state of the request's aligned tick.

Errors, status and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block counts bad samples and link losses in ``CAL_ERRORS``, 16 bits each, saturating at 65,535. A bad sample counts once for each aligned tick on which it is in the delayed stream, so a sample that an injected delay change gives twice counts twice, and a sample dropped at a switch never counts. The event tick of a bad sample or a link loss on aligned tick ``a`` is ``a + 6``. The count shows it from tick ``a + 7``, and it raises the calorimeter interrupt (bit 11) under the rules of Interrupts. ``CAL_STATUS`` holds on tick ``t`` the link state and the moving sum of aligned tick ``t - 10``, and 0 on ticks 0 to 9.

The rate monitor counts the leading edges of both sum primitives (see Rate monitor). A leading edge on aligned tick ``a`` counts in the interval of the first strobe ``s`` with ``s >= a + 10``. The count follows the level, so it counts edges also while the stretch ``S`` is 0.

Switches and resets
~~~~~~~~~~~~~~~~~~~

A switch changes no state of the sum, with one exception. The delay line, the link state and the time since the latest sample, the last good sample, the history, both levels, the age counters and the error counts carry across it, so a running stretch keeps running. When the switch changes ``d``, every sample captured on or before tick ``D - 1`` that has not yet passed its old delay, that is every sample with ``k + d > D - 2`` under the old ``d``, is dropped. Samples captured from tick ``D`` on take the new delay. The aligned ticks between see no sample, so a short timeout can report a link loss. Apart from the delay ``d``, which the restart above covers, every stage that reads a setting of the sum does so on the aligned tick's ``a + 5`` or later, so the first request after a switch compares two condition words computed wholly under the new image, as for the other primitives, and the post-switch block stays 9 ticks.

The input register is reset by either reset, and both sides of the queue by ``rst_ni`` alone, so ``cal_rst_ni`` never reaches a register of the ``clk_i`` domain. Each reset is asserted asynchronously, and a pulse that falls between two edges of a slow or stopped ``cal_clk_i`` still resets the input register. The input register leaves reset on the second ``cal_clk_i`` rising edge at which both ``cal_rst_ni`` and ``rst_ni`` are high. The write side of the queue leaves reset on the second ``cal_clk_i`` rising edge at which ``rst_ni`` is high, and the read side on the second such ``clk_i`` edge. While either reset is asserted no sample is taken, and the first sample taken after both are released is the one presented on the third ``cal_clk_i`` rising edge at which both are high. A sample is in flight from the edge ``e`` that takes it to the end of tick ``k + 1``. A sample in flight when either reset is asserted may be lost. Every other sample that is taken is read exactly once and in order.

=============================  ===========================================================================================
Reset                          Effect
=============================  ===========================================================================================
``cal_rst_ni`` alone           The input register empties, and no sample is taken while it is low. The sample that it held may be lost, and the samples already written into the queue are read as without the reset. The trigger side keeps its state: samples already captured pass the delay line, the link goes down ``W + 1`` ticks after the latest of them and counts a link loss, and the levels then fall, while a running stretch runs to its end. The images, the counts and every other unit are not touched.
``rst_ni`` alone               The whole trigger side, the queue and the input register are reset, as for every other register: the link is down, the history, levels and counts are 0 and the ages 511. No sample is taken until the input register leaves reset.
=============================  ===========================================================================================

Condition word and requests
---------------------------

The condition word of aligned tick ``a`` has these bits.

===  ==========  ===========================================================
Bit  Name        Set when
===  ==========  ===========================================================
0    TKR         some tower triggers
1    ROI         some triggering tower's shadow is set
2    CAL_LO      external line 0 or the low sum primitive is active, as its source selects
3    CAL_HI      external line 1 or the high sum primitive is active, as its source selects
4    CNO         the CNO tag is set
5    PERIODIC    external line 2 is active
6    SOLICITED   external line 3 is active
7    EXTERNAL    an external line 4 to 7 whose spare enable is set is active
===  ==========  ===========================================================

The menu word gives each of CAL_LO and CAL_HI a source. With source 0 (the default) the bit is the external line, conditioned like every channel, with 1 the sum primitive, with 2 the OR of the two and with 3 their AND.

A trigger request is formed on aligned tick ``a`` when a bit of the request mask rises, that is when it is 1 in the word of ``a`` and 0 in the word of ``a - 1``. When TKR is in the request mask, the rise of any single tower also counts, even while another tower already triggers. The word of tick ``a`` is the one that is judged. There is no collection window, so primitives that must be seen together are brought into coincidence with the alignment delays and stretches.

The request tick of aligned tick ``a`` is ``T = a + 12``, and the accept tick is ``A = a + 40``. This holds in both builds and for every legal setting.

Engines
-------

The condition word indexes a table of 256 entries, each a set of 16 engines. The selected engine is the lowest-numbered engine in the set whose inhibit bit is clear. An empty result rejects the request.

Each engine has a 16-bit prescale value ``N``, a 4-bit readout mode and an inhibit bit. Its prescaler counts every selection of the engine, whether or not the accept stage is live, and passes every ``(N + 1)``-th selection. The count is 0 after reset and after every switch, so with ``N = 2`` the third, sixth and ninth selections after a switch pass.

A decision that reads a table word with an uncorrectable error carries the ECC flag, and uses the data bits as stored.

Track-direction filter
----------------------

The filter looks at the first pairs of every tower that triggers shortly after a request and gives the request one of four filter classes. An engine can then remove, or only sample, the requests of chosen classes. With the default image nothing is removed.

The towers sit on a square grid of ``G`` columns, 4 in the large build and 2 in the small one. Tower ``t`` is in column ``t mod G`` and row ``t div G``.

The tower set of a request on aligned tick ``a`` is every tower that triggers on some aligned tick from ``a`` to ``a + C``, where ``C`` is the settle span (0 to 15). The first pair of a tower in the set is the first pair that it reports on the first of those ticks on which it triggers. With ``C = 0`` the set is the tower vector of tick ``a``. A later tower that rises inside the span forms a request of its own, whose set starts on its own aligned tick and holds the first tower as long as that tower still triggers.

Every two towers ``i`` and ``j`` of the set form a pair. Let ``dc`` and ``dr`` be the differences of their columns and rows, ``far = max(dc, dr)`` and ``near = min(dc, dr)``. The pair's distance class is ``k = far (far + 1) / 2 - 1 + near``, which runs from 0 to 8 in the large build and from 0 to 1 in the small one. Let ``dl`` be the absolute difference of the two first pairs. The pair is aligned when ``min(k) <= dl <= max(k)``, with both limits taken from image word ``0x006 + k``. Limits with ``min(k) > max(k)`` make every pair of that distance crossed.

=====  ============  ===============================================
Class  Name          Tower set
=====  ============  ===============================================
0      no track      empty
1      single tower  one tower
2      aligned       two or more towers, every pair aligned
3      crossed       two or more towers, some pair not aligned
=====  ============  ===============================================

Each engine has a 4-bit filter mask. A request that its engine's prescaler passes is a filter hit when bit ``c`` of the mask is set, where ``c`` is the request's filter class. The sample count is 0 after reset and after every switch, and it counts hits in request order, whatever the class of their accept ticks. A hit on which the sample value ``M`` is not 0 and the count is ``M - 1`` is sampled: it stays a passing request, carries the sample flag, and the count returns to 0. Every other hit is removed, and the count adds one (it stays 0 when ``M`` is 0). So ``M = 0`` removes every hit, ``M = 1`` samples every hit, and ``M = 3`` samples the third, sixth and ninth hits after a switch.

A removed request is not a passing request. It is never accepted and never counted as lost, and it changes the class of no tick. It still counts as a pile-up request for other accepts, and it is counted in the ``filtered`` counter on its accept tick, whatever the class of that tick. The rate monitor counts its selection as for any other request.

The filter class is given for every request in its record. The tower set of a formed request is always judged under one image, because no switch comes within 28 ticks of a formed request and the set ends by aligned tick ``a + 15``.

Partial readout
---------------

Each accept tells the front ends which towers to read, and its readout window grows with the number of towers read. With the default image every enabled tower is read and the window length is that of the readout word, as in release 1.1.

The towers read by an accept are chosen by the readout scope of the request's engine and then masked with the tower enable word (image word ``0x005``), so a tower that is disabled when the request reads its enables is never read.

=====  ======================  ===========================================================
Scope  Name                    Towers read before the enable mask
=====  ======================  ===========================================================
0      enabled                 every tower
1      tower set               the request's tower set
2      set and neighbours      the tower set and every tower next to one of its towers
3      none                    no tower
=====  ======================  ===========================================================

The tower set is the one that the track-direction filter judges: every tower that triggers on some aligned tick from ``a`` to ``a + C``. Two towers are next to each other when their columns and their rows each differ by at most one, so a tower in the middle of the grid has eight neighbours, one on an edge five and one in a corner three. An empty set reads no tower under scopes 1 and 2, and a request may read no tower at all.

``tower_read_o`` carries bit ``t`` for tower ``t``, and in the message and the record the bits of towers that the build does not have are zero. The port is high on the accept tick ``A`` with the towers read by that accept, and zero on every other tick, so a request that is lost or removed reads nothing.

Let ``n`` be the number of towers read and ``Lt`` the per-tower increment of the readout word. The window length of the accept is

``L(A) = min(65535, max(L, 64) + n * Lt)``

and every rule that uses a window length uses ``L(A)``: the Window class, the quiet test, the pile-up fields, the late tiles and the record's timing. With ``Lt = 0`` it is the release 1.1 window. The scope, the enables, ``L`` and ``Lt`` are taken from the image in use when the request is judged, which no switch can change while a request is in flight. An injection into the active image can, and the section Injections into active words gives the tick on which each of them is read.

Accept stage and dead time
--------------------------

Every tick is put into exactly one of five classes, in this priority order.

=========  ==================================================================================
Class      The tick ``t`` is in it when
=========  ==================================================================================
Window     some earlier accept ``A'`` has ``A' < t <= A' + L(A') - 1``
Busy       an enabled front-end busy line is high on ``t``
Fifo       either output queue has no room on ``t`` (see below)
Config     request formation was blocked or held on request tick ``t - 28``
Live       none of the above
=========  ==================================================================================

A request that is formed, selects an engine, passes its prescaler and is not removed by the filter is a passing request. It is accepted when its accept tick is Live, and ``trig_accept_o`` is high on that tick only. A passing request on a Window, Busy or Fifo tick is lost and counted by that cause. Requests are never formed on Config ticks.

A busy level captured on tick ``k`` is the busy level of tick ``k + 3``. Each of the four busy lines has an enable bit in the image. The class of tick ``t`` is taken from the image in use on tick ``t``.

A tick ``t`` is a Fifo tick when the number of accepts before ``t``, less the number of messages released on ticks up to ``t - 2``, is at least 8 (see SpaceWire port for the release rule), or when the number of accepts before ``t``, less the number of last-beat handshakes (``tvalid``, ``tready`` and ``tlast`` high) on the record stream on ticks up to ``t - 2``, is at least 4. Room is reserved at the accept, so nothing is ever dropped.

The readout window of an accept on tick ``A`` covers ticks ``A`` to ``A + L(A) - 1``, both ends inclusive, where ``L(A)`` is the accept's window length of 64 to 65,535 ticks (see Partial readout). No accept can fall inside it, so a request whose accept tick is ``A + L(A) - 1`` is lost and one whose accept tick is ``A + L(A)`` can be accepted.

Nine 32-bit counters run all the time and saturate: live, the four dead classes, the lost requests by window, busy and fifo, and the requests removed by the filter (``filtered``). On every snapshot strobe they are captured together with the strobe's tick count and restart, so the capture on strobe tick ``s`` covers the ticks after the previous strobe up to and including ``s`` (the first interval starts on tick 0). In every interval live plus the four dead counts equals the ticks elapsed, exactly. Two captures are kept: the last interval and the one before it, so that two strobes close together never lose a full interval.

Pile-up
-------

Pile-up is judged in accept time. A pile-up request belongs to accept time ``t`` when a request was formed, or would have been formed but for a configuration hold, on request tick ``t - 28``. The accepted request itself belongs to ``A``. A request removed by the filter is a pile-up request like any other. Rises during the post-switch block form nothing and never count.

==============  ===========================================================================
Field           Value for an accept on tick ``A`` with window length ``L = L(A)``
==============  ===========================================================================
pre flag        some pile-up request in ``A - P`` to ``A - 1`` (``P`` of 0 to 1,023, 0 means none)
in flag         some pile-up request in ``A + 1`` to ``A + L - 1``
in count        the number of those
late tiles      tiles with a low-threshold leading edge whose accept time ``a + 40`` is in ``A + 1`` to ``A + L - 1``
stale layers    the stale layer pairs of the request's aligned tick
==============  ===========================================================================

Because a hold still forms pile-up requests, a commit that waits behind a long window never hides a second particle from the record.

Accept messages and records
---------------------------

Each accept has a 32-bit sequence number. It is 0 for the first accept after reset and adds one per accept. The accept message and the record of one accept carry the same number, and both streams deliver them in sequence order, one message and one record per accept. The epoch, time, engine and context are latched at the accept.

The accept message has three beats, with ``tlast`` on beat 2. Its first beat is presented no later than tick ``A + 4`` when nothing is ahead of it.

====  =========  ==============================================
Beat  Bits       Field
====  =========  ==============================================
0     31:0       sequence number
0     47:32      configuration epoch
0     51:48      engine
0     55:52      readout mode
0     63:56      condition word
1     63:0       tick count of ``A``
2     15:0       towers read, bit ``t`` for tower ``t``
2     31:16      window length ``L(A)``
2     33:32      filter class
2     34         sample flag
2     35         calorimeter link down on the request's aligned tick
====  =========  ==============================================

The record has eight beats, with ``tlast`` on beat 7. It is written when the window closes, and its first beat is presented from tick ``A + L(A)`` at the earliest and no later than ``A + L(A) + 4`` when nothing is ahead of it. Fields of towers, pairs and tiles that the build does not have are zero, as are all bits not listed.

====  =========  ==============================================
Beat  Bits       Field
====  =========  ==============================================
0     63:0       tick count of ``A``
1     63:0       as beat 0 of the accept message
2     15:0       tower vector, bit ``t`` for tower ``t``
2     22:16      multiplicity
2     24         CNO tag
2     25         ECC flag
2     26         pile-up pre flag
2     27         pile-up in flag
2     43:32      stale layer pairs
2     63:48      pile-up in count
3     63:0       first pair of tower ``t`` in bits ``4t+3:4t``
4     63:0       prompt tiles hit low, tiles 0 to 63
5     31:0       prompt tiles hit low, tiles 64 to 95
5     63:32      late tiles 0 to 31
6     63:0       late tiles 32 to 95
7     35:0       as beat 2 of the accept message
7     51:36      energy ``E``
====  =========  ==============================================

The prompt tiles, tower vector, first pairs, multiplicity, CNO tag and stale layers are those of the request's aligned tick. The ECC flag is set when the decision read an uncorrectable map or table word. The filter class is the request's own, and the sample flag is set when the filter sampled the request. The energy is the peak moving sum of Calorimeter energy sum.

Both streams follow AXI4-Stream. ``tvalid`` is low in reset, and ``tdata`` and ``tlast`` stay stable while ``tvalid`` is high and ``tready`` low.

SpaceWire port
--------------

The accept messages can also leave on a SpaceWire link. The port implements the character, exchange and packet levels of ECSS-E-ST-50-12C, SpaceWire - Links, nodes, routers and networks (clauses 7 and 8 for characters and the exchange level, clause 9 for packets). It runs on ``clk_i`` and is reset by ``rst_ni``. The drivers and receivers of the link are outside the block.

Each message is routed to the AXI4-Stream port, to the link, or to both, by a route latched at its accept from ``SPW_CTRL``: bit 0 the stream port, bit 1 the link, and a route of 0 acting as 1. The reset value sends every message to the stream port alone, and with that route every decision, message, record and counter is that of release 1.4.

Characters and bit rates
~~~~~~~~~~~~~~~~~~~~~~~~

Characters are sent with the first bit on the left and data bits least significant first.

=========  =================================  ==============================================
Character  Bits in the order sent             Meaning
=========  =================================  ==============================================
data       ``P 0 d0 d1 d2 d3 d4 d5 d6 d7``    one byte of a packet
FCT        ``P 1 0 0``                        flow control token, eight characters of credit
EOP        ``P 1 0 1``                        end of packet
EEP        ``P 1 1 0``                        error end of packet, never sent
ESC        ``P 1 1 1``                        escape
NULL       ESC then FCT                       keeps the link alive, carries no credit
time code  ESC then a data character          sent and received, see Time codes
=========  =================================  ==============================================

The parity bit ``P`` makes the data or control bits of the character before it, ``P`` and the flag that follows an odd number of ones. After the transmitter is reset the bits before its first character count as zeros, so a NULL that follows a reset, an FCT or another NULL is sent as ``0 1 1 1 0 1 0 0``. Data and strobe follow the standard: ``spw_d_o`` carries each bit, and ``spw_s_o`` changes on every bit on which ``spw_d_o`` does not. Both outputs are registered and low while the transmitter is reset.

Each transmitted bit lasts ``P`` ticks. ``P`` is 48 ticks (10 Mb/s) for every bit that starts while the link is in any state but Run, and ``P_run`` (``SPW_RATE``) for every bit that starts in Run. ``P_run`` runs from 2 (240 Mb/s) to 240 (2 Mb/s), and values above 240 act as 240 and values below 2 as 2. Every start after a reset or an error therefore runs at 10 Mb/s. The port can reach Run, and change to ``P_run``, up to a character before the peer does.

Both inputs pass a two-flop synchronizer. The receiver takes one bit on every tick on which the synchronized pair (``spw_d_i``, ``spw_s_i``) differs from its value on the tick before, and the bit is the synchronized ``spw_d_i``. It decodes bit periods of 4 ticks (8.3 ns, 120 Mb/s) and longer, with up to 1 tick (2.1 ns) of skew between data and strobe at the pins. Faster input is not decoded reliably and ends in a parity, escape or disconnect error.

Link states
~~~~~~~~~~~

The link state machine is that of the standard's exchange level. Times are counted in ticks.

============  ====  =====================================================  =====================================================
State         Code  Transmitter and receiver                               Leaves for
============  ====  =====================================================  =====================================================
ErrorReset    0     both reset                                             ErrorWait after 3,072 ticks (6.4 us)
ErrorWait     1     transmitter reset, receiver enabled                    Ready after 6,144 ticks (12.8 us)
Ready         2     transmitter reset, receiver enabled                    Started when the link enable is set
Started       3     sends NULLs                                            Connecting on a received NULL, once the last bit of its first NULL has started
Connecting    4     sends FCTs and NULLs                                   Run on a received FCT
Run           5     sends FCTs, data characters, EOPs and NULLs            ErrorReset on an error or when the link enable is cleared
============  ====  =====================================================  =====================================================

From ErrorWait, Ready, Started and Connecting the link goes to ErrorReset on any error below, and from Started and Connecting also after 6,144 ticks without reaching the next state (a start timeout) and when the link enable is cleared. The link starts when ``SPW_CTRL`` enables it, and any error takes it to ErrorReset, from which it restarts on its own while it stays enabled. Because the transmitter is reset in ErrorReset, a peer sees every error of this end as a disconnection, or as a parity or escape error when the fall of the pins cuts a character.

The timers keep the two ends apart after an error. ErrorReset (6.4 us) outlasts the peer's disconnect timeout (850 ns in the standard), so the peer has fallen silent and its characters in flight are lost before this end listens again, and ErrorWait (12.8 us) outlasts several NULLs, so a peer that is sending is heard before Ready. A stale FCT from before an error can therefore never start the next Run.

==========================  ===================================================================================================
Error                       Detected when
==========================  ===================================================================================================
disconnect                  no change on either synchronized input for 408 ticks (850 ns), counted from the first bit received since ErrorReset
parity                      a character fails the parity rule
escape                      ESC is followed by ESC, EOP or EEP
credit                      in Run, an FCT that would take the transmit credit above 56, or a data character, EOP or EEP received when the receive credit is 0
character sequence          an FCT received in ErrorWait, Ready or Started, a data character, EOP or EEP before Run, or a time code before Run
==========================  ===================================================================================================

The receiver looks for the first NULL after it is enabled and decodes characters from there. Parity, escape, credit and character sequence errors are detected only after that NULL. A parity error is found on the flag of the character that carries the bad parity bit, so the character before it has already been taken. Every timed state is left on its last tick, and Started and Connecting each have a timer of their own. When causes meet on one tick, an error wins over a cleared enable, which wins over the next state, which wins over a start timeout. Of errors on one tick, one is counted, the first in the order of the table, and a start timeout that meets an error or a cleared enable is not counted.

The transmit credit counts the characters that the peer has room for. Each FCT received in Connecting or Run adds 8, up to 56, and each data character or EOP sent takes one. An FCT is a credit error when the credit before that tick's character is above 48. The transmitter sends a data character or EOP only with credit, and it reads and lowers the credit on the same tick, so no character can leave on a credit that was already used. The receive credit counts the characters that this end has granted: each FCT sent adds 8 and each data character, EOP or EEP received takes one. The port sends an FCT in Connecting and Run only while the receive credit is 48 or less and the receive queue (see RMAP target) has room for that credit, eight more characters and one EEP, that is while ``L + C <= 55``, where ``L`` is the number of characters in the queue and ``C`` the receive credit. The first condition keeps the peer's credit at or below 56, and the second keeps room for every character granted and for the EEP that ends a cut packet. A received character leaves ``C`` and enters ``L`` on the tick the link takes it, so no character is ever counted in neither. Because characters enter the queue only in Run, and the target empties it within a few hundred ticks once the link has left Run (a reply is then dropped), the queue is empty long before the 9,216 ticks of ErrorReset and ErrorWait have passed, so every start finds room for its first FCT and sends it before any N-character. Among the characters it may send, the transmitter picks an FCT first, then a character of a packet, then a NULL.

Every data character, EOP and EEP received in Run that raises no credit error goes into the receive queue of the RMAP target, which reads each packet and discards those that are not its commands. The port counts the packets ended by EOP or EEP in Run, but not an EOP or EEP that raises a credit error. Time codes are described in Time codes below.

Packets
~~~~~~~

Each message becomes one packet: the address byte of ``SPW_CTRL`` when its enable bit is set, the message protocol identifier of ``SPW_CTRL`` when its enable bit is set, the message's 24 bytes (beat 0 first, each beat least significant byte first), and EOP. Packets are sent only in Run, and the address byte, the identifier and their enables are read when a packet starts. The identifier is off after reset, so the packets are those of release 1.5 until you enable it. Enable it, with the address byte, whenever RMAP replies and messages reach one node, because the node tells them apart by the byte after the address (ECSS-E-ST-50-51C, SpaceWire protocol identification), and a message whose first byte happens to be 0x01 would otherwise look like an RMAP packet. ``SPW_CTRL`` accepts identifiers from 0xF0 to 0xFE, the range that the standard leaves to the user, and refuses a write that enables any other value. When the link leaves Run during a packet, the rest of the packet is not sent, and the peer ends it with EEP as the standard requires.

A packet whose EOP has left can still be lost, because the peer does not acknowledge it and falls silent when it finds an error, which this end sees only through its disconnect timeout. The link therefore finishes a message only after a guard time ``G`` of 3,456 ticks (7.2 us): on tick ``e + G``, where ``e`` is the first tick on which ``spw_d_o`` and ``spw_s_o`` carry the last bit of its EOP, provided that the link stays in Run and enabled from ``e`` to ``e + G``. An EOP whose last bit first shows on the tick the link leaves Run gets no guard, so its message is sent again. ``G`` covers, after the EOP, the two bits of this end that carry the EOP's parity (480 ticks at 2 Mb/s), the reaction of a peer within one of its characters at 2 Mb/s, the lowest rate that the port supports (2,400 ticks), and the disconnect timeout of this end with its synchronizer and decoder (408 ticks and under 20), rounded up.

The link moves on to the next message when the transmitter takes the EOP, before the message is finished, so the next packet can follow at once. A peer can also lose an EOP whose following character, which carries its parity, is damaged or never arrives, and it then ends the packet with EEP. ``G`` covers that case too.

When the link leaves Run, every message routed to it that it has not finished is sent again, whole and in order, starting from the oldest, once the link is next in Run. Delivery over the link is therefore at least once: every message arrives whole, in sequence order apart from the repeats that follow an error, and you drop a sequence number that you already have. ``SPW_RESENT`` counts the packets started for a message that had started a packet before, where a packet starts when the transmitter takes its first character. A router beyond the link can still cut or lose a packet after this end has finished it, and the port cannot recover such a packet.

While the link enable is clear, the link counts as having finished every message routed to it. On every tick the oldest message that waits for the link is abandoned and counted in ``SPW_RESENT[31:16]``, so a missing peer or a dead cable never holds the queue once you clear the enable. Clearing the enable during a packet takes the link to ErrorReset, and the peer ends the packet with EEP.

Release and the Fifo test
~~~~~~~~~~~~~~~~~~~~~~~~~

The message queue keeps 8 messages. Each port reads the queue in order with its own pointer and passes over a message not routed to it in one tick. The stream port finishes a message on the tick its last beat is taken, and the link as described above. A message is released when every port it is routed to has finished it. Messages are released in sequence order, at most one per tick: the oldest message is released on the first tick on which it is the oldest and both its ports have finished it, on that tick or before.

The Fifo test of the message stream counts the accepts before tick ``t`` less the messages released on ticks up to ``t - 2``, and ``EVT_LEVEL[3:0]`` shows that count. With the route at 1 a message is released on the tick its last beat is taken, as in release 1.4. With the link in the route a slow link throttles accepts through Fifo ticks and never drops a message.

Reset and link enable
~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` resets the port with the rest of the block. ``spw_d_o`` and ``spw_s_o`` go low at once, so a packet in progress is cut and the peer ends it with EEP. The messages in the queue are lost with every other register. After reset the link is in ErrorReset with the link enable clear, and it waits in Ready until you set it.

Interrupt and counters
~~~~~~~~~~~~~~~~~~~~~~

The SpaceWire interrupt (bit 12) is set when the link leaves Run, when a start attempt times out in Started or Connecting, when a message is abandoned, and when the transmit credit has been 0 in Run for ``SPW_CREDIT_TO`` ticks in a row while a packet waits to be sent, once for each such stretch (0 turns this check off). It is set within 4 ticks of the event. Every count of the port is 16 bits wide, saturates and shows its event within 4 ticks.

Time codes
~~~~~~~~~~

Time codes spread one time base over a SpaceWire network (ECSS-E-ST-50-12C, clause 7 for the time-code as a control code and clause 8 for the time-code interface of the exchange level). A time code is an ESC followed by one data character whose bits 5:0 hold a time value and bits 7:6 two control flags. Only flags 00 make a time code. The other flag values are reserved (later revisions of the standard use them for broadcast codes), so a code with reserved flags is counted and changes nothing else. The port receives time codes in Run and, as the link's time master, sends them. Time codes take no credit and change no packet, and a time code between two characters of a packet, sent or received, leaves the packet as it is.

Receiving
^^^^^^^^^

The port keeps a 6-bit receive counter, cleared by ``rst_ni`` and by nothing else. A code received in any state but Run is the character sequence error of the table of errors. A code received in Run is taken only once the parity bit of the character after it has been checked, because that bit is the only one that covers the code's data bits. Let ``k`` be the tick on which the first synchronizer flop first holds the level that carries the last bit of the code's data character, and ``f`` the tick on which it first holds the flag of the next character, two bit periods later. The code is taken on tick ``m = f + 3`` when that flag shows no parity error and the link is in Run on every tick from ``k + 2`` to ``m``. Run cannot be entered or re-entered on ``k + 1`` or ``k + 2``, because it is entered only on an FCT that arrives before the code's ESC and a link that leaves Run stays in ErrorReset for 3,072 ticks, so the rule is the same as Run on every tick from ``k`` to ``m``. Otherwise the code changes nothing, and a parity error takes the link to ErrorReset as for any character.

===========================  =============================================================================================
Code taken on ``m``          Effect from tick ``m``
===========================  =============================================================================================
flags 00, value ``c + 1``    valid: a tick. The counter takes the value, and the capture holds the code and the tick count of tick ``k + 2``. Counted as a valid tick.
flags 00, any other value    out of step: the counter takes the value, and nothing else changes. Counted as out of step.
flags 01, 10 or 11           reserved: counted and shown in ``SPW_TC_RX[15:8]``. The counter, the capture and the interrupt do not change.
===========================  =============================================================================================

Here ``c`` is the counter before ``m`` and ``c + 1`` is taken modulo 64. ``SPW_TC_RX[5:0]`` shows the counter and ``SPW_TC_RX[15:8]`` the last code taken, whatever its flags. The capture is read like ``TIME_LO``: a read of ``SPW_TC_TIME_LO`` returns bits 31:0 of the capture and latches bits 63:32 into ``SPW_TC_TIME_HI`` and the code into ``SPW_TC_CODE``, so a tick that arrives between the reads never tears the pair. Because the pins are asynchronous, ``k`` has the uncertainty of one tick that every asynchronous input has. Every tick sets the time-code interrupt (bit 13) with its event on ``m``.

Sending
^^^^^^^

With ``SPW_TC_CTRL[0]`` set the port is the time master. On every snapshot strobe ``s`` (see Time and snapshots) the 6-bit transmit counter steps by one, shows the new value in ``SPW_TC_TX`` from tick ``s + 1``, and a time code with that value and flags 00 waits from tick ``s + 1``. A PPS strobe is late when the strobe before it came from the flywheel, on tick ``s'``, and ``2 (s - s') < W``, where ``W`` is ``FLY_PERIOD`` as it reads on tick ``s - 1``. A late strobe is the second that the flywheel has already marked, arriving late, so it neither steps the counter nor queues a code. While ``SPW_TC_CTRL[0]`` is clear the counter does not step and no code is queued, and a code that already waits is still sent. You can write ``SPW_TC_TX`` at any time, and the next step starts from the value written. A write whose access tick is a strobe tick wins over that step, and the code queued by the strobe keeps the stepped value.

The transmitter sends a time code as one unit of 14 bits: the ESC and the data character back to back, with the parity chained as for any two characters. Its NULL is one unit of 8 bits as well, so nothing ever stands between the ESC and the FCT of a NULL, or between the ESC and the data character of a time code. When the unit on the wire ends, the transmitter starts a waiting time code ahead of an FCT, an N-character and a NULL, provided that:

* the link is in Run,
* this end has started an FCT since it last entered Connecting, because the peer may still be in Connecting, where a time code is an error, and
* the last unit started was not a time code, so at least one other character (NULL, FCT or N-character) leaves between two time codes.

A waiting code is dropped on every tick on which the link is not in Run, and a strobe on a tick on which a code still waits steps the counter and replaces that code. Both count as lost in ``SPW_TC_COUNT2``. A code counts as sent when its first bit starts.

The longest wait of a code follows from the units that can stand before it. In Run, after the first FCT, a time code that has just started (14 bits) and one other character after it (at most the 10 bits of a data character) can stand before it. Just after Run is entered, the rest of a bit of 48 ticks that started before Run, the rest of a NULL (7 bits) and the first FCT (4 bits) can stand before it. With ``P_run`` unchanged during the wait, the first bit of the code's ESC therefore shows on the pins no later than tick ``s + 3 + max(24 P_run, 48 + 11 P_run)``. At ``P_run`` = 2 that is 73 ticks after the strobe, and at 240 it is 5,763 ticks.

Time codes do not move the guard time, which starts at each EOP as described in Packets.

Counts and reset
^^^^^^^^^^^^^^^^

Each count of time codes is 16 bits wide, saturates and shows its event within 4 ticks, as every other count of the port. ``rst_ni`` clears both counters, the capture, the counts and any waiting code. A link error clears neither counter.

RMAP target
-----------

The port is a target of the Remote Memory Access Protocol (ECSS-E-ST-50-52C, SpaceWire - Remote memory access protocol), so an instrument computer on the far end of the link can read and write the register space exactly as over APB. The target decodes one command at a time, executes it as word accesses of the register block, and sends its reply on the link. It runs on ``clk_i`` and is reset by ``rst_ni``, which clears the receive queue, the command in progress, the buffer and the counts.

Receive queue
~~~~~~~~~~~~~

The port writes every data character, EOP and EEP that it receives in Run, and that raises no credit error, into a queue of 64 characters. A character whose last bit the first synchronizer flop first holds on tick ``k`` is taken by the link, and written into the queue, on tick ``k + 2``, and the target can read it from tick ``k + 3``. When the link leaves Run after it has queued a character of a packet and before that packet's EOP or EEP, it writes an EEP into the queue on the tick it leaves Run, as the standard asks of a receiver. The FCT rule of SpaceWire port keeps room for every character granted and for that EEP, so the queue never overflows and never drops a character.

The target reads at most one character a tick, on every tick on which the queue holds one and the target is reading, which it is except while a word access waits or runs, while a verified write or a read executes, and from the moment a reply is ready until it counts as sent or is dropped. A peer that sends commands faster than they are answered is therefore held back by credit. A queue that stays full holds the peer's credit at zero, which the peer sees as its own credit timeout. The longest time the target can hold the queue full is given below.

Packets and commands
~~~~~~~~~~~~~~~~~~~~

The target reads every packet to its EOP or EEP. A packet is a command of this target when its first byte is the logical address of ``RMAP_CTRL`` and its second byte is 0x01, the RMAP protocol identifier, and the target is enabled in ``RMAP_CTRL`` when the first byte is read. Every other packet, including an empty one and one that ends before its second byte, is discarded and counted in ``RMAP_COUNT1[31:16]``. ``RMAP_CTRL`` is read when the first byte of a packet is read, so a write to it applies from the next packet, and the command that writes it is still judged and answered under the old settings.

A command is laid out as the standard has it: target logical address, protocol identifier, instruction, key, reply address (0, 4, 8 or 12 bytes, set by instruction bits 1:0), initiator logical address, transaction identifier (two bytes, most significant first), extended address, address (four bytes, most significant first), data length (three bytes, most significant first) and header CRC. A write command goes on with its data and a data CRC, and every command ends with EOP. Instruction bits 7:6 hold the packet type (01 for a command), and bits 5:2 the command code: write (bit 5), verify before write (bit 4), reply (bit 3) and increment address (bit 2).

The target implements these commands:

=============  ===================================================================
Command code   Command
=============  ===================================================================
0010, 0011     read, single address or incrementing
1000 to 1011   write without verify, with or without reply, single or incrementing
1100 to 1111   write with verify, with or without reply, single or incrementing
0111           read-modify-write, answered with status 10
=============  ===================================================================

The header CRC and the data CRC are the CRC-8 of the standard (generator ``x^8 + x^2 + x + 1``, register 0 at the start, each byte entering least significant bit first), over every header byte from the target logical address to the data length, and over the data bytes. Every word is one access of the register block at its address, with all four byte strobes, exactly as an APB access of the same word, side effects included. Data bytes are taken most significant byte first, as the standard orders memory, so the first byte of a word is its bits 31:24. An incrementing command steps the address by 4 from word to word, and a single-address command repeats its address.

A command must name extended address 0, an address that is a multiple of 4, a data length that is a multiple of 4 from 4 to 256, and, for an incrementing command, a last word at or below 0x7FFC. A single-address command needs its address at or below 0x7FFC.

Execution
~~~~~~~~~

The target judges the header on the tick it reads the header CRC byte. Once the header CRC has passed, the command runs as follows.

* A write without verify issues each word's access on the tick after it reads the word's last data byte, and reads on from the tick after that access is answered. It then reads the data CRC byte and the EOP.
* A write with verify reads its data into the buffer, then the data CRC byte and the EOP, and writes the words only when all three are good. Its first access starts on the tick after the EOP is read.
* A read reads the EOP that must follow the header CRC byte, reads every word into the buffer starting on the tick after that EOP, and then builds its reply, so the status in the reply is final.

An access that the target issues on tick ``a`` is its setup tick. When the register block is free and the APB does not start an access on that tick, the access tick is ``a + 1``, exactly as for an APB access whose setup phase is on tick ``a``: a local read returns the value of tick ``a``, a local write takes effect on tick ``a + 2``, and a window access takes the wait states of the same APB access. The next access of a verified write or a read starts on the tick after the previous one is answered. Because the target reads nothing while an access waits, a write without verify takes at least 6 ticks a word, and the link, at 10 bits a character, brings a word in 80 ticks at its fastest rate.

Errors and status
~~~~~~~~~~~~~~~~~

A packet whose header CRC fails, or that ends with EOP or EEP after its second byte and before its header CRC byte, is discarded without a reply, because its reply address and transaction identifier cannot be trusted. It is counted in ``RMAP_COUNT1[15:0]`` alone and sets the RMAP interrupt. Once the header CRC has passed, every command ends with a status, counted as done (status 0) or as an error, and answered when its reply bit is set. After an error the target reads and discards the rest of the packet up to its EOP or EEP, and the reply follows that end. The statuses are those of the standard. The first error found decides, and of the errors found on the header CRC byte, status 2 comes before 3 and 3 before 10.

======  ==========================================  ===================================================  =====================================================
Status  Error                                       Found                                                Written by then
======  ==========================================  ===================================================  =====================================================
0       none                                        at the end of the command                            every word
2       packet type other than command, or a        on the header CRC byte                               nothing
        command code not in the table above
3       key other than ``RMAP_CTRL``'s              on the header CRC byte                               nothing
10      read-modify-write, extended address,        on the header CRC byte                               nothing
        alignment, address range or data length
10      a word access that the register block       on that access's answer                              the words before it
        refuses (an APB access would get
        ``pslverr_o``)
4       data CRC                                    on the data CRC byte                                 nothing with verify, the words before it without
5       early EOP: a write's EOP before its data    on that EOP                                          nothing with verify, the words complete before it
        CRC byte                                                                                         without
6       too much data: a data character where an    on that character                                    nothing with verify and for a read, every word
        EOP must come (after a write's data CRC                                                          without verify
        byte or a read's header CRC byte)
7       EEP after the header CRC                    on that EEP                                          nothing with verify, the words complete before it
                                                                                                         without
======  ==========================================  ===================================================  =====================================================

A refused word stops the command at that word, so the words before it are done and no later word is accessed. The refusals are those of an APB access: an unmapped address, a write to a read-only register or to the active or last-good window, a write to a staging hole, a staging write while staging is locked, and a refused ``INJ_CTRL`` start.

Replies
~~~~~~~

A reply starts with the command's reply address, with its leading zero bytes removed (a reply address of only zeros leaves none), followed by the initiator logical address, protocol identifier 0x01, the command's instruction with packet type 00, the status, the target logical address, the transaction identifier and the header CRC, which covers the bytes from the initiator logical address on. A write reply ends there with EOP. A read reply goes on with a reserved byte 0x00 and the data length before its header CRC, then the data read, the data CRC and EOP. A read reply with a non-zero status carries data length 0, no data and the data CRC 0x00. The write bit of the command's instruction chooses between the two layouts, also for a command answered with status 2.

A reply is ready on the tick after the command's last access is answered, or after the target reads the packet's last character when that comes later. The port's packetizer sends it at the next packet boundary. When a reply and a message both wait at a boundary they take turns, the source that did not send the last packet going first (the message after reset), so neither can hold the other off for more than one packet, and a message packet is never split by a reply. A reply takes credit like any packet and has no address byte from ``SPW_CTRL``, no guard time and no resend. It counts as sent on the first tick on which the pins carry the second bit of the character after its EOP, because that character's parity and flag bits complete the check of the EOP at the peer. A reply that waits or is being sent is dropped on the first tick before it counts as sent on which the link is not in Run or the link enable is clear, and the initiator recovers by its own timeout. A link error still rewinds the messages only.

The command ends on the tick its reply counts as sent or is dropped, or, without a reply, on the tick after its last access is answered or its packet's last character is read, whichever comes later. The target reads the queue again from the tick on which the command ends. ``RMAP_STATUS`` shows its status and transaction identifier from the tick after it ends, the counts show it within 4 ticks, and a non-zero status sets the RMAP interrupt (bit 14) two ticks after the end. A header error sets it two ticks after the tick on which the header CRC byte, or the character that cut the header, is read.

A write over RMAP that clears the link enable in ``SPW_CTRL`` takes effect when its command ends, so the command is written whole, answered and counted as done first. Every other field of that write takes effect at once, and a later write of ``SPW_CTRL`` by either master whose access tick comes before the command ends, or is its end tick, cancels the pending clear.

Register access by two masters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register block serves one access at a time. When the APB and the target both wait to start an access on a tick on which the block is free, the master that did not start the last access goes first, and the APB goes first on the first such tick after reset. With the target idle, every APB access keeps the timing of release 1.6 exactly. An APB access whose setup phase meets an RMAP access waits for it and starts on the first tick on which the block is free, with the same rules as an access phase whose setup fell in reset, so an APB access can wait for one RMAP access at most. Commands, keys, injections and image window accesses from either master follow the rules of Configuration, in the order in which their accesses start.

Each master has its own latch for the pairs ``TIME_LO`` and ``TIME_HI``, and ``SPW_TC_TIME_LO`` with ``SPW_TC_TIME_HI`` and ``SPW_TC_CODE``. A read by one master never changes what the other reads. Over RMAP several transactions can be outstanding at the initiator, so a pair is coherent only within one command: read it with one incrementing read from the low word (8 or 12 bytes).

Timing bounds
~~~~~~~~~~~~~

The figures below hold with no APB access meeting the command, every earlier command ended, the link in Run with no packet and no time code waiting, transmit credit available and ``P_run`` unchanged. Let ``k`` be the tick on which the first synchronizer flop first holds the last bit of the command's EOP, so the target reads that EOP on tick ``k + 3``.

A read or a verified write of ``N`` words issues its first access on tick ``k + 4``, and each access takes ``2 + w`` ticks from its setup tick to the next one, where ``w`` is the number of wait states of the APB access of the same word. The reply is ready on tick ``r``, which is ``k + 4`` plus the sum of ``2 + w`` over the words, and a write without verify has its reply ready on ``k + 4``.

==========================================  ============  =============
Command                                     1 word        64 words
==========================================  ============  =============
read or verified write of local registers    ``k + 6``     ``k + 132``
read of image window words                   ``k + 10``    ``k + 388``
verified write of staging words              ``k + 7``     ``k + 196``
read of monitor window words                 ``k + 11``    ``k + 452``
==========================================  ============  =============

An injection that runs when the command starts delays its first image window access by up to 8 ticks, or 16 when a switch restarts it, and a command cannot start an injection that delays its own later words. The reply is therefore ready no later than ``k + 26`` for one word and ``k + 452`` for 64 words.

A reply that is ready on tick ``r`` starts at once. Its first character leaves when the unit on the wire ends, behind any FCTs that are due, and because the target reads nothing while its reply is out, at most 7 FCTs can stand before or inside it. Its first bit therefore shows on the pins no later than tick ``r + 1 + 36 P_run``, which is ``k + 27 + 36 P_run`` for one word and ``k + 453 + 36 P_run`` for 64 words, or ``k + 79`` and ``k + 205`` for local registers at ``P_run`` = 2. A message that waits with the turn goes first and adds its own packet of ``10 d + 4`` bits for ``d`` data characters. A reply of ``n`` characters, EOP included, counts as sent no later than tick ``r + 1 + (10 n + 31) P_run``, and each time code on the wire adds ``14 P_run``.

The target stops reading from the tick after a command's last character while the command has accesses to run or a reply to send, and reads again on the tick the command ends. A write without verify also stops for ``2 + w`` ticks at each word. The longest stretch without a read is a read of 64 words and its reply, at most ``64 (2 + w) + 3121 P_run`` ticks with a 12-byte reply address, one message packet ahead of the reply and one time code in it: 6,370 ticks at ``P_run`` = 2 and 749,168 ticks (1.56 ms) at ``P_run`` = 240 for local registers. This holds while the peer grants the credit that the reply needs. A peer that withholds credit holds the reply, and with it the receive queue, for as long as it does so.

Time and snapshots
------------------

The 64-bit tick counter reads ``t`` on tick ``t``. A PPS rising edge whose first high sample is captured on tick ``k`` issues the snapshot strobe on tick ``s = k + 3``. The strobe captures the tick count of ``s`` and the dead-time counters.

If no strobe occurs for a flywheel period ``W`` (register ``FLY_PERIOD``), the flywheel issues one. With the last strobe on ``s'``, and ``s' = 0`` after reset, the flywheel strobe comes on the first tick ``t`` with ``t - s' >= W``, where ``W`` is the period as it reads on tick ``t - 1``. A shorter period written late in an interval therefore strobes at once. A PPS strobe and a flywheel strobe due on the same tick make one strobe, counted as a PPS strobe. The status bit ``TIME_STATUS.flywheel`` says whether the last strobe came from the flywheel. Periods below 2 act as 2.

The PPS synchronizer starts low, so a PPS line that is already high when reset is released counts as a rising edge.

Configuration image
-------------------

The image is an array of 32-bit words at word addresses 0x000 to 0x1FF. Every setting that affects a decision, an accept message or a record is in it. Bits not listed read as zero and are not stored, and addresses not listed are holes.

The table and the map are ECC words. They carry seven check bits, which are computed when a word is written into staging and travel with the word when an image is copied. Every other word is held in three copies in each image (see Three-copy store).

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Word address
     - Count
     - Fields
   * - 0x000
     - 1
     - readout: [15:0] window length ``L``, [19:16] busy enables, [31:20] per-tower increment ``Lt``
   * - 0x001
     - 1
     - pile-up: [9:0] pre-window ``P``
   * - 0x002
     - 1
     - shield: [6:0] CNO threshold
   * - 0x003
     - 1
     - menu: [7:0] request mask, [11:8] spare enables of lines 4 to 7, [13:12] CAL_LO source, [15:14] CAL_HI source
   * - 0x004
     - 1
     - filter: [15:0] sample value ``M``, [19:16] settle span ``C``
   * - 0x005
     - 1
     - readout towers: bit ``t`` enables tower ``t``
   * - 0x006
     - distance classes
     - distance class ``k`` in word ``0x006 + k``: [3:0] minimum ``dl``, [11:8] maximum ``dl``
   * - 0x010
     - 4
     - class 0 tracker, 1 shield low, 2 shield high, 3 external: [8:0] stretch ``S`` (bits [8:7] are stored but ignored for classes 1 to 3), [10:9] filter length ``F``, [20:12] stale threshold ``H``
   * - 0x014
     - 1
     - sum thresholds: [15:0] low threshold ``T_lo``, [31:16] high threshold ``T_hi``
   * - 0x015
     - 1
     - sum: [1:0] ``K - 1``, [7:4] delay ``d``, [14:8] stretch ``S``, [25:16] timeout ``W``, [31:26] peak span ``X``
   * - 0x020
     - towers
     - tower ``t``: [15:0] layer mask (1 masks the pair), [16] OR mode, [19:17] run length ``n``
   * - 0x030
     - 16
     - engine ``e``: [15:0] prescale ``N``, [19:16] readout mode, [20] inhibit, [24:21] filter mask, [26:25] readout scope
   * - 0x040
     - ceil(lines / 32)
     - channel ``c`` masked when bit ``c % 32`` of word ``0x040 + c / 32`` is set
   * - 0x080
     - ceil(lines / 8)
     - delay of channel ``c`` in bits ``4(c % 8) + 3 : 4(c % 8)`` of word ``0x080 + c / 8``
   * - 0x100
     - 128
     - table entry ``w`` in word ``0x100 + w / 2``, bits [15:0] for even ``w`` and [31:16] for odd ``w`` (ECC)
   * - 0x180
     - towers x ceil(tiles / 32)
     - tower ``t``, tile ``i`` in bit ``i % 32`` of word ``0x180 + t * ceil(tiles / 32) + i / 32`` (ECC)

The class limits span 0x006 to 0x00E in the large build and 0x006 to 0x007 in the small build. The mask words span 0x040 to 0x052 and the delay words 0x080 to 0x0C8 in the large build, and 0x040 to 0x044 and 0x080 to 0x090 in the small build. The map spans 0x180 to 0x1AF in the large build and 0x180 to 0x183 in the small build. In all, the image has 321 words in the large build and 188 in the small build, of which 176 and 132 are ECC words.

After reset all three images hold the default image, last-good is valid and the epoch is 0.

============================  ==================================
Word                          Default
============================  ==================================
readout                       0x000F03C0 (``L`` = 960, all busy lines enabled, ``Lt`` = 0)
readout towers                0x0000FFFF large, 0x0000000F small (every tower)
pile-up                       0
shield                        1
menu                          0x00000F01 (request on TKR, all spares enabled, CAL bits from the lines)
filter                        0 (``M`` = 0, ``C`` = 0)
class limits                  0x00000F00 (every pair aligned)
class words                   0x001FF210 (``S`` = 16, ``F`` = 1, ``H`` = 511)
sum thresholds                0 (both sum primitives off)
sum                           0x01001000 (``K`` = 1, ``d`` = 0, ``S`` = 16, ``W`` = 256, ``X`` = 0)
tower words                   0x00060000 (AND mode, ``n`` = 3)
engine words                  0 (scope 0, no filter mask)
masks and delays              0
table words                   0x00010001 (every entry selects engine 0)
map words                     0
============================  ==================================

SEC-DED code
~~~~~~~~~~~~

ECC words use a Hsiao (39,32) code. Bits 31:0 hold the data and bits 38:32 the check bits ``c[6:0]``. Each data bit ``i`` has a 7-bit column ``h(i)``, which is the ``i``-th 7-bit value with exactly three bits set, in ascending order, and check bit ``c[j]`` is the XOR of the data bits whose column has bit ``j`` set.

=========  =========================================================================
Data bits  Columns (hexadecimal)
=========  =========================================================================
0 to 7     07 0b 0d 0e 13 15 16 19
8 to 15    1a 1c 23 25 26 29 2a 2c
16 to 23   31 32 34 38 43 45 46 49
24 to 31   4a 4c 51 52 54 58 61 62
=========  =========================================================================

The syndrome is the stored check bits XOR the check bits recomputed from the stored data. A zero syndrome is no error. A syndrome equal to ``h(i)`` flips data bit ``i``, and a syndrome with one bit set is an error in a check bit. Both are corrected. Every other syndrome is uncorrectable.

CRC-32
~~~~~~

The image CRC is the CRC-32 of IEEE 802.3 (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, reflected input and output, final XOR 0xFFFFFFFF). It runs over every word of the image in ascending address order, holes skipped, each word as four bytes with bits 7:0 first. It is the same value that zlib's ``crc32`` gives for that byte string. ECC words contribute their corrected data bits, and other words their value as read back.

Configuration
-------------

You change the configuration by writing the staging image, writing the expected CRC, arming, and committing. The switch to the new image waits for a quiet tick, so every event is judged by one image, and the epoch tells which image judged it.

Commands
~~~~~~~~

A command written in the APB access phase on tick ``w`` takes effect on tick ``w + 1``, the command tick. Commands are written to ``CFG_CMD`` (arm, disarm, rollback) or ``CFG_KEY`` (commit). A command that is refused changes nothing else, sets ``CFG_STATUS.error`` and raises the command-error interrupt. It still completes on APB without an error response.

``CFG_STATUS`` shows a command from tick ``w + 2``, the tick after its command tick: the state it starts (arming, verifying, pending, staging locked) or, for a refused command, its error code. A read whose setup tick is the command tick ``w + 1`` therefore still returns the status from before the command.

===========  ===================================================================================================
Command      Effect
===========  ===================================================================================================
Arm          Accepted when nothing is arming, armed, verifying or pending, and no injection is running, and otherwise refused as busy. Locks staging and walks it to compute the CRC. If the CRC equals ``CFG_CRC`` and no staging word is uncorrectable, the image is armed (arm-done interrupt). Otherwise it is not armed, staging is unlocked and the arm-fail interrupt is raised. ``CFG_LAST_CRC`` holds the computed value.
Disarm       Cancels an arm walk, an armed image or a pending commit, and unlocks staging, from the tick after its command tick, so a hold still covers the command tick and staging is still locked on it. A disarm whose command tick is the decision tick, or that meets a rollback or fallback, is refused as busy, and the switch goes ahead. A disarm with nothing to cancel is refused as not armed.
Commit       ``CFG_KEY`` written with 0x5654434B while armed. The commit is pending from its command tick. Any other value is refused as a bad key. A commit while a switch is pending or a rollback or fallback is under way is refused as busy, and any other commit when not armed as not armed.
Rollback     Refused as no valid last-good when last-good is invalid, whatever else is under way, and otherwise as busy while anything is arming, armed, verifying or pending. Otherwise every last-good ECC word is read and checked first. An uncorrectable word marks last-good invalid, cancels the rollback and sets the last error to uncorrectable last-good word, with the last-good ECC interrupt and no command error. Otherwise the restore is pending.
===========  ===================================================================================================

Staging is locked from the arm's command tick until the arm fails, a disarm cancels it or the switch is applied. While it is locked, APB writes to staging complete with ``pslverr`` and no effect.

The arm walk reads one image word per tick in ascending address order, holes skipped. With no APB image access during it, ``CFG_STATUS`` and ``CFG_LAST_CRC`` show its result (armed, or the error) from tick ``w + N + 8``, where ``w`` is the arm's access tick and ``N`` is the number of image words (321 large, 188 small). The last-good walk of a rollback reads the ECC words the same way, and the restore is pending from tick ``w + E + 6``, where ``E`` is the number of ECC words (176 large, 132 small), so the switch can come on that tick. Every APB image access made during a walk delays it by one tick, a staging write refused because staging is locked included, and an injection by two. A window access refused without a wait state (see Registers) does not delay it. The bound of a switch is sampled when it becomes pending.

Quiet tick and switch
~~~~~~~~~~~~~~~~~~~~~

A tick is quiet when no request was formed on any of the 28 ticks before it and no readout window is open on it (an accept ``A < t`` with ``t <= A + L(A) - 1``). The quiet test reads nothing ahead of request formation, so a noisy channel cannot delay a switch.

The decision tick ``D`` is the first quiet tick on which a switch is pending. On ``D`` the images are copied in every unit, and the new active image is in use from tick ``D + 1``. A commit copies active into last-good and staging into active. A rollback or fallback copies last-good into active. The epoch adds one on every switch and shows the new value from tick ``D + 1``. The prescalers and the sample count restart.

Requests are blocked on request ticks ``D`` to ``D + 8``, so the first request after a switch compares two condition words computed wholly under the new image. Rises inside that span form no request and no pile-up request, and the accept ticks ``D + 28`` to ``D + 36`` are Config ticks unless a higher class applies.

If no quiet tick comes within the bound ``B`` (``CFG_BOUND``), a hold is applied. With the switch pending from tick ``p``, a hold starts on tick ``p + B + 1`` when none of the ticks ``p`` to ``p + B`` was quiet, and it lasts until ``D - 1``. A held rise forms no request, but it still forms a pile-up request. Held request ticks are Config ticks at their accept time. The in-flight requests drain within 28 ticks unless one of them opened a window, so a held commit costs at most 28 + 9 = 37 Config ticks and a commit on a natural quiet tick at most 9.

A switch never changes a stretch, a filter or an age counter, with one exception. A channel whose alignment delay differs between the old and the new active image has every sample captured on or before tick ``D - 1`` read as high, and its filter level before those samples taken as high. With ``d'`` its new delay, the channel reports no leading edge on aligned ticks ``D - 4`` (the first computed under the new image) to ``D + d'``, and none after them until a sample captured after the switch has passed its new delay low. Such a channel is blind for those ``d' + 5`` aligned ticks, its new delay plus a few, exactly as if it were masked, while the trigger stays live on every other channel. Those ticks are not dead time.

The channel state of aligned tick ``a`` (filter, stretch, stale threshold and mask) is computed under the image active on tick ``a + 5``.

Errors in the images
~~~~~~~~~~~~~~~~~~~~

Each of active and last-good has an error state. Active has a sticky double-error flag, set by the first uncorrectable word that the datapath or the scrubber reads from it. Last-good has a valid bit.

When the active flag is first set, the active-ECC interrupt is raised. If last-good is valid, any arm, armed image or pending commit or rollback is cancelled, and a fallback starts: the last-good words are checked as for a rollback, and the restore is then pending like any switch (fallback interrupt when applied). If last-good is invalid, nothing is cancelled and triggering goes on under the active image, with every affected decision flagged, until a commit. A commit made while the active flag is set marks last-good invalid, so a corrupt image is never restored as good. Every switch clears the active flag.

An uncorrectable last-good word, found by the scrubber or by the check before a rollback or fallback, marks last-good invalid, raises the last-good-ECC interrupt and cancels a pending rollback or fallback.

The scrubber reads the active and last-good ECC words in turn when the configuration bus is idle (APB image accesses and injections come first, then the arm and last-good walks, then the monitor's mask writes). A single-bit error is written back corrected and counted. A switch drops any scrubber read-modify-write in flight and any result of a read issued before it, so an old word never lands in a new image. You can turn the scrubber off with ``SCRUB_CTRL``.

For tests you can inject errors. Writing ``INJ_CTRL`` with bit 31 set reads one raw 39-bit word of the chosen image, XORs it with ``INJ_DATA`` and ``INJ_CHECK`` and writes it back without recomputing the check bits. For a word without check bits the read returns the vote of its copies, and ``INJ_CTRL[18:16]`` chooses the copies that the write loads (see Three-copy store). An injection writes its word on tick ``x + 6``, where ``x`` is its access tick, and ``INJ_CTRL[31]`` reads 1 until then. A switch that falls between the injection's read and its write restarts it on the new image, and it is then done within 16 ticks of its access tick, so poll ``INJ_CTRL`` until bit 31 reads 0. An injection into an active map word takes effect for aligned ticks from a few ticks after the write, and a fallback that it causes starts within 16 ticks of the injection being done, so a test must leave some ticks between an injection and the requests and status reads that it checks.

Three-copy store
~~~~~~~~~~~~~~~~

Every image word without check bits is held in three copies in each of the three images. Each stored bit is a cell of three copies, and each copy has its own two-of-three voter. Every reader of the word sees the vote of the three copies, whether it is the datapath, an arm walk or an image window read. On every tick on which a copy is not loaded, it reloads the vote through its own voter. A single upset therefore lasts one tick, upsets never accumulate in a word, and a transient on one voter reaches one copy only.

Every write loads all three copies, except an injection with a copy mask (see below). A commit or a restore loads every copy of the target image from its own vote of the source image's copies. The switch still takes one tick, and the switch rules above are unchanged.

The configuration master holds its command and switch state in the same cells: the epoch, the command state (arming, armed, verifying, pending, the kind of the pending switch and whether it is a fallback), last-good valid, the active double-error flag and the double-error flag of the arm walk. The staging lock follows from the command state. The following stay in one copy:

* the map and table words, which keep their check bits and the scrubber,
* the register settings,
* every counter, including ``SCRUB_STATUS`` and ``CFG_UPSETS``,
* the last error code of ``CFG_STATUS`` and ``CFG_LAST_CRC``.

With no upset and no injection the copies always agree, and every decision, message, record and counter is that of release 1.2.

Each unit that holds image words has one upset flag per image, and the configuration master has one more for its own cells. A flag is high in ``CFG_UPSET_FLAGS`` on tick ``t + 2`` when the copies of some word of its unit and image differ on tick ``t``, and low otherwise. With ``d`` the first tick on which the copies of some word differ, the copy disagreement is seen as follows.

=========  ===========================================================================
Tick       Effect
=========  ===========================================================================
``d + 1``  the unit's flag is high inside the block
``d + 2``  the flag is high in ``CFG_UPSET_FLAGS``
``d + 3``  ``CFG_UPSETS`` shows the new count
``d + 4``  ``IRQ_STATUS[10]`` (copy disagreement) is set
``d + 5``  ``irq_o`` is high when ``IRQ_ENABLE[10]`` is set
=========  ===========================================================================

``CFG_UPSETS`` adds the number of ``CFG_UPSET_FLAGS`` bits that are high on tick ``t`` and were low on tick ``t - 1``, and shows the sum from tick ``t + 1``. It saturates at 65,535. Every tick on which some flag rises is one copy-disagreement event, also when the count is saturated. A flag covers every word of its unit and image, so a word whose copies differ while the flag is already high adds nothing. A copy that is stuck at a value other than the vote keeps its flag high, so it counts once, and every other flag still counts.

=====  ======================  ==============================================
Bits   Unit                    Words
=====  ======================  ==============================================
2:0    channel conditioning    class words, masks and delays
6:4    tracker coincidence     tower words
10:8   shield                  shield
14:12  pile-up                 pile-up
18:16  track-direction filter  filter, class limits
22:20  menu                    menu, engine words
26:24  readout                 readout, readout towers
28     configuration master    command and switch state
31:29  calorimeter sum         sum thresholds, sum
=====  ======================  ==============================================

Within each unit the lowest bit is staging, the next active and the highest last-good.

An upset of two copies of one bit outvotes the third copy, which reloads the wrong value on the next tick. The word then keeps the wrong value until it is written or loaded by a switch. Such an upset counts and interrupts exactly like a one-copy upset, so you cannot tell the two apart from the registers. For this reason the interrupt source is named copy disagreement.

Note that the three copies of a bit are not placed apart in the layout, because the layout flow has no constraint that keeps them apart. One ion track can therefore upset two neighbouring copies.

You can test the store with the copy mask of an injection. Bit ``i`` of ``INJ_CTRL[18:16]`` names copy ``i``, and a mask of 0 loads all copies. Let ``w`` be the tick on which the injection writes the word, which is the last tick on which ``INJ_CTRL[31]`` holds 1.

=======  =========================================================================================
Mask     Outcome
=======  =========================================================================================
0, 7     The word holds the flipped value from ``w + 1``. No copies differ and nothing counts.
1, 2, 4  The word keeps its value. Its copies differ on tick ``w + 1`` only, and ``CFG_UPSETS`` adds exactly 1.
3, 5, 6  The word holds the flipped value from ``w + 1``, as with mask 0. The third copy is outvoted and reloads the wrong value, and the count and interrupt are exactly those of a one-copy upset.
=======  =========================================================================================

For masks 1 to 6 the copy disagreement follows the table above with ``d = w + 1``. An injection that flips no stored bit changes nothing and counts nothing. A start with a non-zero mask into a map or table word is refused with ``pslverr`` and has no effect, and one into a hole is taken and has no effect. The configuration master's own cells cannot be injected from the ports.

Injections into active words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An injection that changes a plain word of the active image (any word below 0x100, with copy mask 0, 7 or a mask that names two copies) writes the word on one tick ``w``, and the active image holds the new value from tick ``w + 1``. When no switch restarts it, the injection writes its word on tick ``w = x + 6``, where ``x`` is the access tick of the ``INJ_CTRL`` write that starts it.

Such a write does not wait for a quiet tick, so it can meet events in flight. The datapath reads each field of a plain word on one fixed tick of the event that uses it. An event uses the new value when that read tick is ``w + 1`` or later, and the old value when it is ``w`` or earlier. Ticks are given from the aligned tick ``a`` of a channel sample or condition word, from the request tick ``T = a + 12`` of a request, from its accept tick ``A = a + 40``, or as the tick ``t`` that is being classified.

==========================================  ===========  ============  ========================================================
Field                                       Word         Read on tick  Read for
==========================================  ===========  ============  ========================================================
Alignment delay                             ``0x080``    ``a + 2``     the delayed sample ``u(a)`` of the channel
Channel mask                                ``0x040``    ``a + 5``     the line, leading edge and stale outputs of ``a``
Stretch ``S``, filter ``F``, stale ``H``    ``0x010``    ``a + 5``     the filter level ``y(a)``, line and stale output of ``a``
Layer mask, OR mode, run length ``n``       ``0x020``    ``a + 6``     the tower vector, first pairs and stale layers of ``a``
CNO threshold                               ``0x002``    ``a + 8``     the CNO tag of ``a``
Spare enables                               ``0x003``    ``a + 11``    the EXTERNAL bit of the condition word of ``a``
CAL_LO and CAL_HI sources                   ``0x003``    ``a + 11``    the CAL bits of the condition word of ``a``
Sum delay ``d``                             ``0x015``    ``a + 2``     the delayed stream of ``a``
Timeout ``W``                               ``0x015``    ``a + 5``     the link state, last good sample and history of ``a``
Sum length ``K``                            ``0x015``    ``a + 6``     the moving sum of ``a``
Thresholds ``T_lo``, ``T_hi``               ``0x014``    ``a + 8``     the sum primitive levels of ``a``
Sum stretch ``S``                           ``0x015``    ``a + 9``     the sum primitives of ``a``
Request mask                                ``0x003``    ``a + 11``    the request formed on ``a``
Every field of every engine word            ``0x030``    ``T + 2``     the engine choice, prescaler, mode, filter mask and scope
Settle span ``C``                           ``0x004``    ``T + 15``    the tower set of the request
Class limits                                ``0x006``    ``T + 17``    the filter class of the request
Sample value ``M``                          ``0x004``    ``T + 20``    the filter verdict of the request
Readout tower enables                       ``0x005``    ``T + 20``    the towers read by the request
Window length ``L``, increment ``Lt``       ``0x000``    ``T + 22``    the window length ``L(A)`` of the request
Busy enables                                ``0x000``    ``t``         the class of tick ``t``, for a request its tick ``A``
Pre-window ``P``                            ``0x001``    ``A``         the pre flag of the accept on ``A``
Peak span ``X``                             ``0x015``    ``A``         the energy of the accept on ``A``
==========================================  ===========  ============  ========================================================

Each field is read on one tick for each event. The words listed with one address stand for their whole group (class words ``0x010`` to ``0x013``, tower words from ``0x020``, engine words ``0x030`` to ``0x03F``, class limits from ``0x006``, masks from ``0x040`` and delays from ``0x080``). The mask and class rows agree with the rule for a switch, under which the channel state of aligned tick ``a`` is computed under the image active on tick ``a + 5``.

A write restarts nothing. The delay lines, filters, age counters, prescaler counts and the sample count keep their state, so the rules below apply where a switch would have restarted them.

Channels
^^^^^^^^

A changed delay takes effect without the restart of a switch, and no sample is read as high. With the old delay ``d`` and the new delay ``d'``, the delayed sample is ``u(a) = r(a - d)`` for ``a <= w - 2`` and ``u(a) = r(a - d')`` for ``a >= w - 1``. A longer delay (``d' > d``) reads the samples ``r(w - 1 - d')`` to ``r(w - 2 - d)`` a second time, so a pulse among them can give a second leading edge ``d' - d`` ticks after the first. A shorter delay never reads the samples ``r(w - 1 - d)`` to ``r(w - 2 - d')``, so a pulse that lies wholly among them is lost.

The leading edge of ``a`` compares ``y(a)`` with ``y(a - 1)``, and each level is filtered under its own read tick. A change of ``F`` can therefore move an edge. For example, with ``F`` changed from 3 to 1 and ``w = a + 5``, a two-sample pulse that starts on ``a`` gives ``y(a) = 0`` under the old length and ``y(a + 1) = 1`` under the new one, so its edge is reported on ``a + 1``.

The age counter does not depend on ``S``, and the line of ``a`` is ``age(a) < S`` with ``S`` read on ``a + 5``. A shorter ``S`` ends a running stretch on the first aligned tick read under it. A longer ``S`` extends a running stretch, and it also raises again a line whose stretch has ended while its age is still below the new ``S``. That line rises without a leading edge, and it forms a request like any other rise. The stale output follows ``H`` in the same way.

Calorimeter sum
^^^^^^^^^^^^^^^

A changed sum delay takes effect without the restart of a switch, as for a channel. With the old delay ``d`` and the new delay ``d'``, the delayed stream of ``a`` holds the sample captured on ``a - d`` for ``a <= w - 2`` and the one captured on ``a - d'`` for ``a >= w - 1``. A longer delay therefore gives some samples a second time, and each of them enters the history again, while a shorter delay skips some samples. The other fields of the sum words act from the aligned ticks whose read tick is ``w + 1`` or later, and the state that they feed (link, history, levels, ages) carries on.

Requests and primitives
^^^^^^^^^^^^^^^^^^^^^^^

A request is formed on ``a`` when the condition word of ``a`` rises against the word of ``a - 1``, and the two words are computed on different ticks. A change that turns on a primitive or a condition bit while its inputs are active (unmasking a channel, setting the OR mode, lowering the run length or the CNO threshold, enabling a spare line) makes that bit rise on the first aligned tick read under the new value. The rise forms a request when its bit is in the request mask, although no new hit arrived. A change of the request mask itself acts only on rises, so setting a mask bit while its condition is already high forms no request.

The tower set of a request is built from the tower vectors of the aligned ticks ``a`` to ``a + C``. Each vector is computed under the channel and tower words of its own aligned tick, so a change within the span judges one set by the old words for its early ticks and by the new words for its late ones.

Prescaler and sample count
^^^^^^^^^^^^^^^^^^^^^^^^^^

A selection passes when the engine's count equals the ``N`` read on ``T + 2``, and the count then returns to 0. Otherwise the count adds one, modulo 65,536. A write never clears the count. From a selection that finds the count ``c``, the next selection to pass is therefore the ``((N - c) mod 65536 + 1)``-th, counting that selection as the first. After ``N`` is lowered below the count, the engine passes again only when the count has wrapped. For example, with ``N`` changed from 3 to 1 after two selections, the 65,536th selection after those two passes, and then every second one.

The sample count follows the same pattern, with ``M`` read on ``T + 20`` of each hit. A hit is sampled when ``M`` is not 0 and the count is ``M - 1``, and the count then returns to 0. A hit under ``M = 0`` is removed and returns the count to 0. Every other hit is removed and adds one to the count, modulo 65,536. From a hit that finds the count ``c`` under a nonzero ``M``, the next hit sampled is the ``((M - 1 - c) mod 65536 + 1)``-th, counting that hit as the first. A count left by a lowered or zeroed ``M`` stays until the next hit, so a write that restores ``M`` before that hit finds the old count.

Readout and accept
^^^^^^^^^^^^^^^^^^

The towers read are fixed on ``T + 20`` and ``L(A)`` on ``T + 22``, and neither is read again at the accept, so everything that uses ``L(A)`` (the Window class, the quiet test, the pile-up fields, the late tiles and the record's timing) follows the values read then. A tower disabled by a write on ``w >= T + 20`` is still read by the accept on ``A`` and counted in ``L(A)``. The busy enables classify every tick ``t >= w + 1`` under the new value, whatever request is in flight.

Mixed settings
^^^^^^^^^^^^^^

Some events read one word on more than one tick, so a single injection can judge them partly by the old and partly by the new value. This happens in exactly these cases, and in no other:

* A leading edge on ``a`` compares ``y(a - 1)`` under the old class word with ``y(a)`` under the new one when ``w = a + 4``.
* A filter level ``y(a)`` with ``F`` of 2 or 3 takes ``u(a)`` under the old delay and a later sample under the new one when ``w`` is from ``a + 2`` to ``a + F``.
* A stretch or stale run follows the old ``S`` and ``H`` up to aligned tick ``w - 5`` and the new ones from ``w - 4``.
* A leading edge of a sum primitive on ``a`` compares the level of ``a - 1`` under the old thresholds with that of ``a`` under the new ones when ``w = a + 7``. A sum stretch follows the old ``S`` up to aligned tick ``w - 9`` and the new one from ``w - 8``.
* A request on ``a`` compares the condition word of ``a - 1`` under the old word with that of ``a`` under the new one when ``w`` is the read tick of ``a - 1``. That is ``a + 4`` for a channel or class word, ``a + 5`` for a tower word, ``a + 7`` for the shield word and ``a + 10`` for the spare enables.
* The tower set of a request mixes aligned ticks judged under the old and the new word when ``w`` is from ``a + 5`` to ``a + C + 4`` for a channel or class word, and from ``a + 6`` to ``a + C + 5`` for a tower word.
* A change of the filter word with ``w`` from ``T + 15`` to ``T + 19`` builds the tower set under the old ``C`` and judges it under the new ``M``.
* A change of the readout word with ``w`` from ``T + 22`` to ``A - 1`` fixes ``L(A)`` under the old ``L`` and ``Lt`` and classifies ``A`` under the new busy enables.
* The prescaler and sample counts carry a count reached under the old ``N`` or ``M`` into selections and hits judged under the new one.

Every engine word, the class limits, the tower enables and the pre-window are read on one tick per request, so a change of one of them never mixes within a request. A record's late tiles, in flag and in count gather tile edges and pile-up requests of many aligned ticks, and each of those follows the words of its own read ticks, so one record can hold edges and requests judged on both sides of a change.

Registers
---------

The APB4 slave decodes ``paddr_i[15:2]`` and ignores ``paddr_i[1:0]``. Local registers answer without a wait state. A monitor window read takes 5 wait states. An image window read takes 4 wait states and a staging write 1. While an injection runs, an image window access waits for it to end, which adds up to 8 wait states, or up to 16 when a switch restarts the injection. Window accesses refused for their address, strobe or direction answer without a wait state, while a staging write refused because staging is locked takes the 1 wait state of any staging write. A local register read returns the value the register holds on the setup tick (the tick before the access tick), and a local write takes effect on the tick after the access tick. An image window access is issued on its access tick, or, while an injection runs, on the first tick on which none runs. A read returns the word as the image holds it on the tick after it is issued. A staging write is refused or taken by the lock state on the tick it is issued, and the word holds the written value from the tick after the one on which ``pready_o`` is high. The block ignores a setup phase that falls on a tick before tick 0, so an access phase that follows it on tick 0 is answered one tick late, with the value of tick 0. Writes need ``pstrb_i`` equal to 0xF. A write with any other strobe, an access to an unmapped address, a write to a read-only register or to the active or last-good window, a write to a staging hole and a staging write while staging is locked all complete with ``pslverr_o`` high and no effect. A read of the write-only ``CFG_CMD`` or ``CFG_KEY`` returns 0 without ``pslverr_o``. ``pprot_i`` is ignored. A write of ``SPW_CTRL`` that sets bit 2 with bits 31:24 outside 0xF0 to 0xFE is refused the same way. The RMAP target is a second master of the same registers (see RMAP target). An APB access that meets one of its accesses waits for it, which adds at most 2 wait states more than that RMAP access takes by the figures above: 2 behind a local register access or a window access refused without a wait state, 3 behind a staging write, 6 behind an image window read and 7 behind a monitor window read. An RMAP image window access that waits for an injection passes that wait on too, up to 8 more, or 16 when a switch restarts the injection.

=======  ===============  ======  ============  =========================================================================
Offset   Name             Access  Reset         Fields
=======  ===============  ======  ============  =========================================================================
0x000    ID               RO      0x56544731
0x004    BUILD            RO      build         [7:0] towers, [15:8] layer pairs, [23:16] tiles, [31:24] external lines
0x008    VERSION          RO      0x00000107    [7:0] minor release, [15:8] major release (release 1.7)
0x00C    CFG_UPSET_FLAGS  RO      0             upset flags of each unit by image and of the configuration master, see Three-copy store
0x010    CFG_CMD          WO                    1 arm, 2 disarm, 3 rollback, any other value is refused
0x014    CFG_KEY          WO                    0x5654434B commits, any other value is refused
0x018    CFG_CRC          RW      0             expected CRC-32 of staging
0x01C    CFG_BOUND        RW      0x400         [15:0] commit bound ``B`` in ticks
0x020    CFG_STATUS       RO      0x10          [0] armed, [1] arming, [2] pending, [3] hold (high on every held tick, from ``p + B + 1``), [4] last-good valid, [5] active double-error flag, [6] verifying, [7] staging locked, [11:8] last error (kept until the next error or a reset), [31:16] epoch
0x024    CFG_LAST_CRC     RO      0             CRC computed by the last arm
0x028    SCRUB_CTRL       RW      1             [0] scrubber enable
0x02C    SCRUB_STATUS     RO      0             [15:0] corrected words, [31:16] scrubber reads that found an uncorrectable word (a word left bad counts again on every pass), both saturating
0x030    INJ_DATA         RW      0             data bits to flip
0x034    INJ_CHECK        RW      0             [6:0] check bits to flip
0x038    INJ_CTRL         RW      0             [8:0] word address, [13:12] image (0 staging, 1 active, 2 last-good), [18:16] copy mask, [31] start, reads 1 until done. A start is judged by the state on its setup tick, so it gets ``pslverr`` when an injection runs on that tick (up to its write tick) or, into staging, when staging is locked on it (from the arm's command tick, which can be that setup tick). It also gets ``pslverr`` for image 3 or with a non-zero copy mask into a map or table word
0x03C    CFG_UPSETS       RO      0             [15:0] copy-disagreement count, saturating
0x040    TIME_LO          RO                    tick count [31:0]; the read latches [63:32] into TIME_HI
0x044    TIME_HI          RO                    latched tick count [63:32]
0x048    FLY_PERIOD       RW      480000480     flywheel period ``W`` in ticks
0x04C    TIME_STATUS      RO      0             [0] the last strobe came from the flywheel
0x050    SNAP_COUNT       RO      0             strobes since reset, wrapping
0x054    CAL_STATUS       RO      0             [0] calorimeter link up, [31:16] moving sum, see Calorimeter energy sum
0x058    CAL_ERRORS       RO      0             [15:0] bad samples, [31:16] link losses, both saturating
0x060    SNAP_LAST        RO      0             eleven words, see below
0x0A0    SNAP_PREV        RO      0             eleven words, the interval before
0x0E0    EVT_SEQ          RO      0             next sequence number (an accept on tick ``A`` counts from ``A + 1``)
0x0E4    EVT_LEVEL        RO      0             [3:0] and [11:8] the message and record counts of the Fifo test
0x0F0    IRQ_STATUS       W1C     0             one bit per source, see below
0x0F4    IRQ_ENABLE       RW      0
0x100    MON_CTRL         RW      0             [0] noisy-channel detector enable
0x104    MON_PROPOSALS    RO      0             channels proposed by the detector, saturating
0x110    MON_THRESHOLD    RW      0             four words: tracker, shield low, shield high, external
0x120    SPW_CTRL         RW      0             [0] link enable, [1] address byte enable, [2] message protocol identifier enable, [15:8] address byte, [17:16] route of the next accepts, [31:24] message protocol identifier
0x124    SPW_RATE         RW      48            [7:0] bit period ``P_run`` in Run, in ticks
0x128    SPW_CREDIT_TO    RW      48000         [23:0] credit timeout in ticks, 0 for none
0x12C    SPW_STATUS       RO      0             [2:0] link state, [13:8] transmit credit, [21:16] receive credit
0x130    SPW_ERRORS0      RO      0             [15:0] disconnect errors, [31:16] parity errors
0x134    SPW_ERRORS1      RO      0             [15:0] escape errors, [31:16] credit errors
0x138    SPW_ERRORS2      RO      0             [15:0] character sequence errors, [31:16] start timeouts
0x13C    SPW_RESENT       RO      0             [15:0] packets sent again, [31:16] messages abandoned
0x140    SPW_PACKETS      RO      0             [15:0] packets received, [31:16] packets sent (EOP sent), messages and replies
0x144    SPW_TC_CTRL      RW      0             [0] time master enable, see Time codes
0x148    SPW_TC_TX        RW      0             [5:0] transmit counter, stepped by each strobe while the master is enabled
0x14C    SPW_TC_RX        RO      0             [5:0] receive counter, [15:8] last code taken
0x150    SPW_TC_TIME_LO   RO      0             capture tick count [31:0]; the read latches [63:32] into SPW_TC_TIME_HI and the code into SPW_TC_CODE
0x154    SPW_TC_TIME_HI   RO      0             latched capture tick count [63:32]
0x158    SPW_TC_CODE      RO      0             [7:0] latched code of the capture
0x15C    SPW_TC_COUNT0    RO      0             [15:0] valid ticks, [31:16] out-of-step codes
0x160    SPW_TC_COUNT1    RO      0             [15:0] codes with reserved flags, [31:16] codes sent
0x164    SPW_TC_COUNT2    RO      0             [15:0] codes lost (dropped or replaced)
0x168    RMAP_CTRL        RW      0x0000FE01    [0] target enable, [15:8] logical address, [23:16] key, see RMAP target
0x16C    RMAP_STATUS      RO      0             [7:0] status of the last command, [31:16] its transaction identifier
0x170    RMAP_COUNT0      RO      0             [15:0] commands done with status 0, [31:16] commands with a non-zero status
0x174    RMAP_COUNT1      RO      0             [15:0] header errors (header CRC and cut headers), [31:16] packets discarded
0x178    RMAP_COUNT2      RO      0             [15:0] replies sent, [31:16] replies dropped
0x1000   IMG_STAGING      RW                    512 words, staging image word ``(offset - 0x1000) / 4``
0x1800   IMG_ACTIVE       RO                    512 words, active image
0x2000   IMG_LASTGOOD     RO                    512 words, last-good image
0x4000   MON_LAST         RO      0             2048 words, last completed interval of the rate monitor
0x6000   MON_PREV         RO      0             2048 words, the interval before
=======  ===============  ======  ============  =========================================================================

The last-error codes are 0 none, 1 CRC mismatch, 2 uncorrectable staging word, 3 bad command, 4 bad key, 5 not armed, 6 busy (a walk or switch is already under way), 7 no valid last-good, 8 uncorrectable last-good word.

Each snapshot set holds, in order: tick count of the strobe [31:0] and [63:32], live, dead window, dead busy, dead fifo, dead config, lost window, lost busy, lost fifo, filtered. The strobe that fills SNAP_LAST first moves SNAP_LAST to SNAP_PREV. Read ``SNAP_COUNT`` before and after the set to detect a strobe between the reads.

Image window reads return the stored 32 data bits of ECC words without correction and the vote of the copies of every other word. Holes read as zero.

Interrupts
~~~~~~~~~~

Each source sets its ``IRQ_STATUS`` bit for one event. Writing 1 clears a bit, and a set on the same tick as the clear wins. ``irq_o`` is the OR of the bits set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``, registered, so it is high on tick ``t + 1`` when some bit is set in both registers on tick ``t``. A status bit is set two ticks after its event, and ``irq_o`` follows one tick later. The event of a command error is its command tick, of a switch or fallback its decision tick ``D``, of an arm result the tick before ``CFG_STATUS`` shows it, of a strobe the strobe tick, of a copy disagreement the tick before ``CFG_UPSETS`` shows the new count, and of a bad sample or a link loss on aligned tick ``a`` the tick ``a + 6``, of a time-code tick the tick ``m`` on which the code is taken, and of an RMAP command or header error the tick given in RMAP target.

===  =================  ======================================================
Bit  Source             Set when
===  =================  ======================================================
0    arm done           an arm walk matched
1    arm fail           an arm walk found a CRC mismatch or an uncorrectable word
2    switch             a switch was applied
3    command error      a command was refused
4    active ECC         the active double-error flag was first set
5    last-good ECC      last-good was marked invalid by an uncorrectable word
6    fallback           a fallback switch was applied
7    scrub fix          the scrubber corrected a word
8    strobe             a snapshot strobe
9    flywheel           a flywheel strobe
10   copy disagreement  some upset flag rose
11   calorimeter        a bad sample or a calorimeter link loss
12   SpaceWire          the link left Run, a start timed out, a message was abandoned, or the credit timed out
13   time code          a valid time code was taken (a tick)
14   RMAP               an RMAP command ended with a non-zero status, or a header error
===  =================  ======================================================

Requests that meet
------------------

================================================  ====================================================================================
Case                                              Outcome
================================================  ====================================================================================
Commit on the same tick as an accept              The accept opens a window, so the switch waits for the window to close. The record carries the old epoch.
Commit during an arm walk                         Refused (not armed).
Disarm versus the switch                          The switch wins when the disarm's command tick is the decision tick.
Staging write versus the lock                     The lock state on the tick the write is issued decides. A locked write gets ``pslverr``.
Scrubber versus a switch                          The switch drops the scrubber's read-modify-write and any result of a read issued before it.
Scrubber versus an injection or APB access        APB comes first. An injection drops a scrubber read-modify-write in flight.
W1C versus a new interrupt on the same tick       The new interrupt wins and the bit stays set.
APB write versus hardware update                  ``INJ_CTRL[31]`` is cleared by hardware when the injection is done. Other RW registers are written only by APB and the RMAP target.
Strobe versus a snapshot read                     A strobe between two reads of a set mixes intervals. Check ``SNAP_COUNT``.
Strobe versus a ``TIME_LO`` read                  ``TIME_HI`` returns the high half latched by the ``TIME_LO`` read, so the pair is coherent.
Two strobes close together                        Both intervals are kept, one in SNAP_LAST and one in SNAP_PREV.
Injection versus a switch on the same tick         The copy wins over an injection write into active or last-good.
Write or switch versus the refresh                The write, or the switch's load, wins for the copies that it loads. The other copies reload their vote.
One-copy staging write versus a waiting proposal  The proposal takes the vote, so it keeps the word that it read.
Double error versus a pending commit              With last-good valid, the commit is cancelled and a fallback follows.
Rollback versus last-good turning invalid         The rollback is cancelled.
Two switch commands                               Only one switch can be pending. The second is refused.
Bad sample on the tick a sum primitive rises      The bad sample enters the history as the last good sample, so the level follows that value. The bad sample is counted either way.
Link loss during a sum stretch                    The moving sum reads 0 and the level falls, but the stretch runs on to its end, as for a shield channel whose line falls.
Switch changing the thresholds with a pulse on    The level of each aligned tick follows the image of its read tick. A level that the new thresholds raise while the old one was low gives a leading edge and restarts the stretch.
Switch changing ``d`` with a pulse on             The samples that have not passed the old delay are dropped, so the pulse may end early or be lost, and no sample is delayed twice.
Calorimeter reset with a request in flight        The request and its record go ahead. Samples that were already captured still reach the record's energy, and the later ticks of its peak span see the moving sum fall to 0 when the link goes down.
Route change with messages queued                 Each message keeps the route latched at its accept. The new route applies from the first accept after the write takes effect.
Link error during a resend                        The resend is cut like any packet, and the next start resends from the oldest message that the link has not finished.
Link error during ``G``                           The message is not finished and is sent again with every message after it.
Link enable cleared during a packet               The link goes to ErrorReset, the peer ends the packet with EEP, and the message and every other message waiting for the link are abandoned.
FCT that would pass the credit limit              A credit error in Run, which takes the link to ErrorReset.
Packet received while sending                     The received characters take receive credit and are discarded, and the packet is counted. Sending goes on.
Link enable set again after abandons              Abandoned messages are not sent. A message that was accepted while the enable was clear and not yet abandoned when it is set again is sent.
Tick between reads of ``SPW_TC_TIME_LO`` and HI    ``SPW_TC_TIME_HI`` and ``SPW_TC_CODE`` return what the ``SPW_TC_TIME_LO`` read latched, so the three words belong to one tick.
Strobe while a time code waits                    The counter steps, the new code replaces the waiting one, and the replaced code counts as lost.
Link leaving Run with a time code waiting         The code is dropped on the first tick that is not in Run and counts as lost. The counter keeps its value.
``SPW_TC_TX`` written while a time code waits     The waiting code keeps its value. The next strobe steps from the written value.
``SPW_TC_TX`` write on a strobe's access tick     The write wins, and the code queued by the strobe keeps the stepped value.
Time code between two characters of a packet      Sent: the code goes between two N-characters, takes no credit and changes neither the packet nor its guard time. Received: the packet and its count are unchanged.
Time code followed by a parity error              The code changes nothing. The parity error is counted and takes the link to ErrorReset.
APB and RMAP on one register on one tick           The master that did not start the last access goes first, and the other's access starts when the block is free. A read that starts after a write sees it.
APB and RMAP reading a latched pair                Each master has its own latch, so neither tears the other's pair.
Two RMAP transactions reading a latched pair       They share the RMAP latch. Only one incrementing read from the low word is coherent.
APB and RMAP writing ``CFG_CMD`` or ``CFG_KEY``    The commands take effect in the order in which their accesses start, each on the tick after its access tick.
RMAP staging write while staging is locked         Refused like the APB write: the command stops there with status 10.
Command arriving while a reply waits               It waits in the receive queue, and the peer's credit holds it back when the queue fills.
Reply and message both waiting                     They take turns at the packet boundary. A message is never split by a reply.
Link error inside a received command               The queue ends the packet with EEP. A command cut after its header CRC answers status 7, and its reply is dropped if the link is still down.
Link error inside a reply                          The reply is dropped and counted. The command still ends with its own status.
RMAP write of ``RMAP_CTRL``                        Applies from the next packet. The command that writes it is answered under the old settings.
RMAP write clearing the link enable                Takes effect when the command ends, after its reply counts as sent or is dropped.
RMAP write of ``SPW_RATE``                         Takes effect as from APB, so the rest of the reply can leave at the new rate.
================================================  ====================================================================================

Rate monitor
------------

The rate monitor counts, in every snapshot interval, the leading edges of every channel before its mask, for every engine its selections (a formed request that selects the engine, before the prescaler) and its accepts, and the leading edges of the two sum primitives. Counters are 32 bits wide and saturate. Three banks hold the live interval, the last completed one and the one before it, so two strobes close together never lose an interval.

A leading edge on aligned tick ``a`` counts in the interval of the first strobe ``s`` with ``s >= a + 6``. A selection on request tick ``T`` counts in the interval of the first strobe with ``s >= T + 27``, an accept on tick ``A`` in that of the first strobe with ``s >= A``, and a leading edge of a sum primitive on aligned tick ``a`` in that of the first strobe with ``s >= a + 10``.

You read the last completed interval in the ``MON_LAST`` window and the one before in ``MON_PREV``. Word ``i`` of a window holds channel ``i`` for ``i`` below the number of channels, followed by the 16 engine selection counts, the 16 engine accept counts and the edge counts of the low and the high sum primitive. Other words read as zero. A read whose access starts after the strobe tick sees the new interval. A channel word read while two strobes fall within two ticks of the read (one strobe for ``MON_PREV``) can return zero, so check ``SNAP_COUNT`` around a set of reads, as for the snapshot registers.

The noisy-channel detector runs once when ``MON_CTRL`` enables it and once after every strobe while it stays enabled, and turning it off stops a run in progress. A strobe that comes during a run ends it and starts a new one on the new interval. It compares each channel's count in the last completed interval with the threshold of its class, and for every channel above it sets that channel's mask bit in the staging image, in ascending channel order. A threshold of 0 turns the detector off for its class. It never writes the active image, and it waits while staging is locked. Its writes change the staging CRC, so turn it off, or read staging back, before you compute the CRC of an image you are about to arm. ``MON_PROPOSALS`` counts the channels it has proposed, including any whose bit was already set. A proposal that it has counted is written to staging even when a strobe or turning the detector off ends its run, and the proposals of a run that it has not yet counted are dropped.

A run starts on the strobe tick, or on the tick after the access tick of the ``MON_CTRL`` write that enables it. It writes at most one mask bit every 6 ticks, and staging holds each bit from the tick after its write. When nothing else uses staging, a run that starts on tick ``s`` and proposes ``P`` channels writes its last mask bit on tick ``s + 8 + 6P + (N - P) / 8`` at the latest, where the division is rounded down and ``N`` is the number of channels (584 in the large build, 136 in the small one). A run that proposes every channel therefore takes up to 3512 ticks in the large build and 824 in the small one. APB image accesses, monitor window reads, an arm or last-good walk, an injection and the staging lock can delay it further.

