Hawkesbury-DAQ design
=====================

The block processes 16 channels on one 450 MHz clock, four cycles for every
112.5 MSPS sample. We build each per-channel stage once per lane and run the
four channels of a lane through it in turn, one channel a cycle, so there are
four filters, four triggers and four classifiers rather than sixteen. Each
lane turns ADC words into event reports. The reports of all four lanes pass
one pairing and veto stage, are admitted into a shared SRAM buffer by the loss policy,
and leave on a 32-bit AXI4-Stream behind the time, engineering, spectrum and
waveform packets.
Control holds the one configuration struct (``hdq_cfg_t`` in ``hdq_pkg``)
that all units read.

This document describes how the RTL does it. What the block does at its
ports and registers is in the specification (Hawkesbury-DAQ interface
specification), and the numbers below are those of the RTL.

Block diagram
-------------

::

                     hdq_lane (x4, LANE = 0..3)
   adc_data/ovr  +------------------------------------------------------------+
   adc_frame  -->| hdq_lane_in -> hdq_baseline -> hdq_shaper -> hdq_trigger   |
   adc_valid     |      ^              ^     (delay RAM)   gate |  | |  trig  |
                 |      |              +------------------------+  | v        |
                 |      |                       G (shaped) --> hdq_cfd        |
                 |      |                                          | | time   |
                 |      |                               status     v v        |
                 |      |                                 |     hdq_pulse    |
                 +------|---------------------------------|--------|---------+
        hdq_frame_align-+                                    |        | report
                                                             v        v
                                            hdq_pairveto (opens, veto, delay)
                                                             |
   pps_async, utc, hdq_timebase -- time code to the lanes    +--> hdq_feed --> burst_feed
   burst_trigger        |                                    +--> hdq_spectra --> spectrum words to hdq_sched
                        |                                    |    taps, opens of hdq_lane_tap (x4) --> hdq_snap
                        |                                    |      (ring RAM) --> waveform words to hdq_sched
                        |                                    v
                        |                           hdq_sched_admit (4 lanes/cycle)
                        |                                    |  staging FIFOs
                        |  time packet FIFO (32)             v
                        |                   hdq_evbuf (data, link, free RAMs)
                        |                                    |  dequeue ahead (3)
                        v                                    v
                   +-----------------------------------------------+
                   | hdq_sched: time > eng > spectra > waveform >  |--> tdata, tvalid,
                   |            round robin, three word budgets,   |    tlast
                   |            serializer                         |
                   +-----------------------------------------------+
                        ^ engineering words
                   hdq_rates (counters, group latch, snapshot bank)
                        ^ counter reads
   APB4 <--------> hdq_ctrl + hdq_ctrl_config (shadow, pending, active) --> cfg

``hdq_top`` connects the units, synchronizes ``rst_n`` through
``hdq_rst_sync`` and restarts a lane's channels when the lane locks.
``hdq_feed`` takes the reports at admission beside the spectra and drives
``burst_feed``.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Count
     - Job
   * - ``hdq_lane_in``
     - 4
     - port registers, lane delay, polarity, trim, saturation, test pattern
   * - ``hdq_frame_align``
     - 1
     - locks the four lanes onto one sample period
   * - ``hdq_baseline``
     - 4
     - gated block-average baseline and the subtraction
   * - ``hdq_shaper``, ``hdq_shaper_delay``, ``hdq_shaper_fast``
     - 4
     - trapezoid, delay line, fast filters
   * - ``hdq_trigger``
     - 4
     - Schmitt trigger, dead time, hold-off, liveness, report point, pile-up
   * - ``hdq_cfd``, ``hdq_cfd_divide``
     - 4
     - constant-fraction timing and its interpolation
   * - ``hdq_pulse``
     - 4
     - energy, class, payload, event time, event report
   * - ``hdq_lane``
     - 4
     - wraps the six lane stages
   * - ``hdq_pairveto``, ``hdq_pair``
     - 1
     - dual-gain pairing, anticoincidence veto, fixed report delay
   * - ``hdq_timebase``, ``hdq_delay``
     - 1, 2
     - 48-bit sample counter, PPS, UTC, burst packets, time packet FIFO, and
       the UTC and burst delays
   * - ``hdq_feed``
     - 1
     - burst trigger feed and its ``live`` bit
   * - ``hdq_rates``
     - 1
     - counters, counter read port, engineering packet
   * - ``hdq_evbuf``
     - 1
     - 4,096-entry buffer with one linked list a channel
   * - ``hdq_sched``, ``hdq_sched_admit``, ``hdq_sched_fifo``, ``hdq_sched_poll``
     - 1
     - admission, staging, dequeue ahead, priority, budget, serializer
   * - ``hdq_ctrl``, ``hdq_ctrl_config``
     - 1
     - APB4 register file, commands, status, interrupt, shadow and commit
   * - ``hdq_ctrl_apb``, ``hdq_ctrl_irq``, ``hdq_ctrl_scrub``, ``hdq_ctrl_tmr``
     - 1, 1, 1, 234
     - APB access sequence, IRQ_STATUS and IRQ_MASK, scrub order and
       triplicated words, which the burst trigger block uses too
   * - ``hdq_spectra``, ``hdq_spectra_readout``
     - 1
     - energy spectra: integrations, bank contexts, spectrum packets
   * - ``hdq_spectra_lane``
     - 4
     - two spectrum banks a lane and their accumulation
   * - ``hdq_spectra_bin``
     - 8
     - bin map, one in each spectra lane and one a lane in ``hdq_feed``
   * - ``hdq_spectra_decode``
     - 5
     - bank read pipeline of the accumulation and of the readout
   * - ``hdq_ram_sp``, ``hdq_sync``, ``hdq_rst_sync``
     -
     - RAM, synchronizer and reset synchronizer wrappers
   * - ``hdq_secded_enc``, ``hdq_secded_dec``
     - 15
     - extended Hamming code of the buffer and bank words

Slots, phases and the time code
-------------------------------

Inside a lane, slot ``s`` is channel ``4L+s``, and once the lanes are locked
each stage carries the slot of its sample along with it. After lock the slot
at the output of ``hdq_lane_in`` equals the common phase of the time base
(``time_code.phase``), on all four lanes at once, so channels ``s``, ``4+s``,
``8+s`` and ``12+s`` are always processed in the same cycle. The units outside
the lanes rely on this. The veto stage collects the opens of one sample
period from four lanes, and control matches a lane's status to a channel by
its slot.

``hdq_timebase`` counts sample periods at the output of the input stage, so
``time_code.sample_count`` always names the sample that is leaving
``hdq_lane_in``. Each sample takes the low 8 bits of the count along as its
``index``, and later stages find the full event time from the difference
between the count and that index (``hdq_trigger`` does this for the open
sample). Assertions in ``hdq_lane_in`` and ``hdq_baseline`` check the slot
against the phase and the index against the count.

Shared helpers
--------------

Logic that several units need is written once in ``hdq_pkg``. Besides
``merge_bytes`` of the register writes and the payload functions of the pulse
stage, two counting helpers live there. Their widths differ from one user to
the next, and a package function takes no parameters, so each is a static
function of a parameterized class.

.. list-table::
   :header-rows: 1

   * - Helper
     - Result
     - Used by
   * - ``saturating#(WIDTH, ADDEND_WIDTH)::add``
     - ``count + addend``, held at all ones
     - ``hdq_ctrl`` (spectrum overrun and bank error counts), ``hdq_rates``
       (single-error and time-drop counts), ``hdq_burst_count`` (band
       counters)
   * - ``lowest_set#(WIDTH)::index``
     - index of the lowest set bit, 0 when no bit is set
     - ``hdq_sched_poll`` (round robin), ``hdq_spectra_readout`` (next
       channel of the mask)

For example, ``lowest_set#(16)::index(16'h0090)`` is 4, and
``saturating#(8, 3)::add(8'd250, 3'd7)`` is 255.

Lane data path
--------------

A lane is a fixed pipeline. Nothing in it stalls, and each stage passes a
``valid`` bit with each sample, so an invalid sample (lane not locked,
``adc_valid`` low, or test-pattern mode) flows through like any other and is
ignored where it matters.

.. list-table:: Lane latencies
   :header-rows: 1

   * - Stage
     - Module
     - Cycles
     - Note
   * - ADC pins to sample
     - ``hdq_lane_in``
     - 3
     - plus 1 on a lane that is delayed to meet the others
   * - sample to ``bl_sample``
     - ``hdq_baseline``
     - 2
     - subtraction on the registered sample
   * - ``bl_sample`` to ``shaped``
     - ``hdq_shaper``
     - 9
     - delay line, two-stage multiply, split 40-bit add
   * - ``shaped`` to status and gate
     - ``hdq_trigger``
     - 4
     - gate goes back to the baseline, status to control and rates
   * - ``shaped`` to ``trig``
     - ``hdq_trigger``
     - 5
     -
   * - ``trig`` to report
     - ``hdq_pulse``
     - 4
     - ``PULSE_LATENCY`` in ``hdq_pkg``
   * - ``shaped`` to event time
     - ``hdq_cfd``
     - 8
     - beside the trigger, meets the last pulse stage
   * - lane report to admission
     - ``hdq_pairveto``
     - 9
     - pairing as the report enters, fixed delay so that the veto verdict is ready
   * - report to decision
     - ``hdq_sched_admit``
     - 1
     - all four lanes in one cycle

Added up, the slot ``s`` word of sample ``n`` is sampled at port cycle
``M(n) + s``, its trigger status leaves at ``M(n) + s + 18``, and an event
with report point ``R`` is decided at admission in cycle ``M(R) + s + 33``.

Input (``hdq_lane_in``)
~~~~~~~~~~~~~~~~~~~~~~~

The ADC word is registered at the port and then goes through a short delay
chain. ``lane_delay`` from the frame lock picks the tap (0 or 1 cycle), so the
lanes leave this stage aligned. The slot counter is forced to 0 in the cycle
that ``lane_locked`` rises and runs freely after that. With the slot known,
the stage reads the channel's ``invert`` and ``trim``, inverts the 14-bit code
(``~code`` is ``16383 - code``), adds the signed trim into a 16-bit sample,
and flags saturation on ``adc_ovr`` or a full-scale corrected code.

A word is valid while the lane is locked. At a REALIGN, ``lane_locked`` falls
while the words that the port took before the command acts are still in the
delay chain, one cycle of them on an undelayed lane and two on a delayed one,
so we hold the lock for the words one or two cycles longer. The hold takes
the lane delay of the cycle before, because a lock decided in the cycle the
REALIGN acts loads the new delay one cycle before the last held word of a
delayed lane passes. The rise is not delayed.

``CTRL.ACQ_EN`` is also taken here and travels with every sample as its
``acq`` field, through the baseline and the shaper to the trigger, like
``valid``. The stage keeps the value of the last three port cycles and gives
all four samples of a period the value of the port cycle before the period's
latest marker, so a write acts from the first period that starts after the
cycle following it. The history runs by cycle rather than by slot because the
slot count jumps at a lock. No later stage needs to know its own latency for
this, and a change of pipeline depth between the input and the trigger leaves
the rule as it is.

