#!/usr/bin/env python3
"""Reference model of the trigger and pulse stages, checked against the testbench logs."""

import argparse
import json
import pathlib
import sys
from dataclasses import dataclass, field

from gen import CFG_FIELDS, NUM_SLOTS, TRAP_BITS

LANE = 1
REPORT_LATENCY = 9
# Samples from the qualification to the earliest report (the pair partner's reach)
PAIR_REACH = 16
FRONT_END = ("enable", "rise", "flat", "trim")
# Samples of a channel between the trigger and the front end
RESTART_IN_FLIGHT = 3
NORMAL, ULTRAWIDE, SATURATED = 0, 1, 2


def signed40(value):
    value &= (1 << TRAP_BITS) - 1
    return value - (1 << TRAP_BITS) if value >> (TRAP_BITS - 1) else value


def compress(energy):
    if energy < 8:
        return energy
    msb = energy.bit_length() - 1
    return ((msb - 2) << 3) | ((energy >> (msb - 3)) & 7)


@dataclass
class Sample:
    n: int
    fast: int
    trap: int
    saturated: bool
    settled: bool
    acquiring: bool
    time: int


@dataclass
class Record:
    """What the pulse stage keeps of a candidate open: the open sample and its trapezoids."""
    o: int
    base: int
    time: int
    prior: bool
    post: bool = False
    peak: int = None


@dataclass
class Event:
    record: Record
    closed: bool = False
    c: int = None
    duration: int = 0
    saturated: bool = False
    forced: bool = False


