#!/usr/bin/env python3
"""Check one top-level test run against the reference model and the targets.

Reads the testbench logs in the run folder (packets.log, reads.log,
inputs.log) with the stimulus, runs the reference model, compares the stream
bit for bit and checks the targets of the test. Every mismatch is printed as
(test, seed, cycle, expected, seen), and any mismatch or missing input makes
the exit status non-zero. Each check has a name, and its outcome is printed
as a CHECK PASSED or CHECK FAILED line.
"""

import argparse
import contextlib
import importlib
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hdq_model import logs  # noqa: E402
from hdq_model import packets as pk  # noqa: E402
from hdq_model.failures import Failures  # noqa: E402


class Checks(Failures):
    """Failures counted by the named check that found them.

    report() prints one line a check, "CHECK PASSED name" or "CHECK FAILED
    name: n failures", and a closing "CHECKS ENDED: r run, f failed" line. The
    test runner reads them to tell a known issue's own check from any other.
    """

    def __init__(self, test, seed):
        super().__init__(test, seed)
        self.current = None
        self.results = {}

    @contextlib.contextmanager
    def named(self, name):
        outer = self.current
        self.current = name
        self.results.setdefault(name, 0)
        try:
            yield
        finally:
            self.current = outer

    def mismatch(self, cycle, expected, seen):
        self._count()
        super().mismatch(cycle, expected, seen)

    def error(self, message):
        self._count()
        super().error(message)

    def _count(self):
        name = self.current or "unnamed"
        self.results[name] = self.results.get(name, 0) + 1

    def report(self):
        for name, count in self.results.items():
            print(f"CHECK FAILED {name}: {count} failures" if count else f"CHECK PASSED {name}")
        failed = sum(1 for count in self.results.values() if count)
        print(f"CHECKS ENDED: {len(self.results)} run, {failed} failed")


NUM_CHANNELS = 16
SAMPLES_PER_MS = 112_500
CYCLES_PER_SAMPLE = 4
LIVE_TOLERANCE = 0.001
WIDTH_RATIO_LIMIT = 1.10
FAIR_SHARE = 0.90
# Pulses under this height (ADC counts) may stay under the trigger threshold
# of 64 and are left out of the loss check. Small pulses open late, hence the
# asymmetric match window in samples.
LOSS_MIN_AMPLITUDE = 150
OPEN_BEFORE = 16
OPEN_AFTER = 40
# share of the first opens that the sample offset must place just after a pulse
OFFSET_MIN_MATCH = 0.9
CTRL_ADDRESS = 0x008


# logs


def read_packets(path):
    """Packets as (first_cycle, last_cycle, words)."""
    packets = []
    for number, fields in logs.rows(path):
        try:
            first, last, count = int(fields[0]), int(fields[1]), int(fields[2])
            words = tuple(int(word, 16) for word in fields[3:])
        except (ValueError, IndexError) as error:
            raise logs.LogError(f"{path}:{number}: cannot parse ({error})") from error
        if len(words) != count:
            raise logs.LogError(f"{path}:{number}: {len(words)} words, header says {count}")
        packets.append((first, last, words))
    return packets


def read_inputs(path):
    """Testbench inputs as (cycle, kind, fields) in log order."""
    known = {"INSTANCE", "SKEW", "GAP", "RESET_ASSERT", "RESET_RELEASE", "APBW", "APBR", "PPS",
             "UTC", "SINK", "STREAM", "ECC", "ECC_READ", "UPSET", "SPEC_ECC", "SPEC_ECC_READ", "BURST",
             "SNAP_ECC"}
    inputs = []
    for number, fields in logs.rows(path):
        if len(fields) < 2 or fields[1] not in known:
            raise logs.LogError(f"{path}:{number}: unknown input line")
        try:
            inputs.append((int(fields[0]), fields[1], fields[2:]))
        except ValueError as error:
            raise logs.LogError(f"{path}:{number}: cannot parse ({error})") from error
    return inputs


class Run:
    def __init__(self, test, seed, directory):
        self.test = test
        self.seed = seed
        self.dir = directory
        self.params = logs.read_params(os.path.join(directory, "params.txt"))
        self.packets = read_packets(os.path.join(directory, "packets.log"))
        self.reads = logs.read_group_reads(os.path.join(directory, "reads.log"))
        self.inputs = read_inputs(os.path.join(directory, "inputs.log"))
        truth = os.path.join(directory, "truth.npy")
        self.truth = np.load(truth) if os.path.exists(truth) else None
        releases = [cycle for cycle, kind, _ in self.inputs if kind == "RESET_RELEASE"]
        self.last_release = releases[-1] if releases else 0

    def decoded(self):
        """Packets after the last reset release, decoded by the model's packet code."""
        result = []
        for first, last, words in self.packets:
            if last < self.last_release:
                continue
            result.append(pk.decode_packet(words, first, last))
        return result

    def events(self):
        return [p for p in self.decoded() if p.kind == "event"]

    def register_writes(self):
        return [(cycle, int(f[0], 16), int(f[1], 16)) for cycle, kind, f in self.inputs
                if kind == "APBW" and f[-1] == "0"]


# comparison with the reference model


def run_model(run, failures):
    """The model's prediction for this run, or None when it cannot give one."""
    try:
        model = importlib.import_module("hdq_model.model")
        channel = importlib.import_module("hdq_model.channel")
    except ImportError as error:
        failures.error(f"the reference model cannot run: {error}")
        return None
    try:
        return model.run_model(run.dir)
    except channel.UnsupportedCase as error:
        failures.error(f"the reference model does not cover this run: {error}")
    except Exception as error:  # pylint: disable=broad-except
        failures.error(f"the reference model failed: {type(error).__name__}: {error}")
    return None


def compare_stream(run, expected, failures):
    """The whole stream, every reset included, against the model's epochs."""
    model = importlib.import_module("hdq_model.model")
    observed = [pk.decode_packet(words, first, last) for first, last, words in run.packets]
    for mismatch in model.compare(expected, observed, run.test, run.seed):
        failures.mismatch(mismatch.cycle, f"{mismatch.kind}: {mismatch.expected}", mismatch.seen)


def compare_feed(run, expected, failures):
    """The burst feed at the port, every entry and the live bit, against the model."""
    model = importlib.import_module("hdq_model.model")
    try:
        feed = logs.read_feed(os.path.join(run.dir, "feed.log"))
    except (OSError, logs.LogError) as error:
        failures.error(f"the burst feed cannot be checked: {error}")
        return
    for mismatch in model.compare_feed(expected, feed, run.test, run.seed):
        failures.mismatch(mismatch.cycle, f"{mismatch.kind}: {mismatch.expected}", mismatch.seen)


def last_epoch(expected):
    """The model's prediction after the last reset release."""
    epochs = getattr(expected, "epochs", None)
    return epochs[-1] if epochs else expected


def live_counter(expected):
    """LIVE(ch) of the model at a cycle, from its per-sample live flags."""
    model = importlib.import_module("hdq_model.model")
    epoch = last_epoch(expected)
    timeline = getattr(epoch, "timeline", None) or model.Timeline(epoch.first_edge)
    cumulative = [np.concatenate([[0], np.cumsum(result.live, dtype=np.int64)])
                  for result in epoch.channels]

    def live(channel, cycle):
        sample = min(max(timeline.sample_at(cycle), 0), len(cumulative[channel]) - 1)
        return int(cumulative[channel][sample])

    return live


# targets


def final_reads(run):
    """The last group read of every channel."""
    last = {}
    for read in run.reads:
        last[read["channel"]] = read
    return last


def check_no_loss(run, expected, failures):
    """Every true pulse that starts while the channel is live opens an event.

    The dead time that counts as recorded is the one in the LIVE counters,
    which the live-time target ties to the model's live samples, so the model's
    live flags decide whether a pulse started in dead time.
    """
    for channel, read in sorted(final_reads(run).items()):
        if read["lost"] != 0:
            failures.mismatch(read["done"], f"LOST({channel}) 0", f"LOST({channel}) {read['lost']}")
    if run.truth is None:
        failures.error("truth.npy is missing, so losses cannot be attributed")
        return
    if expected is None:
        failures.error("no model prediction, so losses cannot be attributed")
        return
    events = run.events()
    offset = _index_offset(run, events) if events else None
    if offset is None:
        failures.error("the event times cannot be matched to the stimulus")
        return
    checked = 0
    for channel in range(NUM_CHANNELS):
        live = last_epoch(expected).channels[channel].live
        opens = np.array(sorted(p.fields["event"].time - offset for p in events
                                if p.fields["event"].channel == channel))
        rows = run.truth[(run.truth["channel"] == channel)
                         & (run.truth["amplitude"] >= LOSS_MIN_AMPLITUDE)
                         & (run.truth["time"] < run.params.get("traffic_end", math.inf))]
        lost = []
        for start in np.sort(rows["time"]):
            # live flags are indexed like the event times
            index = int(math.floor(start)) + offset
            if index < 0 or index >= len(live) or not live[index]:
                continue
            checked += 1
            near = np.searchsorted(opens, start - OPEN_BEFORE)
            if near < len(opens) and opens[near] <= start + OPEN_AFTER:
                continue
            lost.append(float(start))
        if lost:
            failures.mismatch(int(lost[0] * CYCLES_PER_SAMPLE),
                              f"channel {channel}: an event for every pulse that starts live",
                              f"{len(lost)} pulses lost, first at stimulus sample {lost[0]:.2f}")
    print(f"loss: {checked} pulses started in live time")


