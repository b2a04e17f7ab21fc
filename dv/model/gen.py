#!/usr/bin/env python3
"""Write the ADC stimulus of one top-level test.

The output folder gets the reference model's stimulus files (adc.bin, the
truth table and the generator settings) and params.txt, the integers that the
testbench and the test procedure read by name.
"""

import argparse
import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hdq_model import adc  # noqa: E402

NUM_CHANNELS = 16
SAMPLES_PER_MS = 112_500
CYCLES_PER_SAMPLE = 4

# first sample used for pulses, after reset, the buffer rebuild,
# configuration and baseline acquisition
FIRST_PULSE = 4000

QUIET = adc.ChannelStim()
HIGH_GAIN = replace(QUIET, shape=adc.PulseShape(ringing=0.05))
ONE_LINE = adc.Spectrum(lines=(adc.Line(662.0, 1.0, 0.03),), continuum=0.0)


class Plan:
    """A stimulus configuration, edits to the codes after drawing, and parameters."""

    def __init__(self, samples, channels=None, pulses=(), skew=(0, 0, 0, 0), gaps=(), pairs=(),
                 coincidences=()):
        self.config = adc.StimConfig(
            samples=int(samples),
            channels=tuple(channels) if channels else (QUIET,) * NUM_CHANNELS,
            pairs=tuple(pairs),
            coincidences=tuple(coincidences),
            pulses=tuple((int(c), float(t), float(a)) for c, t, a in pulses),
            quiet_samples=FIRST_PULSE,
            lanes=adc.LaneOptions(skew=tuple(skew), gaps=tuple(gaps)),
        )
        self.steps = []
        self.saturations = []
        self.params = {}

    def step(self, channel, start, end, level):
        """Shift one channel's input by level, as a baseline upset does."""
        self.steps.append((channel, int(start), int(end), int(level)))

    def saturate(self, channel, period):
        """Set the over-range bit of one sample of one channel."""
        self.saturations.append((channel, int(period)))

    def write(self, out, seed):
        os.makedirs(out, exist_ok=True)
        stim = adc.generate_stimulus(self.config, seed)
        for channel, start, end, level in self.steps:
            shifted = stim.codes[channel, start:end].astype(int) + level
            stim.over_range[channel, start:end] |= shifted > adc.FULL_SCALE
            stim.codes[channel, start:end] = shifted.clip(0, adc.FULL_SCALE)
        for channel, period in self.saturations:
            stim.over_range[channel, period] = True
        adc.write_stimulus(stim, out)
        for key, value in adc.lane_params(self.config.lanes).items():
            self.params.setdefault(key, value)
        self.params.setdefault("samples", self.config.samples)
        self.params.setdefault("end", self.config.samples - 100)
        self.params.setdefault("cycle_budget", self.config.samples * CYCLES_PER_SAMPLE + 400_000)
        with open(os.path.join(out, "params.txt"), "w", encoding="ascii") as handle:
            for key, value in sorted(self.params.items()):
                handle.write(f"{key} {int(value)}\n")


def rate_channels(rate_cps, spectrum=None, hot=None, hot_factor=1):
    channels = []
    for channel in range(NUM_CHANNELS):
        rate = rate_cps * (hot_factor if channel == hot else 1)
        channels.append(replace(QUIET, rate_cps=rate, spectrum=spectrum or QUIET.spectrum))
    return channels


# stimulus of each test


def normal_each_channel(seed):
    spacing = 1000
    pulses = [(channel, FIRST_PULSE + spacing * channel + 0.3125, 800 + 150 * channel)
              for channel in range(NUM_CHANNELS)]
    plan = Plan(FIRST_PULSE + spacing * NUM_CHANNELS + 2000, pulses=pulses)
    plan.params["last_pulse"] = pulses[-1][1]
    return plan


def frame_lock_phase(seed):
    # one round of pulses after each of four resets, amplitudes marking the channel
    round_length = 12000
    pulses = []
    for round_index in range(4):
        base = round_index * round_length + FIRST_PULSE
        pulses += [(channel, base + 400 * channel + 0.25 * round_index, 600 + 200 * channel)
                   for channel in range(NUM_CHANNELS)]
    plan = Plan(4 * round_length + 1000, pulses=pulses, skew=(0, 1, 0, 0))
    plan.params["round_length"] = round_length
    return plan


def deadtime_extend(seed):
    first = FIRST_PULSE
    # the second starts inside the first dead time and stays over threshold past its end
    plan = Plan(first + 6000, pulses=[(3, first, 3000), (3, first + 300, 6000),
                                      (3, first + 2500, 2000)])
    plan.params.update({"first": first, "second": first + 300, "third": first + 2500})
    return plan


def forced_close(seed):
    upset, length = FIRST_PULSE, 20000
    plan = Plan(upset + length + 12000,
                pulses=[(6, upset + length + 4000, 2500), (6, upset + length + 7000, 1500)])
    plan.step(6, upset, upset + length, 400)
    plan.params.update({"upset": upset, "upset_end": upset + length})
    return plan


def commit_mid_pulse(seed):
    first = FIRST_PULSE
    plan = Plan(first + 8000, pulses=[(9, first, 3000), (9, first + 3000, 3000)])
    plan.params.update({"first": first, "second": first + 3000, "commit_at": first + 60})
    return plan


def threshold_commit_mid_pulse(seed):
    # rounds of staggered pulses: large, small (under the new THR_HI), large
    first, spacing = FIRST_PULSE, 4000
    pulses = []
    for round_index, amplitude in enumerate((2500, 600, 2500)):
        pulses += [(channel, first + round_index * spacing + 17 * channel, amplitude)
                   for channel in range(NUM_CHANNELS)]
    plan = Plan(first + 3 * spacing + 2000, pulses=pulses)
    plan.params.update({"first": first, "spacing": spacing, "commit_at": first + 150})
    return plan


def commit_stuck_channel(seed):
    probe = FIRST_PULSE + 140_000
    plan = Plan(probe + 8000, pulses=[(2, probe, 2000)])
    plan.params.update({"stuck_from": FIRST_PULSE, "probe": probe})
    return plan


def deadtime_pileup(seed):
    # the second starts after the first closes but inside its dead time, and
    # the third after the second closes, inside the third's pile-up window
    first = FIRST_PULSE
    plan = Plan(first + 6000, pulses=[(11, first + offset, 2000) for offset in (0, 330, 670)])
    plan.params.update({"first": first, "second": first + 330, "third": first + 670})
    return plan


