Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases came from a later reading
of the plan and the requirements. The energy spectra, the burst trigger and
the waveform snapshots each had a review of their own. Each row below is a failing case that held
for the plan, with the fix that the design carries and the test or run that
covers it. Every test runs with ``make test TEST=name``. Tests named
``unit_*`` run a unit testbench, ``proof_*`` the simulation twin of a proof
harness, ``burst_*`` the burst trigger block's testbench (but
``burst_packet_fifo_full``, a top-level test), ``quad_*`` the four instances
with the burst trigger block, and the others the whole instance. A row that
names a proof means its SymbiYosys tasks (``make formal``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 35 12 30 23

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - MIN_RESERVE raised from 16 to 256 while one channel holds every
       unreserved entry: other channels admit under their reserve with no free
       entry, a stale address is reused and two lists cross-link.
     - data corruption
     - Admission needs a free entry and admits above the reserve only while the
       free count exceeds the total unmet reserve.
     - ``unit_sched`` (reserve raise with the buffer full), evbuf proof
   * - Pairing against the latest open: the low-gain channel opens again before
       the saturated high-gain report, so the photon is sent twice.
     - duplicated events
     - Pulses are matched at their opens and each channel keeps one record
       for its event until the second report of the match consumes it.
     - ``highgain_sat_lowgain_ok``, ``pair_flare``, ``unit_pairveto``, pair
       proof
   * - Veto checked at the report point: a second CPD open falls outside the
       window of a saturated event's late report.
     - wrong result
     - A count since each CPD open and a countdown after each open. The verdict
       travels with the event.
     - ``unit_pairveto``, ``veto_long_event``
   * - A pulse that starts in dead time holds the trigger past the dead time
       while LIVE counts, losing about 7 % of events at 200 kcps.
     - target missed
     - The trigger runs through dead time and the channel is live only once
       the trigger is closed.
     - ``unit_trigger``, ``deadtime_extend``, ``flare_200k``
   * - A saturating pulse that starts in dead time gets no hold-off, so its
       ringing opens false events.
     - wrong result
     - Every saturated sample starts or extends the hold-off.
     - ``unit_trigger``, ``sat_in_holdoff``
   * - After an ultrawide event the baseline learns the undershoot and the
       trigger never closes.
     - hang
     - The baseline is gated for NORMAL_DEADTIME after every close. An event
       open for MAX_DURATION is closed by force and the baseline reacquires.
     - ``unit_baseline``, ``unit_trigger``, ``forced_close``
   * - Slot not locked to the frame marker: a reset released at phase 2 gives
       channel 0 the settings and number of channel 2.
     - data corruption
     - Each lane locks to its marker at reset exit and on REALIGN.
     - ``unit_lane_in``, ``frame_lock_phase``
   * - Flush while a packet is on the stream: RESIDENT goes negative and
       admission drops every later event of the channel.
     - accounting mismatch
     - A flush counts the events in the lists and the one dequeued ahead. A
       started packet completes and counts in SENT.
     - ``unit_sched`` (flush with a packet on the stream and TREADY low)
   * - An uncorrectable link error followed by a rebuild with live lists sends
       events twice.
     - data corruption
     - An uncorrectable link or free error empties every list as a flush does,
       then rebuilds.
     - ``unit_evbuf``, ``unit_sched``
   * - The pile-up window ends after the report point, so a second pulse is
       missed.
     - wrong result
     - The report point is the latest of the close, the flat-top sample plus
       the guard, and the veto window.
     - ``unit_trigger``
   * - One STime bit in the event and a 16-entry time FIFO cannot place an
       event behind a 1 s sink stall.
     - wrong result, loss
     - Four STime bits in every event and a 32-packet time FIFO.
     - ``unit_timebase``, ``time_fifo_full``
   * - Engineering packets charged to the event budget starve events at a low
       budget.
     - target missed, starvation
     - The budget covers event packets only.
     - ``unit_sched``, ``fairness_quarter``
   * - The rollover corner case needs 2^24 samples from reset.
     - CI time
     - TIME_SET loads the counter while the block is stopped.
     - ``unit_timebase``, ``time_rollover_pps_event``
   * - Delay-line taps cannot reach recent samples for a rise of 16 or less.
     - wrong result
     - Taps read recent samples from the write-assembly flops.
     - ``unit_shaper`` (every rise 1 to 128 at every schedule phase)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 12 30 23

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - FIXED mode with thresholds below the pedestal keeps the trigger open,
       so the channel never finds an idle sample and can never take a
       corrected commit.
     - hang
     - A channel that finds no idle sample 131,072 sample periods after a
       COMMIT takes the set by force and restarts.
     - ``unit_ctrl``, ``unit_trigger``, ``commit_stuck_channel``
   * - A pulse in dead time leaves its trapezoid in the next accepted event,
       whose energy is then wrong with no flag.
     - wrong result
     - A rising crossing in the shaping response before the open, in dead
       time or not, sets PILED_UP.
     - ``unit_trigger``, ``deadtime_pileup``
   * - With one cycle of lane skew, one reset phase puts a lane a whole sample
       late.
     - wrong result
     - Lane skew is limited to one cycle and the latest marker defines the
       common period.
     - ``unit_lane_in``, ``frame_lock_phase``
   * - An upset in the unprotected shadow set is committed into all three
       active copies.
     - wrong configuration
     - Shadow, pending and active sets are all triplicated, voted and
       scrubbed.
     - ``unit_ctrl`` (upsets in each set, committed before their scrub)
   * - TIME_SET with events in the buffer makes software place them in the
       wrong wrap, and a load backwards makes tags decrease.
     - wrong result
     - TIME_SET is accepted only while the block is stopped with an empty
       buffer, and its carry packet is marked LOAD.
     - ``unit_ctrl``, ``register_access``

Review of the energy spectra
----------------------------

The spectra unit and what it touches were reviewed the same way before the
RTL, from the requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 35 12 30 23

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A channel 6 report reaches admission in the cycle before a swap and
       counts in FLUX for the old integration, but its bank slot comes five
       cycles later, so the increment lands in the new bank. The old spectrum
       is one short of its FLUX increase and the new one one over.
     - wrong count
     - Each report is binned on arrival and tagged with the bank that
       accumulates in its admission cycle. Readout of a bank waits until no
       held report or increment carries its tag.
     - ``spectra_swap_boundary``, ``spectra_flare``, ``unit_spectra``,
       spectra proof
   * - Channel 5 takes a new ENERGY_SHIFT 400 ms into a 1 s integration. Its
       lines appear twice in one spectrum and the packet gives no sign.
     - corrupt spectrum
     - The packet's SETTINGS flag marks a channel that took changed lane
       settings during the integration.
     - ``spectra_commit_mid_integration``, ``unit_spectra``
   * - A spectrum packet is at word 100 when the budget drops to 0. TVALID
       stays low with 417 words to go and time packets pile up until the
       FIFO drops them. An event packet started with one credit at
       LINK_BUDGET 0 hangs the same way.
     - hang
     - A budgeted packet starts only with credits for all of its words and
       then runs without a credit check. The spectrum counter's cap is at
       least 517.
     - ``budget_zero_mid_packet``, ``unit_sched``
   * - A mask commit that acts at a swap makes the readout of the closing
       integration skip channels. A double-bit error found in bank k is
       flagged in the packet of k - 1. Re-enabling spectra during the last
       readout clears the bank being read.
     - data loss
     - Each integration keeps a context latched at its opening swap, and its
       readout and clear use only that. An enable clears only banks that are
       not being read out.
     - ``spectra_commit_mid_integration``, ``spectra_ecc``,
       ``spectra_ecc_corners``, ``spectra_enable_disable``,
       ``spectra_enable_toggle``, ``unit_spectra``
   * - Spectra paid from the event budget. With LINK_BUDGET 25 one 8,272-word
       readout takes 3.3 ms with no events, and seven channels fall below 90 %
       of an equal share.
     - target missed
     - Spectra have a credit counter of their own, filled at SPEC_BUDGET.
     - ``fairness_quarter_spectra``, ``unit_sched``

Review of the burst trigger
---------------------------

The burst trigger block and what it touches in the instance were reviewed
the same way before the RTL. The cases assume K2 = 25 and a background of 100
counts per band and bin on every instance.

.. list-table::
   :header-rows: 1
   :widths: 35 12 30 23

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - CH_THR is lowered on every channel of all four instances and band 0
       rises from 100 to 150 counts a bin, so the first level-4 window after
       it has S = 2,400 against B = 1,600 and all four pass. A bin map
       commit, test-pattern mode with ``live`` set, and a bin map that
       reached the feed only at a spectra swap do the same.
     - false trigger
     - The feed bins with the active bin map, changed in the cycle after
       COMMIT. ``live`` is low in test-pattern mode and for one cycle after a
       channel takes different settings or a commit changes the bin map,
       pairs, CPD mask or veto, so the block restarts that instance.
     - ``quad_commit_thresholds``, ``burst_commit``, and the feed check of
       every top-level test, among them ``spectra_commit_mid_integration``
       (bin map commits) and ``pattern_error_count`` (test-pattern mode)
   * - With TAU 10 and LATCH 8 the first latch still holds 0.78 of the first
       bin's count. An instance whose first bin was 0.5 sigma low has a
       level-9 B about 2,000 counts low, and two instances pass in about a
       third of all restarts.
     - false trigger
     - The average starts from the mean of the first 2^TAU bins, and an
       instance is tested only once that mean is in place and two latches
       have been taken after it.
     - ``burst_warmup``
   * - With HOLDOFF 256 a 60 s burst fires at bin n, the averages stay frozen
       to n + 256, and the block fires again at n + 257, every 4.1 s for as
       long as the new rate lasts.
     - repeated false triggers
     - A trigger freezes the averages only when no trigger came in the 2^TAU
       bins before it. A retrigger starts a hold-off and leaves the averages
       running.
     - ``burst_retrigger``
   * - With LATCH 4 and TAU 4, a burst of 0.5 sigma a bin for 512 bins is
       11 sigma at level 9, but the latch in use has absorbed it and nothing
       fires.
     - missed trigger
     - LATCH must be at least the highest level enabled for tests. A COMMIT
       that breaks the rule is refused with PSLVERR and changes nothing.
     - ``burst_latch_rule``, ``burst_long``
   * - Instance 3 is reset alone ten bins after a trigger. Starting its
       average from a burst bin doubles its B for minutes, while keeping the
       frozen value ends its warm-up on latches with no bin of the new
       history.
     - missed trigger
     - A restart that falls in a frozen pass waits for the first pass that
       is not frozen, and the instance stays out of tests meanwhile.
     - ``burst_restart_in_holdoff``, ``quad_instance_reset``

Review of the waveform snapshots
--------------------------------

The snapshot unit and what it touches were reviewed the same way before the
RTL, from the requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 35 12 30 23

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - PRE 0, LENGTH 1,024 and a FORCE on odd sample F: the record covers
       the words of (F - 1, F) to (F + 1023, F + 1024), 513 words in a
       512-word region. The write of sample F + 1023 lands on the word of
       (F - 1, F), so the packet's first sample is one from 9.1 us later,
       with a clean SECDED check and no flag. About half of all full-length
       records.
     - data corruption
     - Every record starts on an even ring count. When the reference minus
       PRE is odd the record takes one more sample before the reference and
       one fewer after, and the packet carries the PRE used.
     - ``snap_open_each_tap``
   * - Packet 0 of a 1,024-sample record is at word 40 when the sink stalls
       for 100 us and software writes ABORT. Rearming at once rewrites region
       0, so the rest of packet 0 goes out from the new fill under the old
       time code. Without a stall the readout still runs into the write
       pointer.
     - data corruption
     - ABORT and ARM drop the packets not yet on the stream but arm only
       after the packet on the stream has ended. The ring is never written
       while a record is frozen.
     - ``snap_abort_during_readout``
   * - CONTINUOUS with no capture channel enabled: a FORCE is accepted, the
       ring freezes, the record has no packet to send, so the unit never
       rearms and every later candidate is missed until ABORT or reset.
     - hang of the unit
     - A COMMIT of a mode other than OFF with no capture channel enabled is
       refused with PSLVERR and changes nothing, as are odd or out-of-range
       LENGTH and PRE above 512 or above LENGTH.
     - ``snap_refused_commits``

Cases found during design and in reviews of the RTL
---------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 12 30 23

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A CPD open is known only when its rise qualifies, RISE_QUAL - 1
       samples after its open sample, so a report at ``o + VETO_WINDOW``
       misses a CPD that opens at the end of the window.
     - wrong result
     - The report point includes ``o + VETO_WINDOW + RISE_QUAL - 1``.
     - ``unit_trigger`` (report sample against the rule), ``unit_pairveto``
       (verdict before the report)
   * - With RISE_QUAL of 1 or 2 a channel's next event can open while its
       previous report is still in the veto stage's delay line, and the new
       open overwrote the verdict the report was about to read.
     - wrong result
     - Two verdict entries per channel, written at each open and read at
       each report in turn.
     - ``unit_pairveto`` (reopen 1 to 3 samples after a report),
       ``veto_quick_reopen``
   * - TIME_SET loaded the counter one sample period early when the write
       completed at two of the four cycle phases.
     - wrong result
     - The command waits for the port latency before it arms the load.
     - ``unit_timebase``, ``time_rollover_pps_event`` (all four phases)
   * - ACQ_EN was read when a sample reached the trigger's read stage, about
       four sample periods after the ports took it.
     - wrong result
     - Each sample carries the ACQ_EN of its sample period from the input
       stage (see the row on the delay line below).
     - ``eng_period_change``, ``budget_burst_cap``, ``unit_trigger``
   * - A forced apply sent an event that was closed and awaiting its report at
       once, before its flat-top sample, without FORCED.
     - wrong result
     - Such a report carries FORCED.
     - ``unit_trigger``, ``proof_trigger``
   * - A TIME_SET that moved the count back onto the start of the baseline
       block in progress left two open records with one start, and a gate
       matched both.
     - wrong result
     - A block's first sample closes a record still open, and a new block
       lets pass the gates still due for earlier samples (see the row on
       short loads below).
     - ``unit_baseline`` (loads back into and after a block),
       ``time_now_read_phases``
   * - UTC strobes closer than three cycles lost a packet with the time FIFO
       not full, and two drops in one cycle counted once.
     - lost packet
     - The packets of one cycle enter the FIFO together, and the drop count
       is a number.
     - ``unit_timebase``, time-base proof (task ``utc_any``)
   * - The SECDED position table was written out in both the encoder and the
       decoder. A change to one of them alone leaves words that the other
       decodes into wrong data, with no error flagged.
     - data corruption (latent)
     - One table in the package, read by both.
     - ``unit_evbuf``, ``unit_sched``, ``proof_evbuf``
   * - The trigger aligned ACQ_EN to a sample through an 18-tap delay line
       tuned to one read-stage latency and checked only modulo 4. One more
       pipeline stage in the baseline or the shaper would make a CTRL write
       act on the wrong sample period with every check passing.
     - wrong result (latent)
     - The input stage takes ACQ_EN for each sample period and the sample
       carries it through the baseline and the shaper to the trigger, as it
       carries ``valid``. The delay line and its assertion are gone.
     - ``unit_lane_in`` (ACQ_EN changing at every phase),
       ``unit_trigger``, ``acq_disable_open_event``, ``eng_period_change``
   * - Reserved register bits were not specified, so the register tests read
       them through masks and a design that kept written reserved bits would
       pass.
     - missing rule
     - The specification states that reserved bits read 0 and ignore writes.
       The control unit already stored only the named fields.
     - ``unit_ctrl`` (full-width reads after random writes),
       ``register_access``
   * - A forced apply that reports an event before its flat-top sample gave
       an energy the specification left undefined, and one after it took
       the apply sample's trapezoid when the new set's PEAK_DELAY pointed
       there.
     - wrong result
     - The energy is ``T(min(a, o + PEAK_DELAY)) - T(o - 1)`` with the
       event's PEAK_DELAY, shifted and clamped as usual. The pulse stage
       keeps a stored flat-top trapezoid over a strobe in the report cycle.
     - ``unit_trigger`` (forced apply after the flat top with a new
       PEAK_DELAY), ``commit_forced_report``
   * - A TIME_SET that moved the count back by one to three samples onto a
       baseline block start let the late gates of the samples before the
       load mark the new block, put the new block into the record of the
       block that still waited for its last gate, and left it to the gate
       latency whether that block's result was used at the new block start.
     - wrong result
     - Gates are counted per channel and a new block lets pass those due for
       earlier samples. A new block replaces the block it cut. A result is
       used from the first block start ``2^B + 1`` periods or more after the
       block's last sample.
     - ``unit_baseline`` (loads back by one to three samples, once and
       twice within the gate latency), ``time_set_block_start``
   * - The constant-fraction rule of the first specification,
       ``h(n) = g(n - D) * F / 8 - g(n)`` with the first crossing in
       ``[o - W, o + W]``, does not time the edge. With ``D`` = 4, ``F`` = 4 and
       a 34-sample rise, ``h`` stays negative from the edge to past the window,
       so the only crossings are noise before the pulse, and without noise
       every event is NO_CFD.
     - wrong result
     - The bipolar ``b(n) = 8 G(n - D) - F G(n)`` on the fast sum, armed at
       ``-CFD_ARM``, with the latest crossing up to the qualification or else
       the first one after it within the window, never at or before the
       previous report point.
     - ``unit_cfd``, ``cfd_subsample``, ``cfd_no_crossing``
   * - A PAIR_WINDOW longer than the quickest report latency lets the first
       report of a pulse pass the stage before its partner opens, so it goes
       out unpaired and the partner's report goes out too.
     - duplicated events
     - PAIR_WINDOW is at most 15 and every report point is at least
       ``q + 16``.
     - ``pair_unmatched_window_edge``, ``unit_pairveto``
   * - A forced apply reports at once, so its report can reach the pairing
       stage before a partner qualifies within the window. The decision is
       made as the report enters the stage, while the first rule counted
       from the cycle it leaves, and the two disagreed by up to two samples.
     - wrong result
     - An event whose report point lies before the partner's qualification
       sample is not matched.
     - ``unit_pairveto`` (forced reports on both sides of the boundary)
   * - The pairing and veto windows aged only on sample periods with a valid
       lane, so a REALIGN in mid-pulse let PAIR_WINDOW 4 match two opens 52
       samples apart.
     - wrong result
     - Ages step on every change of the sample index, valid or not.
     - ``unit_pairveto`` (window over invalid samples)
   * - The veto verdict of an event reported early by a forced apply was not
       final when the report passed, and a later CPD open could still change
       it.
     - wrong result
     - Such a report takes the verdict that stands at its report point, and
       its countdown ends there.
     - ``pair_partner_lost``, ``unit_pairveto`` (forced reports on every slot)
   * - An open event closed by a forced apply was specified to wait for its
       usual report point, which the ``q + 16`` and ``o + CFD_WINDOW + 1``
       terms can put after the apply, while the trigger reports it at once.
     - model mismatch
     - The specification reports it at once at the apply sample, whose
       samples count in its class, while its timing takes crossings up to the
       sample before.
     - ``cfd_no_crossing``, ``commit_forced_report_energy``
   * - The specification did not say which enable the first boundary waits
       for when ENABLE goes 0 and back to 1 before it, nor what a bank bit
       flip does when it lands in a clear pass, at an increment read after a
       swap, or with a second flip before one read. The model left such runs
       undecided.
     - contradiction
     - The wait is timed from the enable that started it and ENABLE counts
       only at boundaries. The specification gives the code, the cycle of
       every increment read and write and of every clear write, and that a
       read sees all flips since the last write at once. The RTL already
       behaved so.
     - ``spectra_enable_toggle``, ``spectra_ecc_corners``
   * - A relock onto a grid one cycle later shows phase 3 twice, and the
       one-cycle last old period between them had a sample index but no
       period start. The millisecond grid, the engineering period and the
       spectrum lengths left it out, so every boundary after it came one
       sample period late.
     - wrong result
     - A period starts in the cycle after each period end that the sample
       counter takes, whatever phase the frame then shows.
     - ``spectra_realign_moved_grid`` (start, length and swap cycle of both
       integrations)
   * - At a REALIGN the lane input dropped the word that the port took in the
       cycle of the write, one cycle before the command acts (two on a
       delayed lane), and the trigger took the relock's restart on valid
       samples of the old grid still in the channel pipeline. Each relock
       cost every channel one or two live samples, and the live words of a
       spectrum that holds it fell short of the increase of ``LIVE``.
     - wrong result
     - The input keeps the lock for the words in its delay chain, and the
       trigger's request waits for an invalid sample of its slot, so the
       first sample of the new grid takes it.
     - ``spectra_realign_moved_grid`` (live words of both integrations)
