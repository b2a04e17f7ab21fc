#!/usr/bin/env python3
"""Check one run of the four-instance testbench against the instance and block models.

Each instance's stream (events, time and burst packets) and feed are compared
bit for bit with the instance model, which takes the burst triggers at the
cycles the instance's port sampled them. The block's triggers, record and
state registers are compared with the block model run on the logged feeds.
Every mismatch is printed as (test, seed, cycle, expected, seen), and any
mismatch or missing input makes the exit status non-zero.
"""

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from hdq_model import burst  # noqa: E402
from hdq_model import feed as feed_model  # noqa: E402
from hdq_model import logs, model  # noqa: E402
from hdq_model import packets as pk  # noqa: E402
from hdq_model.channel import UnsupportedCase  # noqa: E402
from hdq_model.failures import Failures  # noqa: E402

NUM_INSTANCES = 4
RESULT_DELAY = 1024
# A block register access completes two cycles after its setup cycle.
BLOCK_ACCESS_CYCLES = 2

# block registers
BLOCK_CTRL = 0x008
BLOCK_COMMIT = 0x00C
INST_STATE = 0x020
TRIGGERS = 0x024
REC_BIN = 0x030
REC_INFO = 0x034
BIN_CYCLES = 0x080
TESTS = 0x098
HOLDOFF = 0x0A4


class Run:
    def __init__(self, test, seed, directory):
        self.test = test
        self.seed = seed
        self.dir = directory
        self.params = logs.read_params(os.path.join(directory, "params.txt"))
        self.folders = [os.path.join(directory, f"inst{index}") for index in range(NUM_INSTANCES)]
        self.inputs = [logs.read_inputs(os.path.join(folder, "inputs.log")) for folder in self.folders]
        self.packets = [pk.read_packet_log(os.path.join(folder, "packets.log")) for folder in self.folders]
        self.feeds = [logs.read_feed(os.path.join(folder, "feed.log")) for folder in self.folders]
        self.block = logs.read_inputs(os.path.join(directory, "block", "inputs.log"))
        self.end = min(feed.end for feed in self.feeds)

    def block_writes(self, address):
        return [access for access in self.block.apb if access.write and not access.error and access.address == address]

    def block_reads(self, address):
        return [access for access in self.block.apb if not access.write and not access.error and access.address == address]


# instances


def check_instances(run, failures):
    """Each instance's stream and feed against its own model run."""
    predictions = []
    for index, folder in enumerate(run.folders):
        try:
            expected = model.run_model(folder, workers=1)
        except UnsupportedCase as error:
            failures.error(f"instance {index}: the reference model does not cover this run: {error}")
            predictions.append(None)
            continue
        for mismatch in model.compare(expected, run.packets[index], run.test, run.seed):
            failures.mismatch(mismatch.cycle, f"instance {index}: {mismatch.kind}: {mismatch.expected}", mismatch.seen)
        for mismatch in model.compare_feed(expected, run.feeds[index], run.test, run.seed):
            failures.mismatch(mismatch.cycle, f"instance {index}: {mismatch.kind}: {mismatch.expected}", mismatch.seen)
        predictions.append(expected)
        bursts = sum(1 for packet in run.packets[index] if packet.kind == "burst")
        entries = sum(len(part.feed) for part in expected.epochs)
        print(f"instance {index}: {len(run.packets[index])} packets, {bursts} burst packets, {entries} feed entries")
    return predictions


# block


def block_timing(run, failures):
    """Cycle of the start of bin 0 and BIN_CYCLES, from the block's input log."""
    enables = [access for access in run.block_writes(BLOCK_CTRL) if access.data & 1]
    sizes = run.block_writes(BIN_CYCLES)
    if len(enables) != 1 or not sizes:
        failures.error(f"the block was enabled {len(enables)} times, the checks expect one enable after a BIN_CYCLES write")
        return None, None
    return enables[0].cycle + 1, sizes[-1].data & 0xFFFFFF


