Hawkesbury-DAQ verification
===========================

We verify the block in four layers. The RTL carries its own concurrent
assertions (handshakes, FIFOs, the buffer's ownership of each address, slot
order, the accounting identity) and they are on in all simulations. The
hardest units have testbenches of their own that check each output against
a model written from the specification. The top-level testbench drives the
whole block like flight software and compares the stream with the Python
reference model. The proofs cover what simulation misses most easily, such
as the buffer losing or duplicating nothing and the service bound of the
round robin.
Expected values always come from a model or an independent implementation,
never from the RTL.

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - What runs
   * - ``make test TEST=name SEED=n``
     - one test: unit (``unit_<unit>``), top level, of the burst trigger
       block or of the four instances
   * - ``make test``
     - the CI list ``dv/tests/ci.list``, in parallel
   * - ``make coverage``
     - the CI list less ``dv/tests/coverage_skip.list`` in Verilator, with
       line and branch coverage of ``rtl/``, cover properties and covergroup
       bins
   * - ``make formal``
     - all tasks of the ``.sby`` files in ``formal/``
   * - ``make mutants``
     - the rows of ``dv/mutants/mutants.csv``, each against its test
   * - ``make lint``, ``make elab``
     - Verilator and slang on both builds, and the synthesis elaboration check

A test passes only when all its steps exit 0 and the simulation log holds
``TEST PASSED``. A missing file, a model that cannot run, a time-out or a
build failure is a failure. Top-level tests start ``hdq_top`` from a random
two-state value drawn from the seed, and a unit test does the same for the
modules named in its ``random_init`` file.

Known issues
~~~~~~~~~~~~

Failing runs that are accepted for now are listed in
``dv/tests/known_issues.list``, one a row, as the test's name, its seed, the
one check that is expected to fail, and the reason. For example

``cfd_subsample 7 cfd_timing worst tag deviation 0.0674 sample ...``

accepts a failure of ``cfd_timing`` in that run and nothing else. The check
script of a top-level test (``dv/model/check.py``) runs its checks one by one
under their names, prints ``CHECK PASSED name`` or ``CHECK FAILED name: n
failures`` for each, and ends with ``CHECKS ENDED: r run, f failed``. A listed
run counts as a known issue, and does not fail ``make test``, only when its
check step failed, its log ends in that closing line, and the checks that
failed are exactly the row's (one name, or several joined by commas). Every other failure of a listed run fails the list
as it would for any run: a build, the generator, the simulation (a stream
check of the testbench or an RTL assertion), a time-out, a check script that
stops before its closing line, or any other check, such as ``stream``. A
listed run that passes fails the list as well, and the runner says so, since
its row would otherwise excuse a later failure of that check. Its row is then
removed. ``make test TEST=name SEED=n`` of a listed run exits as the run
did, and prints whether the failure was the row's. The check scripts of the
unit, burst and four-instance testbenches print no names, so a row for one
of their runs never excuses a failure.

.. list-table:: Named checks of a top-level test
   :header-rows: 1

   * - Check
     - Fails when
   * - ``logs``
     - a log of the testbench is missing or cannot be parsed
   * - ``model``
     - the reference model cannot run or does not cover the run
   * - ``stream``
     - the stream differs from the model's prediction, every reset
       included
   * - ``feed``
     - the burst feed differs from the model's
   * - ``time_order``
     - a time tag of a channel decreases
   * - a target of the test (``loss``, ``live``, ``pileup``, ``fairness``,
       ``baseline``, ``cfd_events``, ``cfd_timed``, ``cfd_timing``,
       ``cfd_walk`` and the others of ``TARGETS`` in ``check.py``)
     - the target is missed, or the run does not reach the case it is meant
       to measure

``make coverage`` passes its list to the same runner, so a listed run counts
the same way there.

``dv/tests/ci.list`` holds every top-level test, every unit test, the
simulation twins of the proof harnesses and the tests of the burst trigger
and four-instance testbenches, each with its seed.

Unit tests
----------

Each unit test lives in ``dv/unit/<unit>/`` with a ``files.f``, an optional
``gen.py`` that writes the stimulus and expected results, and an optional
``check.py`` that reads the simulation logs.

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 26

   * - Test
     - Drives
     - Checks
     - Against
   * - ``unit_lane_in``
     - ``hdq_frame_align`` and ``hdq_lane_in`` from an ADC model: reset at
       each phase of the framing, lanes one cycle early in either
       direction, a late marker, 32 REALIGN rounds after the framing moved
       by 0 to 3 cycles, acting at each phase with lane delays changing (the
       lock completes in the acting cycle, one cycle or three cycles later),
       markers over three phases, a valid gap, test pattern on and off
     - lock, delays and alignment errors, then each sample's value,
       saturation flag, slot and index, and in every cycle the time code's
       index and phase against the Frame lock rule, and the words held valid
       across each REALIGN. The test fails unless every length of the last
       old period from 1 to 4 cycles occurs
     - port-level model of the lock rule and of each channel's codes
   * - ``unit_baseline``
     - ``hdq_baseline`` with ``gen.py``'s four channels of 4,000 samples:
       drift, pulses, gates, hold-offs, invalid stretches, restarts (some
       straddling a block, some just before a block start), gate latency 1 to
       24 cycles by seed
     - ``y``, ``settled`` and the baseline of each output
     - ``model.py``, the baseline rules in Python
   * - ``unit_shaper``
     - ``hdq_shaper`` with the behavioral RAM: NumPy waveforms with pulses,
       pole-zero tails, steps and full-scale stretches, every rise from 1 to
       128, flat tops of 0, 128 and random, extreme PZ values, restart pulses
       0 to 3 cycles ahead, invalid gaps and a reset
     - ``trap`` bit for bit, ``fast``, the moving sum ``G`` with its
       ``FAST_SHIFT`` and restart flag, ``settled`` and the pass-through fields
       in each cycle, and the delay-line tap assertion
     - ``check.py``, SciPy ``lfilter`` in float64 on each stretch between
       restarts
   * - ``unit_trigger``
     - ``hdq_trigger`` and ``hdq_pulse`` of one lane: directed waveforms
       (dead-time extension, pile-up window edges, class boundary, saturation
       in fall runs, hold-off, forced close, aborted rises, restart arming,
       commit in mid-pulse, forced apply, acquisition off, an undershoot
       guard that outlasts a later close under a shorter
       ``NORMAL_DEADTIME``) and a random
       Poisson part with random ``CFD_WINDOW``. The emulated front end drops
       ``settled`` three samples after a restart or forced apply and four
       after a forced close, and half the time ends an earlier low just
       ahead of that, so restarts land while an earlier restart or a
       reacquisition settles
     - status and gate of each sample, the applies, and each report with its
       cycle (the report point with its ``q + 16`` and ``o + CFD_WINDOW + 1``
       terms), class, flags, payload and time
     - ``check.py``, a sample-by-sample model of the trigger and pulse
       rules, which keeps a channel restarting over the three samples after
       a restart, forced apply or forced close
   * - ``unit_cfd``
     - ``hdq_cfd`` of one lane from moving sums, saturation, restart and
       valid flags, per-sample settings and trigger marks: one event of each
       no-crossing case, crossings on both sides of the qualification, then
       Poisson pulses with gaps, restarts, saturation, setting changes and
       early forced reports, with times near the 28-bit wrap on odd seeds
     - each event's time, fraction and NO_CFD
     - ``hdq_model.cfd``, the reference timing of the top-level model
   * - ``unit_pairveto``
     - ``hdq_pairveto`` with random opens on all channels, windows of 0, 5,
       16, 100 and 1,023, flag and discard, a disabled CPD channel
     - the VETO flag of each report, discards, VETOED increments, no report
       lost
     - interval model of the veto rule in the testbench
   * - ``unit_timebase``
     - ``hdq_timebase`` with a phase generator, PPS edges at all four phases,
       UTC strobes spaced and in bursts of consecutive cycles, carry, PPS and
       UTC in one cycle with 0, 1 and 3 free places, a TIME_SET, a wrap with
       PPS in the wrapping period, a stalled sink, and periods cut to one to
       three cycles, as the last old period of a relock, with UTC strobes in
       every cycle around the cut, PPS edges in each of its cycles, and a
       TIME_SET load and a wrap at its end
     - the count in each cycle, the time packet words, each cycle's drop
       count against a FIFO model
     - reference counter and expected packet queue
   * - ``unit_rates``
     - ``hdq_rates`` with random increments, counter reads, grants, stalls
       and a reset in mid-packet
     - all read values, the group latch, engineering packets word by word,
       merges, saturating error counts
     - scoreboard of the counters
   * - ``unit_evbuf``
     - ``hdq_evbuf`` with random traffic and flushes, a full buffer,
       back-to-back dequeues, an enqueue meeting the dequeue of the last
       entry, single and double errors injected in data, link and free words,
       reset in mid-traffic
     - each dequeued event, list and free counts, error outputs
     - per-channel queue model, and the ownership assertions
   * - ``unit_sched``
     - ``hdq_sched`` with ``hdq_evbuf``: reports on four lanes, time and
       engineering sources, a sink with backpressure. Reports during the
       rebuild, heavy random drop, full rate, several budgets, fairness with
       one channel at ten times, a raised reserve with the buffer full, flush
       with a packet on the stream and the sink stalled, uncorrectable data
       and link words, reset in mid-traffic. A waveform source offers packets
       of 6 to 517 words (often the shortest and the longest) in the random,
       fairness and reset phases, at ``WAVE_BUDGET`` 2,250, lowered to 0 under
       a 517-word packet, short of credits with events waiting, and beside
       spectrum packets with both counters full
     - each counter increment and stream word, priority, instance
       ID, budget rate, per-window shares
     - admission model written from the specification, stream monitor. The
       spectrum and waveform classes and the three credit counters against a
       credit model that pays each waveform packet its own length, the
       priority order, and a one-credit event at ``LINK_BUDGET`` 0 with a time
       packet behind it
   * - ``unit_spectra``
     - ``hdq_spectra`` with reports of random class and energy on every slot,
       a millisecond tick every 1,000 samples, live counts, settings takes, a
       stalling ``spec_ready``, enable, disable, re-enable during a readout,
       reset in mid-readout, one- and two-bit flips in the bank RAM models
     - every spectrum packet word, error and overrun totals, integrating
       status, first word of a readout at ``S + 21``
     - spectra model in the testbench, written from the specification
   * - ``unit_snap``
     - ``hdq_snap`` with its ring RAM, tap buses of samples that name their
       channel, period and tap, opens, burst pulses, settings takes, TIME_SET
       loads, REALIGN and test-pattern bits, and a scheduler stand-in with
       random backpressure whose packet starts the test can hold back. FORCE
       records at even and odd references, ARM and FORCE in one write at
       eight phases, PRE 0, 1 and 512 at LENGTH 2 and 1,024 on every tap,
       prescale 0, 2, 3 and 5 with up to four opens of one lane in a period,
       TIME_SET at and after a record's first sample, bursts (two in one
       period) and a FORCE while filling, upsets in a frozen record, ABORT
       and ARM while packet 0 stalls, ABORT of a frozen record, every record
       flag, reset with a packet on the stream
     - every packet word by word, no packet running dry once started, the
       cycle each record is offered (``M(e) + 20`` to ``M(e) + 40``), the
       captured and missed counts of each
       decision at ``M(D) + 8``, the ring error counts. The test fails when a
       status bit was never set or fewer than 20 records were offered
     - behavioural model of the specification in the testbench
   * - ``unit_snap_arm_decision``, ``unit_snap_flag_age``,
       ``unit_snap_realign_rearm``
     - the ``unit_snap`` testbench built with one case in place of its
       stimulus, chosen by a define in the unit's file list: an ARM that raises the prescale from 1 to 65,535 in the
       cycles that decide a period with two opens on lane 3, a record whose
       INVALID, SETTINGS and TEST_PATTERN runs lie inside it while the sink
       holds its first packet for 3,000 sample periods, and a REALIGN while
       the last packet of a CONTINUOUS record is on the stream, with a FORCE
       just after the rearm
     - as ``unit_snap``: the two opens kept under the old prescale (one
       accepted, one missed), the flags of the late packets, the record
       after the rearm
     - the model of ``unit_snap``
   * - ``unit_snap_arm_queue``
     - the ``unit_snap`` testbench built with a case of its own in the same
       way: 16 rounds of an ARM with a FORCE, then an ARM or an ABORT from
       ``M(r) - 1`` to ``M(r) + 2`` of the FORCE's period ``r``, and 8 rounds
       of a prescale of 2 or 3 and a wider trigger mask taken while a record
       fills, with an ARM in one of the cycles ``M(D)`` to ``M(D) + 3`` of
       the period that decides the next open
     - as ``unit_snap``: each arming's own fill start and mode, the FORCE
       missed against the first arming, the new mask and prescale reaching
       the decision only from an ARM in its first three cycles, the captured
       and missed counts, and at least one open dropped by the prescale
     - the model of ``unit_snap``, which queues each arming's fill start
       with the mode it took
   * - ``unit_snap_prescale_commit``
     - the ``unit_snap`` testbench with a case of its own: 32 rounds of a
       SINGLE arming under a prescale of 40 to 1,000 (5 in the first four)
       with up to that many opens less one, a COMMIT of a prescale of 2 to 12
       or 1,000 to 65,535 given with the start pulse and hold of control, and
       an ARM in one of the cycles ``M(D)`` to ``M(D) + 3`` of the period that
       decides up to 16 further opens. Half the rounds commit while the
       earlier opens are still decided, and some arm just before the COMMIT
       so that the fill start falls in its hold
     - as ``unit_snap``: the opens of ``D`` numbered from the earlier fill
       start and judged with the new prescale from an ARM in the first three
       cycles, the captured and missed counts, at least one open dropped by
       the prescale and at least 8 opens accepted
     - the model of ``unit_snap``
   * - ``unit_snap_prescale_random``
     - the ``unit_snap`` testbench built with a case of its own in the same
       way: 400 rounds of new active prescales (1 to 40), modes and trigger
       masks, ARMs, ARMs followed by a new prescale a few cycles after the
       fill start, and an ARM and an ABORT a few cycles apart, among opens
       of up to four slots of a lane in one period. Every new prescale is
       given with the start pulse and hold of control
     - as ``unit_snap``: the captured and missed counts of each decision and
       every packet
     - the model of ``unit_snap``
   * - ``unit_ctrl``
     - ``hdq_ctrl`` and ``hdq_ctrl_config`` from an APB master, a counter
       emulator answering after 1 to 3 cycles and lane status with idle
       samples
     - each response, register value, command, apply, restart, interrupt
       and the commit time-out, including an access in the first cycle after
       reset and resets in mid-traffic; upsets forced into one copy of
       shadow, pending and active words (channel 9's threshold committed
       before its scrub), random upsets under traffic, and a scrub meeting a
       write, a COMMIT and a channel's take: the voted setting, the copies
       after one scrub period, CONFIG_CORRECTIONS and CONFIG_UPSET. The
       snapshot registers: write checks, fifteen COMMIT cases of the record
       rules (each refused one holding a lane setting that must not act),
       the three commands alone, together and in a refused TIME_SET write,
       the snapshot STATUS bits, SNAP_READY, SNAP_CAPTURES and SNAP_MISSED
       across their wrap and SNAP_ERRORS into saturation. A COMMIT whose
       shadow SNAP_PRESCALE differs from the active one, refused or not,
       takes 64 wait states and gives the snapshot unit its start pulse with
       the shadow value in the cycle after its setup phase, and every other
       access takes one wait state and no pulse. The test fails with fewer
       than 5 such COMMITs, none of them refused, or fewer than 5 COMMITs
       without a hold
     - cycle model of the register map, the commit and the scrubber
   * - ``unit_ram_sp``
     - the behavioral ``hdq_ram_sp`` at 4,096 x 72, 4,096 x 18 and 256 x 128
       with random reads and writes
     - read data, held between reads
     - reference array
   * - ``unit_ram_asap7``
     - the synthesis wrapper with the macro models of ``dv/gate``, same sizes
     - as ``unit_ram_sp``
     - reference array

Top-level testbench
-------------------

``dv/tb/tb.sv`` instantiates ``hdq_top`` with three behavioral models:

* An ADC model that replays ``adc.bin``, which ``dv/model/gen.py`` generates
  with NumPy at a fixed seed (Poisson arrivals, pulse shape of the GECAM
  reference, ringing and saturation), and adds frame markers, lane skew and
  valid gaps.
* A PPS and UTC source.
* A stream sink with seeded backpressure (always ready, random percentage,
  fixed stalls, never ready) that checks the AXI4-Stream rules and logs each
  packet with its first and last handshake cycle.

Tests are tasks in ``dv/tests/<name>.svh`` that call the register operations
(``apb_write(CH_THR(5), thr(40, 64))``, ``commit_and_wait()``,
``start_acquisition()``) as flight software would. The testbench logs its
inputs, the packets and the group reads. After the simulation
``dv/model/check.py`` runs the reference model on those logs, compares the
stream bit for bit and checks the test's targets.

