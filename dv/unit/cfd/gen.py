#!/usr/bin/env python3
"""Stimulus for the constant-fraction timing unit test: moving sums, flags, settings and trigger marks."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from hdq_model import cfd  # noqa: E402

NUM_SLOTS = 4
SAMPLES = 16000
TIME_BITS = 28
SAMPLE_MIN, SAMPLE_MAX = -(1 << 15), (1 << 15) - 1
# Samples before the first valid one, as after reset
HEAD = 3
# Samples from a forced apply to the restart it causes
FORCE_RESTART = 3


class Channel:
    """One channel's samples in index order, built up pulse by pulse."""

    def __init__(self, rng, samples):
        self.rng = rng
        self.n = samples
        self.valid = np.ones(samples, dtype=bool)
        self.valid[:HEAD] = False
        self.restart = np.zeros(samples, dtype=bool)
        self.sat = np.zeros(samples, dtype=bool)
        self.y = rng.integers(-3, 4, samples).astype(np.int64)
        self.delay = np.zeros(samples, dtype=np.int64)
        self.fraction = np.zeros(samples, dtype=np.int64)
        self.arm = np.zeros(samples, dtype=np.int64)
        self.window = np.zeros(samples, dtype=np.int64)
        self.shift = np.zeros(samples, dtype=np.int64)
        self.record_start = np.zeros(samples, dtype=bool)
        self.event_open = np.zeros(samples, dtype=bool)
        self.report = np.zeros(samples, dtype=bool)
        self.early = np.zeros(samples, dtype=bool)
        self.events = []

    def pulse(self, start, amplitude, rise, flat, decay, saturate=None):
        """A linear rise, a flat top and an exponential fall, clipped at the 16-bit range.

        With saturate, samples at or above that fraction of the amplitude are clipped
        there and flagged.
        """
        length = rise + flat + 6 * decay
        index = np.arange(length)
        shape = np.where(index < rise, (index + 1) / rise, 1.0)
        tail = index >= rise + flat
        shape[tail] = np.exp(-(index[tail] - rise - flat) / decay)
        values = np.round(amplitude * shape).astype(np.int64)
        stop = min(start + length, self.n)
        values = values[: stop - start]
        if saturate is not None:
            level = int(amplitude * saturate)
            clipped = values >= level
            values = np.minimum(values, level)
            self.sat[start:stop] |= clipped
        self.y[start:stop] += values
        np.clip(self.y, SAMPLE_MIN, SAMPLE_MAX, out=self.y)

    def settings_from(self, sample, **values):
        for name, value in values.items():
            getattr(self, name)[sample:] = value


def draw_settings(rng):
    arm = int(rng.choice([0, 1, rng.integers(2, 200), 512, 512, rng.integers(200, 5000), 65535]))
    window = int(rng.choice([0, 1, rng.integers(2, 40), 16, 16, rng.integers(40, 256)]))
    return dict(delay=int(rng.integers(1, 16)), fraction=int(rng.integers(1, 8)), arm=arm,
                window=window)


def directed(channel, slot):
    """One event of each no-crossing case, and crossings on both sides of the qualification.

    Returns the first sample after them.
    """
    c = channel
    base = dict(delay=4, fraction=4, arm=512, window=16)
    c.settings_from(HEAD, shift=2, **base)

    def event(o, q, report, early=False):
        c.record_start[o] = True
        c.event_open[q] = True
        c.report[report] = True
        c.early[report] = early

    start = 40 + 7 * slot
    # Too small to arm: with S = 2 the sum of a step of 20 is 80, and F * G stays above -512
    c.pulse(start, 20, 2, 10, 8)
    event(start + 2, start + 5, start + 40)
    start += 120
    # Rise too slow for the window: on a ramp the crossing comes 8D / (8 - F) = 16 samples in
    c.settings_from(start - 10, fraction=6, window=8)
    c.pulse(start, 4000, 100, 10, 20)
    event(start + 3, start + 14, start + 40)
    c.settings_from(start + 41, **base)
    start += 260
    # A fast rise into saturation
    c.pulse(start, 30000, 2, 30, 10, saturate=0.6)
    event(start + 1, start + 12, start + 40)
    start += 200
    # A forced apply before the crossing, which comes about 8 samples after the start
    c.pulse(start, 4000, 4, 20, 10)
    event(start + 1, start + 3, start + 4, early=True)
    c.restart[start + 4 + FORCE_RESTART] = True
    start += 200
    # A restart between the arming and the crossing (due at start + 9), which moves
    # the crossing out of the window
    c.settings_from(start - 10, window=8)
    c.pulse(start, 4000, 10, 20, 10)
    c.restart[start + 3] = True
    event(start + 1, start + 4, start + 40)
    c.settings_from(start + 41, **base)
    start += 200
    # A restart on a negative sample while armed, which would otherwise be a crossing
    c.pulse(start, 4000, 10, 20, 10)
    c.y[start + 5] = -5000
    c.restart[start + 5] = True
    event(start + 3, start + 5, start + 40)
    start += 200
    # A crossing before the open, and one after the qualification
    c.pulse(start, 6000, 4, 20, 10)
    event(start + 10, start + 12, start + 40)
    start += 200
    c.pulse(start, 6000, 30, 20, 10)
    event(start + 1, start + 2, start + 40)
    start += 200
    return start


