Hawkesbury-DAQ interface specification
======================================

Hawkesbury-DAQ is one instance of a 16-channel pulse processor for SiPM-read
scintillators. It samples 16 channels at 112.5 MSPS, finds pulses with a
dual-threshold trigger, measures their energy with a trapezoidal filter, tags
them with a 48-bit local time code and sends them as packets on a 32-bit
AXI4-Stream, behind time and engineering packets. Flight software configures
it over APB4. This document is the specification that the design and the
verification environment are built from. What the block does at its ports
and registers is given here completely, and where two requests meet on one
resource the outcome is stated.

The trigger, the event classes, the time code and the loss policy follow
"The SiPM Array Data Acquisition Algorithm Applied to the GECAM Satellite
Payload" (sections 3 and 4, Table 1). Everything else is the block's own.

Clocking and sample periods
---------------------------

The block runs on one clock, ``clk``, at 450 MHz (2.222 ns). One sample period
is four cycles. The 16 channels arrive on four lanes, and lane ``L`` carries
channels ``4L+0`` to ``4L+3`` interleaved, one sample a cycle. Slot ``s`` of a
lane is channel ``4L+s``. The frame marker ``adc_frame`` is high with slot 0.

After the lanes are locked (see Frame lock), every sample period has an index
``n``, counted by the 48-bit sample counter. Time code, block boundaries,
dead times and every rule below are stated in sample indices.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 450 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset. Assertion acts at once. Release is
       synchronized by two flops, so the logic leaves reset on the second
       rising edge of ``clk`` after ``rst_n`` rises.
   * - ``instance_id``
     - in
     - 2
     - Tie-off, copied into bits 30:29 of every packet header
   * - ``adc_data``
     - in
     - 4 x 14
     - One unsigned 14-bit code per lane per cycle
   * - ``adc_ovr``
     - in
     - 4
     - ADC over-range, with the code of the same cycle
   * - ``adc_frame``
     - in
     - 4
     - Slot-0 marker of each lane
   * - ``adc_valid``
     - in
     - 4
     - Deserializer of the lane is locked
   * - ``pps_async``
     - in
     - 1
     - GNSS pulse per second, asynchronous, active on its rising edge, high
       for at least 3 cycles
   * - ``utc_valid``
     - in
     - 1
     - Strobe of ``utc_word``, in any cycle, consecutive cycles included
   * - ``utc_word``
     - in
     - 32
     - UTC broadcast word
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - APB4 completer
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     -
     - APB4 completer
   * - ``tdata[31:0]``, ``tvalid``, ``tlast``
     - out
     -
     - AXI4-Stream manager. ``tlast`` marks the last word of every packet.
   * - ``tready``
     - in
     - 1
     - AXI4-Stream
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_MASK`` not zero
   * - ``burst_feed``
     - out
     - 53
     - reports that count in ``FLUX`` and the ``live`` bit, for the burst
       trigger block (see Burst feed and trigger)
   * - ``burst_trigger``
     - in
     - 19
     - trigger from the burst trigger block (see Burst feed and trigger)

Port timing
~~~~~~~~~~~

Every synchronous port is timed against ``clk``. Input delays are the time
after the clock edge at which the input is stable (maximum) and the time
until which the previous value holds (minimum). Output delays are the
external setup (maximum) and hold (minimum) requirements.

.. list-table::
   :header-rows: 1

   * - Ports
     - Min (ns)
     - Max (ns)
   * - ``adc_data``, ``adc_ovr``, ``adc_frame``, ``adc_valid`` (input)
     - 0.10
     - 0.70
   * - APB inputs, ``utc_valid``, ``utc_word``, ``instance_id`` (input)
     - 0.10
     - 0.90
   * - ``tready`` (input)
     - 0.10
     - 0.80
   * - ``prdata``, ``pready``, ``pslverr``, ``irq`` (output)
     - 0.00
     - 0.90
   * - ``tdata``, ``tvalid``, ``tlast`` (output)
     - 0.00
     - 0.80
   * - ``burst_trigger`` (input)
     - 0.10
     - 1.00
   * - ``burst_feed`` (output)
     - 0.00
     - 1.00

The budgets hold with a clock uncertainty of 50 ps for setup and 20 ps for
hold, which stands for the PLL's jitter and the skew between the instance's
clock root and that of the logic at its ports. Every input is driven by a
``BUFx4_ASAP7_75t_R`` and every output drives a load of 4 fF.

``rst_n`` and ``pps_async`` are asynchronous. Each enters through a
synchronizer, so the paths from them to the first flop are false paths.

Reset
-----

There is one clock domain and one reset. The internal reset is asserted at
once when ``rst_n`` falls and ends at the second rising edge of ``clk`` after
``rst_n`` rises. While the internal reset is asserted ``pready`` and
``tvalid`` are low and no transfer is accepted, and ``pps_async``,
``utc_valid`` and ``burst_trigger`` are ignored. Reset clears
all control state and counters and loads the reset value of every register.
It does not clear RAM contents. After reset:

* the lanes are unlocked until their frame markers are seen, and every
  channel is not live;
* ``CTRL.ACQ_EN`` is 0, so no event is opened until software sets it;
* the event buffer rebuilds its free list in the 4,096 cycles after the
  internal reset ends. Until ``STATUS.BUFFER_READY`` is set, every report that
  reaches admission is dropped and counted in LOST;
* every channel restarts its baseline and shaping (see Restart).
* spectra are off, and the spectrum banks keep their contents until spectra
  are enabled (see Energy spectra);
* the snapshot unit is idle with ``SNAP_CTRL.MODE`` OFF, and the snapshot
  ring keeps its contents (see Waveform snapshots).

An APB access may start in the first cycle after the internal reset ends and
completes normally.

Frame lock
----------

The four lanes can be skewed by at most one cycle: the markers of one ADC
sample arrive on the four lanes within two consecutive cycles.

Lock starts at reset release and at every REALIGN command. It waits for a
cycle in which ``adc_valid`` is high on all four lanes. From that cycle on,
each lane records the cycle phase (cycle count modulo 4) of its first marker.
When all four have been seen, the phases must form one value ``p`` or two
consecutive values ``p`` and ``p+1`` (modulo 4). The latest of them defines
slot 0 of the common sample period, and each earlier lane is delayed by one
cycle. If the phases span more than two values, the lane status shows an
alignment error and lock starts again with the next markers.

The first sample whose latest marker arrives after the cycle in which lock
completed is sample index 0 after reset. Example: all lanes valid from cycle
100, lanes 0 and 1 show markers at cycle 103, lanes 2 and 3 at 104. Lock
completes at cycle 104, slot 0 of the common period is at phases of cycle 104,
lanes 0 and 1 are delayed by one cycle, and the samples whose latest markers
are at cycle 108 have index 0.

After lock, a marker on any lane at a phase other than its locked one sets
that lane's bit in ``LANE_STATUS.ALIGN_ERROR``, which holds until REALIGN.
``IRQ_STATUS.ALIGN_ERROR`` is set when a lane's bit goes from 0 to 1, so
further bad markers on that lane before a REALIGN raise no new interrupt. The
lane keeps its lock, and REALIGN relocks. While a lane's ``adc_valid`` is
low or the lane is not locked its samples are invalid and its channels are
not live. During a relock the sample counter keeps counting on the old period
boundaries until the first sample period of the new grid starts, so the last
period of the old grid lasts one to four cycles, and the first period of the
new grid takes the next index. Example: old periods start at cycles
``4k + 1`` and the new grid at ``4k``. Lock completes at cycle 78008, the old
period of index ``i`` starts at 78009 and lasts three cycles, and the new
grid's first period starts at 78012 with index ``i + 1``.

Sample time
~~~~~~~~~~~

A port cycle is named by the rising clock edge that samples the inputs. Sample
period ``n`` covers the four port cycles ``M(n)`` to ``M(n) + 3``, where
``M(n)`` is the edge that samples the latest marker of sample ``n``, and the
slot-``s`` words of sample ``n`` are sampled at ``M(n) + s`` (one edge earlier
on a lane that leads by one cycle). The sample counter holds 0 until the first
lock after reset and then counts sample periods. A port cycle therefore has a
sample index and a phase 0 to 3, and port-level times (PPS, UTC) are given as
index plus phase. Before the first lock, PPS, UTC and burst packets carry
time 0 and an undefined fraction.

Markers count toward a lock from the first edge that samples ``adc_valid``
high on all four lanes after the internal reset has ended. A test should keep
``adc_valid`` low until a few cycles after reset so that no marker falls on
that edge.

Channel datapath
----------------

Every channel is processed with the settings of its own active configuration
(see Configuration). The steps below are exact integer arithmetic.

Input
~~~~~

For an ADC code ``a`` (0 to 16383) with over-range bit ``o``:

* ``a' = 16383 - a`` when ``CH_MODE.INVERT`` is set, else ``a' = a``;
* the trimmed sample is ``x = a' + CH_TRIM`` as a signed 16-bit value
  (``CH_TRIM`` is signed 14-bit, so no overflow occurs);
* the sample is saturated when ``o`` is set or ``a' = 16383``.

In test-pattern mode (``CTRL.TEST_PATTERN`` bit of the lane set) the ADC is
expected to send, on each channel, a code one higher (modulo 2^14) than the
previous code of that channel. Sample ``n`` of slot ``s`` is in test-pattern
mode when its lane's bit is in force in port cycle ``M(n) + s + 2`` (a write
that completes in cycle ``w`` is in force from ``w + 1``), and each channel's
check starts with its first such sample taken with ``adc_valid`` high. Every
mismatch after that sample adds one to ``PATTERN_ERRORS(L)`` (16 bits,
saturating) and sets ``IRQ_STATUS.PATTERN_ERROR``. The counter clears when the
mode is switched on.
Samples in test-pattern mode are invalid for the rest of the datapath.

Baseline
~~~~~~~~

The baseline is computed per channel on ``x``. Samples are grouped in blocks
of ``2^B`` samples (``B`` = ``FILTER.BASELINE_SHIFT``, 3 to 6), and a block
starts at every index that is a multiple of ``2^B``. A block is accepted when
all its samples are valid and none of them is gated. The baseline target is

``target = (sum of the last 8 accepted block sums) >>> (B - 1)``

in units of 1/16 ADC count (arithmetic shift). The baseline ``b`` (signed,
16 integer and 4 fraction bits) follows the target at every accepted block:
``b = target``, except during a slew-limited recovery, when ``b`` moves toward
the target by at most ``FILTER.BASELINE_SLEW`` (in 1/16 counts). A recovery
starts when a saturation hold-off ends and ends at the first accepted block
whose step to the target is within the slew limit.

The result of a block (its acceptance or rejection, with the ``b`` and the
settling it leaves) is used from the first block start that comes
``2^B + 1`` or more sample periods after the block's last sample, with the
block's own ``B``. Without a TIME_SET load that is the first sample of block
``j + 2`` for block ``j``. The baseline-subtracted sample is

``y = clip16(x - ((b + 8) >>> 4))``

saturated to the signed 16-bit range.

Gate. Sample ``n`` is gated when it is saturated, or the channel is not idle
at ``n`` (see Trigger: in rise qualification, open, fall qualification, dead
time or hold-off), or ``n`` lies within ``NORMAL_DEADTIME`` samples after the
close of any Schmitt open, event or not (the undershoot guard).

Reacquisition. After a restart, and after a forced close, the window of
accepted blocks is emptied and refilled. While it holds fewer than 8 blocks,
blocks are accepted whatever the trigger state (only valid, unsaturated samples
outside a hold-off), the previous ``b`` is kept, and the channel is not
settled. When the eighth block is accepted ``b`` takes the target at once.
After reset ``b`` is 0.

``BASELINE(n)`` reads the integer part ``(b + 8) >>> 4`` of the baseline in
use, as a signed 16-bit value. After reacquisition the channel counts as
settled, and the new ``b`` is used, from the block start at which the result
of the eighth accepted block is first used. A block uses the ``B`` and slew in
force at its first sample, and a block with an invalid sample, or one across
which the sample index does not advance by one per sample (a TIME_SET load),
is never accepted.

Loads. Each sample's gate applies only to the block that summed the sample.
A TIME_SET load can give a sample after the load the index of a sample before
it, and the gate of the earlier sample still never marks a block that starts
after the load. Example with ``B`` = 3: block ``0x40`` to ``0x47`` ends at
sample period ``p``, periods ``p + 1`` and ``p + 2`` carry ``0x48`` and
``0x49``, and a load makes period ``p + 3`` carry ``0x48`` again. The block
started at ``p + 1`` is cut and never accepted. The new block ``0x48`` runs
from ``p + 3`` to ``p + 10`` and is judged only on its own gates, however the
gates of ``p + 1`` and ``p + 2`` turned out. The result of block ``0x40`` is
used from ``p + 11`` (index ``0x50``), the first block start at or after
``p + 9``, where without the load it would have been used from ``p + 9``. A
second load before ``p + 11`` only changes which period holds the first block
start at or after ``p + 9``.

Shaping
~~~~~~~

The trapezoid is computed on ``y`` with rise ``k = CH_SHAPE.RISE`` (1 to 128),
flat top ``m = CH_SHAPE.FLAT`` (0 to 128), ``l = k + m``, pole-zero constant
``M = CH_PZ.M`` and shift ``F = CH_SHAPE.PZ_SHIFT``:

* ``d(n) = y(n) - y(n-k) - y(n-l) + y(n-k-l)``
* ``p(n) = p(n-1) + d(n)``
* ``s(n) = s(n-1) + p(n) * 2^F + M * d(n)``

``s`` is kept modulo 2^40 as a signed value and is the trapezoid ``T(n)``.
Samples before the channel's restart count as 0, and ``p`` and ``s`` are 0
before it. The channel is not settled until ``2k + m`` samples have passed
since the restart.

Because the arithmetic is exact, ``T(n)`` equals, bit for bit, the output of
the same recursion computed in float64 (for example with SciPy's ``lfilter``
on ``y``, numerator ``(2^F + M) - M z^-1`` applied to ``d``, two integrators)
as long as no intermediate exceeds 2^53. Against an ideal pole-zero correction
with a real-valued ``M_ideal``, the height differs by at most
``|M - M_ideal * 2^F| * (sum of |d|)`` over the pulse, which is the rounding
bound that the shaping check uses (``M`` rounded to nearest gives at most
``0.5 * sum |d|`` in units of ``T``).

Fast filter. ``f(n) = floor((u(n) + ... + u(n - 2^S + 1)) / 2^S)`` with
``S = FILTER.FAST_SHIFT`` (0 to 3) and ``u = x`` in FIXED mode, ``u = y`` in
BASELINE_SUB mode. A second copy ``g(n)`` is always computed on ``y`` for the
constant-fraction timing. Samples before the restart count as 0.

Trigger
~~~~~~~

The Schmitt trigger runs on ``f`` of every valid sample, dead time included.
``above(n)`` is ``f(n) > THR_HI`` and ``below(n)`` is ``f(n) < THR_LO``
(signed compares, ``CH_THR``).

* From CLOSED, an ``above`` sample starts a rise run. The run qualifies after
  ``RISE_QUAL`` consecutive ``above`` samples; its first sample is the open
  sample ``o``. A sample that is not ``above`` aborts the run.
* While open, a ``below`` sample starts a fall run, and a sample that is not
  ``below`` cancels it. The run qualifies after ``FALL_QUAL`` consecutive
  ``below`` samples; its first sample is the close sample ``c`` and the
  trigger is CLOSED after its last sample.
* If any sample from ``o`` on has been saturated, no fall run starts before
  sample ``o + SAT_HOLDOFF``.

Each qualified rise is a Schmitt open. It is an event only if the channel met
every live condition except ``above`` at ``o``. Invalid samples are not live
and not idle, enter the filters as a restart (the shaping history restarts at
the next valid sample), and leave the trigger state and its runs unchanged.

