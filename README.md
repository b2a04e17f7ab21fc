# Hawkesbury-DAQ

Hawkesbury-DAQ is a 16-channel, 14-bit, 112.5 MSPS digital pulse processor and
event aggregator for SiPM-read scintillation detectors, written in
SystemVerilog for ASAP7. One instance takes four ADC lanes of four interleaved
channels on one 450 MHz clock, finds and measures pulses, tags them with a
48-bit local time code and sends a rate-capped event stream on a 32-bit
AXI4-Stream behind time, engineering, spectrum and waveform packets. A
snapshot unit (`hdq_snap`) records short waveforms of up to four channels at
one point of the lane pipeline, around a trigger open, a command or a burst
trigger, and sends them as waveform packets. Flight software drives it over
APB4. The four instances of an ASIC feed one burst trigger block
(`hdq_burst`), which counts their events in energy bands, tests windows of 1 to
512 bins against a learned background and sends a trigger back to all four,
each of which queues a burst packet on its own link. The ports and registers
are specified in the Hawkesbury-DAQ interface specification, the RTL is
described in Hawkesbury-DAQ design, and the tests, proofs and planted faults
in Hawkesbury-DAQ verification, all three in `doc/`.

This is version 1.3 of the instance, which its VERSION register reads as
0x00010300. It adds the waveform snapshot unit to release 1.2. The burst
trigger block behaves as in release 1.2, and its VERSION still reads
0x00010200. Its band counters now take their saturating add from a helper
of the shared package, proved equivalent to the old text. Every feature below is built, and the known issues at the end
hold no missing feature, data corruption or hang.

```
 adc lane 0..3 -> input -> baseline -> shaper -> trigger -> pulse/class --+   (x4 lanes)
                   ^ frame lock          (one SRAM  \        |             |
                                          per lane)  +-> CFD timing -------+
 pps, utc -> time base -> time packet FIFO ---------+                       v
                                                    |        dual-gain pairing, veto (16 channels)
 rates, live time -> engineering packet ----------->+                       |
                                                    |                       +------------------+
 energy spectra (two banks a lane, 512 bins a       |                       v                  |
 channel, SECDED) -> spectrum packets ------------->+             admission (reserve,          |
        ^                                           |             share, LFSR drop)            |
        +-------------------------------------------|------------- reports at admission -------+
 lane taps (RAW, BASELINE_SUB, FAST, SHAPED),       |                       |
 opens, burst_trigger -> snapshot unit (ring of     |                       |
 4 x 1,024 samples, SECDED) -> waveform packets --->+                       |
                                                    v                       |
                       AXI4-Stream <- serializer <- scheduler <- event buffer (4,096 x 64
                                                    time > eng >           + SECDED,
                                                    spectra > waveform >   per-channel lists)
                                                    round robin,
                                                    three word budgets
 APB4 -> control (shadow, commit per channel, commands, status, irq) -> one configuration struct
 reports at admission, bin, live -> burst_feed        burst_trigger -> burst packet in the time FIFO

 burst trigger block, one per ASIC:
 burst_feed x4 -> count (4 instances x 4 bands, base bins) -> engine, one pass a bin:
                  averages and latches -> windows, levels 0 to 9 -> test (S - B, squarer,
                  K2 x B, coincidence, hold-off) -> burst_trigger to the four instances, irq
 APB4 -> control (shadow, commit at a bin boundary, three copies with scrub, record, counters)
```

## Running it

```
make test TEST=normal_each_channel SEED=1
```

| Target | What it does |
|---|---|
| `make test TEST=name SEED=n` | one test on the simulator (`unit_<unit>` for a unit testbench). `SIM=verilator` runs it in Verilator, and `GATE=1` on the netlist of the last `make synth` |
| `make test` | the CI list in `dv/tests/ci.list`, in parallel, ending with `N passed, N failed`. `PIN=1` holds each job to a core of its own, on a machine that runs nothing else |
| `make model-test` | the reference model's own tests (pytest in `dv/model`), which fail if pytest is missing or collects no test |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make coverage` | the CI list less the runs of `dv/tests/coverage_skip.list` (each with its reason), in Verilator with line, branch and functional coverage, with the exclusions and their reasons |
| `make mutants` | the planted faults of `dv/mutants/mutants.csv` against their tests |
| `make synth` | synthesis of `hdq_top` at the slow corner, with area and slack. `TOP=hdq_burst` synthesizes the burst trigger block |
| `make pnr` | layout to GDS from the synthesized netlist, then the equivalence check. `TOP=hdq_burst` does the same for the burst trigger block |

`.ci/run` installs what the flow needs (pytest among it) and starts the test
command above, lint, elab, the model's tests, the coverage run and the proofs
together, the tests once the test command above is over, and the mutants
once the tests and the coverage run are over. Every step draws from one pool of core slots, one slot a core, so
the steps never run more jobs than there are cores. The verification plan's
CI time section describes the pool. The README of `tools/` names the tool
that runs each step, with its version.

## Features

Each feature below is built and tested by the tests that Hawkesbury-DAQ
verification names. The runs that do not pass are listed under Known issues.

