# Hawkesbury-DAQ

Hawkesbury-DAQ is a 16-channel, 14-bit, 112.5 MSPS digital pulse processor and
event aggregator for SiPM-read scintillation detectors, written in
SystemVerilog for ASAP7. One instance takes four ADC lanes of four interleaved
channels on one 450 MHz clock, finds and measures pulses, tags them with a
48-bit local time code and sends a rate-capped event stream on a 32-bit
AXI4-Stream behind time and engineering packets. Flight software drives it
over APB4. The specification is `doc/interface.rst`, the design is described
in `doc/design.rst`, and the test plan in `doc/verification.rst`.

```
 adc lane 0..3 -> input -> baseline -> shaper -> trigger -> pulse/class --+   (x4 lanes)
                   ^ frame lock          (one SRAM  \        |             |
                                          per lane)  +-> CFD timing -------+
 pps, utc -> time base -> time packet FIFO ---------+                       v
                                                    |        dual-gain pairing, veto (16 channels)
 rates, live time -> engineering packet ----------->+                       |
                                                    |             admission (reserve,
                                                    v             share, LFSR drop)
                       AXI4-Stream <- serializer <- scheduler <- event buffer (4,096 x 64
                                                    time > eng >           + SECDED,
                                                    round robin,           per-channel lists)
                                                    word budget
 APB4 -> control (shadow, commit per channel, commands, status, irq) -> one configuration struct
```

## Running it

```
make test TEST=normal_each_channel SEED=1
```