In test-pattern mode each slot remembers the code it expects next (previous
code plus one) and raises ``pattern_error`` for one cycle on a mismatch. The
first sample after the mode is switched on only arms the check. Samples of a
lane in test-pattern mode leave as invalid.

Frame lock (``hdq_frame_align``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Lock runs once after reset and again on every REALIGN. The state machine
waits for a cycle with ``adc_valid`` high on all four lanes (``LOCK_WAIT_VALID``),
then notes the cycle phase (a free-running 2-bit count) of each lane's first
marker (``LOCK_COLLECT``). When all four are in, it looks for a phase ``p``
such that each lane sits at ``p`` or ``p+1``. If one exists, the lanes at
``p`` get ``lane_delay`` 1 when some lane is at ``p+1``, and the latest phase
defines slot 0. If the markers span more than two phases, all four
``align_error`` bits are set and collection starts over with the next
markers.

In ``LOCK_ARMED`` the block waits until slot 0 of the first locked sample sits
in the input stage's last register and then raises ``lane_locked`` on all
lanes together and ``frame_locked`` for the time base. From then on a marker
at a phase other than its lane's recorded one sets that lane's
``align_error`` bit. The lane keeps its lock.

``frame_phase`` is the common phase at the input stage's output, and
``frame_end`` marks the last cycle of every sample period. Both follow the
grid in use, which takes the new latest phase only in the cycle that
``lane_locked`` rises, when slot 0 of the new grid's first period sits in the
input stage's last register. Until then the old grid keeps its period
boundaries, so its last period lasts one to four cycles and ends just before
the new grid starts, as Frame lock in the specification requires. The phase is
worked out one cycle ahead, so ``frame_end`` comes from a register, and the
time base ends its periods on ``frame_end`` because a cut period never shows
phase 3. For example, with old periods starting at port cycles ``4j + 2`` and
the new grid at 5087, port cycles 5082 to 5085 are one period with phases 0
to 3, 5086 is a period of one cycle, and 5087 starts the new grid at phase 0
with the next index.

For example, with lanes 0 and 1 marking at phase 3 and lanes 2 and 3 at phase 0,
``p`` is 3, lanes 0 and 1 get ``lane_delay`` 1, and slot 0 follows the phase-0
markers of lanes 2 and 3.

Baseline (``hdq_baseline``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel sums its samples in blocks of ``2^B`` that start at indices that
are a multiple of ``2^B`` (``B`` from 3 to 6). A block cannot be judged when
its last sample passes, because the trigger's verdict on that sample (the
``gate``) comes back 13 cycles after it left the baseline. We therefore keep
two block records per channel, the one being summed and the one waiting for
its last gate. The gate side marks a record gated, in hold-off or discarded
as the gates of its samples come back, and the gate of the last sample
decides it. A block is also dropped when a sample is saturated or invalid or
the indices skip.

Gates come back one per valid sample and in sample order, so we count per
channel the gates still due (``gates_due``). A new block records that count
as ``stale`` and lets that many gates pass before it takes any, since they
belong to samples before its first. This matters after a TIME_SET load that
moves the index back onto the start of the block in progress: the samples
just before the load have the same indices as the new block's first ones,
and their late gates must not mark it. A new block also goes into the record
of the block it cut rather than into the one still waiting for its last gate.

Decided blocks go through a seven-stage window pipeline that handles one
channel a cycle:

1. Read the window occupancy and the block about to leave.
2. Decide acceptance (normal, or while the window refills) and form the
   change of the window sum.
3. Add it to the window sum (22-bit block sums, eight blocks a channel).
4. Form the target ``sum >>> (B - 1)`` and the level plus and minus one slew
   step.
5. Compare the target with both.
6. Pick the new level (target, or a slew-limited step in recovery).
7. Round the level to the integer baseline and update ``settled``.

The level is 20 bits, 16 integer and 4 fraction. Recovery starts when a
hold-off ends and ends at the first accepted block whose step is within the
slew limit.

The level in use is switched only at block starts. A block's result may be
used from ``4 * (2^B + 1)`` cycles after its last sample entered, which is
the start of block ``j+2`` when no load moved the index. The completing
sample stamps that cycle (``ready_at``) into the record from a free-running
cycle count, and the decision carries it down the window pipeline. When the
rounded level is written, a per-channel countdown (``wait_left``) is loaded
with the cycles still to go, and until it runs out block starts are offered
the level and ``settled`` from before that decision (``level_prior``). The
earlier decision may always be used, because completed blocks lie at least
``2^B`` periods apart. The decision itself is ready long before, since the
shortest wait is 36 cycles and the gate comes back 13 cycles after the
sample left, and an assertion checks that no decision is later than its
``ready_at``. The subtraction ``y = clip16(x - level)`` works on the
registered sample and leaves with the sample's ``settled`` flag.

A restart (``ch_restart`` from control or from a relock) drops all blocks
not yet decided and clears the window with the channel's next gate. A forced
close sends ``reacquire`` with the gate, which does the same. While the window
refills, blocks are accepted whatever the trigger state, the level in use is
held, and ``settled`` is low. The eighth block moves the level to the target
at once.

Shaping (``hdq_shaper``)
~~~~~~~~~~~~~~~~~~~~~~~~

The shaper computes, per channel, ``d = y(n) - y(n-k) - y(n-l) + y(n-k-l)``,
``p += d`` and ``s += p*2^F + M*d`` with ``l = k + m``. Its stages are:

.. list-table:: Shaper stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - register the sample and the channel's settings, count samples since
       the restart, enable only the taps that reach back to or after it
   * - 2, 3
     - delay line (``hdq_shaper_delay``) gives the three taps, fast filters
       (``hdq_shaper_fast``) give ``fast`` and ``fast_sum``
   * - 4
     - ``d`` (18 bits), and the channel's ``p`` is read
   * - 5
     - ``p + d`` written back (24 bits), and ``M*d`` as four 4 x 18 digit
       products
   * - 6
     - the digit products summed into a low and a high half of ``M*d``,
       ``p << F``
   * - 7
     - low 20 bits of ``p*2^F + M*d``, with the two halves of ``M*d`` as two
       rows so that no full product is ever summed, and the channel's low half
       of ``s`` is read
   * - 8
     - low half of ``s`` written back, high half of the step, high half of
       ``s`` read
   * - 9
     - high half of ``s`` written back, ``trap`` leaves

A 40-bit add fills a whole clock period, so both 40-bit adds are split into
20-bit halves with the carry registered between them. ``s`` is kept modulo
2^40, so the integrators never drift and the arithmetic is exact.

A sample on ``bl_sample`` in cycle ``t`` is on ``shaped`` in cycle ``t + 9``
with the same slot, index, valid and saturation. A ``ch_restart`` pulse for
slot ``s`` in cycle ``t`` takes effect at the first sample of that slot on
``bl_sample`` in cycle ``t`` or later, so one of the cycles ``t`` to ``t + 3``.
That sample is the first of the new history and all earlier samples count
as 0. For example, if ``bl_sample`` carries slot 1 of sample ``i`` in cycle
``t``, a pulse for slot 3 restarts channel ``4L+3`` at sample ``i`` and a pulse
for slot 0 restarts channel ``4L+0`` at sample ``i + 1``. The first sample of
each channel after reset, and any invalid sample, restart it too. With
``r`` the restart sample, ``shaped.settled`` is set from sample ``r + 2k + m``
on, and only while the baseline is settled as well.

The fast filters keep the last seven samples of each channel in flops, two
copies (one on the trigger input, ``x`` in FIXED mode and ``y`` otherwise, one
always on ``y`` for timing). Stage 2 forms pair sums, and stage 3 picks the sum
of ``2^S`` samples. The trigger's copy is shifted right arithmetically, which
is the floor of the mean, and the timing copy leaves as the sum ``G`` (19
bits), with the sample's ``S`` and restart flag beside it.

Delay-line schedule
~~~~~~~~~~~~~~~~~~~

Each lane keeps the samples of its four channels in one 256 x 128 one-port
RAM. A word holds eight consecutive samples of one channel, so a channel has a
ring of 64 words (512 samples), against a longest delay ``2k + m`` of 384.
The ring position ``n`` steps once a sample period, and the four channels of
the lane share it.

Every sample makes at most one RAM access, chosen by ``n mod 8``:

.. list-table::
   :header-rows: 1

   * - ``n mod 8``
     - Access
   * - 7
     - write the word that this sample completes, from the assembly flops
   * - 1, 3, 5
     - read one word for the tap ``y(n-k)``, ``y(n-l)`` or ``y(n-k-l)``
   * - 0, 2, 4, 6
     - none

That is 4 writes and 12 reads in 32 cycles, half of what the port can do.
The access reaches the RAM four cycles after the sample entered the shaper,
and read data lands in the tap's window one cycle later.

Each tap keeps the last two words it read in flops, one per word parity. For
a tap of delay ``D`` we take ``E = max(D, 16)``, and the read at position
``n`` fetches word ``(n + 8 - E) / 8``, which is in place by the next sample.
The word being filled and the word before it stay in the write-assembly flops
(one buffer per word parity), and a tap whose sample lies in one of them
(``D <= n mod 8 + 8``) takes it from there. That is what lets short rises
work. Without the assembly flops a rise of 16 or less would, at some
positions, find only a word written 512 samples earlier.

Take ``k = 32``. The tap reads at positions ``8j + 1``. The read at
position 193 fetches word 21 (samples 168 to 175), which serves samples 200
to 207, and the read at 201 fetches word 22 (samples 176 to 183) for samples
208 to 215. Word 22 was written at position 183, well before the read.

The argument that each tap is served, at all rises from 1 to 128 and all
flat tops from 0 to 128, is written out in the comment block of
``hdq_shaper_delay``. In simulation the module also shadows each stored
sample with its sample number and asserts that each enabled tap holds exactly
the sample ``D`` positions back.

Trigger (``hdq_trigger``)
~~~~~~~~~~~~~~~~~~~~~~~~~

The trigger works on one sample a cycle in five steps: an input register, a
read stage that fetches the channel's state and settings, S0 (compares), S1
(decisions) and S2 (next state, written back at the end of the cycle). The
write-back lands in the cycle before the slot's next sample is read, so no
state is forwarded.

S0 compares the fast filter with ``THR_HI`` and ``THR_LO``, the run count
with ``RISE_QUAL`` and ``FALL_QUAL``, and the ages with the dead time,
hold-off, maximum duration, peak delay and pile-up window. S1 decides the
rise run, the fall run, the close (normal or forced), liveness, idleness,
rising crossings and the report. The trigger keeps running through dead time,
so a pulse that starts in dead time holds the channel dead until it closes.

A sample is live when the channel is acquiring, settled and not restarting,
the trigger is closed, the sample is not above ``THR_HI``, and the channel is
outside dead time, hold-off and any pending report. A restart request, a
forced apply and a forced close set ``restarting``. The next three samples
were already on their way when the front end restarted or emptied its
baseline window, so they still carry the settled flag from before, which may
belong to an earlier restart that is just settling. ``restart_hold`` keeps
``restarting`` set over them, and after that the first sample that is not
settled clears it. For example, a take at ``n`` whose front end restarts at
``n + 4`` keeps ``n + 3`` dead even when an earlier restart settles there.
An open becomes an event
when its first rise sample met all of these conditions but the
threshold (``candidate_live``). A
forced apply from control closes an open event with FORCED and clears the
channel's event state in the same step.

The report of an event leaves at the first sample where the event is closed
and its age ``n - o`` has reached ``PEAK_DELAY + PILEUP_GUARD``,
``VETO_WINDOW + RISE_QUAL - 1`` (a CPD open is seen only once its rise
qualifies), ``RISE_QUAL - 1 + PAIR_REACH`` (16, so a pair partner has
qualified) and ``CFD_WINDOW + 1``. S0 forms the four reaches and S1 compares
the age with each of them in parallel. The trigger also marks the open record (``record_start``,
the trapezoid of the sample before ``o`` is kept) and the flat-top sample
(``peak``, at ``n - o = PEAK_DELAY``) for the pulse stage.

Pile-up is found here because it shares the trigger's counters.
``since_cross`` counts samples since the last rising crossing (armed again by
a sample below ``THR_LO``), which gives the crossings before the open, and the
record's age gives those after it. A restart request from control re-arms in
the sample that takes it, ``n + 1`` for a set applied at ``n``, three samples
ahead of the filter restart, because the request reaches the trigger then and
the filters' own restart mark is also raised by gaps, which must not re-arm.
A forced apply blocks every threshold decision of its sample ``a``, so ``a``
is no crossing and an early report's flag holds the crossings up to
``a - 1``.

The gate to the baseline is high for a saturated sample, a sample that is not
idle, and the ``NORMAL_DEADTIME`` samples from a fall start on
(``guard_left``), which covers the undershoot after every close. A close
loads what is left of its own guard after it, ``NORMAL_DEADTIME - FALL_QUAL``
when a fall run qualifies and ``NORMAL_DEADTIME - 1`` when it is closed by
force, unless the count still running is longer. The guards of all closes
therefore add up, and a close after a take of a shorter ``NORMAL_DEADTIME``
keeps the earlier guard. S0 works out both lengths and S1 compares, so S2
selects from flops. Status and
gate leave from the S2 register, so control can apply a new set before the
slot's next sample reaches the read stage.

Pulse (``hdq_pulse``)
~~~~~~~~~~~~~~~~~~~~~

The pulse stage keeps three 40-bit trapezoid values and the open time per
channel: the latest, the one before the open and the one at the flat-top
sample. At the report it takes the difference modulo 2^40 over two stages
(20-bit halves), shifts it by ``ENERGY_SHIFT`` and clamps it to 16 bits. The
payload is that energy for NORMAL, and the compressed energy
(``compress_energy`` in ``hdq_pkg``) with ``duration >> 4`` for the other
classes. The class follows
Table 1 of the GECAM reference ("The SiPM Array Data Acquisition Algorithm
Applied to the GECAM Satellite Payload", section 3.2). A forced apply can
report before the flat-top sample, and then the latest trapezoid stands in
for it. Such a report leaves with ``early`` set in ``hdq_report_t``. Only
assertions read that bit, so synthesis removes it. In its last stage the
report takes its time from ``hdq_cfd``: the crossing's time and fraction, or
the open sample with fraction 0 and NO_CFD.
An assertion there checks that time tags never decrease within a channel.

Constant-fraction timing (``hdq_cfd``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CFD works on the moving sum ``G`` that ``hdq_shaper_fast`` forms before
its shift, so it keeps the low bits that the trigger's mean drops. The shaper
hands ``G`` over on ``shaped`` with the sample's filter width ``S`` and its
restart flag. The CFD reads ``CFD_DELAY``, ``CFD_FRACTION``, ``CFD_ARM`` and
``CFD_WINDOW`` in the cycle in which the trigger reads its own settings for the
same sample, so a set applied at sample ``n`` acts from ``n + 1`` here as well,
and nothing in the CFD ever restarts a channel.

.. list-table:: CFD stages (cycles after ``shaped``)
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - C1
     - 1
     - settings, and ``G(n - D)`` from the channel's history of 15 sums
       (emptied by a restart)
   * - C2
     - 2
     - ``b(n) = 8 G(n - D) - F G(n)`` (23 bits) as one four-operand sum,
       ``-CFD_ARM``, and the channel's previous ``b`` is read
   * - C3
     - 3
     - channel's arming bit and samples since the last saturated sample are
       read and written back, previous ``b`` written; crossing, arming, and
       the divider's operands ``-b(n0 - 1)`` and ``b(n0) - b(n0 - 1)``
   * - D1 to D4
     - 4 to 7
     - restoring division (``hdq_cfd_divide``), one quotient bit a stage
   * - E
     - 8
     - channel's latest crossing and event crossing are read and written
       back, and the report's time goes to the pulse stage

``F * G`` is the sum of ``G``, ``2 G`` and ``4 G`` as the bits of ``F``
select them, so ``b`` is one carry-save tree and one 23-bit adder in C2. C1
holds only the history and settings multiplexers, and the previous ``b`` is
read a stage ahead of C3's subtraction to keep the slot decode off it. The
divider takes an operand pair every cycle, whether the sample crosses or not,
so it needs no handshake and every crossing of every slot is interpolated.
Its operands carry a tag (valid, slot, restart, crossing, window) through the
four steps. A crossing whose span ``n0 - D - 2^S`` to ``n0`` holds a saturated
sample disarms like any other but is not marked as a crossing for the event
stage. The span is checked against a count of sample periods since the last
saturated sample, which saturates above 23 (``D + 2^S`` at most).

The event stage sees the trigger's marks of the same sample (the open,
``record_start``, the qualification of an event, ``event_open``, and the
report, with ``report_early`` for one sent by a forced apply), three cycles
after ``trig``. At an open it takes the latest crossing if it lies at most
``W`` valid samples back. Up to the qualification each new crossing within
``W`` of the open replaces it, and after the qualification only the first
crossing up to ``o + W`` is taken. A report forgets the latest crossing, so the
next event never takes a crossing at or before this report point. A restart
disarms in C3, forgets the latest crossing and, up to the qualification, the
event's crossing too.

The event stage runs in the cycle in which the pulse stage's last step holds
the same sample, and the divider's result for that sample arrives in the same
cycle. A report at ``o + W + 1`` therefore has the fraction of a crossing at
``o + W`` with a sample to spare. An early report by a forced apply comes in
the sample that carries the apply and takes the event state from before that
sample, so it uses crossings up to the apply's sample, all of them
interpolated. Take ``D = 4``, ``F = 4``, ``S = 0`` and a step of 1,000 at
sample ``s``: ``b`` is -4,000 from ``s`` to ``s + 3``, which arms, and 4,000
at ``s + 4``, so ``r = floor(16 * 4000 / 8000) = 8`` and the time is
``s + 3`` and 8/16.

Channel-state register files
----------------------------

Every per-channel loop closes within the four cycles of a sample period. The
state sits in four-entry arrays indexed by slot, read one stage ahead of the
stage that updates it and written back before the slot comes round again.

.. list-table::
   :header-rows: 1

   * - Module
     - State per channel
     - Read
     - Written
   * - ``hdq_lane_in``
     - expected test-pattern code
     - input stage
     - same cycle
   * - ``hdq_baseline``
     - two block records, window of 8 block sums, window sum, level,
       recovery, settled, level in use
     - one cycle before the block add, and in window stages 1, 2 and 4
     - next cycle, and in window stages 3, 6 and 7
   * - ``hdq_shaper``
     - ``p``, low and high halves of ``s``, age since restart, fast-filter
       history
     - stages 3, 6 and 7
     - stages 5, 8 and 9
   * - ``hdq_shaper_delay``
     - two assembly words, two window words per tap
     - stage 3
     - stages 3 and 5
   * - ``hdq_trigger``
     - ``chan_state_t`` (runs, ages, hold-off, guard, pending report,
       pile-up flags, crossing counter)
     - read stage
     - end of S2
   * - ``hdq_pulse``
     - latest, base and peak trapezoids, open time
     - P0
     - P0
   * - ``hdq_cfd``
     - history of 15 ``G``, arming bit, previous ``b``, samples since the
       last saturated sample
     - C1, C2 (previous ``b``) and C3
     - C1 and C3
   * - ``hdq_cfd``
     - latest crossing (time, fraction, age), event search (phase, age since
       the open, crossing found, time, fraction)
     - E
     - E

The baseline window pipeline holds up to seven channels at once, and its
stages never touch the same channel's window in overlapping cycles because a
channel decides at most one block every 32 cycles.

Pairing and veto (``hdq_pairveto``, ``hdq_pair``)
--------------------------------------------------

Both rules work per sample period. During the four cycles of a period
``hdq_pairveto`` collects the Schmitt opens and event opens that the four lanes
report in their status. The period ends when the sample index on lane 0's
status changes, which is the cycle after the last slot's status (port cycle
``M(q) + 22``), and in that cycle (``period_done``) the opens go to the veto
and to the pairing unit, which both take their settings then. The index runs
on the time base whether the samples are valid or not, so a period ends even
while every lane is invalid, and the veto's ages and countdowns and the
pairing window count sample periods, as the specification's sample indices
do. Reports then pass
the stage in three steps: the pairing unit marks each report in the cycle it
enters (``M(R) + s + 23``), the report waits in an 8-cycle delay line, and in
the last cycle (``M(R) + s + 31``) it is absorbed, flagged or discarded and
registered towards admission.

Pairing. ``hdq_pair`` keeps one record per channel for the event that awaits
its report:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``pending``
     - the event has qualified and its report has not entered yet
   * - ``age``
     - sample periods since it qualified, saturating at 16
   * - ``matched``, ``partner``, ``high_gain``
     - the match, the partner's channel number and the channel's role in it
   * - ``decided``, ``keep``
     - the partner's report came first, and whether this report is kept

In the ``period_done`` cycle each new event writes its channel's record. The
pair settings of that cycle are ORed into a per-channel view (in a pair,
partner, role), which is safe because a legal set names a channel once, and a
new event matches when its partner has a new event in the same period, or a
pending, unmatched record younger than ``PAIR_WINDOW`` periods. The partner's
record then takes the match too. Records age at every ``period_done``. From
then on the match lives only in the two records, each holding the other's
channel number, so a COMMIT that disables or renames the pair in mid-pulse
changes nothing until both reports have passed, and a new pair that reuses a
channel finds that channel's record busy and does not match it.

A report enters one cycle after it leaves the lane. If its record is matched
and undecided it is the first report of the pulse. It decides the gain from
the high-gain channel's saturation at the report's own sample: the unit keeps,
for every channel, ``event_saturated`` from the trigger status of its last
four samples, indexed by the two low bits of the sample index, and the report
looks it up with its own lane's status index of five cycles earlier. Invalid
samples repeat the last valid value, as the trigger holds its state. The first
report writes the outcome into its partner's record, and the second report
just reads it. A tie needs no special case: two reports of one match in one
cycle have the same report point, so both look up the same sample and agree.
A record is cleared as its report enters, and the channel's next event can
only qualify in the next sample period, which is written four cycles later, so
one record per channel is enough.

Each report leaves the unit with three bits (``absorb``, ``paired``,
``gain_low``) that travel down the delay line beside it. Matching needs every
partner within the window to have qualified before the first report enters.
The report point lies at least ``q + 16``, and an assertion checks that a
report not marked early never enters with a record younger than 16 periods.
A forced apply can report earlier. Its record is cleared as the report enters, and a
report that enters in the match cycle itself is left out of that match, so an
event whose report point lies before the partner's qualifying sample ``q``
is never matched, and one at ``q`` or later is.

Veto. At the end of the period each channel's ``since`` counter (11 bits,
saturating) restarts at 0 on an open or counts up. The CPD view of it is kept
only for channels that are in ``CPD_MASK`` and enabled. A two-stage minimum
tree finds the nearest CPD open. Each channel holds two verdict entries and a
countdown. An event open writes the next entry with ``since <= VETO_WINDOW``
for the nearest CPD and starts a countdown of ``VETO_WINDOW`` periods, during
which any CPD open sets that entry. Each report reads the oldest entry when it
leaves the delay line, absorbed reports included, so the entries stay in step.
With RISE_QUAL of 1 or 2 the channel's next event can open before the previous
report has passed the delay line, which is why one entry is not enough; a third
open can only come after the first report has read its entry. A report that
enters the stage stops its event's countdown after the update of its report
point's period (one more update passes on slots 0 and 1, whose reports enter
before that update). Only a report sent early by a forced apply still has a
countdown running then, so for it exactly the CPD opens up to its report point
count. An assertion checks that every other report, a close at
``MAX_DURATION`` included, finds its countdown ended.

