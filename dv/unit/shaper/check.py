#!/usr/bin/env python3
"""Checks the shaper log against a model of the Shaping section of the specification.

The trapezoid is computed in float64 with lfilter on every stretch between two
restarts, which is exact while no intermediate reaches 2^53, and compared bit
for bit with the 40-bit output. A restart takes effect at the first sample of
its channel that is on the input in the cycle of the ch_restart pulse or later,
at the first sample after a reset, and at every invalid sample.
"""

import argparse
import collections
import pathlib
import sys

import numpy as np
from scipy.signal import lfilter

LANE = 2
SLOTS = 4
LATENCY = 9
TRAP_BITS = 40
EXACT_LIMIT = 2.0 ** 53
MAX_RISE = 128
SETTLED_PER_RISE = 40
SHORT_DELAY = 24
SHAPE_FIELDS = ("rise", "flat", "pz_m", "pz_shift", "fast_shift", "mode")
MODE_FIXED = 1


class CheckError(Exception):
    pass


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def read_ints(path, line):
    try:
        return [int(word) for word in line.split()]
    except ValueError as error:
        raise CheckError(f"{path}: unreadable line: {line.strip()}") from error


def read_stimulus(directory):
    config_path = directory / "config.txt"
    lines = config_path.read_text().splitlines()
    shapes = []
    for line in lines[LANE * SLOTS:(LANE + 1) * SLOTS]:
        values = read_ints(config_path, line)
        if len(values) != len(SHAPE_FIELDS):
            raise CheckError(f"{config_path}: expected {len(SHAPE_FIELDS)} fields: {line}")
        shapes.append(dict(zip(SHAPE_FIELDS, values)))

    path = directory / "stimulus.txt"
    lines = path.read_text().splitlines()
    count = int(lines[0])
    cycles = []
    for line in lines[1:]:
        values = read_ints(path, line)
        reset, valid, slot, index, x, y, saturated, settled, mask = values[:9]
        updates = {}
        rest = values[9:]
        for bit in range(SLOTS):
            if mask >> bit & 1:
                updates[bit] = dict(zip(SHAPE_FIELDS, rest[:len(SHAPE_FIELDS)]))
                rest = rest[len(SHAPE_FIELDS):]
        if rest:
            raise CheckError(f"{path}: extra fields: {line}")
        cycles.append({
            "reset": reset, "valid": valid, "slot": slot, "index": index, "x": x, "y": y,
            "saturated": saturated, "settled": settled, "updates": updates,
        })
    if len(cycles) != count:
        raise CheckError(f"{path}: {len(cycles)} cycles, header says {count}")
    return shapes, cycles


def log_value(word):
    """An integer, or None for a value with unknown bits."""
    try:
        return int(word)
    except ValueError:
        if set(word.lower()) <= set("xz"):
            return None
        raise


def read_log(directory, cycles):
    path = directory / "shaped.txt"
    rows = {}
    for line in path.read_text().splitlines():
        try:
            values = [log_value(word) for word in line.split()]
        except ValueError as error:
            raise CheckError(f"{path}: unreadable line: {line.strip()}") from error
        if len(values) != 11 or values[0] is None:
            raise CheckError(f"{path}: expected 11 fields: {line}")
        rows[values[0]] = dict(zip(("valid", "slot", "index", "fast", "fast_sum", "trap", "saturated",
                                    "settled", "fast_shift", "restart"), values[1:]))
    for cycle in range(cycles + LATENCY):
        if cycle not in rows:
            raise CheckError(f"{path}: cycle {cycle} missing")
    return rows


def split_segments(shapes, cycles):
    """Samples of each channel, grouped into runs that start at a restart."""
    shape_now = [dict(shape) for shape in shapes]
    pending = [True] * SLOTS
    segments = [[] for _ in range(SLOTS)]
    causes = collections.Counter()
    pulse_cycle = [None] * SLOTS
    for number, cycle in enumerate(cycles):
        for slot, shape in cycle["updates"].items():
            shape_now[slot] = dict(shape)
            if not cycle["reset"]:
                pending[slot] = True
                if pulse_cycle[slot] is None:
                    pulse_cycle[slot] = number
        if cycle["reset"]:
            pending = [True] * SLOTS
            pulse_cycle = [None] * SLOTS
            continue
        slot = cycle["slot"]
        sample = dict(cycle, cycle=number, shape=dict(shape_now[slot]))
        restart = pending[slot] or not cycle["valid"] or not segments[slot]
        if restart:
            if pulse_cycle[slot] is not None:
                causes[f"pulse {number - pulse_cycle[slot]} cycles ahead"] += 1
                if segments[slot]:
                    previous = segments[slot][-1]
                    settle = 2 * previous[0]["shape"]["rise"] + previous[0]["shape"]["flat"]
                    if len(previous) > settle:
                        causes["pulse on a settled channel"] += 1
            elif not cycle["valid"]:
                causes["invalid sample"] += 1
            else:
                causes["first sample after a reset or an invalid sample"] += 1
            segments[slot].append([sample])
        else:
            segments[slot][-1].append(sample)
        pending[slot] = not cycle["valid"]
        pulse_cycle[slot] = None
    return segments, causes