def check_trigger_structure(run, failures):
    """What the specification fixes about the trigger, whatever the counts.

    The pulse goes to all four instances at once, comes in the result cycle
    B(n + 1) + 1,024 of some bin n, numbers the triggers from 0, and names
    enough passing instances, an enabled level and a range. Triggers are more
    than HOLDOFF bins apart, and the record and TRIGGERS read at the end give
    the last one.
    """
    triggers = run.block.bursts
    for index, inputs in enumerate(run.inputs):
        if inputs.bursts != triggers:
            failures.differs(-1, f"instance {index}: triggers at its port as at the block's", triggers, inputs.bursts)
    start, size = block_timing(run, failures)
    if start is None:
        return []
    tests = run.block_writes(TESTS)[-1].data if run.block_writes(TESTS) else 0xF0F03FF | 2 << 28
    holdoff = run.block_writes(HOLDOFF)[-1].data & 0xFFFF if run.block_writes(HOLDOFF) else 256
    level_enable, range_enable, minimum = tests & 0x3FF, tests >> 16 & 0xF, tests >> 28 & 7
    bins = []
    previous = None
    for number, (cycle, sequence, level, range_index, instances) in enumerate(triggers):
        offset = cycle - start - RESULT_DELAY
        if offset <= 0 or offset % size:
            failures.mismatch(cycle, "trigger in a result cycle B(n + 1) + 1024", f"{offset % size} cycles off the grid")
            continue
        bin_number = offset // size - 1
        bins.append(bin_number)
        if sequence != number & 0xFF:
            failures.differs(cycle, "trigger number", number & 0xFF, sequence)
        if not level_enable >> level & 1 or not range_enable >> range_index & 1:
            failures.mismatch(cycle, f"an enabled level and range ({level_enable:03x}, {range_enable:x})", (level, range_index))
        if bin(instances).count("1") < minimum:
            failures.mismatch(cycle, f"at least {minimum} passing instances", f"{instances:04b}")
        if previous is not None and bin_number - previous <= holdoff:
            failures.mismatch(cycle, f"no trigger within {holdoff} bins of the one at bin {previous}", bin_number)
        previous = bin_number
    for access in run.block_reads(TRIGGERS):
        want = sum(1 for cycle, *_ in triggers if cycle <= access.cycle - 1)
        if access.data != want:
            failures.differs(access.cycle, "TRIGGERS", want, access.data)
    if triggers and bins:
        cycle, sequence, level, range_index, instances = triggers[-1]
        info = sequence | level << 8 | range_index << 12 | instances << 16
        for access in run.block_reads(REC_INFO):
            if access.cycle > cycle + 1 and access.data != info:
                failures.differs(access.cycle, "REC_INFO of the last trigger", f"{info:08x}", f"{access.data:08x}")
        for access in run.block_reads(REC_BIN):
            if access.cycle > cycle + 1 and access.data != bins[-1]:
                failures.differs(access.cycle, "REC_BIN of the last trigger", bins[-1], access.data)
    return bins


def block_feed(run, keep_live_from=None):
    """The feeds as the block's ports saw them, from the instances' feed logs.

    With keep_live_from, every drop of live from that cycle on is left out, as
    if no change had cleared it.
    """
    entries, changes = [], []
    for instance, log in enumerate(run.feeds):
        for cycle, bits in log.lanes:
            for lane, valid, slot, veto, where in feed_model.decode_lanes(bits):
                if valid:
                    entries.append((cycle, instance, lane, slot, int(veto), where))
        live = log.live
        if keep_live_from is not None:
            live = [(cycle, value) for cycle, value in live if cycle < keep_live_from or value]
        changes += [(cycle, instance, value) for cycle, value in live]
    return burst.make_feed(entries, changes)


def run_block_model(run, feed):
    accesses = [burst.Access(access.cycle, access.cycle - BLOCK_ACCESS_CYCLES, access.write, access.address, access.data, access.strobe, access.error) for access in run.block.apb]
    releases = [cycle for kind, cycle in run.block.resets if kind == "release"]
    resets = [(cycle, next((release for release in releases if release > cycle), run.end)) for kind, cycle in run.block.resets if kind == "assert" and releases and cycle > releases[0]]
    return burst.run_block(feed, accesses, resets, end=run.end)


def check_block_model(run, failures):
    """The block model on the logged feeds: every trigger pulse, every read and every PSLVERR."""
    outputs = run_block_model(run, block_feed(run))
    want = [(trigger.cycle, trigger.number, trigger.level, trigger.range_index, trigger.instances) for trigger in outputs.triggers]
    seen = list(run.block.bursts)
    for index in range(max(len(want), len(seen))):
        expected = want[index] if index < len(want) else None
        found = seen[index] if index < len(seen) else None
        if expected != found:
            failures.differs((expected or found)[0], f"trigger {index} (cycle, number, level, range, instances)", expected, found)
    for expectation in outputs.accesses:
        access = expectation.access
        if bool(expectation.error) != bool(access.error):
            failures.differs(access.done, f"block PSLVERR at {access.address:03x}", int(expectation.error), int(access.error))
        elif not access.write and not access.error and expectation.data != access.data:
            failures.differs(access.done, f"block read of {access.address:03x}", f"{expectation.data:08x}", f"{access.data:08x}")
    for trigger in outputs.triggers:
        print(f"block: trigger {trigger.number} at cycle {trigger.cycle}, bin {trigger.bin_number}, level {trigger.level}, "
              f"range {trigger.range_index}, instances {trigger.instances:04b}, S {trigger.signal}, B {trigger.background}")
    return outputs