Output. An absorbed report is dropped and counted in ``merged_inc`` and never
in ``vetoed_inc``. Any other report carries PAIRED and GAIN_LOW from the
pairing unit, and if it is vetoed and outside the mask it gets the VETO flag or,
with ``VETO.ACTION`` set, is dropped, and either way ``vetoed_inc`` counts it.
Both counts reach the counters three cycles later.

Opens are matched, and vetoed, by the period in which they qualify, not the
period of their first sample. That is the same rule as the specification's
when both channels use the same ``RISE_QUAL``.

.. list-table:: Pairing cycle budget (port cycles)
   :header-rows: 1

   * - Cycle
     - Step
   * - ``M(q) + 18 + s``
     - trigger status of sample ``q``, slot ``s``
   * - ``M(q) + 22``
     - period taken, pair settings and window sampled, match, records written
       at the end of the cycle
   * - ``M(R) + 18 + s``
     - status of the report sample, its saturation stored
   * - ``M(R) + 23 + s``
     - report enters, gain decided, partner's record written
   * - ``M(R) + 31 + s``
     - absorbed, flagged or discarded, ``merged_inc`` and ``vetoed_inc``

The longest new paths end at the records. From the settings they run through
the per-channel view and the partner's 16-to-1 select into the match, and from
a report as it enters through the 4-to-1 record select, the saturation lookup
and the decode of the partner's channel into the record write enables.
They meet the clock in the synthesis of the whole instance (``make synth``),
whose slack the README gives.

