#!/usr/bin/env python3
"""Stimulus for the trigger and pulse unit test: fast-filter waveforms, trapezoid values and commands."""

import argparse
import json
import pathlib
import random

NUM_SLOTS = 4
TRAP_BITS = 40
QUIET_TAIL = 1500

# Order of the settings on SET and INIT lines, shared with the testbench and check.py
CFG_FIELDS = ("enable", "thr_lo", "thr_hi", "rise", "flat", "rise_qual", "fall_qual",
              "normal_deadtime", "sat_holdoff", "max_duration", "peak_delay", "pileup_guard",
              "energy_shift", "veto_window", "trim", "cfd_window")

# Starting sets, one a channel, each chosen to exercise a different corner
INITIAL = [
    dict(enable=1, thr_lo=20, thr_hi=40, rise=8, flat=4, rise_qual=4, fall_qual=4,
         normal_deadtime=60, sat_holdoff=150, max_duration=400, peak_delay=12, pileup_guard=4,
         energy_shift=2, veto_window=0, trim=0,
         cfd_window=2),
    # flat-top sample before the open qualifies, veto window beyond the dead time
    dict(enable=1, thr_lo=20, thr_hi=40, rise=4, flat=2, rise_qual=8, fall_qual=6,
         normal_deadtime=50, sat_holdoff=120, max_duration=180, peak_delay=4, pileup_guard=2,
         energy_shift=0, veto_window=70, trim=0,
         cfd_window=30),
    # single-sample qualification in both directions
    dict(enable=1, thr_lo=20, thr_hi=40, rise=16, flat=0, rise_qual=1, fall_qual=1,
         normal_deadtime=30, sat_holdoff=80, max_duration=100, peak_delay=6, pileup_guard=6,
         energy_shift=3, veto_window=10, trim=0,
         cfd_window=0),
    # the documents' defaults scaled down
    dict(enable=1, thr_lo=20, thr_hi=40, rise=32, flat=16, rise_qual=12, fall_qual=12,
         normal_deadtime=100, sat_holdoff=200, max_duration=600, peak_delay=40, pileup_guard=8,
         energy_shift=6, veto_window=0, trim=0,
         cfd_window=16),
]