A gate-level run (``make test GATE=1``) puts the synthesized netlist, with the
cell models and the macro models of ``dv/gate``, in place of the RTL and
starts it from unknown values. ``dv/gate/hdq_gate_known.sv`` is bound into it
and fails the run if ``tvalid``, ``tlast``, ``pready``, ``pslverr``, ``irq``
or the burst feed's ``live`` and lane valid bits are unknown on any edge
after reset is released. The five upset tests
(``ecc_errors_under_traffic``, ``config_upset_under_traffic``,
``spectra_ecc``, ``spectra_ecc_corners`` and ``snap_ecc``) flip bits inside
the RTL hierarchy, which the netlist does not keep, so they stop with an error at
gate level.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 22 34 26 18

   * - Test
     - Procedure
     - Checks
     - Covers
   * - ``spectra_line``
     - a line at an amplitude of its own on every channel, spectra on with a
       1 ms period and a bin map that puts each line inside the energy bins
     - every spectrum against the model and against the histogram of the
       stream's events, totals equal to the FLUX increase, start and length,
       no flag, peak within one bin of the median energy
     - spectra, bin map
   * - ``spectra_flare``
     - 200 kcps on all channels, two gain pairs and a discarding veto, 1 ms
       period
     - events and spectra against the model, totals equal to FLUX, whole
       readouts, nothing EXTENDED
     - review: report held across a swap
   * - ``spectra_swap_boundary``
     - square pulses on all channels with report points from 6 samples
       before to 5 after each of three boundaries, on every slot
     - one threshold at the boundary sample explains every channel's totals,
       with offsets on both sides of it
     - review: report held across a swap
   * - ``spectra_commit_mid_integration``
     - ENERGY_SHIFT and thresholds on channels 5 and 9, a rewrite of channel
       6 with its own value, bin map and mask changes, all in mid-integration
     - SETTINGS on channels 5 and 9 only, new bin map and mask from the next
       opening
     - review: lane settings in mid-integration, context kept with the bank
   * - ``spectra_sink_stall``, ``spectra_sink_stall_short``
     - sink stalled across several boundaries. The short variant disables
       spectra in the extended integration, so it ends 1 ms earlier
     - two deferred swaps in SPEC_OVERRUNS and the interrupt, EXTENDED and a
       3 ms length, totals equal to FLUX
     - deferred swap
   * - ``spectra_ecc``
     - one- and two-bit flips in the accumulating bank and in the bank being
       read out, under traffic
     - UNCORRECTABLE on the flipped channels of their own integration only,
       SPEC_ERRORS and the interrupts
     - review: error flagged with the wrong integration
   * - ``spectra_enable_disable``
     - enable, disable, re-enable during the last readout
     - the last spectrum sent whole, the next integration opened in the other
       bank with the next sequence number, SPEC_ACTIVE
     - review: enable clears the bank being read
   * - ``spectra_enable_toggle``
     - ENABLE on and off within an integration, an enable during the last
       readout of a stop that is off again at the next boundary, an enable
       1,000 cycles before a boundary that is off at it, and on again 1,000
       cycles before the boundary after
     - the integration goes on through the first toggle, the wait ends at a
       boundary that finds ENABLE 0 after the clear, goes on through one that
       finds it 0 inside the clear, and opens at the next boundary on the first
       enable's clear, with SPEC_ACTIVE at each step. The model must see every
       one of these cases
     - ENABLE toggled before the first boundary
   * - ``spectra_ecc_corners``
     - flips in the cycle an enable's or a readout's clear writes the word and
       in the cycle after it, flips of reports admitted before a swap and read
       after it (before the read, between read and write, after the write),
       and two flips before one read (same bit, two bits, three bits) on busy
       and empty bins
     - the flips the specification's access timing erases and the ones it
       keeps, UNCORRECTABLE of the integration each belongs to, SPEC_ERRORS,
       a count that three flipped bits change, every bank read at the cycle
       the specification gives. The model must see every one of these cases
     - bank upsets that one read cannot resolve
   * - ``spectra_reset_mid_readout``
     - reset in the middle of a readout, a write in the first cycle after it
       and pulses as it ends, then a new enable
     - spectrum registers and counters at their reset values, a clean
       integration on the new lock's grid
     - reset in mid-operation
   * - ``spectra_live_boundary``
     - square pulses on all channels whose dead time ends or starts exactly
       at a millisecond boundary on lanes 0 and 1, and misses it by one
       sample on lanes 2 and 3, over three 1 ms integrations
     - every live word against the model and the dead samples the stimulus
       gives, and the run must be one that a LIVE split one sample early or
       late would change on every slot
     - live time split at the boundary
   * - ``spectra_time_set``
     - acquisition stopped for a TIME_SET in the middle of integration 0,
       and again for one whose load lands on the first sample of boundary 3
     - integration 0 keeps its start and holds events of both counts,
       integration 1 starts from the first load and integration 2 at exactly
       the second, every length 112,500, spectra against the model and the
       stream. The check fails unless one load falls inside an integration
       and one on an opening sample
     - TIME_SET with spectra on
   * - ``spectra_realign_moved_grid``
     - lane 3 moved to a skew of one cycle and REALIGN in integration 0, back
       to none and REALIGN in integration 1, so the grid moves one cycle
       later and then one cycle earlier
     - start and length of both integrations, spectra against the model and
       the stream. The check fails unless the last old period of one relock
       lasts 1 cycle and of the other 3 cycles, both inside an integration
     - REALIGN onto a moved grid, the short last period in the length
   * - ``spectra_acq_disable``
     - ACQ_EN cleared 20 samples before boundary 2 while pulses on four
       channels are open, pulses on four others just after the clear, ACQ_EN
       set again 50,000 samples into integration 1
     - the open events sent and counted in integration 1, since they report
       after the boundary, nothing opened while acquisition was off,
       integration 1 closed and sent with fewer live samples, SPEC_ACTIVE
       with acquisition off
     - ACQ_EN cleared in an open integration
   * - ``spectra_flush``
     - FLUSH with events resident behind a stalled sink in integration 0,
       with pulses that report during the flush, and a second FLUSH while a
       spectrum packet of its readout is held on the stalled stream
     - every spectrum against the model, totals equal to FLUX, each bin at
       least the events on the stream and the difference equal to the LOST
       increase, the held spectrum packet and the whole readout sent
     - FLUSH with spectra on
   * - ``budget_zero_mid_packet``
     - the event counter left with one packet's credits, then LINK_BUDGET 0
     - the paid event completes, PPS packets behind it go out, no stop inside
       a packet
     - review: budgeted packet that runs out of credit
   * - ``fairness_quarter_spectra``, ``flare_200k_spectra`` and their short
       variants
     - the fairness and flare procedures with spectra on at a short period.
       The fairness run measures four 1 ms windows from 0.5 ms into the
       traffic and stops spectra a quarter into the third integration, so
       that all three readouts fall inside the windows. Its short variant
       runs 1 ms less, with three windows and two integrations
     - their targets, every integration sent whole, no overrun, totals equal
       to FLUX, and the fairness runs measure the number of windows they are
       meant to
     - fairness and throughput with spectra
   * - ``snap_force_raw``
     - FORCE on four capture channels (channels 1, 5, 10 and 15, so 1 and 5
       share slot 1 of lanes 0 and 1), RAW tap, noise only, PRE 100 and
       LENGTH 256, the second FORCE an odd number of sample periods after
       the first
     - every waveform packet against the model, one record on an odd and
       one on an even reference
     - FORCE source, RAW tap, two capture channels in one cycle
   * - ``snap_open_each_tap``
     - square pulses on a trigger channel, each tap with PRE 0 and 1 at
       LENGTH 2 and PRE 511 and 512 at LENGTH 1,024, each twice with the
       second pulse one sample later, SINGLE and an ARM a record
     - every record's words against the model, the opening channel, and
       both parities of the reference for each tap and PRE (review 25)
     - every tap, PRE and LENGTH at their limits, odd start
   * - ``snap_rise_qual_255``
     - RISE_QUAL 255, PRE 512, LENGTH 1,024, CONTINUOUS, two 600-sample
       squares one sample apart on the record grid
     - both records whole against the model, the step at the reference
       sample and the pedestal at record sample 0
     - the longest decision delay
   * - ``snap_continuous_flare``
     - 200 kcps on every channel for 2 ms, CONTINUOUS on four channels with
       one open in seven kept, spectra of four channels read out at the
       2 ms boundary while records go out
     - events, spectra and waveform packets against the model, no LOST,
       missed candidates counted
     - snapshots beside events and spectra, shared read stage, prescale
   * - ``snap_abort_during_readout``
     - a 1,024-sample record of four capture channels, the sink stalled for
       100 us at word 40 of packet 0, an ABORT and an ARM during the stall
     - packet 0 whole, packets 1 to 3 never sent, the next record whole
       with the next sequence number (review 26)
     - ABORT and ARM during readout
   * - ``snap_refused_commits``
     - odd LENGTH, LENGTH 0 and 1,026, PRE 513, PRE above LENGTH, MODE 3 and
       CONTINUOUS with no capture channel, each COMMIT with a THR_HI change
     - PSLVERR on each, COMMIT_PENDING and COMMIT_DONE untouched, the unit
       arms with MODE OFF, THR_HI unchanged in the events, then the same
       settings made legal are taken (review 27)
     - refused commits
   * - ``snap_commit_mid_record``
     - a SHAPED record of channels 8 and 9 with new CH_THR, CH_PZ and
       ENERGY_SHIFT and new snapshot settings committed while it fills, and
       WAVE_BUDGET and PRE while it is sent
     - the record on its armed settings with SETTINGS, the next record on
       the new ones, both against the model
     - commit during a record
   * - ``snap_time_set_realign``
     - with acquisition off, TIME_SET after a record's decision and between
       another's reference and decision, REALIGN inside a third record and
       test-pattern mode on lane 3 inside a fourth
     - TIME_SET, REALIGN, INVALID and TEST_PATTERN on the packets they
       concern, the reference time across the load, the words against the
       model
     - status flags
   * - ``snap_realign_short_period``
     - SINGLE on the RAW tap capturing channel 0, trigger mask 0xFFFF,
       the burst source on, PRE 0 and LENGTH 1,024, and two rounds at
       SNAP_PRESCALE 1 and then 3. In each a FORCE record fills while all
       lanes slip and a REALIGN acts in the first cycle of old period
       ``D - 1``, so that period ``D`` is cut to 2 cycles and then to 3.
       FIXED squares on all 16 channels open so that they are decided in
       ``D - 1``, ``D`` and ``D + 1``, and a burst pulse in ``D - 1`` is
       decided in ``D``
     - SNAP_MISSED and SNAP_CAPTURES read after each round and the waveform
       packets against the model, which counts the FORCE, the burst and the
       opens that the cut period still decides as missed, and the opens of
       the other lanes nowhere, not even in the prescale
     - snapshot decisions in a cut period
   * - ``snap_arm_twice``
     - CONTINUOUS on the RAW tap capturing channel 5, no trigger channel,
       PRE 16 and LENGTH 64. Eight rounds of SNAP_ARM with SNAP_FORCE, then
       SNAP_ABORT or SNAP_ARM completing at ``M(r) - 1`` to ``M(r) + 2`` of
       the FORCE's period ``r``, each case once, and a FORCE after it
     - SNAP_MISSED one higher each round, since the first arming's fill
       start misses the FORCE (``arm_twice``), SNAP_CAPTURES, nine
       waveform packets (the first record and one a round) with sequence
       numbers 0 to 8, every packet against the model
     - two armings a few cycles apart
   * - ``snap_prescale_change``
     - SINGLE on the RAW tap capturing channel 1, PRE 16 and LENGTH 200,
       FIXED squares on channel 1, whose open fills a record, and on channel
       2 60 samples later. While the record fills, a COMMIT of a trigger mask of channels
       1 and 2 and SNAP_PRESCALE 2 or 3, then a SNAP_ARM acting in
       ``M(D)``, ``M(D) + 1`` or ``M(D) + 2`` of channel 2's decision period
       ``D``, each of the six cases once. A FORCE at the end
     - the channel 2 open counted as number 2 since the fill start, missed
       under prescale 2 and dropped under 3 (``prescale_change``),
       SNAP_CAPTURES and SNAP_MISSED after each round, the last record's
       sequence number, every packet against the model
     - a new prescale for the decision in progress
   * - ``snap_prescale_numbering``
     - SINGLE on the RAW tap capturing channel 0, trigger mask channel 1,
       PRE 16 and LENGTH 200, FIXED squares of 400 counts on channel 1 600
       samples apart. Each round commits a prescale and arms, gives opens
       that it drops, commits a smaller prescale, and arms again in
       ``M(D) + d`` of the next open's decision period ``D``, where ``d`` is
       0 to 3, then reads the counters and aborts. The rounds run prescale 5
       with three opens and then 2, 7 with five and then 3, and 6 with three
       and then 2, each ``d`` once. A FORCE at the end
     - the open keeps its number since the first arming and is accepted for
       ``d`` up to 2 and dropped for ``d`` = 3, checked in the test on
       SNAP_CAPTURES and SNAP_MISSED after each round and on the last
       record's sequence number (``prescale_numbering``), 64 wait states on
       every COMMIT, every packet and read against the model
     - opens numbered past a new prescale
   * - ``snap_prescale_random``
     - 20 rounds on a trigger mask of channels 1, 2, 6 and 9, each opened by
       a COMMIT of the mode and a random prescale (1 to 65,535) with a
       SNAP_ARM right after it, then random opens and one of four ends: a
       COMMIT of a new prescale whose access holds a decision, and an ARM
       in ``M(D) + d``; one or two COMMITs and the ARM back to back, started
       from the measured length of such a COMMIT so that the ARM acts in
       ``M(D) + d``; an ARM whose fill start falls in the access of the
       COMMIT after it, and an ARM in ``M(D) + d``; or, in CONTINUOUS mode
       without ACQ_EN, a record whose packet the sink holds until it ends in
       ``M(D) + d - 1`` after a COMMIT of a new prescale
     - every packet and read against the model, 64 wait states on every COMMIT
       of a new prescale and one on the others, and the run must reach each
       ``d`` with an open numbered past the prescale of the arming, a SNAP_ARM
       right after a COMMIT of a new prescale in each cycle of a period, a
       CONTINUOUS rearm in each ``M(D) + d``, both modes, prescale 1 and one
       of 1,000 or more (``prescale_random``)
     - prescale changes around armings
   * - ``snap_rearm_settings``
     - CONTINUOUS on the RAW tap capturing channel 0, trigger mask 0xFFFF,
       PRE 0 and LENGTH 2, FIXED squares that open about one channel a
       sample period, and a sink ready half the time. Sixteen rounds of a
       COMMIT of SNAP_PRESCALE 1, a SNAP_ARM and a COMMIT of 65,535 while the
       first record is held, so that each record's re-arming takes 65,535
     - a re-arming in each of ``M(D)`` to ``M(D) + 3`` of a period ``D``
       that decides an open, the open dropped under 65,535 up to
       ``M(D) + 2`` and missed under 1 at ``M(D) + 3``
       (``rearm_settings``), SNAP_MISSED and SNAP_CAPTURES after each round
       and every packet against the model
     - the settings of a CONTINUOUS re-arming in the first cycles of a
       decision period
   * - ``snap_cut_period_arm``
     - the squares, FORCE record and relocks of ``snap_realign_short_period``
       with a COMMIT of SNAP_PRESCALE 5 before each relock. In two rounds
       the old period ``D`` is cut to one and to two cycles and a SNAP_ARM
       acts in ``M(D) + 2``, which lies in ``D + 1``. In a third round ``D``
       is cut to one cycle and a SNAP_FORCE completes in ``M(D) + 2``
     - the arming's fill start at ``D + 1``, since ``M(D + 1)`` counts as
       ``M(D) + 4``, so that the opens of ``D + 1`` are numbered from 1 under
       the new prescale, and the FORCE's reference at ``D + 1``
       (``cut_period_arm``), SNAP_MISSED and SNAP_CAPTURES after each round
       and every packet against the model
     - an arming and a FORCE in a period cut by a relock
   * - ``snap_cut_one_cycle_open``
     - the relocks of ``snap_realign_short_period`` with every channel
       opening five samples before ``D``, so that its open is decided in
       ``D + 1``, and the skews one cycle later each round, so that ``D``
       always lasts one cycle. SINGLE on the RAW tap, SNAP_PRESCALE 1 and
       LENGTH 64, armed 400 samples before each relock, with one trigger
       channel a round that is also the only capture channel, and a ramp on
       it before its open. Eight rounds on the two diagonals of lanes and
       slots, PRE 4 and 5, and ``P(r) - PRE`` even in the first four and
       odd in the last four
     - a kept, ready open decided in ``D + 1`` of a one-cycle ``D`` on
       every round's channel and in both parities, each record's first word
       specified and unlike the word two samples earlier
       (``cut_one_cycle_open``), SNAP_MISSED and SNAP_CAPTURES after each
       round and every packet against the model
     - an open decided right after a period cut to one cycle
   * - ``snap_budget_zero_mid_packet``
     - WAVE_BUDGET 450, a four-packet record, WAVE_BUDGET 0 committed in
       packet 0
     - packet 0 at one word a cycle, packet 1 on the credits in hand, 2 and
       3 held whole, a PPS packet past them, the rest after the budget is
       restored
     - review 17 for waveform packets
   * - ``snap_ecc``
     - a PPS packet held on the stalled sink while a record is taken, then
       single and double flips of ring words past the first eight of the
       record, one in a disabled capture channel's region and one outside
       the record
     - CORRECTED and UNCORRECTABLE on their packets, the uncorrectable word
       sent as 0, SNAP_ERRORS 2 and 2, a clean record afterwards
     - ring SECDED
   * - ``snap_reset_mid_readout``
     - an instance reset while packet 0 of a record is on the stream, a
       write in the first cycle after it, a new record after the lock
     - snapshot registers and counters at their reset values, the write
       taken, the new record whole with sequence 0
     - reset in mid-operation
   * - ``fairness_quarter_snapshots``
     - the fairness procedure for 4.55 ms with CONTINUOUS snapshots of four
       channels (LENGTH 256) on WAVE_BUDGET 300
     - the fairness target over four windows with waveform packets going
       out, every packet against the model
     - fairness with snapshots
   * - ``normal_each_channel``
     - thresholds and BASELINE_SUB on all channels, commit, one pulse a
       channel
     - one NORMAL event a channel, baseline on the pedestal, LIVE
     - path from each lane to the stream
   * - ``frame_lock_phase``
     - reset released at each of the four phases with lane 1 one cycle late,
       and after three of the releases a lane skew change before the lock,
       one of them after that lane's first marker
     - every event against the model, ALIGN_ERROR from the lock on the lane
       that moved after its marker, and on the others one event a channel,
       energies rising with the channel, opens 400 samples apart
     - review: slot not locked to the marker, one cycle of skew, skew change
       before the first lock
   * - ``deadtime_extend``
     - three pulses on channel 3, the second inside the dead time
     - two events, the second is the third pulse, LIVE bound
     - review: pulse that starts in dead time
   * - ``forced_close``
     - baseline upset on channel 6
     - forced ULTRAWIDE event with the duration of ``MAX_DURATION``, then two
       NORMAL events
     - review: trigger that never closes
   * - ``commit_mid_pulse``
     - energy shift and thresholds committed while channel 9 is open
     - only channel 9 pending, then none, energy ratio 2 across the commit
     - settings without reset
   * - ``threshold_commit_mid_pulse``
     - thresholds raised while every channel is in mid-pulse
     - old thresholds for the open pulse, small round unseen, large round
       seen
     - corner case: threshold commit in mid-pulse
   * - ``commit_stuck_channel``
     - FIXED thresholds under the pedestal, then a corrected commit
     - channel 2 pending until the time-out, COMMIT_FORCED and COMMIT_DONE,
       probe pulse NORMAL
     - review: commit time-out
   * - ``deadtime_pileup``
     - three equal pulses with a long shaping window, the second in dead time
     - the third pulse is PILED_UP
     - review: pulse in dead time spoils the next energy
   * - ``reset_mid_traffic``
     - reset at 50 kcps with a random sink, then traffic again
     - counters and CTRL back to reset values, lock and rebuild, traffic
       after
     - reset in mid-traffic
   * - ``apb_first_cycle_after_reset``
     - accesses in the last cycle of reset and the first cycle after it
     - PREADY low in reset, write and read complete without PSLVERR
     - access in the first cycle after reset
   * - ``register_access``
     - reset values, read-only, write-only, W1C, byte strobes, PPROT, range
       limits (PAIR_WINDOW 16 included), PAIR writes naming a channel twice
       or a channel of another enabled pair (by the whole word and by the
       ENABLE byte alone), unmapped and unaligned addresses, TIME_SET while
       running
     - all values and PSLVERR cases, no refused write reaches the set
     - register map, review: TIME_SET only when stopped
   * - ``time_rollover_pps_event``
     - four rounds, the TIME_SET write completing at each cycle phase, each
       placing a PTime wrap, a PPS edge and an event open in one sample
       period (the last one wrapping all 48 bits)
     - load carry then wrap carry, PPS after its carry at PTime 0 with
       fraction ``4 * phase``, the event at PTime 0, TIME_NOW just before and
       after each load
     - corner case: rollover, PPS and event together
   * - ``time_now_read_phases``
     - TIME_NOW reads starting at each phase before and after a wrap, loads
       on the last samples of a baseline block, a load as the first command
       after a second reset
     - the read's three-cycle lag, no baseline fault across a load
     - TIME_NOW timing, baseline across a load
   * - ``pps_fraction_phases``
     - eight PPS edges walking through the four phases
     - fraction, PPS count, time step between edges, PPS_PERIOD
     - PPS latch with fraction
   * - ``utc_capture``
     - UTC strobes, two of them back to back
     - UTC word and time step of each packet
     - UTC capture
   * - ``time_fifo_full``
     - 40 PPS edges with the sink never ready
     - 6 to 8 drops, TIME_FIFO_DROP, delivered plus dropped is 40
     - review: time FIFO overflow
   * - ``burst_packet_fifo_full``
     - burst triggers with BURST_EN clear and set: four in a row over the
       cycle of a TIME_SET's carry, one in the cycle of a PPS edge and a UTC
       strobe, then, with the sink stalled and 30 UTC packets queued, one
       whose PPS and UTC packets take the last two places, one alone and one
       with BURST_EN clear, and a last one under traffic
     - every burst packet against the model (time code, place after the
       carry, PPS and UTC of its cycle, fields), two drops in TIME_DROPS,
       BURST_COUNT, IRQ_STATUS.BURST and its clear, the feed
     - burst packet, time FIFO full
   * - ``group_read_under_traffic``
     - group reads of all channels at 100 kcps with a random sink
     - identity and SENT against the stream on each read
     - counters agree with the stream
   * - ``veto_before``, ``veto_after``
     - CPD on channel 15 opening 20 samples before or after each event,
       flag then discard
     - two flagged events, four VETOED, FLUX 2, CPD events never flagged
     - veto window
   * - ``veto_long_event``
     - saturated events with a CPD hit 10 samples and 3,000 samples after the
       open
     - only the close hit vetoes, in both modes
     - review: veto at the report point
   * - ``flare_200k``, ``flare_200k_short``
     - Poisson pulses at 200 kcps on all channels, unlimited link, 20 ms
       (0.5 ms in the short variant)
     - LOST 0, each true pulse an event or in recorded dead time, LIVE
       within 0.1 % of the model
     - throughput target
   * - ``pileup_132k``, ``pileup_132k_short``
     - one line at 132 kcps on channels 0 to 7 and 18 kcps on 8 to 15, 20 ms
       (2 ms in the short variant)
     - fitted width at 132 kcps at most 1.10 times that at 18 kcps
     - pile-up target
   * - ``fairness_quarter``, ``fairness_quarter_short``
     - budget a quarter of the offer, channel 7 at ten times the others, a
       PPS every millisecond, 6 ms (2.5 ms in the short variant)
     - each backlogged channel at least 90 % of an equal share per 1 ms
       window, no time packet dropped, nothing left after the drain
     - fairness target, review: budget covers events only
   * - ``sink_stall_eng_period``
     - ENG_PERIOD 1 ms, sink stalled past a whole period
     - merge counted, ENG_MERGED, engineering SENT against the stream
     - corner case: sink stalled for an engineering period
   * - ``sat_in_holdoff``
     - pulses inside a saturated pulse's hold-off, one saturating again
     - SATURATED event, then only the pulse after every hold-off
     - corner case: pulse in hold-off, review: saturation outside an event
   * - ``highgain_sat_lowgain_ok``
     - pair 2 of channels 4 and 5, high gain saturated, then a small pulse
     - low gain kept for the saturated pulse, high gain for the small one,
       MERGED on both
     - corner case: high gain saturated, review: pairing
   * - ``pair_tie_same_cycle``
     - square pulses on five pairs, lane 1 a cycle late: both reports in
       one cycle on two lanes,
       in one sample period of one lane, in adjacent cycles (across a
       period boundary too), each unclipped, with the high gain clipped and
       with the low gain clipped; a one-sample clip of a long high-gain
       pulse at the low gain's report point and one sample after it, and an
       over-range sample after the high gain's close with its fall run
       qualified by that report point and not yet
     - gain kept, PAIRED, GAIN_LOW and MERGED of each channel
     - decision order at the stage, the saturation rule at ``R1``
   * - ``pair_unmatched_window_edge``
     - RISE_QUAL and FALL_QUAL 4, PEAK_DELAY 1, PILEUP_GUARD, VETO_WINDOW
       and CFD_WINDOW 0, so the report point is ``q + 16``; partners
       qualifying 15 and 16 samples apart in both orders, the earlier one
       clipped or not, then PAIR_WINDOW 0 with 0 and 1 sample
     - matched at the window and alone one sample past it
     - window edge, the ``q + 16`` report-point term
   * - ``pair_commit_mid_pulse``
     - COMMIT that disables a pair and sets PAIR_WINDOW 0 while the match
       is open, one that pairs both channels of an open match with new
       partners, COMMITs between the two qualifications that disable a
       pair, enable one and widen the window, and six that disable a pair
       one cycle apart across ``M(q) + 22``
     - the match holds across the commit, a later pulse of the same
       channel goes out alone, the later qualification's settings decide
     - PAIR and PAIR_WINDOW setting cycle
   * - ``pair_veto``
     - CPD 15 against three pairs: both vetoed, only the absorbed one, only
       the kept one, flagging and then discarding
     - VETO flag and discard follow the kept report alone, VETOED and
       MERGED
     - pairing before veto
   * - ``pair_partner_lost``
     - a matched pulse whose second report is at risk: ACQ_EN cleared while
       it is open and between the opens, REALIGN, a COMMIT that restarts
       both channels, the commit time-out while both events await their
       reports (VETO_WINDOW 1000, square trains that never go idle), a
       reset; then pulses alone and a pair after each
     - every absorbed report counted in MERGED and none sent, nothing
       absorbed from a later pulse, COMMIT_FORCED, the forced report kept
     - review: pairing, partner at risk
   * - ``pair_flare``
     - eight detectors at 200 kcps each through a high gain with ringing
       and a low gain at an eighth (``GainPair``), one pulse in a hundred
       clipping, sink ready 70 % of cycles, ENG_PERIOD 1 ms, 1 ms
     - every event bit exact, FLUX, LOST, SENT and MERGED of every channel
       read in rounds under traffic, MERGED in the engineering packet
     - pairing at full rate
   * - ``pair_flare_commits``
     - the stimulus of ``pair_flare`` with a COMMIT every 9,000 cycles that
       disables four pairs and names the gains of the other four the other
       way round, then restores them
     - as ``pair_flare``, with matches open across every commit
     - pair settings changed under traffic
   * - ``flush_under_traffic``
     - six channels resident behind a stalled sink with one packet
       presented, FLUSH, then traffic again
     - the presented packet completes first and counts in SENT, every
       removed event and every report during the flush in LOST, group reads
       throughout
     - review: flush with a packet on the stream
   * - ``realign_skew_change``
     - lock with one lane late, then three rounds of skew changes each
       followed by REALIGN, the first keeping the grid, the second moving it
       one cycle earlier and the third one cycle later
     - ALIGN_ERROR and its interrupt before each REALIGN, cleared after, every
       event against the model, and after each relock one event a channel
       with energies rising and opens 250 samples apart
     - frame lock, REALIGN that moves the sample grid
   * - ``realign_utc_phases``
     - three relocks after all four lanes drop ``adc_valid`` for 40 cycles
       and come back on new skews: one whose last old period lasts 1 cycle,
       one that moves the grid a cycle earlier with lane 1 left late, so
       that period lasts 3 cycles, and one whose REALIGN acts on the late
       lane's marker so the early lanes' markers complete the lock. Around
       each, UTC strobes on 16 consecutive cycles from three before the
       REALIGN acts, 12 burst triggers from two before, and a PPS edge and a
       TIME_NOW read aimed at the last old period, with BURST_EN set, and
       one pulse a channel after each relock
     - UTC, PPS, carry and burst packets and every event against the model,
       TIME_NOW_LO and TIME_NOW_HI against the model's count of their cycle
       (``time_now``), LANE_STATUS after each slip and relock, the burst feed
     - time code across a relock, the cut last period
   * - ``realign_same_cycle_lock``, ``realign_next_cycle_lock``
     - the procedure of ``realign_utc_phases`` on one relock. In the first
       all four lanes slip from one cycle of skew to two and REALIGN acts in
       the cycle of their markers, so the lock completes in that cycle. In
       the second the skews go from (1, 1, 1, 2) to (3, 3, 3, 2), so lanes 0
       to 2 lose their lane delay and lane 3 takes one, and the lock
       completes one cycle after REALIGN acts
     - as ``realign_utc_phases``, and the lane input's assertion of each
       valid sample's slot against the common phase
     - REALIGN acting on the last marker, lane delays that change
   * - ``realign_pileup_rearm``
     - FIXED squares on every channel that open 8 samples before ``k`` and
       stay above THR_HI past ``k + 1``, lane 0 a cycle ahead of the others,
       and a REALIGN acting in ``M(k)`` after lane 0 gave its slot-0 word, so
       channel 0 sees no invalid sample. Later a 6-cycle valid gap of lane 0
       inside the pile-up windows of squares on its four channels
     - every event against the model, PILED_UP on each event whose pile-up
       window holds its channel's first sample of the new grid, no re-arm
       from the later gap, and the PILEUP reads of every channel after each
     - the lock restart on the new grid without an invalid sample, pile-up
       arming across a relock
   * - ``reset_loses_events``
     - reset with events open, in flight to admission, resident and on the
       stream, a STATUS read in the first cycle after reset
     - reset values, nothing from before the reset leaves, traffic after it
       bit exact
     - reset in mid-traffic
   * - ``acq_disable_open_event``
     - ACQ_EN cleared with channel 10 open and events queued
     - the open event is sent, no new event opens, STOPPED only after the
       last packet has left
     - ACQ_EN rule
   * - ``commit_during_pending_report``
     - NORMAL_DEADTIME 16 and PEAK_DELAY 1000, a COMMIT between the close and
       the report point
     - COMMIT_PENDING until the report, BASELINE frozen, the old PEAK_DELAY
       in the energy, the new threshold after
     - idle includes a pending report
   * - ``veto_mask_change``
     - CPD_MASK committed between a CPD open and a detector open, both
       orders, and a detector joining the mask before its report
     - each VETO flag and VETOED against the model's setting cycles
     - veto setting cycles
   * - ``veto_quick_reopen``
     - RISE_QUAL 1, VETO_WINDOW 2, six detectors each opening again 1, 2 and
       3 samples after a report, the CPD with the second open or before the
       first
     - each report carries its own event's verdict
     - design review of the veto stage
   * - ``commit_forced_report``
     - square pulses that keep channel 2 from ever being idle, a COMMIT of a
       new NORMAL_DEADTIME and ENERGY_SHIFT
     - the forced event classified and scaled with the new set
     - commit time-out
   * - ``eng_period_change``
     - ENG_PERIOD 2, 1, 3 and 1 ms by COMMIT under traffic
     - request times, no merge, snapshot counters against the model
     - engineering period
   * - ``pattern_error_count``
     - test-pattern mode on lane 2 over a counting ramp with planted steps,
       then over a flat code for 20,000 samples, switched off and on again
     - PATTERN_ERRORS of each lane, saturation at 65,535 and hold with the
       mode off, clear when switched on, PATTERN_ERROR interrupt with its
       mask and W1C clear
     - lane test pattern
   * - ``inverted_trimmed_inputs``
     - INVERT and TRIM at both ends of their ranges on eight channels, in
       both trigger modes, three pulses a channel on a pedestal of 15,000
     - three NORMAL events a channel, stream against the model
     - input polarity and trim
   * - ``budget_burst_cap``
     - LINK_BUDGET 450 and BUDGET_BURST 16, then 2 with SHARE 1 and RAMP 1
       under a stalled sink, then LINK_BUDGET 90 with the burst lowered to 1
       while an engineering packet is sent
     - no stretch of the stream carries more event words than the burst
       plus the credits earned, every credit used while words wait, random
       drops seen in LOST, the engineering packet sent in 189 cycles
     - word budget and burst cap
   * - ``ecc_errors_under_traffic``
     - bits flipped in the RAM models' storage under traffic with a random
       sink: single errors in a data and a free-list word, then in both words
       of one dequeue (data and link), a double
       error in the data word of a resident event, and double errors in a
       link and a free-list word read while the stream is stalled
     - ERROR_COUNTS, IRQ_STATUS and ``irq`` after each, exactly one LOST for
       the data error, every list emptied and counted for the others, group
       reads throughout, the stream against the model, which reads each flip
       and the cycle its word was read from the input log
     - SECDED in the buffer, ERROR_COUNTS at the top level
   * - ``commit_forced_report_energy``
     - trains of short square pulses on channels 2, 6 and 10, each opening
       right after the report point of the one before, and a COMMIT of a new
       NORMAL_DEADTIME, ENERGY_SHIFT and PEAK_DELAY applied by force
     - one FORCED event a channel, open at the apply sample, closed before
       its flat-top sample and closed after it, each against the model's
       energy rule for an early report
     - commit time-out with an event awaiting its report
   * - ``commit_forced_pileup``
     - square-pulse trains on all 16 channels that never go idle, so a
       COMMIT is applied by force while each last event awaits its report
       (open on channels 0 to 7, closed on 8 to 15), and a second rising edge
       placed from 8 samples before to 40 samples after the apply sample
       ``a``, inside the pile-up window
     - one FORCED event a channel, PILED_UP set exactly when the second
       edge comes before ``a`` (an edge on ``a`` is no crossing, and the
       crossing one sample later no longer counts), the stream against the
       model, and LIVE of every channel equal to the model once acquisition
       has stopped. The check fails unless edges land two or more samples
       before ``a``, on ``a - 1`` and on ``a`` (each with an open and a closed
       event), and one and more samples after it
     - pile-up of an early forced report
   * - ``commit_forced_restart``
     - the trains of ``commit_forced_pileup`` one sample earlier, so that a
       16-sample baseline block starts three samples after the apply sample
       of slots 2 and 3 and four after that of slots 0 and 1
     - LIVE of every channel equal to the model once acquisition has
       stopped, which depends on the sample at which the forced apply
       restarts the baseline. The check fails unless the block start falls
       on ``a + 3`` for some channels and not for others
     - filter restart after a forced apply
   * - ``commit_restart_at_settle``
     - CH_SHAPE with a rise of 64 and a flat top of 40 on every channel, and
       four rounds of two COMMITs of a new CH_PZ, the second taken 1, 2, 4
       and 3 samples before the shaping of the first restart settles. A
       square on channel 4 rises at that settle point. Acquisition stops
       after each round for the reads
     - every channel takes a restart at each of the four distances
       (``restart_settle``), the square on channel 4 opens the trigger at
       the settle point of the take 3 samples before it and makes no event
       there, since that point is not live, LIVE of every channel read while
       stopped equal to the model (``live_while_stopped``), every event
       against the model
     - a restart while an earlier restart settles
   * - ``commit_restart_at_reacquisition``
     - FIXED squares on every channel that MAX_DURATION 100 closes by force,
       and a COMMIT of a new CH_PZ taken 1, 2, 4 and 3 samples before the
       block start at which the baseline's reacquisition settles.
       Acquisition stops after each round for the reads
     - every channel takes a restart at each of the four distances
       (``reacquisition_settle``), LIVE read while stopped as in
       ``commit_restart_at_settle``, every event against the model
     - a restart while a reacquisition settles
   * - ``time_set_block_start``
     - four TIME_SET loads while stopped, each setting the count back by 1, 2
       or 3 samples onto the block that started right after a block ended,
       the last followed 4 samples later by a second load, each on a channel
       with saturated samples between the block end and the load, a pedestal
       step just before and a pulse just after
     - the event energies against the model, and BASELINE latched in the
       middle of the block that starts at each load against the model's
       delayed block result
     - baseline blocks across a load
   * - ``config_upset_under_traffic``
     - one bit of one copy upset at a time under traffic, in the shadow
       NORMAL_DEADTIME, SHARE and CH_THR(9) before a COMMIT, in the pending
       NORMAL_DEADTIME and CH_THR(9) while channels take them, and in the
       active set of channel 9, the system set and the CONFIG_UPSET bit of
       IRQ_MASK, each bit upset again in a second copy one scrub period later
     - shadow reads return the vote, CONFIG_CORRECTIONS one more for each
       upset, CONFIG_UPSET and ``irq``, the stream against the model, which
       sees only the values written
     - triplicated configuration and scrubber
   * - ``cfd_subsample``
     - default CFD settings, 100 noiseless double-exponential pulses (150 ns
       rise constant) a channel, one at a time, arrivals uniform over a
       sample, heights log-uniform from 200 to 15,000 counts
     - one event a pulse with all 16 fractions (``cfd_events``), every event
       timed and its tag minus arrival within 1/16 sample of the mean
       (``cfd_timing``), the mean moving less than 1/16 sample over six
       height bins (``cfd_walk``)
     - timing to 1/16 sample, amplitude walk
   * - ``cfd_subsample_noisy``
     - as ``cfd_subsample`` with 2-count noise, 60 pulses a channel
     - one event a pulse, every one timed (``cfd_timed``), the rms against
       the arrivals is reported
     - timing under noise
   * - ``cfd_subsample_tuned``
     - as ``cfd_subsample`` with CFD_DELAY 3 and CFD_ARM 256, a delay that
       puts the crossing on the steeper part of the pulse's edge
     - as ``cfd_subsample``
     - timing to 1/16 sample with settings suited to the pulse
   * - ``cfd_reference_shape``
     - default CFD settings, 20 noiseless pulses a channel shaped like the
       reference document's (a 34-sample straight edge), 1,200 samples apart,
       arrivals uniform over a sample, heights log-uniform from 200 to 15,000
       counts over pedestals of 1,000 to 1,500
     - as ``cfd_subsample``, and the NO_CFD share and the spread in four
       height bands are reported
     - timing to 1/16 sample on the reference document's pulse shape
   * - ``cfd_reference_shape_tuned``
     - as ``cfd_reference_shape`` with CFD_DELAY 3 and CFD_ARM 256
     - as ``cfd_reference_shape``
     - the settings that the README recommends for that shape
   * - ``cfd_reference_spaced``, ``cfd_reference_spaced_tuned``
     - the pulses of ``cfd_reference_shape`` and ``cfd_reference_shape_tuned``
       with the i-th of each channel at 1,200 i + U(0, 600) samples, so 600
       to 1,800 samples apart, each after the undershoot before it has ended
     - as ``cfd_reference_shape``
     - timing when the pulse before has not left the baseline settled
   * - ``cfd_reference_poisson_tuned``
     - the same pulse shape, heights and pedestals in 100 Poisson arrivals a
       channel at 200 kcps (562.5 samples apart on average), CFD_DELAY 3 and
       CFD_ARM 256
     - between a quarter and all of each channel's pulses as events, events
       paired with their arrivals by their opens (``cfd_events``), every
       event timed and within 1/16 sample of the mean (``cfd_timing``). The
       walk and the events that merge two pulses are reported
     - timing at the requirement's rate, on tails, undershoots and pile-up
   * - ``cfd_settings_commit``
     - Poisson traffic at 20 kcps, a random CFD set (CFD_ARM from 0 to 65,535,
       CFD_WINDOW 0 to 255) and FAST_SHIFT committed every 250 us, one set
       that never arms committed 5 samples into a pulse
     - the event in mid-commit timed with its own set, COMMIT_PENDING clear
     - CFD settings by commit
   * - ``cfd_no_crossing``
     - CFD_DELAY 15, CFD_FRACTION 7, CFD_WINDOW 20, CFD_ARM 12,000, pulses
       too small to arm, too slow for the delay, into saturation and cut by
       two invalid samples after the arming, and 11
       channels held open across a commit, each with a short pulse 8 to 18
       samples before the forced apply
     - NO_CFD with fraction 0 on each no-crossing case, square pulses timed,
       forced events both with and without a crossing
     - every no-crossing case the ports can reach
   * - ``admission_full_buffer``
     - MIN_RESERVE 64 and SHARE 4095 with the sink stalled, 8-sample square
       pulses every 32 samples on channels 0 to 11 until the buffer holds all
       but the reserve of the idle channels 12 to 15, then trains on 12 to
       15, then the sink released
     - 320 events resident on each early channel, the reserve of 64 on each
       late one, 4,096 in all, LOST on every channel, the drain against the
       model
     - admission with a full share and a full buffer, reserve honoured at
       the end
   * - ``flags_each_class``
     - MAX_DURATION 2,000 with SAT_HOLDOFF 7,875, CPD channel 15 with a
       50-sample flagging window. On channels 1 and 2 a short pulse, a
       second one in its dead time and a third just after the dead time,
       600 samples long on channel 1 and clipped on channel 2. A 600-sample
       pulse on channel 5 with a CPD hit 5 samples later, and a pulse that
       clips both gains of pair 8 and 9.
     - a piled-up ULTRAWIDE event, a piled-up SATURATED event with FORCED, a
       vetoed ULTRAWIDE event, the low gain kept as SATURATED, the stream
       against the model
     - crosses of class with PILED_UP, FORCED, VETO and the kept low gain
       in ``cg_event``
   * - ``time_packets_backpressure``
     - a TIME_SET 30,000 samples short of a PTime wrap, then 20 kcps on all
       channels, ENG_PERIOD 1 ms, a PPS edge and two UTC strobes three cycles
       apart every few thousand cycles, the sink ready in 35 % of cycles
     - one LOAD carry and a wrap carry, every PPS and UTC packet, an
       engineering packet, the stream against the model
     - every packet type stalled on its first word and, where it has them,
       on later words