@dataclass
class Channel:
    slot: int
    cfg: dict
    open: bool = False
    rise_start: int = None
    candidate_live: bool = False
    candidate_saturated: bool = False
    open_sample: int = None
    open_is_event: bool = False
    open_saturated: bool = False
    fall_start: int = None
    fall_saturated: bool = False
    record: Record = None
    event: Event = None
    last_event_open: int = None
    holdoff_end: int = -1
    guard_end: int = 0
    armed: bool = True
    last_crossing: int = None
    settle: str = "done"
    settle_hold: int = 0
    previous_trap: int = None
    errors: list = field(default_factory=list)

    def report(self, n, sample, event):
        """The report of an event at its report point n."""
        cfg = self.cfg
        record = event.record
        peak = record.peak
        if peak is None:
            peak = sample.trap
        if record.base is None:
            self.errors.append(f"slot {self.slot}: event at {record.o} has no sample before it")
            base = 0
        else:
            base = record.base
        energy = signed40(peak - base) >> cfg["energy_shift"]
        energy = min(max(energy, 0), 65535)
        if event.saturated:
            event_class = SATURATED
        elif event.duration >= cfg["normal_deadtime"]:
            event_class = ULTRAWIDE
        else:
            event_class = NORMAL
        if event_class == NORMAL:
            payload = energy
        else:
            payload = (compress(energy) << 10) | min(event.duration >> 4, 1023)
        return dict(n=n, slot=self.slot, channel=LANE * NUM_SLOTS + self.slot,
                    event_class=event_class, piled_up=int(record.prior or record.post),
                    forced_close=int(event.forced), payload=payload,
                    stime_lsb=(record.time >> 24) & 15, ptime=record.time & 0xFFFFFF,
                    open=record.o)

    def forced_apply(self, n, sample):
        """A forced apply at sample n: the open event is closed and the channel starts afresh."""
        cfg = self.cfg
        report = None
        event = self.event
        if event is not None:
            if not event.closed:
                event.closed = True
                event.c = n
                event.duration = n - event.record.o
                event.saturated = self.open_saturated or self.fall_saturated or sample.saturated
            # Closed or not, the event leaves now and may miss its flat top
            event.forced = True
            report = self.report(n, sample, event)
        if self.open:
            self.guard_end = max(self.guard_end, n + cfg["normal_deadtime"])
        self.open = False
        self.rise_start = None
        self.open_is_event = False
        self.fall_start = None
        self.record = None
        self.event = None
        self.last_event_open = None
        self.holdoff_end = n + 1
        self.armed = True
        self.settle = "wait_low"
        self.settle_hold = RESTART_IN_FLIGHT
        self.previous_trap = sample.trap
        status = dict(live=0, idle=0, schmitt_open=0, event_open=0,
                      event_active=int(event is not None),
                      event_saturated=int(event is not None and event.saturated))
        gate = dict(gate=1, holdoff=0, reacquire=1)
        return status, gate, report

    def step(self, n, sample, restart, force):
        if force:
            return self.forced_apply(n, sample)
        cfg = self.cfg
        if restart:
            self.armed = True
        above = sample.fast > cfg["thr_hi"]
        below = sample.fast < cfg["thr_lo"]
        closed_before = not self.open
        pending_before = self.event is not None
        dead = pending_before or (self.last_event_open is not None
                                  and n < self.last_event_open + cfg["normal_deadtime"])
        in_holdoff = sample.saturated or n < self.holdoff_end
        in_guard = n < self.guard_end
        live = (sample.acquiring and cfg["enable"] and sample.settled and not restart
                and self.settle != "wait_low" and closed_before and not dead and not in_holdoff)
        idle = closed_before and not above and not dead and not in_holdoff
        crossing = above and self.armed
        open_saturated_before = self.open_saturated
        fall_saturated_before = self.fall_saturated

        qualify = False
        new_event = False
        record_started = False
        closing = None
        event_saturated = False

        if closed_before:
            if above:
                if self.rise_start is None:
                    self.rise_start = n
                    self.candidate_live = live
                    self.candidate_saturated = sample.saturated
                    if not pending_before:
                        reach = 2 * cfg["rise"] + cfg["flat"] + cfg["pileup_guard"]
                        prior = (self.last_crossing is not None
                                 and 1 <= n - self.last_crossing <= reach)
                        self.record = Record(o=n, base=self.previous_trap, time=sample.time,
                                             prior=prior)
                        record_started = True
                else:
                    self.candidate_saturated = self.candidate_saturated or sample.saturated
                if n - self.rise_start + 1 == cfg["rise_qual"]:
                    qualify = True
                    self.open = True
                    self.open_sample = self.rise_start
                    self.open_is_event = self.candidate_live
                    self.open_saturated = self.candidate_saturated
                    self.fall_start = None
                    self.fall_saturated = False
                    self.rise_start = None
                    if self.open_is_event:
                        new_event = True
                        event_saturated = self.open_saturated
                        self.event = Event(record=self.record)
                        self.last_event_open = self.open_sample
            else:
                self.rise_start = None
        else:
            if self.open_is_event and n - self.open_sample >= cfg["max_duration"]:
                closing = "forced"
            elif self.fall_start is None:
                saturated = self.open_saturated or sample.saturated
                blocked = saturated and n - self.open_sample < cfg["sat_holdoff"]
                self.open_saturated = saturated
                if below and not blocked:
                    self.fall_start = n
                    self.fall_saturated = False
                    if cfg["fall_qual"] == 1:
                        closing = "normal"
            elif below:
                if n - self.fall_start + 1 == cfg["fall_qual"]:
                    closing = "normal"
                else:
                    self.fall_saturated = self.fall_saturated or sample.saturated
            else:
                self.open_saturated = (self.open_saturated or self.fall_saturated
                                       or sample.saturated)
                self.fall_start = None
                self.fall_saturated = False

            if closing is not None:
                if closing == "forced":
                    close = n
                    class_saturated = (open_saturated_before or fall_saturated_before
                                       or sample.saturated)
                    self.settle = "wait_low"
                else:
                    close = self.fall_start
                    class_saturated = self.open_saturated
                # the guards of all closes add up
                self.guard_end = max(self.guard_end, close + cfg["normal_deadtime"])
                if self.open_is_event:
                    event = self.event
                    event.closed = True
                    event.c = close
                    event.duration = close - self.open_sample
                    event.saturated = class_saturated
                    event.forced = closing == "forced"
                self.open = False
                self.open_is_event = False
                self.fall_start = None
                self.fall_saturated = False

        # Saturation of the current event as status shows it
        if pending_before:
            event = self.event
            if event.closed:
                event_saturated = event.saturated
            else:
                event_saturated = (open_saturated_before or fall_saturated_before
                                   or sample.saturated)

        # Flat-top sample, pile-up after the open and the report point
        report = None
        record = self.record
        if record is not None and not record_started:
            age = n - record.o
            if age == cfg["peak_delay"]:
                record.peak = sample.trap
            if crossing and 1 <= age <= cfg["peak_delay"] + cfg["pileup_guard"]:
                record.post = True
        event = self.event
        if event is not None and event.closed:
            age = n - event.record.o
            qualified_age = cfg["rise_qual"] - 1
            if (age >= cfg["peak_delay"] + cfg["pileup_guard"]
                    and age >= qualified_age + cfg["veto_window"]
                    and age >= qualified_age + PAIR_REACH
                    and age >= cfg["cfd_window"] + 1):
                if event.record.peak is None:
                    self.errors.append(f"slot {self.slot}: report at {n} before the flat top")
                report = self.report(n, sample, event)
                self.event = None
                self.record = None

        # History for the following samples
        if crossing:
            self.last_crossing = n
        self.armed = below or (self.armed and not crossing)
        if sample.saturated:
            self.holdoff_end = max(self.holdoff_end, n + cfg["sat_holdoff"])
        # The three samples after a restart or forced close were in flight to the front
        # end, so their settled flag is still that of an earlier restart
        if restart or closing == "forced":
            self.settle = "wait_low"
            self.settle_hold = RESTART_IN_FLIGHT
        elif self.settle_hold:
            self.settle_hold -= 1
        elif self.settle == "wait_low" and not sample.settled:
            self.settle = "wait_high"
        elif self.settle == "wait_high" and sample.settled:
            self.settle = "done"
        self.previous_trap = sample.trap

        # A sample in a rise run is never counted live: if the run qualifies it lies in the
        # event's dead time, which begins at the open sample
        status = dict(live=int(live and not (closed_before and above)), idle=int(idle),
                      schmitt_open=int(qualify),
                      event_open=int(new_event), event_active=int(pending_before or new_event),
                      event_saturated=int(event_saturated))
        gate = dict(gate=int(sample.saturated or not idle or in_guard), holdoff=int(in_holdoff),
                    reacquire=int(closing == "forced"))
        return status, gate, report