Time base (``hdq_timebase``)
----------------------------

The 48-bit sample counter starts at the first locked period and increments
in the last cycle of every period (``frame_end``). Incrementing past a PTime of all ones
queues a carry packet, and so does a TIME_SET. The command waits
PORT_LATENCY cycles in ``set_delay``, because the time code runs that far
behind the ports, and takes ``TIME_LOAD`` at the next period end after that,
which is the first period starting two port cycles after the write. The count is one 48-bit add, alone in its stage.

The period start in the time code (``sample_start``) is the registered period
end. A period that a relock cuts short has an index of its own, and since the
millisecond grid, the spectrum lengths and the snapshot unit count period
starts, they count it too.

``pps_async`` goes through ``hdq_sync`` (two flops) and an edge detector. The
edge and the UTC strobe are then delayed (one and three cycles) until the
time code names the port cycle of their sampling edge, and the packet takes
the count and ``4 * phase`` as fraction. The PPS period counter counts cycles between edges and gives 0 for
the first edge after reset. A burst trigger is ANDed with ``BURST_EN`` at the
port and then runs down the same three-cycle delay as a UTC strobe, its
fields beside it, so a burst packet is stamped exactly as a UTC packet of the
same port cycle would be. Both delays are ``hdq_delay`` instances, in which
each stage loads its data only when the stage before it holds a strobe, and
every flop is cleared in reset.

Each cycle's carry, PPS, UTC and burst packets are registered together and
written into the 32-entry FIFO in the next cycle, carry first, then PPS, UTC
and burst, at the write pointer and the three places after it. Nothing waits
in front of the FIFO, so UTC strobes in consecutive cycles all get their
packets. A packet is taken when the free places outnumber the packets staged
ahead of it, and the rest are dropped; ``time_fifo_drops`` gives their number
(0 to 4) in that cycle so that the error counter counts each. The FIFO is
32 x 88 bits of flops with four write ports and gives the scheduler one word
a cycle (1 word for carry, 3 for PPS, UTC and burst).

Burst feed and trigger (``hdq_feed``)
-------------------------------------

The instance's side of the burst trigger is small. A copy of every report
that counts in FLUX goes out on ``burst_feed``, a ``live`` bit tells the
burst block whether the counts still mean what they meant, and a trigger
coming back becomes a time packet.

``admit_report`` reaches ``hdq_top`` one cycle before the admission decision,
and FLUX and the spectra both count from it. ``hdq_feed`` registers each
lane's report in its admission cycle ``A``, keeping only slot, VETO flag,
class and energy, and runs it through its own ``hdq_spectra_bin`` with the
channel's map from ``cfg.sys.spec.bin_map``. That is the active map, which a
COMMIT changes in the cycle after the access, and not the map latched by a
spectrum integration. The bin stage subtracts the offset in cycle ``A`` and
shifts and range-checks in ``A + 1``, ahead of the port register, so an entry
shows at the port in ``A + 2`` (``BURST_FEED_LATENCY``). The VETO flag rides
in the bin stage's bank tag, which the spectra use for the bank. Assertions
check each entry against the report three cycles earlier and the map two
cycles earlier, and ``hdq_top`` checks that an entry shows one cycle after
each FLUX increment of its channel and at no other time.

``live`` is two flops. The first registers the AND of ``ACQ_EN``, the four
``lane_locked`` bits, the four ``adc_valid`` port bits and no
``TEST_PATTERN`` bit, cleared by any ``settings_take`` (a channel taking lane
settings that differ from its old ones) or by ``feed_change``. The second is
the port register, so ``live`` describes the cycle two before it. Control
raises ``feed_change`` in the cycle after a COMMIT whose system settings
differ from the active ones in the bin maps, the pairs, ``PAIR_WINDOW``,
``CPD_MASK`` or ``VETO.ACTION``. It compares the composed shadow set with the
active one in the COMMIT cycle and registers the result, as ``take_changes``
is prepared for the channel takes. While reset is asserted every feed flop
is 0.

``burst_trigger`` is taken at the port twice. ``hdq_ctrl`` registers its
valid bit and counts it, a cycle later, into the saturating 16-bit
``BURST_COUNT`` and ``IRQ_STATUS.BURST``, whatever ``BURST_EN``.
``hdq_timebase`` gates it with ``CTRL.BURST_EN`` of the same cycle and queues
the packet (see Time base), whose last word holds the number, level, range
and instance mask. Nothing in the instance reads the fields, so a pulse in
every cycle gives a packet every cycle until the FIFO is full, and the rest
are dropped and counted like any time packet.

Event buffer (``hdq_evbuf``)
----------------------------

The buffer holds 4,096 events of 64 bits, one linked list a channel, in three
one-port RAMs: data (4,096 x 72), link (4,096 x 18, the next address with its
code) and free (4,096 x 18, a circular FIFO of free addresses). Head, tail
and count of each list are flops. Each count works out its own increment and
decrement, and each head its code word, ahead of the request, so the late
enqueue and dequeue channels only pick a result.

Two-cycle frame
~~~~~~~~~~~~~~~

``odd_cycle`` toggles every cycle. The even cycle is the enqueue slot and the
odd cycle the dequeue slot, so each RAM sees at most one access a cycle.

.. list-table::
   :header-rows: 1

   * - RAM
     - Even cycle (enqueue)
     - Odd cycle (dequeue)
   * - data
     - write the event at ``next_addr``
     - read the head
   * - link
     - write ``next_addr`` at the old tail (list not empty)
     - read the head's link (more than one entry)
   * - free
     - read the next free address (prefetch)
     - write the dequeued head address (push)

The head of the free FIFO is prefetched into ``next_addr``, so an enqueue never
waits for a read. A dequeue response (event, channel, uncorrectable flag)
comes two cycles after the request, and the head pointer moves when the link
word arrives one cycle after the request. This gives one enqueue and one
dequeue every two cycles, which keeps a two-word event packet a cycle on the
stream.

SECDED
~~~~~~

Every RAM word is an extended Hamming code, stored as ``{overall parity,
check bits, data}``: 64 + 7 + 1 = 72 bits for data and 12 + 5 + 1 = 18 bits
for links and free addresses. The decoders sit right after the RAM outputs.
A single-bit error is corrected, and ``single_errors`` gives the number of
words corrected in the cycle (up to two, data and link of one dequeue). A double-bit
error in data marks the response uncorrectable, and the scheduler counts that
event in LOST. A double-bit error in a link or free word empties all lists
and rebuilds the free FIFO (``list_reset``), as a flush does.

Rebuild and flush
~~~~~~~~~~~~~~~~~

After reset, a flush or an uncorrectable pointer, ``rebuilding`` writes
address ``i`` into free entry ``i`` for ``i`` = 0 to 4,095, one a cycle, and
``ready`` stays low for those 4,096 cycles. List counts are cleared at once,
and the stale heads and tails are never read because the counts gate them.
In simulation and in the proofs an ownership model tracks each address as
free, prefetched or in one channel's list and asserts that no enqueue, dequeue
or prefetch breaks that.

Admission (``hdq_sched_admit``)
-------------------------------

The four lane reports from the veto stage are registered and decided in the
next cycle. A channel lives on one lane, so there is at most one report per
channel per cycle, and only the buffer-wide counts are shared between lanes.
We keep all per-channel figures as a registered base plus a one-bit
correction for this cycle's admission, worked out a cycle ahead as if nothing
were admitted:

* ``resident`` (FLUX - LOST - SENT), with the sends, drops and flush losses of
  the cycle already taken off.