Live. Sample ``n`` is live when all of these hold: the sample is valid, the
channel is enabled (``CH_MODE.ENABLE``), ``CTRL.ACQ_EN`` is set, the baseline
and shaping of the channel are settled, the trigger was CLOSED before ``n``,
``above(n)`` is false (a rise-run sample is never live, because a run that
qualifies puts it in the event's dead time),
``n`` is past the dead time of the last event, no event of the channel
awaits its report, and ``n`` is outside every saturation hold-off.
``LIVE(ch)`` counts live samples.

A write to ``CTRL.ACQ_EN`` acts on every channel from the first sample
period that starts after the cycle following the write, so each sample sees
the value in force when the ports took it. Clearing ``CTRL.ACQ_EN`` stops new
events only. An
event already open runs to its close and is reported, admitted and sent as
usual, and buffered events keep leaving, so ``STATUS.STOPPED`` sets only
after the last of them has left the stream.

Idle. Sample ``n`` is idle when the trigger was CLOSED before ``n``,
``above(n)`` is false, ``n`` is past the dead time of the last event, no event
of the channel awaits its report, and ``n`` is outside every hold-off. Idle
does not depend on ACQ_EN, ENABLE or settling. An event awaiting its report
keeps the channel busy, so a set never lands between the open and the report
point (it could change PEAK_DELAY or restart the shaper before the flat top is
sampled), and the baseline stays gated until the report.

Dead time. An event opened at ``o`` and closed at ``c`` keeps the channel dead
up to but not including ``max(o + NORMAL_DEADTIME, c)``, with the
``NORMAL_DEADTIME`` in force at each sample, so a larger value that the
channel takes after the close can make it dead again up to
``o + NORMAL_DEADTIME``. A saturated event is
also dead for at least ``SAT_HOLDOFF`` samples from ``o``. Because the channel
is live again only once the trigger is CLOSED, a pulse that starts in dead
time extends the dead time until it closes, and it is not an event.

Undershoot guard. A close at ``c`` (event or not) gates the baseline for
samples ``c`` to ``c + NORMAL_DEADTIME - 1``, with the ``NORMAL_DEADTIME`` in
force at ``c``. The guards of several closes add up, so a later close under a
shorter ``NORMAL_DEADTIME`` never ends an earlier guard.

Hold-off. Every saturated sample ``n``, in an event or not, makes samples
``n`` to ``n + SAT_HOLDOFF - 1`` a hold-off, with the ``SAT_HOLDOFF`` in force
at ``n``. A hold-off is dead time and gates the baseline.

Forced close. An event still open at sample ``o + MAX_DURATION`` is closed
there by force (``c = o + MAX_DURATION``) and reported with the FORCED flag. A
fall run that would qualify at that sample loses to the forced close. A
Schmitt open that is not an event is never closed by force, so a channel held
open that way recovers only through the commit time-out (see Configuration).
The trigger is then CLOSED and the baseline reacquires (see Baseline), and
the channel is not live until the baseline has settled again.

Duration. ``duration = c - o``, saturated to 16 bits. Durations, dead times,
hold-offs, guards and ``PEAK_DELAY`` count the valid samples of the channel,
which equals the index difference while the lane stays valid, so
``o + PEAK_DELAY`` is the ``PEAK_DELAY``-th valid sample after ``o``. The class is SATURATED
when a sample from ``o`` to ``c`` inclusive is saturated. ``T(o - 1)`` is the
trapezoid of the last valid sample before ``o``.

Pulse height and class
~~~~~~~~~~~~~~~~~~~~~~

Energy. ``E = clamp((T(o + PEAK_DELAY) - T(o - 1)) >>> ENERGY_SHIFT, 0, 65535)``,
with the difference taken modulo 2^40 as a signed value.

Class (Table 1 of the reference document):

.. list-table::
   :header-rows: 1

   * - Class
     - Rule
     - Dead time
     - Payload
   * - NORMAL (0)
     - no saturated sample from ``o`` to the close, duration < NORMAL_DEADTIME
     - ``NORMAL_DEADTIME`` from ``o``
     - energy ``E``
   * - ULTRAWIDE (1)
     - no saturated sample, duration >= NORMAL_DEADTIME
     - the duration
     - compressed energy and duration
   * - SATURATED (2)
     - a saturated sample from ``o`` to the close
     - the duration, at least SAT_HOLDOFF, and every hold-off
     - compressed energy and duration

Pile-up. An event is flagged PILED_UP when another rising crossing lies within
its shaping response. A rising crossing is a sample where ``above(n)`` is true
and ``f`` has been below ``THR_LO`` since the previous rising crossing. After
reset, and from the first sample under the new trigger settings of a set that
restarts the channel, the first crossing needs no re-arm. That sample is
``n + 1`` for a set applied at ``n``, ``a + 1`` for a forced apply at ``a``
(which is itself no crossing, see Configuration) and the first valid sample
after a lock. Note that this is earlier than the filter restart at ``n + 4``.
The event's own crossing is the one at ``o``. The flag is set when a rising
crossing, in dead time or not, lies in ``[o - (2k + m + PILEUP_GUARD), o - 1]``
or in ``[o + 1, o + PEAK_DELAY + PILEUP_GUARD]``. An event reported early by a
forced apply takes the second range only up to the sample before its report
point (see Configuration).

Report point. The event is reported after sample

``R = max(cq, o + PEAK_DELAY + PILEUP_GUARD, q + VETO_WINDOW, q + 16, o + CFD_WINDOW + 1)``,

where ``q = o + RISE_QUAL - 1`` is the sample at which the rise qualifies
and ``cq`` is the last sample of the qualified fall run (or the forced close
sample). The term ``q + VETO_WINDOW`` is the sample at which a CPD open at
``o + VETO_WINDOW`` is qualified, so the veto verdict is final by then. The
term ``q + 16`` lets the partner of a dual-gain pair qualify its open before
the first report of the pulse (``PAIR_WINDOW`` is at most 15), and
``o + CFD_WINDOW + 1`` leaves one sample for the interpolation of a crossing
at the end of the timing window. A channel has at most one event awaiting
its report and is not live while it has one, so reports of one channel leave
in the order of their opens.

Constant-fraction timing
~~~~~~~~~~~~~~~~~~~~~~~~

Every event is timed by a digital constant-fraction discriminator (CFD) on
the moving sum of the baseline-subtracted sample,

``G(n) = y(n) + y(n - 1) + ... + y(n - 2^S + 1)``

with ``S = FILTER.FAST_SHIFT``, so ``G`` is ``g`` before the division and
keeps its low bits. With ``D = CFD_DELAY`` (1 to 15) and
``F = CFD_FRACTION`` (1 to 7, in eighths), the bipolar signal is

``b(n) = 8 * G(n - D) - F * G(n)``

On the leading edge of a pulse ``b`` goes negative, and it comes back through
zero where the delayed sum reaches ``F/8`` of the current one. On a linear
rise that is ``8D / (8 - F) + (2^S - 1) / 2`` samples after the rise starts,
whatever the height of the pulse, since ``G`` sums ``2^S`` samples and so
lags the rise by ``(2^S - 1) / 2``. This holds while the ``2^S`` samples of
``G(n - D)`` at the crossing all lie on the rise, which is so when
``F * D / (8 - F)`` is at least ``(2^S - 1) / 2``. With the reset values
(``D`` = 4, ``F`` = 4, ``S`` = 2) it is 9.5 samples after the start, early on
the 34-sample edge of the reference document's pulse. Samples before the
channel's last filter restart count as 0 in ``G`` and in ``G(n - D)``, and
each ``b(n)`` uses the settings in force at sample ``n``.

Arming and crossings. The CFD of a channel is armed at sample ``n`` when
``b(n) <= -CFD_ARM``, and it stays armed while ``b`` is 0 or negative. A
crossing is a sample ``n0`` at which the CFD was armed at ``n0 - 1`` and
``b(n0) > 0``. Every crossing disarms the CFD. Its interpolated time is

``t = (n0 - 1) + r / 16``, with ``r = floor(16 * (-b(n0 - 1)) / (b(n0) - b(n0 - 1)))``

so ``r`` is 0 to 15 (``b(n0 - 1)`` is 0 or negative and ``b(n0)`` positive).
A crossing is not used for timing when any sample from ``n0 - D - 2^S`` to
``n0`` is saturated, because clipped samples move it: it is no candidate in
the selection below, and it still disarms. ``D`` and ``S`` are those in force
at ``n0``. A filter restart disarms the CFD.
Example: a step of height ``A`` at sample ``s`` gives ``b = -F * A`` at
``s`` and ``b = (8 - F) * A`` at ``s + D`` (for ``S`` = 0), so ``n0 = s + D``
and ``r = 2F``.

Event time. For an event opened at ``o`` that qualifies at ``q``, with
``W = CFD_WINDOW``:

* the event takes the latest crossing ``n0`` with
  ``o - W <= n0 <= min(q, o + W)``, if there is one;
* otherwise it takes the first crossing ``n0`` with ``q < n0 <= o + W``.

A crossing is never taken when it lies at or before the report point of the
channel's previous event, or when the channel's filters restart after it and
at or before ``q``. The previous
event's time is at or before its own report point, so event times never
decrease within a channel. The event time is then the time code of sample
``n0``, less one, with fraction ``r``. Without a crossing the event keeps the
time code of ``o``, fraction 0, and the NO_CFD flag. That happens when:

* the pulse is too small to bring ``b`` below ``-CFD_ARM``;
* the rise is too slow for the delay, so its crossing comes after ``o + W``;
* the samples around the crossing saturate (a fast rise into saturation);
* a forced apply reports the event before its crossing (see Configuration).
  An early report takes a crossing found up to the sample before its report
  point under the rules above;
* the filters restart (invalid samples) between the arming and the crossing.

A forced close at ``MAX_DURATION`` does not change the timing. ``W`` counts
the valid samples of the channel, like durations. The CFD settings
(``CFD_DELAY``, ``CFD_FRACTION``, ``CFD_WINDOW``, ``CFD_ARM``) are trigger
settings: a channel applies them with its pending set, they act from sample
``n + 1`` after the apply sample ``n``, and they never restart the channel.
An event therefore keeps the settings in force at its open until it is
reported.

Pairing and veto
~~~~~~~~~~~~~~~~

Veto. ``CPD_MASK`` marks charged-particle detector channels. An event on a
channel outside the mask, opened at ``o``, is vetoed when a Schmitt open
(event or not) of a CPD channel enabled at that open has its open sample in
``[o - VETO_WINDOW, o + VETO_WINDOW]``, with the event channel's
``VETO_WINDOW``. The comparison is made on the samples at which the opens
qualify, which is the same as on open samples while every channel has the
same RISE_QUAL. A CPD open is known when its rise qualifies, so the verdict
is final at ``o + VETO_WINDOW + RISE_QUAL - 1``, which the report point
covers. With ``VETO.ACTION`` = 0 the VETO flag is set and the event goes on.
With ``VETO.ACTION`` = 1 the event is discarded before admission: it counts in
``VETOED`` and not in ``FLUX``. ``VETOED`` counts every vetoed event in both
modes. Events of CPD channels are never vetoed.

Settings change the verdict at fixed cycles. A CPD open counts when its
channel is in ``CPD_MASK`` and enabled (the ENABLE of its active set) in port
cycle ``M(q) + 22``, where
``q`` is the sample period in which the later of the two opens qualifies. An
event is exempt when its own channel is in the ``CPD_MASK`` in effect in port
cycle ``M(R) + s + 31``, and ``VETO.ACTION`` in effect in that cycle applies
(``R`` is the report point and ``s`` the event's slot). The event's own open
counts like any other CPD open when its channel is in the mask at
``M(q) + 22``. An event that a forced apply reports early (see Configuration)
takes the verdict as it stands when its report reaches the stage, so a CPD
open that qualifies after its report point does not count.

Pairing. A detector read through two gains has a high-gain and a low-gain
channel, named by ``PAIR(p)`` (``HI_GAIN``, ``LO_GAIN``, ``ENABLE``, p = 0 to
7), on any lanes, the same lane included. A write to ``PAIR(p)`` that would
leave it enabled with ``HI_GAIN = LO_GAIN``, or with a channel that another
enabled ``PAIR`` of the shadow set names, returns PSLVERR and changes nothing.
Every committed set therefore names a channel in one enabled pair at most.

Match. Pulses are matched at their opens, on the samples at which the rises
of the two events qualify, as for the veto. When an event of one channel of
an enabled pair qualifies at ``q``, and the other channel has an event that
qualified at ``q'`` with ``q - q' <= PAIR_WINDOW`` and that is not matched
yet, the two events are matched. Two events that qualify in the same sample
match too. Only events take part: a Schmitt open that is not an event is
never matched, and neither is an event whose report point lies before ``q``
(possible only after a forced apply, which reports at once). ``PAIR`` and ``PAIR_WINDOW`` are taken in port cycle
``M(q) + 22``. Because the report point is at least ``q + 16`` and
``PAIR_WINDOW`` at most 15, both opens of a pulse have qualified before
either event reports.

Decision. Of the two reports of a matched pulse, the first to reach the
stage decides the gain kept. Reports reach the stage in the order of their
report point ``R``, then their slot. Two reports with the same ``R`` and slot
(on two lanes) come in one cycle, and the high-gain report then counts
first. The low gain is kept when the high-gain event has saturated by the
first report point ``R1``: one of its samples from ``o`` to ``R1``, both
included, is saturated, leaving out the samples after its close when its
fall run has qualified at ``R1`` or earlier. A saturation first seen at
``R1 + 1`` keeps the high gain. When the high-gain report is the first, that
is its class SATURATED. Otherwise the high gain is kept.

The kept report goes out under its own channel with PAIRED set, and with
GAIN_LOW set when it is the low gain's. The other report is absorbed: it
never reaches admission, counts in ``MERGED`` of its channel and in no other
counter (no ``FLUX``, ``LOST``, ``SENT``, class or ``VETOED`` count), so
``FLUX - LOST - SENT = RESIDENT`` holds on both channels at every moment. A
report of an event that was not matched goes out alone, with PAIRED and
GAIN_LOW clear. The stage keeps the fixed latency of every report, so the
admission time below holds for kept and unpaired reports alike.

Pairing and veto. Pairing acts first. The kept report carries its own
event's veto verdict, and is flagged or discarded by it and counted in
``VETOED``. The verdict of the absorbed report is not used. A pulse is
therefore vetoed once, through the gain that was kept, and never sent
through its other gain.

A match holds until both reports have passed, whatever a COMMIT does to
``PAIR`` or ``PAIR_WINDOW`` in the meantime (a pair disabled in mid-pulse
included). Only opens that qualify after the change use the new settings.
An event awaiting its report is always reported, except across a reset: a
forced apply reports it at once with FORCED, clearing ``CTRL.ACQ_EN`` lets
it finish, and invalid samples (a REALIGN) hold the trigger state until the
lane is valid again. Reset clears every match. An absorbed report therefore
always has its kept partner passed to admission or removed by the veto, and
a match never absorbs a report of a later pulse.

Admission and the event buffer
------------------------------

Reports reach admission in report order, up to four in one cycle (one a lane),
and within one cycle in lane order 0 to 3. Every report that reaches admission
counts in ``FLUX`` of its channel and in its class counter (and ``PILEUP``
when flagged).

Admission time. The report of an event with report point ``R`` on slot ``s``
of lane ``L`` is decided in port cycle ``M(R) + s + 33``.

Counts used by admission. ``RESIDENT(ch) = FLUX - LOST - SENT`` and
``free = 4096 - (sum of RESIDENT over all channels)``. An entry counts as
used from its admission until its packet's last word is accepted on the
stream. The decision in cycle ``t`` sees ``SENT`` up to the handshakes of
cycle ``t - 1`` and the decisions of earlier lanes in cycle ``t``.

Rule. A report of channel ``ch`` is admitted when all of these hold:

* ``STATUS.BUFFER_READY`` is set and no flush is in progress;
* ``free > 0``;
* ``RESIDENT(ch) < MIN_RESERVE`` or ``free > unmet``, where ``unmet`` is the
  sum over all channels of ``max(0, MIN_RESERVE - RESIDENT)``;
* the random drop does not take it.

Random drop. Each channel has a 16-bit Galois LFSR,
``next = (lfsr >> 1) ^ (lfsr[0] ? 16'hB400 : 0)``, seeded with
``LFSR_SEED ^ (16'h1111 * ch)`` (or ``16'h0001`` if that is zero) at reset and
at every COMMIT that changes ``LFSR_SEED``. It steps once for every report of
its channel that reaches admission, before the draw, and the draw is the low
8 bits of the new value. With ``excess = RESIDENT(ch) - SHARE`` the report is
dropped when ``excess > 0`` and ``draw < min(256, (excess << 8) >> RAMP)``.

Every report not admitted counts in ``LOST``. An admitted report reserves its
entry at once and waits in its lane's staging FIFO until the buffer writes it.
The buffer therefore never refuses a write, and the staging FIFOs never
overflow when every channel keeps ``NORMAL_DEADTIME`` of at least 16 samples
(the legal range of the register).

Buffer. 4,096 entries of the 64-bit event image with SECDED, one linked list a
channel. A single-bit error in data, link or free RAM is corrected and counted
(``ERROR_COUNTS.SINGLE``, ``IRQ_STATUS.SINGLE_ERROR``). The count adds one for
every word corrected, so a dequeue whose data and link words both hold a
single-bit error adds two in that cycle. A double-bit error in the data drops
that event into ``LOST``. A double-bit error in the link or free RAM empties
every list as a flush does and rebuilds the free list. Each dequeue with a
double-bit error in its data or link word, and each free-list word read with
one, adds one to ``ERROR_COUNTS.DOUBLE`` and sets
``IRQ_STATUS.DOUBLE_ERROR``.

Flush. The FLUSH command removes every resident event (those in the lists,
those admitted and still in a staging FIFO, and those already dequeued ahead
of the stream, up to three), counts each in ``LOST`` of its channel, and
rebuilds the free list. A packet whose first word is already
presented on the stream completes and counts in ``SENT``, because ``tvalid``
must hold until the handshake. For a FLUSH whose write completes in cycle
``w``, ``STATUS.FLUSH_BUSY`` is set from cycle ``w + 1`` to ``w + 4,098``. The
free list is rebuilt in cycles ``w + 2`` to ``w + 4,097``, in which
``STATUS.BUFFER_READY`` is clear. The removed events of each channel count in
``LOST`` from cycle ``w + 2`` on, three a cycle (two in a cycle in which
admission also drops a report of the channel), so the last of them has
counted before the rebuild ends. Every report that reaches admission while
``FLUSH_BUSY`` is set is dropped into ``LOST``.

Scheduler and stream
--------------------

Packets are never interleaved. At each packet boundary the scheduler sends the
oldest waiting time packet, else a pending engineering packet, else a waiting
spectrum packet if the spectrum counter can pay it, else a waiting waveform
packet if the waveform counter can pay it, else an event of the next
channel with a resident event in round-robin order after the last channel
served, if the event counter can pay it. A spectrum or waveform packet that
waits for credits does not hold back the sources after it. Once no time or engineering packet waits, a channel with a
resident event is granted a dequeue within 16 event grants. Up to three events
are dequeued ahead of the stream, so at most 18 event packets of other
channels leave before its own.

Budget. Event, spectrum and waveform packets are paid from three credit
counters, the event counter set by ``LINK_BUDGET`` and ``BUDGET_BURST``, the
spectrum counter by ``SPEC_BUDGET`` and ``SPEC_BURST`` and the waveform
counter by ``WAVE_BUDGET`` and ``WAVE_BURST``. Every cycle the budget (0 to
4,500) is added to the counter's accumulator, and each time the accumulator
reaches 4,500 it gives up 4,500 for one credit, up to the counter's cap. The
credit is added in the next cycle and can pay a packet that takes its credits
in that cycle. It is lost if the counter holds its cap in that cycle, also
when a packet takes credits in it. The cap is ``max(BUDGET_BURST, 2)`` for events, ``SPEC_BURST`` (517 or more) for
spectra and ``WAVE_BURST`` (517 or more) for waveforms, so every counter can
always pay a whole packet of its kind. The counters are 0 after reset. A
counter that holds more credits than a lowered cap is cut to the cap when
the cap takes effect at a packet boundary. A
packet paid from a budget starts only when its counter holds credits for all
its words (2 for an event, 517 for a spectrum, ``5 + LENGTH / 2`` for a
waveform), and all of them are taken from the counter in the cycle before its
first word is presented, in which the scheduler loads it. It then runs at one
word a cycle whenever ``tready`` is high, whatever the budget does meanwhile,
so a budget lowered to 0 never stalls a packet that has started. A budget of
4,500 gives a credit every cycle, which lets budgeted packets follow back to
back. Time and engineering packets are outside the budgets, so a time packet
waits behind at most one packet of 517 words.

Stream. ``tvalid`` once raised stays high with the same ``tdata`` and
``tlast`` until the handshake. With the budgets unlimited and ``tready`` high,
event, spectrum, waveform and time packets follow back to back at one word a
cycle. An
engineering packet starts only after the stream has been idle for two cycles,
so that its snapshot counts the packet before it, and its first word follows
a few cycles later. ``SENT(ch)`` counts at the
handshake of an event packet's last word.

Engineering period. An engineering packet is requested every
``ENG_PERIOD`` milliseconds (112,500 sample periods each, 1 to 1,000), counted
in sample periods from sample index 0 after the first lock. A new ENG_PERIOD
acts at the next millisecond boundary: the request comes at the first boundary
at which the milliseconds since the last request reach it. A request that
finds the previous one still waiting (requested and not yet granted) is merged
into it and counted (``ERROR_COUNTS.ENG_MERGED`` and ``IRQ_STATUS.ENG_MERGED``). The
counters in the packet are a snapshot taken in the cycle the packet is
granted, so its ``SENT`` values count exactly the event packets before it on
the stream.

Energy spectra
--------------

The block keeps a 512-bin energy spectrum of every channel on chip, so the
instrument has complete spectra while the link budget drops events. A report
counts in its channel's spectrum exactly when it counts in ``FLUX``, so over
one integration the total of a channel's spectrum equals the increase of its
``FLUX``. Spectra are off after reset.

Each lane has two banks, and each bank holds one 512-bin spectrum for each of
the lane's four channels. While spectra are on, one bank of every lane
accumulates and the other is read out and then cleared. All lanes swap
together at a boundary, and every report falls in exactly one integration.

Bins
~~~~

A report of channel ``ch`` goes to one bin by its class. With ``OFFSET`` and
``SHIFT`` from ``CH_SPEC(ch)`` and the NORMAL energy ``E`` (payload bits
15:0):

.. list-table::
   :header-rows: 1

   * - Bin
     - Reports
   * - 0
     - NORMAL, ``E < OFFSET`` (underflow)
   * - 1 + v, for v = 0 to 507
     - NORMAL, ``v = (E - OFFSET) >> SHIFT``
   * - 509
     - NORMAL, ``(E - OFFSET) >> SHIFT`` of 508 or more (overflow)
   * - 510
     - ULTRAWIDE
   * - 511
     - SATURATED

Flags do not matter: piled-up, paired, vetoed (flagged), forced and NO_CFD
reports are binned like the others. Reports that do not reach admission (an
absorbed pair partner, a discarded veto) are in no spectrum, as they are in no
``FLUX``. Bin counts are 32 bits and saturate at ``2^32 - 1``.

Boundaries and the swap
~~~~~~~~~~~~~~~~~~~~~~~

Spectra use the millisecond grid of the engineering period: a millisecond
boundary is the start of every sample period whose count since sample index 0
after the first lock is a positive multiple of 112,500. For a boundary at sample period
``n`` the swap cycle is

``S = M(n) + 33``

A report belongs to the integration that accumulates in its admission cycle
``M(R) + s + 33``, so a report with its admission cycle before ``S`` is
counted in the integration that the boundary ends and one in ``S`` or later in
the next. On the regular grid that is the report point: ``R < n`` counts
before the boundary and ``R >= n`` after it. A report is counted in the bank
of its admission cycle even when the swap comes while it waits for its bank
slot or is in flight.

While an integration is open, a boundary comes at the millisecond boundary at
which the milliseconds since the integration opened, or since its last
deferred boundary, reach the ``SPEC_PERIOD`` latched when it opened. At a
boundary the unit swaps when the readout bank is free (its readout sent and
its clear done, see Readout) in cycle ``S``:

* the open integration closes, and its bank becomes the readout bank;
* if ``SPEC_CTRL.ENABLE`` of the active set is 1 in cycle ``S``, the next
  integration opens in the other bank, else spectra stop after this readout.

When the readout bank is not free in cycle ``S`` the swap is deferred: the
integration stays open to the next boundary, ``SPEC_PERIOD`` milliseconds
later, ``SPEC_OVERRUNS`` adds one within 16 cycles of ``S`` and
``IRQ_STATUS.SPEC_OVERRUN`` is set. No
count is lost while the sink is slow. ``ENABLE`` is read only at boundaries
while an integration is open, so clearing it ends the integration in progress
at its next boundary, and that last spectrum is still sent.

The first integration after reset uses bank 0, and the banks alternate at
every swap. A bin of slot ``s`` is the bank word at address ``512 * s + bin``.

Enable and clear
~~~~~~~~~~~~~~~~

The bank RAMs are not reset. When no integration is open and the active
``SPEC_CTRL.ENABLE`` is 1, the unit first clears every bank that is not being
read out, then opens an integration at the next millisecond boundary. If
``ENABLE`` takes effect in cycle ``E`` (the cycle after the COMMIT access
completes), the first integration opens at the first millisecond boundary
whose swap cycle ``S`` is ``E + 2,052`` or later, provided ``ENABLE`` is
still 1 in cycle ``S``. If it is 0 then, no integration opens, and a later
enable starts again with a clear. An integration always opens in the bank
that did not hold the previous one. A bank being read out is never cleared by an enable:
its readout and its own clear go on, and the next swap waits for them as
usual. An enable during the clear that follows a readout lets that clear
finish as it is. Re-enabling during the last readout of a stop therefore opens an
integration in the other bank and leaves the readout intact.

From ``E`` until its first integration opens the unit waits, and it reads
``ENABLE`` only in the swap cycles of the boundaries it meets. A boundary before ``E + 2,052``
leaves the wait as it is, whatever ``ENABLE`` is then. Changes of ``ENABLE``
between two boundaries are not seen, so turning it off and on again during the
wait starts no new clear and does not move the opening, even when the last
change comes less than 2,052 cycles before the boundary. For example,
``ENABLE`` takes effect at 1 in cycle 10,000 (``E``), at 0 in cycle 440,000
and at 1 again in cycle 449,500. The boundary with ``S`` = 450,040 finds it at
1 and opens the integration there, because the clear that started in cycle
10,000 is done. Had it been 0 in cycle 450,040, the wait would have ended, and
the enable after it would clear the banks again.

Spectrum settings (``SPEC_CTRL``, ``SPEC_PERIOD``, ``SPEC_MASK`` and
``CH_SPEC``) are written to the shadow and committed with COMMIT. They act in
the cycle after the COMMIT access completes, like the other settings outside
the lanes, but the unit takes ``SPEC_PERIOD``, ``SPEC_MASK`` and the bin map
only when an integration opens, as they stand in its swap cycle. No spectrum
therefore mixes two bin maps, and a later COMMIT never changes what an
integration sends. ``SPEC_BUDGET`` and ``SPEC_BURST`` act at the next packet
boundary.

Context of an integration
~~~~~~~~~~~~~~~~~~~~~~~~~

Each integration keeps, from the swap cycle that opens it:

* the channel mask (``SPEC_MASK``) and the bin map (``CH_SPEC`` of every
  channel), which decide which reports are counted and where;
* the start time, the 48-bit sample counter of sample period ``n``;
* the sequence number, 0 for the first integration after reset and one more
  for each integration opened since (16 bits, wrapping);
* per channel, the flags below, all 0 when it opens.

Reports of channels outside the mask are not counted. Per channel:

* SETTINGS is set when the channel takes a pending set that changes any of
  its lane settings (any field of the registers 0x080 to 0x09C or of its
  channel registers +0x00 to +0x10). A take at sample ``n`` on slot ``s``
  counts in the integration that a report with report point ``n`` of that
  channel would count in (admission cycle ``M(n) + s + 33``). A forced apply
  at sample ``a`` counts as a take at ``a - 1``. Its energies can change scale
  within such a spectrum.
* UNCORRECTABLE is set when an uncorrectable error is found in one of the
  channel's bins of this integration, while it accumulates or in its readout.

When the integration closes it also has its length, the number of sample
periods from its opening boundary to its closing one (counted, so a TIME_SET
does not change it, and saturating at ``2^32 - 1``), the number of live
samples of each channel in those sample periods (the increase of ``LIVE(ch)``
over them, modulo ``2^32``), and EXTENDED, set when at least one of its
boundaries was deferred.

Readout
~~~~~~~

A closed integration is sent as one spectrum packet per channel of its mask,
in increasing channel order (see Spectrum packet). Readout starts once every
report counted in the bank has been added to it. A mask of 0 sends nothing.
Once the last word of the last packet has been accepted in cycle ``t``, the
bank is cleared in 2,048 cycles and is free from cycle ``t + 2,052`` on. A
readout with no packet frees its bank from ``S + 2,052`` on.

Errors
~~~~~~

Every bank word holds a 32-bit count and 7 SECDED bits, the code of the event
buffer narrowed to 32 data bits. A word with one flipped bit is corrected when
it is read, by the accumulation or by the readout, and each such read adds one
to ``SPEC_ERRORS.CORRECTED`` and sets ``IRQ_STATUS.SPEC_SINGLE``. A word with
two flipped bits is uncorrectable. When the accumulation reads one, the bin
restarts from zero and the report is counted in it, so it holds 1. When the
readout reads one, the packet carries 0 for that bin. Either adds one to
``SPEC_ERRORS.UNCORRECTABLE``, sets ``IRQ_STATUS.SPEC_DOUBLE`` and sets
UNCORRECTABLE of the channel in the integration the bank holds. For an
increment, that is the integration its report counts in, also when the report
was admitted before a swap and its read comes after it. The counters show a
detection within 16 cycles.

The code. Bits 31:0 of a word hold the count, bits 37:32 the check bits and
bit 38 the parity of bits 37:0. Count bit ``j`` sits at position ``p(j)``, the
``(j + 1)``-th integer from 3 up that is not a power of two (3, 5, 6, 7, 9 and
so on up to 38), and check bit ``i`` (word bit ``32 + i``) at position
``2^i``. Check bit ``i`` is the XOR of the count bits whose position has bit
``i`` set, so the word of a zero count is all zeros. A read takes the
syndrome, the stored check bits XOR those of the stored count, and the parity
of all 39 bits:

.. list-table::
   :header-rows: 1

   * - Parity
     - Syndrome
     - Finding
     - Count read
   * - even
     - 0
     - none
     - as stored
   * - odd
     - 0 to 38
     - corrected
     - as stored, with count bit ``j`` inverted when the syndrome is ``p(j)``
   * - odd
     - 39 to 63
     - uncorrectable
     -
   * - even
     - not 0
     - uncorrectable
     -

Three flipped bits give odd parity, so such a word can be taken as corrected
with a wrong count, and no uncorrectable error is seen.

Upsets and bank access. An upset changes a stored word between two edges. We
say it is in cycle ``f`` when it comes after the edge of cycle ``f - 1`` and
before the edge of cycle ``f``, so an access in cycle ``f`` sees it. The first
read of the word after an upset finds it, and a write before any read erases
it. A read finds every upset since the word was last written, with all their
flipped bits inverted together: two upsets of the same bit cancel and leave
nothing to find, and two upsets of different bits make the word
uncorrectable. The accesses are made in these cycles:

.. list-table::
   :header-rows: 1

   * - Access
     - Cycle
   * - Increment read of a report of slot ``s`` admitted in cycle ``a``
     - the first cycle ``r`` from ``a + 3`` on in which ``r - r0 - 2s`` is a
       multiple of 8
   * - Increment write of that report
     - ``r + 5``
   * - Clear of word ``w`` (``512 * s + bin``) of a bank that an enable
       clears
     - ``E + 3 + w``
   * - Clear of word ``w`` after a readout
     - ``t + 3 + w``, with ``t`` the cycle its last word was accepted, or the
       swap cycle ``S`` of a readout with no packet
   * - Readout read of a bin
     - once, after the last increment write of the bank and before the bin's
       word is presented on the stream

Here ``r0`` is the first edge after the internal reset ends, the second edge
after the first one that samples ``rst_n`` high. An increment write puts back
the count its read found plus one (or 1 after an uncorrectable read), so an
upset between an increment's read and its write is lost. The specification
does not fix the cycle of a readout read within its span, so an upset of a bin
that comes while its packet is being read out may be found by the readout or
not, and if not, the clear after the readout erases it. For example, with
``r0`` = 22, a report of slot 2 admitted in cycle 1,000,004 is read in cycle
1,000,010 and written in 1,000,015. A double upset of its word in cycle
1,000,010 restarts the bin, and one in cycle 1,000,011 is lost.

Reset, FLUSH, TIME_SET and ACQ_EN
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset stops spectra, abandons any integration, readout or clear in progress
and leaves the RAMs as they are. A spectrum packet on the stream is cut like
any packet, since ``tvalid`` is low during reset. Software enables spectra
again with a COMMIT, which clears both banks of every lane first. FLUSH does
not touch spectra. A TIME_SET changes the start time of the integrations that
open after it, never their length. ``CTRL.ACQ_EN`` only stops new events, so
an integration open while it is 0 counts nothing but runs on.

Spectra and the budget
~~~~~~~~~~~~~~~~~~~~~~

Spectrum packets are paid from a credit counter of their own (see Scheduler
and stream), so spectra never take the event budget. The link carries
``LINK_BUDGET`` plus ``SPEC_BUDGET`` plus ``WAVE_BUDGET`` plus the time and
engineering packets.

Burst feed and trigger
----------------------

Each instance feeds the burst trigger block of its ASIC (see Burst trigger
block) with every report that counts in ``FLUX``, and takes the block's
trigger back as a burst packet on its own stream.

Feed
~~~~

``burst_feed`` carries one entry a lane and a ``live`` bit, all registered at
the port.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - ``lane[L].valid``
     - 1
     - a report of lane ``L`` that counts in ``FLUX``
   * - ``lane[L].slot``
     - 2
     - its slot ``s``, so its channel is ``4L + s``
   * - ``lane[L].veto``
     - 1
     - its VETO flag (a flagged veto, see Pairing and veto)
   * - ``lane[L].bin``
     - 9
     - its spectrum bin (see Bins of Energy spectra)
   * - ``live``
     - 1
     - the instance counts as it did before (see below)

The entry of a report with admission cycle ``A = M(R) + s + 33`` is valid at
the port in cycle ``A + 2``, and an entry is valid exactly when a report
counts in ``FLUX``, so the feed of a lane shows at most one report a cycle.
The bin is computed from the report with ``CH_SPEC(ch)`` of the active
configuration in cycle ``A``, which a COMMIT changes in the cycle after
the access, whether spectra are on or off. An integration's latched context
plays no part in the feed. Example: a COMMIT of a new ``CH_SPEC`` completes
in cycle ``w``. Reports admitted up to cycle ``w`` take the old map and show
at the port up to cycle ``w + 2``. Those admitted from ``w + 1`` on take the
new map and show from ``w + 3`` on, the cycle in which ``live`` is low for
that commit.

``live`` at the port in cycle ``c`` is 1 when all of these hold in cycle
``c - 2``: the internal reset has ended, ``CTRL.ACQ_EN`` is 1, all four lanes
are locked, ``adc_valid`` is high on all four lanes at the port, no
``CTRL.TEST_PATTERN`` bit is set, and the cycle is not a change cycle. The
``CTRL`` bits are those in force in that cycle, so a write that completes in
cycle ``w`` acts on ``live`` from cycle ``w + 3``. A lane whose ``adc_valid``
is low has invalid samples, as in test-pattern mode, so its gap clears
``live`` too. A change cycle is one in which either:

* a channel takes a pending set whose channel settings differ from its
  active ones in any field (the take that SETTINGS of Energy spectra counts).
  ``VETO_WINDOW`` is such a setting;
* the system settings become active after a COMMIT (the cycle after the
  access) and differ from the old ones in ``CH_SPEC`` of any channel, any
  ``PAIR(p)``, ``PAIR_WINDOW``, ``CPD_MASK`` or ``VETO.ACTION``.

So ``live`` is low for one cycle after each such change, and the burst block
restarts the instance's history at its next bin boundary. While the internal
reset is asserted the whole feed is 0.

A take at sample ``n`` on slot ``s`` is a change cycle in port cycle
``M(n) + s + 18``, the cycle of the trigger status that takes the set, one
cycle before the new active set shows. A forced apply at sample ``a`` acts as
a take at ``a - 1`` and is a change cycle in ``M(a) + s + 14``. The lanes
count as locked from cycle ``M(i) + 2``, where ``i`` is the first sample of
the lock's grid (sample 0 after reset, the first sample of the new grid after
a REALIGN, see Frame lock), up to and including the cycle in which a REALIGN
acts. For example, with ``ACQ_EN`` already set, a lock whose sample 0 starts
at cycle 108 gives ``live`` at the port from cycle 112 on.

Trigger
~~~~~~~

``burst_trigger`` is sampled at the port. A cycle ``P`` with ``valid`` high
is one trigger, and a ``valid`` held for n cycles is n triggers. It
increments ``BURST_COUNT`` and sets ``IRQ_STATUS.BURST``, both shown from
cycle ``P + 2`` on, whatever ``CTRL.BURST_EN``. When ``CTRL.BURST_EN`` is 1
in cycle ``P`` (a write that completes in cycle ``w`` acts from ``w + 1``) it
also queues a burst packet in the time packet FIFO with the time code of
``P`` (its sample index, and fraction ``4 * phase`` as for a UTC strobe). The
burst packet of cycle ``P`` enters the FIFO with the other time packets whose
times fall in ``P``, after them, so the order is carry, PPS, UTC, burst. A
burst packet that finds no free place is dropped and counted in
``ERROR_COUNTS.TIME_DROPS`` and sets ``IRQ_STATUS.TIME_FIFO_DROP`` like any
time packet. While the internal reset is asserted the port is ignored. Before
the first lock the packet carries time 0, like a UTC packet.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - ``valid``
     - 1
     - one cycle per trigger
   * - ``number``
     - 8
     - sequence number of the trigger
   * - ``level``
     - 4
     - level of the firing test, 0 to 9
   * - ``range_index``
     - 2
     - range of the firing test
   * - ``instances``
     - 4
     - the instances that passed the firing test

Waveform snapshots
------------------

The snapshot unit records short stretches of the waveforms of up to four
channels, at one of four points of the lane pipeline, around a trigger open,
a FORCE command or a burst trigger pulse, and sends each record as waveform
packets on the stream (see Waveform packet). Events, spectra and the burst
feed run on unchanged, whatever the unit does. The unit is idle after reset.

A record is ``LENGTH`` consecutive samples of each enabled capture channel.
The unit keeps the latest 1,024 samples of every capture channel in a ring.
When a candidate is accepted, the unit lets the ring fill until the record's
last sample is in it, then stops writing (the ring freezes), sends one packet
per enabled capture channel and, in CONTINUOUS mode, arms again.

Taps
~~~~

``SNAP_CTRL.TAP`` chooses one point of the lane pipeline for every capture
channel. Each sample becomes one 16-bit sample word:

.. list-table::
   :header-rows: 1

   * - TAP
     - Sample word
     - Latency ``L`` (cycles)
   * - RAW (0)
     - bit 15 the sample's saturation flag, bits 14:0 the trimmed sample
       ``x`` clipped to -16,384 to 16,383
     - 7
   * - BASELINE_SUB (1)
     - ``y``, the baseline-subtracted sample that the shaper takes
     - 7
   * - FAST (2)
     - ``f``, the fast filter of the trigger (on ``x`` in FIXED mode, on
       ``y`` in BASELINE_SUB mode)
     - 15
   * - SHAPED (3)
     - ``clamp(T >>> ENERGY_SHIFT, -32,768, 32,767)``, the trapezoid shifted
       by the channel's energy shift and saturated to 16 signed bits
     - 15

``x``, ``y``, ``f`` and ``T`` are those of Channel datapath, including the
zero history after a restart. An invalid sample (its lane not locked, its
``adc_valid`` low, or its lane in test-pattern mode) has the sample word 0 on
every tap. The SHAPED tap of sample ``n`` uses the ``ENERGY_SHIFT`` of the
channel's active set at that sample: a take at sample ``m`` (a forced apply at
``a`` counts as a take at ``a - 1``) acts on the SHAPED words from sample
``m + 2`` on.

The slot-``s`` sample of sample period ``n`` leaves its lane's tap in port
cycle ``M(n) + s + L``, one sample period (RAW, BASELINE_SUB) or three (FAST,
SHAPED) after the input stage, whose output shows it in cycle
``M(n) + s + 3``. The unit takes that latency off, so every
sample of a record is labelled with the sample period ``n`` in which it
entered the lane, whatever the tap. A step on the ADC input at sample ``n``
therefore shows at sample ``n`` of a RAW record and no earlier than sample
``n`` of a FAST record, and the reference sample of an open is the open
sample ``o`` on every tap.

Ring count
~~~~~~~~~~

The unit counts sample periods on a count of its own, the ring count ``P``.
It is 0 at sample index 0 after reset and advances by one every sample period,
also across a relock, so it equals the sample index that the sample counter
would show without TIME_SET loads. A TIME_SET never moves the ring count.
Capture channel ``c`` owns ring words ``512c`` to ``512c + 511``, and its
sample ``n`` is held in word ``512c + (P(n) >> 1) mod 512``, in bits 15:0
when ``P(n)`` is even and in bits 31:16 when it is odd. A ring word holds the
two sample words and 7 SECDED bits (see Errors of Waveform snapshots).

Capture channels
~~~~~~~~~~~~~~~~

``SNAP_CAPTURE(c)`` names the channel of capture channel ``c`` (0 to 3) and
enables it. Any channel can be named, two capture channels may name the same
channel, and two capture channels on the same slot of different lanes take
their samples in the same cycle. A record holds every capture channel, and
one packet is sent for each enabled capture channel, in increasing ``c``.

Arming
~~~~~~

The unit arms in an arming cycle ``X`` and takes then the active ``SNAP_``
settings (``SNAP_CTRL``, ``SNAP_TRIG_MASK``, ``SNAP_PRESCALE``, ``SNAP_PRE``,
``SNAP_LENGTH`` and every ``SNAP_CAPTURE``), which it keeps until it arms
again. A COMMIT whose access completes in cycle ``C`` makes new settings
active from cycle ``C + 1``, so an arming in cycle ``C`` or before takes the
old ones. If the settings taken have MODE OFF, the unit becomes idle
instead of armed. A COMMIT never arms the unit by itself, so after reset, and
whenever it is idle, software arms it with SNAP_ARM. The arming cycle is:

* ``w + 1`` for a SNAP_ARM or SNAP_ABORT whose write completes in cycle
  ``w``, if no packet of the unit is on the stream in cycle ``w + 1``;
* otherwise, the cycle after the last word of that packet is accepted;
* in CONTINUOUS mode, the cycle after the last word of a record's last packet
  is accepted.

A packet is on the stream from the cycle its header is presented (``tvalid``
high with it) to the cycle its last word is accepted. In SINGLE mode the unit
becomes idle in the cycle after the last word of the record's last packet is
accepted.

Every change of state in a cycle ``X`` (an arming, a drop by SNAP_ARM or
SNAP_ABORT, the end of a SINGLE record) is seen by the candidates of the
decision periods ``D`` with ``M(D) >= X + 1``. Candidates of earlier periods
see the state before it, so a candidate of the period in which a SINGLE
record ends is missed, not ignored.

Arming starts a fresh fill. The fill start ``a`` is the first sample period
with ``M(a) >= X + 1``, and the unit writes the ring with samples ``a`` on.
From period ``a`` on the unit is armed, and the prescale count restarts at 0.
Until period ``a`` it keeps the state it had before the arming, so a
candidate decided in an earlier period sees that state. A record accepted in
such a period is dropped at ``a`` like any other held record.

Candidates
~~~~~~~~~~

A candidate has a reference sample ``r`` and a decision period ``D``:

.. list-table::
   :header-rows: 1

   * - Source
     - When
     - Reference ``r``
     - Decision period ``D``
   * - open (0)
     - a Schmitt open, event or not, of a channel in the armed
       ``SNAP_TRIG_MASK``, whose rise qualifies at sample ``q``
     - ``q - (RISE_QUAL - 1)``, with the ``RISE_QUAL`` in force at ``q``,
       which is the open sample ``o`` while the lane stays valid
     - ``q + 6``
   * - FORCE (1)
     - a SNAP_FORCE whose write completes in cycle ``w``
     - the first sample period ``r`` with ``M(r) >= w + 2``
     - ``r``
   * - burst (2)
     - a cycle ``P`` with ``burst_trigger.valid`` high, while the armed
       ``SNAP_CTRL.BURST`` is 1, whatever ``CTRL.BURST_EN``
     - the sample period of cycle ``P``
     - ``r + 1``

An open candidate is therefore decided ``RISE_QUAL + 5`` samples after its
open sample, at most 260. SNAP_FORCE writes whose references fall in the same
sample period make one FORCE candidate, and burst pulses of one sample period
are decided in the order of their cycles. Candidates are decided one at a time, in order of
their decision period, and within one period in this order: FORCE, burst,
then opens in increasing channel number. While the unit is idle every
candidate, FORCE included, is ignored and counted nowhere.

The candidates of decision period ``D`` are judged with the settings of the
last arming in a cycle up to ``M(D) + 2`` (the trigger mask, the prescale and
the PRE), and against the state that the rule of Arming gives for ``D``. An
arming in a later cycle applies from the next decision on, so its new
prescale or PRE never changes a decision half way.

A relock can make the last period of the old grid shorter than four cycles
(see Frame lock). If that period is ``D`` and lasts ``k`` cycles (1 to 3),
the decision of ``D`` takes the FORCE, the bursts and the opens of lanes 0 to
``k - 1`` as usual, and the opens of lanes ``k`` to 3 are not decided and
counted nowhere, not even by the prescale. For the rules of Arming and the
reference of a FORCE, ``M(D + 1)`` then counts as ``M(D) + 4``. The decision
of ``D + 1`` still takes the settings of the last arming in a cycle up to
``M(D + 1) + 2``.

Prescale. ``SNAP_PRESCALE`` (N) keeps one open candidate in N. The open
candidates decided from period ``a`` on are numbered 1, 2 and so on, in the
order above and whatever the state of the unit until it is idle or arms
again, and those whose number is a multiple of N are kept.
The others are dropped by the prescale and counted nowhere. FORCE and burst
candidates are always kept. A COMMIT that changes SNAP_PRESCALE after more
than ``2^52 - 1`` opens have been numbered since ``a`` (at 16 a period, at
least ``2^48`` sample periods) continues the numbering under the new
prescale from their number modulo ``2^52``.

Ready rule and even start. A record always starts on an even ring count. For
a kept candidate, the PRE used is ``PRE`` when ``P(r) - PRE`` is even and
``PRE + 1`` when it is odd. The record's first sample is ``f = r - PRE used``
and its last sample is ``l = f + LENGTH - 1``, so it fills ``LENGTH / 2``
whole ring words of each capture channel, at most 512. A kept candidate is
accepted when the unit is armed (no candidate has been accepted since the
fill start) and ``f >= a``, that is, when at least ``PRE used`` samples have
been written since arming. It then counts in ``SNAP_CAPTURES`` and the unit
is filling. Every other kept candidate, one that finds the unit armed with
``f < a``, filling, frozen or sending, counts in ``SNAP_MISSED``.

Freeze. After an accepted candidate the unit writes on until sample ``l`` of
every capture channel is in the ring, and then writes no more (the ring is
frozen). When ``l`` is already in the ring at the decision, the ring freezes
at the decision. The PRE limit (512), the even start and the decision delay
(at most 260 samples) keep ``f`` within the last 1,024 samples of the ring
until the freeze, so every record is complete. The record's flags (see
Status word) cover the samples from ``f`` to ``e = max(l, D)``, and REALIGN
a few periods around them. Once the ring
is frozen and the flags are final, the record is ready: in a port cycle from
``M(e) + 20`` to ``M(e) + 40`` the unit sets ``IRQ_STATUS.SNAP_READY`` and
offers its first packet.