def read_stimulus(path):
    lines = path.read_text().splitlines()
    head = lines[0].split()
    assert head[0] == "HEAD"
    samples, start_index, _lead, _phase, invalid_head, _settle = map(int, head[1:])
    initial = {}
    commands = []
    index = 1
    while lines[index] != "END":
        words = lines[index].split()
        index += 1
        if words[0] == "INIT":
            initial[int(words[1])] = dict(zip(CFG_FIELDS, map(int, words[2:])))
        elif words[0] == "SET":
            commands.append(("SET", int(words[1]), int(words[2]),
                             dict(zip(CFG_FIELDS, map(int, words[3:])))))
        elif words[0] == "COMMIT":
            commands.append(("COMMIT", int(words[1])))
        else:
            commands.append((words[0], int(words[1]), int(words[2])))
    rows = []
    for line in lines[index + 1:]:
        words = line.split()
        values = list(map(int, words[3:]))
        rows.append((int(words[2]), [values[4 * slot:4 * slot + 4] for slot in range(NUM_SLOTS)]))
    assert len(rows) == samples
    return dict(samples=samples, start=start_index, invalid_head=invalid_head, initial=initial,
                commands=commands, rows=rows)


def read_table(path, width):
    table = []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != width:
            raise ValueError(f"{path.name}: bad line '{line}'")
        table.append(tuple(map(int, words)))
    return table


