#!/usr/bin/env python3
"""Stimulus of the shaper unit test: four channels of one lane with restarts."""

import argparse
import pathlib

import numpy as np

LANE = 2
SLOTS = 4
CHANNELS = 16
MAX_RISE = 128
MAX_FLAT = 128
RESET_CYCLES = 5
TAIL_SAMPLES = 1600
SHORT_DELAY = 24
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767


def channel_waveform(rng, length):
    """Baseline-subtracted samples: noise, pulses with pole-zero tails, steps and full-scale stretches."""
    y = rng.normal(0.0, rng.uniform(2.0, 30.0), length)

    for start in rng.integers(0, length, rng.poisson(length / 250)):
        if rng.random() < 0.7:
            amplitude = rng.uniform(50.0, 2000.0)
        else:
            amplitude = rng.uniform(2000.0, 30000.0)
        if rng.random() < 0.2:
            amplitude = -amplitude
        decay = rng.uniform(10.0, 300.0)
        rise = rng.uniform(1.0, 8.0)
        span = min(length - start, int(8 * decay) + 16)
        t = np.arange(span)
        y[start:start + span] += amplitude * (np.exp(-t / decay) - np.exp(-t / rise))

    level = 0.0
    steps = np.zeros(length)
    for start in np.sort(rng.integers(0, length, max(1, length // 2000))):
        level += rng.integers(-800, 801)
        steps[start:] = level
    y += steps

    # Full-scale stretches drive every width to its limit
    for _ in range(max(1, length // 4000)):
        start = int(rng.integers(0, length))
        span = int(rng.integers(100, 400))
        stop = min(length, start + span)
        y[start:stop] = rng.choice([SAMPLE_MIN, SAMPLE_MAX, 0], stop - start) if rng.random() < 0.5 \
            else rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, stop - start)

    return np.clip(np.rint(y), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


def trigger_samples(rng, y):
    """Trimmed samples x: y on a slowly moving baseline."""
    length = len(y)
    baseline = rng.uniform(300.0, 6000.0) + 200.0 * np.sin(np.arange(length) / rng.uniform(500, 5000))
    return np.clip(np.rint(y + baseline), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


def settled_flags(rng, length):
    flags = np.ones(length, dtype=np.int64)
    for start in rng.integers(0, length, max(1, length // 1500)):
        flags[start:start + int(rng.integers(1, 60))] = 0
    return flags


def random_shape(rng, rise=None, flat=None):
    if rise is None:
        rise = int(rng.integers(1, MAX_RISE + 1))
    if flat is None:
        flat = int(rng.choice([0, MAX_FLAT, int(rng.integers(0, MAX_FLAT + 1))], p=[0.15, 0.15, 0.7]))
    choice = rng.random()
    if choice < 0.15:
        pz_m = 0
    elif choice < 0.3:
        pz_m = 65535
    elif choice < 0.7:
        pz_m = int(rng.integers(0, 4096))
    else:
        pz_m = int(rng.integers(0, 65536))
    pz_shift = 0 if rng.random() < 0.2 else int(rng.integers(0, 16))
    return {
        "rise": rise,
        "flat": flat,
        "pz_m": pz_m,
        "pz_shift": pz_shift,
        "fast_shift": int(rng.integers(0, 4)),
        "mode": int(rng.integers(0, 2)),
    }


def sweep_segments(rng, slot):
    """Every rise of this slot's share (k = slot+1, slot+5, ...), each run well past settling."""
    rises = list(range(slot + 1, MAX_RISE + 1, SLOTS))
    rng.shuffle(rises)
    segments = []
    for number, rise in enumerate(rises):
        if rise == 1:
            flat = 0
        elif rise == MAX_RISE:
            flat = MAX_FLAT
        elif number == 0:
            flat = 0
        elif number == 1:
            flat = MAX_FLAT
        else:
            flat = None
        shape = random_shape(rng, rise, flat)
        settle = 2 * shape["rise"] + shape["flat"]
        # Now and then a restart before the channel has settled
        if rng.random() < 0.15:
            early = random_shape(rng)
            segments.append((early, int(rng.integers(1, 2 * early["rise"] + early["flat"] + 1))))
        segments.append((shape, settle + int(rng.integers(48, 80))))
    return segments


def short_delay_segments(rng):
    """Runs that put every delay up to 24 on the l and k+l taps, where they meet the
    assembly flops, in turn over the four slots."""
    segments = [[] for _ in range(SLOTS)]
    shapes = []
    for delay in range(1, SHORT_DELAY + 1):
        rise = int(rng.integers(1, delay + 1))
        shapes.append(random_shape(rng, rise, delay - rise))
    for delay in range(2, SHORT_DELAY + 1):
        rise = int(rng.integers(1, delay // 2 + 1))
        shapes.append(random_shape(rng, rise, delay - 2 * rise))
    order = rng.permutation(len(shapes))
    for number, choice in enumerate(order):
        shape = shapes[choice]
        settle = 2 * shape["rise"] + shape["flat"]
        segments[number % SLOTS].append((shape, settle + int(rng.integers(48, 64))))
    return segments


def tail_segments(rng, samples):
    segments = []
    total = 0
    while total < samples:
        shape = random_shape(rng)
        settle = 2 * shape["rise"] + shape["flat"]
        length = int(rng.integers(1, 2 * settle + 40))
        # One long run lets the sample count since the restart saturate
        if not segments:
            length = settle + int(rng.integers(600, 900))
        segments.append((shape, length))
        total += length
    return segments


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    short = short_delay_segments(rng)
    plans = [sweep_segments(rng, slot) + short[slot] for slot in range(SLOTS)]
    sweep_samples = max(sum(length for _, length in plan) for plan in plans)
    samples = sweep_samples + TAIL_SAMPLES
    for slot in range(SLOTS):
        used = sum(length for _, length in plans[slot])
        plans[slot] += tail_segments(rng, samples - used)

    # Lane timeline: reset, then one slot a cycle, with an invalid gap and a
    # reset in the tail after which the slot phase moves
    cycles = RESET_CYCLES + SLOTS * samples + 200
    reset = np.zeros(cycles, dtype=np.int64)
    valid = np.ones(cycles, dtype=np.int64)
    slot_of = np.zeros(cycles, dtype=np.int64)
    reset[:RESET_CYCLES] = 1
    valid[:RESET_CYCLES] = 0
    tail_start = RESET_CYCLES + SLOTS * sweep_samples
    gap_start = tail_start + int(rng.integers(200, 1200))
    gap_stop = gap_start + int(rng.integers(3, 60))
    reset_start = gap_stop + int(rng.integers(800, 2400))
    reset_stop = reset_start + int(rng.integers(1, 6))
    valid[gap_start:gap_stop] = 0
    reset[reset_start:reset_stop] = 1
    valid[reset_start:reset_stop] = 0

    phase = int(rng.integers(0, SLOTS))
    for cycle in range(RESET_CYCLES, cycles):
        if cycle == reset_stop:
            phase = int(rng.integers(0, SLOTS))
        slot_of[cycle] = phase
        phase = (phase + 1) % SLOTS

    # Each channel's samples are the cycles of its slot outside reset
    sample_cycles = [[c for c in range(RESET_CYCLES, cycles) if not reset[c] and slot_of[c] == slot]
                     for slot in range(SLOTS)]

    # Restart pulses arrive zero to three cycles ahead of the sample they restart
    updates = {}
    initial = {}
    for slot in range(SLOTS):
        position = 0
        for number, (shape, length) in enumerate(plans[slot]):
            if position >= len(sample_cycles[slot]):
                break
            if number == 0:
                initial[slot] = shape
            else:
                target = sample_cycles[slot][position]
                earliest = sample_cycles[slot][position - 1] + 1
                pulse = max(earliest, target - int(rng.integers(0, SLOTS)))
                if reset[pulse]:
                    pulse = target
                # Sometimes a superseded setting arrives in an earlier cycle
                if pulse > earliest and rng.random() < 0.1:
                    updates.setdefault(int(rng.integers(earliest, pulse)), {})[slot] = random_shape(rng)
                updates.setdefault(pulse, {})[slot] = shape
            position += length

    with open(args.out / "config.txt", "w") as handle:
        for channel in range(CHANNELS):
            slot = channel - LANE * SLOTS
            shape = initial[slot] if 0 <= slot < SLOTS else random_shape(rng)
            handle.write(f"{shape['rise']} {shape['flat']} {shape['pz_m']} {shape['pz_shift']} "
                         f"{shape['fast_shift']} {shape['mode']}\n")

    waves_y = [channel_waveform(rng, len(sample_cycles[slot]) + 1) for slot in range(SLOTS)]
    waves_x = [trigger_samples(rng, wave) for wave in waves_y]
    settled = [settled_flags(rng, len(sample_cycles[slot]) + 1) for slot in range(SLOTS)]
    taken = [0] * SLOTS
    index = int(rng.integers(0, 256))

    with open(args.out / "stimulus.txt", "w") as handle:
        handle.write(f"{cycles}\n")
        for cycle in range(cycles):
            slot = int(slot_of[cycle])
            if slot == 0:
                index = (index + 1) % 256
            if reset[cycle]:
                x = y = settle = 0
            else:
                number = taken[slot]
                taken[slot] += 1
                x = int(waves_x[slot][number])
                y = int(waves_y[slot][number])
                settle = int(settled[slot][number])
                if not valid[cycle]:
                    x, y = (int(value) for value in rng.integers(SAMPLE_MIN, SAMPLE_MAX + 1, 2))
            saturated = int(rng.random() < 0.01)
            pending = updates.get(cycle, {})
            mask = sum(1 << s for s in pending)
            line = f"{reset[cycle]} {valid[cycle]} {slot} {index} {x} {y} {saturated} {settle} {mask}"
            for s in sorted(pending):
                shape = pending[s]
                line += (f" {shape['rise']} {shape['flat']} {shape['pz_m']} {shape['pz_shift']}"
                         f" {shape['fast_shift']} {shape['mode']}")
            handle.write(line + "\n")


if __name__ == "__main__":
    main()