- Four ADC lanes of four interleaved channels, locked to their frame markers
  at reset and on REALIGN, with up to one cycle of lane skew, saturation
  flags, polarity, offset trim and a test-pattern checker.
- A gated block-average baseline per channel, frozen through pulses, dead
  time, hold-off and the undershoot guard, with slew-limited recovery and
  reacquisition after a forced close.
- A pole-zero trapezoidal shaper in exact integer arithmetic (rise 1 to 128,
  flat top 0 to 128, one 256 x 128 RAM and one multiplier per lane) and a
  fast filter for the trigger.
- A Schmitt trigger in FIXED and BASELINE_SUB modes with rise and fall
  qualification, running through dead time, the normal dead time, the
  saturation hold-off, MAX_DURATION forced close, and the live-time count.
- The three classes (normal, ultrawide, saturated) of Table 1 in section 3.2
  of the reference document, "The SiPM Array Data Acquisition Algorithm
  Applied to the GECAM Satellite Payload", with energy, compressed energy and
  duration, the piled-up flag (including pulses in dead time) and a report
  point that covers the veto window.
- Constant-fraction timing with a 1/16-sample fraction: an armed crossing
  of the bipolar signal formed from the fast sum and its delayed copy, with
  programmable delay, fraction, window and arming level, interpolated by one
  pipelined restoring divider per lane, and a flag for events without a
  crossing. On pulses shaped like the reference document's the target of
  1/16 sample for every event is missed at every height. In Poisson
  arrivals at 200 kcps a channel, at the recommended settings (CFD_DELAY 3,
  CFD_ARM 256), about 80 % of the timed events lie within 1/16 sample of the
  median delay, while an event on an earlier pulse's undershoot can be off by
  up to 28 samples and 6 to 7 % of the events get no sub-sample time (see
  Known issues).
- Dual-gain pairing of up to eight high- and low-gain channel pairs, matched
  at their opens, keeping the low gain when the high gain saturated, with
  the other report absorbed and counted in MERGED.
- The anticoincidence veto against CPD channels, flagging or discarding.
- A 48-bit time base as STime and PTime with carry packets, PPS latch with
  fraction, PPS-to-PPS count, UTC capture of strobes in any cycle, a 32-packet
  time FIFO that counts every dropped packet, and TIME_SET while stopped.
- Admission with a guaranteed reserve per channel, a share and an LFSR-driven
  random drop, into a 4,096-entry SECDED buffer with one linked list per
  channel, flush and free-list rebuild.
- A scheduler that sends time packets, then engineering packets, then
  spectrum packets, then waveform packets, then events in round robin, on a
  32-bit AXI4-Stream, one word a cycle back to back. Event, spectrum and
  waveform packets are paid from three word budgets (LINK_BUDGET, SPEC_BUDGET
  and WAVE_BUDGET), each packet whole before its first word, so a budget
  lowered to 0 never stalls a packet that has started.
- Energy spectra: a 512-bin histogram of every channel's reports (underflow,
  508 energy bins with a per-channel offset and shift, overflow, ULTRAWIDE and
  SATURATED), counted exactly as FLUX counts, in two SECDED-protected banks a
  lane that swap on the millisecond grid every SPEC_PERIOD. Each integration
  keeps its own mask, bin map, start time, length, live time and flags, a swap
  is deferred and counted while the sink is slow, and each closed integration
  is sent as one 517-word packet a channel.
- Waveform snapshots of up to four capture channels, any channel each, at
  one of four lane taps (RAW, BASELINE_SUB, FAST and SHAPED), every sample
  labelled with the sample period in which it entered the lane. The unit
  keeps the latest 1,024 samples of each capture channel in a ring held in
  one SECDED-protected RAM. A record of 2 to 1,024 samples with up to 512
  before its reference is taken around a trigger open of a masked channel
  (with a prescale of one in N), a SNAP_FORCE command or a burst trigger
  pulse, always starting on an even sample, in SINGLE or CONTINUOUS mode.
  Each record is sent as one packet of `5 + LENGTH / 2` words per capture
  channel, read out through a copy of the spectra's read and decode stage
  and paid from a credit counter of its own (WAVE_BUDGET, WAVE_BURST). The
  packet's status word flags upsets, invalid samples, test pattern, REALIGN,
  settings changes and TIME_SET inside the record. A COMMIT whose snapshot settings break the record rules
  is refused with PSLVERR and changes nothing.
- Per-channel FLUX, LOST, SENT, RESIDENT, LIVE and class counters with a
  consistent group read, and engineering packets on a programmable period.
- An APB4 register file with shadow, commit per channel at its first idle
  sample, a commit time-out, commands, status and an interrupt.
- Shadow, pending and active configuration and IRQ_MASK held in three
  copies each, with a majority vote on every bit and a scrubber that corrects
  and counts upsets.
- A burst feed of every report that counts in FLUX, with its slot, VETO flag
  and spectrum bin from the active bin map, and a `live` bit that drops with
  acquisition, lock, a lane's valid, test-pattern mode and for one cycle after
  every change of what the feed counts. A burst trigger on the port is
  counted and, with BURST_EN, queued as a three-word burst packet in the time
  packet FIFO with the time code of its arrival.