def acquisition_start(run):
    """Stimulus sample at which the first ACQ_EN since reset acts, or None."""
    writes = [cycle for cycle, address, data in run.register_writes()
              if address == CTRL_ADDRESS and data & 1 and cycle >= run.last_release]
    if not writes:
        return None
    return (writes[0] + 1) // CYCLES_PER_SAMPLE + 1


def _index_offset(run, events):
    """Sample index minus stimulus sample, from the best match of opens to pulses.

    The first events follow the first pulses after ACQ_EN is set, which can be
    well after the traffic starts, so only pulses from there on are tried.
    """
    if run.truth is None or not len(run.truth):
        return None
    acquisition = acquisition_start(run)
    if acquisition is None:
        return None
    first = events[0].fields["event"]
    starts = np.sort(run.truth["time"][run.truth["channel"] == first.channel])
    starts = starts[starts >= acquisition - OPEN_AFTER]
    if not len(starts):
        return None
    candidates = {first.time - int(math.floor(start)) - lag for start in starts[:64]
                  for lag in range(0, OPEN_AFTER)}
    opens = np.array([p.fields["event"].time for p in events[:400]
                      if p.fields["event"].channel == first.channel])
    best, best_score = None, -1
    for offset in sorted(candidates):
        placed = opens - offset
        index = np.searchsorted(starts, placed)
        below = starts[np.clip(index - 1, 0, len(starts) - 1)]
        score = int(np.sum((placed - below >= 0) & (placed - below < 16)))
        if score > best_score:
            best, best_score = offset, score
    print(f"loss: sample index is stimulus sample {best:+d}, which places {best_score} of "
          f"{len(opens)} opens of channel {first.channel} just after a pulse")
    if best_score < OFFSET_MIN_MATCH * len(opens):
        return None
    return best


def live_reads(run):
    """LIVE(ch) reads after the last reset as (cycle, channel, value)."""
    reads = []
    for cycle, kind, fields in run.inputs:
        if kind != "APBR" or cycle < run.last_release or fields[-1] != "0":
            continue
        address = int(fields[0], 16)
        if 0x400 <= address < 0x800 and (address & 0x3F) == 0x10:
            reads.append((cycle, (address - 0x400) >> 6, int(fields[1], 16)))
    return reads


def check_live(run, expected, failures):
    """LIVE reads within 0.1 % of the model's live samples at the same cycle."""
    if expected is None:
        failures.error("no model prediction, so the live-time target is unchecked")
        return
    live = live_counter(expected)
    reads = live_reads(run)
    if not reads:
        failures.error("the test read no LIVE counter")
        return
    for cycle, channel, value in reads:
        want = live(channel, cycle)
        if want == 0 or abs(value - want) > LIVE_TOLERANCE * want:
            failures.mismatch(cycle, f"LIVE({channel}) {want} within 0.1 %", value)


def fitted_width(energies):
    """Sigma of a Gaussian fitted to the main peak, by iterated clipping."""
    values = np.asarray(energies, dtype=float)
    if len(values) < 50:
        return None
    centre = np.median(values)
    sigma = 1.4826 * np.median(np.abs(values - centre))
    for _ in range(20):
        window = values[np.abs(values - centre) < 2.5 * sigma]
        if len(window) < 30:
            return None
        new_centre, new_sigma = window.mean(), window.std()
        # a Gaussian cut at 2.5 sigma keeps 0.9476 of its variance
        new_sigma /= math.sqrt(0.9476)
        if abs(new_sigma - sigma) < 1e-6 * sigma and abs(new_centre - centre) < 1e-6:
            break
        centre, sigma = new_centre, new_sigma
    return centre, sigma


def check_pileup(run, failures):
    high, low = [], []
    for packet in run.events():
        event = packet.fields["event"]
        if event.event_class != pk.CLASS_NORMAL:
            continue
        (high if event.channel < 8 else low).append(event.energy)
    fit_high, fit_low = fitted_width(high), fitted_width(low)
    if fit_high is None or fit_low is None:
        failures.error(f"too few normal events to fit the line ({len(high)} at 132 kcps, "
                       f"{len(low)} at 18 kcps)")
        return
    ratio = fit_high[1] / fit_low[1]
    print(f"pileup: line at {fit_high[0]:.1f} sigma {fit_high[1]:.2f} ({len(high)} events) "
          f"at 132 kcps, {fit_low[0]:.1f} sigma {fit_low[1]:.2f} ({len(low)} events) at 18 kcps, "
          f"ratio {ratio:.4f}")
    if ratio > WIDTH_RATIO_LIMIT:
        failures.mismatch("end", f"width ratio <= {WIDTH_RATIO_LIMIT}", f"{ratio:.4f}")


def check_fairness(run, failures):
    """Per window between group-read rounds: every channel backlogged at both
    edges gets at least 90 % of the event packets divided by the backlogged
    channels."""
    rounds = []
    current = {}
    for read in run.reads:
        if read["channel"] == 0 and current:
            rounds.append(current)
            current = {}
        current[read["channel"]] = read
    if current:
        rounds.append(current)
    rounds = [r for r in rounds if len(r) == NUM_CHANNELS]
    if len(rounds) < 2:
        failures.error("fewer than two rounds of group reads, so no window can be checked")
        return
    events = run.events()
    checked = 0
    worst = math.inf
    for start, end in zip(rounds, rounds[1:]):
        backlogged = [c for c in range(NUM_CHANNELS)
                      if start[c]["resident"] > 0 and end[c]["resident"] > 0]
        if not backlogged:
            continue
        begin = max(read["done"] for read in start.values())
        finish = min(read["setup"] for read in end.values())
        counts = {c: 0 for c in range(NUM_CHANNELS)}
        for packet in events:
            if begin < packet.last_cycle <= finish:
                counts[packet.fields["event"].channel] += 1
        total = sum(counts.values())
        share = total / len(backlogged)
        checked += 1
        for channel in backlogged:
            worst = min(worst, counts[channel] / share)
            if counts[channel] < FAIR_SHARE * share:
                failures.mismatch(finish, f"channel {channel} at least {FAIR_SHARE * share:.2f} "
                                  f"of {total} packets", counts[channel])
    if checked == 0:
        failures.error("no window had a backlogged channel")
    else:
        print(f"fairness: {checked} windows, lowest share of a backlogged channel {worst:.3f}")
    if checked < run.params.get("windows", 1):
        failures.error(f"{checked} windows measured, the test is meant to measure {run.params['windows']}")
    for channel, read in sorted(final_reads(run).items()):
        if (read["flux"] - read["lost"]) & pk.MASK32 != read["sent"]:
            failures.mismatch(read["done"], f"FLUX - LOST = SENT on channel {channel}",
                              f"{read['flux']} - {read['lost']} != {read['sent']}")


# A BASELINE read returns the value latched by the last FLUX read of its
# channel. The sample of the baseline in use at the latch cycle is taken with
# this many samples of slack before it.
BASELINE_LATCH_SLACK = 3
BASELINE_OFFSET = 0x2C
FLUX_OFFSET = 0x00


def check_baseline_reads(run, expected, failures):
    """Each BASELINE read against the model's baseline at its group's latch."""
    if expected is None:
        failures.error("no model prediction, so the BASELINE reads are unchecked")
        return
    epoch = last_epoch(expected)
    latched = {}
    checked = 0
    for cycle, kind, fields in run.inputs:
        if kind != "APBR" or cycle < run.last_release or fields[-1] != "0":
            continue
        address = int(fields[0], 16)
        if not 0x400 <= address < 0x800:
            continue
        channel, offset = (address - 0x400) >> 6, address & 0x3F
        if offset == FLUX_OFFSET:
            latched[channel] = cycle - 3
        elif offset == BASELINE_OFFSET:
            if channel not in latched:
                failures.error(f"BASELINE({channel}) read at cycle {cycle} before any FLUX read of its channel")
                continue
            sample = epoch.timeline.sample_at(latched[channel])
            baseline = epoch.channels[channel].baseline
            allowed = {int(value) for value in baseline[max(sample - BASELINE_LATCH_SLACK, 0) : sample + 1]}
            seen = int(fields[1], 16) & 0xFFFF
            seen -= (1 << 16) if seen >> 15 else 0
            checked += 1
            if seen not in allowed:
                failures.mismatch(cycle, f"BASELINE({channel}) in {sorted(allowed)}", seen)
    if not checked:
        failures.error("the test read no BASELINE")
    print(f"baseline: {checked} reads checked")