# test goals


def instance_bursts(run, index):
    return [packet for packet in run.packets[index] if packet.kind == "burst"]


def time_queue(expected):
    """(cycle, packet) of every time packet the model queues, over the reset epochs."""
    parts = expected.epochs or [expected]
    return [(cycle, packet) for part in parts for packet, cycle in zip(part.time_packets, part.time_queue)]


def time_kind(packet):
    """carry (a wrap), load, pps, utc or burst."""
    if packet[0] == "carry":
        return "load" if packet[2] else "carry"
    return packet[0]


PPS_PERIOD = 0x034
# time packets counted as meeting a burst packet
NEAR_CYCLES = 4


def check_pps_period(run, failures):
    """PPS_PERIOD read at the end against the last two edges since the instance's last reset."""
    for index, inputs in enumerate(run.inputs):
        release = max(cycle for kind, cycle in inputs.resets if kind == "release")
        edges = [cycle for cycle in inputs.pps if cycle > release + 1]
        for access in (access for access in inputs.apb if not access.write and not access.error and access.address == PPS_PERIOD):
            if len(edges) < 2:
                print(f"instance {index}: PPS_PERIOD reads {access.data} after {len(edges)} PPS edges since reset, not checked")
            elif access.data != edges[-1] - edges[-2]:
                failures.differs(access.cycle, f"instance {index}: PPS_PERIOD", edges[-1] - edges[-2], access.data)


def check_time_meeting(run, predictions, failures):
    """Each instance queues PPS, UTC and wrap carry packets within a few cycles of its burst packet.

    With same_cycle set, some instance must queue all four in one cycle.
    The order of the packets in the stream is the model's, which the
    stream comparison holds the design to.
    """
    together = []
    for index, expected in enumerate(predictions):
        if expected is None:
            continue
        queue = time_queue(expected)
        bursts = [cycle for cycle, packet in queue if packet[0] == "burst"]
        if not bursts:
            failures.error(f"instance {index}: no burst packet queued")
            continue
        near = [(cycle - bursts[0], time_kind(packet)) for cycle, packet in queue if abs(cycle - bursts[0]) <= NEAR_CYCLES]
        for kind in ("carry", "pps", "utc"):
            if not any(found == kind for _, found in near):
                failures.error(f"instance {index}: no {kind} packet within {NEAR_CYCLES} cycles of the burst packet, so the run misses its case")
        if {"carry", "pps", "utc"} <= {kind for offset, kind in near if offset == 0}:
            together.append(index)
        stream = [packet.kind for packet in run.packets[index] if packet.kind in pk.TIME_KINDS]
        print(f"instance {index}: time packets queued at these offsets from the burst packet: {near}, stream {stream}")
    if run.params.get("same_cycle") and not together:
        failures.error("no instance queues carry, PPS, UTC and burst packets in one cycle")
    elif together:
        print(f"carry, PPS, UTC and burst packets queued in one cycle in instances {together}")


def check_quad_burst(run, predictions, failures, bins):
    check_time_meeting(run, predictions, failures)
    burst = run.params["burst_instances"]
    triggers = run.block.bursts
    if not triggers:
        failures.differs(-1, "a trigger on the burst", "a trigger", "none")
        return
    cycle, _, level, range_index, instances = triggers[0]
    if instances & burst != burst:
        failures.differs(cycle, f"the burst instances {burst:04b} among the passing ones", f"{burst:04b}", f"{instances:04b}")
    if bins and bins[0] < run.params["burst_first_bin"]:
        failures.differs(cycle, f"no trigger before the burst's first bin {run.params['burst_first_bin']}", "none", bins[0])
    for index in range(NUM_INSTANCES):
        sent = instance_bursts(run, index)
        if len(sent) != len(triggers):
            failures.differs(-1, f"instance {index}: a burst packet for each of the {len(triggers)} triggers", len(triggers), len(sent))
    print(f"quad_burst: first trigger at cycle {cycle}, bin {bins[0] if bins else '?'}, level {level}, range {range_index}, instances {instances:04b}")