* ``unmet``, the reserve still missing (``max(0, MIN_RESERVE - resident)``).
* ``excess`` over ``SHARE``.
* The drop key ``(draw + 1) << RAMP`` for the channel's next LFSR draw.
* ``free`` and ``margin = free - sum of unmet`` for the whole buffer.

In the decision cycle, lane ``i`` is admitted when the buffer is ready and no
purge runs, the random drop does not take it (``key <= excess << 8``, which is
``draw < (excess << 8) >> RAMP``), ``free`` exceeds the admissions of lanes
before it, and either its channel is under reserve or ``margin`` exceeds the
earlier admissions that were above reserve. The lanes are chained only
through these small counts (0 to 3), never through a wide add.

For example, ``free`` is 10 and the unmet reserve of all channels is 9, so
``margin`` is 1. Lanes 0 and 2 carry reports of channels above their reserve,
lane 1 of a channel under it. Lane 0 is admitted (``margin`` 1 > 0), lane 1 is
admitted under its reserve (``free`` 10 > 1), and lane 2 is not (``margin`` 1
is not above 1) and counts in LOST.

Each channel's 16-bit Galois LFSR (taps ``0xB400``) steps once per report of
its channel that reaches admission and is reseeded with
``LFSR_SEED ^ 0x1111 * channel`` (1 when that is 0) when ``LFSR_SEED``
changes. The counter increments (FLUX, LOST up to 3, SENT, class and pile-up)
leave registered one cycle after the decision.

The decision is the instance's tightest logic, so nothing after the reports
arrive waits for a carry chain. ``margin`` is kept as two rows from a tree of
3:2 compressors, with the drains as a row of their own that joins the tree a
few levels down. Each ``margin > k`` for the earlier admissions ``k`` is
compared from the two rows against every threshold the one-bit corrections
can shift it to, and the corrections only pick a result. Each lane has a
verdict ready for every pattern of earlier admissions, and the earlier lanes'
verdicts pick it. Synthesis builds plain adds and compares here as ripple
chains, so the module writes its adds and compares with a prefix carry.

An admitted event enters its lane's staging FIFO (16 entries of flops) one
cycle later. Enqueue takes the FIFO heads round robin in the buffer's even
cycles. The depth follows from ``NORMAL_DEADTIME`` being at least 16 samples:
a lane then brings at most 8 reports in 64 cycles and gets an enqueue slot at
least every 8 cycles, so its backlog stays near 10.

A flush or list reset (``purge``) closes admission, empties the staging and
ahead FIFOs, and sets each channel's ``pending`` loss count to its resident
events less the one whose packet is already on the stream. The losses then
drain into LOST at up to three per channel per cycle while ``busy`` is high.

Scheduler and serializer (``hdq_sched``)
----------------------------------------

``hdq_sched_poll`` picks the next channel with a non-empty list after the last
one granted. Up to three events are dequeued ahead of the stream
(``AheadDepth``), which covers the two-cycle dequeue latency plus the event
being sent and keeps event packets back to back. The round robin therefore
decides at dequeue time, up to three packets before the stream shows it.

The serializer holds one output register (``tdata``, ``tvalid``, ``tlast``),
loaded when it is empty or taken. At a packet boundary it loads, in this
order:

1. A time packet word, if the time FIFO has one.
2. An engineering packet, if one is pending. We grant it only once
   ``tvalid`` has been low for two cycles, and ``hdq_rates`` needs two more
   cycles to load its counter words, so a few idle cycles come before each
   engineering packet.
3. A spectrum packet, if the spectra unit's prefetch FIFO shows a word and
   the spectrum counter holds 517 credits. Its words then follow one a load,
   and the FIFO keeps one ready in every cycle of the packet.
4. A waveform packet, if the snapshot unit's prefetch FIFO shows a header and
   the waveform counter holds the packet's word count, which comes beside
   every word (``hdq_wave_word_t.words``, 6 to 517).
5. An event header, if an event is ahead and the event counter holds two
   credits. The second word follows in the next load with no further check.

A spectrum or waveform packet that cannot pay yet does not hold back the
sources after it. Headers get bit 31 (events) and ``instance_id`` in bits
30:29 on the way out. An event counts as sent at the handshake of its last
word, and ``spec_sent`` and ``wave_sent`` tell the spectra and snapshot units
the same of their packets.

The three credit counters are one generate loop of ``hdq_sched_credit`` over
``EventCounter``, ``SpecCounter`` and ``WaveCounter``. The module takes the
words of the waiting packet as an input (``need``), a constant 2 or 517 for
the first two and the header's word count for waveforms, and a parameter for
the largest packet, below which its cap never goes. Each has a 17-bit
accumulator that adds its budget every cycle and gives one credit each time
it reaches 4,500, with the credits (16 bits) capped at
``max(BUDGET_BURST, 2)``, ``max(SPEC_BURST, 517)`` or
``max(WAVE_BURST, 517)``. A credit earned in one cycle is usable from the
next. A packet takes all its
credits in the cycle its header is loaded, so a packet that has started never
waits for the budget, even when ``LINK_BUDGET`` drops to 0 under it. The
next-count candidates and the "can pay"
flags come from registers, and the gain and take of the cycle only select
among them through one-hot masks, to keep the compare and the adder off the
``tready`` path. Budgets and caps are
copied from the configuration only at a packet boundary. The waveform word
count is a register of the snapshot unit's FIFO head, so the compare against
a count that varies costs one 16-bit subtract, as the fixed ones do.

Energy spectra (``hdq_spectra``)
--------------------------------

The spectra unit takes the same four report streams as admission, one cycle
before the admission decision, so a report is counted exactly when it counts
in FLUX. ``hdq_spectra`` holds the integration and bank state machines and
each bank's context, ``hdq_spectra_lane`` (one a lane) the two banks and the
accumulate pipeline, ``hdq_spectra_bin`` the bin map and
``hdq_spectra_readout`` the packets. Both the accumulation and the readout
read the banks through ``hdq_spectra_decode``, three registered steps (read,
raw code, SECDED decode) that carry a tag of the caller's type alongside. The unit is parameterized by lanes, slots
and bins so that the proof can build one lane of two slots and a few bins.

Boundaries
~~~~~~~~~~

``hdq_rates`` gives its millisecond tick, which comes at the sample start of
the last sample period ``n - 1`` before a boundary at ``n``. We count 34
cycles from it to the swap cycle ``S = M(n) + 33`` and 20 cycles to the
live-time snapshot, the cycle in which the LIVE counters hold exactly the
samples before ``n`` on every slot. The start time is the sample count of the
first period that starts after the tick. At the swap cycle the integration
state machine (``SPECTRA_OFF``, ``SPECTRA_ARMING``, ``SPECTRA_OPEN``) decides
whether the period is due, and then closes, opens or defers. A deferral is
taken when the other bank is not ``BANK_READY``.

Each bank has its own state machine: ``BANK_DIRTY`` after reset,
``BANK_CLEAR`` for the clear of an enable, ``BANK_READY``, ``BANK_OPEN``
while it accumulates, ``BANK_DRAIN`` from the swap until its last tagged
increment has landed, ``BANK_READ`` during the readout and ``BANK_RELEASE``
for the clear after it. The clear writes the code of 0 to all 2,048 words in
2,048 cycles and makes the bank ready four cycles after the last handshake
plus 2,048, which is the specification's ``t + 2,052``.

The context of a bank (mask, start time, sequence number, length, EXTENDED,
and the SETTINGS and UNCORRECTABLE flags per channel) is written at the swap
that opens it and at events during its integration, and read only by its
readout. A take of the pending set pulses ``settings_take`` at
``M(n) + s + 18``. We delay it by 16 cycles so that it meets the swap in the
same cycle as a report with report point ``n`` would, and OR it into the
open bank's SETTINGS.

Accumulation
~~~~~~~~~~~~

A report is registered into its admission cycle and once more into the tag
stage, where it takes the accumulating bank and is counted if its channel is
in the mask. ``hdq_spectra_bin`` maps it in two stages (offset and class,
then shift and range) and it waits in its slot's holding register. Each lane
runs a free 8-cycle frame: slot ``s`` reads its bank at phase ``2s`` and
writes five cycles later, at an odd phase, so reads and writes of the four
slots never meet on the port and a write always lands before the slot's next
read. The read-modify-write is read, raw code, SECDED decode, saturating
increment, encode and write, one step a cycle, with the first three in the
lane's ``hdq_spectra_decode``. A double-bit error makes the new count 1. The
frame starts at reset, so the read of a report admitted in cycle ``a`` comes
3 to 10 cycles later, as the specification's bank access table gives it.

One holding register a slot is enough, because two reports of one channel
reach admission at least 16 sample periods apart and a held report leaves
within eight cycles. An assertion checks it.

Each lane reports a registered ``pending`` bit per bank, set while any stage
or holding register carries that bank's tag. A closed bank stays in
``BANK_DRAIN`` for 15 cycles and then until ``pending`` is clear, and only
then is read out. In simulation we count the reports tagged for each bank and
the increments it took since it opened, and assert that they are equal when
its readout starts.

Readout
~~~~~~~

``hdq_spectra_readout`` issues one word a cycle, for the channels of the
mask in order, while an 8-entry prefetch FIFO has room for every word in
flight. Bin words are read from the bank and go through an
``hdq_spectra_decode`` of their own, whose tag (word kind, channel, last
word) also picks the lane's read data. Header, time, length and live words,
and the status word last, travel through the same three stages as accesses
that read no bank word, so every word enters the FIFO in packet order. Once the scheduler takes a packet's first word, the
FIFO never runs dry, whatever ``tready`` does. An uncorrectable bin goes out
as 0 and marks the packet's status. ``spec_sent`` from the scheduler counts
the packets sent, and after the last the bank moves to ``BANK_RELEASE``.

The scheduler treats the FIFO's head as a packet waiting whenever it is
valid at a packet boundary, and pays it from its own credit counter.

Waveform snapshots (``hdq_snap``)
---------------------------------

The snapshot unit records up to four channels at one lane tap into a ring and
sends each record as waveform packets. ``hdq_snap`` holds the ring RAM and
wires the others. ``hdq_snap_capture`` selects the capture channels from the
tap buses, packs pairs, encodes and writes them. ``hdq_snap_record`` arms,
runs the fill, places the record window in the ring, freezes it and forms
the packet words, with two modules inside it: ``hdq_snap_decide`` takes the
candidates and applies the prescale and the ready rule, and
``hdq_snap_window`` keeps the record flags (one ``hdq_snap_flag`` per flag
source) and the ready point. ``hdq_snap_readout`` sends the packets. Each
lane holds an ``hdq_lane_tap`` that forms its tap entries and opens. The
ring is one fakeram7_2048x39 behind ``hdq_ram_sp``, with the region of
capture channel ``c`` at addresses ``512c`` to ``512c + 511``.

Ports between the units
~~~~~~~~~~~~~~~~~~~~~~~