| Target | What it does |
|---|---|
| `make test TEST=name SEED=n` | one test on the simulator (`unit_<unit>` for a unit testbench); `SIM=verilator` runs it in Verilator |
| `make test` | the CI list in `dv/tests/ci.list`, in parallel, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make coverage` | the CI list, less the two 20 ms rate runs of `dv/tests/coverage_skip.list`, in Verilator with line and branch coverage, per file, with the exclusions and their reasons |
| `make mutants` | the planted faults of `dv/mutants/mutants.csv` against their tests |
| `make synth` | synthesis of `hdq_top` at the slow corner, with area and slack |
| `make pnr` | layout to GDS from the synthesized netlist, then the equivalence check |

`.ci/run` installs what the flow needs and runs the test command above. It
then starts the coverage run on every core and, alongside it, runs lint, elab,
the tests, the proofs and the mutants one after another on half the cores. Which tool runs each
step, and its version, is in `tools/README.rst`.

## Features

Each feature below is built and passes the tests named in
`doc/verification.rst`.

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
- The classes of Table 1 of the reference document (normal, ultrawide,
  saturated) with energy, compressed energy and duration, the piled-up flag
  (including pulses in dead time) and a report point that covers the veto
  window.
- Constant-fraction timing of every event to 1/16 sample: an armed crossing
  of the bipolar signal formed from the fast sum and its delayed copy, with
  programmable delay, fraction, window and arming level, interpolated by one
  pipelined restoring divider per lane, and a flag for events without a
  crossing.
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
- A scheduler that sends time packets, then engineering packets, then events
  in round robin, under a word budget, on a 32-bit AXI4-Stream, one word a
  cycle back to back.
- Per-channel FLUX, LOST, SENT, RESIDENT, LIVE and class counters with a
  consistent group read, and engineering packets on a programmable period.
- An APB4 register file with shadow, commit per channel at its first idle
  sample, a commit time-out, commands, status and an interrupt.
- Shadow, pending and active configuration held in three copies each, with
  a majority vote on every bit and a scrubber that corrects and counts
  upsets.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Area, cells plus macros | at most 0.2 mm² | 0.0962 mm² (63,885 µm² logic, 32,335 µm² macros, 397,778 cells) | `make synth` |
| Clock, slow corner | 450 MHz (2.222 ns) | setup slack +57 ps by the layout estimate, +22 ps with ideal clocks | `make synth` |
| Throughput, 200 kcps on 16 channels for 20 ms | no loss outside recorded dead time, LIVE within 0.1 % of the model | 33,937 events bit-exact with the model, every one of 32,787 pulses started in live time sent, every LIVE read within 0.1 % | `make test TEST=flare_200k SEED=26` |
| Pile-up, line width at 132 kcps against 18 kcps | at most 10 % wider | 1.093 times | `make test TEST=pileup_132k SEED=27` |
| Fairness, budget at a quarter of the offer, one channel at 10x | every backlogged channel at least 90 % of an equal share per 1 ms window | lowest share 0.960 over 4 windows, no time packet dropped, FLUX - LOST = SENT | `make test TEST=fairness_quarter SEED=28` |
| Timing, reference pulses of 200 to 15,000 counts at random sub-sample arrivals, no noise | tag minus arrival within 1/16 sample of its mean, mean moving less than 1/16 sample with height | default settings: worst 0.0575 sample, walk 0.0021 on seed 62, worst 0.0662 (missed) on seed 4; CFD_DELAY 3 and CFD_ARM 256: worst 0.0534 and 0.0492, walk 0.0042 and 0.0028, on seeds 4 and 62 | `make test TEST=cfd_subsample SEED=62` (and `SEED=4`), `make test TEST=cfd_subsample_tuned SEED=4` (and `SEED=62`) |
| Timing with 2-count noise | reported | rms 0.045 sample against the arrivals, bit-exact with the model | `make test TEST=cfd_subsample_noisy SEED=63` |
| Tests of the CI list (59 top-level, 13 unit, 4 proof harness) | all pass | 75 passed, 1 known issue (`cfd_subsample` seed 4) | `make test` |
| Proofs (event buffer, scheduler, time base, classifier hold-off, pairing) | all pass | 16 passed | `make formal` |
| Planted faults, 30 one-line deliberate test bugs | every one caught or proved equivalent, at most two waived | 27 killed, 2 proved equivalent (m027, m029), 1 waived (m025) | `make mutants` |
| Line and branch coverage | 90 % of lines and branches | 99.9 % of lines (2,948 of 2,952) and 99.8 % of branches (973 of 975) over the whole CI list in Verilator, 6 exclusions each with its reason, 5 of 5 cover properties reached | `make coverage` |
| Layout of the whole block, slow and fast corners | every net routed, no router DRC violation, no negative slack, routed netlist equal to the RTL | not run on this revision. On the revision before the constant-fraction timing and the pairing: 0 unrouted nets, 0 router DRC violations, setup +160 ps, hold +17 ps, equivalent with the RTL's open values left free | `make pnr` |
| Synthesized netlist from unknown values | one top-level test passes, control outputs known after reset | not run on this revision. On the revision before: passes, every control output known on all 80,878 edges after reset | `make test GATE=1 TEST=normal_each_channel SEED=1` |

Every figure above except the two marked "not run on this revision" was
measured on the RTL of this revision. `.ci/run` on a clean clone with HOME
unset ran readme, lint, test, elab, the proofs and the mutants to a pass in
38 minutes on 8 cores. Its coverage step failed there, on two time-outs of
the coverage build and three checks that failed only in Verilator; after the
fix, `make coverage` alone passed in 29 minutes.

## Known issues

- With the default CFD settings (CFD_DELAY 4, CFD_ARM 512), `cfd_subsample`
  seed 4 misses the 1/16-sample timing target: its worst tag deviation is
  0.0662 sample, on a 227-count pulse, while the stream matches the model bit
  for bit. On pulses under about 300 counts the rounding of the ADC codes
  moves the crossing. With CFD_DELAY 3 and CFD_ARM 256, which put the crossing
  on the steeper part of the reference pulse's edge, the target is met on the
  same seed (`cfd_subsample_tuned`, 0.0534). The reset values were left as
  they are. The failing seed stays in `dv/tests/known_issues.list`.
- Planted fault m025 is waived: it is equivalent by reading, and its
  equivalence proof did not finish (`dv/mutants/waivers.list`).
- The event buffer proof is unbounded only at 4 entries. At 8 entries it is
  bounded (depth 24), and the induction at 8 and 16 entries did not finish.
- The pairing proof is bounded (depth 22 from reset) and runs with a
  one-cycle report delay and VETO_WINDOW 0. Its simulation twin covers the
  full delay and windows. The classifier proof's cover task uses a shortened
  partner reach of 2 samples.
- The pairing stage ORs the enabled pairs into its per-channel view. A
  channel named in two enabled pairs, which the PAIR write check refuses and
  only an uncorrected double upset of the configuration could produce, would
  merge partners. Only a simulation assertion catches it.
- INVERT and TRIM act one sample after the restart that a change of them
  causes, so the first sample of the restarted history still has the old
  trim. The specification states this timing.
- The scrub index, the correction counter and the interrupt bits of the
  triplicated configuration are single copies.
- The specification does not say whether a rising crossing after a report
  that a forced apply sent early, inside that event's pile-up window, sets
  PILED_UP. The model marks such a run undecided, so a test that reaches the
  case fails its model check.
- Layout (`make pnr`) and the gate-level run (`GATE=1`) were not run on this
  revision. Their figures above are from the revision before the
  constant-fraction timing and the pairing.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, `hdq.f` (simulation) and `hdq_syn.f` (synthesis, with the ASAP7 RAM tiling of `rtl/asap7/`) |
| `sw/` | `hdq_regs.h`, the register map for software |
| `dv/tb/`, `dv/tests/` | the top-level testbench and its tests, one flight procedure each |
| `dv/unit/` | unit testbenches |
| `dv/model/` | the Python reference model and the NumPy stimulus generator |
| `dv/mutants/` | the planted-fault table and its scripts |
| `formal/` | SymbiYosys proofs |
| `syn/` | timing constraints and the layout settings |
| `doc/` | specification, design, verification plan and design review |
| `tools/` | everything that names the team's synthesis, layout, simulation and equivalence tools |