The reference model refuses a run it does not cover rather than guess, so a
test that needs such a case fails its model check.

Every top-level test also runs the RTL assertions that hold a relock to its
grid. In ``hdq_frame_align`` every sample period ends in the cycle before
phase 0, the grid moves and the lanes lock only at a period end, so the last
old period lasts 1 to 4 cycles and ends just before the new grid. The time
base starts every period at phase 0 (``a_start_at_phase_zero``). The lane
raises the trigger's lock restart for all four slots when slot 0 of the new
grid reaches the trigger's input register (``a_lock_restart_on_new_grid``),
and each slot must take it with a sample of the new grid
(``a_lock_restart_taken_on_new_grid``), so each slot restarts at its first
valid sample of the new grid. A commit restart raised with the lock rise
reaches the trigger at once. The trigger keeps a channel restarting over the
three samples after a restart request, forced apply or forced close, and no
sample among them is live (``a_restart_in_flight_not_live``).

Reference model
---------------

``dv/model/hdq_model`` is the block's one transaction-level model, written
from the specification without reading the RTL. It works at event level, is
bit exact, and covers input trim, baseline, exact-integer trapezoid and fast filter,
trigger, dead time, hold-off, forced close, live time, classes, pile-up and
report point, constant-fraction timing, veto, dual-gain pairing, admission
with the LFSR drop, the accounting, the time and engineering packets, the
energy spectra, the waveform snapshots, and the burst feed and burst packets. Admission takes the
departure cycle of each packet from the sink's log, so it predicts each drop
for a given seed. The model's own tests
(``make model-test``, pytest in ``dv/model``, run by CI) check the trapezoid against SciPy's
``lfilter`` bit for bit, and against an ideal real-valued pole-zero within the
rounding bound of the specification.

Waveform snapshots in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model runs the snapshot unit event by event: the candidates at their
decision periods, the SNAP_ARM and SNAP_ABORT writes, and the end of each
waveform packet as the sink logged it. So a CONTINUOUS rearm, and the packet
that an ARM or ABORT waits for, follow the stream. Whether a packet was on
the stream when a command acted comes from a ``STREAM`` line that the
testbench logs for such writes. Each packet is compared word by word, except
the words of a REALIGN-flagged record that the specification leaves open.
Beside the words the model checks that no packet leaves before its record is
ready, that none starts without credits for all its words (the waveform
counter taken as an upper bound), that no event packet overtakes a record's
first packet that its counter could pay, and the reads of SNAP_CAPTURES,
SNAP_MISSED, SNAP_ERRORS, the snapshot STATUS bits and SNAP_READY. Ring
upsets are made in the ring's array and logged, and the model applies one
only where the specification says the read finds it. Where the
specification leaves an outcome open (a SINGLE readout ending inside a
decision period, an upset inside the read window) the model reports the run
as undecided.

The snapshot part is ``hdq_model/snapshots.py``, and its own tests
(``tests/test_snapshots.py``, in ``make model-test``) work the specification's
example through it and check the edges of its rules: a FORCE before the fill
holds PRE samples, an ARM and a FORCE in one write, the prescale count, the
numbering under a prescale committed after the fill start, a CONTINUOUS rearm
after the last word and one in the first cycles of a decision period, an ABORT
and an ARM while packet 0 stalls, each tap's sample words, the flags at the
edges of their windows, the reference time across a load, ring upsets inside
and outside the read window, the refused COMMITs and the packet's encoding.

Burst feed and packets in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hdq_model/feed.py`` predicts the ``burst_feed`` port from the admission
decisions. Every report that reaches admission in cycle ``A`` gives the entry
of its lane in cycle ``A + 2``, with its slot, its VETO flag and the bin of the
``CH_SPEC`` active in ``A``. ``live`` is worked out per reset epoch as the
cycles in which ``ACQ_EN`` is set, no ``TEST_PATTERN`` bit is set, the lanes
are locked, no lane has a valid gap and no change cycle falls, moved two
cycles later. A change cycle is the first cycle of a channel's new active set
after a take that changes its settings, taken from the channel model's
record of its takes, or the cycle after a COMMIT that changes a bin map, a
pair, ``PAIR_WINDOW``, ``CPD_MASK`` or ``VETO.ACTION``. The testbench logs the
port in ``feed.log`` and every top-level test compares it, entry by entry and
cycle by cycle for ``live``, and checks that the whole feed is 0 in reset.

The testbench also logs each trigger that the ``burst_trigger`` port samples.
The model queues a burst packet for each one that finds ``BURST_EN`` set, with
the time code of its cycle, after the carry, PPS and UTC packets of that
cycle, and the FIFO model drops it like any time packet. Reads of
``BURST_COUNT`` and ``IRQ_STATUS.BURST`` are checked exactly. The
specification gives no delay from a drop to its count, so a read of
``ERROR_COUNTS.TIME_DROPS`` may show a drop of the 16 cycles before it or
not. All other top-level tests keep ``BURST_EN`` clear
and the trigger at 0, and stay bit exact with the model.

Constant-fraction timing
~~~~~~~~~~~~~~~~~~~~~~~~

``hdq_model/cfd.py`` times the events of one channel from its per-sample
arrays (``y``, saturated, filter restarts, valid) and the ``CFD_DELAY``,
``CFD_FRACTION``, ``FAST_SHIFT`` and ``CFD_ARM`` in force at each sample.
It builds ``G`` and ``b``, arms and finds the crossings in array operations,
and then picks each event's crossing from its open, qualification, report
point and window. The channel model calls it after the run, so every event of
every top-level test carries the model's time, fraction and NO_CFD, and the
stream is compared with these bit for bit. The unit testbench of the CFD can
call the same function.

A crossing with a saturated sample in its range is no candidate at all, so
an earlier clean crossing in the window can still time the event, and a
restart after a crossing drops it only when the restart comes at or before
the event's ``q``. The self-tests check the step example (``r = 2F`` at
``n0 = s + D``), height-independent timing on a linear rise, each
no-crossing case, the window and report-point rules, per-sample settings, and
20 random records against a sample-by-sample reading of the same rules.

``cfd_subsample`` and the ``cfd_reference_*`` tests measure the timing on
the stream. ``cfd_events`` pairs each event with the last arrival of its
channel at or before the event's open sample, which it takes from the
model's event with the same time tag (the stream matches the model bit for
bit). It wants an arrival within 40 samples before the open and no arrival
with two events, and, unless the stimulus sets ``rate_arrivals`` (only
``cfd_reference_poisson_tuned`` does), one event a pulse. The tag (``time +
fraction / 16``) minus the arrival of a timed event gives its delay. We pair
by the open and not by the tag because a CFD that an undershoot has armed
can cross before the pulse that opens the event, and the tag then lies after
the previous arrival. An event merges two pulses when another arrival of
its channel lies up to 34 samples (the reference shape's edge) before its
own or between its own and its crossing. Its tag times neither pulse alone,
so the check counts it and leaves it out of the figures and of
``cfd_timing``. ``cfd_timing`` is the requirement's target: every other
event has a sub-sample time (no NO_CFD) and every delay lies within 1/16
sample of the run's mean delay. ``cfd_walk`` holds the mean delays of six
logarithmic height bins within 1/16 sample of each other. The check prints
the worst deviation and the NO_CFD count in four height bands (under 400,
400 to 700, 700 to 2,000, and 2,000 counts and over), the same bands again
without the events flagged piled up when a run has any, the number flagged,
the number of timed events within 1/16 sample of the median delay, and the
walk. Every run below passed all its other checks, the stream bit for bit
with the model among them, so each event time is the one that the
specification's arithmetic gives.

Double-exponential pulses. ``cfd_subsample`` drives the testbench's own
pulse, a double exponential with a 150 ns rise constant and a 600 ns decay,
which no document defines. Heights start at 200 counts, where ``b`` falls to
about 3.7 times the height with the default settings and so arms with margin
over ``CFD_ARM`` = 512, and stop at 15,000 counts, below the 15,383 left above
the pedestal. The table gives the figures of ``cfd_subsample`` (CFD_DELAY 4,
CFD_ARM 512, the reset values) and ``cfd_subsample_tuned`` (CFD_DELAY 3,
CFD_ARM 256, which puts the crossing about seven samples into the pulse,
where the edge is steeper) for seeds 1 to 12 and 62, run on this release
(``make test TEST=cfd_subsample SEED=n`` and likewise for the tuned test).
The worst deviation and rms are taken about the run's mean delay, in
samples.

.. list-table:: Timing of double-exponential pulses against the true arrivals (target 0.0625)
   :header-rows: 1

   * - Seed
     - Worst
     - Rms
     - Walk
     - Worst, tuned
     - Rms, tuned
     - Walk, tuned
   * - 1
     - 0.0593
     - 0.0191
     - 0.0033
     - 0.0490
     - 0.0188
     - 0.0048
   * - 2
     - 0.0551
     - 0.0186
     - 0.0042
     - 0.0647
     - 0.0191
     - 0.0038
   * - 3
     - 0.0617
     - 0.0193
     - 0.0039
     - 0.0534
     - 0.0188
     - 0.0054
   * - 4
     - 0.0662
     - 0.0191
     - 0.0027
     - 0.0534
     - 0.0189
     - 0.0042
   * - 5
     - 0.0594
     - 0.0190
     - 0.0012
     - 0.0492
     - 0.0185
     - 0.0028
   * - 6
     - 0.0579
     - 0.0193
     - 0.0053
     - 0.0561
     - 0.0189
     - 0.0021
   * - 7
     - 0.0674
     - 0.0193
     - 0.0042
     - 0.0564
     - 0.0189
     - 0.0035
   * - 8
     - 0.0586
     - 0.0188
     - 0.0023
     - 0.0528
     - 0.0191
     - 0.0023
   * - 9
     - 0.0633
     - 0.0187
     - 0.0024
     - 0.0528
     - 0.0184
     - 0.0052
   * - 10
     - 0.0658
     - 0.0191
     - 0.0045
     - 0.0646
     - 0.0189
     - 0.0035
   * - 11
     - 0.0610
     - 0.0192
     - 0.0035
     - 0.0496
     - 0.0188
     - 0.0029
   * - 12
     - 0.0623
     - 0.0194
     - 0.0046
     - 0.0565
     - 0.0194
     - 0.0019
   * - 62
     - 0.0575
     - 0.0194
     - 0.0021
     - 0.0520
     - 0.0189
     - 0.0021

Neither setting meets 1/16 sample on every seed. The reset values miss on
seeds 4, 7, 9 and 10 (up to 0.0674) and the tuned values on seeds 2 and 10
(up to 0.0647). In each of these runs a single event exceeds the target, on
a pulse of 204 to 274 counts, where rounding to integer codes moves the
crossing. From 2,000 counts the worst deviation is within 0.038 sample in
every run. The walk stays within 0.0054 sample on every run.

Pulses of the reference document's shape. The reference document ("The SiPM
Array Data Acquisition Algorithm Applied to the GECAM Satellite Payload",
section 3.1) gives a rise of about 300 ns, about 2 us over threshold and an
undershoot that ends near 4 us. ``cfd_reference_shape`` drives a straight
34-sample edge to the peak, a 600 ns decay and an undershoot lobe of 6 % of
the height that brings the waveform back to zero at 445 samples
(``LinearEdgeShape`` in ``hdq_model/adc.py``). Each channel gets 20
noiseless pulses, 1,200 samples apart, with arrivals uniform over a sample
and heights log-uniform from 200 to 15,000 counts over its own pedestal,
drawn from 1,000 to 1,500 counts. A channel's highest pulse stays two codes
under full scale, so no pulse saturates. CFD_FRACTION is 4 and CFD_WINDOW 16,
and everything else is at reset. ``cfd_reference_shape`` keeps CFD_DELAY 4
and CFD_ARM 512, and ``cfd_reference_shape_tuned`` takes CFD_DELAY 3 and
CFD_ARM 256.

