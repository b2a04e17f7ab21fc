#!/usr/bin/env python3
"""Checks every event's time, fraction and NO_CFD against the reference model's constant-fraction timing."""

import argparse
import collections
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from hdq_model import cfd  # noqa: E402

NUM_SLOTS = 4
LANE = 2
TIME_BITS = 28
# Cycles from a sample's stimulus line to its report in the log: nine through the
# lane, and one because the testbench logs what it sees at the next edge
REPORT_LATENCY = 10
# Samples past the window in which a crossing still counts as the pulse's own
LATE_REACH = 200
# Samples before a restart in which an arming counts as the pulse's own
ARM_REACH = 40
NO_CROSSING_CASES = ("too small to arm", "crossing after the window", "saturated crossing",
                     "forced apply before the crossing", "restart between arming and crossing")


def channel_inputs(data, slot):
    return {name: data[f"{name}_{slot}"] for name in (
        "valid", "restart", "sat", "delay", "fraction", "arm", "window", "shift", "record_start",
        "event_open", "report", "early", "total")}


def events_of(inputs):
    """Events from the trigger marks: an open, its qualification and its report."""
    events = []
    opened = None
    qualified = None
    for n in np.flatnonzero(inputs["record_start"] | inputs["event_open"] | inputs["report"]):
        n = int(n)
        if inputs["record_start"][n]:
            opened, qualified = n, None
        if inputs["event_open"][n]:
            qualified = n
        if inputs["report"][n]:
            if opened is None or qualified is None:
                raise ValueError(f"report at {n} without an open and a qualification")
            early = bool(inputs["early"][n])
            # An early report's point is the sample before the forced apply
            report = n - 1 if early else n
            events.append((n, cfd.CfdEvent(opened, qualified, report,
                                           int(inputs["window"][opened]), early)))
            opened, qualified = None, None
    return events


def classify(inputs, event, found, bipolar, start):
    """Why an event has no crossing, by the first case that holds."""
    valid = inputs["valid"]
    positions = np.flatnonzero(valid)
    early_edge = cfd._step(positions, event.open, -event.window)
    late_edge = cfd._step(positions, event.open, event.window)
    last = min(late_edge, event.report)
    in_window = (found.sample >= early_edge) & (found.sample <= last)
    if event.early:
        later = cfd.select(found, [cfd.CfdEvent(event.open, event.qualified, late_edge + 1,
                                                event.window)], start, valid)[0]
        if later.crossing is not None and later.crossing > event.report:
            return "forced apply before the crossing"
    if np.any(in_window & ~found.usable):
        return "saturated crossing"
    reach = min(last, event.qualified)
    restarts = np.flatnonzero(inputs["restart"][early_edge + 1:reach + 1]) + early_edge + 1
    for restart in restarts:
        low = max(restart - ARM_REACH, 0)
        armed = valid[low:restart] & (bipolar[low:restart] <= -inputs["arm"][low:restart])
        if np.any(armed):
            return "restart between arming and crossing"
    if np.any(found.usable & (found.sample > last) & (found.sample <= last + LATE_REACH)):
        return "crossing after the window"
    span = slice(max(early_edge, 0), last + 1)
    if not np.any(valid[span] & (bipolar[span] <= -inputs["arm"][span])):
        return "too small to arm"
    return "other"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    options = parser.parse_args()

    data = np.load(options.dir / "stimulus.npz")
    start_time = int(data["start_time"])
    rows = []
    for line in (options.dir / "report.log").read_text().splitlines():
        words = line.split()
        if len(words) != 7:
            print(f"check: unreadable report line: {line}")
            return 1
        rows.append([int(word) for word in words])

    by_slot = collections.defaultdict(list)
    for cycle, channel, stime_lsb, ptime, fraction, no_cfd, forced in rows:
        if channel // NUM_SLOTS != LANE:
            print(f"check: report of channel {channel} on lane {LANE}")
            return 1
        by_slot[channel % NUM_SLOTS].append(dict(cycle=cycle, time=(stime_lsb << 24) | ptime,
                                                 fraction=fraction, no_cfd=no_cfd, forced=forced))

    failures = []
    counts = collections.Counter()
    checked = 0
    for slot in range(NUM_SLOTS):
        inputs = channel_inputs(data, slot)
        valid = inputs["valid"].astype(bool)
        restart = inputs["restart"].astype(bool)
        saturated = inputs["sat"].astype(bool)
        marked = events_of(inputs)
        events = [event for _, event in marked]
        times = cfd.cfd_times(None, saturated, restart, inputs["delay"], inputs["fraction"],
                              inputs["shift"], inputs["arm"], events, valid=valid,
                              total=inputs["total"])

        # Every crossing, for the no-crossing cases
        start = cfd.segments(restart, valid)
        total = np.where(valid, inputs["total"], 0)
        bipolar = cfd.bipolar(total, inputs["delay"], inputs["fraction"], start)
        found = cfd.find_crossings(bipolar, inputs["arm"], saturated, start, valid,
                                   inputs["delay"], inputs["shift"])

        design = by_slot[slot]
        if len(design) != len(events):
            failures.append(f"slot {slot}: {len(design)} reports for {len(events)} events")
        for (mark, event), timing, seen in zip(marked, times, design):
            checked += 1
            expected_cycle = NUM_SLOTS * mark + slot + REPORT_LATENCY
            expected_time = (start_time + timing.sample) % (1 << TIME_BITS)
            want = dict(cycle=expected_cycle, time=expected_time, fraction=timing.fraction,
                        no_cfd=int(timing.no_cfd), forced=int(event.early))
            got = {key: seen[key] for key in want}
            if got != want:
                failures.append(f"slot {slot}, event opened at {event.open} (qualified "
                                f"{event.qualified}, report {event.report}, W {event.window}): "
                                f"design {got}, model {want}")
            if timing.no_cfd:
                counts[classify(inputs, event, found, bipolar, start)] += 1
            elif timing.crossing <= event.qualified:
                counts["crossing up to the qualification"] += 1
            else:
                counts["crossing after the qualification"] += 1
            if event.early:
                counts["early report"] += 1

    print(f"{checked} events checked")
    for name in NO_CROSSING_CASES + ("other", "crossing up to the qualification",
                                     "crossing after the qualification", "early report"):
        print(f"  {name}: {counts[name]}")
    for case in NO_CROSSING_CASES:
        if counts[case] == 0:
            failures.append(f"no-crossing case never reached: {case}")
    for failure in failures[:30]:
        print(failure)
    if failures:
        print(f"check: {len(failures)} failures")
        return 1
    print("check: every event matches the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
