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
        self.params = {}

    def step(self, channel, start, end, level):
        """Shift one channel's input by level, as a baseline upset does."""
        self.steps.append((channel, int(start), int(end), int(level)))

    def write(self, out, seed):
        os.makedirs(out, exist_ok=True)
        stim = adc.generate_stimulus(self.config, seed)
        for channel, start, end, level in self.steps:
            shifted = stim.codes[channel, start:end].astype(int) + level
            stim.over_range[channel, start:end] |= shifted > adc.FULL_SCALE
            stim.codes[channel, start:end] = shifted.clip(0, adc.FULL_SCALE)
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


def _fairness(duration_ms):
    base_rate, hot = 20_000, 7
    samples = FIRST_PULSE + int(duration_ms * SAMPLES_PER_MS) + 2000
    plan = Plan(samples, channels=rate_channels(base_rate, hot=hot, hot_factor=10))
    # Offered event words per 10 us, taking the 4 us normal dead time off each
    # channel's rate, and a quarter of it as the budget.
    offered = 0.0
    for channel in range(NUM_CHANNELS):
        rate = base_rate * (10 if channel == hot else 1)
        offered += 2 * rate / (1 + rate * 4e-6)
    plan.params.update({"link_budget": max(1, round(offered / 4 / 100_000)), "hot_channel": hot,
                        "traffic_end": samples - 2000, "window": SAMPLES_PER_MS})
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
    # Lanes 0 and 2 move from no skew to one cycle, which keeps lane 1 the
    # latest and the sample grid in place. One pulse on channel 0 arrives
    # while lane 0 is off its locked phase.
    first = FIRST_PULSE
    change_at = first + 5000
    realign_at = change_at + 1500
    after = realign_at + 1500
    pulses = [(channel, first + 250 * channel + 0.5, 600 + 150 * channel) for channel in range(NUM_CHANNELS)]
    pulses += [(channel, change_at + 300 + 100 * index, 1800.0) for index, channel in enumerate((4, 7, 13, 14))]
    pulses.append((0, change_at + 800.25, 2200.0))
    pulses += [(channel, after + 250 * channel + 0.75, 600 + 150 * channel) for channel in range(NUM_CHANNELS)]
    plan = Plan(after + 250 * NUM_CHANNELS + 2000, pulses=pulses, skew=(0, 1, 0, 0))
    plan.params.update({"change_at": change_at, "realign_at": realign_at, "after": after, "spacing": 250,
                        "new_skew_0": 1, "new_skew_2": 1})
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


# Constant-fraction timing. Heights run from 200 counts, where b reaches
# about -3.7 times the height and so arms with margin over CFD_ARM = 512,
# to 15000, under the 15383 counts left above the 1000-count pedestal.
CFD_LOWEST = 200.0
CFD_HIGHEST = 15000.0
CFD_SPACING = 2500


def _cfd_subsample(seed, channel_stim, per_channel):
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
    plan.params.update({"pulses_per_channel": per_channel, "last_pulse": FIRST_PULSE + CFD_SPACING * (per_channel - 1) + 1600})
    return plan


def cfd_subsample(seed):
    return _cfd_subsample(seed, replace(QUIET, noise=0.0), 100)


def cfd_subsample_noisy(seed):
    return _cfd_subsample(seed, QUIET, 60)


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