class Waveforms:
    def __init__(self, samples, rng):
        self.rng = rng
        self.samples = samples
        self.f = [[rng.randint(-3, 3) for _ in range(samples)] for _ in range(NUM_SLOTS)]
        self.sat = [[0] * samples for _ in range(NUM_SLOTS)]

    def pulse(self, slot, start, amp, rise=3, flat=4, fall=4, undershoot=0, under_len=0,
              saturate_above=None):
        """Adds a trapezoidal pulse to f, marking saturated samples above a level."""
        shape = []
        for i in range(rise):
            shape.append(amp * (i + 1) // rise)
        shape += [amp] * flat
        for i in range(fall):
            shape.append(amp * (fall - i - 1) // fall)
        for i in range(under_len):
            shape.append(-undershoot * (under_len - i) // under_len)
        for i, value in enumerate(shape):
            n = start + i
            if n >= self.samples:
                break
            self.f[slot][n] += value
            if saturate_above is not None and value >= saturate_above:
                self.sat[slot][n] = 1

    def ringing(self, slot, start, length, amp, period=10):
        """A square ringing around zero that crosses both thresholds."""
        for i in range(length):
            n = start + i
            if n >= self.samples:
                break
            decay = amp * (length - i) // length
            self.f[slot][n] += decay if (i // (period // 2)) % 2 == 0 else -decay

    def spike(self, slot, start, length, amp):
        for i in range(length):
            if start + i < self.samples:
                self.f[slot][start + i] += amp


def wrap40(value):
    value &= (1 << TRAP_BITS) - 1
    return value - (1 << TRAP_BITS) if value >> (TRAP_BITS - 1) else value


def random_set(rng):
    thr_lo = rng.randint(10, 40)
    return dict(enable=1 if rng.random() < 0.9 else 0, thr_lo=thr_lo,
                thr_hi=thr_lo + rng.randint(5, 40), rise=rng.randint(1, 40),
                flat=rng.randint(0, 20), rise_qual=rng.randint(1, 12),
                fall_qual=rng.randint(1, 12), normal_deadtime=rng.randint(16, 120),
                sat_holdoff=rng.randint(20, 300), max_duration=rng.randint(16, 400),
                peak_delay=rng.randint(1, 60), pileup_guard=rng.randint(0, 10),
                energy_shift=rng.randint(0, 8), veto_window=rng.randint(0, 100),
                trim=rng.choice([0, 0, 0, 5]), cfd_window=rng.randint(0, 40))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    options = parser.parse_args()
    rng = random.Random(options.seed)

    random_start = 5200
    random_end = 11000
    samples = random_end + QUIET_TAIL
    wave = Waveforms(samples, rng)
    commands = []
    expect = []

    def expect_events(slot, first, last, count, **fields):
        expect.append(dict(type="events", slot=slot, first=first, last=last, count=count,
                           fields=fields))

    # Normal pulses, one a channel
    for slot in range(NUM_SLOTS):
        wave.pulse(slot, 100, 300, rise=3, flat=6, fall=4)
        expect_events(slot, 95, 110, 1, event_class=0, piled_up=0, forced_close=0)

    # A pulse in dead time holds the channel dead until it closes
    wave.pulse(0, 400, 300, rise=3, flat=4, fall=4)
    wave.pulse(0, 440, 300, rise=3, flat=60, fall=4)
    expect_events(0, 395, 505, 1)
    expect.append(dict(type="not_live", slot=0, first=441, last=505))

    # Three equal pulses, the second in dead time: the third is piled up
    for start in (1000, 1070, 1110):
        wave.pulse(3, start, 300, rise=3, flat=14, fall=4)
    expect_events(3, 995, 1005, 1, piled_up=0)
    expect_events(3, 1060, 1080, 0)
    expect_events(3, 1105, 1115, 1, piled_up=1)

    # A second crossing inside the flat-top window of the first
    wave.pulse(2, 1000, 300, rise=1, flat=2, fall=1)
    wave.pulse(2, 1007, 300, rise=1, flat=2, fall=1)
    expect_events(2, 995, 1004, 1, piled_up=1)

    # Window edges: a crossing exactly 2k + m + PILEUP_GUARD (88) before the open
    # and one sample further, and one at PEAK_DELAY + PILEUP_GUARD (12) after it
    for spike, start, piled in ((2300, 2388, 1), (2600, 2689, 0)):
        wave.spike(3, spike, 3, 100)
        wave.pulse(3, start, 300, rise=3, flat=14, fall=4)
        expect_events(3, start - 2, start + 2, 1, piled_up=piled)
    for start, gap, piled in ((2400, 12, 1), (2600, 13, 0)):
        wave.pulse(2, start, 300, rise=1, flat=2, fall=1)
        wave.pulse(2, start + gap, 300, rise=1, flat=2, fall=1)
        expect_events(2, start - 2, start + 2, 1, piled_up=piled)

    # Class boundary: a duration of exactly NORMAL_DEADTIME (50) is ultrawide
    wave.pulse(1, 1800, 300, rise=1, flat=49, fall=1)
    expect_events(1, 1800, 1800, 1, event_class=1)
    wave.pulse(1, 2000, 300, rise=1, flat=48, fall=1)
    expect_events(1, 2000, 2000, 1, event_class=0)

    # Saturated samples inside fall runs: after the close sample one does not
    # make the event saturated, in a run that is cancelled it does
    wave.pulse(3, 2800, 300, rise=3, flat=14, fall=4)
    wave.sat[3][2825] = 1
    expect_events(3, 2800, 2800, 1, event_class=0)
    wave.pulse(3, 3100, 300, rise=3, flat=14, fall=4)
    wave.sat[3][3122] = 1
    wave.pulse(3, 3124, 300, rise=2, flat=10, fall=2)
    expect_events(3, 3100, 3100, 1, event_class=2)

    # Saturated pulse with ringing, then a pulse inside its hold-off
    wave.pulse(0, 700, 3000, rise=2, flat=40, fall=4, saturate_above=2500)
    wave.ringing(0, 746, 60, 200)
    wave.pulse(0, 860, 300, rise=3, flat=10, fall=4)
    expect_events(0, 695, 705, 1, event_class=2)
    expect_events(0, 706, 900, 0)
    expect.append(dict(type="not_live", slot=0, first=701, last=880))
    wave.pulse(1, 1500, 3000, rise=3, flat=10, fall=3, saturate_above=2500)
    wave.ringing(1, 1516, 60, 150, period=8)
    expect_events(1, 1495, 1505, 1, event_class=2)
    expect_events(1, 1506, 1700, 0)

    # A pulse saturated at its open sample lies in its own hold-off, so it is
    # never live and never an event
    wave.pulse(2, 1300, 3000, rise=1, flat=5, fall=2, saturate_above=2500)
    wave.ringing(2, 1308, 40, 150, period=6)
    wave.pulse(2, 1360, 300, rise=2, flat=4, fall=2)
    expect_events(2, 1295, 1370, 0)
    expect.append(dict(type="not_live", slot=2, first=1300, last=1379))

    # Ultrawide, and a long pulse closed by force at MAX_DURATION
    wave.pulse(0, 1100, 300, rise=3, flat=80, fall=4)
    expect_events(0, 1095, 1105, 1, event_class=1, forced_close=0)
    wave.pulse(0, 2000, 300, rise=3, flat=500, fall=4)
    expect_events(0, 1995, 2005, 1, event_class=1, forced_close=1)
    wave.pulse(2, 2000, 300, rise=2, flat=150, fall=2)
    expect_events(2, 1995, 2005, 1, event_class=1, forced_close=1)

    # Rise runs that abort
    for start in range(2700, 2800, 20):
        wave.spike(1, start, 5, 100)
    expect_events(1, 2695, 2800, 0)

    # Flat-top sample before the open qualifies, report held to the veto window
    wave.pulse(1, 3000, 300, rise=2, flat=10, fall=3)
    wave.pulse(1, 3060, 300, rise=2, flat=10, fall=3)
    expect_events(1, 2995, 3005, 1)
    expect_events(1, 3055, 3065, 0)

    # A saturated sample below THR_LO holds off the fall run, and a saturated
    # close sample makes the event saturated
    wave.pulse(2, 2800, 300, rise=1, flat=4, fall=1)
    wave.sat[2][2805] = 1
    expect_events(2, 2800, 2800, 1, event_class=2)
    wave.pulse(2, 2900, 300, rise=1, flat=89, fall=1)
    wave.sat[2][2990] = 1
    expect_events(2, 2900, 2900, 1, event_class=2)

    # A restart arms the crossing detector: after the crossing at 3490 the fast
    # filter stays between the thresholds, the set applied at 3501 widens the
    # prior window to 394 samples, and only the crossing at 3510 falls in the
    # window of the event at 3900
    wave.spike(1, 3490, 3, 100)
    wave.spike(1, 3493, 402, 30)
    wave.spike(1, 3510, 3, 70)
    wave.pulse(1, 3900, 300, rise=3, flat=14, fall=4)
    expect_events(1, 3900, 3900, 1, piled_up=1)

    # Commit in mid-pulse: the new threshold acts after the pulse
    set_one = dict(INITIAL[0], thr_hi=60)
    set_two = dict(INITIAL[1], trim=7, rise=128, flat=128, pileup_guard=10)
    set_three = dict(INITIAL[2], rise=20)
    for slot, values in enumerate((set_one, set_two, set_three, INITIAL[3])):
        commands.append(("SET", 3495, slot, values))
    commands.append(("COMMIT", 3500))
    wave.pulse(0, 3490, 300, rise=3, flat=60, fall=4)
    wave.pulse(0, 3650, 50, rise=3, flat=20, fall=4)
    expect.append(dict(type="apply", slot=0, first=3557, last=3570))
    expect_events(0, 3645, 3660, 0)

    # Forced apply of a channel that never goes idle
    wave.pulse(3, 3900, 3000, rise=2, flat=500, fall=4, saturate_above=2500)
    for slot in range(NUM_SLOTS):
        commands.append(("SET", 3950, slot, INITIAL[slot] if slot != 3 else
                         dict(INITIAL[3], thr_hi=45)))
    commands.append(("COMMIT", 3950))
    commands.append(("FORCE", 4200, 3))
    expect.append(dict(type="force", slot=3, sample=4200))
    expect_events(3, 3895, 3905, 1, event_class=2, forced_close=1)

    # Forced apply before the flat-top sample of the open event
    wave.pulse(0, 4000, 300, rise=3, flat=60, fall=4)
    for slot in range(NUM_SLOTS):
        commands.append(("SET", 4002, slot, INITIAL[slot] if slot != 3 else
                         dict(INITIAL[3], thr_hi=45)))
    commands.append(("COMMIT", 4002))
    commands.append(("FORCE", 4006, 0))
    expect.append(dict(type="force", slot=0, sample=4006))
    expect_events(0, 4000, 4000, 1, forced_close=1)

    # Forced apply after the flat-top sample, with a new PEAK_DELAY that reaches the apply
    # sample. The energy still uses the flat-top sample of the event's own setting.
    wave.pulse(0, 4400, 300, rise=3, flat=200, fall=4)
    for slot in range(NUM_SLOTS):
        commands.append(("SET", 4402, slot, dict(INITIAL[0], peak_delay=60) if slot == 0 else
                         INITIAL[slot] if slot != 3 else dict(INITIAL[3], thr_hi=45)))
    commands.append(("COMMIT", 4402))
    commands.append(("FORCE", 4460, 0))
    expect.append(dict(type="force", slot=0, sample=4460))
    expect_events(0, 4400, 4400, 1, forced_close=1)

    # Acquisition off. ACQ_EN comes with each sample, from the command row on.
    commands.append(("ACQ", 4500, 0))
    commands.append(("ACQ", 4800, 1))
    for slot in range(NUM_SLOTS):
        wave.pulse(slot, 4600, 300, rise=3, flat=6, fall=4)
        expect_events(slot, 4590, 4610, 0)
        expect.append(dict(type="not_live", slot=slot, first=4500, last=4799))

    # Guards add up: an event closes under NORMAL_DEADTIME 100, the channel takes 16
    # at the end of its dead time, and the next event closes inside the first guard,
    # which still runs to its end
    wave.pulse(3, 4850, 300, rise=3, flat=80, fall=4)
    commands.append(("SET", 4925, 3, dict(INITIAL[3], thr_hi=45, normal_deadtime=16)))
    commands.append(("COMMIT", 4930))
    wave.pulse(3, 4955, 300, rise=3, flat=14, fall=4)
    expect_events(3, 4845, 4855, 1, event_class=0)
    expect_events(3, 4950, 4960, 1)
    expect.append(dict(type="apply", slot=3, first=4945, last=4956))
    expect.append(dict(type="gated", slot=3, first=5010, last=5030))

    # Random part: Poisson pulses, spikes, saturation, commits and forced applies
    for slot in range(NUM_SLOTS):
        n = random_start
        while n < random_end:
            n += int(rng.expovariate(1 / 90)) + 1
            kind = rng.random()
            amp = rng.randint(60, 900)
            if kind < 0.1:
                wave.spike(slot, n, rng.randint(1, 10), amp)
            elif kind < 0.18:
                wave.pulse(slot, n, 3000, rise=2, flat=rng.randint(1, 30), fall=3,
                           saturate_above=2500)
                wave.ringing(slot, n + 40, rng.randint(10, 80), rng.randint(50, 200),
                             period=rng.choice([6, 8, 10]))
            elif kind < 0.24:
                wave.pulse(slot, n, amp, rise=3, flat=rng.randint(50, 450), fall=4)
            else:
                wave.pulse(slot, n, amp, rise=rng.randint(1, 6), flat=rng.randint(0, 20),
                           fall=rng.randint(1, 8), undershoot=rng.randint(0, 60),
                           under_len=rng.randint(0, 80))
    for commit in range(random_start + 300, random_end - 600, 1100):
        for slot in range(NUM_SLOTS):
            commands.append(("SET", commit - 5, slot, random_set(rng)))
        commands.append(("COMMIT", commit))
        for slot in range(NUM_SLOTS):
            if rng.random() < 0.5:
                commands.append(("FORCE", commit + rng.randint(1, 400), slot))

    # Trapezoid: a wrapping running sum of f with a large offset
    trap = []
    for slot in range(NUM_SLOTS):
        scale = (7, 37, 101, 13)[slot]
        total = rng.randint(-(1 << 39), (1 << 39) - 1)
        values = []
        for n in range(samples):
            total = wrap40(total + scale * wave.f[slot][n] + rng.randint(-20, 20))
            values.append(total)
        trap.append(values)

    options.out.mkdir(parents=True, exist_ok=True)
    start_index = rng.randint(0, (1 << 28) - 1)
    lead = rng.randint(1, 40)
    lead_phase = rng.randint(0, NUM_SLOTS - 1)
    invalid_head = 4
    init_settle = 30
    with open(options.out / "stimulus.txt", "w") as handle:
        handle.write(f"HEAD {samples} {start_index} {lead} {lead_phase} {invalid_head} "
                     f"{init_settle}\n")
        for slot, values in enumerate(INITIAL):
            handle.write(f"INIT {slot} " + " ".join(str(values[k]) for k in CFG_FIELDS) + "\n")
        for command in sorted(commands, key=lambda c: (c[1], c[0] != "SET")):
            if command[0] == "SET":
                values = command[3]
                handle.write(f"SET {command[1]} {command[2]} "
                             + " ".join(str(values[k]) for k in CFG_FIELDS) + "\n")
            elif command[0] == "COMMIT":
                handle.write(f"COMMIT {command[1]}\n")
            elif command[0] == "FORCE":
                handle.write(f"FORCE {command[1]} {command[2]}\n")
            else:
                handle.write(f"ACQ {command[1]} {command[2]}\n")
        handle.write("END\n")
        for n in range(samples):
            words = [f"S {n} {0 if n < invalid_head else 1}"]
            for slot in range(NUM_SLOTS):
                # Samples marked invalid carry a pulse that must not be seen
                fast = wave.f[slot][n] if n >= invalid_head else 5000
                words.append(f"{fast} {fast - rng.randint(0, 3)} {trap[slot][n]} "
                             f"{wave.sat[slot][n]}")
            handle.write(" ".join(words) + "\n")
    (options.out / "expect.json").write_text(json.dumps(expect, indent=1) + "\n")


if __name__ == "__main__":
    main()