def reset_mid_traffic(seed):
    plan = Plan(3 * SAMPLES_PER_MS // 2, channels=rate_channels(50_000))
    plan.params["reset_at"] = 40_000
    return plan


def apb_first_cycle_after_reset(seed):
    return Plan(FIRST_PULSE + 2000)


def register_access(seed):
    return Plan(FIRST_PULSE + 2000)


def time_rollover_pps_event(seed):
    # a pilot pulse measures where the trigger opens, and four identical
    # pulses after it are placed on PTime wraps, one per TIME_SET phase
    pilot = FIRST_PULSE + 1000.25
    spacing = 5000
    mains = [pilot + spacing * (index + 1) for index in range(4)]
    plan = Plan(int(mains[-1]) + 4000, pulses=[(0, start, 3000) for start in [pilot] + mains])
    plan.params.update({"pilot": int(pilot), "spacing": spacing})
    return plan


def pps_fraction_phases(seed):
    return Plan(FIRST_PULSE + 6000)


def time_now_read_phases(seed):
    return Plan(FIRST_PULSE + 2000)


def utc_capture(seed):
    return Plan(FIRST_PULSE + 4000)


def time_fifo_full(seed):
    return Plan(FIRST_PULSE + 20000)


def burst_packet_fifo_full(seed):
    # traffic from FIRST_PULSE on, for a trigger under backpressure
    return Plan(FIRST_PULSE + 8000, channels=rate_channels(20_000))


def time_packets_backpressure(seed):
    # 1.2 ms of events at 20 kcps a channel, past the first engineering tick,
    # with PPS and UTC every few thousand cycles and the wrap 30,000 samples
    # after the load
    plan = Plan(FIRST_PULSE + 1.2 * SAMPLES_PER_MS, channels=rate_channels(20_000))
    plan.params.update({"wrap_after": 30_000, "ready_percent": 35, "time_spacing": 3000})
    return plan


def group_read_under_traffic(seed):
    # lane 2 loses its deserializer lock for 400 cycles in mid-run
    return Plan(SAMPLES_PER_MS, channels=rate_channels(100_000), gaps=((2, 200_000, 400),))


def _veto(offset, long_event):
    base = FIRST_PULSE
    pulses = []
    for index in range(4):
        start = base + index * 3000
        pulses.append((4, start, 20000 if long_event else 2000))
        pulses.append((15, start + offset, 2500))
    plan = Plan(base + 20000, pulses=pulses)
    plan.params.update({"first": base, "spacing": 3000, "cpd_offset": offset})
    return plan


def veto_before(seed):
    return _veto(-20, False)


def veto_after(seed):
    return _veto(20, False)


def veto_long_event(seed):
    # Saturated events on channel 4. A CPD hit 10 samples after the open
    # vetoes, one 3000 samples later does not, though both come before the
    # report. The pattern runs twice, once for each veto action.
    base, spacing = FIRST_PULSE, 20000
    pulses = []
    for index in range(4):
        start = base + index * spacing
        pulses.append((4, start, 20000))
        if index % 2 == 0:
            pulses.append((15, start + 10, 2500))
        pulses.append((15, start + 3000, 2500))
    plan = Plan(base + 4 * spacing + 2000, pulses=pulses)
    plan.params.update({"first": base, "spacing": spacing})
    return plan


def _flare(duration_ms):
    samples = FIRST_PULSE + int(duration_ms * SAMPLES_PER_MS) + 2000
    plan = Plan(samples, channels=rate_channels(200_000))
    plan.params["traffic_end"] = samples - 2000
    return plan


def flare_200k(seed):
    return _flare(20)


def flare_200k_short(seed):
    return _flare(0.5)


def _pileup(duration_ms):
    # channels 0..7 at 132 kcps and 8..15 at the 18 kcps reference, on one line
    samples = FIRST_PULSE + int(duration_ms * SAMPLES_PER_MS) + 2000
    channels = [replace(QUIET, rate_cps=132_000 if channel < 8 else 18_000, spectrum=ONE_LINE)
                for channel in range(NUM_CHANNELS)]
    plan = Plan(samples, channels=channels)
    plan.params["traffic_end"] = samples - 2000
    return plan


def pileup_132k(seed):
    return _pileup(20)


def pileup_132k_short(seed):
    return _pileup(2)


def _fairness(duration_ms, first_edge_ms=1.0):
    base_rate, hot = 20_000, 7
    samples = FIRST_PULSE + int(duration_ms * SAMPLES_PER_MS) + 2000
    plan = Plan(samples, channels=rate_channels(base_rate, hot=hot, hot_factor=10))
    # Offered event words per 10 us, taking the 4 us normal dead time off each
    # channel's rate, and a quarter of it as the budget.
    offered = 0.0
    for channel in range(NUM_CHANNELS):
        rate = base_rate * (10 if channel == hot else 1)
        offered += 2 * rate / (1 + rate * 4e-6)
    # Group reads at every window edge from first_edge to the end of the traffic
    traffic_end = samples - 2000
    first_edge = FIRST_PULSE + int(first_edge_ms * SAMPLES_PER_MS)
    edges = len(range(first_edge, traffic_end, SAMPLES_PER_MS))
    plan.params.update({"link_budget": max(1, round(offered / 4 / 100_000)), "hot_channel": hot,
                        "traffic_end": traffic_end, "window": SAMPLES_PER_MS,
                        "first_edge": first_edge, "windows": edges - 1})
    return plan


def fairness_quarter(seed):
    return _fairness(6)


def fairness_quarter_short(seed):
    return _fairness(2.5)


def sink_stall_eng_period(seed):
    return Plan(FIRST_PULSE + 5 * SAMPLES_PER_MS, channels=rate_channels(5_000))


def sat_in_holdoff(seed):
    first = FIRST_PULSE
    pulses = [(5, first, 30000), (5, first + 3000, 2000), (5, first + 5000, 30000),
              (5, first + 14000, 2000)]
    plan = Plan(first + 20000, pulses=pulses)
    plan.params.update({"first": first, "inside": first + 3000, "second_sat": first + 5000,
                        "after": first + 14000})
    return plan


def highgain_sat_lowgain_ok(seed):
    base = FIRST_PULSE
    channels = [QUIET] * NUM_CHANNELS
    channels[4] = HIGH_GAIN
    # pair 2: high gain on channel 4, low gain on channel 5, gain ratio eight
    pulses = [(4, base, 40000), (5, base + 0.5, 5000), (4, base + 12000, 1600),
              (5, base + 12000.5, 200)]
    plan = Plan(base + 30000, channels=channels, pulses=pulses)
    plan.params.update({"saturating": base, "in_range": base + 12000})
    return plan



def _random_pulses(seed, salt, channels, rate_cps, start, end, amplitudes=(300.0, 3000.0)):
    """Poisson arrivals on the given channels between two samples, as directed pulses."""
    import numpy as np  # pylint: disable=import-outside-toplevel
    rng = np.random.default_rng([seed, salt])
    mean_gap = SAMPLES_PER_MS * 1000.0 / rate_cps
    pulses = []
    for channel in channels:
        time = start + rng.exponential(mean_gap)
        while time < end:
            pulses.append((channel, round(time, 4), float(rng.uniform(*amplitudes))))
            time += rng.exponential(mean_gap)
    return pulses


def flush_under_traffic(seed):
    # events pile up behind a stalled sink, a few report while the flush
    # runs, and traffic comes back on every channel afterwards
    flush_at = FIRST_PULSE + 4500
    resume = flush_at + 3000
    pulses = _random_pulses(seed, 1, (1, 3, 6, 9, 12, 14), 100_000, FIRST_PULSE, flush_at - 600)
    pulses += [(channel, flush_at - 260 + 45 * index, 1500.0)
               for index, channel in enumerate((2, 5, 10, 13, 7, 0, 11, 15))]
    pulses += _random_pulses(seed, 2, range(NUM_CHANNELS), 60_000, resume, resume + 6000)
    plan = Plan(resume + 8000, pulses=pulses)
    plan.params.update({"flush_at": flush_at, "resume": resume})
    return plan


def realign_skew_change(seed):
    # Three skew changes, each followed by a REALIGN. In the first, lanes 0
    # and 2 move from no skew to one cycle, which keeps lane 1 the latest and
    # the sample grid in place. In the second, lanes 0 to 2 move back to no
    # skew, which moves the grid one cycle earlier, and in the third lane 3
    # moves to one cycle, which moves it one cycle later again. One pulse on
    # channel 0 arrives while lane 0 is off its locked phase, and every
    # channel has a pulse after each relock.
    first = FIRST_PULSE
    spacing = 250
    rounds = 3
    change_at = [first + 5000 + 9000 * index for index in range(rounds)]
    pulses = [(channel, first + spacing * channel + 0.5, 600 + 150 * channel) for channel in range(NUM_CHANNELS)]
    for index, change in enumerate(change_at):
        pulses += [(channel, change + 300 + 100 * slot, 1800.0) for slot, channel in enumerate((4, 7, 13, 14))]
        pulses.append((0, change + 800.25, 2200.0))
        after = change + 3000
        pulses += [(channel, after + spacing * channel + 0.25 * (index + 1), 600 + 150 * channel)
                   for channel in range(NUM_CHANNELS)]
    plan = Plan(change_at[-1] + 3000 + spacing * NUM_CHANNELS + 2000, pulses=pulses, skew=(0, 1, 0, 0))
    plan.params.update({"spacing": spacing, "rounds": rounds})
    for index, change in enumerate(change_at):
        plan.params.update({f"change_at_{index}": change, f"realign_at_{index}": change + 1500,
                            f"after_{index}": change + 3000})
    return plan


# Relocks after a phase slip: all four lanes drop adc_valid for RELOCK_GAP
# cycles and come back with new skews. Every round gives the new skews, the
# phase of the edge at which REALIGN acts, and the edges of the last old
# period that the stimuli around the relock aim at.
RELOCK_GAP = 40
RELOCK_SPACING = 3000
RELOCK_ACT_AFTER = 120


def _relock_rounds(rounds, first, pulse_at=800, spacing=100):
    """Gap, skews and REALIGN edge of each round, and one pulse a channel after each relock."""
    pulses = []
    params = {"rounds": len(rounds), "gap_cycles": RELOCK_GAP}
    for index, (skews, phase, short_edges) in enumerate(rounds):
        change = first + RELOCK_SPACING * index
        act = CYCLES_PER_SAMPLE * (change + RELOCK_ACT_AFTER) + phase
        params.update({f"gap_at_{index}": CYCLES_PER_SAMPLE * change + 1, f"act_{index}": act})
        for lane, skew in enumerate(skews):
            params[f"skew_{index}_{lane}"] = skew
        for name, offset in short_edges.items():
            params[f"{name}_{index}"] = act + offset
        after = change + pulse_at
        pulses += [(channel, after + spacing * channel + 0.25 * (index + 1), 600 + 150 * channel)
                   for channel in range(NUM_CHANNELS)]
    return pulses, params


def realign_utc_phases(seed):
    # Lanes start with two cycles of skew, so the old periods start at 4j + 2.
    # Round 0 slips all four lanes one cycle and REALIGN acts on the first
    # cycle of an old period: the lock completes one cycle later, the last old
    # period is one cycle long. Round 1 moves the grid one cycle earlier with
    # lane 1 left late, so the last old period has three cycles. Round 2 slips
    # one cycle again and REALIGN acts on lane 1's marker, so the early lanes'
    # markers come last and the one-cycle old period is the lock cycle itself.
    # `now` is the edge whose count a TIME_NOW read returns and `pps` the PPS
    # edge, both in the last old period.
    rounds = (((3, 3, 3, 3), 2, {"now": 4, "pps": 4}),
              ((1, 2, 1, 1), 3, {"now": 6, "pps": 5}),
              ((2, 3, 2, 2), 3, {"now": 3, "pps": 3}))
    return _relock_plan(rounds, (2, 2, 2, 2))


def _relock_plan(rounds, skew):
    first = FIRST_PULSE + 1000
    pulses, params = _relock_rounds(rounds, first)
    plan = Plan(first + RELOCK_SPACING * len(rounds) + 1000, pulses=pulses, skew=skew)
    plan.params.update(params)
    return plan


def realign_same_cycle_lock(seed):
    # All four lanes slip from one cycle of skew to two, and REALIGN acts in
    # the cycle of their markers, so the lock completes in that very cycle.
    # The last old period is the one-cycle period before the new grid.
    return _relock_plan((((2, 2, 2, 2), 2, {"now": 3, "pps": 3}),), (1, 1, 1, 1))


def realign_next_cycle_lock(seed):
    # Lane 3 is one cycle late, so lanes 0 to 2 carry the lane delay. After
    # the gap lanes 0 to 2 are two cycles later and lane 3 where it was, so
    # lanes 0 to 2 lose their delay and lane 3 takes one. REALIGN acts in the
    # cycle of lane 3's marker and the lock completes one cycle later at the
    # markers of lanes 0 to 2. The last old period lasts one cycle.
    return _relock_plan((((3, 3, 3, 2), 2, {"now": 4, "pps": 4}),), (1, 1, 1, 2))


def _appearing(file_period, slot, locked, actual):
    """File period and slot whose word a lane locked at skew `locked` but
    running at skew `actual` delivers as (file_period, slot)."""
    return divmod(CYCLES_PER_SAMPLE * file_period + slot + locked - actual, CYCLES_PER_SAMPLE)


# Per round: the old and the new skew of all four lanes, the phase of the
# edge at which REALIGN acts (the first of old period D - 1), the cycles of
# the cut period D, and SNAP_PRESCALE
SNAP_RELOCKS = ((1, 3, 1, 2, 1), (3, 2, 3, 3, 3))
# samples from each opening slot's open to D, so that slot 0 is decided in
# D - 1, slots 1 and 2 in D and slot 3 in D + 1
SNAP_OPEN_BEFORE = (7, 6, 6, 5)
SNAP_RELOCK_SPACING = 4000
# samples from a round's start to the REALIGN period D - 1
SNAP_RELOCK_AT = 1500
SNAP_SQUARE = 3


def _relock_round(plan, first, index, locked, actual, phase, cycles, open_before=SNAP_OPEN_BEFORE, shift=0):
    """Squares of one relock round on all 16 channels, opening `open_before`
    samples before D (by slot), so by default decided in D - 1, D and D + 1;
    `shift` moves the round by whole samples. Returns the REALIGN period and edge."""
    start = first + SNAP_RELOCK_SPACING * index + shift
    act_period = start + SNAP_RELOCK_AT
    decided = act_period + 1
    act = CYCLES_PER_SAMPLE * act_period + locked
    assert act % CYCLES_PER_SAMPLE == phase
    assert (actual - locked) % CYCLES_PER_SAMPLE == cycles
    for lane in range(4):
        for slot, before in enumerate(open_before):
            period, source = _appearing(decided - before, slot, locked, actual)
            _square(plan, 4 * lane + source, period, SNAP_SQUARE)
    return act_period, act


def snap_realign_short_period(seed):
    # FIXED mode with RISE_QUAL 1, a record filling after a FORCE, and a
    # phase slip of all lanes. REALIGN acts in the first cycle of old period
    # D - 1 so that old period D is cut short. Short squares on all 16
    # channels open 7, 6 and 5 samples before D while the lanes still run on
    # their old lock, so the opens are decided in D - 1, D and D + 1, and a
    # burst pulse in D - 1 is decided in D. The squares are placed on the file
    # channels whose words the misaligned lanes deliver on the wanted slots.
    first = FIRST_PULSE + 1000
    plan = Plan(first + SNAP_RELOCK_SPACING * len(SNAP_RELOCKS) + 2000, skew=(SNAP_RELOCKS[0][0],) * 4)
    for index, (locked, actual, phase, cycles, prescale) in enumerate(SNAP_RELOCKS):
        act_period, act = _relock_round(plan, first, index, locked, actual, phase, cycles)
        plan.params.update({f"force_at_{index}": act_period - 400, f"gap_at_{index}": CYCLES_PER_SAMPLE * (act_period - 30) + 1,
                            f"act_{index}": act, f"burst_{index}": act + 1, f"prescale_{index}": prescale})
        for lane in range(4):
            plan.params[f"skew_{index}_{lane}"] = actual
    plan.params.update({"rounds": len(SNAP_RELOCKS), "gap_cycles": RELOCK_GAP})
    return plan


# A SNAP_ARM acting in M(D) + 2 of an old period D that a relock cuts to one
# and to two cycles, so that the arming falls in D + 1, which counts as
# starting at M(D) + 4, and the fill starts at D + 1. The last round arms
# before the relock and writes a SNAP_FORCE that completes in M(D) + 2 of a
# one-cycle D, whose reference is D + 1. Per round: the old and the new skew,
# the REALIGN phase, the cycles of D and the SNAP_PRESCALE committed before
# the relock.
SNAP_CUT_ARMS = ((2, 3, 2, 1, 5), (3, 1, 3, 2, 5), (1, 2, 1, 1, 5))


def snap_cut_period_arm(seed):
    # The opens and the relock of snap_realign_short_period, with a FORCE
    # record filling through the relock so that every kept open is missed
    first = FIRST_PULSE + 1000
    plan = Plan(first + SNAP_RELOCK_SPACING * len(SNAP_CUT_ARMS) + 2000, skew=(SNAP_CUT_ARMS[0][0],) * 4)
    last = len(SNAP_CUT_ARMS) - 1
    for index, (locked, actual, phase, cycles, prescale) in enumerate(SNAP_CUT_ARMS):
        act_period, act = _relock_round(plan, first, index, locked, actual, phase, cycles)
        # D starts at act + 4: an ARM completing at act + 5 acts in M(D) + 2,
        # and a FORCE completes in M(D) + 2 at act + 6
        plan.params.update({f"force_at_{index}": act_period - 400, f"gap_at_{index}": CYCLES_PER_SAMPLE * (act_period - 30) + 1,
                            f"act_{index}": act, f"burst_{index}": act + 1, f"prescale_{index}": prescale,
                            f"arm_done_{index}": act - 6 if index == last else act + CYCLES_PER_SAMPLE + 1,
                            f"force_done_{index}": act + CYCLES_PER_SAMPLE + 2 if index == last else 0})
        for lane in range(4):
            plan.params[f"skew_{index}_{lane}"] = actual
    plan.params.update({"rounds": len(SNAP_CUT_ARMS), "gap_cycles": RELOCK_GAP})
    return plan


# Kept, ready opens decided in D + 1 after a relock that cuts old period D to
# one cycle. Per round: the lane and slot of the one trigger channel, which is
# also the one capture channel, and SNAP_PRE. The skews step by one cycle a
# round (0 to 1, 1 to 2, ...), so D always lasts one cycle and the REALIGN
# phase takes every value. Rounds 0 to 3 run on the diagonal of lanes and
# slots with P(r) - PRE even, and rounds 4 to 7 on the other diagonal with it
# odd, so every lane, every slot and both PRE values meet both parities.
SNAP_CUT_OPENS = ((0, 0, 4), (1, 1, 5), (2, 2, 4), (3, 3, 5), (0, 3, 4), (1, 2, 5), (2, 1, 4), (3, 0, 5))
# every channel opens 5 samples before D, so with RISE_QUAL 1 every open is
# decided in D + 1, the first period of the new grid
SNAP_CUT_OPEN_BEFORE = (5, 5, 5, 5)
SNAP_CUT_LENGTH = 64
# A ramp on the trigger channel over the samples up to r - 2 makes the first
# word of each record differ from the word two samples earlier. Its top of
# 40 counts stays far under THR_HI.
SNAP_CUT_RAMP = 10
SNAP_CUT_RAMP_STEP = 4


def snap_cut_one_cycle_open(seed):
    # FIXED mode with RISE_QUAL 1 and SINGLE records armed 400 samples before
    # each relock, with nothing else on the trigger channel, so its open at
    # r = D - 5 is kept and ready (f = r - PRE used, far after the fill
    # start) and decided in D + 1. REALIGN acts in the first cycle of old
    # period D - 1 and the new skew is one cycle later, so D lasts one cycle.
    #
    # Sample n is file period n + LOCK_PERIOD up to the first relock. A relock
    # that delays the lanes from skew s to s + 1 gives D and D + 1 the same
    # file period, so every later sample index is one higher, while one from
    # skew 3 to 0 does not. The shift of each round by a sample sets the
    # parity of P(r) - PRE on the sample index, which is the ring count here.
    first = FIRST_PULSE + 1000
    rounds = len(SNAP_CUT_OPENS)
    plan = Plan(first + SNAP_RELOCK_SPACING * rounds + 2000, skew=(0, 0, 0, 0))
    repeated = 0
    for index, (lane, slot, pre) in enumerate(SNAP_CUT_OPENS):
        locked, actual = index % 4, (index + 1) % 4
        odd = int(index >= rounds // 2)
        unshifted = first + SNAP_RELOCK_SPACING * index + SNAP_RELOCK_AT + 1 - SNAP_CUT_OPEN_BEFORE[slot]
        shift = (unshifted - LOCK_PERIOD + repeated - pre - odd) % 2
        act_period, act = _relock_round(plan, first, index, locked, actual, locked, 1,
                                        open_before=SNAP_CUT_OPEN_BEFORE, shift=shift)
        reference = unshifted + shift
        for step in range(SNAP_CUT_RAMP):
            sample = reference - 1 - SNAP_CUT_RAMP + step
            period, source = _appearing(sample, slot, locked, actual)
            plan.step(4 * lane + source, period, period + 1, SNAP_CUT_RAMP_STEP * (step + 1))
        plan.params.update({f"channel_{index}": 4 * lane + slot, f"pre_{index}": pre,
                            f"arm_at_{index}": act_period - 400,
                            f"gap_at_{index}": CYCLES_PER_SAMPLE * (act_period - 30) + 1, f"act_{index}": act})
        for each in range(4):
            plan.params[f"skew_{index}_{each}"] = actual
        repeated += int(actual > locked)
    plan.params.update({"rounds": rounds, "gap_cycles": RELOCK_GAP, "length": SNAP_CUT_LENGTH})
    return plan


# CONTINUOUS records of LENGTH 2 among opens decided in nearly every period,
# a COMMIT of SNAP_PRESCALE 65535 while each record is held, and a random
# sink, so that the re-arming at the end of a record falls on every cycle of
# a decision period
SNAP_REARM_ROUNDS = 16
SNAP_REARM_SPACING = 400


def snap_rearm_settings(seed):
    first = FIRST_PULSE + 1000
    samples = first + SNAP_REARM_ROUNDS * SNAP_REARM_SPACING
    plan = Plan(samples + 1000)
    for base in range(first, samples, 16):
        for channel in range(NUM_CHANNELS):
            _square(plan, channel, base + channel, SNAP_SQUARE)
    plan.params.update({"rounds": SNAP_REARM_ROUNDS, "first": first, "spacing": SNAP_REARM_SPACING})
    return plan


def realign_pileup_rearm(seed):
    # Lane 0 leads the others by a cycle. REALIGN acts in M(k), after lane 0
    # gave the slot-0 word of period k, so channel 0 sees no invalid sample,
    # and the new grid starts at M(k + 1). Squares on every channel open eight
    # samples before k and stay above THR_HI past k + 1. Later, a valid gap of
    # lane 0 falls inside the pile-up window of squares on its four channels.
    relock = FIRST_PULSE + 1000
    gap = relock + 1000
    plan = Plan(gap + 2000, skew=(0, 1, 1, 1))
    for channel in range(NUM_CHANNELS):
        _square(plan, channel, relock - 8, 100)
    for channel in range(4):
        _square(plan, channel, gap - 10, 100)
    plan.params.update({"act": CYCLES_PER_SAMPLE * relock + 1, "relock": relock, "gap": gap,
                        "gap_at": CYCLES_PER_SAMPLE * gap + 2, "gap_cycles": 6})
    return plan


def gap_energy(seed):
    # Pulses on the channels of lanes 0 and 1 at the same times, and after
    # each one a valid gap of lane 0 that falls after the open and before the
    # flat-top sample, so lane 0's flat tops follow a filter restart. The gap
    # lengths and phases give each channel of lane 0 one to four invalid
    # samples. Lane 1 sees no gap.
    first = FIRST_PULSE
    spacing = 1500
    gaps = ((8, 1, 2), (12, 3, 6), (20, 0, 9), (30, 2, 13), (16, 1, 4), (24, 3, 16))
    pulses = []
    for index in range(len(gaps)):
        start = first + spacing * index
        for channel in range(8):
            pulses.append((channel, start + 0.25 * (channel % 4), 1500.0 + 300.0 * channel + 200.0 * index))
    plan = Plan(first + spacing * len(gaps) + 3000, pulses=pulses)
    plan.params.update({"last_pulse": first + spacing * (len(gaps) - 1), "rounds": len(gaps)})
    for index, (after, phase, length) in enumerate(gaps):
        plan.params.update({f"gap_at_{index}": CYCLES_PER_SAMPLE * (first + spacing * index + after) + phase,
                            f"gap_cycles_{index}": length})
    return plan


def reset_loses_events(seed):
    # Before the reset: events queued behind a stalled sink on channels 0 to
    # 7, and pulses on channels 8 to 15 staggered so that some have reported
    # and are on their way to admission while others are still open.
    reset_at = FIRST_PULSE + 3000
    pulses = _random_pulses(seed, 3, range(8), 60_000, FIRST_PULSE, reset_at - 500)
    pulses += [(8 + index, reset_at - 272 + 8 * index + 0.5, 1500.0) for index in range(8)]
    after = reset_at + 4000
    pulses += _random_pulses(seed, 4, range(NUM_CHANNELS), 40_000, after, after + 8000)
    plan = Plan(after + 10000, pulses=pulses)
    plan.params.update({"reset_at": reset_at, "after": after})
    return plan


def acq_disable_open_event(seed):
    # channel 10 opens just before ACQ_EN is cleared, channels 10 and 11
    # pulse again afterwards, and channels 0 to 7 still hold events
    first = FIRST_PULSE
    clear_at = first + 4000
    pulses = _random_pulses(seed, 5, range(8), 100_000, first, clear_at - 600)
    pulses += [(10, clear_at - 40, 2500.0), (11, clear_at + 100, 2500.0), (10, clear_at + 1500, 2500.0),
               (3, clear_at + 700, 2000.0)]
    plan = Plan(clear_at + 6000, pulses=pulses)
    plan.params.update({"clear_at": clear_at, "open_channel": 10})
    return plan


def eng_period_change(seed):
    # ENG_PERIOD 2, then 1 at 2.5 ms, 3 at 4.5 ms and 1 again at 5.5 ms
    plan = Plan(int(6.6 * SAMPLES_PER_MS), channels=rate_channels(10_000))
    plan.params.update({"samples_per_ms": SAMPLES_PER_MS})
    return plan

def commit_during_pending_report(seed):
    # the commit comes after the close, long before the report point
    first = FIRST_PULSE
    plan = Plan(first + 5000, pulses=[(3, first, 2000.0), (3, first + 2000, 500.0), (3, first + 3000, 2500.0)])
    plan.params.update({"first": first, "commit_at": first + 400, "below_new": first + 2000,
                        "probe": first + 3000})
    return plan


def veto_mask_change(seed):
    # detector 4 against CPD 15 in both orders, then channel 9 joining the mask
    first = FIRST_PULSE
    pulses = [(4, first, 12000.0), (15, first + 20, 300.0),
              (15, first + 1700, 300.0), (15, first + 1980, 300.0), (4, first + 2000, 2000.0),
              (9, first + 3000, 2000.0), (15, first + 3010, 300.0)]
    plan = Plan(first + 5000, pulses=pulses)
    plan.params.update({"first": first})
    return plan


def veto_quick_reopen(seed):
    # Square pulses 20 samples long. With PEAK_DELAY 40 and PILEUP_GUARD 8 the
    # report point is 48 samples after the open, and each detector's second
    # pulse starts 1, 2 or 3 samples after it. CPD 15 fires 2 samples before
    # the first open in the first three groups and with the second open after.
    first, spacing, length, report = FIRST_PULSE, 800, 20, 48
    detectors = (1, 3, 4, 6, 9, 14)
    plan = Plan(first + len(detectors) * spacing + 2000)
    for index, channel in enumerate(detectors):
        start = first + index * spacing
        second = start + report + 1 + index % 3
        cpd = start - 2 if index < 3 else second
        for at in (start, second):
            plan.step(channel, at, at + length, 1000)
        plan.step(15, cpd, cpd + length, 1000)
    plan.params.update({"first": first, "spacing": spacing, "groups": len(detectors)})
    return plan

def commit_forced_report(seed):
    # Square pulses on channel 2 whose low gaps last exactly FALL_QUAL (200)
    # samples, so the channel is never idle and every pulse is an event.
    first, high, low, count = FIRST_PULSE, 3000, 200, 46
    period = high + low
    plan = Plan(first + count * period + 6000)
    for index in range(count):
        plan.step(2, first + index * period, first + index * period + high, 1000)
    plan.params.update({"first": first, "period": period, "commit_at": first + 5000,
                        "train_end": first + count * period})
    return plan

def pattern_error_count(seed):
    # Lane 2 is noise-free and counts up by one a sample from ramp_start for
    # ramp_length samples, with single steps planted as pattern errors.
    # After the ramp its codes stand still, so every sample mismatches, and
    # the lane loses its valid for 400 cycles.
    ramp_start, ramp_length = FIRST_PULSE + 2000, 3000
    ramp_end = ramp_start + ramp_length
    flat_lane = replace(QUIET, noise=0.0)
    channels = [flat_lane if channel // 4 == 2 else QUIET for channel in range(NUM_CHANNELS)]
    others = [channel for channel in range(NUM_CHANNELS) if channel // 4 != 2]
    pulses = [(channel, ramp_start + 150 * index + 0.5, 900 + 100 * index)
              for index, channel in enumerate(others)]
    pulses += [(channel, ramp_end + 12000 + 150 * index + 0.25, 900 + 100 * index)
               for index, channel in enumerate(others)]
    plan = Plan(ramp_end + 26000, channels=channels, pulses=pulses,
                gaps=((2, 4 * (ramp_end + 5000), 400),))
    for channel in range(8, 12):
        for sample in range(ramp_start, ramp_end):
            plan.step(channel, sample, ramp_end, 1)
    planted = [(8, 700), (9, 1200), (9, 2100), (10, 1500), (11, 400)]
    for channel, offset in planted:
        plan.step(channel, ramp_start + offset, ramp_end, 6)
    plan.params.update({"ramp_start": ramp_start, "ramp_end": ramp_end, "planted": len(planted)})
    return plan


def inverted_trimmed_inputs(seed):
    # Lane 0 and channels 6 and 7 have negative-going pulses on a high
    # pedestal. Three pulses a channel on channels 0 to 7.
    first, spacing = FIRST_PULSE, 1500
    inverted = replace(QUIET, pedestal=15000.0, invert=True)
    channels = [inverted if channel in (0, 1, 2, 3, 6, 7) else QUIET for channel in range(NUM_CHANNELS)]
    pulses = [(channel, first + spacing * index + 37 * channel + 0.5, 700 + 800 * index + 50 * channel)
              for index in range(3) for channel in range(8)]
    plan = Plan(first + 3 * spacing + 2000, channels=channels, pulses=pulses)
    plan.params.update({"pulses_per_channel": 3})
    return plan


def budget_burst_cap(seed):
    # Rounds with a pulse on every channel at the same sample, so that
    # sixteen events wait for credits at once. The third round has three
    # pulses a channel.
    first, spacing = FIRST_PULSE, 3000
    pulses = [(channel, first + spacing * round_index + 0.5, 1500 + 40 * channel)
              for round_index in range(3) for channel in range(NUM_CHANNELS)]
    pulses += [(channel, first + 2 * spacing + offset + 0.5, 1500 + 40 * channel)
               for offset in (600, 1200) for channel in range(NUM_CHANNELS)]
    # the fourth round waits for credits when the first engineering packet,
    # 1 ms after lock, is due
    late_round = SAMPLES_PER_MS - 250
    pulses += [(channel, late_round + 0.5, 1500 + 40 * channel) for channel in range(NUM_CHANNELS)]
    plan = Plan(SAMPLES_PER_MS + 2000, pulses=pulses)
    plan.params.update({"first": first, "spacing": spacing, "late_round": late_round})
    return plan



def budget_zero_mid_packet(seed):
    # one pulse while the event counter holds its last credits, a second
    # once it is empty, and room for a PPS packet behind each
    first, spacing = FIRST_PULSE, 2500
    pulses = [(3, first + spacing + 0.5, 2000), (9, first + 3 * spacing + 0.5, 2000)]
    plan = Plan(first + 6 * spacing, pulses=pulses)
    plan.params.update({"first": first, "spacing": spacing, "early_channel": 3,
                        "late_channel": 9})
    return plan


def ecc_errors_under_traffic(seed):
    # Four bursts of traffic. Single-bit errors land in the first, a data
    # double error on the lone event of channel 5 in the quiet after it, a
    # link double error after the second and a free-list double error on the
    # lone event of channel 9 after the third. A link word is read only where
    # a list holds three events or more, so the sink stalls before each.
    rate = 100_000
    bursts = [(FIRST_PULSE, 16000), (21000, 29000), (34000, 42000), (48000, 56000)]
    pulses = []
    for index, (start, end) in enumerate(bursts):
        pulses += _random_pulses(seed, 10 + index, range(NUM_CHANNELS), rate, start, end)
    data_target, free_target = 17500, 43500
    pulses += [(5, data_target + 0.5, 2000.0), (9, free_target + 0.5, 2000.0)]
    plan = Plan(58000, pulses=pulses)
    plan.params.update({"single_data": 6000, "single_free": 7000, "single_link_stall": 8000,
                        "single_link": 14000, "data_stall": 15000, "data_target": data_target,
                        "data_resume": 19000, "link_stall": 23000, "link_flip": 30000,
                        "free_stall": 40000, "free_arm": 43000, "free_target": free_target,
                        "traffic_d": 48000, "data_channel": 5, "free_channel": 9})
    return plan


def config_upset_under_traffic(seed):
    # traffic on every channel while copies of the configuration are upset
    plan = Plan(26000, pulses=_random_pulses(seed, 20, range(NUM_CHANNELS), 60_000, FIRST_PULSE, 24000))
    plan.params.update({"first_upset": 6000, "spacing": 2000})
    return plan


def commit_forced_report_energy(seed):
    # Trains of 50-sample square pulses on channels 2, 6 and 10, one every
    # PEAK_DELAY + PILEUP_GUARD + 1 (456) samples, so each opens right after
    # the report point of the one before and the channel is never idle. A
    # COMMIT at commit_at is then applied by force 131,072 sample periods
    # later, at about forced_at. The last pulse of each train leaves an event
    # awaiting its report there: channel 2 still open 40 samples after its
    # open, channel 6 closed and before its flat-top sample (120 after the
    # open, PEAK_DELAY 200), and channel 10 closed and past it (300 after).
    first, high, period = FIRST_PULSE, 50, 456
    commit_at = first + 3000
    forced_at = commit_at + 131_072 - 4
    last_pulses = {2: (40, 42), 6: (120, 50), 10: (300, 150)}
    plan = Plan(forced_at + 4000)
    for channel, (offset, length) in last_pulses.items():
        start = forced_at - offset
        plan.step(channel, start, start + length, 1000)
        start -= period
        while start >= first:
            plan.step(channel, start, start + high, 1000)
            start -= period
    plan.params.update({"commit_at": commit_at, "forced_at": forced_at})
    return plan


def admission_full_buffer(seed):
    # Trains of 8-sample square pulses, one every 32 samples, behind a sink
    # that never takes a word. Channels 0 to 11 fill the buffer up to the
    # reserve of the idle channels 12 to 15 (4 x 64 entries), which then take
    # their reserve and fill it. The sink opens at release.
    first, high, period = FIRST_PULSE, 8, 32
    early_end = first + 11_500
    late_start, late_end = early_end + 500, early_end + 500 + 100 * period
    release = late_end + 500
    plan = Plan(release + 4000)
    for channel in range(NUM_CHANNELS):
        start, end = (first, early_end) if channel < 12 else (late_start, late_end)
        for pulse in range(start + channel, end, period):
            plan.step(channel, pulse, pulse + high, 1000)
    plan.params.update({"release": release})
    return plan


# Forced apply against the pile-up window. Every channel runs a train of
# 30-sample square pulses, one every PEAK_DELAY + PILEUP_GUARD + 1 (301)
# samples, so it is never idle and the COMMIT at commit_at is applied by force
# at forced_at (one sample earlier on slots 2 and 3). The last event of
# each train awaits its report there with a second pulse near the apply
# sample, second_N the period of its rising edge. Channels 0 to 7 are still
# open at the apply (a 14-sample pulse from forced_at - 24, then a gap shorter
# than FALL_QUAL), channels 8 to 15 closed (a 14-sample pulse from
# forced_at - 60). The second edges fall before, on and after the apply
# sample in both groups, and a shift of one sample either way still leaves
# edges on the apply sample and on the one before it.
FORCED_PILEUP_PERIOD = 301
FORCED_PILEUP_SECOND = (-1, 0, -2, -1, -2, 1, 0, -8, -1, 0, -2, -1, -2, 1, 0, 40)


def _forced_trains(shift):
    first = FIRST_PULSE
    commit_at = first + 3000 + shift
    forced_at = commit_at + 131_072 - 2
    plan = Plan(forced_at + 4000)
    for channel, offset in enumerate(FORCED_PILEUP_SECOND):
        still_open = channel < NUM_CHANNELS // 2
        start = forced_at - (24 if still_open else 60)
        second = forced_at + offset
        plan.step(channel, start, start + 14, 1000)
        plan.step(channel, second, second + 40, 1000)
        start -= FORCED_PILEUP_PERIOD
        while start >= first:
            plan.step(channel, start, start + 30, 1000)
            start -= FORCED_PILEUP_PERIOD
        plan.params[f"second_{channel}"] = second
        plan.params[f"open_at_apply_{channel}"] = int(still_open)
    plan.params.update({"commit_at": commit_at, "forced_at": forced_at})
    return plan


def commit_forced_pileup(seed):
    return _forced_trains(0)


# The same trains one sample earlier put a 16-sample baseline block start
# three samples after the apply sample of slots 2 and 3, and four after
# that of slots 0 and 1.
def commit_forced_restart(seed):
    return _forced_trains(-1)


# A second restarting take a few samples before the first one settles. Each
# round commits a new CH_PZ that every channel takes at take_N, and another
# that it takes at second_N, `distance` samples before the shaping of the
# first restart settles (at take_N + 4 + 2k + m). A square on channel 4 rises
# at that settle point, where the channel is not live.
RESTART_DISTANCES = (1, 2, 4, 3)
RESTART_RISE = 64
RESTART_FLAT = 40


def commit_restart_at_settle(seed):
    first, spacing = FIRST_PULSE + 1000, 1200
    settle = 4 + 2 * RESTART_RISE + RESTART_FLAT
    plan = Plan(first + len(RESTART_DISTANCES) * spacing + 1000)
    for index, distance in enumerate(RESTART_DISTANCES):
        take = first + index * spacing
        _square(plan, 4, take + settle, 20, 400)
        plan.params.update({f"take_{index}": take, f"second_{index}": take + settle - distance})
    plan.params.update({"rounds": len(RESTART_DISTANCES), "rise": RESTART_RISE, "flat": RESTART_FLAT, "pulse_channel": 4})
    return plan


# The same against a baseline reacquisition. A square on every channel opens
# an event in FIXED mode that MAX_DURATION closes at c, the window refills
# from the first block after c, and the eighth block comes into use at the
# block start S, nine blocks of 8 samples after the first one. A new CH_PZ is
# taken `distance` samples before S. Sample n is file period n + 7, with the
# reset released at phase 0 and no lane skew.
REACQUISITION_MAX_DURATION = 100
REACQUISITION_BLOCK = 8
LOCK_PERIOD = 7


def commit_restart_at_reacquisition(seed):
    first, spacing = FIRST_PULSE + 1000, 600
    plan = Plan(first + len(RESTART_DISTANCES) * spacing + 1000)
    for index, distance in enumerate(RESTART_DISTANCES):
        opened = first + index * spacing
        close = opened + REACQUISITION_MAX_DURATION
        for channel in range(NUM_CHANNELS):
            _square(plan, channel, opened, REACQUISITION_MAX_DURATION + 1)
        block = -(-(close - LOCK_PERIOD + 1) // REACQUISITION_BLOCK) * REACQUISITION_BLOCK
        settle = block + 9 * REACQUISITION_BLOCK + LOCK_PERIOD
        plan.params.update({f"open_{index}": opened, f"settle_{index}": settle, f"take_{index}": settle - distance})
    plan.params.update({"rounds": len(RESTART_DISTANCES), "max_duration": REACQUISITION_MAX_DURATION})
    return plan


def time_set_block_start(seed):
    # Four TIME_SET cases while stopped, each on its own channel: a load that
    # sets the count back by 1, 2 and 3 samples onto the block that started
    # right after a block ended, and one back by 2 followed 4 samples later by
    # a second load back onto the same block start. 8-sample blocks. Each
    # channel has saturated samples between the block end and the load, a
    # pedestal step 28 samples before the load so that each block's result
    # differs from the one before, and a pulse 12 samples after the load.
    # Sample n is file period n + LOCK_PERIOD, with the reset released at
    # phase 0 and no lane skew, and the count equals n until the first load.
    lock_period = 7
    cases = [(3, 8001, 1), (7, 11003, 2), (11, 14006, 3), (15, 17000, 2)]
    index_offset = 0
    plan = Plan(20000, pulses=[(channel, start + 12 + lock_period + 0.5, 1500.0) for channel, start, _ in cases])
    for number, (channel, start, back) in enumerate(cases):
        value = start - index_offset - back
        if value % 8 or (value - 1) % 8 != 7:
            raise ValueError(f"case {number}: load value {value} is not a block start after a block end")
        for sample in range(start - back, start):
            plan.saturate(channel, sample + lock_period)
        plan.step(channel, start - 28 + lock_period, 20000, 200)
        plan.params.update({f"load_at_{number}": start, f"load_value_{number}": value, f"channel_{number}": channel})
        index_offset = start - value
    plan.params.update({"cases": len(cases), "second_load_at": 17004, "second_load_value": 17000 - index_offset,
                        "lock_period": lock_period})
    return plan

# Dual-gain pairing. Square steps give opens to the sample: with FAST_SHIFT 0
# the trigger sees a step of 1000 counts at its first sample. A step of 20000
# clips at full scale, so every sample of it is saturated.
SQUARE = 1000
CLIP = 20000


def _square(plan, channel, start, length, level=SQUARE):
    plan.step(channel, start, start + length, level)


def _saturating(plan, channel, start, length, clipped=5, lead=2):
    """A square pulse that clips after its first samples.

    A pulse whose open sample is saturated opens in its own hold-off and is
    no event, so the clip starts `lead` samples after the step.
    """
    _square(plan, channel, start, lead)
    _square(plan, channel, start + lead, clipped, CLIP)
    _square(plan, channel, start + lead + clipped, length - lead - clipped)


def flags_each_class(seed):
    # On channels 1 and 2 a short pulse opens an event, a second one opens the
    # trigger in its dead time, and a third just after the dead time is an
    # event piled up by the second: 600 samples long (ULTRAWIDE) on channel 1,
    # clipped (SATURATED, closed at MAX_DURATION) on channel 2. Channel 5 has
    # a 600-sample pulse with a hit on CPD channel 15 five samples later.
    start = FIRST_PULSE + 500
    plan = Plan(start + 8000)
    for channel in (1, 2):
        _square(plan, channel, start, 20)
        _square(plan, channel, start + 420, 20)
    _square(plan, 1, start + 480, 600)
    _saturating(plan, 2, start + 480, 100)
    _square(plan, 5, start + 1000, 600)
    _square(plan, 15, start + 1005, 20)
    # both gains of pair 8 and 9 clip, so the low gain is kept as SATURATED
    _saturating(plan, 8, start + 1500, 100)
    _saturating(plan, 9, start + 1500, 100)
    plan.params["max_duration"] = 2000
    return plan


def pair_tie_same_cycle(seed):
    # Three rounds of equal square pulses 20 samples long, so that both
    # reports of a pulse come at open + 48: neither saturated, the high gain
    # clipped, the low gain clipped. Pair 0 has both channels in slot 1 of
    # lanes 0 and 1, pair 1 the low gain one slot ahead on lane 2, pair 2
    # slot 3 against slot 0 of the next sample period (the low-gain pulse one
    # sample later), pair 3 slots 2 and 3 of two lanes. Pair 4 puts a
    # one-sample clip on a long high-gain pulse at and just after the low
    # gain's report point, then an over-range flag on a pedestal sample after
    # the high gain's close, with its fall run qualified by that report point
    # and not yet.
    first, spacing, length = FIRST_PULSE, 1500, 20
    pairs = ((1, 5, 0), (11, 10, 0), (3, 12, 1), (6, 15, 0))
    # lane 1 a cycle late, so that the lanes meet the stage only after deskew
    plan = Plan(first + 4 * spacing + 2000, skew=(0, 1, 0, 0))
    for round_index in range(3):
        start = first + round_index * spacing
        for high, low, late in pairs:
            if round_index == 1:
                _saturating(plan, high, start, length)
            else:
                _square(plan, high, start, length)
            if round_index == 2:
                _saturating(plan, low, start + late, length)
            else:
                _square(plan, low, start + late, length)
    for round_index, clip_at in enumerate((48, 49)):
        start = first + round_index * spacing
        _square(plan, 9, start, 200)
        _square(plan, 9, start + clip_at, 1, CLIP)
        _square(plan, 13, start, length)
    for round_index, high_length in ((2, 27), (3, 37)):
        start = first + round_index * spacing
        _square(plan, 9, start + 3, high_length)
        plan.saturate(9, start + 45)
        _square(plan, 13, start, length)
    plan.params.update({"first": first, "spacing": spacing, "rounds": 4})
    return plan


def pair_unmatched_window_edge(seed):
    # Square pulses 6 samples long with RISE_QUAL and FALL_QUAL 4 and
    # PEAK_DELAY 1, so the report point is q + 16. In each round pair 0 has
    # the low gain W samples after the high gain, pair 1 W + 1, pair 2 the
    # high gain W after the low gain and pair 3 W + 1. The rounds run with
    # PAIR_WINDOW 15 (the earlier pulse clipped in the second) and 0.
    first, spacing, length = FIRST_PULSE, 1500, 6
    plan = Plan(first + 4 * spacing + 2000)
    for round_index, window in enumerate((15, 15, 0)):
        start = first + round_index * spacing
        for (early, late), gap in (((0, 5), window), ((2, 7), window + 1), ((13, 8), window), ((15, 10), window + 1)):
            if round_index == 1:
                _saturating(plan, early, start, length, 2)
            else:
                _square(plan, early, start, length)
            _square(plan, late, start + gap, length)
    plan.params.update({"first": first, "spacing": spacing})
    return plan


def pair_commit_mid_pulse(seed):
    # A: a clipped high-gain pulse on channel 4 open for 1500 samples, its
    # low gain kept at open + 48, and a COMMIT that disables the pair and
    # sets PAIR_WINDOW to 0 in between; a second low-gain pulse after it.
    # B and C: the low gain opens 12 samples before the high gain, with a
    # COMMIT between the two qualifications that disables pair 1 (B) or
    # enables pair 2 (C). D: the same with PAIR_WINDOW widened from 4 to 15.
    # E: a match of 4 and 5 like A, a COMMIT that pairs 4 with 6 and 5 with 7
    # while the high gain is open, then a pulse on 5 and 7 and one on 4 and 6.
    # F: six rounds of pair 4 (14, 10), the low gain 8 samples ahead, with a
    # COMMIT that disables the pair one cycle later each round, across the
    # cycle M(q) + 22 of the high gain's qualification.
    first, spacing = FIRST_PULSE, 3000
    case_f, rounds_f, spacing_f = first + 6 * spacing, 6, 1000
    plan = Plan(case_f + rounds_f * spacing_f + 2000)
    case_a = first
    _saturating(plan, 4, case_a, 1500)
    _square(plan, 5, case_a, 20)
    _square(plan, 5, case_a + 600, 20)
    for index, (high, low, gap) in enumerate(((8, 9, 12), (12, 13, 12), (0, 1, 10))):
        start = first + (index + 1) * spacing
        _square(plan, low, start, 20)
        _square(plan, high, start + gap, 20)
    case_e = first + 4 * spacing
    _saturating(plan, 4, case_e, 1500)
    _square(plan, 5, case_e, 20)
    _square(plan, 5, case_e + 600, 20)
    _square(plan, 7, case_e + 600, 20)
    _square(plan, 4, case_e + 2000, 20)
    _square(plan, 6, case_e + 2000, 20)
    for index in range(rounds_f):
        start = case_f + index * spacing_f
        _square(plan, 10, start, 20)
        _square(plan, 14, start + 8, 20)
    plan.params.update({"case_a": case_a, "case_b": first + spacing, "case_c": first + 2 * spacing,
                        "case_d": first + 3 * spacing, "case_e": case_e, "commit_a": case_a + 300,
                        "case_f": case_f, "rounds_f": rounds_f, "spacing_f": spacing_f})
    return plan


def pair_veto(seed):
    # CPD 15 against pairs 0 (4, 5), 1 (8, 9) and 2 (0, 1) with VETO_WINDOW
    # 10, one case a round: flagging in the first three rounds, discarding in
    # the last three. Entries are (high, low, low-gain delay, high gain
    # clipped, CPD offset from the high-gain open).
    first, spacing = FIRST_PULSE, 1000
    cases = ((4, 5, 0, False, 5), (8, 9, 12, False, 22), (0, 1, 12, True, 22),
             (4, 5, 0, False, 5), (0, 1, 12, True, -10), (8, 9, 0, True, 3))
    plan = Plan(first + (len(cases) + 1) * spacing + 2000)
    for index, (high, low, delay, clipped, cpd) in enumerate(cases):
        start = first + index * spacing
        if clipped:
            _saturating(plan, high, start, 20)
        else:
            _square(plan, high, start, 20)
        _square(plan, low, start + delay, 20)
        _square(plan, 15, start + cpd, 20)
    plan.params.update({"first": first, "spacing": spacing, "discard_from": 3})
    return plan


# The commit time-out and the square train that keeps channels 2 and 3 busy
# through it: events 600 samples high, then exactly FALL_QUAL (200) low, and
# a pulse that opens while the event awaits its report (VETO_WINDOW 1000).
COMMIT_TIMEOUT_SAMPLES = 131_072
TRAIN_PERIOD = 1600


def pair_partner_lost(seed):
    # A: ACQ_EN cleared while the absorbed high gain is still open, and
    # between the two opens of a pulse. B: REALIGN while it is open. C: a
    # COMMIT that restarts both channels while it is open, then a pulse on
    # each channel alone. D: the commit time-out, landing while both
    # channels of a pair await the report of a matched pulse. E: reset
    # while the absorbed high gain is open, then pulses alone and a pair.
    first = FIRST_PULSE
    case_a, case_b, case_c = first, first + 6000, first + 10000
    train = first + 18000
    # the forced apply lands about 4 samples before commit + time-out, and
    # should fall 100 samples into an event's wait for its report
    train_events = 82
    commit_d = train + TRAIN_PERIOD * train_events + 905 + 4 - COMMIT_TIMEOUT_SAMPLES
    train_end = train + TRAIN_PERIOD * (train_events + 8)
    case_e = train_end + 2000
    after_e = case_e + 4000
    plan = Plan(after_e + 8000)
    _saturating(plan, 4, case_a, 2000)
    _square(plan, 5, case_a, 20)
    _square(plan, 5, case_a + 3000, 20)
    _square(plan, 4, case_a + 3010, 20)
    _saturating(plan, 8, case_b, 2000)
    _square(plan, 9, case_b, 20)
    _saturating(plan, 12, case_c, 2000)
    _square(plan, 13, case_c, 20)
    _square(plan, 13, case_c + 3000, 20)
    _square(plan, 12, case_c + 5000, 20)
    for period_start in range(train, train_end, TRAIN_PERIOD):
        for channel in (2, 3):
            _square(plan, channel, period_start, 600)
            _square(plan, channel, period_start + 800, 600)
    _saturating(plan, 4, case_e, 2000)
    _square(plan, 5, case_e, 20)
    _square(plan, 4, after_e, 20)
    _square(plan, 5, after_e + 2000, 20)
    _square(plan, 4, after_e + 4000, 20)
    _square(plan, 5, after_e + 4003, 20)
    plan.params.update({"case_a": case_a, "case_b": case_b, "case_c": case_c, "train": train,
                        "commit_d": commit_d, "train_end": train_end, "case_e": case_e,
                        "after_e": after_e, "cycle_budget": 4 * (after_e + 8000) + 600_000})
    return plan


FLARE_PAIRS = ((0, 4), (5, 1), (2, 3), (7, 6), (8, 12), (13, 9), (10, 11), (15, 14))


def pair_flare(seed):
    return _pair_flare(1.0)


def pair_flare_commits(seed):
    return _pair_flare(1.0)


def _pair_flare(duration_ms):
    # One pulse train a detector at 200 kcps, read through a high gain with
    # ringing and a low gain at an eighth of it. One pulse in a hundred
    # clips the high gain and rarely the low gain.
    samples = FIRST_PULSE + int(duration_ms * SAMPLES_PER_MS) + 2000
    spectrum = adc.Spectrum(lines=(adc.Line(662.0, 0.6, 0.03),), continuum=0.39, continuum_kev=(30.0, 2000.0),
                            overload=0.01, overload_kev=(9000.0, 60000.0))
    channels = [QUIET] * NUM_CHANNELS
    for high, _ in FLARE_PAIRS:
        channels[high] = replace(HIGH_GAIN, rate_cps=200_000, spectrum=spectrum)
    pairs = [adc.GainPair(high, low, 0.125) for high, low in FLARE_PAIRS]
    plan = Plan(samples, channels=channels, pairs=pairs)
    plan.params["traffic_end"] = samples - 2000
    return plan


# Constant-fraction timing. Heights run from 200 counts, where b reaches
# about -3.7 times the height and so arms with margin over CFD_ARM = 512,
# to 15000, under the 15383 counts left above the 1000-count pedestal.
CFD_LOWEST = 200.0
CFD_HIGHEST = 15000.0
CFD_SPACING = 2500


def _cfd_subsample(seed, channel_stim, per_channel, delay=4, arm=512):
    import numpy as np  # pylint: disable=import-outside-toplevel
    rng = np.random.default_rng([seed, 11])
    pulses = []
    for channel in range(NUM_CHANNELS):
        for index in range(per_channel):
            start = FIRST_PULSE + CFD_SPACING * index + 97 * channel + rng.uniform(0.0, 1.0)
            height = float(np.exp(rng.uniform(np.log(CFD_LOWEST), np.log(CFD_HIGHEST))))
            pulses.append((channel, start, height))
    plan = Plan(FIRST_PULSE + CFD_SPACING * per_channel + 2000, channels=[channel_stim] * NUM_CHANNELS,
                pulses=pulses)
    plan.params.update({"pulses_per_channel": per_channel, "last_pulse": FIRST_PULSE + CFD_SPACING * (per_channel - 1) + 1600,
                        "cfd_delay": delay, "cfd_arm": arm})
    return plan


def cfd_subsample(seed):
    return _cfd_subsample(seed, replace(QUIET, noise=0.0), 100)


def cfd_subsample_noisy(seed):
    return _cfd_subsample(seed, QUIET, 60)


# CFD_DELAY 3 puts the crossing about seven samples into the reference pulse,
# where its edge is steeper than at the default delay. The shorter delay makes
# b shallower before the crossing, so CFD_ARM drops to 256 to arm the
# 200-count pulses.
def cfd_subsample_tuned(seed):
    return _cfd_subsample(seed, replace(QUIET, noise=0.0), 100, delay=3, arm=256)


def cfd_settings_commit(seed):
    # Poisson traffic on every channel, a new CFD set and FAST_SHIFT every
    # 250 us, and one commit 5 samples into a directed pulse on channel 5
    import numpy as np  # pylint: disable=import-outside-toplevel
    rng = np.random.default_rng([seed, 12])
    end = FIRST_PULSE + 3 * SAMPLES_PER_MS
    pulses = _random_pulses(seed, 13, range(NUM_CHANNELS), 20_000, FIRST_PULSE, end, amplitudes=(150.0, 8000.0))
    mid_pulse = FIRST_PULSE + 2 * SAMPLES_PER_MS + 0.5
    pulses = [pulse for pulse in pulses if pulse[0] != 5 or abs(pulse[1] - mid_pulse) > 700]
    pulses.append((5, mid_pulse, 3000.0))
    plan = Plan(end + 3000, pulses=pulses)
    arms = (0, 100, 512, 3000, 20000, 65535)
    # FAST_SHIFT changes too, which restarts G with the channel
    commits = []
    at = FIRST_PULSE + 1000
    while at < end - 1000:
        commits.append((at, int(rng.integers(1, 16)), int(rng.integers(1, 8)), int(rng.integers(0, 256)),
                        int(rng.choice(arms)), int(rng.integers(0, 4))))
        at += SAMPLES_PER_MS // 4
    # Before the directed pulse the defaults, which time it. The set that
    # arrives in mid-pulse never arms, so it would leave the event NO_CFD.
    commits = [commit for commit in commits if abs(commit[0] - mid_pulse) > 1000]
    commits += [(int(mid_pulse) - 600, 4, 4, 16, 512, 2), (int(mid_pulse) + 5, 4, 4, 16, 65535, 2)]
    commits.sort()
    for index, (at, delay, fraction, window, arm, fast_shift) in enumerate(commits):
        plan.params[f"commit_{index}_at"] = at
        plan.params[f"commit_{index}_cfd"] = delay | fraction << 4 | window << 8 | arm << 16
        plan.params[f"commit_{index}_fast_shift"] = fast_shift
    plan.params.update({"commits": len(commits), "mid_pulse": int(mid_pulse), "mid_channel": 5,
                        "traffic_end": end})
    return plan


FORCED_CHANNELS = (0, 1, 2, 3, 4, 5, 6, 7, 13, 14, 15)


def cfd_no_crossing(seed):
    # CFD_DELAY 15, CFD_FRACTION 7, CFD_WINDOW 20 and CFD_ARM 12000, with
    # RISE_QUAL and FALL_QUAL 1, PEAK_DELAY 1 and SAT_HOLDOFF 40:
    #   channel 8: pulses of 150 to 450 counts never arm (b about -22 times the
    #   height), and a square pulse is cut by invalid samples
    #   channel 9: the reference pulse crosses 34 samples after its start, past o + 20
    #   channel 10: a reference pulse and a square pulse into saturation
    #   channel 11: a slow pulse crosses 74 samples after its start
    #   channel 12: 30-sample square pulses cross 18 samples after the start (timed)
    # Channels 0 to 7 are held open from before ACQ_EN by a step, so a commit
    # made on it is forced after the time-out. The step ends in a saturated
    # sample, whose hold-off keeps the channel busy until a 10-sample square
    # pulse starts. That event closes 13 samples after its start and crosses at
    # 15, and the pulses start 8 to 18 samples before the nominal forced apply.
    # Channels 13 to 15 do the same.
    holdoff = 40
    step_start = FIRST_PULSE
    commit_at = step_start + 50
    # the forced apply in stimulus samples, from the COMMIT written at commit_at
    forced = commit_at + 131_072 - 3
    # noiseless, so that b stays exactly 0 between a square pulse and its crossing
    quiet = replace(QUIET, noise=0.0)
    slow = replace(quiet, shape=adc.PulseShape(rise_ns=800.0, decay_ns=3000.0))
    channels = [slow if channel == 11 else quiet for channel in range(NUM_CHANNELS)]
    first = step_start + 1000
    pulses = []
    for index, height in enumerate((150.0, 250.0, 350.0, 450.0)):
        pulses.append((8, first + 1500 * index + 0.25, height))
    for index, height in enumerate((1000.0, 3000.0, 8000.0)):
        pulses.append((9, first + 1500 * index + 0.5, height))
        pulses.append((11, first + 4000 * index + 0.75, height))
    pulses.append((10, first + 0.125, 60000.0))
    # a square pulse like channel 12's, cut by 2 invalid samples on lane 2
    # 10 samples after its start, between its arming and its crossing
    cut = first + 20000
    plan = Plan(forced + 3000, channels=channels, pulses=pulses, gaps=((2, CYCLES_PER_SAMPLE * (cut + 10), 8),))
    plan.step(8, cut, cut + 30, 2000)
    for index in range(3):
        start = first + 1500 * index
        plan.step(12, start, start + 30, 2000)
    # a square pulse whose second sample saturates
    saturating = first + 12000
    plan.step(10, saturating, saturating + 1, 2000)
    plan.step(10, saturating + 1, saturating + 100, 20000)
    for index, channel in enumerate(FORCED_CHANNELS):
        pulse = forced - 8 - index
        step_end = pulse - holdoff + 1
        plan.step(channel, step_start, step_end, 3000)
        plan.step(channel, step_end - 1, step_end, 20000)
        plan.step(channel, pulse, pulse + 10, 2000)
    plan.params.update({"commit_at": commit_at, "forced": forced, "sat_holdoff": holdoff, "first": first})
    return plan


# Pulses shaped like those of the reference document, "The SiPM Array Data
# Acquisition Algorithm Applied to the GECAM Satellite Payload", section 3.1
# (Figure 4): a rise of about 300 ns, about 2 us over threshold and an
# undershoot that ends near 4 us. We take a straight 34-sample edge, a 600 ns
# decay and a 6 % undershoot lobe that brings the waveform back to zero at
# 445 samples.
REFERENCE_SHAPE = adc.LinearEdgeShape(rise_samples=34.0, decay_ns=600.0, undershoot_depth=0.06,
                                      undershoot_end_ns=4200.0)
REFERENCE_PULSES = 20
REFERENCE_SPACING = 1200
REFERENCE_STAGGER = 50
# At 200 kcps a channel's pulses are on average 562.5 samples apart, so most
# land before the previous pulse's undershoot has ended. The spread test
# draws each arrival over the first half of its 1200-sample slot, which keeps
# pulses 600 to 1800 samples apart, each after the undershoot before it.
RATE_GAP = SAMPLES_PER_MS * 1000 / 200_000
REFERENCE_SPREAD = 600
POISSON_PULSES = 100


def _far_apart(rng, channel, index, previous):
    return FIRST_PULSE + REFERENCE_SPACING * index + REFERENCE_STAGGER * channel + rng.uniform(0.0, 1.0)


def _spread(rng, channel, index, previous):
    return FIRST_PULSE + REFERENCE_SPACING * index + rng.uniform(0.0, REFERENCE_SPREAD)


def _poisson(rng, channel, index, previous):
    return previous + rng.exponential(RATE_GAP)


def _cfd_reference_shape(seed, delay, arm, spacing=_far_apart, per_channel=REFERENCE_PULSES):
    import numpy as np  # pylint: disable=import-outside-toplevel
    rng = np.random.default_rng([seed, 14])
    pedestals = rng.integers(1000, 1501, NUM_CHANNELS)
    channels = [replace(QUIET, noise=0.0, pedestal=float(pedestal), shape=REFERENCE_SHAPE) for pedestal in pedestals]
    pulses = []
    for channel in range(NUM_CHANNELS):
        # the peak stays two codes under full scale, so no pulse alone saturates
        highest = min(CFD_HIGHEST, float(adc.FULL_SCALE - 2 - pedestals[channel]))
        start = FIRST_PULSE
        for index in range(per_channel):
            start = spacing(rng, channel, index, start)
            height = float(np.exp(rng.uniform(np.log(CFD_LOWEST), np.log(highest))))
            pulses.append((channel, start, height))
    last_pulse = int(max(start for _, start, _ in pulses)) + REFERENCE_STAGGER
    plan = Plan(last_pulse + 2500, channels=channels, pulses=pulses)
    plan.params.update({"pulses_per_channel": per_channel, "last_pulse": last_pulse,
                        "cfd_delay": delay, "cfd_arm": arm})
    return plan


def cfd_reference_shape(seed):
    return _cfd_reference_shape(seed, 4, 512)


def cfd_reference_shape_tuned(seed):
    return _cfd_reference_shape(seed, 3, 256)


def cfd_reference_spaced(seed):
    return _cfd_reference_shape(seed, 4, 512, spacing=_spread)


def cfd_reference_spaced_tuned(seed):
    return _cfd_reference_shape(seed, 3, 256, spacing=_spread)


def cfd_reference_poisson_tuned(seed):
    plan = _cfd_reference_shape(seed, 3, 256, spacing=_poisson, per_channel=POISSON_PULSES)
    # pulses in dead time or merged into another's event make none of their own
    plan.params["rate_arrivals"] = 1
    return plan


# Energy spectra. Integrations are 1 ms long and open at millisecond
# boundaries, which lie a few samples after multiples of SAMPLES_PER_MS in
# stimulus samples because sample index 0 is taken at the first lock.
SPECTRA_GUARD = 1500


def _boundary_pulses(start, end, spacing, amplitude_of, boundaries, channels=range(NUM_CHANNELS)):
    """Pulses on every channel with none near a boundary, so that each report
    falls plainly in one integration."""
    pulses = []
    for channel in channels:
        at = start + 37 * channel + 0.5
        while at < end:
            if all(abs(at - SAMPLES_PER_MS * index) > SPECTRA_GUARD for index in boundaries):
                pulses.append((channel, at, amplitude_of(channel)))
            at += spacing
    return pulses


def _line_amplitude(channel):
    return 600.0 + 150.0 * channel


def spectra_line(seed):
    end = 3 * SAMPLES_PER_MS
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(4))
    return Plan(end + 6000, pulses=pulses)


def spectra_flare(seed):
    # two dual-gain detectors and a charged-particle detector on channel 15,
    # every channel at 200 kcps
    samples = 3 * SAMPLES_PER_MS + 6000
    channels = rate_channels(200_000)
    channels[0] = replace(HIGH_GAIN, rate_cps=200_000)
    channels[2] = replace(HIGH_GAIN, rate_cps=200_000)
    pairs = [adc.GainPair(0, 1, 0.125), adc.GainPair(2, 3, 0.125)]
    plan = Plan(samples, channels=channels, pairs=pairs)
    plan.params.update({"cpd_channel": 15, "veto_window": 16})
    return plan


# A 20-sample square pulse is reported PEAK_DELAY + PILEUP_GUARD (48) samples
# after its open, which comes about a sample after the step. Sample index 0
# falls about 7 stimulus samples after the start.
SWAP_REPORT_DELAY = 49
LOCK_GUESS = 7


def spectra_swap_boundary(seed):
    # Around boundaries 1 to 3 every channel gets one pulse, whose report
    # point lies offset samples from the boundary. Lane L is offset by L from
    # the other lanes, and each boundary moves the pattern by 4, so every slot
    # sees offsets -6 to 5.
    plan = Plan(3 * SAMPLES_PER_MS + 6000)
    for index, boundary in enumerate((1, 2, 3)):
        for channel in range(NUM_CHANNELS):
            offset = channel // 4 - 6 + 4 * index
            start = SAMPLES_PER_MS * boundary + LOCK_GUESS + offset - SWAP_REPORT_DELAY
            _square(plan, channel, start, 20, level=2000)
            plan.params[f"offset_{boundary}_{channel}"] = offset
    # steady traffic between the boundaries
    plan.config = replace(plan.config, pulses=tuple(
        _boundary_pulses(FIRST_PULSE, 3 * SAMPLES_PER_MS - 2000, 3000, _line_amplitude, range(4))))
    plan.params["lock_guess"] = LOCK_GUESS
    return plan


# A 2000-count step lifts the fast filter over the threshold on its first
# sample, which is the open, and the NORMAL event is dead for NORMAL_DEADTIME
# samples from there.
LIVE_DEADTIME = 450

# Per lane and boundary 1 to 4: whether the pulse's dead time ends at the
# boundary (else its open lies on it), and the samples it is moved by. Lanes
# 0 and 1 alternate dead at B - 1 and live at B with the reverse, so every
# integration of theirs changes if LIVE is split one sample early or late.
# Lanes 2 and 3 miss each boundary by one sample.
LIVE_BOUNDARY_PLAN = (
    ((True, 0), (False, 0), (True, 0), (False, 0)),
    ((False, 0), (True, 0), (False, 0), (True, 0)),
    ((True, -1), (False, 1), (True, 1), (False, -1)),
    ((False, -1), (True, 1), (False, 1), (True, -1)),
)


def spectra_live_boundary(seed):
    plan = Plan(4 * SAMPLES_PER_MS + 6000)
    for index, boundary in enumerate((1, 2, 3, 4)):
        for channel in range(NUM_CHANNELS):
            ends_dead, shift = LIVE_BOUNDARY_PLAN[channel // 4][index]
            relative = shift - LIVE_DEADTIME if ends_dead else shift
            start = SAMPLES_PER_MS * boundary + LOCK_GUESS + relative
            _square(plan, channel, start, 20, level=2000)
            plan.params[f"open_{boundary}_{channel}"] = relative
    # one more pulse inside two integrations of three
    for number in range(3):
        for channel in range(NUM_CHANNELS):
            middle = (channel + number) % 3 != 0
            if middle:
                start = SAMPLES_PER_MS * (number + 1) + SAMPLES_PER_MS // 2 + 37 * channel
                _square(plan, channel, start, 20, level=2000)
            plan.params[f"middle_{number}_{channel}"] = int(middle)
    plan.params["lock_guess"] = LOCK_GUESS
    plan.params["deadtime"] = LIVE_DEADTIME
    return plan


def spectra_commit_mid_integration(seed):
    end = 3 * SAMPLES_PER_MS
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(4))
    plan = Plan(end + 6000, pulses=pulses)
    plan.params.update({"first_commit": SAMPLES_PER_MS + SAMPLES_PER_MS // 2,
                        "second_commit": 2 * SAMPLES_PER_MS + SAMPLES_PER_MS // 2})
    return plan


def _spectra_sink_stall(boundaries):
    # the sink stalls from before boundary 2 until after boundary 4, so two
    # boundaries are deferred
    end = boundaries * SAMPLES_PER_MS
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 3000, _line_amplitude, range(boundaries + 1))
    plan = Plan(end + 6000, pulses=pulses)
    plan.params.update({"stall_from": 2 * SAMPLES_PER_MS - 10_000,
                        "stall_to": 4 * SAMPLES_PER_MS + 10_000})
    return plan


def spectra_sink_stall(seed):
    return _spectra_sink_stall(6)


def spectra_sink_stall_short(seed):
    # spectra are disabled in the deferred integration, which closes at boundary 5
    return _spectra_sink_stall(5)


def spectra_ecc(seed):
    end = 3 * SAMPLES_PER_MS
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(4))
    plan = Plan(end + 6000, pulses=pulses)
    # Flips land 1,300 samples into the 1,500-sample pulse period, after the
    # last report of every channel, so no increment is in flight on them.
    period = 1500
    plan.params["flip_at"] = FIRST_PULSE + period * ((SAMPLES_PER_MS * 4 // 3 - FIRST_PULSE) // period) + 1300
    plan.params["flip_at_late"] = FIRST_PULSE + period * ((SAMPLES_PER_MS * 7 // 3 - FIRST_PULSE) // period) + 1300
    return plan


def spectra_enable_disable(seed):
    end = 4 * SAMPLES_PER_MS
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(5))
    return Plan(end + 6000, pulses=pulses)


def spectra_enable_toggle(seed):
    end = 6 * SAMPLES_PER_MS + 4000
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 3000, _line_amplitude, range(8))
    return Plan(end + 6000, pulses=pulses)


def spectra_ecc_corners(seed):
    # Every channel reports one sample before boundary 2, so that reports of integration 0
    # still wait for their bank read after the swap.
    end = 4 * SAMPLES_PER_MS
    plan = Plan(end + 6000)
    for channel in range(NUM_CHANNELS):
        _square(plan, channel, 2 * SAMPLES_PER_MS + LOCK_GUESS - 1 - SWAP_REPORT_DELAY, 20, level=2000)
    plan.config = replace(plan.config, pulses=tuple(
        _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(5))))
    # Spectra are enabled 6,000 samples before boundary 1, once every line has its bins, and
    # the two-flip cases land after the last report of a pulse period of integration 0.
    period = 1500
    plan.params["enable_at"] = SAMPLES_PER_MS - 6000
    plan.params["flip_at"] = FIRST_PULSE + period * ((SAMPLES_PER_MS * 4 // 3 - FIRST_PULSE) // period) + 1300
    plan.params["lock_guess"] = LOCK_GUESS
    return plan


def spectra_reset_mid_readout(seed):
    # Reset 1,000 samples after boundary 2, in the readout of the first
    # integration, which takes about 2,100 samples. Lock comes back a few
    # samples after the release, so the boundaries after it lie near
    # reset_at + k ms.
    reset_at = 2 * SAMPLES_PER_MS + 1000
    end = reset_at + 3 * SAMPLES_PER_MS
    before = _boundary_pulses(FIRST_PULSE, reset_at - 500, 1500, _line_amplitude, range(3))
    after = [(channel, at + reset_at, amplitude) for channel, at, amplitude in
             _boundary_pulses(100, end - reset_at - 2000, 1500, _line_amplitude, range(4))]
    # a pulse on every channel as the reset ends
    edge = [(channel, reset_at + 10 + 0.5, 1500.0) for channel in range(NUM_CHANNELS)]
    plan = Plan(end + 6000, pulses=before + after + edge)
    plan.params["reset_at"] = reset_at
    return plan


def _spectra_quiet(pulses, spans):
    """The pulses whose reports stay clear of the given (start, end) stimulus spans."""
    return [pulse for pulse in pulses
            if not any(start - SWAP_REPORT_DELAY - 100 <= pulse[1] < end for start, end in spans)]


def spectra_time_set(seed):
    # Integrations 0 to 2 open at boundaries 1 to 3. Acquisition stops for a
    # load in the middle of integration 0, and again for a load that lands on
    # the sample of boundary 3.
    end = 4 * SAMPLES_PER_MS
    first_stop = SAMPLES_PER_MS + 40_000
    last_stop = 3 * SAMPLES_PER_MS - 3000
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(5))
    plan = Plan(end + 6000, pulses=pulses)
    plan.params.update({"first_stop": first_stop, "last_stop": last_stop,
                        "first_load_hi": 0x00ABCD, "first_load_lo": 0xFF0000,
                        "last_load_hi": 0x000012, "last_load_lo": 0x345678})
    return plan


# Lane 3 moves to a skew of one cycle in integration 0, which moves the sample
# grid one cycle later, and back in integration 1, which moves it one cycle
# earlier. REALIGN follows each move, and the pulses keep clear of both.
REALIGN_DELAY = 200
REALIGN_QUIET = 3000


def spectra_realign_moved_grid(seed):
    end = 3 * SAMPLES_PER_MS
    moves = (SAMPLES_PER_MS + 40_000, 2 * SAMPLES_PER_MS + 40_000)
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(4))
    pulses = _spectra_quiet(pulses, [(move, move + REALIGN_DELAY + REALIGN_QUIET) for move in moves])
    plan = Plan(end + 6000, pulses=pulses)
    for index, move in enumerate(moves):
        plan.params[f"move_{index}"] = move
    plan.params["realign_delay"] = REALIGN_DELAY
    return plan


# ACQ_EN is cleared 20 samples before boundary 2, while the pulses on the
# late channels are open, and set again 50,000 samples into integration 1.
# Those events report after the boundary. The pulses on the blocked channels
# start after the clear and open nothing.
ACQ_LATE_CHANNELS = (2, 7, 8, 13)
ACQ_BLOCKED_CHANNELS = (0, 5, 10, 15)


def spectra_acq_disable(seed):
    end = 3 * SAMPLES_PER_MS
    late_start = 2 * SAMPLES_PER_MS + LOCK_GUESS - 30
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(4))
    plan = Plan(end + 6000, pulses=pulses)
    for channel in ACQ_LATE_CHANNELS:
        _square(plan, channel, late_start, 20, level=2000)
    for channel in ACQ_BLOCKED_CHANNELS:
        _square(plan, channel, late_start + 20, 20, level=2000)
    plan.params.update({"late_start": late_start, "clear_at": late_start + 10,
                        "resume": 2 * SAMPLES_PER_MS + 50_000})
    for channel in ACQ_LATE_CHANNELS:
        plan.params[f"late_{channel}"] = 1
    for channel in ACQ_BLOCKED_CHANNELS:
        plan.params[f"blocked_{channel}"] = 1
    return plan


def spectra_flush(seed):
    # The sink stalls 30,000 samples into integration 0 and a FLUSH follows
    # with events resident. Pulses on every channel report while the flush
    # and rebuild run. A second FLUSH comes during the readout of integration
    # 0, with a spectrum packet held on the stalled stream and the events of
    # a pulse on every channel resident behind it.
    end = 3 * SAMPLES_PER_MS
    stall = SAMPLES_PER_MS + 30_000
    flush = stall + 2000
    readout_pulses = 2 * SAMPLES_PER_MS + LOCK_GUESS + 100
    readout_stall = 2 * SAMPLES_PER_MS + 600
    pulses = _boundary_pulses(FIRST_PULSE, end - 2000, 1500, _line_amplitude, range(4))
    pulses += [(channel, flush + 20 + 37 * channel + 0.5, _line_amplitude(channel))
               for channel in range(NUM_CHANNELS)]
    pulses += [(channel, readout_pulses + 20 * channel + 0.5, _line_amplitude(channel))
               for channel in range(NUM_CHANNELS)]
    plan = Plan(end + 6000, pulses=pulses)
    plan.params.update({"stall": stall, "flush": flush, "readout_stall": readout_stall,
                        "readout_flush": readout_stall + 200})
    return plan


def _with_spectra(plan, period_ms, budget=None):
    """Spectra at the given period, with a quiet tail long enough for the last
    integration to close and be sent after the traffic."""
    tail = (period_ms + 1) * SAMPLES_PER_MS
    plan.params.setdefault("end", plan.config.samples - 100)
    plan.config = replace(plan.config, samples=plan.config.samples + tail)
    plan.params["spec_period"] = period_ms
    if budget is not None:
        plan.params["spec_budget"] = budget
    return plan


def _fairness_spectra(integrations):
    # Windows from 0.5 ms, once every channel is backlogged. 150 words per 10 us sends a
    # 16-channel readout in 0.55 ms. Spectra are disabled a quarter into the last
    # integration, and its readout after the next boundary falls in the last window.
    plan = _fairness(integrations + 1.55, first_edge_ms=0.5)
    # a quiet quarter millisecond for the drain after the traffic
    plan.config = replace(plan.config, samples=plan.config.samples + SAMPLES_PER_MS // 4)
    plan.params.update({"spec_period": 1, "spec_budget": 150, "spec_integrations": integrations,
                        "spec_stop": integrations * SAMPLES_PER_MS + SAMPLES_PER_MS // 4})
    return plan


def fairness_quarter_spectra(seed):
    return _fairness_spectra(3)


def fairness_quarter_spectra_short(seed):
    return _fairness_spectra(2)


def flare_200k_spectra(seed):
    return _with_spectra(_flare(20), 5)


def flare_200k_spectra_short(seed):
    return _with_spectra(_flare(2.5), 1)

# Waveform snapshots. Square steps open the trigger on a known sample, so a
# test can place references on odd and even ring counts.


def snap_force_raw(seed):
    # noise only; the test times its FORCE writes against the sample grid
    plan = Plan(FIRST_PULSE + 6000)
    plan.params.update({"force_at": FIRST_PULSE, "pre": 100, "length": 256})
    return plan


SNAP_TAP_RECORDS = ((0, 2), (1, 2), (511, 1024), (512, 1024))
SNAP_TRIGGER = 6


def snap_open_each_tap(seed):
    # Per tap, each (PRE, LENGTH) twice, with pulses an even number of
    # samples apart and the second one sample later, so that one of the two
    # records starts on an odd reference. A record is armed long enough before
    # its pulse to be ready, and after the readout of the one before.
    plan = Plan(1)
    index = 0
    pulse = FIRST_PULSE + 1000
    previous = 2
    for tap in range(4):
        for pre, length in SNAP_TAP_RECORDS:
            for odd in (0, 1):
                lead = 250 if length == 2 else 600
                pulse += (100 if previous == 2 else 700) + lead
                _square(plan, SNAP_TRIGGER, pulse + odd, 40)
                plan.params.update({f"tap_{index}": tap, f"pre_{index}": pre, f"length_{index}": length,
                                    f"pulse_{index}": pulse + odd, f"arm_{index}": pulse - lead})
                previous = length
                index += 1
    plan.config = replace(plan.config, samples=pulse + 3000)
    plan.params.update({"records": index, "trigger": SNAP_TRIGGER})
    return plan


def snap_rise_qual_255(seed):
    # two square pulses longer than RISE_QUAL 255, one sample apart on the
    # record grid, so one record starts on an odd reference
    first, spacing = FIRST_PULSE + 1500, 3000
    plan = Plan(first + 2 * spacing + 2000)
    _square(plan, 3, first, 600)
    _square(plan, 3, first + spacing + 1, 600)
    plan.params.update({"first": first, "spacing": spacing, "trigger": 3})
    return plan


def snap_continuous_flare(seed):
    # 200 kcps from the first pulse to just past the second millisecond
    # boundary, so that the first integration is read out while snapshots
    # run; spectra on four channels keep that readout short
    samples = 2 * SAMPLES_PER_MS + 3000
    plan = Plan(samples + 4000, channels=rate_channels(200_000))
    plan.params.update({"traffic_end": samples, "end": samples + 3000, "prescale": 7})
    return plan


def snap_abort_during_readout(seed):
    # pulses on the captured channels, and a stall of 100 us in packet 0
    first = FIRST_PULSE + 1000
    pulses = [(channel, first + 40 * channel + 0.5, 2500.0) for channel in (2, 9, 12)]
    pulses += [(channel, first + 20000 + 40 * channel + 0.5, 2500.0) for channel in (2, 9, 12)]
    plan = Plan(first + 32000, pulses=pulses)
    plan.params.update({"force_at": first - 300, "second_force_at": first + 20000 - 300,
                        "stall_cycles": 45_000, "stall_word": 40})
    return plan


def snap_refused_commits(seed):
    # one pulse on channel 4 between 64 and 200 counts over the baseline,
    # which a refused THR_HI of 200 would not see
    first = FIRST_PULSE + 2000
    plan = Plan(first + 4000, pulses=[(4, first + 0.5, 150.0)])
    plan.params["first"] = first
    return plan


def snap_commit_mid_record(seed):
    # A record of channel 8 on the SHAPED tap takes a new ENERGY_SHIFT and
    # threshold while it fills, and the commit of new snapshot settings
    # waits for the next arming. Pulses give the shaped words some height.
    first = FIRST_PULSE + 1000
    pulses = [(8, first + offset + 0.5, 3000.0) for offset in (200, 700, 3200, 3700, 6200, 6700)]
    plan = Plan(first + 9000, pulses=pulses)
    plan.params.update({"first": first, "spacing": 3000})
    return plan


def snap_time_set_realign(seed):
    # a square on channel 0 opens each record on a known sample, and a pulse
    # on channel 13 gives the second capture channel a shape
    first, spacing, square_at = FIRST_PULSE + 1000, 3000, 300
    plan = Plan(first + 4 * spacing + 2000, pulses=[(13, first + k * spacing + 320.5, 2000.0) for k in range(4)])
    for k in range(4):
        _square(plan, 0, first + k * spacing + square_at, 60)
    plan.params.update({"first": first, "spacing": spacing, "square_at": square_at})
    return plan


def snap_budget_zero_mid_packet(seed):
    first = FIRST_PULSE + 1000
    plan = Plan(first + 24000, pulses=[(channel, first + 500 + 0.5, 2000.0) for channel in (1, 6)])
    plan.params.update({"first": first})
    return plan


def snap_ecc(seed):
    first = FIRST_PULSE + 1000
    plan = Plan(first + 8000, pulses=[(channel, first + 100 + 0.5, 1500.0) for channel in (3, 7, 11)])
    plan.params.update({"first": first})
    return plan


def snap_reset_mid_readout(seed):
    # a pulse on the captured channels before the reset and one after it
    first = FIRST_PULSE + 1000
    reset_at = first + 1500
    pulses = [(channel, first + 100 + 0.5, 2000.0) for channel in (0, 5, 10, 15)]
    pulses += [(channel, reset_at + 4500 + 0.5, 2000.0) for channel in (0, 5, 10, 15)]
    plan = Plan(reset_at + 9000, pulses=pulses)
    plan.params.update({"first": first, "reset_at": reset_at})
    return plan


# Two armings a few cycles apart. Round N writes SNAP_ARM and SNAP_FORCE
# together so that the FORCE takes period round_N as its reference and fill
# start, then SNAP_ABORT or SNAP_ARM completing at M(round_N) + offset_N, and
# later a FORCE whose record carries the sequence number. Noise only.
SNAP_ARM_TWICE_OFFSETS = (2, 1, 0, -1)


def snap_arm_twice(seed):
    first, spacing = FIRST_PULSE + 500, 400
    rounds = 2 * len(SNAP_ARM_TWICE_OFFSETS)
    plan = Plan(first + rounds * spacing + 1000)
    for index in range(rounds):
        plan.params.update({f"round_{index}": first + index * spacing,
                            f"offset_{index}": SNAP_ARM_TWICE_OFFSETS[index // 2],
                            f"abort_{index}": int(index % 2 == 0)})
    plan.params.update({"rounds": rounds, "pre": 16, "length": 64})
    return plan


# A new prescale for the decision in progress. In FIXED mode with RISE_QUAL 3
# a square on channel 1 opens at open_N and fills a record, and one on channel
# 2 opens 60 samples later and is decided in period open_N + 68, in whose
# first three cycles a SNAP_ARM acts (arm_N from 0 to 2) after a COMMIT of a
# mask of channels 1 and 2 and SNAP_PRESCALE prescale_N.
SNAP_PRESCALE_CASES = tuple((prescale, arm) for prescale in (2, 3) for arm in (0, 1, 2))


def snap_prescale_change(seed):
    first, spacing = FIRST_PULSE + 1000, 600
    plan = Plan(first + len(SNAP_PRESCALE_CASES) * spacing + 1500)
    for index, (prescale, arm) in enumerate(SNAP_PRESCALE_CASES):
        opened = first + index * spacing
        _square(plan, 1, opened, 30)
        _square(plan, 2, opened + 60, 30)
        plan.params.update({f"open_{index}": opened, f"prescale_{index}": prescale, f"arm_{index}": arm})
    plan.params.update({"rounds": len(SNAP_PRESCALE_CASES), "last": first + len(SNAP_PRESCALE_CASES) * spacing})
    return plan


# Opens numbered past a new prescale. Each round commits SNAP_PRESCALE
# before_N and arms, gives channel 1 opens_N squares of 400 counts 600 samples
# apart, which that prescale drops, then commits after_N, and a last square at
# open_N is decided in open_N + 8, in whose cycle arm_N (0 to 3) a SNAP_ARM
# acts. The opens of the decision period are numbered from the first arming.
SNAP_NUMBERING_CASES = ((5, 3, 2), (7, 5, 3), (6, 3, 2))
SNAP_NUMBERING_SPACING = 600
SNAP_NUMBERING_HEIGHT = 400


def snap_prescale_numbering(seed):
    spacing = SNAP_NUMBERING_SPACING
    plan = Plan(1)
    start = FIRST_PULSE + 1000
    index = 0
    for before, opens, after in SNAP_NUMBERING_CASES:
        for arm in range(4):
            for number in range(opens + 1):
                _square(plan, 1, start + number * spacing, 30, SNAP_NUMBERING_HEIGHT)
            plan.params.update({f"first_{index}": start, f"before_{index}": before, f"after_{index}": after,
                                f"open_{index}": start + opens * spacing, f"arm_{index}": arm})
            start += (opens + 2) * spacing
            index += 1
    plan.config = replace(plan.config, samples=start + 1500)
    plan.params.update({"rounds": index, "last": start})
    return plan


# Random prescale changes on a trigger mask of four channels, in rounds. Each
# round commits a mode and a first prescale and arms at once, gives a random
# number of opens, and then, by kind_N:
#   0  commits a new prescale whose access holds the first cycle of period
#      inside_N, in which an open is decided when inside_open_N is 1, and arms
#      in cycle M(D) + arm_N of key_N;
#   1  commits one or two new prescales and arms at once, planned to act in
#      M(D) + arm_N of key_N;
#   2  arms with fill start early_N + 1 and commits a new prescale at once, so
#      the fill start falls in the COMMIT's access, then arms again in
#      M(D) + arm_N of key_N;
#   3  in CONTINUOUS mode without ACQ_EN, keeps an early open whose packet the
#      sink holds from stall_N on, commits a new prescale at commit_N, and lets
#      the packet go so that the unit rearms in M(D) + arm_N of key_N.
# A few opens follow, and the counters are read at read_N. Opens stay 150
# samples clear of every planned arming, so that no waveform packet holds it.
SNAP_RANDOM_MASK = (1, 2, 6, 9)
SNAP_RANDOM_HEIGHT = 400
SNAP_RANDOM_CLEAR = 150
SNAP_RANDOM_KINDS = (0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 3, 3, 3, 3)


def _random_prescale(rng, below=None):
    """1, a small divisor, a middle one or a large one, or in half the draws one under `below`."""
    if below is not None and below > 1 and rng.random() < 0.5:
        return int(rng.integers(1, below))
    draw = rng.random()
    if draw < 0.15:
        return 1
    if draw < 0.7:
        return int(rng.integers(2, 10))
    if draw < 0.85:
        return int(rng.integers(10, 300))
    return int(rng.choice([1000, 65535, int(rng.integers(1000, 65536))]))


def _other_prescale(rng, avoid, below=None):
    while True:
        value = _random_prescale(rng, below)
        if value not in avoid:
            return value


class _RandomOpens:
    """Squares on the mask channels, each channel at least `gap` samples after its last one."""

    def __init__(self, plan, rng, gap=120):
        self.plan, self.rng, self.gap = plan, rng, gap
        self.last = {channel: -gap for channel in SNAP_RANDOM_MASK}

    def add(self, sample, pair=0.0):
        """One open at the sample, or two on different channels; how many were placed."""
        free = [channel for channel in SNAP_RANDOM_MASK if self.last[channel] + self.gap <= sample]
        if not free:
            return 0
        count = 2 if len(free) > 1 and self.rng.random() < pair else 1
        for channel in self.rng.choice(free, size=count, replace=False):
            _square(self.plan, int(channel), sample, 30, SNAP_RANDOM_HEIGHT)
            self.last[int(channel)] = sample
        return count

    def run(self, first, count, gaps, pair=0.25):
        """count samples with opens from first on, the given gaps apart: the last one and the opens placed."""
        last, placed, sample = None, 0, first
        for _ in range(count):
            placed += self.add(sample, pair)
            last = sample
            sample += int(self.rng.integers(*gaps))
        return last, placed


def snap_prescale_random(seed):
    import numpy as np  # pylint: disable=import-outside-toplevel
    rng = np.random.default_rng([seed, 15])
    plan = Plan(1)
    opens = _RandomOpens(plan, rng)
    # the first two rounds arm a large prescale and then prescale 1, so neither is of kind 3
    kinds = [int(kind) for kind in rng.permutation(SNAP_RANDOM_KINDS)]
    while 3 in kinds[:2]:
        kinds = [int(kind) for kind in rng.permutation(SNAP_RANDOM_KINDS)]
    modes = [int(mode) for mode in rng.permutation([1, 2] * (len(kinds) // 2))]
    arms = {kind: [int(arm) for arm in rng.permutation(4)] for kind in range(4)}
    start = FIRST_PULSE + 1000
    for index, kind in enumerate(kinds):
        params = {f"mode_{index}": modes[index], f"prep_{index}": start, f"prep_phase_{index}": int(rng.integers(0, 4)),
                  f"kind_{index}": kind, f"arm_{index}": arms[kind].pop(0) if arms[kind] else int(rng.integers(0, 4))}
        if kind == 3:
            # open number `before` fills a record, and the later ones are numbered while it is held
            before = int(rng.integers(1, 3))
            last, numbered = opens.run(start + 40, int(rng.integers(3, 7)), (40, 81), pair=0.0)
            key = last + SNAP_RANDOM_CLEAR + int(rng.integers(0, 20))
            opens.add(key - 8)
            number = numbered + 1
            divisors = [value for value in range(2, numbered) if number % value == 0 and value != before]
            others = [value for value in range(2, number) if number % value and value != before]
            after = int(rng.choice(divisors if divisors and rng.random() < 0.5 else others))
            last, _ = opens.run(key + 60, int(rng.integers(0, 4)), (40, 81))
            last = last or key - 8
            params.update({f"mode_{index}": 2, f"before_{index}": before, f"after_{index}": after,
                           f"between_{index}": 0, f"stall_{index}": start + 50, f"commit_{index}": key - 100,
                           f"key_{index}": key, f"read_{index}": last + SNAP_RANDOM_CLEAR})
            plan.params.update(params)
            start = last + SNAP_RANDOM_CLEAR + 50
            continue
        count = int(rng.integers(2, 8)) if kind != 2 else int(rng.integers(0, 5))
        last, numbered = opens.run(start + 40, count, (40, 121))
        last = last or start
        # opens counted before the COMMIT of the new prescale
        counted = numbered
        if kind == 0:
            inside = last + SNAP_RANDOM_CLEAR
            opened = opens.add(inside - 8)
            numbered += opened
            key = inside + int(rng.integers(SNAP_RANDOM_CLEAR, SNAP_RANDOM_CLEAR + 70))
            params.update({f"inside_{index}": inside, f"inside_open_{index}": opened,
                           f"spread_{index}": int(rng.integers(0, 1000))})
        elif kind == 1:
            key = last + SNAP_RANDOM_CLEAR + int(rng.integers(0, 40))
        else:
            early = last + SNAP_RANDOM_CLEAR + int(rng.integers(0, 20))
            params.update({f"early_{index}": early, f"early_phase_{index}": int(rng.integers(0, 2))})
            # an open decided in the fill start period or a few periods on, numbered from it
            decided = early + 1 + (0 if rng.random() < 0.4 else int(rng.integers(1, 11)))
            numbered = opens.add(decided - 8)
            last, placed = opens.run(decided + 40, int(rng.integers(0, 4)), (40, 81))
            numbered += placed
            counted = numbered + 1
            key = (last or decided - 8) + SNAP_RANDOM_CLEAR + int(rng.integers(0, 20))
        opens.add(key - 8, pair=0.3)
        number = numbered + 1

        # In the rounds of kind 0 and half the others, the first prescale keeps
        # no open before the key open, and the new one is smaller than the opens
        # counted before its COMMIT and mostly divides the key open's number.
        guarded = kind == 0 or rng.random() < 0.5
        if index == 0:
            before = int(rng.integers(1000, 65536))
        elif guarded:
            before = int(rng.integers(number + 1, number + 7))
        else:
            before = _random_prescale(rng)
        divisors = [value for value in range(2, max(counted, 2)) if number % value == 0]
        if index == 1 and before != 1:
            after = 1
        elif guarded and divisors and rng.random() < 0.8:
            after = int(rng.choice(divisors))
        elif guarded:
            after = int(rng.integers(1, max(counted, 2)))
        else:
            after = _other_prescale(rng, {before})
        between = _other_prescale(rng, {before, after}) if kind == 1 and rng.random() < 0.4 else 0

        last, _ = opens.run(key + 60, int(rng.integers(0, 4)), (40, 81))
        last = last or key - 8
        params.update({f"before_{index}": before, f"after_{index}": after, f"between_{index}": between,
                       f"key_{index}": key, f"read_{index}": last + SNAP_RANDOM_CLEAR})
        plan.params.update(params)
        start = last + SNAP_RANDOM_CLEAR + 50
    plan.config = replace(plan.config, samples=start + 1500)
    plan.params.update({"rounds": len(kinds)})
    return plan


def fairness_quarter_snapshots(seed):
    # The fairness run of fairness_quarter_spectra, with continuous snapshots
    # of four channels on their own budget instead of spectra
    plan = _fairness(4.55, first_edge_ms=0.5)
    plan.config = replace(plan.config, samples=plan.config.samples + SAMPLES_PER_MS // 4)
    plan.params.update({"wave_budget": 300, "snap_length": 256, "snap_pre": 64})
    return plan


TESTS = {
    name: func
    for name, func in list(globals().items())
    if callable(func) and not name.startswith("_") and name.islower()
    and getattr(func, "__module__", None) == __name__ and name != "rate_channels"
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    if args.test not in TESTS:
        print(f"gen.py: no stimulus for test {args.test}", file=sys.stderr)
        return 2
    plan = TESTS[args.test](args.seed)
    plan.params.setdefault("instance_id", args.seed % 4)
    plan.write(args.out, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