def check_time_order(run, failures):
    """Time tags (28-bit time and fraction) never decrease within a channel, modulo the wrap.

    A TIME_SET load starts a new scale, so the order is checked between loads.
    """
    loads = [cycle for cycle, address, data in run.register_writes() if address == 0x010 and data & 0x4]
    last = {}
    for packet in run.events():
        event = packet.fields["event"]
        scale = sum(1 for cycle in loads if cycle < packet.last_cycle)
        tag = (event.time << 4 | event.fraction) & pk.MASK32
        key = (event.channel, scale)
        if key in last and (tag - last[key]) & pk.MASK32 >= 1 << 31:
            failures.mismatch(packet.last_cycle, f"channel {event.channel} time tag at or after {last[key]:#x}", f"{tag:#x}")
        last[key] = tag


CFD_TARGET = 1 / 16
CFD_HEIGHT_BINS = 6
CFD_BIN_MINIMUM = 20
# Height bands of the timing figures, in ADC counts
CFD_BANDS = (0.0, 400.0, 700.0, 2000.0, math.inf)
# An event merges two pulses when another arrival lies on the leading edge
# before its own (the reference shape's edge is 34 samples long) or between
# its own arrival and its crossing. Its tag then times neither pulse alone.
CFD_MERGE_EDGE = 34
# Samples after the arrival before an event, for the count of events off the
# median delay: on its tail or undershoot (back at zero by 445 samples), on a
# baseline it may have left off, and later
CFD_GAP_EDGES = (450, 1000)
EVENT_TIME_MASK = (1 << 28) - 1


def _model_events(expected):
    """The model's events by channel, time code and fraction."""
    found = {}
    for report in last_epoch(expected).reports:
        if report.packet is not None:
            found[(report.channel, report.packet.time & EVENT_TIME_MASK, report.packet.fraction)] = report.event
    return found


def _band_name(low, high):
    if not low:
        return f"under {high:.0f} counts"
    if high < math.inf:
        return f"{low:.0f} to {high:.0f} counts"
    return f"{low:.0f} counts and over"


def _print_bands(label, deviation, heights, untimed):
    for low, high in zip(CFD_BANDS[:-1], CFD_BANDS[1:]):
        inside = (heights >= low) & (heights < high)
        missing = int(((untimed >= low) & (untimed < high)).sum())
        spread = float(np.abs(deviation[inside]).max()) if inside.any() else float("nan")
        print(f"cfd: {label}heights {_band_name(low, high)}: {inside.sum() + missing:4d} events, "
              f"{missing:3d} NO_CFD, worst deviation {spread:.4f} sample")


def check_cfd(run, expected, failures, targets):
    """Time tags against the true arrivals: one event a pulse, the spread of the
    delays about their mean, and their walk with height.

    Each part is a check of its own. cfd_events pairs every event with the
    last arrival of its channel at or before its open sample, which the model
    gives for the event of the same time tag, and wants one event a pulse.
    A run whose stimulus sets rate_arrivals lets pulses go without an event of
    their own (in dead time, or merged into another's event). cfd_timed wants
    every event timed, cfd_timing wants every event timed and within 1/16
    sample of the mean delay, and cfd_walk wants the mean of each height bin
    within 1/16 sample of the others. Events that merge two pulses are counted
    and left out of these, and the figures are printed whatever the targets,
    by height band, for every event and again without those flagged piled up.
    """
    with failures.named("cfd_events"):
        if expected is None or run.truth is None or not len(run.truth):
            failures.error("no model prediction or no truth, so the timing figures are unchecked")
            return
        offset = last_epoch(expected).first_period
        model_events = _model_events(expected)
        rate_arrivals = bool(run.params.get("rate_arrivals", 0))
        matched = set()
        delays, heights, untimed, piled_up, untimed_piled_up, gaps = [], [], [], [], [], []
        merged, merged_piled_up, merged_untimed = 0, 0, 0
        fractions = set()
        for packet in run.events():
            event = packet.fields["event"]
            found = model_events.get((event.channel, event.time & EVENT_TIME_MASK, event.fraction))
            if found is None:
                failures.mismatch(packet.last_cycle, f"a model event of channel {event.channel} at time "
                                  f"{event.time:#x} fraction {event.fraction}", "none")
                continue
            tag = event.time + event.fraction / 16 + offset
            opened = found.open + offset
            arrivals = run.truth["time"][run.truth["channel"] == event.channel]
            rows = np.nonzero((run.truth["channel"] == event.channel) & (run.truth["time"] <= opened))[0]
            if not len(rows) or opened - run.truth["time"][rows[-1]] > OPEN_AFTER:
                failures.mismatch(packet.last_cycle, f"channel {event.channel} pulse before the open {opened}",
                                  "none")
                continue
            pulse = int(rows[-1])
            if pulse in matched:
                failures.mismatch(packet.last_cycle, f"one event for the pulse at {run.truth['time'][pulse]:.4f} "
                                  f"on channel {event.channel}", "two")
                continue
            matched.add(pulse)
            if not event.no_cfd:
                fractions.add(event.fraction)
            arrival = float(run.truth["time"][pulse])
            reach = max(opened, math.ceil(tag))
            others = (arrivals >= arrival - CFD_MERGE_EDGE) & (arrivals <= reach) & (arrivals != arrival)
            if others.any():
                merged += 1
                merged_piled_up += int(event.piled_up)
                merged_untimed += int(event.no_cfd)
                continue
            height = float(run.truth["amplitude"][pulse])
            if event.no_cfd:
                untimed.append(height)
                untimed_piled_up.append(bool(event.piled_up))
                continue
            delays.append(tag - arrival)
            heights.append(height)
            earlier = arrivals[arrivals < arrival]
            gaps.append(arrival - float(earlier.max()) if len(earlier) else math.inf)
            piled_up.append(bool(event.piled_up))
        if not rate_arrivals and len(matched) != len(run.truth):
            failures.mismatch(-1, f"{len(run.truth)} events, one a pulse", len(matched))
        if "cfd_timing" in targets and len(fractions) != 16:
            # arrivals uniform over a sample reach every fraction
            failures.mismatch(-1, "all 16 fractions on the stream", sorted(fractions))
        if len(delays) < 2:
            failures.error("too few timed events to measure")
            return

    delays, heights, untimed = np.array(delays), np.array(heights), np.array(untimed)
    piled_up, untimed_piled_up = np.array(piled_up, dtype=bool), np.array(untimed_piled_up, dtype=bool)
    deviation = delays - delays.mean()
    worst = float(np.abs(deviation).max())
    worst_height = float(heights[np.abs(deviation).argmax()])
    edges = np.geomspace(heights.min(), heights.max() * (1 + 1e-9), CFD_HEIGHT_BINS + 1)
    means = []
    for low, high in zip(edges[:-1], edges[1:]):
        inside = (heights >= low) & (heights < high)
        if inside.sum() >= CFD_BIN_MINIMUM:
            means.append(float(delays[inside].mean()))
            print(f"cfd: heights {low:7.0f} to {high:7.0f}: {inside.sum():4d} events, mean delay {means[-1]:.4f} samples")
    walk = max(means) - min(means) if len(means) >= 2 else float("nan")
    _print_bands("", deviation, heights, untimed)
    if piled_up.any():
        _print_bands("not piled up, ", deviation[~piled_up], heights[~piled_up], untimed[~untimed_piled_up])
    total = len(delays) + len(untimed)
    if rate_arrivals or merged:
        print(f"cfd: {len(run.truth)} pulses, {len(matched)} with an event, {merged} events merge two pulses "
              f"({merged_piled_up} flagged piled up, {merged_untimed} NO_CFD), left out of the timing figures")
    median = float(np.median(delays))
    near = np.abs(delays - median) <= CFD_TARGET
    print(f"cfd: {int(piled_up.sum())} of {len(delays)} timed events flagged piled up, {int(near.sum())} within "
          f"{CFD_TARGET:.4f} sample of the median delay {median:.4f}")
    gaps = np.array(gaps)
    short, long = CFD_GAP_EDGES
    counts = [f"{int((~near & low).sum())} of {int(low.sum())}" for low in
              (gaps < short, (gaps >= short) & (gaps < long), gaps >= long)]
    print(f"cfd: timed events off the median by more than {CFD_TARGET:.4f}, by the samples since the arrival "
          f"before them: under {short} {counts[0]}, {short} to {long} {counts[1]}, from {long} {counts[2]}")
    print(f"cfd: {total} events, {len(untimed)} NO_CFD ({100.0 * len(untimed) / total:.1f} %), "
          f"mean delay {delays.mean():.4f} samples, worst deviation {worst:.4f} at {worst_height:.0f} counts, "
          f"rms {float(deviation.std()):.4f}, walk {walk:.4f} over {len(means)} height bins "
          f"(targets {CFD_TARGET:.4f})")

    untimed_text = f"{len(untimed)} NO_CFD, the highest {untimed.max():.0f} counts" if len(untimed) else ""
    if "cfd_timed" in targets:
        with failures.named("cfd_timed"):
            if len(untimed):
                failures.mismatch(-1, "every event timed", untimed_text)
    if "cfd_timing" in targets:
        with failures.named("cfd_timing"):
            if len(untimed):
                failures.mismatch(-1, "every event timed", untimed_text)
            if worst > CFD_TARGET:
                over = int((np.abs(deviation) > CFD_TARGET).sum())
                failures.mismatch(-1, f"tag deviation within {CFD_TARGET:.4f} sample",
                                  f"{worst:.4f} at {worst_height:.0f} counts, {over} events over")
    if "cfd_walk" in targets:
        with failures.named("cfd_walk"):
            if len(means) < 2:
                failures.error("fewer than two height bins, so the walk is unmeasured")
            elif walk > CFD_TARGET:
                failures.mismatch(-1, f"amplitude walk within {CFD_TARGET:.4f} sample", f"{walk:.4f}")