Reference time. The packet carries the 48-bit time code of the reference
sample, computed as the sample counter of the decision period ``D`` less
``D - r`` (modulo 2^48). It is the sample counter of period ``r`` unless a
TIME_SET load takes effect in a period from ``r + 1`` to ``D``, which also
sets the record's TIME_SET flag. A burst record's reference time is then the
time of the burst packet of the same pulse, without its fraction.

Readout
~~~~~~~

A frozen record is sent as one packet per enabled capture channel of the
armed settings, in increasing capture channel, each paid from the waveform
credit counter (see Scheduler and stream). Sample word ``i`` of a packet
(word ``4 + i``) holds record samples ``2i`` and ``2i + 1``, which are samples
``f + 2i`` and ``f + 2i + 1`` of the capture channel. The ring is never
written while the record is frozen, so every word is read exactly as it was
written, apart from upsets.

Status word. Each packet's status word flags what happened to its capture
channel from sample ``f`` to sample ``e = max(l, D)``, whose port cycles run
from ``M(f)`` to ``M(e) + 3``. When the decision comes after the record's
last sample, an event after ``l`` and up to ``D`` is therefore flagged too.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - CORRECTED
     - a sample word of this packet was read with a correctable error
   * - 1
     - UNCORRECTABLE
     - a ring word of this packet was read with an uncorrectable error. Both
       of its samples are sent as 0.
   * - 2
     - INVALID
     - a sample from ``f`` to ``e`` of this capture channel was invalid (the
       word of such a sample is 0)
   * - 3
     - TEST_PATTERN
     - the ``CTRL.TEST_PATTERN`` bit of the channel's lane was set in a port
       cycle from ``M(f)`` to ``M(e) + 3``
   * - 4
     - REALIGN
     - a REALIGN acted in a sample period from ``f - 5`` to ``e + 4``
   * - 5
     - SETTINGS
     - the channel took a pending set that changes any of its lane settings
       (any field of 0x080 to 0x09C or of its channel registers +0x00 to
       +0x10) at a sample ``m`` with ``f - 5 <= m <= e - 1``, which takes in
       every set that acts on a sample of the record. A forced apply at ``a``
       counts as a take at ``a - 1``.
   * - 6
     - TIME_SET
     - a TIME_SET load took effect at a sample period ``p`` with
       ``f < p <= e``, so the samples or the reference time mix two time
       scales