def run_model(stimulus, settled):
    """Runs the model over the stimulus with the settled flags that the testbench drove."""
    channels = [Channel(slot, dict(stimulus["initial"][slot])) for slot in range(NUM_SLOTS)]
    shadow = [dict(stimulus["initial"][slot]) for slot in range(NUM_SLOTS)]
    pending_cfg = [None] * NUM_SLOTS
    pending = [False] * NUM_SLOTS
    commit_sample = 0
    restart_next = [False] * NUM_SLOTS
    acquiring = True
    acq_from = {}
    by_sample = {}
    for command in stimulus["commands"]:
        by_sample.setdefault(command[1], []).append(command)
    statuses, gates, reports, applies = [], [], [], []
    for n, (valid, values) in enumerate(stimulus["rows"]):
        forces = set()
        for command in by_sample.get(n, []):
            if command[0] == "SET":
                shadow[command[2]] = dict(command[3])
            elif command[0] == "COMMIT":
                pending_cfg = [dict(values_) for values_ in shadow]
                pending = [True] * NUM_SLOTS
                commit_sample = n
            elif command[0] == "ACQ":
                acq_from[n] = bool(command[2])
            elif command[0] == "FORCE":
                forces.add(command[2])
        if n in acq_from:
            acquiring = acq_from[n]
        if not valid:
            continue
        for slot in range(NUM_SLOTS):
            channel = channels[slot]
            fast, _fast_sub, trap, saturated = values[slot]
            force = False
            restart = restart_next[slot]
            restart_next[slot] = False
            if slot in forces and pending[slot]:
                changed = any(channel.cfg[k] != pending_cfg[slot][k] for k in FRONT_END)
                channel.cfg = pending_cfg[slot]
                pending[slot] = False
                force = True
                applies.append(("F", n, slot, int(changed)))
            sample = Sample(n=n, fast=fast, trap=trap, saturated=bool(saturated),
                            settled=settled[(n, slot)], acquiring=acquiring,
                            time=(stimulus["start"] + n) & ((1 << 28) - 1))
            status, gate, report = channel.step(n, sample, restart, force)
            statuses.append((n, slot, status["live"], status["idle"], status["schmitt_open"],
                             status["event_open"], status["event_active"],
                             status["event_saturated"]))
            gates.append((n, slot, gate["gate"], gate["holdoff"], gate["reacquire"]))
            if report is not None:
                reports.append(report)
            if pending[slot] and status["idle"] and n >= commit_sample:
                changed = any(channel.cfg[k] != pending_cfg[slot][k] for k in FRONT_END)
                channel.cfg = pending_cfg[slot]
                pending[slot] = False
                restart_next[slot] = changed
                applies.append(("A", n + 1, slot, int(changed)))
    errors = [error for channel in channels for error in channel.errors]
    return statuses, gates, reports, applies, errors


def compare_rows(name, expected, actual, columns, failures, limit=10):
    shown = 0
    if len(expected) != len(actual):
        failures.append(f"{name}: {len(actual)} rows, model has {len(expected)}")
    for model_row, rtl_row in zip(expected, actual):
        if model_row != rtl_row:
            if shown < limit:
                difference = ", ".join(f"{column} {m} != {r}" for column, m, r
                                       in zip(columns, model_row, rtl_row) if m != r)
                failures.append(f"{name} at {model_row[:2]}: model vs design: {difference}")
            shown += 1
    if shown > limit:
        failures.append(f"{name}: {shown - limit} more mismatches")


def check_expectations(expect, reports, statuses, gates, applies, failures):
    for item in expect:
        slot = item["slot"]
        if item["type"] == "events":
            found = [r for r in reports
                     if r["slot"] == slot and item["first"] <= r["open"] <= item["last"]]
            if len(found) != item["count"]:
                failures.append(f"expected {item['count']} events on slot {slot} opening in "
                                f"[{item['first']}, {item['last']}], the design sent {len(found)}")
            for report in found:
                for key, value in item["fields"].items():
                    if report[key] != value:
                        failures.append(f"event on slot {slot} opened at {report['open']}: "
                                        f"{key} is {report[key]}, expected {value}")
        elif item["type"] == "not_live":
            live = [row[0] for row in statuses if row[1] == slot and row[2]
                    and item["first"] <= row[0] <= item["last"]]
            if live:
                failures.append(f"slot {slot} live at {live[:5]} inside "
                                f"[{item['first']}, {item['last']}]")
        elif item["type"] == "gated":
            open_gate = [row[0] for row in gates if row[1] == slot and not row[2]
                         and item["first"] <= row[0] <= item["last"]]
            if open_gate:
                failures.append(f"slot {slot} not gated at {open_gate[:5]} inside "
                                f"[{item['first']}, {item['last']}]")
        elif item["type"] == "apply":
            found = [a for a in applies if a[0] == "A" and a[2] == slot
                     and item["first"] <= a[1] <= item["last"]]
            if len(found) != 1:
                failures.append(f"no apply on slot {slot} in [{item['first']}, {item['last']}]")
        elif item["type"] == "force":
            if ("F", item["sample"], slot) not in [a[:3] for a in applies]:
                failures.append(f"no forced apply on slot {slot} at {item['sample']}")