def check_quad_commit_thresholds(run, predictions, failures, bins):
    if run.block.bursts:
        failures.differs(run.block.bursts[0][0], "no trigger after the thresholds were lowered", "none", run.block.bursts)
    start, size = block_timing(run, failures)
    if start is None:
        return
    commit_bin = run.params["commit_bin"]
    low, high = start + commit_bin * size, start + (commit_bin + 2) * size
    for index, expected in enumerate(predictions):
        if expected is None:
            continue
        live = [span for part in expected.epochs for span in part.live_on]
        gaps = [end for (_, end), (begin, _) in zip(live, live[1:]) if low <= end < high and begin > end]
        if not gaps:
            failures.differs(low, f"instance {index}: live low after the commit of bin {commit_bin}", "a gap", "none")
        # the lowered thresholds must raise the counts, or the case is not reached
        entries = [entry.cycle for part in expected.epochs for entry in part.feed]
        before = sum(1 for cycle in entries if start <= cycle < low)
        after = sum(1 for cycle in entries if high <= cycle < high + commit_bin * size)
        if after < 1.5 * before:
            failures.error(f"instance {index}: {before} reports in the {commit_bin} bins before the commit and {after} after, the rate did not rise")
        print(f"quad_commit_thresholds: instance {index}: {before} reports in bins 0 to {commit_bin - 1}, {after} in as many bins after, live gaps at {gaps[:4]}")
    # the same feeds with live held high must fire, or the test misses its case
    without = run_block_model(run, block_feed(run, keep_live_from=low))
    if not without.triggers:
        failures.error("the block would not fire without the live clears either, so the run misses its case")
    else:
        first = without.triggers[0]
        print(f"quad_commit_thresholds: without the live clears the block fires at bin {first.bin_number}, instances {first.instances:04b}")
    reads = [access for access in run.block_reads(INST_STATE) if access.cycle < run.params["restart_read_at"] + 64]
    if not reads:
        failures.error("INST_STATE was not read after the commit")
    for access in reads:
        if access.data >> 4 & 0xF != 0xF or access.data & 0xF:
            failures.differs(access.cycle, "INST_STATE: every instance WARMING, none READY", "WARMING 1111", f"{access.data:08x}")


def check_quad_instance_reset(run, predictions, failures, bins):
    index = run.params["reset_instance"]
    resets = run.inputs[index].resets
    asserted = [cycle for kind, cycle in resets if kind == "assert" and cycle > 100]
    released = [cycle for kind, cycle in resets if kind == "release" and asserted and cycle > asserted[0]]
    if not asserted or not released:
        failures.error(f"instance {index} was not reset alone")
        return
    inside = [trigger for trigger in run.block.bursts if asserted[0] <= trigger[0] < released[0]]
    if not inside:
        failures.differs(asserted[0], f"a trigger while instance {index} is in reset", "a trigger", "none")
    for cycle, _, _, _, instances in inside:
        if instances >> index & 1:
            failures.differs(cycle, f"instance {index} not among the passing instances while in reset", 0, 1)
    for other in range(NUM_INSTANCES):
        sent = instance_bursts(run, other)
        want = len(run.block.bursts) - (len(inside) if other == index else 0)
        if len(sent) != want:
            failures.differs(-1, f"instance {other}: burst packets", want, len(sent))
    reads = [access for access in run.block_reads(INST_STATE) if access.cycle < run.params["state_read_at"] + 64]
    if not reads:
        failures.error("INST_STATE was not read after the trigger")
    for access in reads:
        if not access.data >> (8 + index) & 1 or access.data >> index & 1:
            failures.differs(access.cycle, f"INST_STATE: instance {index} with its restart pending in the freeze", "RESTART_PENDING", f"{access.data:08x}")
    last = run.block_reads(INST_STATE)[-1:]
    if not last or not last[0].data >> (4 + index) & 1:
        failures.differs(last[0].cycle if last else -1, f"INST_STATE at the end: instance {index} warming after its deferred restart", "WARMING", f"{last[0].data:08x}" if last else None)
    print(f"quad_instance_reset: instance {index} in reset from {asserted[0]} to {released[0]}, triggers inside: {inside}")
    check_time_in_reset(run, failures, index, asserted[0], released[0])