def check_forced_pileup(run, expected, failures):
    """Each planned second edge lies in its early report's pile-up window, on both sides of the apply.

    The stream is compared with the model elsewhere. Here the run must reach
    the cases it was written for, and PILED_UP must follow the crossings up
    to the sample before the apply sample a, so a stimulus that slips past
    them fails. An edge on a itself is no crossing, and the crossing comes one
    sample later.
    """
    if expected is None:
        failures.error("no model prediction, so the forced apply sample is unknown")
        return
    epoch = last_epoch(expected)
    offset = epoch.first_period
    stream = {}
    for packet in run.events():
        event = packet.fields["event"]
        if event.forced:
            stream.setdefault(event.channel, []).append(event)
    reached = set()
    for channel in range(NUM_CHANNELS):
        key = f"second_{channel}"
        if key not in run.params or f"open_at_apply_{channel}" not in run.params:
            failures.error(f"stimulus parameters of channel {channel} are missing")
            continue
        edge = run.params[key] - offset
        result = epoch.channels[channel]
        early = [event for event in result.events if event.early_set is not None]
        if len(early) != 1:
            failures.mismatch(-1, f"channel {channel}: one early forced report in the model", len(early))
            continue
        event = early[0]
        apply = event.report
        still_open = event.close == apply
        if still_open != bool(run.params[f"open_at_apply_{channel}"]):
            failures.mismatch(-1, f"channel {channel}: event open at the apply sample {apply}", still_open)
        crossing = apply + 1 if edge == apply else edge
        window_end = event.open + event.config.peak_delay + event.config.pileup_guard
        if result.crossings is None or crossing not in result.crossings or apply in result.crossings:
            failures.mismatch(-1, f"channel {channel}: rising crossing at sample {crossing} and none at {apply}",
                              "other crossings")
            continue
        if not event.open < crossing <= window_end:
            failures.mismatch(-1, f"channel {channel}: crossing {crossing} in the pile-up window "
                              f"{event.open + 1} to {window_end}", "outside")
            continue
        print(f"forced pile-up: channel {channel}: open {event.open}, apply {apply}, "
              f"second edge {edge} ({edge - apply:+d}), {'open' if still_open else 'closed'} at the apply")
        reached.add((min(max(edge - apply, -2), 2), still_open))
        sent = stream.get(channel, [])
        if len(sent) != 1:
            failures.mismatch(-1, f"channel {channel}: one FORCED event on the stream", len(sent))
        elif sent[0].piled_up != (crossing < apply):
            failures.mismatch(-1, f"channel {channel}: PILED_UP {int(crossing < apply)} with the second edge "
                              f"at {edge - apply:+d} from the apply", int(sent[0].piled_up))
    for relation, name in ((-1, "on the last sample that counts"), (0, "on the apply sample")):
        for still_open in (True, False):
            if (relation, still_open) not in reached:
                failures.error(f"no second edge {name} of {'an open' if still_open else 'a closed'} event")
    for relation, name in ((-2, "two or more before"), (1, "one after"), (2, "two or more after")):
        if not any(found == relation for found, _ in reached):
            failures.error(f"no second edge {name} the apply sample")


# ACQ_EN acts within two sample periods of its write, so reads this many
# cycles after the stop see a LIVE that no longer moves
LIVE_STOP_SETTLE = 64
BASELINE_BLOCK = 16


def check_live_after_stop(run, expected, failures):
    """Each LIVE read after acquisition stops equals the model's count of live samples."""
    if expected is None:
        failures.error("no model prediction, so the LIVE reads are unchecked")
        return
    stops = [cycle for cycle, address, data in run.register_writes() if address == CTRL_ADDRESS and not data & 1]
    if not stops:
        failures.error("acquisition was never stopped, so no LIVE read is exact")
        return
    live = live_counter(expected)
    seen = set()
    for cycle, channel, value in live_reads(run):
        if cycle < stops[-1] + LIVE_STOP_SETTLE:
            continue
        seen.add(channel)
        want = live(channel, cycle)
        if value != want:
            failures.mismatch(cycle, f"LIVE({channel}) {want} after the stop", f"{value} ({value - want:+d})")
    if len(seen) != NUM_CHANNELS:
        failures.error(f"LIVE read after the stop on {len(seen)} of {NUM_CHANNELS} channels")


def check_forced_restart(run, expected, failures):
    """The forced apply must put a baseline block start three samples after it on some channels and not on others."""
    if expected is None:
        failures.error("no model prediction, so the forced apply samples are unknown")
        return
    phases = set()
    for channel, result in enumerate(last_epoch(expected).channels):
        # the model records a forced apply at a as a take at a - 1
        forced = [sample + 1 for sample, _, _, was_forced in result.applied if was_forced]
        if len(forced) != 1:
            failures.mismatch(-1, f"channel {channel}: one forced apply", len(forced))
            continue
        phase = (forced[0] + 3) % BASELINE_BLOCK
        phases.add(phase == 0)
        print(f"forced restart: channel {channel}: apply {forced[0]}, a + 3 is "
              f"{'a block start' if phase == 0 else f'{phase} samples into a block'}")
    if phases != {True, False}:
        failures.error("the forced applies do not fall both on and off a block start three samples later")


# Distances from a restarting take to the settle point of the restart or
# reacquisition in progress that each restart test must reach
RESTART_DISTANCES = {1, 2, 3, 4}
# the distance at which the earlier settle point would pass as live
RESTART_FAULT_DISTANCE = 3


def _takes_before_settle(result):
    """(take, distance, earlier span) of every restarting take made while an earlier restart or
    reacquisition has not settled, the distance counted to its first settled sample."""
    found = []
    spans = result.unsettled or []
    for sample, _, restart, forced in result.applied[1:]:
        if not restart or forced:
            continue
        earlier = [(start, end) for start, end in spans if start <= sample < end]
        if earlier:
            found.append((sample, earlier[-1][1] - sample, earlier[-1]))
    return found


def check_restart_before_settle(run, expected, failures, after):
    """Every channel takes a restarting set 1, 2, 3 and 4 samples before an earlier restart
    (`after` "restart") or a reacquisition after a forced close ("reacquisition") settles.

    In the restart test a square on pulse_channel must open the trigger at
    the settle point that the take three samples before it leaves not live.
    """
    if expected is None:
        failures.error("no model prediction, so the takes and settle points are unknown")
        return
    epoch = last_epoch(expected)
    pulse_channel = run.params.get("pulse_channel")
    for channel, result in enumerate(epoch.channels):
        found = _takes_before_settle(result)
        reached = set()
        for take, distance, (start, end) in found:
            closes = {event.close for event in result.events if event.forced}
            if after == "reacquisition" and start not in closes:
                continue
            if after == "restart" and start in closes:
                continue
            reached.add(distance)
            opened = [int(sample) for sample, _ in result.opens if sample == end]
            if channel == pulse_channel and distance == RESTART_FAULT_DISTANCE and not opened:
                failures.error(f"channel {channel}: no trigger open at the settle point {end} of a take {distance} before it")
            if channel in (0, pulse_channel):
                print(f"restart: channel {channel}: take at {take}, {distance} before the {after} settles at {end}"
                      f"{', a trigger open there' if opened else ''}")
        missing = RESTART_DISTANCES - reached
        if missing:
            failures.error(f"channel {channel}: no take {sorted(missing)} samples before a {after} settles")


def check_live_while_stopped(run, expected, failures):
    """Each LIVE read while acquisition is stopped equals the model's count of live samples.

    The test stops acquisition after each round, and every stop must be
    followed by a read of every channel before acquisition starts again.
    """
    if expected is None:
        failures.error("no model prediction, so the LIVE reads are unchecked")
        return
    writes = [(cycle, data & 1) for cycle, address, data in run.register_writes()
              if address == CTRL_ADDRESS and cycle >= run.last_release]
    stops = [cycle for cycle, enabled in writes if not enabled]
    if not stops:
        failures.error("acquisition was never stopped, so no LIVE read is exact")
        return
    live = live_counter(expected)
    reads = live_reads(run)
    for stop in stops:
        starts = [cycle for cycle, enabled in writes if enabled and cycle > stop]
        end = starts[0] if starts else math.inf
        seen = set()
        for cycle, channel, value in reads:
            if not stop + LIVE_STOP_SETTLE <= cycle < end:
                continue
            seen.add(channel)
            want = live(channel, cycle)
            if value != want:
                failures.mismatch(cycle, f"LIVE({channel}) {want} while stopped", f"{value} ({value - want:+d})")
        if len(seen) != NUM_CHANNELS:
            failures.error(f"LIVE read on {len(seen)} of {NUM_CHANNELS} channels in the stop at cycle {stop}")
    print(f"live: {len(stops)} stops, every LIVE read in them compared exactly")