def design_reports(rows, start):
    """Reports as logged, with the open sample recovered from the time fields."""
    reports = []
    for row in rows:
        (cycle, channel, event_class, piled_up, paired, gain_low, veto, no_cfd, forced_close,
         payload, stime_lsb, ptime, fraction, is_event, instance_id) = row
        time = (stime_lsb << 24) | ptime
        reports.append(dict(cycle=cycle, channel=channel, slot=channel % NUM_SLOTS,
                            event_class=event_class, piled_up=piled_up, forced_close=forced_close,
                            payload=payload, stime_lsb=stime_lsb, ptime=ptime,
                            open=(time - start) % (1 << 28), paired=paired, gain_low=gain_low,
                            veto=veto, no_cfd=no_cfd, fraction=fraction, is_event=is_event,
                            instance_id=instance_id))
    return reports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    options = parser.parse_args()
    run = options.dir

    stimulus = read_stimulus(run / "stimulus.txt")
    driven = (run / "samples.log").read_text().splitlines()
    first_cycle = int(driven[0].split()[1])
    settled = {}
    for line in driven[1:]:
        n, slot, flag, _acq = map(int, line.split())
        settled[(n, slot)] = bool(flag)
    statuses, gates, reports, applies, errors = run_model(stimulus, settled)

    failures = list(errors)
    compare_rows("status", statuses, read_table(run / "status.log", 8),
                 ("n", "slot", "live", "idle", "schmitt_open", "event_open", "event_active",
                  "event_saturated"), failures)
    compare_rows("gate", gates, read_table(run / "gate.log", 5),
                 ("n", "slot", "gate", "holdoff", "reacquire"), failures)
    design_applies = [(words[0], *map(int, words[1:]))
                      for words in (line.split() for line in
                                    (run / "apply.log").read_text().splitlines())]
    def by_sample(apply):
        return apply[1], apply[2]

    if sorted(design_applies, key=by_sample) != sorted(applies, key=by_sample):
        failures.append(f"applies differ: model {applies[:8]} design {design_applies[:8]}")

    # Reports, in order, with the cycle they leave at
    actual = design_reports(read_table(run / "report.log", 15), stimulus["start"])
    columns = ("channel", "event_class", "piled_up", "forced_close", "payload", "stime_lsb",
               "ptime")
    expected_rows = [tuple([first_cycle + NUM_SLOTS * r["n"] + r["slot"] + REPORT_LATENCY]
                           + [r[c] for c in columns]) for r in reports]
    actual_rows = [tuple([r["cycle"]] + [r[c] for c in columns]) for r in actual]
    compare_rows("report", expected_rows, actual_rows, ("cycle",) + columns, failures)
    for report in actual:
        fixed = (report["paired"], report["gain_low"], report["veto"], report["no_cfd"],
                 report["fraction"], report["is_event"], report["instance_id"])
        if fixed != (0, 0, 0, 1, 0, 0, 0):
            failures.append(f"report at cycle {report['cycle']}: fixed fields {fixed}")

    expect = json.loads((run / "expect.json").read_text())
    check_expectations(expect, actual, read_table(run / "status.log", 8),
                       read_table(run / "gate.log", 5), design_applies, failures)

    # What the run covered; a case that no longer occurs fails the test
    coverage = {
        "normal events": sum(r["event_class"] == NORMAL for r in reports),
        "ultrawide events": sum(r["event_class"] == ULTRAWIDE for r in reports),
        "saturated events": sum(r["event_class"] == SATURATED for r in reports),
        "piled-up events": sum(r["piled_up"] for r in reports),
        "forced closes": sum(r["forced_close"] for r in reports),
        "opens that are not events": sum(s[4] and not s[5] for s in statuses),
        "samples in hold-off": sum(g[3] for g in gates),
        "reacquisitions": sum(g[4] for g in gates),
        "applies at idle": sum(a[0] == "A" for a in applies),
        "restarts": sum(a[3] for a in applies),
        "forced applies": sum(a[0] == "F" for a in applies),
        "clamped energies": sum(r["event_class"] == NORMAL and r["payload"] in (0, 65535)
                                for r in reports),
    }
    for name, count in coverage.items():
        print(f"{name:28} {count}")
        if count == 0:
            failures.append(f"no {name} in this run")

    for failure in failures:
        print("FAIL", failure)
    print(f"{len(reports)} reports, {len(statuses)} samples checked")
    if failures:
        print(f"check failed with {len(failures)} findings")
        return 1
    print("check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