def check_time_in_reset(run, failures, index, asserted, released):
    """A PPS edge and a UTC strobe while one instance is in reset, and a PPS edge after.

    The instance in reset sends neither, and its first PPS packet after the
    release counts 0. The others count the cycles between the two edges.
    """
    edges = run.inputs[index].pps
    inside = [cycle for cycle in edges if asserted <= cycle < released]
    after = [cycle for cycle in edges if cycle >= released]
    strobes = [(cycle, word) for cycle, word in run.inputs[index].utc if asserted <= cycle < released]
    if not inside or not after or not strobes:
        failures.error(f"the run needs a PPS edge and a UTC strobe while instance {index} is in reset and a PPS edge after, it has {inside}, {strobes} and {after}")
        return
    for other in range(NUM_INSTANCES):
        pps = [packet for packet in run.packets[other] if packet.kind == "pps"]
        utc = [packet for packet in run.packets[other] if packet.kind == "utc" and packet.fields["utc_word"] == strobes[0][1]]
        if other == index:
            want_pps, want_periods, want_utc = len(after), [0], 0
        else:
            want_pps, want_periods, want_utc = len(edges), [0, after[0] - inside[-1]], 1
        periods = [packet.fields["period"] for packet in pps]
        if len(pps) != want_pps or periods[: len(want_periods)] != want_periods:
            failures.differs(-1, f"instance {other}: PPS packets and their counts", (want_pps, want_periods), (len(pps), periods))
        if len(utc) != want_utc:
            failures.differs(strobes[0][0], f"instance {other}: UTC packets of the strobe at cycle {strobes[0][0]}", want_utc, len(utc))
    print(f"quad_instance_reset: PPS edges at {edges}, UTC strobe at {strobes[0][0]}, instance {index} in reset from {asserted} to {released}")


def check_quad_snap_burst(run, predictions, failures, bins):
    """The checks of quad_burst, and one burst record in every instance at the burst packet's time.

    The packets' words are compared with the model with the rest of the
    stream. Here every instance must have taken the pulse as a candidate, and
    its records must carry the trigger's number and, as reference time, the
    time of its own burst packet without the fraction.
    """
    check_quad_burst(run, predictions, failures, bins)
    for index, expected in enumerate(predictions):
        if expected is None:
            continue
        records = [record for part in expected.epochs for record in part.snapshots.records]
        waves = [packet for packet in run.packets[index] if packet.kind == "waveform"]
        bursts = instance_bursts(run, index)
        if len(records) != 1 or records[0].candidate.source != 2:
            failures.differs(-1, f"instance {index}: one record from the burst pulse in the model", 1, [(record.candidate.source, record.first) for record in records])
        if len(waves) != 2 or not bursts:
            failures.differs(-1, f"instance {index}: two waveform packets and a burst packet", (2, 1), (len(waves), len(bursts)))
            continue
        burst = bursts[0].fields
        for packet in waves:
            fields = packet.fields
            if fields["source"] != 2 or fields["number"] != burst["number"] or fields["reference"] != (burst["stime"] << 24 | burst["ptime"]):
                failures.differs(packet.last_cycle, f"instance {index}: waveform packet's source, NUMBER and reference time", (2, burst["number"], burst["stime"] << 24 | burst["ptime"]), (fields["source"], fields["number"], fields["reference"]))
        print(f"instance {index}: burst record from {records[0].first if records else '?'}, tap {waves[0].fields['tap']}, reference {waves[0].fields['reference']:#x}")


GOALS = {
    "quad_burst": check_quad_burst,
    "quad_snap_burst": check_quad_snap_burst,
    "quad_commit_thresholds": check_quad_commit_thresholds,
    "quad_instance_reset": check_quad_instance_reset,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args(argv)
    failures = Failures(args.test, args.seed)
    try:
        run = Run(args.test, args.seed, args.dir)
    except (OSError, logs.LogError, pk.DecodeError) as error:
        failures.error(str(error))
        return 1

    predictions = check_instances(run, failures)
    bins = check_trigger_structure(run, failures)
    check_block_model(run, failures)
    check_pps_period(run, failures)
    goal = GOALS.get(args.test)
    if goal is None:
        failures.error(f"no goals for test {args.test}")
    else:
        goal(run, predictions, failures, bins)

    if failures.count:
        print(f"check: {args.test} seed {args.seed}: {failures.count} mismatches")
        return 1
    print(f"check: {args.test} seed {args.seed}: {len(run.block.bursts)} triggers, no mismatch")
    return 0


if __name__ == "__main__":
    sys.exit(main())