All types are in ``hdq_pkg``.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Type
     - Content
   * - ``tap_select``
     - ``hdq_snap``
     - every ``hdq_lane``
     - ``snap_tap_e``
     - the tap of the armed settings
   * - ``tap[L]``
     - ``hdq_lane``
     - ``hdq_snap``
     - ``hdq_snap_tap_t``
     - one tap entry a cycle: valid, slot, the tap it was taken from and the
       16-bit sample word
   * - ``open_candidate[L]``, ``open[L]`` at the unit
     - ``hdq_lane``
     - ``hdq_snap``
     - ``hdq_snap_open_t``
     - a Schmitt open, registered one cycle after the trigger status of its
       qualifying sample, with its slot and ``RISE_QUAL - 1``
   * - ``cfg.sys.snap``
     - ``hdq_ctrl``
     - ``hdq_snap``, ``hdq_sched``
     - ``hdq_snap_cfg_t``
     - active snapshot settings, budget and burst
   * - ``snap_cmd``
     - ``hdq_ctrl``
     - ``hdq_snap``
     - ``hdq_snap_cmd_t``
     - ARM, FORCE and ABORT pulses in the cycle after the CMD write
   * - ``snap_status``
     - ``hdq_snap``
     - ``hdq_ctrl``
     - ``hdq_snap_status_t``
     - STATUS bits, the ready pulse for the interrupt, and the increments of
       SNAP_CAPTURES, SNAP_MISSED and SNAP_ERRORS
   * - ``wave_word``
     - ``hdq_snap``
     - ``hdq_sched``
     - ``hdq_wave_word_t``
     - the head of the prefetch FIFO, with the packet's word count
   * - ``wave_ready``, ``wave_sent``
     - ``hdq_sched``
     - ``hdq_snap``
     - ``logic``
     - a word taken, and the last word of a packet accepted on the stream

The unit also takes ``time_code``, ``settings_take`` (the take pulses that
the spectra use for SETTINGS, in cycle ``M(m) + s + 18`` for a take at sample
``m``), the REALIGN pulse and the TEST_PATTERN bits of ``hdq_command_t``, and
the port's ``burst_trigger``. It finds TIME_SET loads in ``time_code``, as a
sample count that is not one more than the one before.

Taps in the lane
~~~~~~~~~~~~~~~~

``hdq_lane_tap`` sits beside the lane pipeline and reads two points of it.
The early point is ``bl_sample``, which holds ``x``, ``y`` and the saturation
flag of a sample in cycle ``M(n) + s + 5``. We form the RAW or BASELINE_SUB
word there (the saturation flag over ``x`` clipped to 15 bits, or ``y``),
zero it for an invalid sample and register it once. The late point is the
shaper's output in cycle ``M(n) + s + 14``. For FAST we take the fast filter
as it is, and for SHAPED we shift the trapezoid by the energy shift of the
sample's channel and saturate it to 16 bits. The shift and saturation fit in
the one stage before the tap register, since they are a 5-level shifter and a
compare of the 25 bits above the result, well short of the 40-bit add of the
shaper. The tap register takes the early word in cycle ``M(n) + s + 7`` or
the late word in ``M(n) + s + 15``, both a whole number of sample periods
after the input stage, so the entry's slot equals the common phase of its
cycle and the unit labels it with the time base's sample count less one or
three.

A relock onto a moved grid is the exception. Entries already in the lane when
the new grid starts keep the slot of the old grid, so for up to 12 cycles an
entry's slot can differ from the common phase, and the unit may take it for
a neighbouring slot or period. The specification leaves those words open. The
slot assertion of ``hdq_lane_tap`` therefore rests for 12 cycles (the late
tap's latency after the input stage) from every cycle in which the common
phase does not follow the previous one.

``tap_select`` changes only when the unit arms. The tap register switches path
in the cycle it changes, so around an arming the labels of the entries jump
forward (late to early) or repeat (early to late), but every entry of a
sample from the fill start on was taken from the new tap. The unit labels each
entry by the tap it carries, so it never needs a settling gap.

Ring schedule
~~~~~~~~~~~~~

``hdq_snap_capture`` takes each capture channel's sample in its channel's
slot cycle, holds the even sample of the ring count and packs it with the odd
one that follows. At the start of the sample period after the odd sample,
the four capture channels' words are encoded with the spectrum banks' SECDED
code and written in four consecutive cycles, capture channel 0 first. That
is four writes every eight cycles, half of the port. Writes stop when the
record control freezes the ring, and the port is then free for the readout.

Record control
~~~~~~~~~~~~~~

``hdq_snap_capture`` counts sample periods on the tap bus with its own ring
count, which starts at the first sample period after reset and never follows
a TIME_SET, and the record control and the flags work on that count.

An arming takes the settings at once, and the decisions loaded after it use
them. Its state change waits for its fill start, the period after the next
one, at the first tap start after an arming in a tap start cycle and at the
second after any other. Two armings can therefore wait at once, a period
apart, and ``hdq_snap_record`` keeps both, each with the mode it took, so
every arming takes effect at its own fill start and in order. A later arming
with the same fill start takes the place of the earlier one.

The candidates are decided in ``hdq_snap_decide``. Opens arrive over the four
cycles of a period, are collected in one register and held in a second, so
that every open of decision period ``D = q + 6`` is known when ``D`` starts.
At the tap start of ``D`` the decision loads them with the FORCE and the
burst pulses, and then works through four steps, one a cycle: step ``k``
takes the opens of lane ``k``, and step 0 takes the FORCE and the bursts
ahead of them, which is the specification's order. Each step applies the
prescale count and the ready rule, and at most one candidate of the period
is accepted. The decision uses the settings of an arming up to two cycles
into the period, and an arming after that reaches the next decision. The
ready rule only compares first pairs with the fill start at the load: each
held open's first pair is worked out a cycle ahead (at a tap start from the
samples being held, because after a period cut to one cycle the next load
follows at once), and those of the FORCE and the bursts are compared with
the fill start at the load and kept as two flags for step 0. The record
registers take the accepted candidate, and the record's last pair loads a
cycle later from the filling state alone, off the acceptance's enable. A
relock that cuts the period short ends the decision at the next tap start.
The steps done so far are reported, and the opens of the lanes still to come
are not decided, as the specification states.

We count the fill start, the end of a SINGLE record and the period of a FORCE
in tap starts, and the tap start of period ``n`` is in cycle ``M(n) + 3``.
After a cut period ``D`` they therefore place a change of state or a FORCE
as if ``D + 1`` had started in ``M(D) + 4``. For example, with ``D`` cut to
two cycles, an arming in ``M(D) + 3`` (the tap start of ``D``) has its fill
start at ``D + 1``, although ``D + 1`` started in ``M(D) + 2``. The settings
are loaded at the tap start of each decision, so those of ``D + 1`` follow
its real start and come from an arming up to ``M(D + 1) + 2``.

The prescale count is the number of opens still to go before the next kept
one (``left``). Opens are numbered from a fill start to the next one, but the
decisions between an arming and its fill start take the new prescale, so the
count must be known under more than one divisor. The decision in progress
counts under its own divisor, and beside it we keep the count under the armed
prescale, which the next decision loads, and under the active prescale, which
the next arming takes. All three see the same opens and restart at a fill
start. Example: with prescale 1 one open has been counted, a COMMIT makes the
prescale 3 and an ARM comes in ``M(D)``. Decision ``D`` loads a count of 2
still to go, so the open of ``D`` (number 2) is dropped. Every count but the
decision's own, including those of a new prescale below, takes the number of
a step's opens from a register loaded a cycle ahead from the opens that the
decision holds or is loading, so it does not wait for the step's lane select.

A COMMIT that changes the active prescale to N needs the count of the opens
since the fill start modulo N, and that count can be far larger than N. We
keep the number of opens since the fill start in a 52-bit counter (a 16-bit
low half whose carry reaches the high half a cycle later), and control holds
such a COMMIT on the bus for 63 cycles from its setup phase, so it takes 64
wait states. In the setup phase control sends the shadow prescale and a start
pulse to the unit, which copies the counter and divides the copy by N with a
restoring division, one quotient bit a cycle. Beside it we count the opens
after the copy under N, from N to go. After 52 steps the remainder ``r`` is
combined with that count ``s``: the count to go is ``s - r`` when ``r < s``
and ``s + N - r`` otherwise. Both candidates and the compare are registered a
cycle ahead from the next value of ``s``, so the combine cycle only selects
one and adds the opens of that cycle. This is ready about 56 cycles after the
start, and it takes over the active count in the cycle the new prescale
becomes active, the one after the COMMIT completes. A fill start during the
hold clears the copy and the remainder, so the count starts again from it. For
example, with prescale 5 and three opens counted, a COMMIT of prescale 2
divides 3 by 2 (``r = 1``). With no open after the copy ``s = 2``, so the
count to go is 1 and the next open (number 4) is kept. A COMMIT that leaves
``SNAP_PRESCALE`` as it is is not held and starts nothing.

An accepted candidate fixes the first word of the window (the reference less
the PRE used, halved) and the last sample, and ``hdq_snap_record`` lets the
capture side write until the pair that holds the last sample is in the ring,
then freezes it.

``hdq_snap_window`` keeps the flags of the status word. Each flag source has
an ``hdq_snap_flag`` that remembers its last two runs (a run is a span of
consecutive marked samples), each as a first and a last ring count, and the
flag is set when a run touches the record's window, from the first sample to
``e = max(l, D)`` (for SETTINGS and REALIGN the few periods around it that
the specification adds). INVALID, TEST_PATTERN and SETTINGS have one source per
capture channel, and REALIGN and TIME_SET one each. The REALIGN, TIME_SET and
TEST_PATTERN marks come from the command pulses and bits, INVALID from the
valid bits of the pairs written and SETTINGS from ``settings_take``. A run
older than half the count range is dropped before its counts can wrap. The
window also gives the ready point, five periods after ``e`` (``M(e) + 20``),
once every flag is final, and the status words are taken when the readout
starts. Because only two runs are kept, a flag is lost when two more runs of
its source fall between the end of the window and the freeze, a span of a
few cycles.

Readout
~~~~~~~

``hdq_snap_readout`` works as the spectrum readout does: it issues one word a
cycle while an 8-entry prefetch FIFO has room for every word in flight, and
every word, header to status, passes an ``hdq_spectra_decode`` of its own
(read, raw code, SECDED decode), whose tag carries the word kind and the
capture channel. Once the scheduler takes a packet's header, the FIFO never
runs dry, whatever ``tready`` does. The scheduler's waveform source sits after
spectra and before events, with a credit counter of its own that takes all
``5 + LENGTH / 2`` credits at the header. An ARM or ABORT lets the packet on
the stream finish, empties the FIFO of the rest, and the unit arms after
``wave_sent``.

Control (``hdq_ctrl``, ``hdq_ctrl_config``)
-------------------------------------------

APB access
~~~~~~~~~~