On the straight edge ``b`` falls only to about 1.41 times the height with
CFD_DELAY 4 (0.94 with CFD_DELAY 3), against about 3.7 on the double
exponential, and crosses zero about a third as steeply (0.47 times the
height a sample against about 1.5), by the shapes' own arithmetic. Pulses
under about 360 counts therefore never arm at CFD_ARM 512 (about 270 at
CFD_DELAY 3 and CFD_ARM 256), and the ADC's rounding moves the interpolated
crossing of a pulse of a few hundred counts by about a tenth of a sample
(0.1210 at 410 counts in seed 11 of ``cfd_reference_spaced``, 1,023 samples
after the pulse before, with ``y`` at 0).

.. list-table:: Timing of pulses of the reference document's shape (target 0.0625, 320 pulses a run)
   :header-rows: 1

   * - Settings
     - Seed
     - Under 400
     - 400 to 700
     - 700 to 2,000
     - 2,000 and over
     - NO_CFD
     - Walk
   * - CFD_DELAY 4, CFD_ARM 512
     - 1
     - 0.0784
     - 0.0934
     - 0.0661
     - 0.0316
     - 41 (12.8 %)
     - 0.0091
   * - CFD_DELAY 4, CFD_ARM 512
     - 2
     - 0.0822
     - 0.0861
     - 0.0548
     - 0.0353
     - 41 (12.8 %)
     - 0.0084
   * - CFD_DELAY 4, CFD_ARM 512
     - 3
     - 0.0720
     - 0.0452
     - 0.0407
     - 0.0374
     - 50 (15.6 %)
     - 0.0113
   * - CFD_DELAY 4, CFD_ARM 512
     - 4
     - 0.0722
     - 0.0646
     - 0.0411
     - 0.0333
     - 44 (13.8 %)
     - 0.0053
   * - CFD_DELAY 3, CFD_ARM 256
     - 1
     - 0.1001
     - 0.0561
     - 0.0483
     - 0.0366
     - 16 (5.0 %)
     - 0.0118
   * - CFD_DELAY 3, CFD_ARM 256
     - 2
     - 0.0811
     - 0.0673
     - 0.0577
     - 0.0361
     - 17 (5.3 %)
     - 0.0085
   * - CFD_DELAY 3, CFD_ARM 256
     - 3
     - 0.0787
     - 0.0502
     - 0.0502
     - 0.0385
     - 22 (6.9 %)
     - 0.0088
   * - CFD_DELAY 3, CFD_ARM 256
     - 4
     - 0.0919
     - 0.0645
     - 0.0411
     - 0.0333
     - 19 (5.9 %)
     - 0.0092

The band columns give the worst deviation of a timed event from the run's
mean delay, in samples. At the reset values every NO_CFD event is under 355
counts, and 7 to 9 events a run are timed under 400 counts. With CFD_DELAY 3
and CFD_ARM 256 every NO_CFD event is under 265 counts. Two events of the
eight runs are timed below the level at which their own edge arms the CFD
(308 counts at the reset values, 200 counts tuned). In these noiseless runs
the recovery from an earlier pulse's undershoot can bring ``b`` below
``-CFD_ARM``, and ``b`` then stays at 0 until the next pulse, which keeps the
CFD armed. With noise on the baseline ``b`` would rise above 0 between
pulses and disarm the CFD, so such a pulse would be NO_CFD.
The same seed draws the same pulses at both settings, so the rows of a seed
compare the settings on the same pulses. The tuned settings leave fewer than
half as many events without a sub-sample time. Over the four seeds their
worst deviation is lower at 400 to 700 counts (0.067 against 0.093) and at
700 to 2,000 counts (0.058 against 0.066), though not on every seed, and
they meet 1/16 sample from 700 counts up on all four seeds. From 2,000 counts
the two settings are alike (0.039 and 0.037). The price is the worst
deviation overall, up to 0.100 sample, which falls on the pulses of 265 to
400 counts that the reset values leave untimed. The README therefore
recommends CFD_DELAY 3 and CFD_ARM 256 for pulses of this shape.
Neither setting meets the target for every event, and all eight runs fail
``cfd_timing`` alone.

Pulses 1,200 samples apart leave every pulse on a settled baseline, which
the rate of 200 kcps a channel does not. ``cfd_reference_spaced`` and
``cfd_reference_spaced_tuned`` draw the same heights and pedestals as
``cfd_reference_shape`` from the same seed, and place the i-th pulse of
every channel at 1,200 i + U(0, 600) samples, so consecutive pulses are 600
to 1,800 samples apart and each comes after the undershoot before it has
ended. ``cfd_reference_poisson_tuned`` draws 100 Poisson arrivals a channel
at 200 kcps with heights from the same range, at the recommended settings,
so pulses land on the tail or undershoot of the one before and some merge.
The tables give seeds 1 to 16 of the spaced tests and 1 to 4 of the Poisson
test (``make test TEST=cfd_reference_spaced SEED=n`` and likewise).

.. list-table:: Timing of reference-shape pulses 600 to 1,800 samples apart (target 0.0625, 320 pulses a run)
   :header-rows: 1

   * - Settings
     - Seed
     - Under 400
     - 400 to 700
     - 700 to 2,000
     - 2,000 and over
     - NO_CFD
     - Walk
   * - CFD_DELAY 4, CFD_ARM 512
     - 1
     - 0.0530
     - 0.1038
     - 0.0452
     - 0.0374
     - 41 (12.8 %)
     - 0.0077
   * - CFD_DELAY 4, CFD_ARM 512
     - 2
     - 0.0464
     - 0.1177
     - 0.0473
     - 0.0317
     - 42 (13.1 %)
     - 0.0076
   * - CFD_DELAY 4, CFD_ARM 512
     - 3
     - 0.0504
     - 0.0589
     - 0.0465
     - 0.0355
     - 50 (15.6 %)
     - 0.0083
   * - CFD_DELAY 4, CFD_ARM 512
     - 4
     - 0.0710
     - 0.0658
     - 0.0475
     - 0.0345
     - 44 (13.8 %)
     - 0.0049
   * - CFD_DELAY 4, CFD_ARM 512
     - 5
     - 0.0609
     - 0.2250
     - 0.1039
     - 0.0367
     - 37 (11.6 %)
     - 0.0144
   * - CFD_DELAY 4, CFD_ARM 512
     - 6
     - 0.0437
     - 0.0617
     - 0.0515
     - 0.0359
     - 41 (12.8 %)
     - 0.0143
   * - CFD_DELAY 4, CFD_ARM 512
     - 7
     - 0.0723
     - 0.1388
     - 0.0684
     - 0.0331
     - 47 (14.7 %)
     - 0.0086
   * - CFD_DELAY 4, CFD_ARM 512
     - 8
     - 0.0774
     - 0.2063
     - 0.0476
     - 0.0358
     - 59 (18.4 %)
     - 0.0085
   * - CFD_DELAY 4, CFD_ARM 512
     - 9
     - 0.0801
     - 0.0840
     - 0.0450
     - 0.0371
     - 44 (13.8 %)
     - 0.0114
   * - CFD_DELAY 4, CFD_ARM 512
     - 10
     - 0.0719
     - 0.0609
     - 0.0492
     - 0.0328
     - 49 (15.3 %)
     - 0.0062
   * - CFD_DELAY 4, CFD_ARM 512
     - 11
     - 0.0548
     - 0.1210
     - 0.0509
     - 0.0353
     - 44 (13.8 %)
     - 0.0043
   * - CFD_DELAY 4, CFD_ARM 512
     - 12
     - 0.0394
     - 0.0856
     - 0.0785
     - 0.0355
     - 47 (14.7 %)
     - 0.0079
   * - CFD_DELAY 4, CFD_ARM 512
     - 13
     - 0.0637
     - 0.0754
     - 0.0457
     - 0.0418
     - 41 (12.8 %)
     - 0.0068
   * - CFD_DELAY 4, CFD_ARM 512
     - 14
     - 0.0474
     - 0.0553
     - 0.0435
     - 0.0318
     - 32 (10.0 %)
     - 0.0107
   * - CFD_DELAY 4, CFD_ARM 512
     - 15
     - 0.0257
     - 0.0687
     - 0.0485
     - 0.0336
     - 52 (16.2 %)
     - 0.0016
   * - CFD_DELAY 4, CFD_ARM 512
     - 16
     - 0.0454
     - 0.0493
     - 0.0571
     - 0.0337
     - 44 (13.8 %)
     - 0.0047
   * - CFD_DELAY 3, CFD_ARM 256
     - 1
     - 0.1052
     - 0.0973
     - 0.0472
     - 0.0394
     - 16 (5.0 %)
     - 0.0111
   * - CFD_DELAY 3, CFD_ARM 256
     - 2
     - 0.1351
     - 0.1188
     - 0.0453
     - 0.0336
     - 17 (5.3 %)
     - 0.0175
   * - CFD_DELAY 3, CFD_ARM 256
     - 3
     - 0.3862
     - 0.0776
     - 0.0435
     - 0.0346
     - 22 (6.9 %)
     - 0.0151
   * - CFD_DELAY 3, CFD_ARM 256
     - 4
     - 0.4539
     - 0.0657
     - 0.0515
     - 0.0344
     - 19 (5.9 %)
     - 0.0100
   * - CFD_DELAY 3, CFD_ARM 256
     - 5
     - 0.1002
     - 0.2240
     - 0.0483
     - 0.0377
     - 19 (5.9 %)
     - 0.0118
   * - CFD_DELAY 3, CFD_ARM 256
     - 6
     - 0.0937
     - 0.0547
     - 0.0508
     - 0.0391
     - 25 (7.8 %)
     - 0.0086
   * - CFD_DELAY 3, CFD_ARM 256
     - 7
     - 0.0738
     - 0.1402
     - 0.0504
     - 0.0356
     - 23 (7.2 %)
     - 0.0074
   * - CFD_DELAY 3, CFD_ARM 256
     - 8
     - 0.1158
     - 0.2084
     - 0.0416
     - 0.0366
     - 25 (7.8 %)
     - 0.0099
   * - CFD_DELAY 3, CFD_ARM 256
     - 9
     - 0.0673
     - 0.0851
     - 0.0499
     - 0.0360
     - 22 (6.9 %)
     - 0.0115
   * - CFD_DELAY 3, CFD_ARM 256
     - 10
     - 0.0965
     - 0.1145
     - 0.0496
     - 0.0324
     - 22 (6.9 %)
     - 0.0075
   * - CFD_DELAY 3, CFD_ARM 256
     - 11
     - 0.0926
     - 0.0597
     - 0.0519
     - 0.0380
     - 20 (6.2 %)
     - 0.0052
   * - CFD_DELAY 3, CFD_ARM 256
     - 12
     - 0.0895
     - 0.0582
     - 0.0778
     - 0.0348
     - 23 (7.2 %)
     - 0.0056
   * - CFD_DELAY 3, CFD_ARM 256
     - 13
     - 0.0637
     - 0.0574
     - 0.0457
     - 0.0340
     - 15 (4.7 %)
     - 0.0034
   * - CFD_DELAY 3, CFD_ARM 256
     - 14
     - 0.0907
     - 0.0538
     - 0.0516
     - 0.0360
     - 17 (5.3 %)
     - 0.0095
   * - CFD_DELAY 3, CFD_ARM 256
     - 15
     - 0.0941
     - 0.0668
     - 0.0426
     - 0.0355
     - 28 (8.8 %)
     - 0.0064
   * - CFD_DELAY 3, CFD_ARM 256
     - 16
     - 0.0967
     - 0.0498
     - 0.0439
     - 0.0342
     - 18 (5.6 %)
     - 0.0014

At the reset values the worst event of 400 to 700 counts reaches 0.2250
sample and that of 700 to 2,000 counts 0.1039 (seed 5). With CFD_DELAY 3 and
CFD_ARM 256 the worst under 400 counts reaches 0.4539, at 400 to 700 counts
0.2240 and at 700 to 2,000 counts 0.0778 (seed 12). NO_CFD events reach 362
counts at the reset values and 271 tuned. ``y`` and the spacing of these
worst events were read with a copy of the timing check that prints them,
which no make target runs. In the worst event of eight of the 16 tuned runs
``y`` reads 1 to 3 counts off zero before the pulse (below
zero in seven of them), which comes 662 to 735 samples after the one before.
In the other eight (0.0637 to 0.0967 sample) ``y`` reads 0 and the pulse
comes 1,085 to 1,537 samples after the one before, on a settled baseline,
where rounding moves it. An
offset of ``c`` counts moves ``b`` by ``16c`` with CFD_FRACTION 4 and
FAST_SHIFT 2, and on the straight edge ``b`` rises by ``16A/34`` a sample
for a pulse of height ``A``, so the tag moves by ``34|c|/A`` samples. In
seed 4 the baseline rose by 2.5 counts when the block
that held the first samples of a 281-count pulse's edge, before its rise run
gated the baseline, was accepted. That block was still among the eight
averaged 735 samples later, and ``y`` read -3 under a 220-count pulse, which
gives 0.46 sample against the 0.4539 seen.

.. list-table:: Timing of reference-shape pulses in Poisson arrivals at 200 kcps, CFD_DELAY 3 and CFD_ARM 256 (target 0.0625, 1,600 pulses a run)
   :header-rows: 1

   * - Seed
     - Under 400
     - 400 to 700
     - 700 to 2,000
     - 2,000 and over
     - NO_CFD
     - Within 1/16 of the median
     - Walk
     - Events, merged
   * - 1
     - 18.18
     - 13.62
     - 7.90
     - 1.70
     - 54 of 837 (6.5 %)
     - 624 of 783
     - 1.23
     - 851, 14
   * - 2
     - 27.73
     - 24.45
     - 19.01
     - 1.68
     - 53 of 837 (6.3 %)
     - 636 of 784
     - 1.28
     - 846, 9
   * - 3
     - 22.64
     - 22.46
     - 20.13
     - 4.87
     - 58 of 800 (7.2 %)
     - 600 of 742
     - 0.92
     - 821, 21
   * - 4
     - 24.55
     - 20.31
     - 7.98
     - 4.01
     - 54 of 817 (6.6 %)
     - 609 of 763
     - 0.70
     - 827, 10

The band columns give the worst deviation from the run's mean delay, in
samples, of the events that do not merge two pulses. The events column
counts every event of the run, of 1,600 pulses, and the merged events that
the figures leave out. No event of the four runs is flagged piled up, so
the figures of the events not flagged are the same. A pulse of this shape
of 200 counts or more keeps ``f`` above THR_LO for over 120 samples, longer
than the pile-up window of 88 samples before the open and 48 after it, so no
other rising crossing falls inside the window. About 80 % of the timed
events lie within 1/16 sample of the median delay, and the check counts
the others by the samples since the arrival before them. Under 450 samples,
on that pulse's tail or undershoot, 85 to 107 of 102 to 123 timed events a
run are off by more. At 450 to 1,000 samples, where the baseline that it
left can still be a few counts off, 51 to 60 of 382 to 417 are, and from
1,000 samples 0 to 3 of 244 to 265. In the worst event of seed 2, ``y``
reads -377 under a 331-count pulse 331 samples after an 11,922-count one,
and the tag comes 27.7 samples late. The same events set the walk of 0.70
to 1.28 sample. ``cfd_walk`` is not one of this test's checks, because a
known-issue row names one check and ``cfd_timing`` fails on the same events,
so the walk is printed and given in the README.

The 24 failing timing runs of the CI list (the 14 of the double-exponential
and far-spaced tests, seeds 1 to 4 of the spaced tests and 1 and 2 of the
Poisson test), and seeds 5 to 16 of the spaced tests and 3 and 4 of the
Poisson test, are in the known issues, each against ``cfd_timing``. The
coverage run takes seed 1 of the Poisson test and leaves out the spaced
tests, whose pulses and settings ``cfd_reference_shape`` 1 and
``cfd_reference_shape_tuned`` 1 drive 1,200 samples apart.

Spectrum bank reads in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification places every bank access but the readout's read of a bin,
which it bounds: after the last increment write of the bank and before the
bin's word is presented on the stream, once. The testbench logs every read
of a word that was flipped since its last write, and the model plays each
such word through its increments, clears and logged readout reads. A logged
readout read must fall after the last increment write into the lane's bank
of that integration and before the word is presented, which is the cycle
after the handshake of the word before it. The packet log gives only the
first and last handshake of a packet, so a read that a stall inside the
packet leaves on either side is reported as undecided rather than passed.
A second readout read of the word in one readout is a mismatch, and so is a
flip still unwritten when the readout may first read the word that no logged
read finds. The model's self-tests cover each of these edges.

Pairing in the model
~~~~~~~~~~~~~~~~~~~~

``hdq_model/pairing.py`` sits between the veto verdicts and admission. It
takes every event of the epoch in order of its qualification sample, an
event still open at a reset included, and matches it with the other
channel's last event when that one is not matched yet and qualified at most
PAIR_WINDOW samples earlier, under the PAIR and PAIR_WINDOW in force in port
cycle ``M(q) + 22``. An event whose report point lies before ``q`` (only
after a forced apply) is not matched. The first report is the
one with the lower report point, then the lower slot, and the high gain in
a tie. The low gain is kept when the high-gain event has a saturated sample
from its open to that report point, leaving out the samples after its close
when its fall run has qualified by then. The kept report gets PAIRED and
GAIN_LOW and keeps its own verdict. The absorbed report is dropped before
admission and counted in MERGED at ``M(R) + s + 31``.

Every read of MERGED and VETOED is checked against those stage cycles, with
the group latch of the last FLUX read of the same channel, and the
engineering packet's MERGED words against the window of its grant. The
model also predicts PSLVERR for every write to PAIR and PAIR_WINDOW, takes
only the writes it accepts into the shadow set, and reports a write whose
PSLVERR differs.

Invariants in the testbench
---------------------------

These checks run on all packets and group reads of the top-level tests:

* Per channel, FLUX - LOST - RESIDENT = SENT on each group read and in each
  engineering packet, which is accepted = sent + dropped + resident.
* SENT of a group read lies between the event packets on the stream at the
  FLUX read's setup edge and at its completion edge, and SENT in an
  engineering packet equals the event packets before it.
* Event times, with their fractions, never decrease within a channel. Each
  event is placed by the last carry packet, and a LOAD carry starts a new
  scale. The check after the run repeats this on the 28-bit time and
  fraction modulo their wrap, between TIME_SET loads.
* Every class meets its Table 1 rule under the settings before or after the
  last commit.
* An event with NO_CFD has fraction 0. PAIRED and GAIN_LOW appear only with a
  pair enabled, and VETO only on a channel outside a non-empty CPD mask.
* Each header carries ``instance_id`` and a known type, every packet has the
  length of its type, and engineering sequence numbers count up from 0.
* The sink checks the stream rules. TVALID holds until the handshake, TDATA
  and TLAST stay while stalled, TVALID is low in reset, no bit is unknown,
  and no packet runs over 1,024 words.
* A watchdog fails a test with no handshake for its stall limit or past its
  cycle budget.

Burst trigger block
-------------------

The burst trigger block has a model and a testbench of its own. Both were
written from the part "Burst trigger block" of the specification and from the
ports and register map of ``hdq_burst``, without reading the bodies of its
modules.

Model
~~~~~

``dv/model/hdq_model/burst.py`` predicts what the block shows for a given
feed, APB history and reset history: every trigger pulse with its cycle and
fields, the level of ``irq`` in every cycle, and the value and PSLVERR of
every transfer. It works bin by bin. The counts of a bin are taken with NumPy
from the feed entries between two boundary cycles, under the settings active
in the bin, and one engine pass per boundary follows the steps of the
specification in order: restart, history and average, latch, windows and
tests. Around the engine the model keeps the registers cycle by cycle: the
shadow, pending and active sets, ``ENABLE``, the result cycle
``B(n + 1) + 1,024`` of each pass, the counters, the record and the
interrupt. Within one cycle a write that completed in the cycle before acts
first, then a boundary, then the results of a pass, and a read sees all of
them when that cycle is the first of its access phase. So a COMMIT in the
cycle before a boundary replaces the pending set before the boundary could
take it, and an interrupt event in the cycle of its clearing write leaves
the bit set.