def random_part(channel, rng, first):
    """Poisson pulses with events around them, gaps, restarts, saturation and setting changes."""
    c = channel
    n = c.n
    settings = draw_settings(rng)
    c.settings_from(first, **settings)
    last_report = first
    last_start = first
    position = first
    while True:
        position += int(rng.exponential(70)) + 2
        if position >= n - 400:
            break
        kind = rng.random()
        amplitude = int(np.exp(rng.uniform(np.log(8), np.log(40000))))
        rise = int(rng.choice([1, 2, 3, 4, 6, 8, 12, 20, 40, 80]))
        flat = int(rng.integers(0, 25))
        decay = int(rng.integers(3, 40))
        if kind < 0.05:
            # full-range noise for the widths of the arithmetic
            length = int(rng.integers(10, 60))
            c.y[position:position + length] = rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, length)
        elif kind < 0.15:
            c.pulse(position, amplitude, rise, flat, decay, saturate=rng.uniform(0.3, 0.95))
        else:
            c.pulse(position, amplitude, rise, flat, decay)
        if rng.random() < 0.02:
            c.sat[position + int(rng.integers(0, 30))] = True

        # Settings change before the next open, the window only there
        if rng.random() < 0.15 and position - 5 > last_report:
            settings = draw_settings(rng)
            c.settings_from(position - 5, **settings)
        if rng.random() < 0.05:
            c.settings_from(position + int(rng.integers(0, 40)),
                            **{k: v for k, v in draw_settings(rng).items() if k != "window"})

        # Trigger marks: a rise run that opens at o and qualifies RISE_QUAL - 1 later
        o = position + int(rng.integers(-4, 14))
        if o <= last_report + 1 or o <= last_start:
            continue
        last_start = o
        rise_qual = int(rng.integers(1, 13))
        q = o + rise_qual - 1
        if rng.random() < 0.08:
            # a rise run that aborts, or a Schmitt open that is not an event
            c.record_start[o] = True
            continue
        window = int(c.window[o])
        report = max(q + 16, o + window + 1) + int(rng.choice([0, 0, rng.integers(1, 40), 300]))
        if report >= n - 10:
            break
        early = rng.random() < 0.12
        if early:
            report = min(report, q + 1 + int(rng.integers(0, window + 4)))
        c.record_start[o] = True
        c.event_open[q] = True
        c.report[report] = True
        c.early[report] = early
        if early:
            c.restart[report + FORCE_RESTART] = True
        last_report = report

        # Restarts and invalid samples anywhere, events included
        if rng.random() < 0.06:
            c.restart[o + int(rng.integers(-20, 40))] = True
        if rng.random() < 0.03:
            gap = o + int(rng.integers(-20, 40))
            c.valid[gap:gap + int(rng.integers(1, 6))] = False
        if rng.random() < 0.1:
            c.settings_from(position, shift=int(rng.integers(0, 4)))
            c.restart[position] = True