- The burst trigger block: 16 saturating band counters on base bins of 4,096
  to 2^23 cycles with channel masks, band edges and EXCLUDE_VETO, windows of
  2^t bins for levels 0 to 9 from one half sum a level, a 16.16 running
  average per instance and band that starts from the mean of its first 2^TAU
  bins, latches on the global bin grid, the test `S - B >= MIN_EXCESS` and
  `16 (S - B)^2 >= K2(t) B` on one pipelined squarer and one K2 x B
  multiplier, MIN_DETECTORS coincidence over four ranges, hold-off, freeze
  only for a trigger with none in the 2^TAU bins before it, restarts on live
  gaps deferred past a freeze, the LATCH rule on COMMIT, and settings,
  CTRL.ENABLE, IRQ_MASK and the commit-pending flag in three copies with
  scrub.

## Measured results

Every figure below was measured with the make target named in its row, on
the RTL and constraints of this commit. The test, proof, fault and coverage
figures come from the `.ci/run` given below.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Area of the instance, cells plus macros | at most 0.2 mm² | 0.1355 mm² (72,934 µm² logic, 62,519 µm² macros, 452,376 cells) | `make synth` |
| Clock of the instance, slow corner, after synthesis | 450 MHz (2.222 ns) | setup slack +88 ps by the layout estimate, +44 ps with ideal clocks, both after the constraints' 50 ps setup uncertainty | `make synth` |
| Layout of the whole instance, slow (WC) and fast (BC) corners | every net routed, no router DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | 0 unrouted nets and 0 router DRC violations. Setup +223.1 ps (WC) and +757.0 ps (BC), hold +27.7 ps (WC) and +8.2 ps (BC), all after a clock uncertainty of 50 ps for setup and 20 ps for hold, with every input driven by a BUFx4 and every output loaded with 4 fF. 515,000 standard cells after repair (fill cells not counted) on a 440 µm square die, 74 % of the core. Routed netlist proved equivalent to the RTL, with the RTL's open values left free and the 21 macros compared at their pins | `make pnr` |
| Instance's synthesized netlist from unknown values | one top-level test passes, control outputs known after reset | snap_force_raw passes bit-exact with the model (20 waveform packets), tvalid, tlast, pready, pslverr, irq and the burst feed's live and lane valid bits known on all 30,611 edges after reset. snap_prescale_numbering also passes on the netlist, outputs known on 184,690 edges | `make test GATE=1 TEST=snap_force_raw SEED=122`, `make test GATE=1 TEST=snap_prescale_numbering SEED=136` |
| Area of the burst trigger block | none set (the 0.2 mm² target is the instance's) | 0.0075 mm² (7,511 µm² logic, no macros, 43,640 cells) | `make synth TOP=hdq_burst` |
| Clock of the burst trigger block, slow corner, after synthesis | 450 MHz (2.222 ns) | setup slack +28 ps by the layout estimate, +147 ps with ideal clocks, both after the 50 ps setup uncertainty | `make synth TOP=hdq_burst` |
| Layout of the burst trigger block, WC and BC | as for the instance | 0 unrouted nets and 0 router DRC violations. Setup +665.5 ps (WC) and +970.5 ps (BC), hold +42.1 ps (WC) and +9.0 ps (BC), under the same uncertainty, driving cell and loads as the instance. 51,991 standard cells after repair (fill cells not counted) on a 116 µm square die, 64.8 % of the core. Routed netlist proved equivalent to the RTL, with the RTL's open values left free | `make pnr TOP=hdq_burst` |
| Burst trigger block's synthesized netlist from unknown values | one burst test passes, control outputs known after reset | burst_short passes bit-exact with the model (one trigger over 129 bins), trigger valid, pready, pslverr and irq known on all 533,441 edges after reset | `make test GATE=1 TOP=hdq_burst TEST=burst_short SEED=1` |
| Burst at ADC level, two of four instances | every stream's burst packet and events bit-exact with the models | the block fires on the burst, and all four streams, feeds and the block's record match the instance and block models | `make test TEST=quad_burst SEED=1` |
| Throughput, 200 kcps on 16 channels for 20 ms | no loss outside recorded dead time, LIVE within 0.1 % of the model | 33,938 events bit-exact with the model, every one of 32,787 pulses started in live time sent, every LIVE read within 0.1 % | `make test TEST=flare_200k SEED=26` |
| Throughput with spectra on (1 ms integrations) | as above, and every spectrum equal to its FLUX increase | 32,367 events and 64 spectrum packets bit-exact with the model, every one of 31,118 pulses started in live time sent, every LIVE read within 0.1 %, spectrum totals equal to FLUX on every channel | `make test TEST=flare_200k_spectra SEED=101` |
| Pile-up, fitted width of one line at 132 kcps (channels 0 to 7) against 18 kcps (channels 8 to 15), 20 ms of Poisson arrivals | at most 10 % wider | 1.093 times: sigma 254.0 on a line at 12,546 (12,882 events) against 232.4 at 12,523 (2,693 events), in units of the reported energy. The line is 662 keV at 2 ADC counts a keV, so its pulses peak 1,324 counts above a 1,000-count pedestal, with a Gaussian intrinsic spread of 3 % FWHM (sigma 1.27 %) and white Gaussian noise of 2 counts rms on every sample. A pulse rises and decays with time constants of 150 ns and 600 ns, peaks at 277 ns and has an undershoot of 3.4 % of its peak, deepest at 2.8 µs and back within a tenth of that by 4.1 µs. Every setting is at its reset value (BASELINE_SUB, RISE 32, FLAT 16, CH_PZ.M 0 so no pole-zero correction, PEAK_DELAY 40, ENERGY_SHIFT 6, FAST_SHIFT 2, thresholds 40 and 64, NORMAL_DEADTIME 450). Each sigma is that of a Gaussian fitted to the energies of all NORMAL events, piled-up ones included, by clipping at 2.5 sigma around the mean until it settles, scaled up by 1/sqrt(0.9476) for the cut | `make test TEST=pileup_132k SEED=27` |
| Fairness, budget at a quarter of the offer, one channel at 10x | every backlogged channel at least 90 % of an equal share per 1 ms window, no time packet dropped, FLUX - LOST = SENT | lowest share 0.960 over 4 windows, no time packet dropped, FLUX - LOST = SENT on every channel | `make test TEST=fairness_quarter SEED=28` |
| Fairness with spectra on (1 ms integrations, SPEC_BUDGET 150) | as above | lowest share 0.960 over 4 windows, no time packet dropped, every spectrum packet bit-exact with the model | `make test TEST=fairness_quarter_spectra SEED=99` |
| Fairness with CONTINUOUS snapshots of four channels (LENGTH 256, WAVE_BUDGET 300) | as above, and every waveform packet bit-exact with the model | lowest share 0.960 over 4 windows, 1,623 events and every waveform packet bit-exact with the model, no time packet dropped | `make test TEST=fairness_quarter_snapshots SEED=111` |
| Timing, pulses of the reference document's shape (34-sample straight edge) of 200 to 15,000 counts over pedestals of 1,000 to 1,500, in Poisson arrivals at 200 kcps a channel (562.5 samples apart on average), 100 a channel, at random sub-sample arrivals, no noise, recommended settings (CFD_DELAY 3, CFD_ARM 256) | every event's tag minus arrival within 1/16 sample (0.0625) of its mean | missed (see Known issues). Worst deviation from the run's mean delay over seeds 1 to 4, by height: 18.18 to 27.73 samples under 400 counts, 13.62 to 24.45 at 400 to 700, 7.90 to 20.13 at 700 to 2,000, 1.68 to 4.87 from 2,000. 600 to 636 of 742 to 784 timed events a run (80 to 81 %) within 1/16 sample of the median delay. 53 to 58 of 800 to 837 events a run (6.3 to 7.2 %, up to 462 counts) NO_CFD. Walk 0.70 to 1.28. No event is flagged piled up, so these are the figures of every timed event and of the events not flagged alike. 821 to 851 of the 1,600 pulses a run make an event, and the 9 to 21 events a run that merge two pulses are left out | `make test TEST=cfd_reference_poisson_tuned SEED=n`, n = 1 to 4 |
| Timing, the same pulses 600 to 1,800 samples apart (the i-th of each channel at 1,200 i + U(0, 600) samples), each after the undershoot of the one before has ended, recommended settings | as above | missed. Worst over seeds 1 to 16 by height: 0.0637 to 0.4539 under 400 counts, 0.0498 to 0.2240 at 400 to 700, 0.0416 to 0.0778 at 700 to 2,000, 0.0324 to 0.0394 from 2,000. 15 to 28 of 320 events a run (4.7 to 8.8 %, up to 271 counts) NO_CFD. Walk at most 0.0175 | `make test TEST=cfd_reference_spaced_tuned SEED=n`, n = 1 to 16 |
| Timing, the pulses 600 to 1,800 samples apart at the reset settings (CFD_DELAY 4, CFD_ARM 512) | as above | missed. Worst over seeds 1 to 16 by height: 0.0257 to 0.0801 under 400 counts (5 to 14 timed events a run), 0.0493 to 0.2250 at 400 to 700, 0.0435 to 0.1039 at 700 to 2,000, 0.0317 to 0.0418 from 2,000. 32 to 59 of 320 events a run (10.0 to 18.4 %, up to 362 counts) NO_CFD. Walk at most 0.0144 | `make test TEST=cfd_reference_spaced SEED=n`, n = 1 to 16 |
| Timing, the same pulses 1,200 samples apart on each channel (with 50 samples between channels), so that the baseline has settled before every pulse, recommended settings | as above | missed. Worst over seeds 1 to 4 by height: 0.0787 to 0.1001 under 400 counts, 0.0502 to 0.0673 at 400 to 700, 0.0411 to 0.0577 at 700 to 2,000, 0.0333 to 0.0385 from 2,000. 16 to 22 of 320 events a run (5.0 to 6.9 %, up to 264 counts) NO_CFD. Walk at most 0.0118 | `make test TEST=cfd_reference_shape_tuned SEED=n`, n = 1 to 4 |
| Timing, the pulses 1,200 samples apart at the reset settings | as above | missed. Worst over seeds 1 to 4 by height: 0.0720 to 0.0822 under 400 counts (7 to 9 timed events a run), 0.0452 to 0.0934 at 400 to 700, 0.0407 to 0.0661 at 700 to 2,000, 0.0316 to 0.0374 from 2,000. 41 to 50 of 320 events a run (12.8 to 15.6 %, up to 354 counts) NO_CFD. Walk at most 0.0113 | `make test TEST=cfd_reference_shape SEED=n`, n = 1 to 4 |
| Timing, the testbench's double-exponential pulses (150 ns rise constant) of 200 to 15,000 counts at random sub-sample arrivals, no noise | as above | missed on some seeds (see Known issues). Reset settings over seeds 1 to 12 and 62: worst 0.0551 to 0.0674, met on 9 of 13 seeds. CFD_DELAY 3 and CFD_ARM 256: worst 0.0490 to 0.0647, met on 11 of 13. Every event timed, walk at most 0.0054, rms 0.019 on every run | `make test TEST=cfd_subsample SEED=n`, `make test TEST=cfd_subsample_tuned SEED=n` |
| Timing with 2-count noise | reported | rms 0.045 sample against the arrivals, bit-exact with the model | `make test TEST=cfd_subsample_noisy SEED=63` |
| Tests of the CI list (top-level, burst trigger block, four instances, unit and proof harness runs) | all pass | 171 passed and 24 known issues (the timing runs of Known issues, each failing only the checks its row names) of 195 runs | `make test` |
| Proofs (event buffer at 4 and 8 entries, scheduler at 4, 8 and 16 channels, time base, classifier hold-off, pairing, spectra, burst counting, windows, hold-off and pass bound, snapshot unit on a small ring) | all pass, unbounded where the block has it | 28 tasks passed, unbounded or bounded as `doc/verification.rst` states for each | `make formal` |
| Planted faults, one-line deliberate test bugs | every one caught or proved equivalent, at most two waived | 61 rows: 54 killed, 5 proved equivalent (m027, m066, m067, m069, m070), 2 waived (m025, m061) | `make mutants` |
| Line and branch coverage, functional coverage | 90 % of lines and branches, every cover point reached | 99.7 % of lines (5,841 of 5,859) and 99.2 % of branches (1,907 of 1,922), 366 of 369 cover points and bins, the other 3 listed as unreached with their reason | `make coverage` |

`.ci/run` on a clean clone of commit f7dada2 with HOME unset, held to six
cores of the 8-core machine (`taskset -c 2-7`), passed every step in 31.4
minutes with 156.9 minutes of processor time, while a second run of the same
commit held the other two cores (under Known issues). The later commits
change documents, and one moves the admission unit's unused margin add
beside the assertion that reads it. Synthesis of that commit writes the
same netlist as the one laid out, and the 25 scheduler and link runs pass on
it. The burst trigger block's RTL and shared package are
as in its last layout, so its figures stand.

| Step (`taskset -c 2-7 env -u HOME CI=true bash .ci/run`) | Result | Wall (min) | Processor (min) |
|---|---|---|---|
| readme | PASS | 0.1 | 0.1 |
| lint | PASS | 0.6 | 0.5 |
| elab | PASS | 0.1 | 0.0 |
| model-test | PASS | 0.3 | 0.3 |
| test (195 runs) | PASS | 24.9 | 50.6 |
| coverage (67 runs) | PASS | 22.5 | 85.0 |
| formal (28 tasks) | PASS | 19.8 | 12.3 |
| mutants (61 rows) | PASS | 6.3 | 8.1 |
| all steps, six cores | | 31.4 | 156.9 |

## Known issues

- `.ci/run` misses the aim of at most 60 minutes on 2 cores. The run of
  commit f7dada2 held to two cores (`taskset -c 0,1`, beside the six-core
  run for its first half hour) passed every step in 76.4 minutes with 146.8
  minutes of processor time: the test step 69.0 minutes wall and 46.1
  processor minutes, coverage 42.9 and 81.3, proofs 57.5 and 10.1, and
  faults 8.4 processor minutes. At two cores the processor time alone needs
  73 minutes, so the aim needs the runs themselves shorter, not a better
  packing. Two earlier attempts went after the cost: the first took the
  testbench out of Verilator's line coverage, flipped the settings copies
  with nonblocking writes and compiled the burst coroutines at -O0; the
  second added short forms of two long coverage runs, left the top-level
  Verilator build ungrouped and chose the coverage list again. The steps
  share one pool of core slots with every run held to one core. The coverage
  runs of the top-level testbench are still most of the cost, and shorter
  scenarios for its longest runs (`spectra_sink_stall_short`,
  `sink_stall_eng_period`, `spectra_commit_mid_integration`, `spectra_ecc`)
  are the next step.
- The timing target of 1/16 sample for every event is missed on pulses
  shaped like the reference document's (a 34-sample straight edge), at both
  settings tried and at every spacing tried. The timing rows of Measured
  results give the figures. In Poisson arrivals at 200 kcps a channel at the
  recommended CFD_DELAY 3 and CFD_ARM 256 (`make test
  TEST=cfd_reference_poisson_tuned SEED=n`, n = 1 to 4), 80 to 81 % of the
  timed events lie within 1/16 sample of the median delay, but the worst
  event of a run is 18.2 to 27.7 samples off, and still 1.7 to 4.9 samples
  from 2,000 counts. 6.3 to 7.2 % of the events get no sub-sample time
  (NO_CFD, up to 462 counts), and the walk is 0.70 to 1.28 sample. With
  every pulse 600 to 1,800 samples apart, after the undershoot before it
  (`make test TEST=cfd_reference_spaced_tuned SEED=n`, n = 1 to 16), the
  worst is 0.4539 sample under 400 counts, 0.2240 at 400 to 700 counts and
  0.0778 at 700 to 2,000 counts. Only far apart, on a settled baseline, does
  the worst stay at 0.1001 sample. Every event time is the one that the
  specification's arithmetic gives, so the specified algorithm falls short,
  not its RTL.

  The tag moves by `34|c|/A` samples when `y` sits `c` counts off under a
  pulse of height `A`, because the offset moves `b` by `16c` (F = 4, S = 2)
  while on the straight edge `b` rises by only `16A/34` a sample. The pulse
  before leaves such an offset: its undershoot, hundreds of counts deep on
  large pulses, and a baseline a few counts off where the first samples of
  its edge entered the baseline's block average before its rise run gated
  it. In the worst event of seed 4 of `cfd_reference_spaced_tuned` that
  block, from a 281-count pulse, is still among the eight averaged 735
  samples later, and `y` reads -3 under a 220-count pulse, which gives 0.46
  sample against the 0.4539 seen. The worst of seed 2 of
  `cfd_reference_poisson_tuned` has `y` at -377 under a 331-count pulse on
  the undershoot of an 11,922-count one 331 samples earlier, and comes 27.7
  samples late. On a settled baseline the ADC's rounding alone moves the
  crossing of a pulse of a few hundred counts by about a tenth of a sample
  (0.1210 at 410 counts in seed 11 of `cfd_reference_spaced`), and the
  smallest pulses never bring `b` below -CFD_ARM.

  No event of the Poisson runs is flagged piled up. A pulse of this shape of
  200 counts or more keeps `f` above THR_LO for over 120 samples, longer
  than the pile-up window of 88 samples before the open and 48 after it, so
  no other rising crossing can fall inside the window, and the flag does not
  mark events on an earlier pulse's tail or undershoot. The timing check
  counts the 9 to 21 events a run that merge two pulses (another arrival on
  the edge before their own or before their crossing) and leaves them out of
  the figures, since their tag times neither pulse alone.

  We recommend CFD_DELAY 3 and CFD_ARM 256 for such pulses. They leave
  fewer than half as many events without a sub-sample time and have the
  lower worst deviation at 700 to 2,000 counts (0.0577 against 0.0661 far
  apart, 0.0778 against 0.1039 at 600 to 1,800 samples), and from 2,000
  counts the two settings are alike. The price is a higher worst deviation
  under 400 counts, where they time pulses that the reset values leave
  without a sub-sample time. The reset values stay as they are in this
  release, so software writes the recommended ones. On the double-exponential
  pulses the reset values miss on seeds 4, 7, 9 and 10 (worst 0.0674) and the
  tuned values on seeds 2 and 10 (worst 0.0647), one event on a pulse of 204
  to 274 counts in each. The 24 failing timing runs of `dv/tests/ci.list`, and
  seeds 5 to 16 of the spaced tests and 3 and 4 of the Poisson test, are
  listed in `dv/tests/known_issues.list` against their check `cfd_timing`
  (the Poisson runs against `cfd_timing` and `cfd_walk` together), so any
  other failure of them fails `make test`.
- Planted fault m025 is waived (`dv/mutants/waivers.list`). It is equivalent
  by reading. In its equivalence proof every partition but the rates bank's
  188-word shift register was proved, and that one did not finish.
- Planted fault m061 is waived too, which uses the second and last waiver. It
  takes the snapshot's reference time one cycle late, in a cycle in which the
  readout never reads the header, so it is equivalent by reading. No proof of
  it was run on the whole snapshot unit.
- Planted faults m066, m067, m069 and m070 change reset values that are
  loaded again before they are read. No test can see them, and each is
  proved equivalent by a SymbiYosys job on its mutated copy
  (`dv/mutants/<id>_equivalence.sby`), which shows that the changed register
  is never read before it is loaded. This is a proof of that lemma, not an
  equivalence check of the two designs. Equivalence checks of m066 and m067
  with eqy and with the team's equivalence checker did not finish. The m069
  proof assumes that the active prescale keeps its reset value up to the
  first prescale start from control, which is not proved. The m070 proof
  covers control alone, and that the snapshot unit reads the prescale only
  with its start pulse is by reading.
- The proofs run at small sizes: the event buffer at 4 and 8 entries (the
  induction at 16 entries did not finish in 25 minutes), with no SECDED
  errors injected, whose paths are checked in `unit_evbuf` only. The
  scheduler proof covers the round robin and the waveform credit counter,
  and the bound at the stream,
  once time and engineering packets have drained, is measured by `unit_sched`
  and `fairness_quarter`, not proved. One time-base task is bounded at depth
  44. The classifier proof's cover task uses a partner reach of 2 samples.
  The spectra proof builds one lane of 2 or 4 slots with 4 or 8 bins and
  keeps counts at 3 or below. It checks neither the live-samples word nor
  UNCORRECTABLE, injects no bit flips and resets only at the start. Those
  are checked in simulation only (`unit_spectra`, `proof_spectra`,
  `spectra_ecc`, `spectra_ecc_corners`, `spectra_live_boundary`). The event
  and spectrum credit counters are instances of the same module with a fixed
  packet length, and only the waveform instance is in the proof.
- The scheduler's priority order, and the rule that a started packet runs to
  its end at one word a cycle, are checked by the assertions of `hdq_sched`
  and by `unit_sched`, not proved. A waveform packet of 517 words and a
  packet started over a lowered cap lie past the proof's cover depth, so only
  the simulation twin `proof_sched` reaches them.
- The snapshot proof on a small ring is bounded at depth 60 from reset. An
  unbounded attempt by property directed reachability did not finish in 20
  minutes. The random twin `proof_snap` runs the same properties for 400,000
  cycles.
- The pairing stage ORs the enabled pairs into its per-channel view. A
  channel named in two enabled pairs, which the PAIR write check refuses and
  only an uncorrected double upset of the configuration could produce, would
  merge partners. Only a simulation assertion catches it.
- INVERT and TRIM act one sample after the restart that a change of them
  causes, so the first sample of the restarted history still has the old
  trim. The specification states this timing.
- The scrub index, the correction counter and IRQ_STATUS of the instance's
  triplicated configuration are single copies.
- Hold slack at the fast corner is +8.2 ps after layout of the instance and
  +9.0 ps for the burst trigger block, on top of the 20 ps hold uncertainty
  of the constraints. Layout repairs hold to a margin of 10 ps
  (`HOLD_SLACK_MARGIN` in the layout settings), and routing takes a little of
  it back. The uncertainty, the BUFx4 driving cell and
  the 4 fF loads are the project's own estimate of what the ASIC gives the
  instance's ports, and the ASIC's own figures must replace them.
- Synthesis moves the ideal-clock slack of paths that an RTL change does not
  touch by up to about 100 ps, because it spends the slack it finds on area.
  On this RTL the worst path after synthesis has +44 ps (`make synth`), from
  the admission unit's pending loss counts into its margin rows, and the
  next are the event buffer's check bits (+71 ps) and the spectra's live time
  (+75 ps). A later change elsewhere can bring one of them back under zero.
- The burst proofs leave free the test verdicts, the averages, the latches
  and the record, and prove the windows at levels 0 to 3 only. They rest on
  assumptions about when settings change (at a boundary or while disabled)
  that no proof of `hdq_burst_ctrl` backs. The squarer, the multiplier, the
  significance test, warm-up, restarts and freeze are checked by the block's
  tests against its model, not proved.
- The specification bounds the cycle in which the burst block's scrubber
  counts a corrected word (within 98 cycles of the upset) but does not fix
  it, since it gives neither the scrubber's place after reset nor the cycles
  from a scrub to its count. `burst_config_upset` therefore takes each
  correction's cycle from `irq` and checks it against the bound, and an
  upset whose word a write, COMMIT or boundary loads within those cycles may
  be counted or not, unless an earlier correction of the word shows which.
  The instance's upset test likewise checks its corrections two scrub rounds
  after each upset, not at a fixed cycle.
- TRIGGERS and SATURATED_BINS are not run to their top values, nor does the
  bin number wrap, since each needs over 10^13 cycles.
- The four-instance tests run one seed each, two for `quad_burst`, and the
  coverage run leaves them out.
- The instance's per-channel commit-pending flags and its commit time-out
  timer are single flops, so an upset of a pending flag can leave a channel on
  its old settings. Three copies would put a vote in front of the apply
  enables of about 11,000 flops. The instance's IRQ_MASK and the burst trigger
  block's commit-pending flag, CTRL.ENABLE and IRQ_MASK are held in three
  copies, and the burst block's scrub index, IRQ_STATUS and counters are
  single flops.
- The specification does not fix the cycle in which the readout reads a bin,
  only that it comes after the bank's last increment and before the bin's
  word goes out. A bank bit flip that lands while its own packet is being read
  out may therefore be found or not, and the model takes the readout's reads
  from the testbench's log of the RAM port. The other bank accesses have their
  cycles specified, and the model predicts them. The model checks each logged
  read against the specified span, after the bank's last increment write and
  before the bin's word is presented. A read that a stall inside its packet
  hides on either side of that word cannot be placed from the packet log and
  fails as undecided.
- The spectra corner tests time their bit flips from the RAM port and the
  holding registers of the spectra unit, so they run on the RTL only, as the
  other upset tests (`snap_ecc` among them) do.
- Each record flag of the snapshot unit keeps the last two runs of its
  source. A flag can therefore be lost when two further runs of the same
  source fall between the end of the record's window and the freeze, a span
  of a few cycles.
- Across a REALIGN onto a moved grid the lane tap's slot assertion rests for
  12 cycles after the move. `snap_realign_short_period` records across such
  a REALIGN, but the specification leaves open the words of the samples
  near it, and no test checks them. Where a relock leaves a slot no invalid
  sample, the shaper can take the lock's restart on one of the last old
  samples still in flight, which only the SHAPED tap could show inside those
  words. This is reasoned and not run.
- A commit restart raised in the cycle of the lock rise goes to the trigger
  at once, as any commit restart does. No test times a take to that cycle,
  so this case is reasoned and not run.
- Two snapshot cases near a relock that cuts the last old period `D` to `k`
  cycles depart from the specification. They were found by reading the RTL
  and are not run. A burst in the cycles M(D) + k to M(D) + 3 is decided in
  `D`, so a burst record's reference time is one sample period below the
  time of the burst packet, which the time base gives as `D + 1`. An open of the old
  grid still in flight when `D` is cut, on a slot that the cut period no
  longer decides, is decided one period later than the specification gives,
  with a reference one sample later.
- Before the first lock no sample period has started, and the snapshot unit
  places an arming, a FORCE or the end of a SINGLE record made then in
  period 1, where the specification gives period 0. With PRE 0 an ARM and a
  FORCE before the lock give a FORCE that is missed instead of accepted.
  This is reasoned from the RTL and not run.
- A relock restarts the baseline and shaper of the channels on slot `c - 1`
  (`c` the length of the last old period) at sample `N0 - 1`, and drops the
  baseline block result due there, as the specification says. The model
  restarts every channel at `N0`, so it still uses that result, and after
  any restart it takes the newest decided `b`, including results of blocks
  that ended before the restart, where the RTL holds the level in use.
  `realign_skew_change` seed 30 shows a level one count apart on channel 3
  and on channel 6 after two of its relocks, and passes because no check
  reads the baseline there and no event moves. The Baseline section of the
  specification still reads as if such a result were used once due, and its
  settle count of `2k + m` samples since the restart is one sample early for
  the channels whose restart sample is invalid, since the shaper counts from
  the first valid sample. These were found by reading the RTL against the
  specification and are not fixed.
- The model places an event's report point, dead-time end and duration by
  sample index, where the RTL counts valid samples, as the specification does
  for dead times and durations. Invalid samples between the open and any of
  these would therefore be predicted wrongly. This is reasoned from the code
  and not run. The flat-top sample and the end of the pile-up window are
  counted in valid samples in both, and `gap_energy` checks the flat-top
  sample. No test places a crossing at the end of a pile-up window that
  holds invalid samples.
- The model fixes a channel's dead-time end at the close with the
  NORMAL_DEADTIME in force then, where the specification and the RTL
  compare the event's age with the value in force at each sample. A larger
  NORMAL_DEADTIME taken after a close would therefore be predicted wrongly.
  No test raises NORMAL_DEADTIME under traffic.
- The pile-up figure is measured on the testbench's double-exponential
  pulses, which peak at 277 ns, not on the straight-edge shape of the
  reference document that the timing rows use. No pile-up figure was
  measured on that shape.
- `rtl/hdq_ctrl_config.sv` holds about 890 lines of logic, past the house
  limit of about 600 (it held about 730 before this release), because the
  snapshot settings and their COMMIT checks went into it. It has not been
  split yet.
- The scrub round of the instance's configuration is 244 words, a multiple
  of four, so every word is scrubbed in the same slot phase each round.
  Nothing depends on it, because a load in the scrub cycle wins whatever the
  phase.
- The equivalence proofs of the planted-fault runner and `coverage.py` run
  outside the shared pool of core slots, so the machine is briefly
  oversubscribed at the very end of CI.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, `hdq.f` (simulation) and `hdq_syn.f` (synthesis, with the ASAP7 RAM tiling of `rtl/asap7/`), and `hdq_burst.f` and `hdq_burst_syn.f` for the burst trigger block |
| `sw/` | `hdq_regs.h` and `hdq_burst_regs.h`, the register maps for software |
| `dv/tb/`, `dv/tests/` | the top-level testbench and its tests, one flight procedure each |
| `dv/burst/` | the burst trigger block's testbench, which drives the 16 lane feeds directly, and its tests |
| `dv/quad/` | four instances and the burst trigger block at ADC level, and its tests |
| `dv/unit/` | unit testbenches, one folder a unit. `snap` holds the snapshot unit's testbench, and `snap_arm_decision`, `snap_arm_queue`, `snap_flag_age` and `snap_realign_rearm` build it with a define that runs one case |
| `dv/gate/` | the macro models and the checks of a gate-level run |
| `dv/scripts/` | the scripts behind `make test`, `make coverage`, `make formal` and the file-list check of `make lint` and `make elab`, `coverage_select.py`, which chooses the coverage list, and `slots.py`, which keeps the pool of core slots |
| `dv/model/` | the Python reference model and the NumPy stimulus generator |
| `dv/mutants/` | the planted-fault table and its scripts |
| `formal/` | SymbiYosys proofs, and in `formal/sim/` their simulation twins |
| `syn/` | timing constraints and the layout settings, the burst trigger block's in `syn/burst/` |
| `doc/` | specification, design, verification plan and design review |
| `tools/` | everything that names the team's synthesis, layout, simulation and equivalence tools |
| `.ci/` | `run`, the CI script |