The model's own tests (``python3 -m pytest tests/test_burst.py`` in
``dv/model``) are small worked cases. The windows of all ten levels equal a
brute-force sum of their bins over 1,500 random bins. The starting mean of
1, 2, 3 and 4 is 2.5 in 16.16, and a bin of 0 then a bin of 1 take it to 1.875
and 1.65625. The running average's arithmetic shift matches floor division on
2,000 random cases, so an average of 5 units of 2^-16 with a count of 0 and
TAU 1 goes to 2, not 3. The test passes exactly on its
K2 edge (E = 12 on B = 16 with K2 = 9.0) and its MIN_EXCESS edge and fails
one count short of each. Other cases cover the background's rounding, band
edges out of order, coincidence and the firing order, hold-off, freeze and
retrigger, a restart deferred by a freeze, an entry in a boundary cycle,
COMMITs two and one cycles before a boundary with and without a set pending,
saturation at 65,535, the register and PSLVERR rules, disables one and two
cycles before a result cycle, a saturated bin whose pass a disable drops, a
reset with a pass in progress, and the feed file's round trip.

Testbench
~~~~~~~~~

``dv/burst/tb.sv`` instantiates ``hdq_burst`` alone and drives the four
feeds from ``feed.bin``, which ``dv/burst/gen.py`` writes with NumPy: Poisson
counts per instance, band and bin, burst light curves as rates over bins,
live gaps, and reports placed on given cycles and lanes. A record of the
file holds the port value of one cycle with a valid entry or a change of
``live``, and the lanes are idle between records. A record may also give a
number of following cycles that keep its value, so that a lane flooded for
65,535 cycles takes one record. Tests are tasks in
``dv/burst/tests/<name>.svh`` that program the block as flight software
would, at cycles that ``params.txt`` gives, so that a COMMIT or a disable can
land on an exact cycle. ``burst_random`` runs the transfers of ``apb.txt``.
The testbench logs every transfer with its setup and completion edges and
every reset in ``inputs.log``, and every trigger pulse and change of ``irq``
in ``outputs.log``. ``dv/burst/check.py`` then runs the model on the feed
and on those logs, compares everything it predicts, and checks that the
model saw the case the test is about (for example that ``burst_long`` first
fires at level 5 or above, and that ``burst_warmup`` would fire if the
average started from the first bin). A run is started like any other test,
``make test TEST=burst_short SEED=1``, and ``dv/burst/random_init`` starts
the block from a random state. A gate-level run
(``make test GATE=1 TOP=hdq_burst TEST=burst_short SEED=1``) puts the
synthesized netlist of ``hdq_burst`` in place of its RTL and starts it from
unknown values, and ``dv/gate/hdq_burst_gate_known.sv`` fails the run if the
trigger's valid bit, ``pready``, ``pslverr`` or ``irq`` is unknown on any edge
after reset is released.

Upsets of the triplicated settings are flips of one bit of one copy in the
RTL's storage (``u_ctrl.u_config``), made half a cycle before an edge and
logged in ``inputs.log`` with that edge. A gate-level run of such a test
stops with an error, since the netlist keeps no such hierarchy. The model
does not place the corrections itself, because the specification bounds
their cycle without fixing it (see below). While ``IRQ_MASK`` holds
CONFIG_UPSET alone, and the test clears the bit after each correction,
``check.py`` takes each rise of ``irq`` as the correction of the upset
before it. It checks that an upset that no load of its word meets within 98
cycles gets exactly one such rise within 98 cycles, that an upset met by a
load gets at most one, and none when an earlier correction of the same word
shows that the next scrub of the word comes after the load (the scrubber
reads each word once every 96 cycles, never before its upset). Upsets made
too close together to tell apart (``burst_config_upset`` ends with 65,640 of
them) are counted at the end of their bound, and the check fails if a read
of CONFIG_CORRECTIONS or IRQ_STATUS, or ``irq``, could depend on where in
the bound they fall. The model then runs with those correction cycles, so
every read of CONFIG_CORRECTIONS and IRQ_STATUS and every change of ``irq``
is compared as before. To see that the flips reach the settings in use, we
ran the test once with a second copy of the same bit flipped for some of the
active upsets, which the vote cannot correct. The block's own assertions
then stopped the run: settings changed outside a boundary cycle for
MIN_EXCESS and RANGES, and a pass still running at a boundary for
BIN_CYCLES.

The specification does not fix the cycle of a correction. It names the
shadow, pending and active sets in turn and 32 word places for each, but not
where the scrubber starts after reset, and gives the count only as within 98
cycles of the upset, not the cycles from the scrub to the count. So neither
the cycle of a count nor whether an upset is counted when a write, a COMMIT
or the boundary that makes a set active loads its word within those 98
cycles can be predicted from it. Nor does it give the edge at which a COMMIT
loads the pending set, relative to the cycle in which the write completes,
so ``check.py`` treats a load up to two cycles before an upset as meeting
it. It says nothing of bits not in use, which the tests never flip. In
``burst_config_upset`` seed 1 the counts came 2 to 97 cycles after their
upsets.

The testbench checks these without the model: one wait state on every
transfer, no unknown PSLVERR or read data, ``burst_trigger`` low, ``pready``
low and ``irq`` low while the block's reset is asserted, no unknown
``burst_trigger.valid`` or ``irq`` after it, a pulse never longer than one
cycle, trigger numbers counting up from 0 after each reset, ``TRIGGERS``
equal to the pulses seen up to the read, ``REC_INFO`` equal to the fields of
the last pulse, ``irq`` equal to ``IRQ_STATUS & IRQ_MASK`` in the sampled
cycle, and each test's own point in the table below.

To see that the comparison can fail, we changed one rule of the model at a
time and checked logged runs against it: the result one cycle late, the
average rounded toward zero, either compare of the test made strict, and B
rounded up. Each change fails ``burst_quiet`` or ``burst_bin_boundary``, and
several fail other tests too. The average's rounding shows only in a long
window at a large TAU, which is why ``burst_quiet`` ends with a level-9
probe.

.. list-table:: Burst trigger tests (simulation CPU time of one run, user seconds, on the final RTL)
   :header-rows: 1
   :widths: 22 44 26 8

   * - Test
     - Stimulus and procedure
     - Own checks
     - CPU (s)
   * - ``burst_quiet``
     - reset settings with 4,096-cycle bins, Poisson background on every
       instance and band with 5 % vetoed entries, 3,010 bins; then a probe
       that passes every level-9 test on all bands
     - no pulse in 3,010 bins, all instances READY, a level-9 pulse at bin
       3,071
     - 37
   * - ``burst_short``
     - a 2-bin spike on instances 1 and 2 at bin 80
     - one pulse, at level 0, in the result cycle of bin 80, instances
       ``0110``, STATUS frozen and in hold-off
     - 7
   * - ``burst_long``
     - bands 1 to 3 of every instance rise by 7 % over 40 bins and stay,
       TAU 7, LATCH 7
     - the first pulse after the rise, at level 5 or above
     - 13
   * - ``burst_latch_rule``
     - a COMMIT with LATCH 4 under level 5 (and K2 and MIN_EXCESS that would
       stop every trigger), a burst, then a valid COMMIT and a refused one
       before the same boundary, then LATCH equal to the top level
     - PSLVERR on both refused COMMITs and none on the accepted ones, no
       COMMIT_PENDING after the first, the valid set still pending after the
       second, a pulse on each burst
     - 9
   * - ``burst_coincidence``
     - bursts on one instance with MIN_DETECTORS 2 and 1, on two with 2, on
       three with 4 and on four with 4
     - a pulse with the right instances exactly where enough instances pass
     - 10
   * - ``burst_warmup``
     - an empty first bin after enable, and after a live gap of two
       instances, TAU 6
     - no pulse, all instances READY at the end
     - 13
   * - ``burst_retrigger``
     - a burst on three instances three hold-offs long, HOLDOFF 6, TAU 4
     - FROZEN after the first pulse and not after a retrigger, HOLDOFF after
       both
     - 8
   * - ``burst_restart_in_holdoff``
     - live gaps of instances 3 and 0 inside the freeze after a trigger
     - LIVE low in the gap, RESTART_PENDING through the freeze, WARMING
       after the first pass out of it
     - 7
   * - ``burst_bin_boundary``
     - reports on all 16 lanes two cycles either side of five boundaries,
       with band masks committed two cycles and one cycle before a boundary
       and 5,000-cycle bins committed before another; every bin fires with
       K2 0; then counts on the K2 and MIN_EXCESS edges
     - REC_S of each instance equal to the count that ``gen.py`` makes of
       the placed reports, the instances that pass on the edges
     - 4
   * - ``burst_saturated_bin``
     - 70,000-cycle bins: four flooded bands, counts ending at 65,535 and at
       65,534, and one more flooded band later
     - SATURATED_BINS 5 then 6, ``irq`` on the SATURATED mask, the record
       of a 65,534 and of four saturated counts, ID and VERSION
     - 6
   * - ``burst_commit``
     - commits of thresholds, of the same history values, of TAU and of
       BIN_CYCLES, two commits before one boundary, a COMMIT in the cycle
       before a boundary, a set pending at a disable, an interrupt clear and
       disables next to result cycles
     - READY or WARMING after each, COMMIT_PENDING, STATUS after the
       disable, the pulse kept or dropped, the number after a dropped one
     - 14
   * - ``burst_reset_alone``
     - a reset of the block with a pass in progress, then a write with its
       setup phase and a feed entry in the first cycle after it, and a new
       enable
     - quiet outputs in reset, the first access on time without PSLVERR,
       reset values, the first pulse after it numbered 0
     - 6
   * - ``burst_random``
     - random settings, rates, bursts, live gaps, commits (some refused),
       interrupt writes, reads, a disable, and accesses to read-only, absent
       and unaligned addresses, byte writes range checked on the merged
       value, reserved bits and random ``pprot``, 550 bins, with restarts
       spaced (see below) and a third of the bursts where histories are in
       tests
     - the checks above, at least three pulses
     - 11 to 15
   * - ``burst_level_sweep``
     - TAU 6 and LATCH 9, K2 and MIN_EXCESS 0, HOLDOFF 0, rates doubled at
       bin 900; one level enabled at a time from 9 down to 0, each firing at
       its next step, then ranges 1 to 3 at level 0, with MIN_DETECTORS 2, 3
       (three instances enabled) and 4 among them; then a disable in the
       middle of a pass
     - a pulse of the phase's level and range in each phase's result cycle,
       STATUS 0 after the disable and no pulse after it
     - 17
   * - ``burst_config_upset``
     - single-bit upsets, one at a time, of every word of the shadow,
       pending and active sets (all three copies of BIN_CYCLES, BANDS,
       TESTS, RANGES, MIN_EXCESS and K2(0)), then of the active words that
       decide the passes of two bursts and of BIN_CYCLES 40 cycles before a
       boundary; a shadow word upset just before a COMMIT copies it, pending
       and active words upset just after a COMMIT and after the boundary
       that loads them, and just before them; a TAU commit; then every word
       of every set upset once every 100 cycles, 65,640 upsets
     - a correction within 98 cycles of each upset that no load meets,
       none where an earlier correction shows that the COMMIT or the
       boundary loads the word first, the voted value read back from an
       upset shadow word, CONFIG_CORRECTIONS at 65,535 and CONFIG_UPSET set
       at the end
     - 7
   * - ``burst_saturated_count``
     - TAU 0, K2 and MIN_EXCESS 0, HOLDOFF 0, 270 bins of 4,096 cycles with a
       rising count that fires every bin; then 17 bins of 65,540 cycles with
       all 16 lanes valid for 65,535 cycles (one lane a cycle short in one
       bin); then bins of 400,000 cycles
     - at least 257 pulses, so that the number wraps, SATURATED_BINS 239,
       255 and 271 after 15, 16 and 17 flooded bins, SATURATED set again
       after a clear, a pulse in a 400,000-cycle bin
     - 19
   * - ``burst_longest_bin``
     - one bin of 8,388,608 cycles, the top of BIN_CYCLES, in which one
       band of instance 1 ends at exactly 65,535 with its last report in
       the bin's last cycle
     - SATURATED_BINS 0 before the boundary and 1 after it, ``irq`` low in
       the cycle before the result cycle and high after it
     - 18
   * - ``burst_disable_saturated``
     - 20,000-cycle bins and seven enables, each with two counts flooded
       past 65,535 in bin 2 and a pass that fires, and a disable that acts 0,
       1, 500, 1,021, 1,022, 1,023 or 1,024 cycles after the boundary that
       ends bin 2
     - SATURATED_BINS, SATURATED and the pulse only for the disable in the
       result cycle (1,024), no pass at all for the one in the boundary cycle
     - 5
   * - ``burst_retrigger_distance``
     - TAU 1, 2 and 3 with HOLDOFF 2^TAU - 1, LATCH 0 and spikes on two
       instances that fire exactly 2^TAU and 2^TAU + 1 bins after the
       trigger before, after a trigger that froze and after one that did not
     - a pulse at every spike, FROZEN after the 2^TAU + 1 ones and not after
       the 2^TAU ones, HOLDOFF clear in the bin before each spike
     - 5

The CPU times were measured with ``/usr/bin/time`` on the simulation step of
each test, run from its folder with a warm build cache, on a shared 8-core
machine. The rows of ``burst_config_upset``, ``burst_saturated_count`` and
``burst_longest_bin`` come instead from the simulation step in
``result.json`` of ``make test TEST=name SEED=1``, and those of
``burst_random``, ``burst_disable_saturated`` and
``burst_retrigger_distance`` also from ``result.json``. The whole runs of
the first three, with ``gen.py`` and ``check.py``, took 10.5, 20.7 and
19.7 s. ``gen.py`` and ``check.py`` take about 1 to 2 s each. ``burst_quiet`` needs 3,000 bins of at
least 4,096 cycles, about 12.6 million cycles, and takes 37 s, over the 20 s
that each test aims at. ``burst_level_sweep`` runs 1,290 bins, because level
9 is tested only once two latches of 512 bins have been taken.

An instance of ``burst_random`` enters tests only once its history has the
starting mean and two latches, which takes up to 272 bins at LATCH 7 (the top
level enabled is 1 to 6, and LATCH is that level or one above). So ``gen.py``
spaces the restarts of the histories (a commit that changes TAU or BIN_CYCLES,
the disable and enable, and a live gap) by the warm-up of TAU 4, two latches,
and then one more latch period or 24 bins of tests, whichever is longer. At
LATCH 7 that is 404 bins, so the disable comes at 85 % of the run, and after
it, since no history could be ready again before the end, restarts may come at
any time. A third of the bursts are drawn in the stretches where histories are
in tests, each at least as long as the window of the lowest level enabled. Run
on the planned transfers of seeds 1 to 400, the model predicts 4 to 39 pulses
a run, against the goal of three. Seeds 1 to 40 and 48, 53, 55, 56, 60, 63,
65, 67, 69, 74, 77, 78 and 79 pass (``make test TEST=burst_random SEED=n``),
24 of them with a top level of 5 or 6, with 7 to 34 pulses and 6 to 14 s of
simulation CPU time. Each seed runs as many cycles as before. The spacing
costs restarts. A run now has 1 to 8 history restarts at low LATCH, where it
had 6 to 17, 0 to 4 live gaps where it always had 4, and at LATCH 7 no
history commit before the disable. Restarts are still tested directly by
``burst_commit``, ``burst_restart_in_holdoff`` and ``burst_reset_alone``.

What these tests leave out: TRIGGERS and SATURATED_BINS are 32-bit counters
that only reset clears, so their top values need 2^32 triggers or saturated
counts, at least 1.7 x 10^13 cycles (a trigger needs a bin of 4,096 cycles,
and 16 saturated counts a bin of 65,535). The bin number wraps only after
2^32 bins, as long again. Neither can be reached in simulation, and no
register lets software preset them. CONFIG_CORRECTIONS reaches its top
value, the trigger number wraps and one bin runs the top BIN_CYCLES. No
upset of two copies of one bit, which the vote cannot correct, and no upset
of the scrubber's own state are made. No reset falls inside an APB
transfer.

Four-instance testbench
-----------------------

``dv/quad/tb.sv`` connects four ``hdq_top`` (``instance_id`` 0 to 3) and one
``hdq_burst`` as the ASIC does. The four ``burst_feed`` ports drive the
block's feeds and the block's ``burst_trigger`` goes to all four instances.
One PPS and UTC source (the top level's ``hdq_tb_time``) drives
``pps_async``, ``utc_valid`` and ``utc_word`` of all four, as on the ASIC, and
every edge and strobe goes into each instance's input log, so the model of
an instance in reset drops it as the design must. Every instance has its own
ADC model replaying its own waveforms, its own stream sink with random
backpressure (ready in 70 % of cycles) and its own APB port, and the block has
a fifth. ``dv/quad/gen.py`` draws the waveforms with the top level's
generator, a seed and lane skews of their own for each instance, 100 kcps on
every channel, and adds the burst as two pulses a channel in each burst bin.
Bins are 4,096 cycles, so a test of ten bins runs in about 45,000 cycles.
Every instance logs into a folder of its own (``inst0`` to ``inst3``) in the
format of a top-level run, so the instance model runs on it unchanged, and the
block's APB accesses, resets and trigger pulses go to ``block/inputs.log``.

The lane skews make the four instances lock on different cycles, so their
sample periods start at different phases of the trigger cycle. To put a
PTime wrap at a planned sample period, the testbench first finds each
instance's period grid from ``TIME_NOW_LO`` reads at all four phases, then
writes a TIME_SET that completes at a planned edge with the load value that
wraps there. In ``quad_burst`` the trigger falls at the result of bin 4
(cycle 25,909), where instances 1 and 2 start a sample period, instance 0 is
one cycle into its period and instance 3 two cycles.

``dv/quad/check.py`` compares each instance's stream and feed with the
instance model, which takes the triggers at the cycles its port sampled
them. The time packets are part of the stream, so carry, PPS, UTC and burst
packets must come in the model's order, which is the specified one (carry,
PPS, UTC, burst within a cycle). The end of each run reads ``BURST_COUNT``,
``ERROR_COUNTS`` and ``PPS_PERIOD`` of every instance, and the first two are
checked by the model. ``PPS_PERIOD`` is checked against the last two edges
since the instance's last reset, and is only printed after fewer than two,
because the specification gives no value for that case. The check also
confirms that all four ports saw the block's pulses, and runs the block model
(``hdq_model/burst.py``) on the logged feeds and the block's APB log, which
must give every trigger pulse, every block read and every PSLVERR. On top of
that each test checks that the run reached its case.

.. list-table:: Four-instance tests
   :header-rows: 1
   :widths: 22 34 26 18

   * - Test
     - Procedure
     - Checks
     - Covers
   * - ``quad_burst``
     - TAU 1, LATCH 1, levels 0 and 1, K2 9.0, MIN_EXCESS 10,
       MIN_DETECTORS 2, a burst on two instances from bin 4 on. Seed 1: the
       burst on instances 1 and 2, and a PPS edge, a UTC strobe and the PTime
       wrap in the trigger cycle. Seed 2: the burst on instances 0 and 3, UTC
       strobes one cycle before and one after the trigger, the PPS edge with
       the second strobe and the wrap one sample period after the trigger's
     - one trigger at the result of bin 4 naming the burst instances, a burst
       packet on all four streams, PPS, UTC and wrap carry packets queued
       within 4 cycles of every burst packet (seed 1: all four in one cycle in
       instances 1 and 2), the streams, feeds and the record against the
       models
     - burst packet on every link, coincidence, burst packet among the other
       time packets of its cycle (seed 1) and of the cycles around it (seed 2)
   * - ``quad_commit_thresholds``
     - TAU 0, LATCH 0, level 0, NORMAL_DEADTIME 100 and 300 kcps of pulses
       under the threshold on every channel, CH_THR lowered from 40/64 to
       20/35 on all instances early in bin 2
     - live low on every instance after the commit, counts at least 1.5
       times higher, every instance WARMING after the pass of bin 3, no
       trigger up to bin 5, and the block model firing on the same feeds with
       the live gaps taken out
     - review: thresholds committed inside an instance
   * - ``quad_instance_reset``
     - a burst on instances 0 and 1 from bin 4 on, HOLDOFF 1, instance 2
       reset in the middle of bin 4 and released after the trigger, a PPS
       edge and a UTC strobe in the trigger cycle and a second PPS edge in
       bin 6, a read in its first cycle out of reset, acquisition once its
       buffer is rebuilt
     - the trigger while instance 2 is in reset, burst packets on the other
       three streams only, instance 2's feed 0 in reset, its restart pending
       through the freeze (bin 5) and made in the pass of bin 6. No PPS or
       UTC packet of the reset on instance 2 and a count of 0 in its first
       PPS packet after it, while the other three send both edges and count
       the cycles between them
     - review: restart inside a hold-off, reset of one instance alone, PPS
       and UTC during a reset of one instance
   * - ``quad_snap_burst``
     - the burst of ``quad_burst``, with every instance armed in SINGLE mode
       for burst candidates on a tap of its own (instance ``i`` on tap
       ``i``), capturing channels ``i`` and ``15 - i`` with PRE 256 and
       LENGTH 512, and the run extended for the records' packets
     - the checks of ``quad_burst``, then in every instance one record from
       the burst pulse, one burst packet and two waveform packets, whose
       source, NUMBER and reference time are those of the instance's own
       burst packet (without the fraction), and SNAP_CAPTURES 1
     - burst candidates in four instances at once, on every tap

The seed of ``quad_burst`` picks the burst pair from the six pairs in turn and,
by its parity, one of the two time arrangements, so seeds 1 to 6 name every
pair. The CI list runs seeds 1 and 2, and the second adds a trigger naming
instances 0 and 3, a burst packet between UTC packets of the cycles before
and after it, and a wrap carry behind the burst packet.

The CPU times below are the ``cpu`` figures of ``make test`` for each run
(gen.py, simulation and check.py, user plus system time), taken on an
8-core machine while it ran other jobs (a load of about 45), so
they are high rather than low. Repeated runs at that load differ by up to
13 s. The target is 60 s a test. A simulation of the four instances and the
block costs about 1.7 ms of CPU a cycle at that load, and gen.py and check.py
take about 3 s together. The time inputs and the reads at the end of a run
add 14 cycles to each test.

.. list-table:: CPU time of the four-instance tests
   :header-rows: 1

   * - Test
     - Cycles
     - CPU time
   * - ``quad_burst`` seed 1
     - 28,416
     - 51 s
   * - ``quad_burst`` seed 2
     - 27,862
     - 50 s
   * - ``quad_commit_thresholds``
     - 32,054
     - 54 s
   * - ``quad_instance_reset``
     - 35,364
     - 71 s
   * - ``quad_snap_burst``
     - 34,630
     - 41 s (in the six-core CI run)

``quad_instance_reset`` is over the 60 s aim, as it was before the time
inputs were added. The figures of the first four rows were measured on
version 1.2, where all four runs passed in ``make test``. In each of them the
block's triggers and registers match its model, and every instance's stream
and feed match the instance model.

Formal proofs
-------------

The proofs run in SymbiYosys on Yosys with ``read_slang``, on small sizes of
the units where simulation is weakest: the buffer's ownership of each entry,
the round robin's service bound, the time base's carry and packet order, the
classifier's hold-off, the pairing stage's one kept report a match, the
spectra unit's count of every report once, in the bank of its admission
cycle, the snapshot unit's ring staying untouched while a record is read out
and each arming reaching its own fill start, and the burst block's counting,
windows, hold-off and pass bound. Each
``.sby`` file in ``formal/`` proves a harness that drives its unit from free
inputs under a few environment assumptions, with reset in the first cycle only.
``make formal`` runs every task of every file and passes only when each one
ends in PASS. A task fails when its property fails, when the proof is
undecided (an induction step that fails ends in UNKNOWN), when it runs past
its time-out of 15 minutes, when its file states no mode (or no depth, for an
engine that needs one), or when its model holds no assertion (no cover
statement, for a cover task).