def expected_segment(segment):
    """Trapezoid, fast filters and settled flag of one run after a restart."""
    shape = segment[0]["shape"]
    for sample in segment:
        if sample["shape"] != shape:
            raise CheckError(f"settings change without a restart at cycle {sample['cycle']}")
    k = shape["rise"]
    m = shape["flat"]
    l = k + m
    pz_m = shape["pz_m"]
    y = np.array([sample["y"] for sample in segment], dtype=np.float64)
    x = np.array([sample["x"] for sample in segment], dtype=np.float64)

    # Samples before the restart count as zero
    padded = np.concatenate([np.zeros(k + l), y])
    n = np.arange(len(y)) + k + l
    d = padded[n] - padded[n - k] - padded[n - l] + padded[n - k - l]
    trap = lfilter([2.0 ** shape["pz_shift"] + pz_m, -float(pz_m)], [1.0, -2.0, 1.0], d)
    if np.any(np.abs(trap) >= EXACT_LIMIT):
        raise CheckError(f"trapezoid beyond float64's exact range at cycle {segment[0]['cycle']}")

    width = 2 ** shape["fast_shift"]
    trigger_input = x if shape["mode"] == MODE_FIXED else y
    fast = lfilter(np.ones(width), [1.0], trigger_input)
    fast_sum = lfilter(np.ones(width), [1.0], y)

    results = []
    for position, sample in enumerate(segment):
        results.append({
            "trap": wrap(int(trap[position]), TRAP_BITS),
            "fast": int(fast[position]) // width,
            "fast_sum": int(fast_sum[position]),
            "fast_shift": shape["fast_shift"],
            "restart": int(position == 0),
            "settled": int(position >= 2 * k + m and sample["settled"] != 0),
            "shaper_settled": position >= 2 * k + m,
        })
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    args = parser.parse_args()

    try:
        shapes, cycles = read_stimulus(args.dir)
        log = read_log(args.dir, len(cycles))
        segments, causes = split_segments(shapes, cycles)
    except (OSError, CheckError, ValueError, IndexError) as error:
        print(f"check: {error}")
        return 1

    # Outputs expected at each log cycle
    expected = {}
    settled_by_rise = collections.Counter()
    flats_settled = collections.Counter()
    settled_by_delay = collections.Counter()
    try:
        for slot in range(SLOTS):
            for segment in segments[slot]:
                for sample, result in zip(segment, expected_segment(segment)):
                    out_cycle = sample["cycle"] + LATENCY
                    lost = any(cycles[c]["reset"] for c in range(sample["cycle"], min(out_cycle, len(cycles))))
                    if lost:
                        continue
                    expected[out_cycle] = (sample, result)
                    if sample["valid"] and result["shaper_settled"]:
                        rise = sample["shape"]["rise"]
                        flat = sample["shape"]["flat"]
                        settled_by_rise[rise] += 1
                        flats_settled[flat] += 1
                        settled_by_delay[("l", rise + flat)] += 1
                        settled_by_delay[("k+l", 2 * rise + flat)] += 1
    except CheckError as error:
        print(f"check: {error}")
        return 1

    mismatches = collections.Counter()
    reported = 0
    compared = 0
    for cycle in range(len(cycles) + LATENCY):
        row = log[cycle]
        want = expected.get(cycle)
        if want is None or not want[0]["valid"]:
            fields = {"valid": 0}
            if want is not None:
                fields.update(slot=want[0]["slot"], index=want[0]["index"],
                              saturated=want[0]["saturated"])
        else:
            sample, result = want
            fields = {"valid": 1, "slot": sample["slot"], "index": sample["index"],
                      "saturated": sample["saturated"], "trap": result["trap"], "fast": result["fast"],
                      "fast_sum": result["fast_sum"], "fast_shift": result["fast_shift"],
                      "restart": result["restart"], "settled": result["settled"]}
            compared += 1
        for name, value in fields.items():
            if row[name] != value:
                mismatches[name] += 1
                if reported < 20:
                    reported += 1
                    print(f"cycle {cycle}: {name} = {row[name]}, expected {value}")

    print(f"seed {args.seed}: {compared} valid outputs compared, restarts: "
          + ", ".join(f"{count} by {cause}" for cause, count in sorted(causes.items())))

    # The run must have covered what the test is for
    missing = []
    short = [rise for rise in range(1, MAX_RISE + 1) if settled_by_rise[rise] < SETTLED_PER_RISE]
    if short:
        missing.append(f"rises with fewer than {SETTLED_PER_RISE} settled samples: {short}")
    for tap, first in (("l", 1), ("k+l", 2)):
        short = [delay for delay in range(first, SHORT_DELAY + 1)
                 if settled_by_delay[(tap, delay)] < SETTLED_PER_RISE]
        if short:
            missing.append(f"{tap} delays with fewer than {SETTLED_PER_RISE} settled samples: {short}")
    for flat in (0, 128):
        if flats_settled[flat] == 0:
            missing.append(f"no settled sample with flat {flat}")
    for lead in range(SLOTS):
        if causes[f"pulse {lead} cycles ahead"] == 0:
            missing.append(f"no restart pulse {lead} cycles ahead of its sample")
    for cause in ("invalid sample", "first sample after a reset or an invalid sample",
                  "pulse on a settled channel"):
        if causes[cause] == 0:
            missing.append(f"no restart by {cause}")
    for line in missing:
        print(f"coverage: {line}")

    if mismatches:
        print("mismatches: " + ", ".join(f"{name} {count}" for name, count in sorted(mismatches.items())))
    if mismatches or missing:
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