The instance and the burst trigger block share their APB front end,
``hdq_ctrl_apb``. It registers the request in the setup phase. The register
file decodes a register access in the first access cycle, and the front end
answers it from flops in the second (``APB_DECODE``, ``APB_RESPOND``), which
is one wait state. ``hdq_ctrl`` keeps a COMMIT that changes ``SNAP_PRESCALE``
from the front end for 63 cycles from its setup phase, while the snapshot unit
works out its prescale count (see Record control), and the front end then
takes it in its access phase. The register file gives the front end the kind
of the addressed register (an ``hdq_reg_kind_e`` of ``hdq_pkg``), and PSLVERR
follows from it in the decode cycle: an unmapped or unaligned address, a write
to a read-only register or counter, a shadowed write whose value is out of
range (checked on the byte-merged word), and a refused write-only command. In
the instance that last case is TIME_SET while not stopped. The write of an
access that was not refused acts at the end of the access phase, and the byte
merge of every register write is ``merge_bytes`` of ``hdq_pkg``.

A counter read is recognized by ``hdq_ctrl`` in the setup phase and marked as
a deferred read, so the front end sends it to ``hdq_rates`` at once
(``APB_DEFERRED``) and answers with the data the rates unit returns two
cycles later. Counter reads and ERROR_COUNTS therefore take three wait
states. The burst trigger block has no deferred read.

Shadow, pending and active
~~~~~~~~~~~~~~~~~~~~~~~~~~

``hdq_ctrl_config`` keeps three sets:

.. list-table::
   :header-rows: 1

   * - Set
     - Contents
     - Written by
   * - shadow
     - 32 global words from 0x080, 6 words for each of the 16 channels, the
       11 snapshot words from 0x300
     - APB writes, masked to the writable bits
   * - pending
     - the 8 lane-setting words (NORMAL_DEADTIME to VETO) and the channel
       words
     - COMMIT, which copies the shadow
   * - active
     - ``hdq_cfg_t``: 16 channel structs and the system struct
     - apply (channels), COMMIT (system)