CMD_ADDRESS = 0x010
COMMIT_ADDRESS = 0x00C
SNAP_PRESCALE_ADDRESS = 0x318
CMD_SNAP_ARM = 0x08
CMD_SNAP_FORCE = 0x10
CMD_SNAP_ABORT = 0x20
SOURCE_FORCE = 1
# first sample period of a FORCE written in w: the first with M(r) >= w + 2, where the
# period after a cut period counts as starting four cycles after it
FORCE_DELAY = 2
# an open qualified at q is decided in period q + 6
OPEN_DECISION = 6


def check_arm_twice(run, expected, failures):
    """A SNAP_ARM with SNAP_FORCE, then SNAP_ABORT and SNAP_ARM completing at each cycle from
    M(r) - 1 to M(r) + 2 of the FORCE's period r, and the model misses each such FORCE."""
    if expected is None:
        failures.error("no model prediction, so the FORCE periods are unknown")
        return
    epoch = last_epoch(expected)
    timeline = epoch.timeline
    commands = [(cycle, data) for cycle, address, data in run.register_writes()
                if address == CMD_ADDRESS and cycle >= run.last_release]
    reached = set()
    for index, (cycle, data) in enumerate(commands[:-1]):
        second, kind = commands[index + 1]
        if data & (CMD_SNAP_ARM | CMD_SNAP_FORCE) != CMD_SNAP_ARM | CMD_SNAP_FORCE:
            continue
        if kind not in (CMD_SNAP_ARM, CMD_SNAP_ABORT):
            continue
        reference = timeline.first_counted_at(cycle + FORCE_DELAY)
        offset = second - int(timeline.edge_of(reference))
        name = "SNAP_ARM" if kind == CMD_SNAP_ARM else "SNAP_ABORT"
        decided = [what for period, _, what in epoch.snapshots.counts if period == reference]
        print(f"arm twice: FORCE of period {reference}, {name} completing at M(r) {offset:+d}, "
              f"the model counts {decided}")
        if decided != ["missed"]:
            failures.error(f"the model does not miss the FORCE of period {reference}")
        reached.add((name, offset))
    for name in ("SNAP_ABORT", "SNAP_ARM"):
        for offset in range(-1, 3):
            if (name, offset) not in reached:
                failures.error(f"no {name} completing at M(r) {offset:+d} after a SNAP_ARM with SNAP_FORCE")


def check_prescale_change(run, expected, failures):
    """A SNAP_ARM acting in each of the first three cycles of the decision period of a channel 2
    open that is number 2 since the fill start, under a new SNAP_PRESCALE of 2 and of 3."""
    if expected is None:
        failures.error("no model prediction, so the decision periods are unknown")
        return
    epoch = last_epoch(expected)
    timeline = epoch.timeline
    writes = [(cycle, address, data) for cycle, address, data in run.register_writes() if cycle >= run.last_release]
    decisions = [int(q) + OPEN_DECISION for q in epoch.channels[2].qualified]
    first_opens = [int(q) + OPEN_DECISION for q in epoch.channels[1].qualified]
    arms = [cycle + 1 for cycle, address, data in writes if address == CMD_ADDRESS and data & CMD_SNAP_ARM]
    reached = set()
    for previous, act in zip(arms, arms[1:]):
        periods = [period for period in decisions if 0 <= act - int(timeline.edge_of(period)) <= 2]
        if not periods:
            continue
        period = periods[0]
        prescale = _shadow_prescale(writes, act)
        fill_start = timeline.first_counted_at(previous + 1)
        numbered = sum(1 for decided in first_opens if fill_start <= decided < period) + 1
        counted = [what for decided, _, what in epoch.snapshots.counts if decided == period]
        offset = act - int(timeline.edge_of(period))
        print(f"prescale change: open number {numbered} decided in period {period}, SNAP_ARM acting at "
              f"M(D) + {offset}, prescale {prescale}, the model counts {counted}")
        if numbered != 2:
            failures.error(f"the open decided in period {period} is number {numbered}, not 2")
        if counted != ([] if prescale == 3 else ["missed"]):
            failures.error(f"the model counts {counted} for the open of period {period} under prescale {prescale}")
        reached.add((prescale, offset))
    for prescale in (2, 3):
        for offset in range(3):
            if (prescale, offset) not in reached:
                failures.error(f"no SNAP_ARM acting at M(D) + {offset} under prescale {prescale}")


# (prescale of the first arming, opens it drops, prescale committed after them)
NUMBERING_CASES = ((5, 3, 2), (7, 5, 3), (6, 3, 2))


def _shadow_prescale(writes, before):
    """SNAP_PRESCALE of the shadow that the last COMMIT before cycle `before` copied."""
    commits = [cycle for cycle, address, data in writes if address == COMMIT_ADDRESS and data & 1 and cycle < before]
    if not commits:
        return 1
    shadow = [data & 0xFFFF for cycle, address, data in writes if address == SNAP_PRESCALE_ADDRESS and cycle < commits[-1]]
    return shadow[-1] if shadow else 1


def check_prescale_numbering(run, expected, failures):
    """A SNAP_ARM acting at M(D) + d, d = 0 to 3, of the decision period D of a channel 1 open
    numbered past the prescale committed since the first arming, for every case of the test.

    The opens of D are numbered from the first arming's fill start. For d up to 2 they are judged
    with the new prescale, and for d = 3 with the first arming's."""
    if expected is None:
        failures.error("no model prediction, so the decision periods are unknown")
        return
    epoch = last_epoch(expected)
    timeline = epoch.timeline
    writes = [(cycle, address, data) for cycle, address, data in run.register_writes() if cycle >= run.last_release]
    decisions = [int(q) + OPEN_DECISION for q in epoch.channels[1].qualified]
    armings = [(cycle + 1, cycle) for cycle, address, data in writes
               if address == CMD_ADDRESS and data & (CMD_SNAP_ARM | CMD_SNAP_ABORT)]
    reached = set()
    for (previous, previous_write), (act, write) in zip(armings, armings[1:]):
        periods = [period for period in decisions if 0 <= act - int(timeline.edge_of(period)) <= 3]
        if not periods:
            continue
        period = periods[0]
        before = _shadow_prescale(writes, previous_write)
        after = _shadow_prescale(writes, write)
        fill_start = timeline.first_counted_at(previous + 1)
        numbered = sum(1 for decided in decisions if fill_start <= decided < period) + 1
        offset = act - int(timeline.edge_of(period))
        prescale = after if offset <= 2 else before
        kept = numbered % prescale == 0
        counted = [what for decided, _, what in epoch.snapshots.counts if decided == period]
        print(f"prescale numbering: open number {numbered} decided in period {period}, prescale {before} "
              f"then {after}, SNAP_ARM acting at M(D) + {offset}, judged with {prescale}, the model counts {counted}")
        if numbered <= after:
            failures.error(f"the open decided in period {period} is number {numbered}, not past the new prescale {after}")
        if counted != (["captured"] if kept else []):
            failures.error(f"the model counts {counted} for open number {numbered} of period {period} under prescale {prescale}")
        reached.add((before, numbered - 1, after, offset))
    for before, opens, after in NUMBERING_CASES:
        for offset in range(4):
            if (before, opens, after, offset) not in reached:
                failures.error(f"no SNAP_ARM acting at M(D) + {offset} after {opens} opens under prescale {before} "
                               f"and a COMMIT of prescale {after}")


SNAP_SINGLE = 1
SNAP_CONTINUOUS = 2
LARGE_PRESCALE = 1000