Across a relock, samples that are in flight in the lanes when the new grid
starts can be written one period off. So in a record flagged REALIGN, the
words of the samples from five periods before to five periods after the
period in which a REALIGN acts are not specified, whenever the new grid
starts. Every other word is, and the words of the samples while a lane is
unlocked are 0 as for any invalid sample.

Commands
~~~~~~~~

``CMD.SNAP_ARM``, ``CMD.SNAP_FORCE`` and ``CMD.SNAP_ABORT`` act in the cycle
after the write, ``w + 1``. SNAP_ARM and SNAP_ABORT have the same effect in
every state: every packet of a held record that is not on the stream in cycle
``w + 1`` is dropped and never sent, a packet that is on the stream completes,
and the unit arms (see Arming). So a record that is filling or frozen is
dropped, and a SINGLE record that has been sent is followed by a new fill. When
several bits are written together, SNAP_ARM and SNAP_ABORT act first, then
SNAP_FORCE, so with ``PRE`` 0 and an even ``P(r)`` a FORCE in the same write
as an ARM is accepted. A write that also holds a refused TIME_SET acts on
none of its bits.

State and counters
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - ``STATUS`` bits
     - From
     - To
   * - idle
     - none
     - reset, an arming with MODE OFF, the end of a SINGLE record
     - an arming with MODE SINGLE or CONTINUOUS
   * - armed
     - SNAP_ARMED
     - the fill start ``a``
     - the decision period of an accepted candidate
   * - filling
     - SNAP_FILLING
     - an accepted candidate
     - the record is ready
   * - sending
     - SNAP_SENDING
     - the record is ready, or an ARM or ABORT waits for a packet
     - the last word of the last packet, or of the packet waited for