.. list-table:: Proof tasks
   :header-rows: 1
   :widths: 15 35 16 16 7 11

   * - Task
     - Checks
     - Size
     - Engine and depth
     - Time
     - Twin
   * - ``evbuf`` ``prove4``, ``prove8``
     - Every channel gets its numbered events back once each, in order, from
       its own list. List counts match the events in flight, free plus listed
       is the whole buffer, and the ownership model of ``hdq_evbuf`` holds (a
       prefetched address is free, an enqueue writes the prefetched address, a
       dequeue frees its own list's head, heads and tails belong to their
       list).
     - 4 and 8 entries, 4 channels
     - smtbmc (bitwuzla), k-induction at depth 1, unbounded
     - 19 s, 146 s
     - ``proof_evbuf``
   * - ``evbuf`` ``cover``
     - a third event of one channel comes back, the buffer fills, a response
       follows a flush
     - 4 entries, 4 channels
     - smtbmc (yices), cover to depth 24
     - 9 s
     - ``proof_evbuf``
   * - ``sched`` ``prove4``, ``prove8``, ``prove16``
     - A channel that keeps requesting is granted before ``CHANNELS`` grants
       go to others. Each pick has a request, and no requesting channel lies
       between the last one served and the pick. The waveform credit counter
       starts a packet of 6 to 517 words only with credits for all of them,
       never counts past its cap, never has a cap below 517 and moves by
       exactly the credit gained less the packet taken, under any budget from
       0 to 4,500, any WAVE_BURST and settings taken in any cycle.
     - 4, 8 and 16 channels, the waveform counter at full size (16 bits)
     - smtbmc (yices), k-induction at depth 12, unbounded
     - 7 s, 8 s, 20 s
     - ``proof_sched``
   * - ``sched`` ``cover4``
     - every channel waits the longest, 3 other grants, then its own, and a
       waveform packet starts on the credit gained in the same cycle
     - 4 channels
     - smtbmc (yices), cover to depth 12
     - 4 s
     - ``proof_sched``
   * - ``timebase`` ``prove``
     - The counter steps once a sample period or loads, every PTime wrap and
       every load queues exactly one carry with the new STime, a carry leaves
       after the packets queued before it and intact, and the drop count of
       every cycle is the packets staged less the free places. Sample
       periods last one to four cycles (a free input can end a period after
       any of them, as at a relock), UTC strobes and burst triggers come in
       any cycles and TIME_SET loads any value.
     - full size (48-bit count, 32-packet FIFO)
     - smtbmc (yices), k-induction at depth 10, unbounded
     - 9 s
     - ``proof_timebase``
   * - ``timebase`` ``utc_any``
     - No packet is lost without being counted, and only the packets beyond
       the free places are dropped, under UTC strobes in any cycles and no
       reads.
     - full size
     - abc bmc3, bounded at depth 44 from reset
     - 117 s
     - ``proof_timebase``
   * - ``timebase`` ``cover``, ``cover_drops``
     - a watched carry leaves behind older packets, a wrap meets a PPS edge,
       two, three and four packets are dropped in one cycle
     - full size
     - smtbmc (yices), cover to depth 16 and 44
     - 6 s, 29 s
     - ``proof_timebase``
   * - ``trigger`` ``prove``, ``forced``
     - No sample within SAT_HOLDOFF of a saturated one is live, the hold-off
       gate is exactly that window, and a saturated event lasts at least
       SAT_HOLDOFF and is reported SATURATED. ``prove`` runs without the
       commit time-out's forced apply. ``forced`` runs with it and checks the
       close and class rules only, since a forced apply ends a hold-off.
     - one lane of 4 channels, RISE_QUAL and FALL_QUAL 1 to 3, SAT_HOLDOFF 1
       to 7, NORMAL_DEADTIME 1 to 31, MAX_DURATION 1 to 63, PEAK_DELAY and
       VETO_WINDOW 0 to 3
     - smtbmc (bitwuzla), k-induction at depth 8, unbounded
     - 36 s, 33 s
     - ``proof_trigger``
   * - ``trigger`` ``cover``
     - a saturated report, a late saturation and a live sample after a
       hold-off
     - as ``prove``, earliest report 2 samples after the qualification
     - smtbmc (yices), cover to depth 40
     - 17 s
     - ``proof_trigger``
   * - ``pair`` ``prove``
     - A report is kept or absorbed, never both. After an absorbed first
       report the partner's report is kept, and after a kept one it is
       absorbed. Two reports of one match in one cycle keep exactly one. An
       undecided match has both events still due, and an absorbed first report
       leaves its kept partner due. An absorbed report never reaches admission
       and counts only in MERGED. Every other report reaches admission or is
       discarded by the veto and counted.
     - 2 pairs over 4 channels (0 and 3 on lane 0, 4 and 7 on lane 1), free
       pair settings in any cycle, PAIR_WINDOW 0 to 15, VETO_WINDOW 0 to 3,
       the 8-cycle report delay
     - abc pdr (property directed reachability), unbounded
     - 136 s
     - ``proof_pair``
   * - ``pair`` ``cover``
     - a tie, a kept low gain, an absorbed first report and a vetoed kept
       report
     - as ``prove``
     - smtbmc (yices), cover to depth 24
     - 45 s
     - ``proof_pair``
   * - ``spectra`` ``prove4``, ``prove8``, ``slots4``
     - Every spectrum packet word equals the harness's own model of the
       specification's integrations (boundaries, deferrals, enable and clear,
       contexts, packet order): each bin against a shadow count of the
       reports admitted in that integration, and the header, start time,
       length, sequence number, EXTENDED, SETTINGS and the last word. Each
       increment belongs to a counted report that has not landed and writes
       the right code, the readout reads a bin only after every increment
       tagged for its bank has landed, a bank that holds an integration or
       its readout is never cleared, no holding register is overwritten, and
       the integrating and overrun status match the model. About 40
       invariants tie the unit's state to the model.
     - one lane, 2 slots and 4 or 8 bins (``slots4``: 4 slots and 4 bins),
       one watched bin of free choice, bank RAMs of any contents, free
       settings in any cycle, SPEC_PERIOD 1 or 2, backpressure, reports at
       least 16 sample periods apart a channel
     - smtbmc (bitwuzla), k-induction at depth 4, unbounded
     - 60 s, 60 s, 76 s
     - ``proof_spectra``
   * - ``spectra`` ``cover4``
     - a report at a swap, the first landed increment, an increment landing
       after its integration closed
     - as ``prove4``
     - smtbmc (yices), cover to depth 75
     - 72 s
     - ``proof_spectra``
   * - ``snap`` ``bmc``
     - From the start of a record's readout until its last packet has ended
       (after an ARM or ABORT, until the packet on the stream has ended), no
       word of the record is written, and the ring is read only in that
       span. A packet that has started never runs dry. The record control's
       checks of ``snap_prescale`` hold as well (11 assertions in all).
     - ring of 32 samples a capture channel (16 words), settings free within
       the COMMIT rules scaled to that ring (LENGTH up to 32, PRE up to 8,
       prescale from 1), open lags of 0 to 2 samples, free commands, tap
       words, burst pulses and backpressure
     - smtbmc (bitwuzla), bounded at depth 60 from reset
     - 127 s (six-core CI run)
     - ``proof_snap``
   * - ``snap`` ``cover``
     - a record of two packets read out under the protection (step 40), and
       an ARM or ABORT that waits for the packet on the stream (step 46)
     - as ``bmc``
     - smtbmc (bitwuzla), cover to depth 60, no traces written
     - 35 s (six-core CI run)
     - ``proof_snap``
   * - ``snap_prescale`` ``prove``
     - No decision counts before the first fill start, and no fill start or
       counting decision reads the armed prescale before the first arming, so
       the reset values of the prescale count and the armed prescale are never
       read. The latest arming reaches its fill start at the first tap start
       after it when it falls in a tap-start cycle and at the second
       otherwise, with the mode it took. The number of opens that the
       prescale counts take, registered a cycle ahead, is that of the
       decision step in every cycle. The readiness of the FORCE and burst
       candidates, registered at the decision's load, equals their compare
       with the fill start in the step that decides them, and a candidate is
       accepted only while the unit is armed.
     - ``hdq_snap_record`` with ``hdq_snap_decide`` at full size, reset in the
       first cycle only, every input free
     - abc pdr, unbounded
     - 7 s
     - the assertions ``a_left_loaded``, ``a_prescale_loaded``,
       ``a_fill_in_time`` (the fill start, not its mode),
       ``a_counted_ahead``, ``a_first_ready`` and ``a_accept_armed`` in
       every simulation
   * - ``burst_count`` ``prove``
     - Every feed report is counted exactly once, in the bin of the cycle in
       which the port samples it: each bin record (counts, saturation flags,
       live gaps, restart flag, bin number) equals a shadow count per instance
       and band built from the specification's band, mask and veto rules, and
       comes ``COUNT_LATENCY`` cycles after its boundary. ``boundary_next``
       marks every boundary of the specification's bins, bin 0 starting in
       the first enabled cycle.
     - full size (16 lanes, 16 counters of 16 bits, 24-bit bin timer),
       BIN_CYCLES anywhere in its register range, free feeds, settings,
       ENABLE and restart pulse
     - smtbmc (bitwuzla), k-induction at depth 4, unbounded
     - 51 s
     - ``proof_burst_count``
   * - ``burst_count`` ``cover``
     - a report in a boundary cycle, the record of a second bin, a record
       with a restart and a live gap
     - as ``prove``, BIN_CYCLES from 3
     - smtbmc (yices), cover to depth 16
     - 9 s
     - ``proof_burst_count``
   * - ``burst_engine`` ``pass``
     - Every pass has ended (no average, window step or test slot issued or
       in flight) within PASS_BOUND cycles of its boundary, the counts of the
       next bin find the sequencer idle, and the result comes
       ``RESULT_LATENCY - 1`` cycles after the boundary with the bin's number.
     - full size (4 instances, 4 bands, 10 levels, 4 ranges), bins of at
       least BIN_CYCLES_MIN cycles, free counts, flags, settings and ENABLE,
       free test verdicts
     - smtbmc (bitwuzla), k-induction at depth 2, unbounded
     - 39 s
     - ``proof_burst_engine``
   * - ``burst_engine`` ``windows``
     - In every test slot of a level ``t`` of 0 to 3 that steps, the window of
       a watched instance and band is the sum of its last ``2^t`` bins (bins
       before the enable count 0), and the half sums of levels 1 to 3 hold the
       windows of their last steps.
     - as ``pass``, one watched stream of free choice
     - smtbmc (bitwuzla), k-induction at depth 2, unbounded
     - 328 s
     - ``proof_burst_engine``
   * - ``burst_engine`` ``holdoff``
     - No trigger comes in the HOLDOFF bins after the last one, with the
       HOLDOFF in force at that trigger, whatever the tests find.
     - as ``pass``
     - smtbmc (bitwuzla), k-induction at depth 2, unbounded
     - 50 s
     - ``proof_burst_engine``

The times of the ``spectra`` rows are from a run of that file alone with two
jobs, those of the ``burst_count`` and ``burst_engine`` rows from a run of
those two files alone with two jobs under a load average of about 30 (the
``windows`` task took 213 s of processor time), those of ``trigger``
``prove`` and ``forced`` and of ``timebase`` ``utc_any`` from the run with
``NPROC=3`` below, and the others from an earlier ``make formal`` with
``NPROC=8`` on a shared machine.

The classifier's two induction tasks run on bitwuzla, which took 23 s and
22 s of processor time where yices took 62 s and 52 s. Bitwuzla stays on the
other induction tasks: yices took longer than bitwuzla on ``evbuf``
``prove8`` and ``spectra`` ``prove4``, and yices and boolector were stopped
unfinished on the ``burst_engine`` ``windows`` induction step after
10 minutes on a loaded machine. The cover tasks stay on yices, which took half the processor
time of bitwuzla on ``pair`` ``cover`` (37 s against 70 s). k-induction on
the pairing stage failed at depth 20, so its proof stays with property
directed reachability.

The invariants of the buffer harness are checked on the state of the same
cycle in the proofs and as concurrent assertions in simulation (the
``HDQ_INVARIANT`` macro of ``formal/hdq_evbuf_formal.sv``). Yosys delays a
clocked assertion by one cycle, so the same invariants written as concurrent
assertions needed two steps of induction, and at 8 entries that proof did not
finish in 20 minutes. With one step it finishes in the time given above. The
harness's sequence numbers have just enough bits for the most events a channel
can have outstanding (4 bits at 8 entries), which keeps the problem small. We
also tried property directed reachability (abc pdr) on the buffer, which had
not converged at 4 entries after two minutes, and 16 entries by induction,
which had not finished after 25 minutes.

The spectra proof leaves out the live-samples word, which depends on the
rates unit's counter timing and is checked by ``spectra_live_boundary``, bit
flips in the banks (``unit_spectra``, ``spectra_ecc`` and
``spectra_ecc_corners``), counts near
saturation (the harness keeps a bin at 3 or below), lanes swapping together
(one lane) and resets after the first cycle (the simulation twin resets in
mid-traffic). UNCORRECTABLE is checked only in the twin, which watches every
bin. Runs from reset (smtbmc, abc bmc3) reached depth 62 to 69 in 10 minutes,
short of the first readout, and abc pdr had not converged after 7 minutes, so
the committed tasks prove the properties by induction with the invariants.

The snapshot proof is bounded. Depth 60 from reset reaches a record's
readout, its packets and an ARM or ABORT during them, as the cover task
shows, but not every state of a longer run. Property directed reachability
(abc pdr) ran 20 minutes on the harness without an answer, so no unbounded
task is committed. The harness reads the unit with ``SYNTHESIS`` and
``FORMAL`` defined, so the unit's concurrent assertions are not part of the
proof, while the immediate assertions that the record control and the
decision stage hold for ``FORMAL`` are. The concurrent ones run, with the
harness properties, in the twin ``proof_snap``, and in every test that holds
the unit. The cover task writes no traces, because a trace of this design
takes the solver minutes to write.

The service bound is proved on ``hdq_sched_poll`` alone, so it counts dequeue
grants. The stream can show up to three more event packets of other channels
that were dequeued ahead, 18 in all at 16 channels, as the specification
states. The scheduler proof also holds one ``hdq_sched_credit``, the counter
of the waveform source, whose packet length varies. The event and spectrum
counters are the same module with a fixed length. The priority between the
sources, and a started packet running at one word a cycle, are checked by the
assertions of ``hdq_sched`` and the stream monitor of ``unit_sched``, not by
a proof. A waveform packet of 517 words needs 517 credits first, far past the
cover depth, so the twin covers that case and a packet started over a
lowered cap. The pairing proof draws unforced reports at least 16 samples after
their open, as the report point (``q + 16`` or later) keeps them. The
classifier's cover task shortens the trigger's partner reach to 2 samples (a
parameter that only the harness sets), because a saturated report at the
full reach of 16 needs about 90 steps.

The burst block is proved in two parts: the count unit alone, and the engine
(``hdq_burst_background`` with the pass sequencer, ``hdq_burst_windows`` and
``hdq_burst_test``) alone, each fed as the specification says the other unit
and the control unit feed it. The count harness lets the settings change only
in a boundary cycle or while disabled, ENABLE only once in three cycles, and
the restart pulse come only in a boundary cycle. The engine harness brings the
counts of a bin ``COUNT_LATENCY`` cycles after its boundary and cuts every test
verdict, the averages, the latches and the record free, so the squarer, the
multiplier, S, B and the significance test are not proved, nor are the
averages, latches, warm-up, restarts and freeze.
The block's model tests check those. The windows are checked at levels 0 to 3
on one instance and band that the solver picks, so the proof holds for every
stream, and levels 4 to 9 are left to the model tests. Every pass has the
same length, so the pass bound is proved at full size. The harness's
invariants follow the sequencer's schedule cycle by cycle (the settle cycles,
the two cycles of a window step, the depths of the average and test
pipelines), so a change of that schedule needs the harness's constants
changed with it. The control unit is in
none of these proofs. A run from reset does not reach a second bin at the
register's least BIN_CYCLES of 4,096, so every burst property is proved by
induction, with invariants that tie the units' state to the harness's model.
The count cover task lets BIN_CYCLES go down to 3, below the register's range,
so that its covers fit in 16 steps.

Each property also runs as a concurrent assertion in simulation. The harness
properties, and the assertions of ``hdq_sched_poll`` and ``hdq_evbuf`` that
the proofs read, run in the random testbenches of ``formal/sim/``, which are
tests of the CI list. The assertions of ``hdq_evbuf`` and ``hdq_sched_poll``
also run in every unit and top-level test that contains them.

.. list-table:: Simulation twins
   :header-rows: 1
   :widths: 18 22 60

   * - Test
     - Harness
     - Stimulus
   * - ``proof_evbuf``
     - ``hdq_evbuf_formal``
     - 16 entries, 4 channels, 40,000 cycles of phases that lean to filling or
       to draining, dequeues of non-empty lists, rare flushes
   * - ``proof_sched``
     - ``hdq_sched_formal``
     - 16 channels, 200,000 cycles of held backlogs and sparse requests, grants
       with stalls, and waveform packets of random length under budgets and
       bursts redrawn each phase, then four bursts lowered with the counter
       full. Every channel must reach its longest wait, and a waveform packet
       must start at 517 words, on a fresh credit and over a lowered cap.
   * - ``proof_timebase``
     - ``hdq_timebase_formal``
     - 40,000 cycles, PPS at any phase, UTC strobes alone and in runs, loads
       just below a wrap, long sink stalls, periods cut short at random
   * - ``proof_trigger``
     - ``hdq_trigger_formal``, with and without forced apply
     - 200,000 cycles of pulses with random levels and saturation, invalid
       samples, restarts and forced applies, under settings drawn from the seed
   * - ``proof_pair``
     - ``hdq_pair_formal``
     - 1,000,000 cycles, the proof's sizes, pair settings redrawn in mid-run
   * - ``proof_spectra``
     - ``hdq_spectra_formal``
     - 1,000,000 cycles at the proof's sizes with every bin watched, resets in
       mid-traffic, stops and re-enables during a readout, deferred swaps
   * - ``proof_snap``
     - ``hdq_snap_formal``
     - 400,000 cycles at the proof's ring size: settings within the COMMIT
       rules redrawn now and then, ARM, ABORT, FORCE and burst pulses, opens
       on every lane, tap words with rare invalid samples, settings takes,
       and a sink whose ready share is redrawn. The run must see at least 20
       records and 20 packets, and an ARM or ABORT during a readout both with a
       packet on the stream and without one.
   * - ``proof_burst_count``
     - ``hdq_burst_count_formal``
     - about 500,000 cycles: bins of 4,096 to 5,596 cycles, feeds from empty
       to every lane in every cycle, vetoes, band edges out of order, live
       gaps, commits at boundaries with and without a restart, disables of 2
       to 300 cycles, and bins of 17,000 cycles in which instance 0 saturates
       band 0
   * - ``proof_burst_engine``
     - ``hdq_burst_engine_formal``
     - 170 bins of 4,096 to 4,200 cycles (about 700,000 cycles): counts near
       100 with bursts of 2 to 24 bins on random instances, saturated counts,
       live gaps and restarts, settings that trigger often (TAU 0 to 2, LATCH
       2 to 4, HOLDOFF 0 to 6, K2 from 1.0) committed at boundaries, disables
       in mid-pass. The tests run for real, and the run must see triggers, a
       trigger right after a hold-off and a firing test held off.

Each testbench fails when its run missed one of the cases it counts (for
example a flush, a full buffer or a tie).

.. list-table:: Wall time of ``make formal``
   :header-rows: 1

   * - Jobs
     - Wall time
     - Longest task
   * - ``NPROC=3``
     - 12.5 min
     - ``burst_engine`` ``windows``, 390 s
   * - ``NPROC=8``, in the CI run given under CI time
     - 2.6 min
     - ``burst_engine`` ``windows``, 152 s

