#!/usr/bin/env python3
"""Random baseline stimulus for the four channels of one lane, with the expected output."""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import model  # noqa: E402

SLOTS = 4
SAMPLES = 4000
SHIFTS = (3, 4, 5, 6)
SLEWS = (0, 4, 16, 64, 300, 4000, 65535)
INDEX_MODULUS = 256
LOAD_KINDS = ("same_start_open", "same_start_done", "other_start", "short_back", "twice")
# Samples kept between a load and a restart, so that each sees the block grid it expects
LOAD_SPACING = 80
# Blocks at the start of a channel kept free of pulses, restarts and invalid samples, so
# that its window fills with its first B even at B = 6
QUIET_BLOCKS = 12


def channel_stimulus(rng, samples, shift):
    current_shift = shift
    slew = rng.choice(SLEWS)
    level = rng.randint(300, 6000)
    noise = rng.choice((0, 2, 8, 30))
    rows = []
    pulse_left = 0
    pulse_height = 0
    pulse_length = 1
    guard_left = 0
    holdoff_left = 0
    holdoff_length = 0
    step_after_holdoff = 0
    invalid_left = 0
    reacquire_armed = False
    pending_restart = None
    count = rng.randrange(INDEX_MODULUS)
    pending_load = None
    last_load = -LOAD_SPACING
    last_restart = -LOAD_SPACING
    second_load = None
    quiet = QUIET_BLOCKS << shift

    for index in range(samples):
        row = {"restart": False, "shift": 0, "slew": 0, "restart_delay": -1}

        # TIME_SET loads. One kind moves the count back to the start of the block in
        # progress, one back to the start of the block that has just ended, while its gates
        # are still due, and one to another block start. The short kinds move it back by one
        # to three samples onto the start of the block in progress, right after the block
        # before it ended, once or twice within the gate latency.
        if index > 0:
            count = (count + 1) % INDEX_MODULUS
        size = 1 << current_shift
        block_offset = count & (size - 1)
        if (pending_load is None and pending_restart is None and index - last_restart > LOAD_SPACING
                and rng.random() < 0.006):
            pending_load = rng.choice(LOAD_KINDS)
        if pending_load is not None and index - last_restart > LOAD_SPACING:
            start = count - block_offset
            loaded = None
            if pending_load == "same_start_done" and block_offset == 0:
                loaded = start - size
            elif pending_load == "same_start_open" and block_offset >= 1:
                loaded = start
            elif pending_load == "other_start" and block_offset >= 1:
                loaded = start + size * rng.randrange(1, INDEX_MODULUS // size)
            elif pending_load in ("short_back", "twice") and block_offset == rng.randint(1, 3):
                loaded = start
                if pending_load == "twice":
                    second_load = (index + rng.randint(1, 3), start)
            if loaded is not None:
                count = loaded % INDEX_MODULUS
                pending_load = None
                last_load = index
        if second_load is not None and index == second_load[0]:
            count = second_load[1] % INDEX_MODULUS
            second_load = None
            last_load = index

        # Restarts with new settings. A third come in the cycle after a block's first
        # sample was taken, with B kept, so that block straddles the restart. Another
        # third come just before a block start, while the window clear is still on its way.
        if (pending_restart is None and pending_load is None and second_load is None and index > quiet
                and index - last_load > LOAD_SPACING and rng.random() < 0.001):
            kind = rng.choice(("straddle", "before_start", "anywhere"))
            if kind == "straddle":
                pending_restart = (current_shift, rng.choice(SLEWS), 3, 1)
            elif kind == "before_start":
                pending_restart = (rng.choice(SHIFTS), rng.choice(SLEWS), rng.randint(0, 3),
                                   -rng.randint(0, 2))
            else:
                pending_restart = (rng.choice(SHIFTS), rng.choice(SLEWS), rng.randint(0, 3), None)
        if pending_restart is not None:
            new_shift, new_slew, delay, offset = pending_restart
            if offset is None or (count - offset) % (1 << current_shift) == 0:
                row["restart"] = True
                row["shift"], row["slew"], row["restart_delay"] = new_shift, new_slew, delay
                current_shift = new_shift
                pending_restart = None
                last_restart = index

        # Slow drift and, rarely, an ungated step
        if index % 50 == 0:
            level += rng.randint(-3, 3)
        if rng.random() < 0.001:
            level += rng.randint(-40, 40)

        # Pulses: gated while they last and for a guard after them, saturating ones hold off
        if (pulse_left == 0 and guard_left == 0 and holdoff_left == 0 and index > quiet
                and rng.random() < 0.01):
            pulse_length = rng.randint(10, 200)
            pulse_left = pulse_length
            saturating = rng.random() < 0.25
            pulse_height = 30000 if saturating else rng.randint(100, 8000)
            holdoff_length = rng.randint(20, 300) if saturating else 0
            step_after_holdoff = rng.randint(-400, 400) if saturating else 0
            reacquire_armed = rng.random() < 0.15
        x = level + (rng.randint(-noise, noise) if noise else 0)
        saturated = False
        gate = False
        reacquire = False
        if pulse_left > 0:
            age = pulse_length - pulse_left
            height = pulse_height * (age + 1) // 4 if age < 4 else pulse_height * pulse_left // pulse_length
            x += height
            gate = True
            if x >= 24000:
                x = 24574
                saturated = True
                holdoff_left = holdoff_length
            if reacquire_armed and rng.random() < 0.05:
                reacquire = True
                reacquire_armed = False
            pulse_left -= 1
            if pulse_left == 0:
                guard_left = rng.randint(0, 60)
        elif guard_left > 0:
            x -= pulse_height // 50
            gate = True
            guard_left -= 1

        holdoff = holdoff_left > 0
        if holdoff:
            gate = True
            holdoff_left -= 1
            if holdoff_left == 0:
                level += step_after_holdoff
        # A lone over-range sample that the trigger did not gate
        stray = index > quiet and rng.random() < 0.003
        if stray:
            saturated = True

        # Short invalid stretches
        if invalid_left == 0 and index > quiet and rng.random() < 0.002:
            invalid_left = rng.randint(1, 20)
        valid = invalid_left == 0
        if invalid_left > 0:
            invalid_left -= 1

        row.update({
            "valid": valid,
            "x": max(min(x, 32767), -32768),
            "saturated": saturated,
            "gate": gate or (saturated and not stray),
            "holdoff": holdoff,
            "reacquire": reacquire,
            "count": count,
        })
        rows.append(row)
    return shift, slew, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    gate_latency = {0: 24, 1: 1}.get(args.seed % 3, rng.randint(1, 24))
    # The trigger returns one gate for every valid sample and none for an invalid one
    gates_for_invalid = False
    shifts = []
    slews = []
    samples = []
    # Each channel starts with its own B, so every B from 3 to 6 fills a window
    for first_shift in rng.sample(SHIFTS, SLOTS):
        shift, slew, rows = channel_stimulus(rng, SAMPLES, first_shift)
        for row in rows:
            row["gate_sent"] = row["valid"]
        shifts.append(shift)
        slews.append(slew)
        samples.append(rows)

    counts = [[row["count"] for row in rows] for rows in samples]
    results, stats = model.run(samples, counts, shifts, slews, gate_latency)

    args.out.mkdir(parents=True, exist_ok=True)
    with open(args.out / "stimulus.txt", "w") as handle:
        handle.write(f"{gate_latency} {SAMPLES} {int(gates_for_invalid)}\n")
        for slot in range(SLOTS):
            handle.write(f"{shifts[slot]} {slews[slot]}\n")
        for index in range(SAMPLES):
            for slot in range(SLOTS):
                row = samples[slot][index]
                handle.write(
                    f"{int(row['valid'])} {row['x']} {int(row['saturated'])} {int(row['gate'])} "
                    f"{int(row['holdoff'])} {int(row['reacquire'])} {int(row['gate_sent'])} "
                    f"{row['restart_delay']} {row['shift']} {row['slew']} {row['count']}\n")
    with open(args.out / "expected.txt", "w") as handle:
        for index in range(SAMPLES):
            for slot in range(SLOTS):
                y, settled, level = results[slot][index]
                handle.write(f"{y} {int(settled)} {level}\n")

    settled = sum(result[1] for channel in results for result in channel)
    print(f"gate latency {gate_latency}, gates for invalid samples {gates_for_invalid}, "
          f"shifts {shifts}, slews {slews}, {settled} settled samples of {SLOTS * SAMPLES}")
    print(" ".join(f"{name} {count}" for name, count in stats.items()))

    # A run that never settles, restarts or loads tests too little
    if (stats["completed"] < SLOTS or stats["restarted"] == 0 or stats["cleared"] == 0
            or stats["loads"] == 0 or stats["cut"] == 0):
        print("stimulus too weak for this seed", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