``STATUS`` shows a change of state within 8 cycles. ``SNAP_CAPTURES`` and
``SNAP_MISSED`` show the candidates of decision period ``D`` to reads whose
access phase starts in cycle ``M(D) + 12`` or later, and to none that start
before ``M(D) + 4``. An idle unit, a commit of snapshot settings and a refused
COMMIT move neither.

Errors of Waveform snapshots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ring words use the code of the spectrum banks (see Errors of Energy spectra):
bits 31:0 hold the two sample words, bits 37:32 the check bits and bit 38 the
parity, with the earlier sample of the pair in bits 15:0. The readout reads
each ring word of a packet once. Counting every word of the record's packets
in order, headers and status words included, the read of a word comes after
the record is ready, before the word is presented, and not before the word
eight places earlier has been presented. An upset of a sample word while the
sink holds the record's first header on the stream is therefore found when
the word is at least nine places after that header, and an upset made while
a word is between its read and its presentation is not found. A word with a
correctable error is sent corrected
and sets CORRECTED of its packet, and an uncorrectable word is sent as 0 and
sets UNCORRECTABLE. Each such word adds one to ``SNAP_ERRORS.CORRECTED`` or
``SNAP_ERRORS.UNCORRECTABLE`` when the scheduler takes it, so the words of
packets dropped by an ARM or ABORT are never counted. The counters show a
word within 16 cycles of its presentation.

Reset, commands and commits during a record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Request
     - Record filling
     - Record frozen, no packet on the stream
     - Packet on the stream
   * - Reset of the instance
     - dropped, the unit is idle with MODE OFF and the ring keeps its
       contents
     - dropped
     - the packet is cut, since ``tvalid`` is low during reset, and the rest
       is dropped. An APB access in the first cycle after reset completes
       normally.
   * - REALIGN
     - the fill goes on, flagged REALIGN (see Status word)
     - no effect
     - no effect
   * - ``CTRL.ACQ_EN``
     - no effect. Opens are candidates whether ACQ_EN is set or not.
     - no effect
     - no effect
   * - TIME_SET
     - the fill goes on on the ring count, flagged TIME_SET
     - no effect
     - no effect
   * - FLUSH
     - no effect
     - no effect
     - no effect
   * - COMMIT
     - snapshot settings wait for the next arming, lane settings that a
       channel takes set SETTINGS
     - no effect, except ``WAVE_BUDGET`` and ``WAVE_BURST`` at the next packet
       boundary
     - the packet completes, and the budget settings act after it
   * - SNAP_ARM, SNAP_ABORT
     - dropped, rearm
     - dropped, rearm
     - the packet completes, the rest is dropped, rearm after it
   * - SNAP_FORCE, burst trigger pulse
     - missed
     - missed
     - missed

A refused COMMIT changes nothing in any state. While the unit is armed the
requests above act on the fill the same way, and a REALIGN, a TIME_SET or a
take flags a later record only through the rules of the status word.

Example
~~~~~~~

Capture channel 0 names channel 5 (lane 1, slot 1) and is the only one
enabled. The settings are TAP RAW, MODE SINGLE, ``SNAP_TRIG_MASK`` 0x0020,
``SNAP_PRESCALE`` 1, ``SNAP_PRE`` 100 and ``SNAP_LENGTH`` 400, no TIME_SET has
been made, so ``P(n) = n``, and ``RISE_QUAL`` is 12. An ARM completes in
cycle ``w`` and the fill starts at ``a`` = 9,000.

A pulse on channel 5 crosses ``THR_HI`` at sample 10,007 and stays above it,
so the rise qualifies at ``q`` = 10,018 and the candidate is decided in period
10,024 with ``r`` = 10,007. ``r - PRE`` = 9,907 is odd, so the PRE used is
101, ``f`` = 9,906 and ``l`` = 10,305. ``f >= a``, so the candidate is
accepted and ``SNAP_CAPTURES`` goes up by one. Sample 10,305 of slot 1 leaves
the RAW tap in cycle ``M(10,305) + 8``. Here ``e`` = ``l``, so the record is
ready, and sets ``IRQ_STATUS.SNAP_READY``, between cycles ``M(10,305) + 20``
and ``M(10,305) + 40``.

The packet has 205 words. Word 3 is ``0x0190_0065`` (LENGTH 400, PRE used
101), word 4 holds samples 9,906 and 9,907, and the reference sample 10,007
is record sample 101, in bits 31:16 of word 54. Words 1 and 2 hold the time
code 10,007, and bits 19:16 of word 1 hold channel 5. The status word is 0
unless something of the table above happened between cycles ``M(9,906)`` and
``M(10,305) + 3``. A FORCE with the same settings acting at sample 9,050
would have been missed, because ``f`` = 8,950 lies before the fill start.

Packets
-------

Every packet starts with a header word. Bit 31 is 1 for an event packet and 0
for the others, and bits 30:29 hold ``instance_id``. Other headers carry their
type in bits 28:26: 0 carry, 1 PPS, 2 UTC, 3 engineering, 4 spectrum, 5
burst and 6 waveform.

Event packet (2 words)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31
     - 1 (event)
   * - 0
     - 30:29
     - ``instance_id``
   * - 0
     - 28:25
     - channel
   * - 0
     - 24:23
     - class (0 NORMAL, 1 ULTRAWIDE, 2 SATURATED)
   * - 0
     - 22
     - PILED_UP
   * - 0
     - 21
     - PAIRED
   * - 0
     - 20
     - GAIN_LOW (the low-gain channel was kept)
   * - 0
     - 19
     - VETO
   * - 0
     - 18
     - NO_CFD (time is the open sample)
   * - 0
     - 17
     - FORCED (closed at MAX_DURATION)
   * - 0
     - 16:0
     - payload
   * - 1
     - 31:28
     - STime bits 3:0 of the event time
   * - 1
     - 27:4
     - PTime of the event time
   * - 1
     - 3:0
     - fraction in 1/16 sample