Both runs were made on version 1.2, before the two ``snap`` tasks were
added. The six-core CI run of this release (see CI time) took 20.5
processor minutes for its 28 tasks. The run with
``NPROC=3`` shared the 8 cores with other work (a load average
of about 50), so its wall times are high. Its 25 tasks took 19.5 minutes of
processor time in all (sby's own count), and 20.0 minutes with the runner,
and every one passed. In the CI run, on an otherwise idle machine, all 25
passed in 10.8 minutes of processor time with the runner.

The classifier harness found a report sent before its flat-top sample when a
forced apply met an event awaiting its report. Such a report now carries
FORCED, as the specification states.

Mutants
-------

A mutant is a one-line fault planted in a copy of the RTL, and the test named
beside it must catch it. The table ``dv/mutants/mutants.csv`` holds one row per
mutant: its id, unit, file and line, the old text, the new text, and the test
and seed that must fail. Rows are only ever appended. A row leaves the table
only when its line is gone from the RTL or the mutant does not build, and its
id is never reused.

Drawing
~~~~~~~

``dv/mutants/draw.py`` draws lines of ``rtl/hdq_*.sv`` (the package and the
wrappers left out, as are declarations and checker code) and gives each one
fault. The lines are shuffled with ``shuf`` from a random source built from a
fixed seed (2026), half from control lines (a condition, a case, a select, or
a name such as ``valid``, ``count`` or ``state``) and half from the rest,
taken from the units in turn. A line that the table already holds is not
drawn again. Each line's fault is drawn the same way from the operators that
apply to it:

.. list-table::
   :header-rows: 1

   * - Operator
     - Example
   * - invert condition
     - ``if (a)`` to ``if (!(a))``
   * - swap ``==`` and ``!=``
     - ``x == y`` to ``x != y``
   * - ``<`` to ``<=``
     - also ``>`` to ``>=`` and ``>=`` to ``>``
   * - off-by-one constant
     - ``4'd7`` to ``4'd8``
   * - drop a term
     - ``a && b`` to ``a``
   * - swap operands
     - ``a - b`` to ``b - a``
   * - stuck-at enable
     - ``push <= x;`` to ``push <= '0;``
   * - swap and/or
     - ``&&`` to ``||``, ``&`` to ``|``
   * - swap ``+`` and ``-``
     - ``a + b`` to ``a - b``

A unit is tested by its own unit test, a sub-module by its parent's (for
example ``hdq_cfd_divide`` by ``unit_cfd`` and ``hdq_pair`` by
``unit_pairveto``), and a unit without one by a named top-level test. The
units of the burst trigger share the block's testbench, so each is tested by
the block test aimed at it: ``hdq_burst`` by ``burst_short``,
``hdq_burst_count`` by ``burst_bin_boundary``, ``hdq_burst_windows`` by
``burst_long``, ``hdq_burst_background`` by ``burst_restart_in_holdoff``,
``hdq_burst_test`` by ``burst_retrigger``, and ``hdq_burst_ctrl`` with
``hdq_burst_ctrl_config`` by ``burst_commit``. These are the tests that a draw
gives. A row was later moved to a shorter test when that test was seen to
kill its mutant (``hdq_cfd_divide`` rows name ``unit_trigger``, for example),
so every row that a test kills names the test that killed it in the least
time. The rows that no test kills (m025, m027, m061, m066, m067, m069 and
m070) keep the test named at their draw. The block's package is left
out like the instance's. Elaboration checks (a generate block that holds only
an error message) count as checker code, and the later lines of a
declaration that spans several lines as declarations.
``--files`` limits a draw to the named RTL files and ``--match`` to the lines
that match a pattern. Lines inside a check statement that spans several
lines are skipped like single-line checks. The table was filled in the draws
below, each committed before any of its rows was run. A row leaves the table
only when its line is gone from the RTL: m005, m022 and m026 earlier, m023
and m033 when the scheduler's credit counters were rewritten to pay each
packet whole, m029 when the shaper's pole-zero product was split into
halves, m051 when the byte-strobe merge of the burst trigger's settings
moved into a function of the package that both control units share, m011
when the baseline's test of a continuing block moved to the cycle that stages
the sample, and m021 when the lock restart left the instance top for the
lane. It holds 61 rows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Rows
     - Draw
   * - m001 to m030
     - 30 lines across all units
   * - m031
     - one line, after the line of m005 was removed from the RTL
   * - m032, m033
     - two lines, after the SECDED table lines of m022 and m026 were removed
   * - m034 to m041
     - eight lines of the constant-fraction timing and the pairing
       (``--count 8 --files hdq_cfd.sv hdq_cfd_divide.sv hdq_pair.sv``),
       four of them control lines
   * - m042 to m045
     - four lines of the spectra unit (``--count 4 --files hdq_spectra.sv
       hdq_spectra_lane.sv hdq_spectra_bin.sv hdq_spectra_readout.sv``), two
       of them control lines
   * - m046, m047
     - two lines of the scheduler's credit counters (``--count 2 --files
       hdq_sched.sv --match 'credit|budget|burst|pay\b|take|gain|cap\b|Need'``),
       one of them a control line. Both lines now stand in ``hdq_sched_credit.sv``,
       since the counter became a module of its own, and their rows follow them
   * - m048 to m055
     - eight lines of the burst trigger block (``--count 8 --files
       hdq_burst.sv hdq_burst_count.sv hdq_burst_windows.sv
       hdq_burst_background.sv hdq_burst_test.sv hdq_burst_ctrl.sv
       hdq_burst_ctrl_config.sv``), four of them control lines
   * - m056, m057
     - two lines of the instance's burst feed (``--count 2 --files
       hdq_feed.sv --default-test burst_packet_fifo_full --test-seed 103``),
       one of them a control line
   * - m058, m059
     - two burst lines of the time base and of control (``--count 2
       --files hdq_timebase.sv hdq_ctrl.sv --match burst``), one of them a
       control line. The burst wiring of ``hdq_top`` is all port connections,
       which are never drawn.
   * - m060 to m067
     - eight lines of the snapshot unit's sub-modules (``--count 8``), four
       of them control lines, each tested by ``unit_snap``
   * - m068
     - one line of the lane, after the line of m021 was removed (``--count 1
       --files hdq_lane.sv --default-test realign_pileup_rearm --test-seed
       135``), a control line
   * - m069, m070
     - one line of the exact prescale count of the snapshot decision
       (``--count 1 --files hdq_snap_decide.sv --match
       'opens_low|opens_high|opens_carry|dividend|remainder|complement|combined|change_left|change_state|divide_steps|partial'``)
       and one of the COMMIT hold of control (``--count 1 --files
       hdq_ctrl.sv --match 'hold_start|hold_count|apb_access|snap_prescale'``),
       both data lines. The draw gives m069 ``unit_snap``, and its row names
       ``unit_snap_prescale_commit`` instead, the snapshot unit test aimed at
       the prescale count, which was set before any run

Running
~~~~~~~

``dv/mutants/run.py`` first runs each test of the table on an unchanged copy
of the tree, because a test that already fails there kills nothing. With
``MUTANT_BASELINE=build`` it takes the passes that ``make test`` recorded in
that folder instead and runs only the other tests, which is what CI does
right after its test step on the same tree. It then
copies the tree once a mutant, replaces the old text on its line (or on the
nearest line holding it, when edits above have moved it) and runs the row's
test with ``make test``. The mutant is killed when the test fails. A build
error, a setup failure or a wall-clock time-out is reported as such and kills
nothing. ``--only`` runs the named rows, and so does
``make mutants MUTANTS="m048 m049"``.

Several old texts occur more than once in their file (seven times for m025
and four times for m044), so the nearest holder can be a twin of the drawn
line once edits have moved it. The line numbers of the table therefore follow
later edits of the RTL. Each row's drawn line was traced with ``git blame``
from the commit that added the row to where it stands now, and 30 of the 51
rows now name another line than the one they were drawn on. m025 had been
applied to a twin of its loop in the reset branch of the rates counters, and
now mutates its snapshot loop again. The runner
prints a note whenever it changes another line than the one its row names.

A survivor is shown equivalent or gets a new test. A survivor with a proof
file ``dv/mutants/<id>_equivalence.eqy`` is rerun through eqy against its
copy, and it counts as equivalent only when the proof passes. Each proof
tries SAT-based temporal induction (depth 3) on every partition first and
hands any partition that it leaves open to the model checker (depth 3).

m066 and m067 change only a reset value that is loaded again before it is
read: the snapshot unit's prescale count ``left``, loaded at every fill start,
and its armed ``prescale``, loaded at every arming. Their proof files
``dv/mutants/<id>_equivalence.sby`` are SymbiYosys jobs, which the runner
runs on the mutated copy in the same way. Each proves, on
``hdq_snap_record`` (with ``hdq_snap_decide`` inside it) under the wrapper
``formal/hdq_snap_record_formal.sv``, which holds the reset in the first cycle
only, that no decision counts before the first fill start and that no fill
start or counting decision reads the armed prescale before the first arming.
Every read of the two registers is gated by one of those conditions, so no
reset value of them can reach an output, and the mutant is equivalent. The
proof is unbounded (property directed reachability, a few seconds) and is
also the formal job ``snap_prescale``. The same two checks are concurrent
assertions of the RTL (``a_left_loaded``, ``a_prescale_loaded``) in every
simulation. A copy whose record control counts decisions before the first
fill start fails the proof in one step. Sequential equivalence checks of the
two faults did not finish: eqy with PDR, with only the ports and registers
as partitions, left the partitions of the record state open after 15
minutes, and the team's equivalence checker on ``hdq_snap`` was still
searching after 17 minutes when it was stopped.

m069 and m070 also change only a reset value, in the count under a new
prescale and in its start from control, and their SymbiYosys jobs prove the
same kind of lemma on the mutated copy. m069 changes the reset value of
``change_left``, the count under a new
prescale in ``hdq_snap_decide``. The count is loaded at every prescale start
and fill start, and only the PREPARE step, which takes the two combine
candidates, and a new active prescale read it.
The job binds a checker into ``hdq_snap_decide`` under
``formal/hdq_snap_record_formal.sv`` and proves that neither read comes
before a load. It assumes that the active prescale keeps its reset value up
to the first prescale start, because control holds every COMMIT that changes
it and starts the unit first. That assumption is control's side of the
assertion ``a_change_ready``, which every simulation checks, and is not
proved. m070 changes the reset value of the prescale that control sends with
its start pulse, and ``hdq_snap_decide`` reads that value only in a start
cycle. The job binds a checker into ``hdq_ctrl`` on its own, with the reset
held in the first cycle, and proves that every start pulse comes after a
COMMIT hold has loaded the value. That the unit reads the value only with
the pulse is by reading. Both proofs are unbounded (property directed
reachability, 3 and 22 seconds). The m069 job fails in one step without its
assumption, and a check that no PREPARE step or start pulse is ever reached
fails in each job (at steps 56 and 5), so the reads are reachable.

At most two survivors may be waived in ``dv/mutants/waivers.list``, each
with its reason, and any other survivor fails ``make mutants``.