def check_prescale_random(run, expected, failures):
    """The cases that the random prescale rounds must reach, by the model's armings and numbering.

    An arming in cycle M(D) + d of a period D whose open is numbered past the arming's prescale,
    for every d from 0 to 3; a SNAP_ARM written right after a COMMIT that changes the prescale
    arming in every cycle of a sample period; a CONTINUOUS rearm in every cycle M(D) + d of a
    period with an open; both modes; and prescales of 1 and of 1,000 or more armed."""
    if expected is None:
        failures.error("no model prediction, so the armings and the numbering are unknown")
        return
    epoch = last_epoch(expected)
    timeline = epoch.timeline
    snapshots = epoch.snapshots
    numbered = {}
    for period, _, number, _ in snapshots.numbered:
        numbered[period] = max(numbered.get(period, 0), number)
    past = set()
    for arming, _, settings in snapshots.armings:
        period = timeline.sample_at(arming)
        if numbered.get(period, 0) > settings.prescale:
            past.add(arming - int(timeline.edge_of(period)))

    # SNAP_ARM writes that directly follow a COMMIT of a new prescale, and their armings
    accesses = [(cycle, kind, fields) for cycle, kind, fields in run.inputs
                if kind in ("APBW", "APBR") and cycle >= run.last_release and fields[-1] == "0"]
    shadow = active = 1
    following = []
    for index, (cycle, kind, fields) in enumerate(accesses):
        if kind != "APBW":
            continue
        address, data = int(fields[0], 16), int(fields[1], 16)
        if address == SNAP_PRESCALE_ADDRESS:
            shadow = data & 0xFFFF
        elif address == COMMIT_ADDRESS and data & 1:
            changed = shadow != active
            active = shadow
            if not changed or index + 1 >= len(accesses):
                continue
            after, after_kind, after_fields = accesses[index + 1]
            if after_kind == "APBW" and int(after_fields[0], 16) == CMD_ADDRESS and int(after_fields[1], 16) & CMD_SNAP_ARM:
                following.append(after + 1)
    phases = set()
    for act in following:
        arming = min((cycle for cycle, _, _ in snapshots.armings if cycle >= act), default=None)
        if arming is None:
            failures.error(f"no arming for the SNAP_ARM acting at cycle {act}")
            continue
        phases.add(arming - int(timeline.edge_of(timeline.sample_at(arming))))
    # CONTINUOUS rearms after a record's last word, in the first cycles of a period with an open
    acts = {cycle + 1 for cycle, kind, fields in accesses if kind == "APBW" and int(fields[0], 16) == CMD_ADDRESS}
    ends = {packet.last_cycle + 1 for packet in run.decoded() if packet.kind == "waveform"}
    rearms = set()
    for arming, _, _ in snapshots.armings:
        period = timeline.sample_at(arming)
        if arming in ends and arming not in acts and period in numbered:
            rearms.add(arming - int(timeline.edge_of(period)))
    modes = {settings.mode for _, _, settings in snapshots.armings}
    prescales = [settings.prescale for _, _, settings in snapshots.armings]
    print(f"prescale random: {len(snapshots.armings)} armings, at M(D) + {sorted(past)} of a period whose open is "
          f"numbered past their prescale, {len(following)} SNAP_ARMs right after a COMMIT of a new prescale arming "
          f"at M(n) + {sorted(phases)}, CONTINUOUS rearms at M(D) + {sorted(rearms)} of a period with an open, "
          f"modes {sorted(modes)}, prescales {sorted(set(prescales))}")
    for offset in range(4):
        if offset not in past:
            failures.error(f"no arming at M(D) + {offset} of a period D whose open is numbered past its prescale")
        if offset not in phases:
            failures.error(f"no SNAP_ARM right after a COMMIT of a new prescale arms at M(n) + {offset}")
        if offset not in rearms:
            failures.error(f"no CONTINUOUS rearm at M(D) + {offset} of a period D with an open")
    for mode, name in ((SNAP_SINGLE, "SINGLE"), (SNAP_CONTINUOUS, "CONTINUOUS")):
        if mode not in modes:
            failures.error(f"no arming in {name} mode")
    if 1 not in prescales:
        failures.error("no arming with prescale 1")
    if not any(prescale >= LARGE_PRESCALE for prescale in prescales):
        failures.error(f"no arming with a prescale of {LARGE_PRESCALE} or more")
SNAP_PRESCALE_MOST = 65535


def check_rearm_settings(run, expected, failures):
    """CONTINUOUS re-armings in each cycle from M(D) to M(D) + 3 of a period D that decides
    opens, each after a record taken under SNAP_PRESCALE 1 and a COMMIT of 65535. Up to
    M(D) + 2 the opens of D take the new prescale and are dropped, in M(D) + 3 they are missed."""
    if expected is None:
        failures.error("no model prediction, so the re-armings are unknown")
        return
    never = importlib.import_module("hdq_model.channel").NEVER
    epoch = last_epoch(expected)
    timeline = epoch.timeline
    writes = [(cycle, address, data) for cycle, address, data in run.register_writes() if cycle >= run.last_release]
    opens = {}
    for result in epoch.channels:
        for qualified in result.qualified:
            opens[int(qualified) + OPEN_DECISION] = opens.get(int(qualified) + OPEN_DECISION, 0) + 1
    reached = set()
    for record in epoch.snapshots.records:
        if record.done == never:
            continue
        arming = record.done + 1
        period = timeline.sample_at(arming)
        offset = arming - int(timeline.edge_of(period))
        prescale = _shadow_prescale(writes, arming)
        counted = [what for decided, _, what in epoch.snapshots.counts if decided == period]
        print(f"rearm settings: record {record.sequence} re-arms at M(D) + {offset} of period {period} "
              f"with prescale {prescale}, {opens.get(period, 0)} opens decided in D, the model counts {counted}")
        if record.settings.prescale != 1 or prescale != SNAP_PRESCALE_MOST:
            failures.error(f"record {record.sequence} has prescale {record.settings.prescale} and re-arms "
                           f"with {prescale}, not 1 and {SNAP_PRESCALE_MOST}")
            continue
        if not opens.get(period):
            continue
        want = [] if offset <= 2 else ["missed"] * opens[period]
        if counted != want:
            failures.error(f"the model counts {counted} for the opens of period {period}, where {want} is due")
        reached.add(offset)
    for offset in range(4):
        if offset not in reached:
            failures.error(f"no re-arming at M(D) + {offset} of a period that decides an open")


def check_cut_period_arm(run, expected, failures):
    """A relock cuts an old period D to one or two cycles, and a SNAP_ARM acts, or a SNAP_FORCE
    write completes, in M(D) + 2, which lies in D + 1. M(D + 1) counts as M(D) + 4 for both, so
    the fill start and the FORCE's reference are D + 1, and the opens decided in D + 1 are
    numbered from 1 under the new arming's prescale."""
    if expected is None:
        failures.error("no model prediction, so the cut periods are unknown")
        return
    epoch = last_epoch(expected)
    timeline = epoch.timeline
    snapshots = epoch.snapshots
    commands = [(cycle, data) for cycle, address, data in run.register_writes()
                if address == CMD_ADDRESS and cycle >= run.last_release]
    references = {record.candidate.reference for record in snapshots.records
                  if record.candidate.source == SOURCE_FORCE}
    reached = set()
    for start, edge in timeline.segments[1:]:
        period = start - 1
        cut = edge - int(timeline.edge_of(period))
        if not 1 <= cut <= 2:
            continue
        due = int(timeline.edge_of(period)) + 2
        for cycle, data in commands:
            if data & CMD_SNAP_ARM and cycle + 1 == due:
                fill_starts = [fill_start for arming, fill_start, _ in snapshots.armings if arming == due]
                numbers = [number for decided, _, number, _ in snapshots.numbered if decided == start]
                print(f"cut period arm: period {period} lasts {cut} cycles, SNAP_ARM acting at M(D) + 2, "
                      f"fill start {fill_starts}, opens decided in D + 1 numbered {numbers}")
                if fill_starts != [start]:
                    failures.error(f"the SNAP_ARM of cut period {period} fills from {fill_starts}, not from {start}")
                elif not numbers:
                    failures.error(f"no open numbered in period {start}, after the SNAP_ARM of cut period {period}")
                elif numbers != list(range(1, len(numbers) + 1)):
                    failures.error(f"the opens decided in period {start} are numbered {numbers}, not from 1")
                else:
                    reached.add(("SNAP_ARM", cut))
            if data & CMD_SNAP_FORCE and cycle == due:
                print(f"cut period arm: period {period} lasts {cut} cycles, SNAP_FORCE completing at M(D) + 2, "
                      f"recorded with reference {start}: {start in references}")
                if start not in references:
                    failures.error(f"no FORCE record with reference {start}")
                else:
                    reached.add(("SNAP_FORCE", cut))
    for case in (("SNAP_ARM", 1), ("SNAP_ARM", 2), ("SNAP_FORCE", 1)):
        if case not in reached:
            failures.error(f"no {case[0]} at M(D) + 2 of a period cut to {case[1]} cycles")


NUM_SLOTS = 4


SOURCE_OPEN = 0
# samples by which the suspect even start would move a record's first sample
EARLY_START = 2