COMMIT also writes the system settings (veto action, CPD mask, pairs,
budget, reserve, share, ramp, seed, engineering period, the spectrum
settings with every channel's ``CH_SPEC``, and the snapshot settings) straight
into the active set, so they act in the next cycle. It marks all 16 channels
pending and clears the time-out timer. The snapshot unit copies its settings
out of the active set only when it arms, and the scheduler takes WAVE_BUDGET
and WAVE_BURST at a packet boundary, so a COMMIT never changes a record that
is filling or being sent.

``hdq_ctrl_config`` checks the record rules on the voted snapshot shadow words
in every cycle (``commit_legal``): LENGTH even and from 2 to 1,024, PRE at
most 512 and at most LENGTH, MODE not 3, and an enabled capture channel
unless MODE is OFF. ``hdq_ctrl`` refuses a write of COMMIT while the flag is
low, as it refuses TIME_SET while not stopped, so the front end answers
PSLVERR and nothing is copied, marked or set. The shadow cannot change in the
decode cycle, because a register write lands at least a cycle before the next
access is decoded. The write checks of SNAP_PRESCALE, WAVE_BUDGET and
WAVE_BURST are the usual per-register ranges.

A pending channel applies the set when its trigger status shows an idle
sample. ``active_channel`` takes the composed struct at the next edge, and
``ch_restart`` pulses if any front-end field changed (enable, mode, invert,
trim, rise, flat, PZ, fast shift, baseline shift or slew). No channel applies
in the COMMIT cycle itself, so an old pending set is never taken after a new
one was copied. The pulse stage reads its settings four cycles after the
trigger did, which is still before control can apply a new set to that
channel.

A channel that finds no idle sample within 524,288 cycles (131,072 sample
periods) of the COMMIT takes the set by force. ``force_apply`` and
``ch_restart`` go to the lane together, and the trigger closes any open event
with FORCED. Each channel is forced in the cycle its own slot's status passes,
exactly where an idle take would land, not in the time-out cycle for all. The
baseline input runs 12 cycles and the shaper input 10 cycles ahead of the
trigger, so one pulse for every slot would restart the two on different
samples of some slots. Only the first timed-out cycle still takes an idle
status as an idle take. ``commit_done`` is raised when the last pending channel applies,
``commit_forced`` on each forced apply.

Every word of the shadow, pending and active sets is an ``hdq_ctrl_tmr`` word
of three copies with a bitwise majority on its output, 244 words in all. An
active channel word holds the whole ``hdq_ch_cfg_t`` (234 bits), so a new
field such as ``CFD_ARM`` widens words and leaves their count and the scrub
order unchanged. The spectrum settings are system settings: their global
registers sit in the shadow words from 0x080 that were already scrubbed,
``CH_SPEC`` adds a sixth shadow word to each channel with no pending copy, and
the active system word carries all of them. Loads write all three copies, and
a scrub index (``hdq_ctrl_scrub``, which the burst trigger block uses too)
visits one word a cycle, rewrites its copies with the vote and reports a
correction when they differed. Because the copies are equal from reset,
synthesis would merge them back into one flop, so the word's ``always_ff``
block carries ``(* keep *)``. Putting the attribute on the variable instead
also kept unused configuration bits. The copies add about 14,000 flops.
IRQ_MASK (``u_irq.u_mask`` in ``hdq_ctrl``) is an ``hdq_ctrl_tmr`` word too,
scrubbed in the shadow place 0x0D8, which holds no register. The eleven
snapshot shadow words follow the channel shadow words in the scrub order, so
the round is 244 cycles. That is a whole number of sample periods, so a word
is scrubbed in the same slot phase every round. A load in the scrub cycle wins
whatever the phase, so nothing depends on it, but the unit testbench has to
slip its slot phase to put a channel's take on that channel's scrub cycle. The scrub index, the correction counter, IRQ_STATUS, the
per-channel pending flags and the commit time-out timer are single copies,
and the logic that feeds the three copies is shared. We leave the pending
flags single because their vote would sit in front of the apply enables of
about 11,000 flops.

Status
~~~~~~

STOPPED is set after 64 cycles in which ``ACQ_EN`` is 0, no channel has an
event open or awaiting its report, and the scheduler is idle (empty buffer and
no report at admission). Command bits (REALIGN, FLUSH, TIME_SET, SNAP_ARM,
SNAP_FORCE, SNAP_ABORT) are one-cycle pulses in the cycle after the write,
the snapshot ones in ``snap_cmd``. The snapshot unit's ``snap_status`` is
registered once in ``hdq_ctrl`` (``snap_seen``). Its levels drive STATUS bits
7 to 9 directly, and its pulses move SNAP_CAPTURES and SNAP_MISSED (32-bit,
wrapping, the missed count adds up to 19 in one cycle), the two saturating
halves of SNAP_ERRORS and IRQ_STATUS.SNAP_READY from the registered copy, as
the spectrum counts do. Each ``IRQ_STATUS`` bit is set by its
event a cycle later, and ``irq`` follows one cycle after that. An event in the
clearing cycle wins.

The interrupt registers sit in ``hdq_ctrl_irq``, which the burst trigger
block uses too, with its three sources against the 14 here (``WIDTH``). It
holds IRQ_STATUS, merges a clearing write with the events of the same cycle,
and keeps IRQ_MASK as an ``hdq_ctrl_tmr`` word (``u_mask``) that the owner's
scrubber visits. The ``irq`` flop stays in each control, because the two
timings differ. ``hdq_ctrl`` registers it from IRQ_STATUS and IRQ_MASK, a
cycle behind them, and ``hdq_burst_ctrl`` registers it from their next
values, so it changes with them.

.. list-table:: ``hdq_ctrl_irq`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``status_write``, ``mask_write``
     - in
     - write of IRQ_STATUS or IRQ_MASK at the end of the access
   * - ``write_data``, ``write_strb``
     - in
     - data and byte strobes of that access
   * - ``set``
     - in
     - one pulse a source, ``WIDTH`` bits
   * - ``mask_scrub``
     - in
     - the scrubber's visit of the IRQ_MASK place
   * - ``status``, ``mask``
     - out
     - IRQ_STATUS and the vote of IRQ_MASK
   * - ``status_next``, ``mask_next``
     - out
     - the values both take at the next edge
   * - ``mask_corrected``
     - out
     - the visit found the copies of IRQ_MASK different

Rates and the engineering packet (``hdq_rates``)
------------------------------------------------

Each channel has 11 counters of 32 bits (FLUX, LOST, SENT, RESIDENT, LIVE,
NORMAL, ULTRAWIDE, SATURATED, PILEUP, MERGED, VETOED). Increments are
registered on entry, so each counter adder has a whole cycle. Each counter is
added as two 16-bit halves in the same cycle. The high half takes its carry
or borrow from two flags on the low half (all ones, all zeros) that are
registered with it, so no update has a 32-bit carry chain and the values are
those of a plain 32-bit counter in every cycle. The LIVE counters go to the
spectra unit as they stand, and a status seen in cycle ``c`` shows in them
from ``c + 2``. RESIDENT is a
counter of its own that moves by ``flux - lost - sent`` (-4 to +1, summed
before the entry register), so no read needs a subtraction. An assertion
checks ``RESIDENT = FLUX - LOST - SENT`` on all channels in all cycles.

A read of FLUX latches the channel's whole group and baseline. Later reads of
the same channel, other than FLUX, return the latched values. The read value
is registered once more before it goes to control, because the counter bank
is wide and far from control.

The engineering period counts sample periods (112,500 to the millisecond) from
the first lock. A tick sets ``eng_pending``, and a tick that finds it still
set counts as merged. At the grant the non-counter words (time code,
baselines, status, error counts) are loaded into a 188-word bank. The counter
words follow two cycles later, once they hold all increments up to the grant
cycle. The bank then shifts out behind the header (sequence number from 0), so
the packet is 189 words.

RAMs and macros
---------------

Every RAM goes through ``hdq_ram_sp``. In simulation it is a behavioral
one-port RAM whose read data holds until the next read, as the macros do. For
synthesis ``rtl/asap7/hdq_ram_sp.sv`` maps each size to the ASAP7 fake macros
and stops elaboration on a size it cannot tile.

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Macros
   * - delay line, one a lane
     - 256 x 128
     - 1 x ``fakeram_256x128`` each, 4 in all
   * - buffer data
     - 4,096 x 72
     - 2 banks x 2 slices of ``fakeram7_2048x39``, 4 in all
   * - buffer link
     - 4,096 x 18
     - 2 banks of ``fakeram7_2048x39``
   * - buffer free FIFO
     - 4,096 x 18
     - 2 banks of ``fakeram7_2048x39``
   * - spectrum banks, two a lane
     - 2,048 x 39
     - 1 x ``fakeram7_2048x39`` each, 8 in all
   * - snapshot ring
     - 2,048 x 39
     - 1 x ``fakeram7_2048x39``

The tiled wrapper registers the bank of the last read, so ``rdata`` holds
between reads. A RAM of one bank needs no select and reads that bank
directly. The other storage is in flops: the time packet FIFO (32 x 88),
the staging FIFOs (4 x 16 x 64), the ahead FIFO (3 x 64), the baseline
windows, the counter bank, the engineering bank (188 x 32), and the
prefetch FIFOs of the spectra unit (8 x 32) and of the snapshot unit (8
words).

Reset and restart
-----------------

``rst_n`` asserts asynchronously and is released through ``hdq_rst_sync``, so
the logic leaves reset on the second clock edge after ``rst_n`` rises. All
control state has an asynchronous reset, including the configuration, which
starts at ``CH_CFG_RESET`` and ``SYS_CFG_RESET`` from ``hdq_pkg``. Pipeline
data registers have no reset, but the valid bits that qualify them do. RAM
contents are not cleared.

While reset is asserted, ``pready`` and ``tvalid`` are low. After it:

* The lanes wait for their markers and lock, and all channels are invalid
  until then.
* The buffer rebuilds its free FIFO for 4,096 cycles, and reports that reach
  admission before ``BUFFER_READY`` are dropped into LOST.
* The shaper restarts each channel at its first sample, the baseline refills
  its window, and the trigger waits for ``settled`` to drop and rise again
  before it counts the channel live.
* An APB access may start in the first cycle out of reset. A master that
  entered its access phase during reset is picked up one cycle late and still
  completes.

A lock or relock restarts the lane's four channels. ``hdq_lane`` adds the rise
of ``lane_locked`` to the commit restarts that ``hdq_top`` passes it, and the
baseline and the shaper take that pulse at once. The trigger reads 13 cycles
behind the input stage, so at a relock it still holds valid samples of the old
grid when the pulse comes. ``hdq_lane`` therefore delays the rise by 13
cycles, the time that slot 0 of the new grid takes from the rise to the
trigger's input register, and raises the trigger's request for all four slots
there. Every old sample has passed by then, so each slot takes the request
with its first valid sample of the new grid, also when the relock left it no
invalid sample. The old samples keep their live time. A commit restart goes to
the trigger at once, also when it comes in the cycle of the lock rise, as does
a forced apply. A forced close after ``MAX_DURATION`` makes the baseline
reacquire without a shaper restart.


Synthesis and layout
--------------------

The block is synthesized whole at the slow corner of the ASAP7 RVT cells, then
placed and routed from that netlist in the OpenROAD-flow-scripts flow with the
settings in ``syn/config.mk`` (``make synth``, ``make pnr``). The layout is
timed at the slow (WC) and fast (BC) corners, with the constraints of
``syn/constraints.sdc`` in both.

The die is 440 um square with a 2 um core margin. The twenty-one macros of
the table above are placed by the macro placer with a 2 um halo, and the
standard cells fill the rest of the core. In the ``make pnr`` of version 1.2,
with twenty macros (about 59,000 um2), they filled 70.4 % of it counting the
macros. In that of version 1.3, with twenty-one macros, they fill 73 % of it.
The placer raises its target density
above the 0.60 of the settings on its own when the cells need it.

The constraints have one clock of 2,222 ps, and every synchronous port has a
minimum and a maximum delay, taken from the port timing table of the
specification. There are two exceptions:

* ``rst_n`` and ``pps_async`` are false paths from their ports, because each
  enters through a synchronizer. The synchronized reset is timed to the
  registers it clears.
* Until placement, the recovery and removal checks are left out
  (``syn/floorplan_pre.tcl``), because the reset tree is then a single
  unbuffered net that floorplan repair cannot judge. ``syn/floorplan_post.tcl``
  takes the exception back, so recovery and removal are timed from placement
  to sign-off.

At the fast corner the ADC, APB and ``tready`` inputs, with their 100 ps
minimum delay, arrive before the clock tree's insertion delay at their first
registers. The repairs after clock tree synthesis and after global routing
pad these paths with hold buffers, which is expected.

The layout passes when ``syn/pnr_check.py`` finds no global or detailed route
error, no DRC violation left by the router, every net of two or more pins
routed in the final DEF, and no negative setup or hold slack at either corner.
The slacks come from one slack table per corner and check, which
``syn/corner_slack.tcl`` writes on the extracted parasitics after the final
report. A missing report, metric or corner, or a line the check cannot read,
fails it. The routed netlist is then proved equal to the RTL.

Burst trigger block
===================

``hdq_burst`` sits beside the four instances on their clock, with its own
reset synchronizer and APB4 completer. It has three parts: the count unit,
the engine (``hdq_burst_background``, ``hdq_burst_windows`` and
``hdq_burst_test``) and control (``hdq_burst_ctrl`` with
``hdq_burst_ctrl_config``). The shared types are in ``hdq_burst_pkg``, which
takes the feed and trigger structs from ``hdq_pkg`` so that both sides of the
ports use one definition.

.. code-block:: text

   burst_feed[0..3] -> count: input register, bands, masks, 16 counters, bin timer
                             |  bin_counts at B + 2
                             v
                       background (sequencer, restarts, averages, latches)
                             |  windows: level 0 from the counts, one half sum a level
                             v
                       test: range sums, squarer, K2 x B, coincidence, hold-off
                             |  result at B + 1023
                             v
   APB4 <-> control (registers, record, counters, shadow/pending/active x3, scrub)
                             -> burst_trigger and irq in B + 1024

Counting
--------

``hdq_burst_count`` registers the 16 lane entries and the four ``live`` bits
at the port. The band edges, channel masks and EXCLUDE_VETO are registered
beside the entries, together with ``enable``, the boundary flag and
``commit_restart``, so an entry is judged with the settings of the cycle in
which the port sampled it, although it is decoded a cycle later. A set that
becomes active in boundary cycle ``B`` therefore counts the entry of ``B``
and not that of ``B - 1``. The band of an entry is the number of edges at or
below its bin, three 9-bit compares. The next stage registers, per instance
and band, how many of the four lanes fall in it (0 to 4), and the last stage
adds that into a 16-bit saturating counter. In the stage of a boundary
cycle's entries the counters still hold the finished bin, so they go to the
engine as they stand and restart from that cycle's sums. The bin timer counts
the position in the bin and marks the cycle before each boundary
(``boundary_next``), which control uses to load a pending set in time.

Engine pass
-----------

Every pass takes the same cycles, whichever levels step. The sequencer in
``hdq_burst_background`` starts when the counts arrive (``B + 2``), decides
each instance's restart, history length, warm-up and latch count at once,
then runs the 16 averages one a cycle through a five-stage pipeline (read,
the two 16-bit halves of ``(c << 16) - A``, the arithmetic shift by TAU, the
two halves of the add). The latches take the averages as they are written.
Then it walks the ten levels: two cycles for a level's window step and one
cycle for each of its 16 test slots (range, then instance). A level that does
not step, a level or range not enabled and an instance not in tests still
take their slots, with the test bit low. The last test leaves the pipeline at
``B + 214``, well inside the 1,000-cycle bound, and a timer loads the result
register in ``B + 1023`` so that the trigger, the record and the state show
in the result cycle ``B + 1024``.

``hdq_burst_windows`` holds the 16 level-0 windows (the counts of the bin)
and one half sum per instance, band and level from 1 to 9, 2,880 bits of
flops. A step of level ``t`` adds the half sum into the window register in
place and stores the old window as the new half sum. The add is split into
the low 13 bits in the first cycle and the high bits with the carry in the
second. Because the levels step in increasing order, the window register
holds level ``t`` from its step to the step of level ``t + 1``, exactly when
the tests of level ``t`` read it.

Tests
-----

``hdq_burst_test`` forms, for each slot, ``S`` and the sum of ``Lp`` over the
range's bands as two pair sums and one final sum, then ``B`` by one right
shift of ``16 - t`` and ``E = S - B``. The squarer and the ``K2(t) x B``
multiplier are the only ones in the block and take one slot a cycle. Both are
cut into digits (9-bit digits of ``E``, 6 x 9-bit digit products for ``K2 x
B``) with registered partial sums, because the synthesized adders are ripple
chains and a 14-bit digit product or a 34-bit add does not fit a 2.22 ns
cycle. Each of the six digit products of ``E^2`` reads its own registered
copy of its digits, because a single ``E`` register that drives three
products misses the cycle on its fan-out. The comparison ``16 E^2 >= K2 B``
is a subtraction in two halves over two stages. Any bit of ``E^2`` above the
product's width makes the comparison true at once.

The four slots of one level and range come back to back, so the coincidence
count closes on the fourth, and the first group that reaches
``MIN_DETECTORS`` outside a hold-off writes the record and the trigger. A
counter of bins since the last trigger decides whether the new one freezes
(no trigger in the ``2^TAU`` bins before it), and a hold-off counter loaded
with HOLDOFF marks the bins in which no group may fire and, for a freezing
trigger, the passes in which the background holds the averages, the warm-up
sums and turns restarts into pending ones.

Control
-------

``hdq_burst_ctrl`` uses the instance's APB front end ``hdq_ctrl_apb``: the
access is registered in the setup phase, decoded in the first access cycle and
answered from flops in the second, and no read is deferred.
``hdq_burst_ctrl_config`` keeps the shadow, pending and active sets as 32 word
places each, every word in three ``hdq_ctrl_tmr`` copies, and an
``hdq_ctrl_scrub`` index that visits one word place a cycle, the shadow set
first (96 cycles a round). CTRL.ENABLE and IRQ_MASK (``u_enable`` and
``u_irq.u_mask`` in ``hdq_burst_ctrl``) and the commit-pending flag
(``u_commit_pending`` in ``hdq_burst_ctrl_config``) are ``hdq_ctrl_tmr`` words
too. They are scrubbed in the shadow places 0x0A8, 0x0AC and 0x0B0, which hold
no register, so the round stays at 96 cycles. Their votes sit in front of the
paths they start, as the settings' votes do. COMMIT checks the LATCH rule on
the voted shadow in the decode cycle and refuses with PSLVERR. A pending set
is loaded into the active one at the edge that starts a boundary cycle, or at
once while the block is disabled, and ``commit_restart`` is raised for that
cycle when a history setting differs. Counters saturate, and SATURATED_BINS
adds the saturated flags of a pass in a small low byte with a pre-incremented
upper part, so no stage has a long carry chain. TRIGGERS likewise loads an
increment registered in the cycle before, because its load comes late from
the voted ENABLE.

Assertions check the boundary spacing against BIN_CYCLES, that every counted
entry lands in exactly one counter of the bin of its port cycle, that no
counter wraps, that the result comes 1,021 cycles after the counts, that the
trigger pulse lasts one cycle, that no trigger falls in a hold-off and that
no restart happens in a frozen pass. In ``hdq_burst_test`` a count of the
reference verdicts kept beside the datapath checks that the first group of a
pass outside a hold-off to reach MIN_DETECTORS fires, that no other group
does and that the trigger names the passing instances. The bin numbers of the
triggers check that a trigger freezes when, and only when, none came in the
``2^TAU`` bins before it.

Implementation
--------------

The block is synthesized and laid out from ``syn/burst/constraints.sdc`` and
``syn/burst/config.mk`` (``make synth TOP=hdq_burst``, ``make pnr
TOP=hdq_burst``). It has no RAM macro, so the die (116 um square) is sized
from the cell area at 60 % utilization, and the placement density is set to
0.70. The constraints have the same clock and the
port budgets of the block's port timing table, and ``rst_n`` is a false path
from its port as in the instance.