To see that the proofs can fail, we ran them once on faults that change the
output, among them a dropped restart on the fast filter's even pair sums
(m027's proof). Each ended in FAIL.

Results
~~~~~~~

The mutants step of the six-core CI run given under CI time ended as below
on the 61 rows of the table, in 1.4 minutes and 3.1 minutes of processor
time, with the test step's passes as its baseline. Every kill is a failed
check of the testbench or an assertion of the RTL, and no row moved to
another line.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Result
     - Rows
     - Which and why
   * - killed
     - 54
     - every row except the seven below
   * - equivalent
     - 5
     - m027, whose extra loop pass writes a pair sum past the end of the
       array. Its eqy proof passes.

       m066, which changes the reset value of the count ``left``. The count
       is loaded at every fill start, and before the first one no decision
       counts, so the reset value is never read. Its SymbiYosys job passes.

       m067, which changes the reset value of the armed ``prescale``. It is
       loaded at every arming and is read only at a fill start or by a
       counting decision, both after an arming. Its SymbiYosys job passes.

       m069, which changes the reset value of ``change_left``, the count
       under a new prescale. It is loaded at every prescale start and fill
       start, and is read only by the PREPARE step and by a new active
       prescale, both after a prescale start. Its SymbiYosys job passes
       under the assumption on control given above.

       m070, which changes the reset value of the prescale that control sends
       to the snapshot unit. A COMMIT hold loads it before every start pulse,
       and the unit reads it only with that pulse. Its SymbiYosys job passes.
   * - waived
     - 2
     - m025, whose extra loop pass writes snapshot words that the same block
       assigns again after the loop, and one word past the bank. It is
       equivalent by reading. A proof of it settled every partition but the
       bank's 188-word shift register, which no engine finished in 7 minutes.

       m061, which takes the reference time's low half one cycle late, so the
       header words of ``hdq_snap_record`` differ in the second cycle after an
       accept. The readout reads them only after its start, which needs the
       frozen state and so comes in the third cycle at the earliest. It is
       equivalent by reading. A proof at the level of ``hdq_snap_record`` must
       fail on the header words, and one of the whole unit with its ring was
       not tried.

No test can see a reset value that is never read, so m069 and m070 are
settled by their proofs and their tests (``unit_snap_prescale_commit`` and
``unit_ctrl``) were left as they are.

On the 53 rows that the table held before m011 and m051 left it, with three
jobs (``NPROC=3``) on 8 cores shared with other work (a load average of
about 45), ``make mutants`` took 6.5 minutes and 7.8 minutes of processor
time, its own baseline runs included. With the baseline taken from a
``make test`` of the same tree (``MUTANT_BASELINE``), as in CI, it took 3.4
minutes and 4.7 minutes of processor time. Both runs killed every row but
m025 and m027. In the CI run, on an otherwise idle machine with eight jobs,
it took 1.1 minutes and 2.7 minutes of processor time. m055 empties the sum of
saturated counts that ``SATURATED_BINS`` adds, and it first survived
``burst_commit``, its unit's test, in which no count saturates. Its row
therefore names ``burst_saturated_bin``, which kills it.

Coverage
--------

``make coverage`` runs the coverage list in Verilator with
``--coverage-line`` and ``--coverage-user``. The coverage list is the CI list
less the runs of ``dv/tests/coverage_skip.list``, and every run of the CI list
still runs in ``make test``. Each test writes its own coverage data, and
``dv/scripts/coverage.py`` merges them with ``verilator_coverage``. A point
counts as reached when any instance reached it in any test. The script prints
line and branch coverage for each file of ``rtl/`` and fails when either total
is below 90 %. The ``ifndef SYNTHESIS`` checker code counts like any other
line, since it runs in all simulations.

The coverage list is chosen from the data of a coverage run, in which every
test folder holds its ``coverage.dat`` and its processor seconds in
``result.json``. ``dv/scripts/coverage_select.py --build build/coverage
--write`` runs a greedy set cover weighted by processor time. Each step takes
the run that reaches the most lines, branches and cover points not yet reached
per processor second, and the first run of a testbench also pays for that
testbench's Verilator build. When the chosen runs reach all that the data
reaches, the script drops them again, the costliest first. A run that
reaches nothing of its own is dropped. A run that alone reaches some line or
branch is dropped only if that saves at least two processor minutes (its build
included when no other chosen run shares it), every cover point and bin stays
reached, lines stay at 99 % and branches at 98 % or more, and every file of
``rtl/`` keeps a chosen run whose build holds it. The last rule keeps
``unit_ram_asap7``, the only build of ``rtl/asap7/hdq_ram_sp.sv``, because a
file that no chosen run builds would drop out of the report without a trace.
The script then writes the skip list. A run left out gets a line that names
chosen runs which together reach all it reaches, or the lines and branches
that only it reaches and its processor time. The three 20 ms rate runs
(``flare_200k``, ``flare_200k_spectra``, ``pileup_132k``), each of which takes
over 20 minutes in the coverage build, and the four runs of the four-instance
testbench, which would need a build of its own, are not run with coverage
and keep the reasons they were given. So do the runs that an earlier whole-list
run showed to add nothing to the rest of the list of that time. They have not
been checked against the smaller list of today, which needs a coverage run of
the whole CI list (``make coverage COVERAGE_SKIP=/dev/null``) and
``coverage_select.py`` over its data.

The Verilator builds compile the fast-path code at ``-Og`` rather than
Verilator's ``-Os``. The top-level testbench's procedures become large
coroutines, and its coverage build took 14 processor minutes at ``-Og`` with
three compile jobs (13.4 with eight, in the 49-run coverage step from which
the top-level part of the coverage list was chosen), where the
same build at ``-O1`` with eight jobs had spent more than 17 processor minutes
before its time-out stopped it. Both builds ran on a shared machine under
heavy load. We did not measure how much slower the runs are at ``-Og``.

In the burst testbench each test becomes one coroutine of up to 130,000
lines, and at ``-Og`` gcc's early inliner spends most of their compile time
on SSA updates (95 of the 152 processor seconds of the largest file). The
runner therefore leaves that build's files ungrouped, and
``dv/scripts/verilator_coroutines.mk`` compiles the files that hold nothing
but coroutines apart, first without early inlining and now at ``-O0`` (see CI
time). The table compares the earlier settings, each
measured with ``make test TEST=burst_short SEED=1 SIM=verilator COVERAGE=1``
with two compile jobs (``dv/scripts/runtest.py --build-jobs 2``) on a shared
machine under load.

.. list-table:: Burst coverage build and ``burst_short`` run
   :header-rows: 1

   * - Fast-path code
     - Build (processor s)
     - Run (s)
   * - ``-Og``, files grouped
     - 523
     - 42
   * - ``-Og``, coroutine files without early inlining
     - 347 and 361
     - 47 and 62
   * - ``-Og -fno-early-inlining`` throughout
     - 302
     - 172

The run times follow the load more than the setting. Run side by side, the
binaries of the first two rows took 46 and 44 s, and in a second pair 59 and
56 s. With the model's make at ``-O0`` for the fast path and the run-time
library, the compile alone took 178 processor seconds, but the run took 210 s.

The top-level testbench's build got slower with ungrouped files and its
coroutine files compiled without early inlining, 468 processor seconds
against 376 (``make test TEST=normal_each_channel SEED=1 SIM=verilator
COVERAGE=1`` with one compile job). With the coroutine files at ``-O0`` it
got faster, so it is now left ungrouped like the burst build (see CI time).
Verilator makes one group of files a compile job by default, and each group
compiles the model's headers again, which we take to be the cause without
having checked it. The runner therefore builds every Verilator model in two
jobs (``--build-jobs 2``) whatever the number of cores. That setting was not timed
alone. The coverage step of the CI run below includes it.

The first test of each testbench starts ahead of the other tests, so the
unit, proof and burst builds run beside the top level's. A build has a
time-out of its own (``COVERAGE_TIMEOUT`` in ``make coverage``), and neither the build nor the wait for it counts against
a test's time-out, so the test that makes the build keeps its whole time for
its own steps. A build that failed or timed out fails every test of that
testbench without being tried again.

Exclusions. Code between a ``verilator coverage_off`` and ``coverage_on``
pragma leaves no point, and so does the rest of a block after
``coverage_block_off``. The comment line directly above the pragma gives the
reason, and the report lists every span with it. A span without a reason, or a
pragma without its partner, fails the run. These are the spans today:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Reason given above the span
   * - ``hdq_ctrl_config.sv``
     - only the word index parameters call this function, so it never runs
       in simulation
   * - ``hdq_ctrl_config.sv``
     - only the MASK parameters of the channel words call this function
   * - ``hdq_ctrl_config.sv``
     - every caller passes one of the five channel word indices
   * - ``hdq_ctrl_config.sv``
     - coverage counts a declaration among the assertions as a block of its
       own, which is never entered
   * - ``hdq_frame_align.sv``
     - the four lock states fill the 2-bit code, so no value reaches the arm
   * - ``hdq_ctrl_apb.sv``
     - the four states fill the 2-bit code, so no value reaches this arm
   * - ``hdq_burst_ctrl_config.sv``
     - only the word index parameters call this function, so it never runs
       in simulation
   * - ``hdq_pkg.sv``
     - only SECDED_POSITIONS calls this function

Functional coverage. The same run counts every cover property of ``rtl/``,
``dv/tb/`` and ``dv/burst/`` and every covergroup bin. Each must be reached by some test. A
point that the tests cannot reach is named in
``dv/tests/coverage_unreached.list`` with its reason (a cover property by its
label, a bin as ``covergroup.coverpoint.bin``). The run fails on any other
point left at zero, on a listed point that was reached after all, on a listed
name that matches no point and on a hit illegal bin.

Verilator 5.052 writes each covergroup bin into the coverage data under its
name, and merging adds the counts, so bins and cover properties are counted
the same way. It ignores ``ignore_bins`` and ``illegal_bins`` of a cross
(``binsof`` is not supported) and returns 0 from ``get_coverage()``. We
therefore remove an impossible combination in a coverpoint of the combined
fields, where both simulators honour ``ignore_bins``, and only use the bins of
the data. The simulator compiles and samples the same covergroups.

The coverage list is the CI list less ``dv/tests/coverage_skip.list``. Its
choice was made in two parts. ``coverage_select.py`` first ran over the
per-test data of ``make coverage NPROC=8`` on 49 runs (the coverage list of
that time) and chose 31 of them, and the 27 of those that are top-level,
unit and proof runs stay in the list. For the burst block's testbench, whose
RTL no other testbench builds, it ran again over
``make test SIM=verilator COVERAGE=1`` on the testbench's 21 runs and its two
proof twins, after the burst tests were last changed, and chose five runs
(``burst_level_sweep``, ``burst_saturated_count``, ``burst_random`` 2,
``burst_config_upset``, ``burst_saturated_bin``) that reach every line,
branch and cover point that the 22 runs with data reach, for 22.5 of their
65.1 processor minutes. The run of ``burst_quiet`` was stopped after 27
processor minutes without data, so it keeps the reason it had before. The
burst runs left out name the chosen runs that reach what they reach. The top-level runs of the first part were chosen on the RTL before the
changes of the latest release work (the shared interrupt and delay modules,
the baseline's early decision, the squarer's digit copies), and have not
been chosen again since.

The coverage step of the CI run below (32 runs, on an otherwise idle machine
of 8 cores) took 23.0 minutes of wall time and 101.3 processor minutes, its
Verilator builds included. All 32 runs passed, and ``coverage.py`` gave
these figures.

.. list-table:: Coverage of the coverage list (32 runs)
   :header-rows: 1

   * - Figure
     - Result
   * - Lines of ``rtl/``
     - 99.7 % (4,725 of 4,740)
   * - Branches of ``rtl/``
     - 98.9 % (1,531 of 1,548)
   * - Lines and branches of the burst block (``rtl/hdq_burst*.sv``)
     - 99.4 % of lines (1,124 of 1,131), 98.2 % of branches (322 of 328)
   * - Cover properties and bins reached
     - 308 of 308, none listed as unreachable

Every file of ``rtl/`` is at 90 % of lines or more. The one file below 90 %
of branches is ``hdq_feed.sv`` (12 of 16), whose four missed arms are in its
simulation-only bin check. Among the lines not reached are the default arm
of the burst pass sequencer (its seven states leave one code unused), the
read of the burst block's VERSION register, which no burst test made at the
time (only some seeds of ``burst_random`` draw it, and none of the CI list's
three), the default arm of ``setting_legal`` in ``hdq_burst_ctrl_config``,
which its callers never reach, and its refusal of the LATCH rule on the
checker's side, which only a design fault would run. ``burst_saturated_bin``
now reads ID and VERSION after its settings, against their reset values,
which the run above predates.

Cover points
~~~~~~~~~~~~

Each cover point below is counted in one of three ways: by a unit test's own
check, which fails the test when the point was not reached, by a cover
property, or by a covergroup bin. Cover properties and bins are counted over
the merged run by ``make coverage``.

The covergroups of ``dv/tb/hdq_tb_cover.sv`` sample only the ports of
``hdq_top``. They decode the stream packets and APB accesses as the
specification lays them out.

.. list-table:: Port covergroups
   :header-rows: 1
   :widths: 18 24 58

   * - Covergroup
     - Sampled at
     - Bins
   * - ``cg_event``
     - the last word of each event packet
     - channel 0 to 15, each class, fraction 0 to 15 and NO_CFD, each flag
       clear and set, unpaired, high gain kept and low gain kept, and the
       crosses of class with PILED_UP, VETO, NO_CFD, FORCED and the pairing
       outcome, of the pairing outcome with VETO and of FORCED with NO_CFD.
       A NO_CFD event with a fraction other than 0 and GAIN_LOW without
       PAIRED are ignored, because the packet rules exclude them.
   * - ``cg_stream_stall``
     - each cycle with TVALID high and TREADY low
     - first, middle and last word of each packet type stalled, spectrum
       and waveform packets included (an event packet has no middle word,
       and a carry packet only its first)
   * - ``cg_time_packet``
     - the last word of each time and engineering packet
     - carry, PPS, UTC and engineering packets, a wrap carry and a LOAD
       carry
   * - ``cg_spec_packet``
     - the last word of each spectrum packet
     - channel 0 to 15 in the header, and SETTINGS, UNCORRECTABLE and
       EXTENDED of the status word, each clear and set
   * - ``cg_wave_packet``
     - the last word of each waveform packet
     - each source (open, FORCE, burst) crossed with each tap, capture
       channel 0 to 3, and each of the seven status bits set
   * - ``cg_apb``
     - each completed access
     - reads, counter reads, reads of write-only registers, full and partial
       writes, writes of range-checked registers and of PAIR, commands with
       and without TIME_SET, a W1C write, and each PSLVERR case: unaligned
       read and write, unmapped read and write, a write to a read-only
       register or a counter, a value out of range, a PAIR conflict, a
       TIME_SET while running and a refused COMMIT
   * - ``cg_irq_source``
     - each read of IRQ_STATUS
     - each of the fourteen bits read as set, SPEC_OVERRUN, SPEC_SINGLE,
       SPEC_DOUBLE, BURST and SNAP_READY included
   * - ``cg_irq_pin``
     - each cycle out of reset
     - ``irq`` rising and falling

The credit counters of the scheduler are not seen at the ports, so the two
budget points of the same file are cover properties that read the scheduler
through the testbench hierarchy (``tb.u_dut.u_sched``). They are left out of
a gate-level run.

.. list-table:: Budget cover properties
   :header-rows: 1
   :widths: 36 64

   * - Cover property
     - Reached when
   * - ``c_budget_event_exact_credits``
     - an event packet starts with exactly its 2 credits, counting a credit
       gained in the same cycle
   * - ``c_budget_spec_waits_event_goes``
     - an event packet starts while the head of a spectrum packet waits,
       because the spectrum counter holds fewer than 517 credits

.. list-table:: Cover points by unit
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Cover point
     - Where
   * - lane_in
     - lock at each reset phase, a lane early and late, alignment error
       after lock, relock on moved framing, a last old period of each length
       from 1 to 4 cycles, no lock on markers over three phases, test-pattern
       mismatches counted
     - ``unit_lane_in`` (directed, the period lengths counted)
   * - lane
     - a lock restart that meets a valid slot-0 sample of the new grid
       whose slot-0 sample one period earlier was valid too, so the REALIGN
       left slot 0 no invalid sample
     - ``c_lock_restart_without_gap`` in ``hdq_lane``, counted in the
       top-level tests
   * - baseline
     - a window filled with each ``B`` from 3 to 6, a restart while a block
       is open, a slew-limited step, a window refilled after a
       reacquisition
     - ``unit_baseline`` (counted in a bound checker, which fails the test
       on a point not reached)
   * - shaper
     - every rise from 1 to 128 with at least 40 settled samples, ``l`` and
       ``k + l`` delays from 1 to 24, flat tops 0 and 128, restart pulses 0
       to 3 cycles ahead, restart by an invalid sample, by the first sample
       after reset and on a settled channel
     - ``unit_shaper`` ``check.py``
   * - shaper
     - each tap served from the assembly flops and from the window, a
       restart with and ahead of its sample, settled output
     - cover properties in ``hdq_shaper`` and ``hdq_shaper_delay``
   * - trigger, pulse
     - each class, PILED_UP, forced close, opens that are not events,
       hold-off samples, reacquisition, applies at idle, restarts, forced
       applies, clamped energies
     - ``unit_trigger`` ``check.py``
   * - trigger, pulse
     - FORCED by a close at MAX_DURATION (ULTRAWIDE and SATURATED) and by a
       forced apply (each class), PILED_UP by a crossing before the open and
       after it
     - cover properties in ``dv/tb/hdq_tb_cover_pulse.sv`` and
       ``dv/tb/hdq_tb_cover_trigger.sv``
   * - cfd
     - each no-crossing case (too small to arm, crossing after ``o + W``,
       saturated crossing, restart after arming, an early forced report) and
       an early report with its crossing
     - cover properties in ``dv/tb/hdq_tb_cover_cfd.sv``, ``cg_event``
       fractions
   * - pairing
     - high and low gain first with each gain kept, the second report
       absorbed and kept, ties with each gain kept, a forced second report,
       a reset before the second report (the lost partner), a match at the
       window edge and a miss past it, an early report unmatched, an
       absorbed report of each class
     - cover properties in ``dv/tb/hdq_tb_cover_pair.sv``
   * - pairveto
     - vetoed and clean events, discards, windows 0 and 1,023
     - ``unit_pairveto``
   * - pairveto
     - a CPD open before the open and during the countdown, a discarded
       paired report, a discard of each class
     - cover properties in ``dv/tb/hdq_tb_cover_veto.sv``
   * - timebase
     - PPS at each phase, wrap and PPS in one period, TIME_SET, FIFO full,
       periods cut to one, two and three cycles
     - ``unit_timebase`` (directed)
   * - evbuf
     - buffer full, back-to-back dequeues of one channel, single and double
       errors in each RAM, flush and reset under traffic
     - ``unit_evbuf`` (directed, back-to-back count checked)
   * - sched
     - random drops, a raised reserve honoured, flush with a packet on the
       stream, budget settings, priority packets
     - ``unit_sched`` (counts checked)
   * - admission
     - admitted into the reserve and into the share, a random drop, drops
       with the buffer full, the share full, in a flush and in the rebuild,
       a drop of each class
     - cover properties in ``dv/tb/hdq_tb_cover_admit.sv``
   * - spectra
     - a deferred swap, a swap that closes one integration and opens the
       next, a final swap with ENABLE 0, a close with an empty mask, an
       enable during a readout that clears only the other bank, a report of
       the closing bank still in the lane after the swap (one point a lane),
       a readout started after a drain that had tagged work, SETTINGS,
       UNCORRECTABLE and EXTENDED in a status word, UNCORRECTABLE from a bin
       of the same readout, corrected and uncorrectable errors found by the
       accumulation and by the readout, a report added to a bin at
       ``2^32 - 1``, the prefetch FIFO full with ``spec_ready`` low
     - cover properties in ``dv/tb/hdq_tb_cover_spectra.sv``, counted in the
       top-level tests and ``unit_spectra`` (the empty mask and the bin at
       ``2^32 - 1`` only there)
   * - spectra
     - each bin class: underflow, normal, overflow, ULTRAWIDE and SATURATED
     - ``cg_spec_bin`` in ``dv/tb/hdq_tb_cover_spectra.sv``
   * - spectra
     - deferred swaps, EXTENDED, SETTINGS and UNCORRECTABLE in a packet,
       errors of each kind in the accumulation and the readout, a report
       admitted at a swap, an empty mask, an enable and a reset during a
       readout
     - ``unit_spectra`` (fails the test on a point not reached)
   * - snap
     - an arming that takes each mode (OFF, which leaves the unit idle,
       SINGLE and CONTINUOUS), a record accepted
       from each source, a record on an odd reference, a kept open dropped
       by the prescale, a missed candidate, a freeze within three cycles of
       its decision, a readout on each tap and one of two capture channels
       on one slot of two lanes, an ARM or ABORT with and without a packet
       on the stream, a corrected and an uncorrectable ring word, the
       prefetch FIFO full with ``wave_ready`` low, and each record flag
       (INVALID, TEST_PATTERN, REALIGN, SETTINGS, TIME_SET) in a status word
     - cover properties in ``dv/tb/hdq_tb_cover_snap.sv``, bound into
       ``hdq_snap`` and left out of a gate-level build, counted in the
       top-level tests and ``unit_snap``
   * - snap
     - each status bit of a waveform packet set, at least 20 records offered
     - ``unit_snap`` (fails the test on a point not reached)
   * - rates
     - merged ticks, ticks while streaming, latched reads, reads of other
       channels, saturating error count, stalls, reset, grant in a tick cycle
     - ``unit_rates`` (checked)
   * - ctrl
     - each PSLVERR case (unmapped, read-only, counter write, range,
       TIME_SET), applies at idle, forced apply, restart and none, second
       COMMIT while pending, COMMIT_DONE, first-cycle access, reset in
       mid-traffic, interrupt rise and clear, partial strobes
     - ``unit_ctrl`` (checked), ``cg_apb`` and the interrupt covergroups at
       the top
   * - top
     - each test above reaching its own case, and the port covergroups
     - the test's own checks, ``make coverage``

The cover points of the burst trigger block are in
``dv/burst/hdq_burst_cover.sv``, bound into ``hdq_burst``. They read the
block's ports and the signals between its units at the top of the block, and
they are left out of a gate-level build. The last column gives the tests
that reached each point in an earlier coverage run of the burst tests, and
for the last two rows, which that run did not count, the test of the
coverage list that reaches them. In the coverage step of the CI run, whose
figures are given above, the five burst runs of the coverage list reached
every point.

.. list-table:: Burst trigger cover points
   :header-rows: 1
   :widths: 30 40 30

   * - Point
     - Reached when
     - Reached by
   * - ``cg_burst_trigger``: ``cp_level``, ``cp_range``,
       ``cp_min_detectors``
     - a trigger pulse of each level 0 to 9 and each range 0 to 3, and one
       with each MIN_DETECTORS 1 to 4 in force
     - levels 5, 7 and 8 and MIN_DETECTORS 3 only in ``burst_level_sweep``,
       the others also in earlier tests
   * - ``c_burst_trigger_freezes``, ``c_burst_retrigger_no_freeze``
     - a result with a trigger and the averages frozen, and one in a
       hold-off with them running
     - ``burst_retrigger`` and ``burst_random`` (a freezing trigger in most
       tests)
   * - ``c_burst_restart_pending_in_freeze``,
       ``c_burst_restart_pending_applied``
     - a pass that is frozen leaves a restart pending, and a pass that is
       not frozen starts with one pending
     - ``burst_restart_in_holdoff``, ``burst_random``
   * - ``c_burst_saturated_bin``
     - the counts of a bin handed to the engine with a saturated count
     - ``burst_saturated_bin``
   * - ``cg_burst_boundary_feed``
     - an entry on each of the 16 lanes in the last cycle of a bin, and in a
       boundary cycle
     - ``burst_quiet``, ``burst_warmup``, ``burst_level_sweep``,
       ``burst_random`` (28 of the 32 in ``burst_bin_boundary``)
   * - ``c_burst_feed_after_boundary_cycle``
     - an entry in the cycle after a boundary cycle
     - every test
   * - ``c_burst_commit_refused``
     - a COMMIT answered with PSLVERR
     - ``burst_latch_rule``, ``burst_random``
   * - ``c_burst_commit_history_at_boundary``,
       ``c_burst_commit_thresholds_at_boundary``
     - settings that change at a boundary cycle while enabled, with a
       history restart and without one
     - ``burst_commit``, ``burst_bin_boundary`` and ``burst_random`` (the
       second also in four more)
   * - ``c_burst_commit_while_disabled``
     - settings that change while the block is disabled
     - every test
   * - ``c_burst_disable_mid_pass``
     - a disable that takes effect while a pass runs
     - ``burst_level_sweep``
   * - ``c_burst_saturated_bins_past_byte``
     - a read of SATURATED_BINS above 255
     - ``burst_saturated_count``, which reads 271
   * - ``c_burst_config_corrected``, ``c_burst_config_corrections_saturated``
     - a read of CONFIG_CORRECTIONS above 0, and one at 65,535
     - ``burst_config_upset``, which reads values above 0 and then 65,535

Results
-------

The measured figures are in the README, produced by ``make test``,
``make coverage``, ``make formal``, ``make mutants``, ``make synth``,
``make pnr`` and the gate-level runs of one top-level test
(``make test GATE=1``) and of one burst test
(``make test GATE=1 TOP=hdq_burst``).

CI time
-------

The last full run went on a clean clone of commit f7dada2 with ``HOME``
unset, held to six cores of the 8-core machine
(``taskset -c 2-7 env -u HOME CI=true bash .ci/run``), while a second run of
the same commit held the other two (``taskset -c 0,1``). The two-core run
started four minutes after the six-core one and ran beside it until that
ended, so each was slowed by the other's memory traffic, and no 8-core figure
was measured.

.. list-table::
   :header-rows: 1

   * - Step, six cores
     - Result
     - Wall (min)
     - Processor (min)
   * - readme
     - PASS
     - 0.1
     - 0.1
   * - lint
     - PASS
     - 0.6
     - 0.5
   * - elab
     - PASS
     - 0.1
     - 0.0
   * - model-test
     - PASS
     - 0.3
     - 0.3
   * - test (195 runs: 171 passed, 24 known issues)
     - PASS
     - 24.9
     - 50.6
   * - coverage (67 runs, their Verilator builds included)
     - PASS
     - 22.5
     - 85.0
   * - formal (28 tasks)
     - PASS
     - 19.8
     - 12.3
   * - mutants (61 rows)
     - PASS
     - 6.3
     - 8.1
   * - all steps
     -
     - 31.4
     - 156.9

The run held to two cores passed every step in 76.4 minutes with 146.8
minutes of processor time, against the aim of 60: the tests took 69.0
minutes wall and 46.1 processor minutes, coverage 42.9 and 81.3, the proofs
57.5 and 10.1, and the faults 8.4 processor minutes. The figures below this
point are from earlier runs.

``.ci/run`` starts the README's test command, lint, elab, the model's
tests, the coverage run and the proofs together. The tests follow once the
README's test is over, because it is also on the CI list and writes the same
folder. The mutants start once the tests and the coverage run are over (they
take the test step's passes as their baseline). The steps share one pool of core slots,
one slot for each core that ``nproc`` gives, so they never run more jobs
than there are cores. ``dv/scripts/slots.py`` keeps the pool as a folder of
lock files, and a slot comes free when its holder ends, however it ends.

Each command of a test (the generator, the simulation, the check), each
coverage run, each proof task and each planted fault's test takes one slot
and is held to that slot's core with ``taskset``. A Verilator build takes two
slots, or one if only one is free, and compiles in as many jobs as it got.
Lint, elab and the model's tests take one slot each. When a slot comes free,
the waiting run of the lowest rank gets it, and within a rank the earliest
in its list. The ranks are, in order:

#. the README's test command, lint, elab and the model's tests
#. the Verilator builds, then the coverage runs
#. the tests, the proof tasks and the planted faults

Each list already puts its longest runs first. The coverage runs come ahead
of the tests because on 8 cores their builds and their longest runs set the
wall time. On 2 cores the order only shapes the tail, and the short fault
runs come last. They wait for the coverage run to end so that no fault's
test waits behind a long coverage run past the time-out of ``make mutants``.
A test's time-out counts only the time it holds its core, so a time-out
means the same on 2 cores as on 8, and it is a failure as always. CI keeps
twice the usual time-outs (``TEST_TIMEOUT=1800``, ``COVERAGE_TIMEOUT=4800``)
for a slower machine.

Holding a run to one core saves processor time as well as contention. The
simulator runs a test in two threads, and they cost more when the kernel
may place them on two cores. In runs one after another on a loaded machine,
the simulation of ``normal_each_channel`` seed 1 took 9.1 to 10.8 processor
seconds held to one core (7 runs), 10.0 to 16.0 s on two cores (7 runs) and
13.6 to 16.3 s on eight (4 runs). On a list of eight runs of the CI list
(``sink_stall_eng_period`` 23, ``cfd_settings_commit`` 64, ``spectra_line``
91, ``spectra_swap_boundary`` 93, ``fairness_quarter_short`` 22,
``quad_instance_reset`` 3, ``cfd_subsample_tuned`` 62 and
``reset_mid_traffic`` 9), ``make test NPROC=2`` took the figures below, one
run after the other at a load average of about 20.

.. list-table::
   :header-rows: 1

   * - Runs
     - Wall (s)
     - Tests (processor min)
     - Simulation (min)
     - Check (min)
   * - pinned (``PIN=1``, one model worker)
     - 339
     - 7.6
     - 6.4
     - 1.0
   * - as before (four model workers)
     - 433
     - 11.5
     - 10.1
     - 1.2

Outside CI, ``make test PIN=1`` pins the same way, to the first ``NPROC``
cores that the run may use, so it suits only a machine that runs nothing
else.

The runner gave each check's reference model ``cores / jobs`` worker
processes, and under ``taskset -c 0,1`` Python's ``os.cpu_count()`` still
counts 8 cores, so on 2 cores every check ran four workers where it ran one
on 8. The check of ``flare_200k`` seed 26 took 98.9 processor seconds with
four workers and 87.6 s with one. The runner now counts the cores it may
use, and a pinned check runs one worker. These two effects explain part of
the test step's 59.0 processor minutes on 2 cores against 40.9 on 8. The
rest was not measured.

``make model-test`` runs the model's own tests (pytest in ``dv/model``). It
fails if pytest is missing, and pytest itself fails when it collects no
test. ``.ci/run`` installs pytest with NumPy and SciPy. All 286 tests pass,
in about 37 processor seconds.

``.ci/run`` prints each step's wall time and processor time (user plus
system of the step and all its children, from the shell's ``times``), and the
totals. The table gives the last full run before the pool, when the coverage
run started first and the other steps ran one after another beside it, each
on every core. It ran on a clean clone of this release with ``HOME`` unset,
on an otherwise idle machine of 8 cores (``env -u HOME CI=true bash .ci/run``).

.. list-table::
   :header-rows: 1

   * - Step
     - Wall (min)
     - Processor (min)
   * - readme
     - 0.2
     - 0.2
   * - lint
     - 0.5
     - 0.4
   * - test (132 runs)
     - 6.5
     - 40.9
   * - elab
     - 0.0
     - 0.0
   * - coverage (32 runs, their Verilator builds included)
     - 23.0
     - 101.3
   * - formal (25 tasks)
     - 2.6
     - 10.8
   * - mutants (51 rows)
     - 1.1
     - 2.7
   * - all steps
     - 23.0
     - 156.4

The elaboration check's processor time reads 0.0 because the shell's
``times`` did not count it. The coverage run sets the wall time, and the
other steps end within 11 minutes beside it. Release 1.1 took 60 and 64
minutes on the same kind of machine, and an earlier run of this release's
work, on a loaded machine and before the changes below, took 40.6 minutes and
214.9 processor minutes. The aims are about 30 minutes on 8 cores and under
100 minutes on 2 cores. The processor time of 156.4 minutes needs at least 78
minutes on 2 cores.

A second run on the same commit was held to two cores of the idle machine
(``taskset -c 0,1`` around the same command, so ``nproc`` gave 2) and stopped
by hand after 70 minutes, so it has no step table. By then the test step had
passed (126 passed, 6 known issues, 59.0 processor minutes against 40.9 on 8
cores), the proofs had passed 15 of their 25 tasks, and the coverage run had
passed 10 of its 32 runs. Counted in the processor minutes of the 8-core run,
that is about 90 of the 156.4, so the whole run would take about 120 minutes
on 2 cores, over the aim. Most of the excess is the coverage run, whose 101.3
processor minutes are two thirds of the total (see the README's known issues).

The time came down from the coverage list chosen by a set cover
(``coverage_select.py``), each planted fault on the shortest test seen to kill
it with the test step's passes as its baseline, the simulator's builds on one
thread, Verilator's builds in two jobs at ``-Og`` with the burst testbench's
coroutine files compiled without early inlining, the longest runs started
first, and the processor times of an idle machine. The processor times of a
loaded machine are far higher. The test step took 88 processor minutes at a
load average of 20 to 50.

After that run we made the coverage step cheaper with the same 32 runs. A
profile of the Verilator models showed that the upset tests, which flipped the
settings copies with blocking writes from their test procedures, made
Verilator evaluate every reader of the copies again at each clock edge and
each delay of every test. That took 46 % of the burst testbench's run time and
22 % of the top level's. The flips are now nonblocking and land in the same
half cycle. Line coverage is also turned off in the files below ``dv/`` and
``formal/``, whose points ``coverage.py`` never counted, and the burst
testbench's coroutine files compile at ``-O0``. On this machine under load
from other work (a load average of 15 to 35), the run of ``burst_random``
took 145 processor seconds with the first change against 367 before, and that
of ``spectra_sink_stall`` 946 against 1,371 (``make test TEST=burst_random
SEED=2 SIM=verilator COVERAGE=1`` and the same for ``spectra_sink_stall`` seed
95). With all three changes, ``make coverage NPROC=4`` at the same load passed
all 32 runs in 41.8 minutes and 109.8 processor minutes, of which 28.3 are
builds (the burst build 462 processor seconds against 729 before, the
top-level build 804 against 911). The three longest runs,
``spectra_sink_stall``, ``sink_stall_eng_period`` and
``fairness_quarter_spectra``, each took over 10 processor minutes. The step's processor time on an idle machine has not been
measured since. That run reached 99.7 % of lines (4,728 of 4,740), 99.0 % of
branches (1,532 of 1,548) and 308 of 308 cover points and bins.

We then gave the longest runs of the coverage list short variants and timed
gcc's settings for the top-level build, all on this machine at a load average
of 13 to 25, with two compile jobs a build. ``spectra_sink_stall_short`` runs
the stall of ``spectra_sink_stall`` but disables spectra in the extended
integration, and ``fairness_quarter_spectra_short`` runs the same traffic
with one integration and one window less. Each is 1 ms shorter and passes in
the simulator and in Verilator. The short stall run reaches every line, branch
and cover point that its long form reached in the same coverage build. The
long fairness run was compared with its data from before the package's
saturating add and lowest-set helpers, and the short run reaches all of it
but the lines that those helpers replaced. Their runs took 675 and 485
processor seconds, against 804 for the long stall run in the same build and
664 for the long fairness run in the coverage run before. The other long runs
(``sink_stall_eng_period``, ``spectra_commit_mid_integration``,
``spectra_ecc``) need their whole length, because the engineering packets and
spectrum integrations they check fall on millisecond ticks. A 4 ms
``sink_stall_eng_period`` saw only two engineering packets and failed.

The top-level coverage build and a run of ``sink_stall_eng_period`` 23
compare as follows (``dv/scripts/runtest.py --sim verilator --coverage`` with
``--opt-fast`` and ``--ungrouped``, three builds side by side).

.. list-table:: Top-level coverage build and ``sink_stall_eng_period`` run
   :header-rows: 1

   * - Fast-path code
     - Build (processor s)
     - Run (processor s)
   * - ``-Og``, files grouped
     - 809
     - 683
   * - ``-Og``, ungrouped, coroutine files at ``-O0``
     - 718
     - 665
   * - ``-O2``, ungrouped, coroutine files at ``-O0``
     - 1,492
     - 615

``-O2`` saves about 10 % of a run but doubles the build, which the
coverage list's top-level runs (about 60 processor minutes) do not pay back,
so the fast path stays at ``-Og``. The top-level build is now ungrouped with
its coroutine files at ``-O0``. ``-O1`` and the ``OPT_SLOW`` and
``OPT_GLOBAL`` settings were not timed.

``make coverage NPROC=4``, with the short variants in place of the long
forms but still with grouped top-level files, passed all 36 runs
(``spectra_realign_moved_grid`` failing as its known issue) in 127.7
processor minutes, 27.5 of them builds, at a load average of 13 to 25. It
reached 99.7 % of lines (4,714 of 4,728), 99.1 % of branches (1,525 of 1,539)
and 308 of 308 cover points and bins. The four spectra runs added since
(``spectra_time_set``, ``spectra_acq_disable``, ``spectra_flush``,
``spectra_realign_moved_grid``) cost 28.7 of those minutes. From that run's
data, with ``unit_ctrl`` and ``unit_rates`` run apart, ``coverage_select.py``
chose 32 runs that reach the same lines, branches and cover points in 100.7 of
the measured processor minutes. It left out the four spectra runs and
``commit_during_pending_report``, and took ``unit_rates`` back in. The
saturated arms that had kept ``unit_ctrl`` and ``unit_rates`` in the list
became the package's saturating add, which leaves no branch point, and the
rest of the list reaches all that ``unit_ctrl`` reaches. The chosen list has
not been run as a whole.