def finish(channel, rng):
    """Trigger marks stay on valid samples, restarts follow every gap, and G is summed."""
    c = channel
    c.valid[HEAD:] |= (c.record_start | c.event_open | c.report)[HEAD:]
    first_valid = c.valid & ~np.concatenate([[False], c.valid[:-1]])
    c.restart |= first_valid
    c.restart &= c.valid
    c.sat &= c.valid
    # The filter width changes only at a restart
    shift = c.shift.copy()
    current = int(shift[0])
    for index in range(c.n):
        if c.restart[index]:
            current = int(shift[index])
        shift[index] = current
    c.shift = shift

    total = np.zeros(c.n, dtype=np.int64)
    history = []
    for index in range(c.n):
        if not c.valid[index]:
            total[index] = int(rng.integers(-(1 << 18), 1 << 18))
            continue
        if c.restart[index]:
            history = []
        history.append(int(c.y[index]))
        history = history[-(1 << int(c.shift[index])):]
        total[index] = sum(history)
    return total


def edge_saturation(channel, total, rng):
    """Saturated samples at either edge of the span that spoils a crossing.

    The crossings do not depend on the flags, so they are found first, and a quarter
    of them get a saturated sample at n0 - D - 2^S or one sample earlier.
    """
    c = channel
    start = cfd.segments(c.restart, c.valid)
    summed = np.where(c.valid, total, 0)
    bipolar = cfd.bipolar(summed, c.delay, c.fraction, start)
    found = cfd.find_crossings(bipolar, c.arm, c.sat, start, c.valid, c.delay, c.shift)
    for crossing in found.sample:
        if rng.random() < 0.25:
            edge = int(crossing - c.delay[crossing] - (1 << int(c.shift[crossing])))
            edge -= int(rng.integers(0, 2))
            if edge >= 0 and c.valid[edge]:
                c.sat[edge] = True


def early_at_crossings(channel, total, rng):
    """Moves most early reports onto a crossing between the qualification and the
    report, which the early report must not take."""
    c = channel
    start = cfd.segments(c.restart, c.valid)
    summed = np.where(c.valid, total, 0)
    bipolar = cfd.bipolar(summed, c.delay, c.fraction, start)
    found = cfd.find_crossings(bipolar, c.arm, c.sat, start, c.valid, c.delay, c.shift)
    qualified = None
    for n in np.flatnonzero(c.event_open | c.report):
        if c.event_open[n]:
            qualified = int(n)
        if c.report[n] and c.early[n] and qualified is not None and rng.random() < 0.7:
            between = found.sample[(found.sample > qualified) & (found.sample < n)]
            if len(between):
                c.report[n] = c.early[n] = False
                c.report[between[0]] = c.early[between[0]] = True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)

    channels = []
    totals = []
    for slot in range(NUM_SLOTS):
        channel = Channel(rng, SAMPLES)
        first = directed(channel, slot)
        random_part(channel, rng, first)
        totals.append(finish(channel, rng))
        early_at_crossings(channel, totals[-1], rng)
        edge_saturation(channel, totals[-1], rng)
        channels.append(channel)

    # Sample times start near the 2^28 wrap on odd seeds
    span = 1 << TIME_BITS
    start_time = (span - SAMPLES // 2) if options.seed % 2 else int(rng.integers(0, span))

    options.out.mkdir(parents=True, exist_ok=True)
    with open(options.out / "stimulus.txt", "w") as handle:
        handle.write(f"HEAD {SAMPLES} {start_time}\n")
        for n in range(SAMPLES):
            for slot, c in enumerate(channels):
                peak = c.report[n] and not c.early[n]
                handle.write(
                    f"{int(c.valid[n])} {int(totals[slot][n])} {int(c.sat[n])} {int(c.restart[n])} "
                    f"{int(c.shift[n])} {int(c.delay[n])} {int(c.fraction[n])} {int(c.arm[n])} "
                    f"{int(c.window[n])} {int(c.record_start[n])} {int(c.event_open[n])} "
                    f"{int(c.report[n])} {int(c.early[n])} {int(peak)}\n")
    arrays = {}
    for slot, c in enumerate(channels):
        for name in ("valid", "restart", "sat", "delay", "fraction", "arm", "window", "shift",
                     "record_start", "event_open", "report", "early"):
            arrays[f"{name}_{slot}"] = getattr(c, name)
        arrays[f"total_{slot}"] = totals[slot]
    np.savez_compressed(options.out / "stimulus.npz", start_time=start_time, **arrays)


if __name__ == "__main__":
    main()