def check_cut_one_cycle_open(run, expected, failures):
    """Every round's trigger channel has a kept, ready open decided in D + 1 after a relock that
    cuts old period D to one cycle, and the records meet both parities of P(r) - PRE. The first
    word of each record must be specified and differ from the word two samples earlier, so that
    a record that starts two samples early cannot pass the stream check."""
    if expected is None:
        failures.error("no model prediction, so the cut periods and the records are unknown")
        return
    snapshots = importlib.import_module("hdq_model.snapshots")
    never = importlib.import_module("hdq_model.channel").NEVER
    epoch = last_epoch(expected)
    timeline = epoch.timeline
    if epoch.scale.loads:
        failures.error("the run loads TIME_SET, so the ring count is not the sample index")
        return
    rounds = int(run.params["rounds"])
    cut = set()
    for start, edge in timeline.segments[1:]:
        period = start - 1
        length = edge - int(timeline.edge_of(period))
        print(f"cut one cycle open: the relock ends old period {period} after {length} cycles")
        if length == 1:
            cut.add(period)
    if len(cut) != rounds:
        failures.error(f"{len(cut)} periods cut to one cycle in {rounds} rounds")
    channels = [int(run.params[f"channel_{index}"]) for index in range(rounds)]
    reached = {}
    for record in epoch.snapshots.records:
        candidate = record.candidate
        if candidate.source != SOURCE_OPEN or candidate.decision - 1 not in cut:
            continue
        settings = record.settings
        parity = "even" if (candidate.reference - settings.pre) % 2 == 0 else "odd"
        channel = candidate.channel
        packet = record.packets[0] if record.packets else None
        print(f"cut one cycle open: channel {channel} (lane {channel // NUM_SLOTS}, slot {channel % NUM_SLOTS}) "
              f"opens at {candidate.reference}, decided in {candidate.decision} = D + 1, PRE {settings.pre}, "
              f"P(r) - PRE {parity}, PRE used {record.pre_used}, first sample {record.first}")
        if record.dropped != never or packet is None or packet.channel != channel:
            failures.error(f"the record of the open of channel {channel} decided in {candidate.decision} "
                           f"is dropped or not of its own channel")
            continue
        word = pk.WAVE_HEAD_WORDS
        early = snapshots.sample_words(epoch.channels[channel], settings.tap, record.first - EARLY_START,
                                       record.first - EARLY_START + 1, None)
        if word in packet.open_words or packet.words[word] == early[0] | early[1] << 16:
            failures.error(f"the first word of the record of channel {channel} decided in {candidate.decision} "
                           f"would not show a start {EARLY_START} samples early")
            continue
        reached.setdefault(channel, set()).add(parity)
    for channel in channels:
        if channel not in reached:
            failures.error(f"no kept, ready open of channel {channel} decided in D + 1 of a one-cycle D")
    parities = set().union(*reached.values()) if reached else set()
    for parity in ("even", "odd"):
        if parity not in parities:
            failures.error(f"no kept, ready open decided in D + 1 of a one-cycle D with P(r) - PRE {parity}")


def check_live_boundary(run, expected, failures):
    """On every slot, some channel is dead at a boundary's last sample and live
    at its first, and another the reverse, by the model's live flags.

    The live words themselves are compared bit for bit with the stream. Here
    the run must reach the cases that split LIVE one sample early or late.
    """
    if expected is None:
        failures.error("no model prediction, so the live flags at the boundaries are unknown")
        return
    epoch = last_epoch(expected)
    spectra = getattr(epoch, "spectra", None) or expected.spectra
    closed = [integration for integration in spectra.integrations if integration.closed]
    if len(closed) < 3:
        failures.error(f"{len(closed)} integrations closed, the run needs three")
        return
    boundaries = sorted({integration.open_sample for integration in closed}
                        | {integration.close_sample for integration in closed})
    reached = {}
    for channel in range(NUM_CHANNELS):
        live = epoch.channels[channel].live
        for boundary in boundaries:
            if 0 < boundary < len(live):
                case = (bool(live[boundary - 1]), bool(live[boundary]))
                reached.setdefault((channel % NUM_SLOTS, case), []).append((channel, boundary))
    for slot in range(NUM_SLOTS):
        for case, name in (((False, True), "dead before and live from"),
                           ((True, False), "live before and dead from")):
            found = reached.get((slot, case), [])
            if not found:
                failures.error(f"no channel of slot {slot} is {name} a boundary")
            else:
                print(f"live boundary: slot {slot} {name} a boundary on {len(found)} "
                      f"(channel, boundary): {found}")

    # a live word taken one sample early or late must differ somewhere on every slot
    for shift, name in ((-1, "early"), (1, "late")):
        for slot in range(NUM_SLOTS):
            exposed = 0
            for channel in range(slot, NUM_CHANNELS, NUM_SLOTS):
                live = epoch.channels[channel].live
                for integration in closed:
                    low, high = integration.open_sample, integration.close_sample
                    if high + 1 < len(live) and low >= 1 and \
                            live[low:high].sum() != live[low + shift:high + shift].sum():
                        exposed += 1
            if exposed == 0:
                failures.error(f"no live word of slot {slot} changes when LIVE is split one sample {name}")
            else:
                print(f"live boundary: a split one sample {name} changes {exposed} live words of slot {slot}")


# Corner cases of the specification that each spectra corner test must reach, as the
# reference model names them
SPECTRA_CASES = {
    "enable_toggle": (
        "ENABLE off and on again in a wait",
        "a wait opened within 2,052 cycles of its last enable",
        "ENABLE off at a boundary inside the clear of its wait",
        "a wait ended by ENABLE off at a boundary",
        "ENABLE off and on again inside an integration",
        "an enable during the last readout",
    ),
    "ecc_corners": (
        "a flip in a clear pass before its word",
        "a flip in a clear pass after its word",
        "a flip found by an increment after the swap",
        "a flip between an increment's read and write",
        "a flip found by the readout after a late increment",
        "two flips found by one increment read",
        "two flips found by one readout read",
        "two flips that cancel",
        "three flipped bits",
    ),
}


def check_spectra_cases(expected, failures, target):
    """The run reaches every corner case of its kind, by the model's account."""
    if expected is None:
        failures.error("no model prediction, so the spectra cases the run reached are unknown")
        return
    reached = last_epoch(expected).spectra.cases
    for case in SPECTRA_CASES[target]:
        if case not in reached:
            failures.error(f"the run does not reach the case: {case}")
    print(f"spectra cases reached: {'; '.join(sorted(reached))}")


def _spectra_epoch(expected, failures):
    """The model's last epoch and its closed integrations, or None when there is no prediction."""
    if expected is None:
        failures.error("no model prediction, so the spectra cases the run reached are unknown")
        return None, []
    epoch = last_epoch(expected)
    return epoch, [integration for integration in epoch.spectra.integrations if integration.closed]


def check_spectra_time_set(expected, failures):
    """One load strictly inside an integration and one on the opening sample of the next."""
    epoch, closed = _spectra_epoch(expected, failures)
    if epoch is None:
        return
    inside = on_opening = 0
    for sample, value in epoch.scale.loads:
        for integration in closed:
            if integration.open_sample < sample < integration.close_sample:
                inside += 1
            if sample == integration.open_sample:
                on_opening += 1
                if integration.start != value:
                    failures.mismatch(-1, f"start {value:012x} of the integration opened at the load", f"{integration.start:012x}")
    print(f"time set: {len(epoch.scale.loads)} loads, {inside} inside an integration, {on_opening} on an opening sample")
    if not inside:
        failures.error("no TIME_SET load lands inside an integration")
    if not on_opening:
        failures.error("no TIME_SET load lands on the opening sample of an integration")


def check_spectra_realign(expected, failures):
    """A relock inside an integration onto a later grid (last old period of one
    cycle) and one onto an earlier grid (three cycles)."""
    epoch, closed = _spectra_epoch(expected, failures)
    if epoch is None:
        return
    timeline = epoch.timeline
    durations = set()
    for start, edge in timeline.segments[1:]:
        last_old = edge - int(timeline.edge_of(start - 1))
        inside = any(integration.open_sample < start < integration.close_sample for integration in closed)
        print(f"realign: new grid from sample {start} at edge {edge}, last old period {last_old} cycles, "
              f"{'inside' if inside else 'outside'} an integration")
        if inside:
            durations.add(last_old)
    for cycles in (1, 3):
        if cycles not in durations:
            failures.error(f"no relock inside an integration with a last old period of {cycles} cycles")


def check_spectra_acq_disable(run, expected, failures):
    """ACQ_EN cleared inside an integration, and an event open at the clear
    counted in the next integration."""
    epoch, closed = _spectra_epoch(expected, failures)
    if epoch is None:
        return
    clears = [cycle + 1 for cycle, address, data in run.register_writes()
              if address == CTRL_ADDRESS and not data & 1 and cycle >= run.last_release]
    crossing = 0
    for clear in clears:
        holder = [integration for integration in closed if integration.open_cycle < clear < integration.close_cycle]
        if not holder:
            continue
        for report in epoch.reports:
            if report.absorbed or report.discarded:
                continue
            opened = int(epoch.timeline.edge_of(report.event.open))
            if opened < clear and any(integration.open_cycle > clear and integration.open_cycle <= report.cycle < integration.close_cycle
                                      and integration.mask >> report.channel & 1 for integration in closed):
                crossing += 1
    print(f"acquisition off: {len(clears)} clears, {crossing} events open at a clear counted in a later integration")
    if not any(any(integration.open_cycle < clear < integration.close_cycle for integration in closed) for clear in clears):
        failures.error("ACQ_EN is never cleared inside an integration")
    if not crossing:
        failures.error("no event open at the clear is counted in the integration after it")


def check_spectra_flush(expected, failures, run):
    """A FLUSH inside an integration that removes counted events, reports that
    reach admission during it, and a FLUSH while a spectrum packet is on the stream."""
    epoch, closed = _spectra_epoch(expected, failures)
    if epoch is None:
        return
    counted = [(integration, report) for integration in closed for report in epoch.reports
               if not report.absorbed and not report.discarded and integration.mask >> report.channel & 1
               and integration.open_cycle <= report.cycle < integration.close_cycle]
    flushed = sum(1 for _, report in counted if report.flushed)
    during = sum(1 for _, report in counted if not report.admitted
                 and any(flush.act <= report.cycle < flush.end_low for flush in epoch.flushes))
    spectra = [packet for packet in run.decoded() if packet.kind == "spectrum"]
    held = sum(1 for flush in epoch.flushes if any(packet.first_cycle < flush.act <= packet.last_cycle for packet in spectra))
    print(f"flush: {len(epoch.flushes)} flushes, {flushed} counted events removed, {during} counted reports "
          f"dropped while a flush ran, {held} flushes with a spectrum packet on the stream")
    if not flushed:
        failures.error("no flush removes an event that a spectrum counts")
    if not during:
        failures.error("no report that a spectrum counts reaches admission while a flush runs")
    if not held:
        failures.error("no flush comes while a spectrum packet is on the stream")