Payload. NORMAL: bits 15:0 hold ``E`` and bit 16 is 0. ULTRAWIDE and
SATURATED: bits 16:10 hold the compressed energy and bits 9:0 hold
``min(duration >> 4, 1023)``. The compressed energy of ``E`` is
``{4'd0, E[2:0]}`` when ``E < 8``, else ``{msb - 2, E[msb-1:msb-3]}`` where
``msb`` is the index of the highest set bit. It decodes to ``E`` below 8 and
to ``(8 + mantissa) << (exponent - 1)`` above.

The event time is the 28 low bits (four STime bits and PTime) of the time
given by the constant-fraction timing, or of the sample index of ``o`` when
NO_CFD is set, and the fraction is ``r``. Software places an event by the last carry packet before it:
the event belongs to the latest STime whose four low bits match and that is
not later than the current STime, which works for events up to 16 wraps
(2.38 s) late.

Buffer entry. The buffer holds the 64-bit image ``{word 0, word 1}`` with
bits 31:29 of word 0 zero. The serializer sets bit 31 and inserts
``instance_id``.

Time packets
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Packet
     - Type
     - Word 0 bits 25:0
     - Word 1
     - Word 2
   * - Carry
     - 0
     - bit 25 LOAD, bits 23:0 new STime
     -
     -
   * - PPS
     - 1
     - bits 23:0 STime of the edge
     - ``{4'd0, PTime, fraction}`` of the edge
     - cycles since the previous PPS edge
   * - UTC
     - 2
     - bits 23:0 STime at the strobe
     - ``{4'd0, PTime, fraction}`` at the strobe
     - ``utc_word``
   * - Burst
     - 5
     - bits 23:0 STime of the trigger's arrival
     - ``{4'd0, PTime, fraction}`` of the arrival
     - bits 7:0 NUMBER, 11:8 LEVEL, 13:12 RANGE, 19:16 INSTANCES

A carry packet is queued whenever PTime wraps to 0, with LOAD = 0, and after a
TIME_SET, with LOAD = 1. The PPS edge time is the sample index and phase of the
first cycle at which ``pps_async`` is sampled high at the port after a cycle
in which it was sampled low, with fraction ``4 * phase``. The cycles of the
internal reset count as low, so a pulse that is already high when the internal
reset ends makes an edge in the first cycle after it. The PPS count is the
number of cycles between two such edges (0 for the first edge after reset),
and stops at 2^32 - 1. Every cycle in which ``utc_valid`` is
high makes its own UTC packet, with the time and ``utc_word`` of that cycle,
so a strobe held high for n cycles gives n packets in cycle order. When a wrap
and a PPS edge fall in the same sample period, both carry the same counter
value and the carry packet is queued first.

A burst packet is queued for each trigger that arrives while ``CTRL.BURST_EN``
is 1 in the cycle it arrives (see Burst feed and trigger).

Time packets wait in a FIFO of 32 packets. The packets whose times fall in
one cycle enter it together, carry first, then PPS, then UTC, then burst (a
carry takes the first cycle of its new sample). When fewer places are free than such
packets, they are taken in that order until the FIFO is full, and each one
left over is dropped and counted, so four drops in one cycle add four to
``ERROR_COUNTS.TIME_DROPS``. Any drop sets ``IRQ_STATUS.TIME_FIFO_DROP``. A
packet that leaves the FIFO in a cycle frees its place for the next cycle's
arrivals, and a time packet is never dropped while the FIFO has a free
place.

Engineering packet (189 words)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Words
     - Content
   * - 0
     - header, type 3, bits 15:0 sequence number (0 after reset, then +1)
   * - 1
     - STime of the snapshot (bits 23:0)
   * - 2
     - ``{4'd0, PTime, 4'd0}`` of the snapshot. The snapshot time is the
       sample index of the port cycle two cycles before the grant.
   * - 3 to 178
     - for each channel 0 to 15 in turn: FLUX, LOST, SENT, RESIDENT, LIVE,
       NORMAL, ULTRAWIDE, SATURATED, PILEUP, MERGED, VETOED
   * - 179 to 186
     - baselines, two a word, ``{BASELINE(2i+1), BASELINE(2i)}``
   * - 187
     - bits 31:16 entries on the buffer's free list in the grant cycle, bits
       7:4 ALIGN_ERROR, bits 3:0 lane locked. The free list can differ from
       ``4096 - sum of RESIDENT`` by the events waiting in staging and those
       dequeued ahead.
   * - 188
     - ``ERROR_COUNTS``

Spectrum packet (517 words)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

One packet carries one channel's spectrum of one integration.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header, type 4, bits 19:16 channel, bits 15:0 start time bits 47:32
       (bits 25:20 are 0)
   * - 1
     - start time bits 31:0
   * - 2
     - length of the integration in sample periods
   * - 3
     - live samples of the channel over the integration
   * - 4 to 515
     - counts of bins 0 to 511
   * - 516
     - bits 31:16 sequence number, bit 2 EXTENDED, bit 1 UNCORRECTABLE, bit 0
       SETTINGS, the other bits 0

The start time is the sample counter of the opening boundary's sample period,
``{STime, PTime}``. The status word comes last because an uncorrectable error
can be found while the bins go out.

Waveform packet (5 + LENGTH / 2 words)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One packet carries the samples of one capture channel in one record (see
Waveform snapshots), so a record of ``LENGTH`` 1,024 gives packets of 517
words, like a spectrum packet.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header, type 6, bits 25:24 source (0 open, 1 FORCE, 2 burst trigger),
       bits 23:22 tap (0 RAW, 1 BASELINE_SUB, 2 FAST, 3 SHAPED), bits 21:20
       capture channel, bits 19:16 channel, bits 15:0 sequence number of the
       record
   * - 1
     - bits 27:20 the burst trigger's NUMBER (burst source, else 0), bits
       19:16 the channel that opened (open source, else 0), bits 15:0
       reference time bits 47:32
   * - 2
     - reference time bits 31:0
   * - 3
     - bits 26:16 ``LENGTH``, bits 9:0 the PRE used (``PRE`` or ``PRE + 1``)
   * - 4 + i, for i = 0 to ``LENGTH / 2 - 1``
     - record samples ``2i`` in bits 15:0 and ``2i + 1`` in bits 31:16
   * - 4 + ``LENGTH / 2``
     - status: bit 0 CORRECTED, bit 1 UNCORRECTABLE, bit 2 INVALID, bit 3
       TEST_PATTERN, bit 4 REALIGN, bit 5 SETTINGS, bit 6 TIME_SET, the other
       bits 0

The sequence number is the number of records accepted since reset before this
one, modulo 2^16, so every packet of one record carries the same number and
an aborted record leaves a gap. Record sample 0 is the first sample of the
record, and the reference sample is record sample ``PRE used``. The sample
words, the reference time and the status bits are defined under Waveform
snapshots. The status word comes last because an uncorrectable error can be
found while the samples go out.

Accounting
----------

For every channel, at every moment:

``FLUX - LOST - RESIDENT = SENT`` (modulo 2^32)

which is the requirement that accepted events equal sent plus dropped plus
resident. The counters move as follows.

.. list-table::
   :header-rows: 1

   * - Counter
     - Moves when
   * - FLUX
     - a report reaches admission
   * - LOST
     - admission drops a report, a flush or a link or free error removes an
       event, or a data error drops one
   * - SENT
     - the last word of an event packet is accepted
   * - RESIDENT
     - derived: ``FLUX - LOST - SENT``
   * - LIVE
     - sample ``n`` of slot ``s`` is live, in port cycle ``M(n) + s + 17``
   * - NORMAL, ULTRAWIDE, SATURATED, PILEUP
     - with FLUX, by class and flag
   * - MERGED
     - a paired report is absorbed
   * - VETOED
     - a report is vetoed

All counters are 32 bits and wrap. A counter moves three cycles after the cycle
of the event that moves it (the admission decision for FLUX, LOST and the
class counters, the cycle ``M(R) + s + 31`` in which the pairing and veto
stage passes, discards or absorbs the report for VETOED and MERGED, the
handshake of the last word for SENT).
Reading ``FLUX(ch)`` latches the whole group of channel ``ch``, BASELINE
included, in the first cycle of the access phase. Until the next read of a
``FLUX``, reads of the other counters of the same channel return the latched
values. Reads of another channel's counters return live values. A group read
therefore satisfies the identity above and ``SENT`` matches the packets on the
stream up to the read.

Configuration
-------------

Software writes a shadow set. A write to COMMIT copies the whole shadow set
into a pending set and marks every channel pending in ``COMMIT_PENDING``.

* Each channel takes the pending set at its first idle sample ``n`` whose
  trigger status (port cycle ``M(n) + s + 18``) comes after the COMMIT access
  has completed, that is in cycle ``C + 1`` or later with ``C`` the port
  cycle in which the access completes. No channel applies a set in cycle
  ``C`` itself, so a channel still pending from an earlier COMMIT never takes
  the old set there, and a channel idle then takes the new set at its next
  idle sample. Trigger and pulse settings act from sample ``n + 1``. The
  channel's active set, as the pairing and veto stage reads it (ENABLE), is
  the new one from port cycle ``M(n) + s + 19`` on.
  Settings used before the trigger (ENABLE, MODE, INVERT, TRIM, RISE, FLAT,
  PZ, FAST_SHIFT, BASELINE_SHIFT, BASELINE_SLEW) act from sample ``n + 4``
  (INVERT and TRIM from ``n + 5``), and a change of any of them restarts the
  channel at sample ``n + 4`` (see Restart). The channel is not live from
  ``n + 1`` until the restart has settled.
* After reset in BASELINE_SUB mode the baseline starts at 0, so ``y`` sits at
  the pedestal and the channel is not idle until the baseline has been
  acquired and that Schmitt open has closed. A COMMIT written right after
  reset therefore lands some hundred samples after lock.
* A commit in mid-pulse therefore acts after that pulse.
* Settings outside the lanes (CPD_MASK, VETO.ACTION, PAIR, PAIR_WINDOW,
  ENG_PERIOD) act in the cycle after the COMMIT access completes, and the
  admission settings (MIN_RESERVE, SHARE, RAMP, LFSR_SEED) one cycle later.
  A channel whose idle status falls in cycle ``C + 1`` takes its set in the
  same cycle in which these settings change. LINK_BUDGET,
  BUDGET_BURST, SPEC_BUDGET, SPEC_BURST, WAVE_BUDGET and WAVE_BURST act at
  the next packet boundary. The scheduler takes them in the first cycle after
  ``C`` in which no packet is on the stream or the last word of one is
  accepted, and uses them from the cycle after that. An engineering packet
  counts as on the stream from the cycle after its grant.
  The spectrum settings act like the settings outside the lanes, and the
  spectra unit takes them at a swap (see Energy spectra). The snapshot
  settings act like them too, and the snapshot unit takes them when it arms
  (see Waveform snapshots).
* A channel that has found no idle sample 131,072 sample periods (524,288
  cycles) after the COMMIT takes the pending set by force: an open event is closed with FORCED,
  the trigger is CLOSED, dead time and hold-off end, and the channel restarts.
  Exactly, a channel still pending after its status of port cycle
  ``C + 524,288`` (an idle status in that cycle still applies the set
  normally) takes it by force
  at its first sample ``a`` whose trigger status leaves in port cycle
  ``C + 524,292`` or later, that is ``M(a) + s + 18 >= C + 524,292``.
  Sample ``a`` is the first sample under the new set. The apply acts as a
  take at sample ``a - 1`` would: trigger and timing settings act from ``a``,
  the settings used before the trigger from ``a + 3`` (INVERT and TRIM from
  ``a + 4``), the channel restarts at ``a + 3`` whether or not a front-end
  setting changed, and the channel's active set is the new one from port
  cycle ``M(a) + s + 15`` on. An event awaiting its
  report, open or already closed, is reported at once with FORCED, with ``a``
  as its report point, because its flat-top sample may not have come yet. An
  open event is closed there (``c = a``, and sample ``a`` counts in its
  class). At sample ``a`` the trigger starts no run and finds no rising
  crossing, because the forced apply takes the place of its decision. The
  constant-fraction timing of such a report takes crossings up to ``a - 1``,
  and so does its PILED_UP flag, which counts rising crossings in
  ``[o + 1, min(a - 1, o + PEAK_DELAY + PILEUP_GUARD)]`` besides those before
  ``o``. Crossings after ``a`` belong to the restarted channel and can only
  flag later events. The pairing stage counts the high gain's saturation up to
  ``a``. The report is classified
  and scaled with the new set (its NORMAL_DEADTIME and ENERGY_SHIFT), and its
  energy is

  ``E = clamp((T(min(a, o + PEAK_DELAY)) - T(o - 1)) >>> ENERGY_SHIFT, 0, 65535)``

  with the difference taken modulo 2^40 as usual, ``PEAK_DELAY`` of the set
  the event opened with and ``ENERGY_SHIFT`` of the new set. So an event
  reported before its flat-top sample takes the trapezoid of sample ``a``,
  and one reported after it keeps ``T(o + PEAK_DELAY)`` even when the new
  set's ``PEAK_DELAY`` would point at ``a``. The restart comes after ``a``, so
  ``T(a)`` is computed on the history before it.
  ``IRQ_STATUS.COMMIT_FORCED`` is set, and with the last channel
  ``COMMIT_DONE`` too. The bound is longer than any legal pulse and hold-off.
* A second COMMIT while channels are pending copies the shadow again, marks
  every channel pending and restarts the time-out.
* When the last channel has applied the set, ``IRQ_STATUS.COMMIT_DONE`` is
  set.

Restart. After reset, after lock, and when an applied set changes a setting
used before the trigger, the channel's baseline reacquires and its shaping
restarts from a zero history. A relock restarts a channel at its first sample
whose port cycle ``M(n) + s`` is ``M(N0) - 1`` or later, ``N0`` being the
first sample of the new grid, and a baseline block result due at that sample
is not used. That sample is one that the REALIGN has made invalid, or the
channel's first sample of the new grid. When the last period of the old grid
lasts ``c`` cycles (1 to 4), the channels on slot ``c - 1`` restart at sample
``N0 - 1`` and the others at ``N0``. The channel is not live until both have
settled (8 accepted blocks, and ``2k + m`` samples).

Reads of a shadowed register return the shadow value.

Triplication. The shadow, pending and active sets and ``IRQ_MASK`` are each
held in three copies, and every bit in use is the majority of its three
copies. A register write, a COMMIT and a channel's take of the pending set
write all three copies of the words they load, and reads return the voted
value. A scrubber visits one word a cycle and rewrites its three copies with
their vote. After reset it starts at the shadow word of 0x080. It takes the
32 shadow words of 0x080 to 0x0FC in address order, the unused addresses
included, then the six shadow words of each channel 0 to 15 (+0x00 to +0x14),
then the eleven snapshot shadow words of 0x300 to 0x328 in address order,
then the pending words in the same order (0x080 to 0x09C, then +0x00 to +0x10
of each channel, since ``CH_SPEC`` has no pending copy), then the active
settings of channel 0 to 15 and last the system settings, which hold the
spectrum and snapshot settings and every bin map as one word. That is
32 + 96 + 11 + 8 + 80 + 16 + 1 = 244 words, so every word is visited once
every 244 cycles. ``IRQ_MASK`` is scrubbed in the shadow place of 0x0D8, which
holds no register. A word whose copies differed is counted in ``CONFIG_CORRECTIONS``
and sets ``IRQ_STATUS.CONFIG_UPSET`` two cycles after its scrub cycle. When a
register write, a COMMIT or a channel's take loads a word in its scrub cycle,
the load wins and the scrub of that word counts nothing. A single upset in
any set therefore never reaches a channel, even when that set is committed
later, and never changes the interrupt mask. Two upsets of the same bit in
different copies within one scrub period are not corrected. The per-channel
commit-pending flags and the commit time-out are held once, so an upset of a
pending flag can leave a channel on its old settings.

Commands
~~~~~~~~

``CMD`` bits act in the cycle after the write:

* REALIGN restarts frame lock on every lane (see Frame lock).
* FLUSH empties the buffer (see Flush).
* SNAP_ARM, SNAP_FORCE and SNAP_ABORT drive the snapshot unit (see Commands
  of Waveform snapshots).
* TIME_SET loads ``{TIME_LOAD_HI, TIME_LOAD_LO}`` into the sample counter at
  the first sample period that starts after the cycle following the write,
  and queues a carry packet with LOAD = 1. It is
  accepted only while ``STATUS.STOPPED`` is set. Otherwise the write returns
  PSLVERR and no bit of it acts. Because no event can be open or buffered
  while the block is stopped, no event of the old time scale follows the
  load's carry packet.

``STATUS.STOPPED`` is set when ``CTRL.ACQ_EN`` is 0, no event is open or
awaiting its report, no report is in flight to admission, and every channel's
RESIDENT is 0, and it has been so for at least 64 cycles.

APB access
----------

Register reads and writes take one wait state, so ``pready`` rises in the
second cycle of the access phase. Counter reads (``0x400`` to ``0x7FF``) and
``ERROR_COUNTS`` take three wait states. A COMMIT whose shadow
``SNAP_PRESCALE`` differs from the active one takes 64 wait states, whether it
is refused or not. A read takes its value, and a group
read latches its group, in the first cycle of the access phase. A read of
``TIME_NOW_LO`` returns the sample counter as it stood three cycles before
that, like the counters (see Counters). ``pprot`` is ignored.
``pstrb`` selects the bytes written. PSLVERR is returned, and nothing changes,
for:

* an address with no register, or not a multiple of 4;
* a write to a read-only register;
* a write whose resulting field value is outside the legal range given below;
* a write to ``PAIR(p)`` that leaves two enabled pairs naming one channel, or
  an enabled pair with ``HI_GAIN = LO_GAIN`` (see Pairing);
* a TIME_SET while the block is not stopped;
* a COMMIT whose shadow snapshot settings break a rule of Snapshot settings.
  The whole COMMIT is refused: no setting of any unit is copied, no channel
  is marked pending and ``IRQ_STATUS.COMMIT_DONE`` is not set.

Reads of write-only registers return 0.

Reserved bits, the bits of a register that its field list below does not
name, read as 0 and ignore writes. A write that sets them changes nothing in
them and is not refused for them, and the range checks look at the named
fields only. For example, writing ``0xFFFF_FFFF`` to ``IRQ_MASK`` sets bits
13:0 and reads back ``0x0000_3FFF``, and ``CH_TRIM`` reads its 14-bit field
with bits 31:14 zero, not sign-extended. The rule covers every register of the
map. ``BASELINE`` has no reserved bits, because its field is sign-extended to
32 bits.

Registers
---------

Access: RO read-only, RW read-write, WO write-only, W1C write one to clear,
SH shadowed read-write (acts through COMMIT). Bits that a register's fields do
not name are reserved (see APB access). A status event sets its
``IRQ_STATUS`` bit in the next cycle and ``irq`` one cycle later. An event in
the cycle of a clearing write leaves the bit set.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 0x48445141
   * - 0x004
     - VERSION
     - RO
     - 0x00010300
   * - 0x008
     - CTRL
     - RW
     - 0 ACQ_EN (0), 7:4 TEST_PATTERN, one bit a lane (0), 8 BURST_EN (0)
   * - 0x00C
     - COMMIT
     - WO
     - 0 COMMIT: writing 1 commits
   * - 0x010
     - CMD
     - WO
     - 0 REALIGN, 1 FLUSH, 2 TIME_SET, 3 SNAP_ARM, 4 SNAP_FORCE,
       5 SNAP_ABORT
   * - 0x014
     - STATUS
     - RO
     - 0 LOCKED (all lanes), 1 STOPPED, 2 BUFFER_READY, 3 FLUSH_BUSY (see
       Flush), 4 COMMIT_BUSY (``COMMIT_PENDING`` not 0), 5 SPEC_ACTIVE (an
       integration is open), 6 SPEC_BUSY (a spectrum bank is being read out
       or cleared), 7 SNAP_ARMED, 8 SNAP_FILLING, 9 SNAP_SENDING (see
       Waveform snapshots)
   * - 0x018
     - COMMIT_PENDING
     - RO
     - 15:0 one bit a channel
   * - 0x01C
     - IRQ_STATUS
     - W1C
     - 0 ALIGN_ERROR, 1 PATTERN_ERROR, 2 TIME_FIFO_DROP, 3 SINGLE_ERROR,
       4 DOUBLE_ERROR, 5 COMMIT_DONE, 6 COMMIT_FORCED, 7 ENG_MERGED,
       8 CONFIG_UPSET, 9 SPEC_OVERRUN, 10 SPEC_SINGLE, 11 SPEC_DOUBLE,
       12 BURST, 13 SNAP_READY (all 0)
   * - 0x020
     - IRQ_MASK
     - RW
     - 13:0 (0)
   * - 0x024
     - TIME_LOAD_HI
     - RW
     - 23:0 STime to load (0)
   * - 0x028
     - TIME_LOAD_LO
     - RW
     - 23:0 PTime to load (0)
   * - 0x02C
     - TIME_NOW_HI
     - RO
     - 23:0 STime latched by the last read of TIME_NOW_LO
   * - 0x030
     - TIME_NOW_LO
     - RO
     - 23:0 PTime now, latches STime
   * - 0x034
     - PPS_PERIOD
     - RO
     - cycles between the last two PPS edges, 0 until the second edge after
       reset
   * - 0x038
     - ERROR_COUNTS
     - RO
     - 7:0 SINGLE, 15:8 DOUBLE, 23:16 TIME_DROPS, 31:24 ENG_MERGED, each
       saturating
   * - 0x03C
     - LANE_STATUS
     - RO
     - 3:0 LOCKED, 7:4 ALIGN_ERROR (cleared by REALIGN)
   * - 0x040 + 4L
     - PATTERN_ERRORS(L)
     - RO
     - 15:0 mismatches in test-pattern mode, lane L
   * - 0x054
     - CONFIG_CORRECTIONS
     - RO
     - 15:0 configuration words corrected by the scrubber, saturating (0)
   * - 0x058
     - SPEC_OVERRUNS
     - RO
     - 15:0 deferred spectrum swaps, saturating (0)
   * - 0x05C
     - SPEC_ERRORS
     - RO
     - 15:0 CORRECTED, 31:16 UNCORRECTABLE spectrum bank words, each
       saturating (0)
   * - 0x060
     - BURST_COUNT
     - RO
     - 15:0 burst triggers received, saturating (0)
   * - 0x064
     - SNAP_CAPTURES
     - RO
     - 31:0 snapshot candidates accepted, wrapping (0)
   * - 0x068
     - SNAP_MISSED
     - RO
     - 31:0 snapshot candidates missed, wrapping (0)
   * - 0x06C
     - SNAP_ERRORS
     - RO
     - 15:0 CORRECTED, 31:16 UNCORRECTABLE snapshot ring words read out, each
       saturating (0)

Shadowed settings
~~~~~~~~~~~~~~~~~

The lane settings below are global registers, and each channel applies them
with its own pending set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields (reset value, legal range)
   * - 0x080
     - NORMAL_DEADTIME
     - 15:0 samples (450, 16 to 65535)
   * - 0x084
     - SAT_HOLDOFF
     - 15:0 samples (7875, 1 to 65535)
   * - 0x088
     - MAX_DURATION
     - 15:0 samples (15750, 16 to 65535)
   * - 0x08C
     - QUAL
     - 7:0 RISE_QUAL (12, 1 to 255), 15:8 FALL_QUAL (12, 1 to 255)
   * - 0x090
     - FILTER
     - 1:0 FAST_SHIFT (2), 6:4 BASELINE_SHIFT (4, 3 to 6), 31:16 BASELINE_SLEW
       in 1/16 counts (16)
   * - 0x094
     - ENERGY
     - 9:0 PEAK_DELAY (40, 1 to 1023), 23:16 PILEUP_GUARD (8), 28:24
       ENERGY_SHIFT (6)
   * - 0x098
     - CFD
     - 3:0 CFD_DELAY (4, 1 to 15), 6:4 CFD_FRACTION in eighths (4, 1 to 7),
       15:8 CFD_WINDOW (16), 31:16 CFD_ARM (512)
   * - 0x09C
     - VETO
     - 9:0 VETO_WINDOW samples (0), 16 ACTION (0 flag, 1 discard)
   * - 0x0A0
     - CPD_MASK
     - 15:0 (0)
   * - 0x0A4
     - PAIR_WINDOW
     - 7:0 samples (4, 0 to 15)
   * - 0x0A8
     - LINK_BUDGET
     - 15:0 event words per 10 us (4500, 0 to 4500)
   * - 0x0AC
     - BUDGET_BURST
     - 15:0 credits (64, 1 to 65535)
   * - 0x0B0
     - MIN_RESERVE
     - 8:0 entries (16, 0 to 256)
   * - 0x0B4
     - SHARE
     - 11:0 entries (256)
   * - 0x0B8
     - RAMP
     - 3:0 (6, 0 to 12)
   * - 0x0BC
     - LFSR_SEED
     - 15:0 (0xACE1)
   * - 0x0C0
     - ENG_PERIOD
     - 9:0 milliseconds (1000, 1 to 1000)
   * - 0x0C4
     - SPEC_CTRL
     - 0 ENABLE (0)
   * - 0x0C8
     - SPEC_PERIOD
     - 9:0 milliseconds (1000, 1 to 1000)
   * - 0x0CC
     - SPEC_MASK
     - 15:0 channels with a spectrum (0xFFFF)
   * - 0x0D0
     - SPEC_BUDGET
     - 15:0 spectrum words per 10 us (4500, 0 to 4500)
   * - 0x0D4
     - SPEC_BURST
     - 15:0 credits (1024, 517 to 65535)
   * - 0x0E0 + 4p
     - PAIR(p), p = 0 to 7
     - 3:0 HI_GAIN, 7:4 LO_GAIN, 8 ENABLE (all 0)

Channel registers
~~~~~~~~~~~~~~~~~

Channel ``ch`` has its registers at ``0x100 + 0x20 * ch``. All are shadowed.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields (reset value, legal range)
   * - +0x00
     - CH_THR(ch)
     - 15:0 THR_LO signed (40), 31:16 THR_HI signed (64)
   * - +0x04
     - CH_MODE(ch)
     - 0 MODE (0 BASELINE_SUB, 1 FIXED), 1 INVERT (0), 2 ENABLE (1)
   * - +0x08
     - CH_TRIM(ch)
     - 13:0 signed offset (0)
   * - +0x0C
     - CH_SHAPE(ch)
     - 7:0 RISE (32, 1 to 128), 15:8 FLAT (16, 0 to 128), 19:16 PZ_SHIFT (0)
   * - +0x10
     - CH_PZ(ch)
     - 15:0 M (0)
   * - +0x14
     - CH_SPEC(ch)
     - 15:0 OFFSET (0), 19:16 SHIFT (7), the spectrum bin map (see Energy
       spectra), which acts like the settings outside the lanes

Snapshot settings
~~~~~~~~~~~~~~~~~

All are shadowed and act like the settings outside the lanes. The snapshot
unit takes the ``SNAP_`` registers only when it arms, and the scheduler takes
``WAVE_BUDGET`` and ``WAVE_BURST`` at its next packet boundary.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields (reset value, legal range)
   * - 0x300 + 4c
     - SNAP_CAPTURE(c), c = 0 to 3
     - 3:0 CHANNEL (c), 8 ENABLE (0)
   * - 0x310
     - SNAP_CTRL
     - 1:0 MODE (0 OFF, 1 SINGLE, 2 CONTINUOUS), 5:4 TAP (0 RAW, 1
       BASELINE_SUB, 2 FAST, 3 SHAPED), 8 BURST (0)
   * - 0x314
     - SNAP_TRIG_MASK
     - 15:0 channels whose opens are candidates (0)
   * - 0x318
     - SNAP_PRESCALE
     - 15:0 one open candidate kept in N (1, 1 to 65535)
   * - 0x31C
     - SNAP_PRE
     - 9:0 samples before the reference (256)
   * - 0x320
     - SNAP_LENGTH
     - 10:0 samples in a record (1024)
   * - 0x324
     - WAVE_BUDGET
     - 15:0 waveform words per 10 us (4500, 0 to 4500)
   * - 0x328
     - WAVE_BURST
     - 15:0 credits (1024, 517 to 65535)

A write takes any value of ``SNAP_CTRL``, ``SNAP_PRE`` and ``SNAP_LENGTH`` into
the shadow. The rules between them are checked by COMMIT, which is refused
with PSLVERR, and changes nothing, when the shadow holds any of:

* ``SNAP_LENGTH`` odd, below 2 or above 1,024;
* ``SNAP_PRE`` above 512 or above ``SNAP_LENGTH``;
* ``SNAP_CTRL.MODE`` of 3;
* ``SNAP_CTRL.MODE`` other than OFF while no ``SNAP_CAPTURE(c).ENABLE`` is set.

So the active snapshot settings always obey these rules. Two capture channels
may name the same channel.

Counters
~~~~~~~~

Channel ``ch`` has its counters at ``0x400 + 0x40 * ch``, all RO.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
   * - +0x00
     - FLUX(ch), latches the group
   * - +0x04
     - LOST(ch)
   * - +0x08
     - SENT(ch)
   * - +0x0C
     - RESIDENT(ch)
   * - +0x10
     - LIVE(ch)
   * - +0x14
     - NORMAL(ch)
   * - +0x18
     - ULTRAWIDE(ch)
   * - +0x1C
     - SATURATED(ch)
   * - +0x20
     - PILEUP(ch)
   * - +0x24
     - MERGED(ch)
   * - +0x28
     - VETOED(ch)
   * - +0x2C
     - BASELINE(ch), signed 16 bits, sign-extended to 32, the baseline in use
       at the channel's last sample ``n`` whose port cycle ``M(n) + s`` is at
       least four cycles before the access phase starts

The C view of this map is ``sw/hdq_regs.h``.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A write to a shadowed register and a COMMIT
     - APB carries one access at a time, so the COMMIT copies the shadow with
       every earlier write in it.
   * - A COMMIT and a pulse on a channel
     - The channel applies the set at its first idle sample, after the pulse.
   * - A COMMIT and an idle trigger status in the cycle the access completes
     - No set is applied in that cycle, old or new. The channel takes the new
       set at its next idle status.
   * - A restart and a sample of the same channel in one cycle
     - That sample is the first of the restarted history, with the new
       settings.
   * - A FLUSH and a dequeue
     - The dequeued event counts in LOST. A packet already on the stream
       completes and counts in SENT.
   * - Reports of several lanes in one cycle
     - Admission decides them in lane order.
   * - A counter increment and a group read
     - A read whose access phase starts in cycle ``t`` sees every increment
       of cycle ``t - 3`` and earlier, and none later.
   * - A PTime wrap and a PPS edge in one sample period
     - The carry packet is queued first and both use the same count.
   * - A period tick with an engineering packet still waiting
     - The tick is merged and counted.
   * - Carry, PPS, UTC and burst packets of one cycle with fewer free places
     - They are taken in the order carry, PPS, UTC, burst until the FIFO is
       full, and each one left over is dropped and counted.
   * - UTC strobes in consecutive cycles
     - Each makes its own UTC packet with the time and word of its cycle.
   * - A report and a spectrum swap
     - The report counts in the integration that accumulates in its admission
       cycle, in the bank of that integration, however long it waits for its
       bank slot.
   * - A channel's take of the pending set and a spectrum swap
     - The take counts as a report at its sample would, for SETTINGS.
   * - A spectrum boundary while the readout bank is not free
     - The swap is deferred to the next boundary and counted in
       SPEC_OVERRUNS.
   * - An enable of spectra during a readout
     - Only the bank not being read out is cleared. The readout goes on.
   * - A COMMIT of spectrum settings and an open integration
     - The integration keeps the settings of its opening swap. The new ones
       act at the next opening.
   * - A spectrum packet and an event packet both ready
     - The spectrum packet goes first if its counter can pay it, else the
       event goes if its counter can pay it.
   * - A TIME_SET while not stopped
     - PSLVERR, nothing acts.
   * - A burst trigger while ``CTRL.BURST_EN`` is 0
     - It is counted in ``BURST_COUNT`` and queues no packet.
   * - A burst trigger in the cycle that completes a write of ``CTRL``
     - The trigger takes ``BURST_EN`` as it stood before the write, which acts
       from the next cycle.
   * - A FORCE, a burst trigger pulse and opens decided in one period
     - They are decided in the order FORCE, burst, opens by channel number.
       The first that finds the unit armed and ready is accepted, and the
       kept ones after it are missed.
   * - SNAP_ARM and SNAP_FORCE in one write
     - The unit arms first, and the FORCE is decided in the fill start
       period, so it is accepted only when its PRE used is 0.
   * - SNAP_ARM or SNAP_ABORT while a waveform packet is on the stream
     - The packet completes, the record's other packets are dropped, and the
       unit arms in the cycle after the packet's last word is accepted.
       Candidates decided meanwhile are missed.
   * - An arming and a COMMIT
     - The arming takes the settings active in its cycle, so a COMMIT
       completing in cycle ``C`` is taken by an arming in ``C + 1`` or later.
   * - A COMMIT refused for the snapshot rules
     - PSLVERR, and no setting of any unit changes.
   * - A take of lane settings during a record
     - The record goes on and its packets flag SETTINGS.
   * - A TIME_SET during a record
     - The ring count does not move, the record goes on and flags TIME_SET.
   * - A waveform packet and an event packet both ready
     - The waveform packet goes first if its counter can pay it, else the
       event goes if its counter can pay it.
   * - A spectrum packet and a waveform packet both ready
     - The spectrum packet goes first if its counter can pay it, else the
       waveform packet if its counter can pay it.
   * - ``WAVE_BUDGET`` lowered to 0 while a waveform packet is on the stream
     - The packet completes at one word a cycle while ``tready`` allows.
   * - A COMMIT of a new ``CH_SPEC`` and a report at admission
     - A report admitted in the cycle after the access or later takes the new
       map on the burst feed. Its entry shows in the cycle in which ``live``
       is low for the commit or later, and every earlier entry has the old
       map.


Burst trigger block
===================

A gamma-ray burst shows as a rise of the count rate on several detectors at
once, on timescales from tens of milliseconds to seconds. The burst trigger
block ``hdq_burst`` is one per ASIC. It counts the reports of the four
instances in energy bands over base bins, forms windows of 1 to 512 bins,
compares each window with a background learned from the same counts, and
fires when enough instances see a significant excess in the same window. The
trigger goes back to all four instances, and each sends a burst packet on its
own link. The block runs on the instances' clock with its own reset and APB4
completer.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 450 MHz clock, the instances' clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released through two flops as the
       instance's
   * - ``burst_feed[i]``
     - in
     - 4 x 53
     - feed of instance ``i`` (see Burst feed and trigger)
   * - ``burst_trigger``
     - out
     - 19
     - trigger to all four instances (see Burst feed and trigger)
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - APB4 completer
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     -
     - APB4 completer
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_MASK`` not zero

.. list-table:: Port timing
   :header-rows: 1

   * - Ports
     - Min (ns)
     - Max (ns)
   * - ``burst_feed`` (input)
     - 0.10
     - 1.00
   * - APB inputs (input)
     - 0.10
     - 0.90
   * - ``burst_trigger`` (output)
     - 0.00
     - 1.00
   * - ``prdata``, ``pready``, ``pslverr``, ``irq`` (output)
     - 0.00
     - 0.90

The instance's ``burst_feed`` output and ``burst_trigger`` input have the
same budgets (0.00 to 1.00 ns out, 0.10 to 1.00 ns in). The clock
uncertainty, driving cell and load are those of the instance.

Reset
-----

While the block's internal reset is asserted ``burst_trigger`` is 0,
``pready`` is low and the feeds are ignored. The instances run on. Reset
clears all state and loads every register's reset value, so the block is
disabled after it. An APB access may start in the first cycle after the
internal reset ends. A reset of one instance alone shows to the block as an
all-zero feed from that instance, so its ``live`` bit is low and its
history restarts.

Bins
----

``CTRL.ENABLE`` starts and stops the block. If the write that sets it
completes in cycle ``w``, bin 0 starts in cycle ``E = w + 1``. Bin ``n + 1``
starts in the boundary cycle ``B(n + 1) = B(n) + N(n)``, with ``B(0) = E``
and ``N(n)`` the ``BIN_CYCLES`` in force in bin ``n``. A feed entry counts in
the bin of the cycle in which the port samples it, so a report sampled in a
boundary cycle counts in the new bin. The bin number is ``n`` modulo 2^32 and
gives every phase below. Clearing ``ENABLE`` stops the block from the cycle
after the write: a pass in progress ends with no trigger, and every history,
count, half sum, average, latch, hold-off and freeze is dropped. Such a pass
gives none of its results, so its saturated counts add nothing to
``SATURATED_BINS`` and leave ``IRQ_STATUS.SATURATED`` as it was. Setting
``ENABLE`` again starts at bin 0 with new histories for all instances.

Counting. Each instance ``i`` and band ``b`` (0 to 3) has a 16-bit count.
A valid entry of lane ``L`` with slot ``s``, VETO flag ``v`` and bin ``x``
counts in band

``b = (x >= EDGE1) + (x >= EDGE2) + (x >= EDGE3)``

of its instance, unless bit ``4L + s`` of ``CH_MASK(i)`` is 0 or
``EXCLUDE_VETO`` is 1 and ``v`` is 1. The edges need not be in order, and the
formula applies as written. A count adds up to four entries a cycle and
saturates at 65,535. A count that ends its bin at 65,535 is saturated, whether
or not entries were lost. Each of the 16 counts of a bin that saturated adds
one to ``SATURATED_BINS`` and sets ``IRQ_STATUS.SATURATED``.

Engine pass
-----------

In each boundary cycle ``B(n + 1)`` the 16 counts of bin ``n`` go to the
engine, and its pass over bin ``n`` does the steps below in order for every
instance ``i`` and band ``b``. Every pass ends within 1,000 cycles of its
boundary cycle, and its results (trigger, record, counters, state registers
and interrupts) appear in cycle ``B(n + 1) + 1,024``, the result cycle of
bin ``n``. The pass uses the settings active in ``B(n + 1)`` (see Settings).

1. Restart. Instance ``i`` needs a restart when its ``live`` bit was 0 in any
   cycle of bin ``n``, when a COMMIT that changes a history setting became
   active in ``B(n + 1)``, or when a restart is pending. If the pass is
   frozen (step 2), the restart is made pending and the instance stays out of
   tests. Otherwise the instance restarts: its history length ``h``, warm-up
   count ``w``, latch count ``k`` and averages are set to 0, its pending
   restart is cleared, and bin ``n`` is not part of its new history, which
   starts with bin ``n + 1``. At enable every instance starts a new history
   with bin 0.
2. History and average. The pass is frozen when ``n`` lies within a freeze
   (see Trigger). Every instance that did not restart adds one to ``h``,
   which stops at 512. In a pass that is not frozen, with ``c`` the count and
   ``A`` the 32-bit average of ``(i, b)``:

   * while ``w < 2^TAU``, ``A = A + c`` and ``w`` adds one; when ``w`` then
     equals ``2^TAU``, ``A = A << (16 - TAU)``, which is the mean of the
     first ``2^TAU`` bins in 16.16 fixed point, and the starting mean is in
     place;
   * once ``w = 2^TAU``, ``A = A + (((c << 16) - A) >>> TAU)``, with the
     difference a signed 33-bit value and the shift arithmetic (rounding
     toward minus infinity).

   A frozen pass leaves ``A`` and ``w`` as they are.
3. Latch. When ``(n + 1) mod 2^LATCH = 0`` every average is latched: the
   previous latch ``Lp`` takes the current latch ``Lc`` and ``Lc`` takes
   ``A``, frozen or not. An instance whose starting mean is in place adds one
   to ``k``, which stops at 2. A latch in the pass that puts the mean in
   place counts.
4. Windows. Level ``t`` (0 to 9) steps in this pass when ``t <= 1`` or
   ``(n + 1) mod 2^(t - 1) = 0``. Its window is ``W0 = c`` at level 0 and
   ``Wt = W(t-1) + Ht`` at a level ``t >= 1`` that steps, where ``Ht`` is the
   stored half sum, which then takes ``W(t-1)``. So ``Wt`` is the sum of the
   counts of bins ``n - 2^t + 1`` to ``n``. Every level steps, enabled for
   tests or not, for every instance, in or out of tests.
5. Tests (see Test).

The half sums, averages and latches are 0 after reset and at enable. A
restart clears the averages and leaves the half sums, whose windows are only
used once ``h`` covers them.

Test
----

Instance ``i`` is in tests for level ``t`` at bin ``n`` when ``INST_EN`` bit
``i`` is 1, it did not restart in this pass and has no restart pending,
``k = 2``, and ``h >= 2^t``. The pass tries the levels that step in it and
whose ``LEVEL_EN`` bit is 1, in increasing ``t``, and for each the ranges
``r`` (0 to 3) whose ``RANGE_EN`` bit is 1 and whose band mask ``RANGE(r)``
is not 0, in increasing ``r``. For every instance in tests:

* ``S = sum of Wt over the bands of RANGE(r)``, up to 27 bits;
* ``B = ((sum of Lp over the bands of RANGE(r)) << t) >> 16``, up to 27 bits,
  the latch before the latest one scaled to the window and rounded down;
* ``E = S - B``, a signed 28-bit value;
* the instance passes when ``E >= MIN_EXCESS`` and
  ``16 * E * E >= K2(t) * B``, in exact integer arithmetic, ``K2(t)`` being
  unsigned with four fraction bits.

A level and range fires when at least ``MIN_DETECTORS`` instances pass it and
bin ``n`` is not in a hold-off. The first one that fires, in the order above,
makes the trigger, and the pass tries nothing after it. ``LATCH >= t`` for
every enabled level (see Settings) keeps the latch in use older than the
window tested.

Trigger
-------

A trigger at bin ``n`` with level ``t``, range ``r`` and the mask of passing
instances:

* drives ``burst_trigger`` for one cycle, the result cycle of bin ``n``, with
  those fields and ``number``, which is 0 for the first trigger after reset
  and then adds one, modulo 256;
* loads the record: ``REC_BIN = n``, ``REC_INFO``, and ``REC_S(i)`` and
  ``REC_B(i)`` of the test for each instance in tests for it, whether it
  passed or not (0 for the others);
* adds one to ``TRIGGERS`` and sets ``IRQ_STATUS.TRIGGER``;
* starts a hold-off of bins ``n + 1`` to ``n + HOLDOFF``, in which no test
  fires, with the ``HOLDOFF`` in force at the trigger;
* freezes the averages over the same bins when no trigger came in bins
  ``n - 2^TAU`` to ``n - 1``. A trigger within ``2^TAU`` bins of the previous
  one (a retrigger) starts its hold-off and leaves the averages running, so
  a lasting change of rate is learned.

The retrigger rule uses the ``TAU`` in force at the trigger, and a trigger
before the last enable never makes a retrigger. A pass counts as in progress
until the cycle before its result cycle, so a disable that takes effect
before the result cycle drops the trigger, and ``number`` does not advance for
it. A disable that takes effect in the result cycle leaves that result in
place, trigger pulse included. ``ENABLE`` leaves ``number`` as it is.

A restart that falls in a frozen pass waits for the first pass that is not
frozen, and the instance stays out of tests meanwhile.

After the pass of bin ``n``, ``STATUS.HOLDOFF`` and ``STATUS.FROZEN`` are 1
when bin ``n + 1`` lies in a hold-off or in a freeze. In ``INST_STATE`` an
instance is READY when ``k = 2`` and no restart is pending, WARMING when
``k < 2`` and no restart is pending, and RESTART_PENDING otherwise, so
exactly one of the three is set.

Settings
--------

Settings are written into a shadow set. A write of 1 to ``COMMIT`` that
completes in cycle ``w`` copies the shadow set into a pending set, which
becomes active in the first boundary cycle at or after ``w + 2``, or in cycle
``w + 1`` while the block is disabled. A second COMMIT before that replaces
the pending set. This holds for a COMMIT that completes in the cycle before a
boundary cycle too: the earlier set does not become active at that boundary,
and the new one waits for the next. A set still pending when a write clears
``ENABLE`` becomes active in the cycle after that write.
``STATUS.COMMIT_PENDING`` is 1 from the cycle after a COMMIT that leaves a
set pending up to the cycle in which that set becomes active. A COMMIT whose
shadow set has an enabled level ``t`` (a ``LEVEL_EN`` bit) above ``LATCH`` is
refused with PSLVERR and changes nothing. A write to ``COMMIT`` with bit 0 or
``pstrb[0]`` clear commits nothing and is never refused.

History settings are ``BIN_CYCLES``, ``BANDS``, ``CH_MASK``,
``EXCLUDE_VETO``, ``TAU`` and ``LATCH``. A set that changes any of them
restarts every instance in the pass that starts in its boundary cycle, so the
new histories hold only bins counted under it. The others (``TESTS``,
``RANGES``, ``MIN_EXCESS``, ``HOLDOFF`` and ``K2``) act from the pass that
starts in the boundary cycle, with no restart.

The shadow, pending and active sets, ``CTRL.ENABLE``, ``IRQ_MASK`` and the
commit-pending flag that ``STATUS.COMMIT_PENDING`` reads are each held in
three copies, and every bit in use is the majority of its three copies. A
register write, a COMMIT and the activation of a pending set write all three
copies of what they load. A scrubber reads one word each cycle, writes its
voted value back to all three copies, and adds one to ``CONFIG_CORRECTIONS``
and sets ``IRQ_STATUS.CONFIG_UPSET`` for a word whose copies disagreed. A
load of a word in its scrub cycle wins, and the scrub counts nothing. The
scrubber visits the shadow, pending and active sets in turn, each over the 32
word places from ``0x080`` to ``0x0FC`` (places with no register included).
In the shadow pass the places ``0x0A8``, ``0x0AC`` and ``0x0B0``, which hold
no setting, scrub ``CTRL.ENABLE``, ``IRQ_MASK`` and the commit-pending flag.
Every word is therefore scrubbed once every 96 cycles, and an upset is
counted within 98 cycles. A single upset never changes the settings in force,
the enable, the interrupt mask or a pending commit. Two upsets of the same
bit in different copies within one scrub period are not corrected.

Registers
---------

Register reads and writes take one wait state, so ``pready`` rises in the
second cycle of the access phase, and a read takes its value in the first
cycle of the access phase. ``pprot`` is ignored and ``pstrb`` selects the
bytes written. PSLVERR is returned, and nothing changes, for an address with
no register or not a multiple of 4, a write to a read-only register, a write
whose resulting field value is outside its range, and a refused COMMIT.
Reserved bits read as 0 and ignore writes. Reads of write-only registers
return 0. Counters saturate. The C view is ``sw/hdq_burst_regs.h``.

An event sets its ``IRQ_STATUS`` bit in the cycle in which the event shows
(the result cycle for TRIGGER and SATURATED), and ``irq`` follows
``IRQ_STATUS & IRQ_MASK`` in the same cycle. An event in the cycle of a
clearing write leaves its bit set. Writing ``CTRL.ENABLE`` with the value it
already holds changes nothing. While ``ENABLE`` is 0, ``STATUS.FROZEN``,
``STATUS.HOLDOFF`` and the READY, WARMING and RESTART_PENDING fields of
``INST_STATE`` read 0, and ``BIN_NUMBER``, the record and the counters keep
their values. After an enable these fields stay 0 until the pass of bin 0
gives its results, since no pass has run on the new histories.
``INST_STATE.LIVE`` gives the ``live`` bits that the port sampled in the
setup cycle of the read.

.. list-table:: Status and control
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - 0x48444254
   * - 0x004
     - VERSION
     - RO
     - 0x00010200
   * - 0x008
     - CTRL
     - RW
     - 0 ENABLE (0)
   * - 0x00C
     - COMMIT
     - WO
     - 0 COMMIT: writing 1 commits
   * - 0x010
     - STATUS
     - RO
     - 0 ENABLED, 1 COMMIT_PENDING, 2 FROZEN, 3 HOLDOFF (after the last
       pass)
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0 TRIGGER, 1 SATURATED, 2 CONFIG_UPSET (all 0)
   * - 0x018
     - IRQ_MASK
     - RW
     - 2:0 (0)
   * - 0x01C
     - BIN_NUMBER
     - RO
     - number of the last bin whose pass has given its results (0)
   * - 0x020
     - INST_STATE
     - RO
     - after the last pass, per instance: 3:0 READY (``k = 2`` and no
       restart pending), 7:4 WARMING (restarted, not yet ready), 11:8
       RESTART_PENDING; 15:12 LIVE, the ``live`` bits sampled now
   * - 0x024
     - TRIGGERS
     - RO
     - 31:0 triggers (0)
   * - 0x028
     - SATURATED_BINS
     - RO
     - 31:0 saturated bin counts (0)
   * - 0x02C
     - CONFIG_CORRECTIONS
     - RO
     - 15:0 words corrected by the scrubber (0)
   * - 0x030
     - REC_BIN
     - RO
     - bin number of the last trigger (0)
   * - 0x034
     - REC_INFO
     - RO
     - 7:0 NUMBER, 11:8 LEVEL, 13:12 RANGE, 19:16 INSTANCES (0)
   * - 0x040 + 8i
     - REC_S(i)
     - RO
     - 26:0 ``S`` of instance ``i`` in the last trigger (0)
   * - 0x044 + 8i
     - REC_B(i)
     - RO
     - 26:0 ``B`` of instance ``i`` in the last trigger (0)

.. list-table:: Shadowed settings (reads return the shadow set)
   :header-rows: 1

   * - Offset
     - Name
     - Fields (reset value)
     - Range
   * - 0x080
     - BIN_CYCLES
     - 23:0 cycles a bin (7,200,000, 16 ms)
     - 4,096 to 8,388,608
   * - 0x084
     - BANDS
     - 8:0 EDGE1 (8), 18:10 EDGE2 (32), 28:20 EDGE3 (128)
     -
   * - 0x088 + 4j
     - CH_MASK(2j), CH_MASK(2j+1), j = 0, 1
     - 15:0 channels of instance ``2j``, 31:16 of instance ``2j + 1`` (all 1)
     -
   * - 0x090
     - COUNTING
     - 0 EXCLUDE_VETO (1)
     -
   * - 0x094
     - AVERAGE
     - 3:0 TAU (8), 11:8 LATCH (9)
     - each 0 to 12
   * - 0x098
     - TESTS
     - 9:0 LEVEL_EN (0x3FF), 19:16 RANGE_EN (0xF), 27:24 INST_EN (0xF),
       30:28 MIN_DETECTORS (2)
     - MIN_DETECTORS 1 to 4
   * - 0x09C
     - RANGES
     - 4r+3:4r band mask of range ``r`` (0xFE62: bands 1, 1 to 2, 1 to 3,
       all)
     -
   * - 0x0A0
     - MIN_EXCESS
     - 15:0 (16)
     -
   * - 0x0A4
     - HOLDOFF
     - 15:0 bins (256)
     -
   * - 0x0C0 + 4t
     - K2(t), t = 0 to 9
     - 11:0 (400, that is 25.0)
     -

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A feed entry in a boundary cycle
     - It counts in the new bin.
   * - A COMMIT and a boundary
     - The set becomes active in the first boundary cycle at or after
       ``w + 2``.
   * - A COMMIT in the cycle before a boundary cycle, with a set pending
     - The new set replaces the pending one, and neither becomes active at
       that boundary.
   * - A write that clears ENABLE, with a set pending
     - The set becomes active in the cycle after the write.
   * - A write that clears ENABLE in the cycle before a result cycle
     - The result still appears, trigger pulse included.
   * - An interrupt event and a write that clears its bit
     - The bit stays set.
   * - A restart while the averages are frozen
     - It waits for the first pass that is not frozen.
   * - Two levels or ranges firing in one pass
     - The lowest level, then the lowest range, makes the trigger.
   * - A trigger and a live gap of an instance in one bin
     - The instance restarts in that pass and is not in its tests.
   * - A write to ENABLE and a pass in progress
     - Clearing it ends the pass with none of its results.
   * - A trigger pulse and an instance in reset
     - The instance ignores it.