# A register read completing at edge d has its first access cycle at d - 1,
# and TIME_NOW_LO returns the count of three cycles before that.
TIME_NOW_LAG = 4
TIME_NOW_LO = 0x030
TIME_NOW_HI = 0x02C
HALF_BITS = 24
HALF_MASK = (1 << HALF_BITS) - 1


def check_time_now(run, expected, failures):
    """Every TIME_NOW_LO read against the model's count of its cycle, and every
    TIME_NOW_HI read against the STime that the last TIME_NOW_LO read latched."""
    if expected is None:
        failures.error("no model prediction, so the TIME_NOW reads cannot be checked")
        return
    epoch = last_epoch(expected)
    latched = None
    checked = 0
    for cycle, kind, fields in run.inputs:
        if kind != "APBR" or cycle < run.last_release or fields[-1] != "0":
            continue
        address, value = int(fields[0], 16), int(fields[1], 16)
        if address == TIME_NOW_LO:
            edge = cycle - TIME_NOW_LAG
            count = epoch.scale.count(epoch.timeline.sample_at(edge)) if edge >= epoch.first_edge else 0
            latched = count >> HALF_BITS
            checked += 1
            if value != count & HALF_MASK:
                failures.mismatch(cycle, f"TIME_NOW_LO with the count of port cycle {edge}: {count & HALF_MASK:06x}",
                                  f"{value:06x}")
        elif address == TIME_NOW_HI and latched is not None:
            if value != latched:
                failures.mismatch(cycle, f"TIME_NOW_HI: {latched:06x}", f"{value:06x}")
    print(f"TIME_NOW: {checked} reads of TIME_NOW_LO checked")
    if not checked:
        failures.error("the run reads no TIME_NOW_LO")


TARGETS = {
    "flare_200k": ("loss", "live"),
    "flare_200k_short": ("loss", "live"),
    "pileup_132k": ("pileup",),
    "pileup_132k_short": ("pileup",),
    "fairness_quarter": ("fairness",),
    "fairness_quarter_short": ("fairness",),
    "fairness_quarter_spectra": ("fairness",),
    "fairness_quarter_snapshots": ("fairness",),
    "fairness_quarter_spectra_short": ("fairness",),
    "flare_200k_spectra": ("loss", "live"),
    "flare_200k_spectra_short": ("loss", "live"),
    "spectra_live_boundary": ("live_boundary",),
    "spectra_enable_toggle": ("enable_toggle",),
    "spectra_ecc_corners": ("ecc_corners",),
    "spectra_time_set": ("spec_time_set",),
    "spectra_realign_moved_grid": ("spec_realign",),
    "spectra_acq_disable": ("spec_acq_disable",),
    "spectra_flush": ("spec_flush",),
    "realign_utc_phases": ("time_now",),
    "realign_same_cycle_lock": ("time_now",),
    "realign_next_cycle_lock": ("time_now",),
    "time_set_block_start": ("baseline",),
    "cfd_subsample": ("cfd_events", "cfd_timing", "cfd_walk"),
    "cfd_subsample_tuned": ("cfd_events", "cfd_timing", "cfd_walk"),
    "cfd_subsample_noisy": ("cfd_events", "cfd_timed"),
    "cfd_reference_shape": ("cfd_events", "cfd_timing", "cfd_walk"),
    "cfd_reference_shape_tuned": ("cfd_events", "cfd_timing", "cfd_walk"),
    "cfd_reference_spaced": ("cfd_events", "cfd_timing", "cfd_walk"),
    "cfd_reference_spaced_tuned": ("cfd_events", "cfd_timing", "cfd_walk"),
    "cfd_reference_poisson_tuned": ("cfd_events", "cfd_timing", "cfd_walk"),
    "commit_forced_pileup": ("forced_pileup", "live_after_stop"),
    "commit_forced_restart": ("forced_restart", "live_after_stop"),
    "commit_restart_at_settle": ("restart_settle", "live_while_stopped"),
    "commit_restart_at_reacquisition": ("reacquisition_settle", "live_while_stopped"),
    "snap_arm_twice": ("arm_twice",),
    "snap_prescale_change": ("prescale_change",),
    "snap_prescale_numbering": ("prescale_numbering",),
    "snap_prescale_random": ("prescale_random",),
    "snap_rearm_settings": ("rearm_settings",),
    "snap_cut_period_arm": ("cut_period_arm",),
    "snap_cut_one_cycle_open": ("cut_one_cycle_open",),
}


# Checks of a target, each run under the target's name
TARGET_CHECKS = {
    "loss": lambda run, expected, failures: check_no_loss(run, expected, failures),
    "live": lambda run, expected, failures: check_live(run, expected, failures),
    "pileup": lambda run, expected, failures: check_pileup(run, failures),
    "fairness": lambda run, expected, failures: check_fairness(run, failures),
    "baseline": lambda run, expected, failures: check_baseline_reads(run, expected, failures),
    "forced_pileup": lambda run, expected, failures: check_forced_pileup(run, expected, failures),
    "forced_restart": lambda run, expected, failures: check_forced_restart(run, expected, failures),
    "live_after_stop": lambda run, expected, failures: check_live_after_stop(run, expected, failures),
    "live_boundary": lambda run, expected, failures: check_live_boundary(run, expected, failures),
    "spec_time_set": lambda run, expected, failures: check_spectra_time_set(expected, failures),
    "spec_realign": lambda run, expected, failures: check_spectra_realign(expected, failures),
    "spec_acq_disable": lambda run, expected, failures: check_spectra_acq_disable(run, expected, failures),
    "spec_flush": lambda run, expected, failures: check_spectra_flush(expected, failures, run),
    "restart_settle":
        lambda run, expected, failures: check_restart_before_settle(run, expected, failures, "restart"),
    "reacquisition_settle":
        lambda run, expected, failures: check_restart_before_settle(run, expected, failures, "reacquisition"),
    "live_while_stopped": lambda run, expected, failures: check_live_while_stopped(run, expected, failures),
    "arm_twice": lambda run, expected, failures: check_arm_twice(run, expected, failures),
    "prescale_change": lambda run, expected, failures: check_prescale_change(run, expected, failures),
    "prescale_numbering": lambda run, expected, failures: check_prescale_numbering(run, expected, failures),
    "prescale_random": lambda run, expected, failures: check_prescale_random(run, expected, failures),
    "rearm_settings": lambda run, expected, failures: check_rearm_settings(run, expected, failures),
    "cut_period_arm": lambda run, expected, failures: check_cut_period_arm(run, expected, failures),
    "cut_one_cycle_open": lambda run, expected, failures: check_cut_one_cycle_open(run, expected, failures),
    "time_now": lambda run, expected, failures: check_time_now(run, expected, failures),
}
for _case in SPECTRA_CASES:
    TARGET_CHECKS[_case] = lambda run, expected, failures, case=_case: check_spectra_cases(expected, failures, case)
CFD_CHECKS = ("cfd_events", "cfd_timed", "cfd_timing", "cfd_walk")


def run_checks(args, failures):
    with failures.named("logs"):
        try:
            run = Run(args.test, args.seed, args.dir)
            run.decoded()
        except (logs.LogError, pk.DecodeError) as error:
            failures.error(str(error))
            return None

    with failures.named("model"):
        expected = run_model(run, failures)
    if expected is not None:
        with failures.named("stream"):
            compare_stream(run, expected, failures)
        with failures.named("feed"):
            compare_feed(run, expected, failures)
    with failures.named("time_order"):
        check_time_order(run, failures)

    targets = TARGETS.get(args.test, ())
    for target in targets:
        if target in CFD_CHECKS:
            continue
        with failures.named(target):
            if target not in TARGET_CHECKS:
                failures.error(f"no check is written for the target {target}")
            else:
                TARGET_CHECKS[target](run, expected, failures)
    if any(target in CFD_CHECKS for target in targets):
        check_cfd(run, expected, failures, targets)
    return run


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args(argv)
    failures = Checks(args.test, args.seed)

    run = run_checks(args, failures)
    if run is not None:
        events = len(run.events())
        if failures.count:
            print(f"check: {args.test} seed {args.seed}: {failures.count} mismatches "
                  f"({len(run.packets)} packets, {events} events)")
        else:
            print(f"check: {args.test} seed {args.seed}: {len(run.packets)} packets, {events} events, "
                  f"{len(run.reads)} group reads logged, no mismatch")
    # the closing line comes last, so the runner knows that every check ended
    failures.report()
    return 1 if failures.count else 0


if __name__ == "__main__":
    sys.exit(main())
