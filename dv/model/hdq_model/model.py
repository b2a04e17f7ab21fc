"""Block-level reference model: lanes and channels, veto, admission, accounting, packets and the comparison."""

from __future__ import annotations

import os
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import adc, config, feed, logs, packets, pairing, snapshots, spectra
from .channel import NEVER, ChannelModel, ChannelResult, Commit, UnsupportedCase

NUM_CHANNELS = 16
NUM_LANES = 4
NUM_SLOTS = 4
CYCLES_PER_SAMPLE = 4
BUFFER_ENTRIES = 4096
REBUILD_CYCLES = 4096
HALF_TIME_BITS = 24
HALF_MASK = (1 << HALF_TIME_BITS) - 1
EVENT_TIME_MASK = (1 << 28) - 1
MASK32 = (1 << 32) - 1
SAMPLES_PER_MS = 112_500
TIME_FIFO_DEPTH = 32
TIME_FIFO_DOUBT = 8
BURST_COUNT_MAX = 0xFFFF

# Port timing of the specification, in cycles
LOCK_START_DELAY = 2  # first edge that can record a marker, after the RESET_RELEASE edge
ADMISSION_DELAY = 33  # decision of a report at M(R) + slot + 33
VETO_MASK_CYCLE = 22  # CPD_MASK and ENABLE of a CPD open at M(q) + 22, q the later qualification
VETO_ACTION_CYCLE = 31  # exemption and VETO.ACTION at M(R) + slot + 31
EARLY_VERDICT_REACH = 0  # CPD opens qualifying this many samples past an early forced report still count
COMMIT_STATUS_DELAY = 18  # trigger status of sample n at M(n) + slot + 18
COMMIT_FIRST_STATUS = 1  # first status cycle that may take a set, after the COMMIT completes
# No set is taken at the status of the COMMIT's own cycle, an earlier pending one included
# A channel still pending after its status of cycle C + COMMIT_IDLE_LIMIT, C
# the COMMIT's completion, is forced at its first sample whose status comes
# at C + COMMIT_FORCE_STATUS or later.
COMMIT_IDLE_LIMIT = 524_288
COMMIT_FORCE_STATUS = 524_292
# The active set that the veto reads (ENABLE) is the taken one from the cycle
# after the taking status, M(n) + s + 19. A forced apply at a counts as a take
# at a - 1.
COMMIT_ACTIVE_DELAY = COMMIT_STATUS_DELAY + 1
SYSTEM_SETTING_DELAY = 1
ADMISSION_SETTING_DELAY = 2
TIME_SET_DELAY = 2  # the load lands on the first period starting this many edges after the CMD write
COUNTER_DELAY = 3  # a read in cycle t sees the increments of cycle t - 3 and earlier
SNAPSHOT_PORT_LAG = 2  # engineering snapshot time: the port cycle two before the grant
FREE_LIST_SLACK = 3 + 4 * 16  # dequeued ahead, and at most a full staging FIFO per lane
GROUP_LATCH_BEFORE_DONE = 3  # counter reads take three wait states

# Samples appended after the stimulus file, which the replay repeats
PAD_SAMPLES = 4096
# Cycles allowed per queued word when deciding whether the stream had time to drain
DRAIN_MARGIN = 256
# An engineering grant lies between the end of the previous packet and its
# first handshake; the counters are checked against that window.
LIVE_SLACK_SAMPLES = 16
# Cycles of doubt around the flush end that the STATUS reads show, since a
# read and an admission decision need not see the same cycle
FLUSH_STATUS_SLACK = 4
# Cycles either side of a millisecond boundary in which a new ENG_PERIOD
# could land on either side of it
SETTING_DOUBT = 4


@dataclass
class Report:
    channel: int
    event: object
    cycle: int
    vetoed: bool = False
    discarded: bool = False
    admitted: bool = False
    draw: int = -1
    packet: packets.Event | None = None
    flushed: bool = False
    # absorbed by its pair's kept report: never reaches admission, counts in MERGED
    absorbed: bool = False


@dataclass
class Expected:
    """What the model predicts for one run, and what it could not decide."""

    instance_id: int
    first_edge: int
    samples: int
    reports: list
    admitted: dict
    time_packets: list
    channels: list
    notes: list = field(default_factory=list)
    time_offset: list = field(default_factory=list)
    decisions: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    run_end: int = 0
    word_cycles: float = 1.0
    eng_ticks: list = field(default_factory=list)
    time_queue: list = field(default_factory=list)
    pending: list = field(default_factory=list)
    start: int = 0
    stop: int = NEVER
    flushes: list = field(default_factory=list)
    flush_losses: list = field(default_factory=list)
    epochs: list = field(default_factory=list)
    align_errors: list = field(default_factory=list)
    # (stage cycle, channel) of every absorbed and every vetoed report
    merged: list = field(default_factory=list)
    vetoed: list = field(default_factory=list)
    apb_reads: list = field(default_factory=list)
    # every APB access of the epoch, in order
    apb_accesses: list = field(default_factory=list)
    # (cycle, number, level, range, instances) of every burst trigger at the port
    bursts: list = field(default_factory=list)
    # feed entries at the port and the port cycles [start, end) with live 1
    feed: list = field(default_factory=list)
    live_on: list = field(default_factory=list)
    apb_errors: list = field(default_factory=list)
    spectra: spectra.Spectra = field(default_factory=spectra.Spectra)
    snapshots: snapshots.Snapshots = field(default_factory=snapshots.Snapshots)


@dataclass(frozen=True)
class Mismatch:
    test: str
    seed: int
    cycle: int
    kind: str
    expected: object
    seen: object

    def __str__(self) -> str:
        return f"{self.test} seed {self.seed} cycle {self.cycle}: {self.kind}: expected {self.expected}, seen {self.seen}"


def lfsr_seed(seed: int, channel: int) -> int:
    value = (seed ^ (0x1111 * channel)) & 0xFFFF
    return value or 1


def lfsr_step(value: int) -> int:
    return (value >> 1) ^ (0xB400 if value & 1 else 0)


def _first_marker(skew, lane: int, start: int) -> int:
    """First capture edge at or after `start` at which the lane shows its frame marker."""
    edge = start
    while (edge - skew.at(edge)[lane]) % CYCLES_PER_SAMPLE:
        edge += 1
    return edge


def _lock(skew, start: int, stop: int = NEVER) -> tuple[int, list[int]]:
    """Edge at which a lock that starts at `start` completes, and the skew each lane locked on.

    Each lane takes the phase of its first marker, so a skew change before
    that marker counts and one after it leaves the lane off its phase.
    """
    while start < stop:
        firsts = [_first_marker(skew, lane, start) for lane in range(NUM_LANES)]
        locked = [skew.at(edge)[lane] for lane, edge in enumerate(firsts)]
        if max(locked) - min(locked) <= 1:
            return max(firsts), locked
        if len({value % CYCLES_PER_SAMPLE for value in locked}) <= 2:
            raise UnsupportedCase(f"lanes lock on skews {locked}, whose phases wrap round the period")
        # an alignment error, and lock starts again with the next markers
        raise UnsupportedCase(f"lanes lock on skews {locked}, which span more than one cycle")
    return NEVER, []


def _grid_edge_after(edge: int, grid: int) -> int:
    """First edge after `edge` at which the latest lane, at skew `grid`, shows a marker."""
    return edge + 1 + (grid - edge - 1) % CYCLES_PER_SAMPLE


def _relocks(inputs, skew, first_edge: int, first_skew: list, locked_at: int, stop: int):
    """The timeline, the locks as (first sample, skews), their spans and the REALIGNs.

    A REALIGN acts in the cycle after its write, and a marker in that cycle
    counts toward the lock. The relock completes at edge L, and the first
    sample of the new grid starts at the latest lane's first marker after L.
    The sample counter keeps counting on the old period boundaries up to that
    edge, so the period before it is one to four cycles long.
    """
    moves = []
    timeline = Timeline(first_edge)
    locks = [(0, list(first_skew))]
    lock_spans = []
    lock_from = locked_at + 1
    realigns = []
    for access in inputs.apb:
        if not access.write or access.error or access.address != config.REG_CMD or not access.data & config.CMD_REALIGN:
            continue
        act = access.cycle + 1
        if act >= stop:
            continue
        locked_at, new_skew = _lock(skew, act, stop)
        if locked_at >= stop:
            lock_spans.append((lock_from, act, locks[-1][1]))
            lock_from = NEVER
            break
        edge = _grid_edge_after(locked_at, max(new_skew))
        restart = timeline.sample_at(edge - 1) + 1
        if edge != timeline.edge_of(restart):
            moves.append((restart, edge))
            timeline = Timeline(first_edge, moves)
        lock_spans.append((lock_from, act, locks[-1][1]))
        lock_from = locked_at + 1
        locks.append((restart, new_skew))
        realigns.append((act, restart))
    if lock_from != NEVER:
        lock_spans.append((lock_from, NEVER, locks[-1][1]))
    return timeline, locks, lock_spans, realigns


class Timeline:
    """Maps port edges to sample indices once the lanes are locked.

    A relock that moves the grid starts a new segment: (first sample, its
    edge). The sample before it ends where the new grid starts.
    """

    def __init__(self, first_edge: int, moves=()):
        self.first_edge = first_edge
        self.segments = [(0, first_edge)] + sorted(moves)

    def moved(self) -> bool:
        return len(self.segments) > 1

    def sample_at(self, edge):
        """Sample period that contains this edge."""
        scalar = np.isscalar(edge)
        edge = np.asarray(edge, dtype=np.int64)
        value = (edge - self.first_edge) // CYCLES_PER_SAMPLE
        for start, at in self.segments[1:]:
            value = np.where(edge >= at, start + (edge - at) // CYCLES_PER_SAMPLE, np.minimum(value, start - 1))
        return int(value) if scalar else value

    def sample_after(self, edge: int) -> int:
        """First sample period that starts after this edge."""
        return self.first_starting_at(edge + 1)

    def first_starting_at(self, edge: int) -> int:
        """First sample period that starts at or after this edge."""
        sample = self.sample_at(edge)
        if self.edge_of(sample) < edge:
            sample += 1
        return max(0, sample)

    def counted_edge_of(self, sample: int) -> int:
        """M(p) as the rules of Arming and the reference of a FORCE count it.

        The period after one that a relock cut to one to three cycles counts
        as starting four cycles after the cut period.
        """
        edge = self.edge_of(sample)
        if any(start == sample for start, _ in self.segments[1:]):
            edge = max(edge, self.edge_of(sample - 1) + CYCLES_PER_SAMPLE)
        return edge

    def first_counted_at(self, edge: int) -> int:
        """First sample period whose counted start is at or after this edge."""
        sample = self.first_starting_at(edge)
        if sample > 0 and self.counted_edge_of(sample - 1) >= edge:
            sample -= 1
        return sample

    def edge_of(self, sample, slot: int = 0):
        if not self.moved():
            return self.first_edge + CYCLES_PER_SAMPLE * sample + slot
        scalar = np.isscalar(sample)
        sample = np.asarray(sample, dtype=np.int64)
        edge = self.first_edge + CYCLES_PER_SAMPLE * sample
        for start, at in self.segments[1:]:
            edge = np.where(sample >= start, at + CYCLES_PER_SAMPLE * (sample - start), edge)
        edge = edge + slot
        return int(edge) if scalar else edge

    def phase_at(self, edge: int) -> int:
        """Port cycles since the start of the sample period of this edge."""
        return edge - self.edge_of(self.sample_at(edge))


class TimeScale:
    """Counter value of each sample index, with the loads of TIME_SET."""

    def __init__(self):
        self.loads = []  # (sample, value)

    def count(self, sample: int) -> int:
        value = sample
        for at, loaded in self.loads:
            if sample >= at:
                value = loaded + sample - at
        return value & ((1 << 48) - 1)


def _run_channel(job) -> ChannelResult:
    arguments, taps = job
    result = ChannelModel(*arguments).run()
    # keep what the checks use, so that the workers return little
    if not taps:
        result.y = result.trap = result.x = result.sat = result.fast = None
    result.baseline = ((result.baseline + 8) >> 4).astype(np.int16)
    return result


@dataclass
class Flush:
    """A FLUSH: the cycle it acts, and the bounds on the end of the flush and rebuild."""

    act: int
    end_low: int
    end_high: int
    # channel of the event packet in progress on the stream as the flush
    # acts, -1 for none, None when the testbench did not log the stream
    held: int | None = None
    # A double error in a data word loses only its own event: the cycle the
    # word was written, which names the event. None for a flush.
    written: int | None = None


@dataclass
class ApbEffects:
    channel_commits: dict
    system_changes: list
    acq: np.ndarray
    commands: list
    commit_cycles: list
    pattern: list  # (lane, first edge, end edge) while test-pattern mode is on
    errors: list = field(default_factory=list)  # (cycle, address, expected refusal, PSLVERR seen)
    # (first active cycle, whole setting set) of every COMMIT
    commit_sets: list = field(default_factory=list)


def _apb_timeline(inputs: logs.RunInputs, timeline: Timeline, samples: int) -> ApbEffects:
    """Replay the APB writes: per-channel commits, system settings by cycle, ACQ_EN by sample, commands."""
    registers = config.RegisterFile()
    initial = registers.settings()
    channel_commits = {channel: [] for channel in range(NUM_CHANNELS)}
    system_changes = [(-1, initial.system)]
    acq = np.zeros(samples, dtype=bool)
    commands = []
    commit_cycles = []
    ctrl = 0
    pattern_from = [None] * NUM_LANES
    pattern = []
    errors = []
    commit_sets = []
    for access in inputs.apb:
        if access.write and config.is_checked_setting(access.address):
            # the model decides these refusals, and a refused write changes nothing
            refusal = registers.refusal(access.address, access.data, access.strobe)
            if (refusal is not None) != access.error:
                errors.append((access.cycle, access.address, refusal or "no PSLVERR", access.error))
            if refusal is None:
                registers.write(access.address, access.data, access.strobe)
            continue
        if access.write and access.address == config.REG_COMMIT and access.data & access.strobe & 1:
            # a COMMIT that breaks a snapshot rule is refused whole
            refusal = registers.commit_refusal()
            if (refusal is not None) != access.error:
                errors.append((access.cycle, access.address, refusal or "no PSLVERR", access.error))
            if refusal is not None:
                continue
        if not access.write or access.error:
            continue
        if access.address == config.REG_COMMIT:
            if access.data & access.strobe & 1:
                settings = registers.settings()
                commit_cycles.append(access.cycle)
                for channel in range(NUM_CHANNELS):
                    status = access.cycle - COMMIT_STATUS_DELAY - channel % NUM_SLOTS
                    if channel_commits[channel]:
                        # a set still pending is taken idle up to the status before the COMMIT's cycle
                        earlier = channel_commits[channel][-1]
                        earlier.last_idle = min(earlier.last_idle, timeline.first_starting_at(status) - 1)
                    first = timeline.first_starting_at(status + COMMIT_FIRST_STATUS)
                    forced = timeline.first_starting_at(status + COMMIT_FORCE_STATUS)
                    last_idle = timeline.first_starting_at(status + COMMIT_IDLE_LIMIT + 1) - 1
                    channel_commits[channel].append(Commit(first, settings.channels[channel], forced + 1, last_idle))
                system_changes.append((access.cycle + SYSTEM_SETTING_DELAY, settings.system))
                commit_sets.append((access.cycle + SYSTEM_SETTING_DELAY, settings))
        elif access.address == config.REG_CTRL:
            ctrl = config.merge_bytes(ctrl, access.data, access.strobe)
            start = min(timeline.sample_after(access.cycle + 1), samples)
            acq[start:] = bool(ctrl & 1)
            for lane in range(NUM_LANES):
                on = bool(ctrl >> (4 + lane) & 1)
                if on and pattern_from[lane] is None:
                    pattern_from[lane] = access.cycle + 1
                elif not on and pattern_from[lane] is not None:
                    pattern.append((lane, pattern_from[lane], access.cycle + 1))
                    pattern_from[lane] = None
        elif access.address == config.REG_CMD:
            commands.append((access.cycle, access.data, dict(registers.words)))
        elif access.address >= 0x080 or access.address in (config.REG_TIME_LOAD_HI, config.REG_TIME_LOAD_LO):
            registers.write(access.address, access.data, access.strobe)
    for lane, start in enumerate(pattern_from):
        if start is not None:
            pattern.append((lane, start, NEVER))
    return ApbEffects(channel_commits, system_changes, acq, commands, commit_cycles, pattern, errors, commit_sets)


def _system_at(changes, cycle, admission: bool = False):
    current = changes[0][1]
    delay = ADMISSION_SETTING_DELAY - SYSTEM_SETTING_DELAY if admission else 0
    for start, settings in changes:
        if start + delay <= cycle:
            current = settings
    return current


def _sink_word_cycles(inputs: logs.RunInputs, budget: int) -> float:
    """Cycles per word that the sink and the budget allow at worst, for the drain bound.

    A sink that stalls for good ends the drain, but one that stalls for a
    while and runs again by the end only delays it, and the drain is counted
    to the end of the run.
    """
    worst = 1.0
    for index, (_, fields) in enumerate(inputs.sink):
        mode = fields[0]
        if mode in ("never", "packets"):
            if index == len(inputs.sink) - 1:
                return float("inf")
            continue
        if mode == "random":
            worst = max(worst, 100.0 / max(1, 100 - int(fields[1])))
        elif mode == "stalls":
            stall, run = int(fields[1]), int(fields[2])
            worst = max(worst, (stall + run) / max(1, run))
    if budget < 4500:
        worst *= 4500.0 / max(1, budget)
    return worst


def _epochs(inputs: logs.RunInputs) -> list[tuple[int, int]]:
    """(release, next assertion) for every reset release; the last runs to the end."""
    epochs = []
    release = None
    for kind, cycle in inputs.resets:
        if kind == "release":
            if release is not None:
                raise UnsupportedCase(f"reset released at cycle {cycle} without an assertion since the release at {release}")
            release = cycle
        elif release is not None:
            epochs.append((release, cycle))
            release = None
    if release is not None:
        epochs.append((release, NEVER))
    if not epochs:
        raise UnsupportedCase("the reset is never released")
    return epochs


def _epoch_inputs(inputs: logs.RunInputs, release: int, stop: int) -> logs.RunInputs:
    """The inputs that reach the logic between one reset release and the next assertion."""

    def inside(cycle):
        return release <= cycle < stop

    skew = list(inputs.skew)
    for cycle, lane, cycles in inputs.skew_changes:
        if cycle < release:
            skew[lane] = cycles
    part = logs.RunInputs(instance_id=inputs.instance_id, skew=skew)
    part.resets = [("release", release)]
    part.skew_changes = [change for change in inputs.skew_changes if inside(change[0])]
    part.apb = [access for access in inputs.apb if inside(access.cycle)]
    # the PPS synchronizer is in reset until the logic leaves it
    part.pps = [cycle for cycle in inputs.pps if release + LOCK_START_DELAY <= cycle < stop]
    part.utc = [(cycle, word) for cycle, word in inputs.utc if release + LOCK_START_DELAY <= cycle < stop]
    part.gaps = list(inputs.gaps)
    part.stream = [entry for entry in inputs.stream if inside(entry[0])]
    part.ecc = [entry for entry in inputs.ecc if inside(entry[0])]
    part.ecc_reads = [entry for entry in inputs.ecc_reads if inside(entry[0])]
    part.spec_ecc = [entry for entry in inputs.spec_ecc if inside(entry[0])]
    part.spec_ecc_reads = [entry for entry in inputs.spec_ecc_reads if inside(entry[0])]
    part.snap_ecc = [entry for entry in inputs.snap_ecc if inside(entry[0])]
    # the trigger port is ignored until the logic leaves reset, like PPS and UTC
    part.bursts = [entry for entry in inputs.bursts if release + LOCK_START_DELAY <= entry[0] < stop]
    earlier = [mode for mode in inputs.sink if mode[0] < release]
    part.sink = earlier[-1:] + [mode for mode in inputs.sink if inside(mode[0])]
    return part


def _flush_bounds(inputs: logs.RunInputs, act: int) -> tuple[int, int]:
    """Bounds on the end of a flush from the STATUS.FLUSH_BUSY reads after it.

    The specification gives no duration, so the reads decide: the end is after
    the last busy read and no later than the first idle one.
    """
    low, high = act + 1, NEVER
    for access in inputs.apb:
        if access.write or access.error or access.address != config.REG_STATUS or access.cycle <= act:
            continue
        seen_at = access.cycle - 1
        if access.data >> config.STATUS_FLUSH_BUSY & 1:
            low = max(low, seen_at + 1)
        elif seen_at < high:
            high = seen_at
            break
    return low - FLUSH_STATUS_SLACK, high + FLUSH_STATUS_SLACK


def _held_channel(inputs: logs.RunInputs, act: int) -> int | None:
    """Channel of the event packet in progress at edge `act`, from the STREAM lines."""
    for cycle, busy, header in inputs.stream:
        if cycle == act:
            if busy and header >> 31 & 1:
                return header >> 25 & 0xF
            return -1
    return None


class LaneSkew:
    """Skew of each lane at a capture edge, from the SKEW lines of the input log.

    A SKEW line names the first capture edge at which the lane carries its
    new skew.
    """

    def __init__(self, initial: list[int], changes: list[tuple[int, int, int]]):
        self.initial = list(initial)
        self.changes = sorted(changes)

    def at(self, edge: int) -> list[int]:
        skew = list(self.initial)
        for cycle, lane, cycles in self.changes:
            if cycle <= edge:
                skew[lane] = cycles
        return skew

    def lane_at(self, lane: int, edges: np.ndarray) -> np.ndarray:
        result = np.full(edges.shape, self.initial[lane], dtype=np.int64)
        for cycle, changed, cycles in self.changes:
            if changed == lane:
                result[edges >= cycle] = cycles
        return result

    def changed_between(self, low: int, high: int) -> bool:
        return any(low <= cycle <= high for cycle, _, _ in self.changes)


def _remap_lanes(codes, over_range, file_periods: np.ndarray, locked_skew: np.ndarray, skew: LaneSkew):
    """Codes as the lanes deliver them on the locked phases.

    A lane whose skew changed after its lock keeps sampling on the locked
    phase until REALIGN, so its channels take the words of neighbouring slots
    (and, at slot 0, of the previous period). `file_periods` holds the file
    period of each sample, which a relock onto a new grid can move by one,
    and `locked_skew` the locked skew of every lane for each sample. Returns
    the epoch's codes and over-range bits, channel by channel.
    """
    periods = file_periods
    available = len(periods)
    last = codes.shape[1] - 1
    out_codes = codes[:, periods].copy()
    out_over = over_range[:, periods].copy()
    for lane in range(NUM_LANES):
        locked = locked_skew[lane, :available]
        for slot in range(NUM_SLOTS):
            edges = CYCLES_PER_SAMPLE * periods + slot + locked
            actual = skew.lane_at(lane, edges)
            moved = np.flatnonzero(actual != locked)
            if not len(moved):
                continue
            source = edges[moved] - actual[moved]
            source_period = np.clip(source // CYCLES_PER_SAMPLE, 0, last)
            source_channel = NUM_SLOTS * lane + source % CYCLES_PER_SAMPLE
            channel = NUM_SLOTS * lane + slot
            out_codes[channel, moved] = codes[source_channel, source_period]
            out_over[channel, moved] = over_range[source_channel, source_period]
    return out_codes, out_over


def _align_errors(skew: LaneSkew, spans, end: int):
    """(lane, first wrong marker edge, clearing edge) for every lane off its locked phase.

    `spans` lists (from edge, to edge, locked skews) of each lock.
    """
    errors = []
    for start, stop, locks in spans:
        for lane in range(NUM_LANES):
            # a lane can be off its phase from the lock on, when its skew changed after its first marker
            edges = [start] + [cycle for cycle, changed, _ in skew.changes if changed == lane and start <= cycle < min(stop, end)]
            for cycle in edges:
                actual = skew.at(cycle)[lane]
                if actual == locks[lane]:
                    continue
                # the first marker at the new phase
                marker = cycle + (actual - cycle) % CYCLES_PER_SAMPLE
                if marker < stop:
                    errors.append((lane, marker, stop))
                break
    return errors


def run_model(run_dir: str | Path, departure_log: str | Path | None = None, workers: int | None = None) -> Expected:
    """Predict the events, drops, counters and time packets of one testbench run.

    The run folder holds adc.bin and inputs.log as the testbench wrote them,
    and reads.log when the test made group reads. The departure log
    (packets.log) gives the cycle at which each packet left, which admission
    needs for SENT. Every reset release starts the prediction again from
    nothing; the result is that of the last one, with every one in `epochs`.
    """
    run_dir = Path(run_dir)
    inputs = logs.read_inputs(run_dir / "inputs.log")
    codes, over_range = adc.read_adc_file(run_dir / "adc.bin")
    departures = packets.read_packet_log(departure_log or run_dir / "packets.log")
    reads = logs.read_group_reads(run_dir / "reads.log") if (run_dir / "reads.log").exists() else []
    run_end = max(
        [cycle for _, cycle in inputs.resets]
        + [access.cycle for access in inputs.apb]
        + [packet.last_cycle for packet in departures]
        + [read["done"] for read in reads]
    )
    parts = []
    for release, stop in _epochs(inputs):
        part_inputs = _epoch_inputs(inputs, release, stop)
        part_departures = [packet for packet in departures if release <= packet.last_cycle < stop]
        part_reads = [read for read in reads if release <= read["done"] < stop]
        parts.append(_predict(part_inputs, codes, over_range, part_departures, part_reads, release, stop, min(run_end, stop - 1), workers))
    expected = parts[-1]
    expected.epochs = parts
    return expected


def _unlocked(instance_id: int, release: int, stop: int, run_end: int, inputs: logs.RunInputs, reads: list) -> Expected:
    """A reset too short for the lanes to lock: time packets at time 0, counters at 0 and nothing else."""
    expected = Expected(instance_id=instance_id, first_edge=NEVER, samples=0, reports=[], admitted={channel: [] for channel in range(NUM_CHANNELS)}, time_packets=[], channels=[], reads=reads)
    expected.start, expected.stop, expected.run_end = release, stop, run_end
    expected.timeline = Timeline(NEVER)
    expected.scale = TimeScale()
    expected.time_packets, expected.time_queue = _time_packets(inputs, expected.timeline, 0, expected.scale, stop)
    expected.word_cycles = _sink_word_cycles(inputs, 4500)
    expected.bursts = inputs.bursts
    expected.apb_accesses = list(inputs.apb)
    return expected


def _predict(inputs, codes, over_range, departures, reads, release: int, stop: int, run_end: int, workers) -> Expected:
    """One reset epoch: lock, channels, veto, admission and time packets."""
    notes = []
    skew = LaneSkew(inputs.skew, inputs.skew_changes)
    locked_at, first_skew = _lock(skew, release + LOCK_START_DELAY, stop)
    if locked_at >= stop:
        return _unlocked(inputs.instance_id, release, stop, run_end, inputs, reads)
    first_edge = _grid_edge_after(locked_at, max(first_skew))
    if first_edge >= stop:
        return _unlocked(inputs.instance_id, release, stop, run_end, inputs, reads)
    timeline, locks, lock_spans, realigns = _relocks(inputs, skew, first_edge, first_skew, locked_at, stop)

    first_period = (first_edge - max(first_skew)) // CYCLES_PER_SAMPLE
    if stop == NEVER:
        samples = max(codes.shape[1] - first_period, timeline.sample_at(run_end) + 1) + PAD_SAMPLES
    else:
        samples = timeline.sample_at(stop) + 2
    locked_skew = np.zeros((NUM_LANES, samples), dtype=np.int64)
    for first, lanes in locks:
        locked_skew[:, min(first, samples) :] = np.array(lanes, dtype=np.int64)[:, None]
    grid = locked_skew.max(axis=0)
    offsets = locked_skew - grid
    # file period of each sample, from the latest lane's marker
    file_periods = (timeline.edge_of(np.arange(samples)) - grid) // CYCLES_PER_SAMPLE
    available = int(np.searchsorted(file_periods, codes.shape[1]))
    if available <= 0:
        raise UnsupportedCase("the stimulus ends before the lanes lock")
    pad = samples - available

    effects = _apb_timeline(inputs, timeline, samples)
    system_changes = effects.system_changes

    # lane valid per channel sample, from the port edge of each slot
    edges = [timeline.edge_of(np.arange(samples), slot) for slot in range(NUM_SLOTS)]
    valid = np.ones((NUM_CHANNELS, samples), dtype=bool)
    spans = [(lane, start, start + length) for start, lane, length in inputs.gaps]
    spans += effects.pattern
    for lane, start, end in spans:
        for slot in range(NUM_SLOTS):
            lane_edges = edges[slot] + offsets[lane]
            valid[NUM_SLOTS * lane + slot] &= ~((lane_edges >= start) & (lane_edges < end))

    relocks = []
    for act, restart in realigns:
        for slot in range(NUM_SLOTS):
            for lane in range(NUM_LANES):
                lane_edges = edges[slot] + offsets[lane]
                channel = NUM_SLOTS * lane + slot
                valid[channel, : min(restart, samples)] &= lane_edges[: min(restart, samples)] < act
        if restart < samples:
            relocks.append(restart)

    scale = TimeScale()
    flushes = []
    for cycle, data, words in effects.commands:
        act = cycle + 1
        if data & config.CMD_TIME_SET:
            load = (words.get(config.REG_TIME_LOAD_HI, 0) & HALF_MASK) << HALF_TIME_BITS | (words.get(config.REG_TIME_LOAD_LO, 0) & HALF_MASK)
            scale.loads.append((timeline.first_starting_at(cycle + TIME_SET_DELAY), load))
        if data & config.CMD_FLUSH:
            low, high = _flush_bounds(inputs, act)
            flushes.append(Flush(act, low, high, _held_channel(inputs, act)))
    ecc_counts = _ecc_actions(inputs, departures, flushes, notes)

    initial = config.SettingSet()
    # the channels that a capture channel may record keep their taps
    tapped = set()
    for _, settings in effects.commit_sets:
        tapped |= {channel for _, channel in settings.system.snap.enabled()}
    loads = [(sample, scale.count(sample)) for sample, _ in scale.loads]
    lane_codes, lane_over = _remap_lanes(codes, over_range, file_periods[:available], locked_skew[:, :available], skew)
    jobs = [
        (
            (
                channel,
                lane_codes[channel],
                lane_over[channel],
                valid[channel],
                effects.acq,
                initial.channels[channel],
                effects.channel_commits[channel],
                pad,
                loads,
                relocks,
            ),
            channel in tapped,
        )
        for channel in range(NUM_CHANNELS)
    ]
    # The test runner gives each test its share of the cores (HDQ_MODEL_WORKERS), because a
    # pool of workers costs about a fifth more processor time than one process
    workers = workers or int(os.environ.get("HDQ_MODEL_WORKERS") or 0) or min(NUM_CHANNELS, os.cpu_count() or 1)
    if workers > 1:
        with ProcessPoolExecutor(max_workers=workers) as pool:
            results = list(pool.map(_run_channel, jobs))
    else:
        results = [_run_channel(job) for job in jobs]
    for result in results:
        result.valid = valid[result.channel]

    reports = _reports(results, timeline, system_changes, scale, samples)
    events = [event for result in results for event in result.events + [result.open_event] if event is not None]
    absorbed = pairing.apply_pairing(reports, events, timeline, lambda cycle: _system_at(system_changes, cycle))
    reports = [report for report in reports if report.cycle < stop]
    admitted, decisions, flush_losses = _admission(reports, departures, system_changes, release, notes, flushes)
    time_packets, time_queue = _time_packets(inputs, timeline, samples, scale, stop)
    expected = Expected(
        instance_id=inputs.instance_id,
        first_edge=first_edge,
        samples=samples,
        reports=reports,
        admitted=admitted,
        time_packets=time_packets,
        channels=results,
        notes=notes,
        decisions=decisions,
        reads=reads,
        run_end=run_end,
        word_cycles=_sink_word_cycles(inputs, min(system.link_budget for _, system in system_changes)),
        eng_ticks=_eng_ticks(system_changes, timeline, run_end, notes),
        time_queue=time_queue,
    )
    expected.start, expected.stop = release, stop
    expected.flushes, expected.flush_losses = flushes, flush_losses
    expected.ecc_counts = ecc_counts
    expected.scale = scale
    expected.timeline = timeline
    expected.first_period = first_period
    expected.pending = _pending_spans(results, effects.commit_cycles, timeline)
    expected.align_errors = _align_errors(skew, lock_spans, stop)
    expected.merged = sorted((pairing.stage_cycle(timeline, report.event), report.channel) for report in absorbed if report.cycle < stop)
    expected.vetoed = sorted((pairing.stage_cycle(timeline, report.event), report.channel) for report in reports if report.vetoed and not report.absorbed)
    expected.apb_reads = [access for access in inputs.apb if not access.write]
    expected.apb_accesses = list(inputs.apb)
    expected.apb_errors = effects.errors
    live_sums = [np.concatenate([[0], np.cumsum(result.live, dtype=np.int64)]) for result in results]
    expected.spectra = spectra.predict(
        reports,
        results,
        live_sums,
        timeline,
        scale,
        system_changes,
        departures,
        inputs.spec_ecc,
        inputs.spec_ecc_reads,
        run_end,
        inputs.instance_id,
        notes,
        release=release,
    )
    expected.spectra.word_cycles = _sink_word_cycles(inputs, min(system.spec_budget for _, system in system_changes))
    expected.snapshots = snapshots.predict(
        results,
        timeline,
        scale,
        system_changes,
        effects.commands,
        inputs.bursts,
        departures,
        inputs.stream,
        effects.pattern,
        [cycle + 1 for cycle, data, _ in effects.commands if data & config.CMD_REALIGN],
        inputs.snap_ecc,
        inputs.instance_id,
        samples,
        notes,
    )
    expected.snapshots.word_cycles = _sink_word_cycles(inputs, min(system.wave_budget for _, system in system_changes))
    expected.snapshots.wave_changes = [(cycle, system.wave_budget, system.wave_burst) for cycle, system in system_changes]
    expected.snapshots.sink = list(inputs.sink)
    expected.bursts = inputs.bursts
    expected.feed = feed.entries(decisions, lambda cycle: _system_at(system_changes, cycle), stop)
    changes = feed.change_cycles(results, timeline, effects.commit_sets)
    gaps = [(start, start + length) for start, _, length in inputs.gaps]
    # The lanes count as locked from M(i) + 2, i the first sample of a lock's
    # grid, through the cycle in which a REALIGN acts.
    locked = [(int(timeline.edge_of(first)) + feed.LOCK_DELAY, end if end == NEVER else end + 1) for (first, _), (_, end, _) in zip(locks, lock_spans)]
    expected.live_on = feed.live_on(release, stop, inputs.apb, locked, changes, gaps)
    return expected


def _pending_spans(results, commit_cycles, timeline):
    """Per channel, the cycles from each COMMIT to the status of the sample that took it."""
    spans = []
    for result in results:
        for sample, _, _, forced in result.applied[1:]:
            # a forced apply is recorded as a take at the sample before its own
            status = sample + 1 if forced else sample
            spans.append((result.channel, timeline.edge_of(status, result.channel % NUM_SLOTS) + COMMIT_STATUS_DELAY, forced))
    return spans


def _eng_ticks(system_changes, timeline, run_end, notes):
    """Edges of the engineering requests.

    Requests fall on millisecond boundaries, counted in sample periods from
    sample 0. At each boundary the ENG_PERIOD in force is compared with the
    milliseconds since the last request (or since sample 0), so a new period
    acts from the next boundary on.
    """
    ticks = []
    last = 0
    boundary = SAMPLES_PER_MS
    while timeline.edge_of(boundary) <= run_end:
        edge = timeline.edge_of(boundary)
        current = system_changes[0][1].eng_period_ms
        previous = current
        for start, system in system_changes:
            if start <= edge:
                current = system.eng_period_ms
            if abs(start - edge) <= SETTING_DOUBT and system.eng_period_ms != previous:
                notes.append(f"ENG_PERIOD acts at cycle {start}, {start - edge} cycles from the millisecond boundary at {edge}")
            previous = system.eng_period_ms
        if boundary - last >= current * SAMPLES_PER_MS:
            ticks.append(edge)
            last = boundary
        boundary += SAMPLES_PER_MS
    return ticks


def _filter_config_at(result: ChannelResult, sample: int):
    cfg = result.applied[0][1]
    for at, candidate, _, _ in result.applied[1:]:
        if at + 4 <= sample:
            cfg = candidate
    return cfg


def _enable_at(result: ChannelResult, timeline: Timeline, cycle: int) -> bool:
    """ENABLE of a channel's active set in a port cycle.

    A set taken at sample n is active from M(n) + s + 19, which is not the
    sample n + 4 at which ENABLE acts on the lanes. The channel model records
    a forced apply at a as a take at a - 1.
    """
    slot = result.channel % NUM_SLOTS
    enable = result.applied[0][1].enable
    for at, candidate, _, _ in result.applied[1:]:
        if timeline.edge_of(at, slot) + COMMIT_ACTIVE_DELAY > cycle:
            break
        enable = candidate.enable
    return enable


def _event_time(event, scale: TimeScale) -> int:
    """Time code of the crossing sample less one, or of the open without a crossing."""
    if event.no_cfd:
        return scale.count(event.open) & EVENT_TIME_MASK
    return (scale.count(event.crossing) - 1) & EVENT_TIME_MASK


def _reports(results: list[ChannelResult], timeline: Timeline, system_changes, scale: TimeScale, samples: int) -> list[Report]:
    reports = []
    for result in results:
        for event in result.events:
            if event.report + 1 >= samples or event.energy < 0:
                continue
            cycle = timeline.edge_of(event.report, event.channel % NUM_SLOTS) + ADMISSION_DELAY
            reports.append(Report(event.channel, event, cycle))
    reports.sort(key=lambda report: (report.cycle, report.channel // NUM_SLOTS))

    # every Schmitt open by the sample at which it qualified
    qualified = {}
    for result in results:
        samples_of = result.qualified if result.qualified is not None and len(result.qualified) else np.zeros(0, dtype=np.int64)
        qualified[result.channel] = np.sort(samples_of)
    by_channel = {result.channel: result for result in results}
    ever_cpd = 0
    for _, system in system_changes:
        ever_cpd |= system.cpd_mask

    def cpd_counts(channel, later):
        """Whether an open of `channel` counts against an event, by its mask and ENABLE in cycle M(q) + 22."""
        cycle = timeline.edge_of(later) + VETO_MASK_CYCLE
        if not _system_at(system_changes, cycle).cpd_mask >> channel & 1:
            return False
        return _enable_at(by_channel[channel], timeline, cycle)

    for report in reports:
        event = report.event
        # exemption and VETO.ACTION in cycle M(R) + s + 31
        system = _system_at(system_changes, timeline.edge_of(event.report, event.channel % NUM_SLOTS) + VETO_ACTION_CYCLE)
        if not system.cpd_mask >> report.channel & 1:
            window = event.config.veto_window
            for channel in range(NUM_CHANNELS):
                if not ever_cpd >> channel & 1:
                    continue
                opens = qualified[channel]
                low, high = np.searchsorted(opens, event.qualified - window), np.searchsorted(opens, event.qualified + window, side="right")
                counting = [int(cpd_qualified) for cpd_qualified in opens[low:high] if cpd_counts(channel, max(int(cpd_qualified), event.qualified))]
                if event.early_set is not None:
                    # an early forced report takes the verdict as it stands at its report point
                    counting = [cpd_qualified for cpd_qualified in counting if cpd_qualified <= event.report + EARLY_VERDICT_REACH]
                if counting:
                    report.vetoed = True
                    break
        report.discarded = report.vetoed and system.veto_discard
        report.packet = packets.Event(
            channel=event.channel,
            event_class=event.event_class,
            time=_event_time(event, scale),
            fraction=event.fraction,
            energy=event.energy,
            duration=event.duration,
            piled_up=event.piled_up,
            veto=report.vetoed and not system.veto_discard,
            no_cfd=event.no_cfd,
            forced=event.forced,
        )
    return reports


def _admission(reports: list[Report], departures, system_changes, release: int, notes: list, flushes=()):
    """Decide every report in order against the departures seen on the stream."""
    event_packets = sorted((packet.last_cycle, packet.first_cycle, packet.fields["event"].channel) for packet in departures if packet.kind == "event")
    flux = [0] * NUM_CHANNELS
    lost = [0] * NUM_CHANNELS
    sent = [0] * NUM_CHANNELS
    seed = system_changes[0][1].lfsr_seed
    lfsr = [lfsr_seed(seed, channel) for channel in range(NUM_CHANNELS)]
    admitted = {channel: [] for channel in range(NUM_CHANNELS)}
    decisions = []
    flush_losses = []
    pending_flushes = sorted(flushes, key=lambda flush: flush.act)
    ready_cycle = release + 1 + REBUILD_CYCLES
    departed = 0

    def depart_until(cycle):
        nonlocal departed
        while departed < len(event_packets) and event_packets[departed][0] <= cycle:
            sent[event_packets[departed][2]] += 1
            departed += 1

    def flush(at: Flush):
        if at.written is not None:
            depart_until(at.act - 1)
            _lose_failed_word(at, admitted, sent, lost, flush_losses, notes)
            return
        # a packet already presented completes; it is the next to leave
        # and leaves before anything admitted after the flush can
        depart_until(at.act - 1)
        presented = None
        if at.held is not None:
            presented = at.held if at.held >= 0 else None
        elif departed < len(event_packets) and event_packets[departed][1] < at.end_low:
            presented = event_packets[departed][2]
        for channel in range(NUM_CHANNELS):
            keep = sent[channel] + (1 if channel == presented else 0)
            removed = admitted[channel][keep:]
            if removed:
                for report in removed:
                    report.flushed = True
                del admitted[channel][keep:]
                lost[channel] += len(removed)
                flush_losses.append((at.act, channel, len(removed)))

    for report in reports:
        while pending_flushes and pending_flushes[0].act <= report.cycle:
            flush(pending_flushes.pop(0))
        if report.absorbed:
            continue
        if report.discarded:
            decisions.append((report.cycle, report))
            continue
        depart_until(report.cycle - 1)
        system = _system_at(system_changes, report.cycle, admission=True)
        if system.lfsr_seed != seed:
            seed = system.lfsr_seed
            lfsr = [lfsr_seed(seed, channel) for channel in range(NUM_CHANNELS)]
        channel = report.channel
        resident = [flux[ch] - lost[ch] - sent[ch] for ch in range(NUM_CHANNELS)]
        if resident[channel] < 0:
            notes.append(f"channel {channel} sent more events than were admitted by cycle {report.cycle}")
        free = BUFFER_ENTRIES - sum(resident)
        unmet = sum(max(0, system.min_reserve - value) for value in resident)
        flux[channel] += 1
        lfsr[channel] = lfsr_step(lfsr[channel])
        report.draw = lfsr[channel] & 0xFF
        excess = resident[channel] - system.share
        dropped = excess > 0 and report.draw < min(256, (excess << 8) >> system.ramp)
        if abs(report.cycle - ready_cycle) < 16:
            notes.append(f"admission at cycle {report.cycle} is within 16 cycles of the end of the free-list rebuild")
        flushing = False
        for at in flushes:
            if at.written is None and at.act <= report.cycle < at.end_high:
                flushing = True
                if report.cycle >= at.end_low:
                    notes.append(f"admission at cycle {report.cycle} falls where the flush of cycle {at.act} may have ended")
        ready = report.cycle >= ready_cycle and not flushing
        room = free > 0 and (resident[channel] < system.min_reserve or free > unmet)
        report.admitted = ready and room and not dropped
        if report.admitted:
            admitted[channel].append(report)
        else:
            lost[channel] += 1
        decisions.append((report.cycle, report))
    for at in pending_flushes:
        flush(at)
    return admitted, decisions, flush_losses


# Cycles after a RAM read with a double error in which the stream must stand
# still, so that the flush it starts finds the same packets sent and presented
ECC_FLUSH_QUIET = 16
# An event is named by the write of its data word: the only admitted report
# decided this many cycles or fewer before that write
ECC_WRITE_WINDOW = 256
STATUS_BUFFER_READY = 2


def _ecc_actions(inputs: logs.RunInputs, departures, flushes: list, notes: list):
    """Effects of the RAM upsets that the testbench logged, once each word has been read.

    A flipped word matters only when it is read, so every flip must have its
    ECC_READ line. A double error in a link or free-list word acts as a flush
    at the read, and one in a data word loses the event whose word it was.
    Returns (read cycle, bits) of every flip read, for ERROR_COUNTS.
    """
    counts = []
    reads = sorted(inputs.ecc_reads)
    event_ends = [(packet.first_cycle, packet.last_cycle) for packet in departures if packet.kind == "event"]
    for cycle, ram, bits, address, written in inputs.ecc:
        read = next((at for at, name, where in reads if name == ram and where == address and at >= cycle), None)
        if read is None:
            notes.append(f"the {ram} word at {address} flipped at cycle {cycle} is never read")
            continue
        counts.append((read, bits))
        if bits < 2:
            continue
        if ram == "data":
            if written is None:
                notes.append(f"the {ram} word at {address} flipped at cycle {cycle} names no event")
                continue
            flushes.append(Flush(read, read, read + FLUSH_STATUS_SLACK, None, written))
            continue
        states = [(at, busy, header) for at, busy, header in inputs.stream if read <= at <= read + ECC_FLUSH_QUIET]
        held = _held_channel(inputs, read)
        if held is None or len({(busy, header) for _, busy, header in states}) != 1:
            notes.append(f"the stream changed while the {ram} error read at cycle {read} flushed the buffer")
        if any(read <= at <= read + ECC_FLUSH_QUIET for first, last in event_ends for at in (first, last)):
            notes.append(f"an event packet moved while the {ram} error read at cycle {read} flushed the buffer")
        low, high = _rebuild_bounds(inputs, read)
        flushes.append(Flush(read, low, high, held))
    flushes.sort(key=lambda flush: flush.act)
    return counts


def _rebuild_bounds(inputs: logs.RunInputs, act: int) -> tuple[int, int]:
    """Bounds on the end of the flush and rebuild after a RAM error, from the STATUS reads after it.

    The buffer is back when a read shows BUFFER_READY set and FLUSH_BUSY clear.
    """
    low, high = act + 1, NEVER
    for access in inputs.apb:
        if access.write or access.error or access.address != config.REG_STATUS or access.cycle <= act:
            continue
        seen_at = access.cycle - 1
        ready = access.data >> STATUS_BUFFER_READY & 1 and not access.data >> config.STATUS_FLUSH_BUSY & 1
        if not ready:
            low = max(low, seen_at + 1)
        elif seen_at < high:
            high = seen_at
            break
    return low - FLUSH_STATUS_SLACK, high + FLUSH_STATUS_SLACK


def _lose_failed_word(at: Flush, admitted: dict, sent: list, lost: list, flush_losses: list, notes: list):
    """Drop into LOST the resident event whose data word, written at `at.written`, failed at `at.act`."""
    candidates = [report for queue in admitted.values() for report in queue if at.written - ECC_WRITE_WINDOW <= report.cycle <= at.written]
    if len(candidates) != 1:
        notes.append(f"{len(candidates)} admitted reports could own the data word written at cycle {at.written}")
        return
    report = candidates[0]
    queue = admitted[report.channel]
    if queue.index(report) < sent[report.channel]:
        notes.append(f"the event whose data word failed at cycle {at.act} had left before")
        return
    queue.remove(report)
    report.flushed = True
    lost[report.channel] += 1
    flush_losses.append((at.act, report.channel, 1))


def _port_time(timeline: Timeline, scale: TimeScale, edge: int):
    """Counter value and fraction of a port cycle: time 0 and no fraction before the first lock.

    The last old period before a relock's new grid lasts one to four cycles,
    so its cycles take phases from 0 on like any other.
    """
    if edge < timeline.first_edge:
        return 0, None
    return scale.count(timeline.sample_at(edge)), 4 * timeline.phase_at(edge)


def _time_packets(inputs: logs.RunInputs, timeline: Timeline, samples: int, scale: TimeScale, stop: int = NEVER):
    """Time packets in queue order, and the cycle each was queued before the reset at `stop`."""
    queued = []
    previous = None
    for edge in inputs.pps:
        count, fraction = _port_time(timeline, scale, edge)
        period = 0 if previous is None else edge - previous
        previous = edge
        queued.append((edge, 1, ("pps", count >> HALF_TIME_BITS, count & HALF_MASK, fraction, period)))
    for edge, word in inputs.utc:
        count, fraction = _port_time(timeline, scale, edge)
        queued.append((edge, 2, ("utc", count >> HALF_TIME_BITS, count & HALF_MASK, fraction, word)))
    # a burst packet for each trigger that finds BURST_EN set, after the others of its cycle
    for edge, number, level, range_index, instances in inputs.bursts:
        if not _ctrl_at(inputs.apb, edge) >> CTRL_BURST_EN & 1:
            continue
        count, fraction = _port_time(timeline, scale, edge)
        queued.append((edge, 3, ("burst", count >> HALF_TIME_BITS, count & HALF_MASK, fraction, number, level, range_index, instances)))
    # carries at every PTime wrap of the counter, and one per load
    boundaries = [0] + [at for at, _ in scale.loads] + [samples]
    for index, (at, until) in enumerate(zip(boundaries[:-1], boundaries[1:])):
        if index:
            loaded = scale.count(at)
            queued.append((timeline.edge_of(at), 0, ("carry", loaded >> HALF_TIME_BITS, True)))
        start = scale.count(at)
        wrap = ((start >> HALF_TIME_BITS) + 1) << HALF_TIME_BITS
        while at + (wrap - start) < until:
            sample = at + (wrap - start)
            queued.append((timeline.edge_of(sample), 0, ("carry", (wrap >> HALF_TIME_BITS) & HALF_MASK, False)))
            wrap += 1 << HALF_TIME_BITS
    queued = sorted((item for item in queued if item[0] < stop), key=lambda item: (item[0], item[1]))
    return [item[2] for item in queued], [item[0] for item in queued]


CTRL_BURST_EN = 8


def _ctrl_at(apb, cycle: int) -> int:
    """CTRL as it stands in a cycle: a write that completes in w acts from w + 1."""
    value = 0
    for access in apb:
        if access.cycle >= cycle:
            break
        if access.write and not access.error and access.address == config.REG_CTRL:
            value = config.merge_bytes(value, access.data, access.strobe)
    return value


def _time_fields(packet: packets.Packet):
    if packet.kind == "burst":
        fields = packet.fields
        return ("burst", fields["stime"], fields["ptime"], fields["fraction"], fields["number"], fields["level"], fields["range_index"], fields["instances"], packet.words[2])
    if packet.kind == "pps":
        return ("pps", packet.fields["stime"], packet.fields["ptime"], packet.fields["fraction"], packet.fields["period"])
    if packet.kind == "utc":
        return ("utc", packet.fields["stime"], packet.fields["ptime"], packet.fields["fraction"], packet.fields["utc_word"])
    return ("carry", packet.fields["stime"], packet.fields["load"])


def _same_time_packet(want, seen) -> bool:
    if want[0] != seen[0]:
        return False
    if want[0] == "burst":
        # the whole word 2, so that bits no field names must be 0
        if seen[8] != (want[4] | want[5] << 8 | want[6] << 12 | want[7] << 16):
            return False
        seen = seen[:8]
    if want[0] in ("pps", "utc", "burst") and want[3] is None:
        # before the first lock the fraction is undefined
        return want[:3] == seen[:3] and want[4:] == seen[4:]
    return want == seen


def _expected_time_stream(expected: Expected, observed: list[packets.Packet], mismatches, test, seed):
    """Time packets that survive the 32-entry FIFO, given the observed departures.

    A packet holds its place until its last word has been accepted. A packet
    queued with the FIFO full within a few cycles of a departure is reported
    as undecided rather than guessed.
    """
    leaves = sorted((packet.first_cycle, packet.last_cycle) for packet in observed if packet.kind in packets.TIME_KINDS)
    firsts = np.array([first for first, _ in leaves], dtype=np.int64)
    lasts = np.sort(np.array([last for _, last in leaves], dtype=np.int64))
    kept, drop_cycles = [], []
    expected.time_kept_cycles = []
    for packet, cycle in zip(expected.time_packets, expected.time_queue):
        held = len(kept) - int(np.searchsorted(lasts, cycle, side="left"))
        least = len(kept) - int(np.searchsorted(firsts, cycle + TIME_FIFO_DOUBT, side="left"))
        most = len(kept) - int(np.searchsorted(lasts, cycle - TIME_FIFO_DOUBT, side="left"))
        if (least >= TIME_FIFO_DEPTH) != (most >= TIME_FIFO_DEPTH):
            mismatches.append(Mismatch(test, seed, cycle, "model undecided", "a time packet queued as the FIFO frees a place", None))
        if held >= TIME_FIFO_DEPTH:
            drop_cycles.append(cycle)
            continue
        kept.append(packet)
        expected.time_kept_cycles.append(cycle)
    expected.time_drops = len(drop_cycles)
    expected.time_drop_cycles = drop_cycles
    return kept


def _counts_at(expected: Expected, cycle: int):
    """FLUX, LOST and class counts per channel from decisions up to `cycle`."""
    counts = {channel: dict(flux=0, lost=0, normal=0, ultrawide=0, saturated=0, pileup=0, vetoed=0, merged=0) for channel in range(NUM_CHANNELS)}
    for stage, channel in expected.merged:
        if stage <= cycle:
            counts[channel]["merged"] += 1
    for decided, report in expected.decisions:
        if decided > cycle:
            break
        entry = counts[report.channel]
        if report.vetoed:
            entry["vetoed"] += 1
        if report.discarded:
            continue
        entry["flux"] += 1
        entry["lost"] += 0 if report.admitted else 1
        name = ("normal", "ultrawide", "saturated")[report.event.event_class]
        entry[name] += 1
        entry["pileup"] += int(report.event.piled_up)
    for act, channel, count in expected.flush_losses:
        if act <= cycle:
            counts[channel]["lost"] += count
    return counts


def _flush_doubt(expected: Expected, cycle: int, channel: int) -> int:
    """Events of a flush still running at `cycle`, which LOST may or may not show yet."""
    doubt = 0
    for at in expected.flushes:
        if at.act <= cycle < at.end_high:
            doubt += sum(count for act, lost_channel, count in expected.flush_losses if act == at.act and lost_channel == channel)
    return doubt


def _check_reads(expected: Expected, observed, mismatches, test, seed):
    sent_cycles = {channel: [] for channel in range(NUM_CHANNELS)}
    for packet in observed:
        if packet.kind == "event":
            sent_cycles[packet.fields["event"].channel].append(packet.last_cycle)
    for read in expected.reads:
        latch = read["done"] - GROUP_LATCH_BEFORE_DONE
        seen_upto = latch - COUNTER_DELAY
        channel = read["channel"]
        counts = _counts_at(expected, seen_upto)[channel]
        sent = sum(1 for cycle in sent_cycles[channel] if cycle <= seen_upto)
        values = {"flux": counts["flux"], "lost": counts["lost"], "sent": sent, "resident": counts["flux"] - counts["lost"] - sent}
        doubt = _flush_doubt(expected, seen_upto, channel)
        if doubt:
            # the flush is still removing events, so LOST may lag by up to `doubt`
            if not counts["lost"] - doubt <= read["lost"] <= counts["lost"]:
                mismatches.append(Mismatch(test, seed, read["done"], f"group read of channel {channel}: LOST during a flush", (counts["lost"] - doubt, counts["lost"]), read["lost"]))
            del values["lost"], values["resident"]
        if (read["flux"] - read["lost"] - read["resident"]) & MASK32 != read["sent"] & MASK32:
            mismatches.append(Mismatch(test, seed, read["done"], f"group read of channel {channel}: FLUX - LOST - RESIDENT = SENT", read["sent"], (read["flux"] - read["lost"] - read["resident"]) & MASK32))
        for name, value in values.items():
            if read[name] & MASK32 != value & MASK32:
                mismatches.append(Mismatch(test, seed, read["done"], f"group read of channel {channel}: {name.upper()}", value, read[name]))


PILEUP_OFFSET = 0x20
MERGED_OFFSET = 0x24
VETOED_OFFSET = 0x28


def _check_merged_reads(expected: Expected, mismatches, test, seed):
    """Every read of MERGED(ch) and VETOED(ch), each counted at its stage cycle M(R) + s + 31,
    and of PILEUP(ch), counted with FLUX at the admission decision.

    After a read of FLUX(ch), and until the next FLUX read, the channel's
    counters return the values latched by it. Otherwise a read returns the
    live value at its own latch cycle.
    """
    counted = {MERGED_OFFSET: ("MERGED", expected.merged), VETOED_OFFSET: ("VETOED", expected.vetoed)}
    group_latch = None  # (channel, latch cycle) of the last FLUX read
    for access in expected.apb_reads:
        if access.error or not config.REG_COUNTER_BASE <= access.address < config.REG_COUNTER_BASE + NUM_CHANNELS * config.COUNTER_STRIDE:
            continue
        channel, offset = divmod(access.address - config.REG_COUNTER_BASE, config.COUNTER_STRIDE)
        latch = access.cycle - GROUP_LATCH_BEFORE_DONE
        if offset == 0:
            group_latch = (channel, latch)
            continue
        if offset not in counted and offset != PILEUP_OFFSET:
            continue
        if group_latch is not None and group_latch[0] == channel:
            latch = group_latch[1]
        if offset == PILEUP_OFFSET:
            name = "PILEUP"
            want = _counts_at(expected, latch - COUNTER_DELAY)[channel]["pileup"]
        else:
            name, stages = counted[offset]
            want = sum(1 for stage, counted_channel in stages if counted_channel == channel and stage <= latch - COUNTER_DELAY)
        if access.data & MASK32 != want & MASK32:
            mismatches.append(Mismatch(test, seed, access.cycle, f"read of {name}({channel})", want, access.data))


def _check_engineering(expected: Expected, observed, mismatches, test, seed):
    eng = [packet for packet in observed if packet.kind == "eng"]
    events_by_cycle = sorted((packet.last_cycle, packet.fields["event"].channel) for packet in observed if packet.kind == "event")
    boundaries = sorted(packet.last_cycle for packet in observed)
    live = [np.concatenate([[0], np.cumsum(result.live, dtype=np.int64)]) for result in expected.channels]
    timeline, scale = expected.timeline, expected.scale
    ticks = expected.eng_ticks
    merged = 0
    tick_index = 0
    for sequence, packet in enumerate(eng):
        first = packet.first_cycle
        earlier = [cycle for cycle in boundaries if cycle < first]
        grant_from = earlier[-1] if earlier else 0
        consumed = 0
        while tick_index < len(ticks) and ticks[tick_index] <= first:
            consumed += 1
            tick_index += 1
        if not consumed:
            mismatches.append(Mismatch(test, seed, first, "engineering packet without a period tick", None, first))
            continue
        # a tick that found the request still waiting was merged into it
        merged += consumed - 1
        grant_from = max(grant_from, ticks[tick_index - 1])
        fields = packet.fields
        if fields["sequence"] != sequence & 0xFFFF:
            mismatches.append(Mismatch(test, seed, first, "engineering sequence", sequence & 0xFFFF, fields["sequence"]))
        # the snapshot time is the sample of the port cycle two before the grant
        low = scale.count(timeline.sample_at(max(grant_from - SNAPSHOT_PORT_LAG, 0)))
        high = scale.count(timeline.sample_at(first - SNAPSHOT_PORT_LAG))
        stamp = fields["stime"] << HALF_TIME_BITS | fields["ptime"]
        if not low <= stamp <= high:
            mismatches.append(Mismatch(test, seed, first, "engineering snapshot time", (low, high), stamp))
        before = _counts_at(expected, grant_from - COUNTER_DELAY)
        after = _counts_at(expected, first - COUNTER_DELAY)
        sent = [0] * NUM_CHANNELS
        for cycle, channel in events_by_cycle:
            if cycle >= first:
                break
            sent[channel] += 1
        resident_total = 0
        for channel in range(NUM_CHANNELS):
            seen = fields["counters"][channel]
            if seen["sent"] != sent[channel]:
                mismatches.append(Mismatch(test, seed, first, f"engineering SENT({channel})", sent[channel], seen["sent"]))
            if (seen["flux"] - seen["lost"] - seen["resident"]) & MASK32 != seen["sent"]:
                mismatches.append(Mismatch(test, seed, first, f"engineering FLUX - LOST - RESIDENT = SENT on channel {channel}", seen["sent"], (seen["flux"] - seen["lost"] - seen["resident"]) & MASK32))
            resident_total += seen["resident"]
            for name in ("flux", "lost", "normal", "ultrawide", "saturated", "pileup", "vetoed", "merged"):
                if not before[channel][name] <= seen[name] <= after[channel][name]:
                    mismatches.append(Mismatch(test, seed, first, f"engineering {name.upper()}({channel})", (before[channel][name], after[channel][name]), seen[name]))
            lo_sample = max(timeline.sample_at(grant_from) - LIVE_SLACK_SAMPLES, 0)
            hi_sample = min(timeline.sample_at(first) + 1, len(live[channel]) - 1)
            if not live[channel][lo_sample] <= seen["live"] <= live[channel][hi_sample]:
                mismatches.append(Mismatch(test, seed, first, f"engineering LIVE({channel})", (int(live[channel][lo_sample]), int(live[channel][hi_sample])), seen["live"]))
            used = expected.channels[channel].baseline
            values = set(used[max(lo_sample, 0) : hi_sample + 1].tolist())
            if fields["baselines"][channel] not in values:
                mismatches.append(Mismatch(test, seed, first, f"engineering BASELINE({channel})", sorted(values), fields["baselines"][channel]))
        # the free list also holds the entries of events staged or dequeued ahead
        accounted = BUFFER_ENTRIES - resident_total
        if not accounted <= fields["free_entries"] <= accounted + FREE_LIST_SLACK:
            mismatches.append(Mismatch(test, seed, first, "engineering free entries", (accounted, accounted + FREE_LIST_SLACK), fields["free_entries"]))
        # an ALIGN_ERROR bit that sets or clears inside the grant window may show either way
        must = may = 0
        for lane, low, high in expected.align_errors:
            if low <= grant_from and first < high:
                must |= 1 << lane
            if low <= first and grant_from < high:
                may |= 1 << lane
        if fields["lane_locked"] != 0xF or fields["align_error"] & ~may or must & ~fields["align_error"]:
            mismatches.append(Mismatch(test, seed, first, "engineering lane status", (0xF, f"{must:x} to {may:x}"), (fields["lane_locked"], fields["align_error"])))
        errors = fields["error_counts"]
        drops = sum(1 for cycle in getattr(expected, "time_drop_cycles", []) if cycle < grant_from)
        want = (min(drops, 255) << 16) | (min(merged, 255) << 24)
        for bits, shift in ((1, 0), (2, 8)):
            corrected = sum(1 for cycle, flipped in getattr(expected, "ecc_counts", []) if flipped == bits and cycle < grant_from)
            want |= min(corrected, 255) << shift
        if errors != want:
            mismatches.append(Mismatch(test, seed, first, "engineering ERROR_COUNTS", f"{want:08x}", f"{errors:08x}"))
    # every tick before the end of the run must have produced or joined a packet
    late = [tick for tick in ticks[tick_index:] if tick + DRAIN_MARGIN * 8 * expected.word_cycles < expected.run_end]
    if late and expected.word_cycles != float("inf"):
        mismatches.append(Mismatch(test, seed, late[0], "engineering packet missing after its period tick", len(ticks), len(eng)))


def _check_spectra(expected: Expected, observed, mismatches, test, seed, end: int):
    """Spectrum packets in stream order, word by word, and their totals against FLUX."""
    predicted = expected.spectra.packets
    seen = [packet for packet in observed if packet.kind == "spectrum"]
    for cycle, what in expected.spectra.misplaced:
        mismatches.append(Mismatch(test, seed, cycle, "spectrum bank access", "the specification's timing", what))
    counted = sorted((report.cycle, report.channel) for report in expected.reports if not report.absorbed and not report.discarded)
    for index, packet in enumerate(seen):
        cycle = packet.last_cycle
        if index >= len(predicted):
            mismatches.append(Mismatch(test, seed, cycle, "extra spectrum packet", None, f"channel {packet.fields['channel']} sequence {packet.fields['sequence']}"))
            continue
        want = predicted[index]
        integration = want.integration
        name = f"spectrum packet {index} (channel {want.channel}, sequence {integration.sequence})"
        for word, (expected_word, seen_word) in enumerate(zip(want.words, packet.words)):
            if expected_word != seen_word:
                mismatches.append(Mismatch(test, seed, cycle, f"{name} word {word}", f"{expected_word:08x}", f"{seen_word:08x}"))
        if packet.first_cycle <= integration.close_cycle:
            mismatches.append(Mismatch(test, seed, cycle, f"{name} left before its integration closed", integration.close_cycle, packet.first_cycle))
        # the total is checked on its own, so that a wrong bin map still shows whether every report was counted
        channel = packet.fields["channel"]
        if not packet.fields["uncorrectable"] and not (integration.uncorrectable | integration.altered) >> channel & 1:
            flux = sum(1 for admitted, counted_channel in counted if counted_channel == channel and integration.open_cycle <= admitted < integration.close_cycle)
            total = sum(packet.fields["bins"])
            if total != flux:
                mismatches.append(Mismatch(test, seed, cycle, f"{name} bin total against the FLUX increase of channel {channel}", flux, total))
    if len(seen) < len(predicted) and expected.spectra.word_cycles != float("inf"):
        want = predicted[len(seen)]
        waiting = sum(1 for packet in predicted[len(seen) :] if packet.integration is want.integration)
        drain = DRAIN_MARGIN * 8 + 2 * (waiting + 1) * packets.SPEC_WORDS * expected.spectra.word_cycles
        if want.integration.close_cycle + drain < end:
            mismatches.append(Mismatch(test, seed, want.integration.close_cycle, f"spectrum packet {len(seen)} missing (channel {want.channel}, sequence {want.integration.sequence})", "a packet", None))


def _check_spectrum_reads(expected: Expected, mismatches, test, seed):
    """Reads of SPEC_OVERRUNS and SPEC_ERRORS, each within the delay its counter may take."""
    result = expected.spectra
    corrected = [cycle for cycle, bits in result.errors if bits == 1]
    uncorrectable = [cycle for cycle, bits in result.errors if bits == 2]
    for access in expected.apb_reads:
        if access.error:
            continue
        seen_at = access.cycle - 1
        if access.address == config.REG_SPEC_OVERRUNS:
            fields = (("SPEC_OVERRUNS", 0, result.overruns, spectra.OVERRUN_DOUBT),)
        elif access.address == config.REG_SPEC_ERRORS:
            fields = (("SPEC_ERRORS.CORRECTED", 0, corrected, spectra.DETECTION_DELAY), ("SPEC_ERRORS.UNCORRECTABLE", 16, uncorrectable, spectra.DETECTION_DELAY))
        else:
            continue
        used = 0
        for name, shift, cycles, delay in fields:
            low, high = spectra.counter_range(cycles, seen_at, delay)
            value = access.data >> shift & 0xFFFF
            used |= 0xFFFF << shift
            if not low <= value <= high:
                mismatches.append(Mismatch(test, seed, access.cycle, f"read of {name}", (low, high), value))
        if access.data & ~used & MASK32:
            mismatches.append(Mismatch(test, seed, access.cycle, f"reserved bits of {fields[0][0].split('.')[0]}", 0, f"{access.data:08x}"))


REG_ERROR_COUNTS = 0x038
REG_BURST_COUNT = 0x060
# BURST_COUNT and IRQ_STATUS.BURST show a trigger of cycle P from P + 2 on
BURST_SHOW_DELAY = 2
IRQ_BURST = 12
# ERROR_COUNTS gives no delay from a drop to its count, so a read this close
# after a drop may show it either way
TIME_DROP_DOUBT = 16
TIME_DROPS_MAX = 0xFF


def _check_burst_reads(expected: Expected, mismatches, test, seed):
    """Reads of BURST_COUNT, IRQ_STATUS.BURST and ERROR_COUNTS.TIME_DROPS.

    A register read takes its value in the first cycle of its access phase,
    one cycle before it completes. BURST_COUNT and IRQ_STATUS.BURST show the
    trigger of cycle P from P + 2 on, so the bit is set at the edge that ends
    P + 1. A clearing write that completes in w clears it from w + 1, and a
    bit set at the edge of the write's own cycle stays set.
    """
    triggers = sorted(cycle for cycle, *_ in expected.bursts)
    drops = sorted(getattr(expected, "time_drop_cycles", []))
    cleared = expected.start
    for access in expected.apb_accesses:
        if access.error:
            continue
        if access.write:
            if access.address == config.REG_IRQ_STATUS and access.strobe >> 1 & 1 and access.data >> IRQ_BURST & 1:
                cleared = access.cycle
            continue
        seen_at = access.cycle - 1
        if access.address == REG_BURST_COUNT:
            want = min(sum(1 for cycle in triggers if cycle + BURST_SHOW_DELAY <= seen_at), BURST_COUNT_MAX)
            if access.data != want:
                mismatches.append(Mismatch(test, seed, access.cycle, "read of BURST_COUNT", want, access.data))
        elif access.address == config.REG_IRQ_STATUS:
            want = int(any(cleared <= cycle + BURST_SHOW_DELAY - 1 and cycle + BURST_SHOW_DELAY <= seen_at for cycle in triggers))
            if access.data >> IRQ_BURST & 1 != want:
                mismatches.append(Mismatch(test, seed, access.cycle, "read of IRQ_STATUS.BURST", want, access.data >> IRQ_BURST & 1))
        elif access.address == REG_ERROR_COUNTS:
            # three wait states, so the value is taken three cycles before the read completes
            taken = access.cycle - 3
            low = min(sum(1 for cycle in drops if cycle < taken - TIME_DROP_DOUBT), TIME_DROPS_MAX)
            high = min(sum(1 for cycle in drops if cycle < taken), TIME_DROPS_MAX)
            value = access.data >> 16 & 0xFF
            if not low <= value <= high:
                mismatches.append(Mismatch(test, seed, access.cycle, "read of ERROR_COUNTS.TIME_DROPS", (low, high), value))


def _check_waveforms(expected: Expected, observed, mismatches, test, seed, end: int):
    """Waveform packets in stream order, word by word, none before its record is ready."""
    result = expected.snapshots
    for packet in result.extra:
        fields = packet.fields
        mismatches.append(Mismatch(test, seed, packet.last_cycle, "extra waveform packet", None, f"capture {fields['capture']} channel {fields['channel']} sequence {fields['sequence']}"))
    for packet in result.packets:
        record = packet.record
        name = f"waveform packet of record {record.sequence} capture {packet.capture} (channel {packet.channel})"
        seen = packet.observed
        if seen is None:
            drain = snapshots.READY_LAST + DRAIN_MARGIN * 8 + 2 * sum(len(item.words) for item in record.packets) * result.word_cycles
            if record.ready_high + drain < end and result.word_cycles != float("inf"):
                mismatches.append(Mismatch(test, seed, record.ready_high, f"{name} missing", "a packet", None))
            continue
        if len(seen.words) != len(packet.words):
            mismatches.append(Mismatch(test, seed, seen.last_cycle, f"{name} length", len(packet.words), len(seen.words)))
            continue
        for word, (want, got) in enumerate(zip(packet.words, seen.words)):
            if word not in packet.open_words and want != got:
                mismatches.append(Mismatch(test, seed, seen.last_cycle, f"{name} word {word}", f"{want:08x}", f"{got:08x}"))
        if seen.first_cycle < record.ready_low:
            mismatches.append(Mismatch(test, seed, seen.first_cycle, f"{name} left before its record was ready", record.ready_low, seen.first_cycle))
    # A command drops only packets that have not started. One that the stream
    # had time for before the command, with the sink never held, is missing.
    for record in result.records:
        if not record.unsent:
            continue
        before = [fields[0] for cycle, fields in result.sink if cycle < record.ready_low][-1:]
        during = [fields[0] for cycle, fields in result.sink if record.ready_low <= cycle <= record.dropped]
        held = any(mode in ("never", "packets") for mode in before + during)
        words = sum(len(packet.words) for packet in record.packets + record.unsent)
        if not held and record.ready_high + DRAIN_MARGIN * 8 + 2 * words * result.word_cycles < record.dropped:
            packet = record.unsent[0]
            mismatches.append(Mismatch(test, seed, record.dropped, f"waveform packet of record {record.sequence} capture {packet.capture} (channel {packet.channel}) not sent before the command that dropped it", "a packet", None))


def _wave_budget_spans(expected: Expected, observed):
    """(from cycle, budget, cap) that bound the waveform counter from above.

    A new WAVE_BUDGET or WAVE_BURST acts at the next packet boundary. A raise
    is taken from the cycle after the COMMIT and a cut from the end of the
    first packet that ends after it, so the counter can only be overstated.
    """
    ends = sorted(packet.last_cycle for packet in observed)
    spans = []
    old_budget, old_cap = 4500, 1024
    for cycle, budget, cap in expected.snapshots.wave_changes:
        if cycle < 0:
            old_budget, old_cap = budget, cap
            spans.append((expected.start, budget, cap))
            continue
        if (budget, cap) == (old_budget, old_cap):
            continue
        boundary = next((last + 1 for last in ends if last >= cycle), cycle)
        spans.append((cycle, max(budget, old_budget), max(cap, old_cap)))
        spans.append((boundary, budget, cap))
        old_budget, old_cap = budget, cap
    return sorted(spans, key=lambda span: span[0])


def _check_waveform_credits(expected: Expected, observed, mismatches, test, seed):
    """No waveform packet starts before its counter could hold credits for all its words.

    The counter is followed in 1/4,500 credits from 0 at the reset release,
    and each packet is paid at the earliest cycle it could have been
    presented, which overstates the credits in hand at every later cycle.
    """
    spans = _wave_budget_spans(expected, observed)
    stream = sorted(observed, key=lambda packet: packet.first_cycle)
    waves = [packet for packet in stream if packet.kind == "waveform"]
    if not waves or not spans:
        return
    ready = {id(packet.observed): packet.record.ready_low for packet in expected.snapshots.packets if packet.observed is not None}

    def advance(at, credits, to):
        for index, (start, budget, cap) in enumerate(spans):
            stop = spans[index + 1][0] if index + 1 < len(spans) else NEVER
            low, high = max(at, start), min(to, stop)
            if high > low:
                credits = min(cap * 4500, credits + budget * (high - low))
        return credits

    at, credits = spans[0][0], 0
    for packet in waves:
        earlier = [other.last_cycle for other in stream if other.last_cycle < packet.first_cycle]
        presented = max(earlier[-1] + 1 if earlier else at, ready.get(id(packet), at), at)
        held = advance(at, credits, presented)
        need = len(packet.words) * 4500
        if advance(presented, held, packet.first_cycle) < need:
            mismatches.append(Mismatch(test, seed, packet.first_cycle, "waveform packet started without credits for all its words", len(packet.words), advance(presented, held, packet.first_cycle) / 4500))
        at, credits = presented, held - need


def _check_snapshot_reads(expected: Expected, observed, mismatches, test, seed):
    """SNAP_CAPTURES, SNAP_MISSED, SNAP_ERRORS and IRQ_STATUS.SNAP_READY reads.

    A register read takes its value in the first cycle of its access phase,
    one cycle before it completes.
    """
    result = expected.snapshots
    counts = {config.REG_SNAP_CAPTURES: "captured", config.REG_SNAP_MISSED: "missed"}
    errors = []
    for packet in result.packets:
        seen = packet.observed
        if seen is None:
            continue
        size = len(seen.words)
        for position, kind in packet.errors:
            low = packet.record.ready_low if position == 0 else seen.first_cycle + position
            errors.append((low, seen.last_cycle - (size - 1 - position), kind))
    readies = []
    for record in result.records:
        if record.dropped <= record.ready_low:
            continue
        readies.append((record.ready_low, record.ready_high if record.dropped > record.ready_high else NEVER))
    cleared = expected.start
    for access in expected.apb_accesses:
        if access.error:
            continue
        if access.write:
            if access.address == config.REG_IRQ_STATUS and access.strobe >> 1 & 1 and access.data >> config.IRQ_SNAP_READY & 1:
                cleared = access.cycle
            continue
        taken = access.cycle - 1
        if access.address in counts:
            kind = counts[access.address]
            low = sum(1 for _, cycle, what in result.counts if what == kind and cycle + snapshots.COUNT_SEEN <= taken)
            high = sum(1 for _, cycle, what in result.counts if what == kind and cycle + snapshots.COUNT_HIDDEN <= taken)
            if not low <= access.data <= high:
                mismatches.append(Mismatch(test, seed, access.cycle, f"read of SNAP_{kind.upper() if kind == 'missed' else 'CAPTURES'}", (low, high), access.data))
        elif access.address == config.REG_SNAP_ERRORS:
            for name, shift, kind in (("CORRECTED", 0, 1), ("UNCORRECTABLE", 16, 2)):
                low = min(sum(1 for first, last, found in errors if found == kind and last + snapshots.ERROR_SHOW <= taken), snapshots.COUNTER_MAX)
                high = min(sum(1 for first, last, found in errors if found == kind and first <= taken), snapshots.COUNTER_MAX)
                value = access.data >> shift & 0xFFFF
                if not low <= value <= high:
                    mismatches.append(Mismatch(test, seed, access.cycle, f"read of SNAP_ERRORS.{name}", (low, high), value))
        elif access.address == config.REG_IRQ_STATUS:
            must = any(low >= cleared and high + 1 <= taken for low, high in readies)
            may = any(high >= cleared and low <= taken for low, high in readies)
            bit = access.data >> config.IRQ_SNAP_READY & 1
            if (must and not bit) or (bit and not may):
                mismatches.append(Mismatch(test, seed, access.cycle, "read of IRQ_STATUS.SNAP_READY", int(must), bit))


SNAP_STATE_BITS = {"idle": 0, "armed": 1, "busy": 2, "filling": 2, "sending": 4}


def _check_snapshot_status(expected: Expected, mismatches, test, seed):
    """STATUS.SNAP_ARMED, SNAP_FILLING and SNAP_SENDING against the state changes.

    STATUS shows a change within 8 cycles of it, and some changes have a
    window of their own (the ready point, the decision's cycle in its
    period), so a read may show any state from the last change surely shown
    to the last change that may have begun.
    """
    changes = [(expected.start, expected.start, "idle")] + expected.snapshots.states
    for access in expected.apb_reads:
        if access.error or access.address != config.REG_STATUS:
            continue
        taken = access.cycle - 1
        shown = [index for index, (_, high, _) in enumerate(changes) if high + snapshots.STATE_SHOW <= taken]
        begun = [index for index, (low, _, _) in enumerate(changes) if low <= taken]
        first = shown[-1] if shown else 0
        last = begun[-1] if begun else 0
        allowed = {SNAP_STATE_BITS[changes[index][2]] for index in range(first, max(first, last) + 1)}
        bits = access.data >> config.STATUS_SNAP_ARMED & 7
        if bits not in allowed:
            mismatches.append(Mismatch(test, seed, access.cycle, "read of STATUS snapshot bits 9:7", sorted(allowed), bits))


# Cycles between a scheduler's boundary and the presentation it decides
PRIORITY_SLACK = 4


def _check_waveform_priority(expected: Expected, observed, mismatches, test, seed):
    """No event packet starts while a record's first packet is offered and its counter can pay it.

    The counter is bounded from below: it is empty at the presentation of
    the waveform packet before (at the latest its first handshake), fills at
    the lowest WAVE_BUDGET that may be in force, and stops at the lowest cap.
    """
    result = expected.snapshots
    stream = sorted(observed, key=lambda packet: packet.first_cycle)
    waves = [packet for packet in stream if packet.kind == "waveform"]
    changes = expected.snapshots.wave_changes

    def lowest(low, high):
        budget, cap = 4500, 1024
        for cycle, value, burst in changes:
            if cycle <= high:
                budget, cap = (value, burst) if cycle <= low else (min(budget, value), min(cap, burst))
        return budget, cap

    for record in result.records:
        if not record.packets or record.packets[0].observed is None:
            continue
        first = record.packets[0].observed
        earlier = [packet.first_cycle for packet in waves if packet.first_cycle < first.first_cycle]
        paid_from = earlier[-1] if earlier else expected.start
        need = len(first.words)
        for index, packet in enumerate(stream):
            if packet.kind != "event" or packet.first_cycle >= first.first_cycle:
                continue
            before = stream[index - 1].last_cycle + 1 if index else expected.start
            boundary = before - PRIORITY_SLACK
            if boundary <= record.ready_high or boundary <= paid_from:
                continue
            budget, cap = lowest(paid_from, boundary)
            credits = min(cap, (boundary - paid_from) * budget // 4500)
            if credits >= need:
                mismatches.append(Mismatch(test, seed, packet.first_cycle, f"event packet ahead of the offered waveform packet of record {record.sequence}", f"waveform packet first ({credits} credits for {need} words)", "event packet"))
                break


def compare_feed(expected: Expected, log: logs.FeedLog, test: str = "", seed: int = 0) -> list[Mismatch]:
    """The burst feed at the port against the model: every entry, the live bit, and zero in reset.

    A lane that is not valid may carry any slot, veto and bin outside reset.
    The first two edges are left out, because a design started from a random
    state whose internal reset already reads asserted clears only at the
    first edge.
    """
    parts = expected.epochs or [expected]
    mismatches = [Mismatch(test, seed, cycle, "burst feed unknown", "known bits", "X") for cycle in log.unknown[:20]]
    want = {}
    live = []
    zero = [(2, parts[0].start + feed.INTERNAL_RESET_CYCLES + 1)]
    for index, part in enumerate(parts):
        for entry in part.feed:
            if entry.cycle <= log.end:
                want[(entry.cycle, entry.lane)] = entry
        live += part.live_on
        following = parts[index + 1].start + feed.INTERNAL_RESET_CYCLES + 1 if index + 1 < len(parts) else log.end + 1
        if part.stop < NEVER:
            zero.append((part.stop, following))
    seen = set()
    for cycle, bits in log.lanes:
        if cycle > log.end:
            continue
        if any(start <= cycle < end for start, end in zero):
            if bits:
                mismatches.append(Mismatch(test, seed, cycle, "burst feed in reset", 0, f"{bits:013x}"))
            continue
        for lane, valid, slot, veto, where in feed.decode_lanes(bits):
            if not valid:
                continue
            seen.add((cycle, lane))
            entry = want.get((cycle, lane))
            if entry is None:
                mismatches.append(Mismatch(test, seed, cycle, f"extra burst feed entry on lane {lane}", None, (slot, int(veto), where)))
            elif (entry.slot, entry.veto, entry.bin) != (slot, veto, where):
                mismatches.append(Mismatch(test, seed, cycle, f"burst feed entry on lane {lane} (slot, veto, bin)", (entry.slot, int(entry.veto), entry.bin), (slot, int(veto), where)))
    for key in sorted(set(want) - seen):
        entry = want[key]
        mismatches.append(Mismatch(test, seed, entry.cycle, f"burst feed entry missing on lane {entry.lane}", (entry.slot, int(entry.veto), entry.bin), None))
    observed = feed.observed_live(log.live, log.end)
    for start, end, value in feed.interval_differences(live, observed, 2, log.end + 1):
        mismatches.append(Mismatch(test, seed, start, f"burst feed live in cycles {start} to {end - 1}", int(value), int(not value)))
    return mismatches


def compare(expected: Expected, observed: list[packets.Packet], test: str = "", seed: int = 0, drained_at: int | None = None) -> list[Mismatch]:
    """Every difference between the predicted and the observed stream, reads and engineering packets.

    `observed` is the whole stream of the run, every reset included: each
    packet is checked against the reset epoch in which its last word left. An
    admitted event that never appears is a mismatch when the epoch went on
    long enough after its admission for the stream to drain everything queued
    ahead of it. Events still queued at a reset are lost with it.
    `drained_at` overrides the end of the run for that rule.
    """
    parts = expected.epochs or [expected]
    mismatches = []
    for part in parts:
        inside = [packet for packet in observed if part.start <= packet.last_cycle < part.stop]
        end = drained_at if part is parts[-1] else None
        mismatches += _compare_epoch(part, inside, test, seed, end)
    first = parts[0].start
    for packet in observed:
        if packet.last_cycle < first:
            mismatches.append(Mismatch(test, seed, packet.last_cycle, "packet before the first reset release", None, packet.kind))
    return mismatches


def _compare_epoch(expected: Expected, observed: list[packets.Packet], test: str, seed: int, drained_at: int | None) -> list[Mismatch]:
    # a prediction that rests on an undecided rule is not a pass
    mismatches = [Mismatch(test, seed, -1, "model undecided", note, None) for note in expected.notes]
    time_packets = _expected_time_stream(expected, observed, mismatches, test, seed)
    expected.time_expected = time_packets
    next_event = {channel: 0 for channel in range(NUM_CHANNELS)}
    time_index = 0
    for packet in observed:
        cycle = packet.last_cycle
        if packet.instance_id != expected.instance_id:
            mismatches.append(Mismatch(test, seed, cycle, "instance_id", expected.instance_id, packet.instance_id))
        if packet.kind == "event":
            event = packet.fields["event"]
            queue = expected.admitted[event.channel]
            index = next_event[event.channel]
            next_event[event.channel] += 1
            if index >= len(queue):
                mismatches.append(Mismatch(test, seed, cycle, f"extra event on channel {event.channel}", None, event))
                continue
            want = queue[index]
            if want.packet.key() != event.key():
                mismatches.append(Mismatch(test, seed, cycle, f"event {index} of channel {event.channel}", want.packet, event))
            if packet.first_cycle <= want.cycle:
                mismatches.append(Mismatch(test, seed, cycle, f"event {index} of channel {event.channel} left before its admission", want.cycle, packet.first_cycle))
        elif packet.kind in packets.TIME_KINDS:
            seen = _time_fields(packet)
            if time_index >= len(time_packets):
                mismatches.append(Mismatch(test, seed, cycle, "extra time packet", None, seen))
            elif not _same_time_packet(time_packets[time_index], seen):
                queued = expected.time_kept_cycles[time_index]
                mismatches.append(Mismatch(test, seed, cycle, f"time packet {time_index} of port cycle {queued}", time_packets[time_index], seen))
            time_index += 1

    # missing events: admitted long enough before the end to have drained
    end = expected.run_end if drained_at is None else drained_at
    for channel, queue in expected.admitted.items():
        for report in queue[next_event[channel] :]:
            ahead = sum(1 for other in expected.reports if other.admitted and other.cycle <= report.cycle)
            drain = DRAIN_MARGIN + 2 * ahead * expected.word_cycles
            # spectrum and waveform packets go ahead of events while their counters can pay them
            spectra_after = sum(1 for packet in observed if packet.kind == "spectrum" and packet.first_cycle >= report.cycle)
            drain += spectra_after * packets.SPEC_WORDS * expected.word_cycles
            drain += sum(len(packet.words) for packet in observed if packet.kind == "waveform" and packet.first_cycle >= report.cycle) * expected.word_cycles
            if report.cycle + drain < end:
                mismatches.append(Mismatch(test, seed, report.cycle, f"event missing on channel {channel}", report.packet, None))
            break
    for index in range(time_index, len(time_packets)):
        queued = expected.time_queue[index] if index < len(expected.time_queue) else end
        if queued + DRAIN_MARGIN * 8 * expected.word_cycles < end and expected.word_cycles != float("inf"):
            mismatches.append(Mismatch(test, seed, queued, f"time packet {index} missing", time_packets[index], None))
            break

    _check_reads(expected, observed, mismatches, test, seed)
    _check_merged_reads(expected, mismatches, test, seed)
    _check_engineering(expected, observed, mismatches, test, seed)
    _check_spectra(expected, observed, mismatches, test, seed, end)
    _check_spectrum_reads(expected, mismatches, test, seed)
    _check_burst_reads(expected, mismatches, test, seed)
    _check_waveforms(expected, observed, mismatches, test, seed, end)
    _check_waveform_credits(expected, observed, mismatches, test, seed)
    _check_snapshot_reads(expected, observed, mismatches, test, seed)
    _check_snapshot_status(expected, mismatches, test, seed)
    _check_waveform_priority(expected, observed, mismatches, test, seed)
    for cycle, address, refusal, seen in expected.apb_errors:
        mismatches.append(Mismatch(test, seed, cycle, f"PSLVERR of the write to {address:03x}", refusal, "PSLVERR" if seen else "no PSLVERR"))
    return mismatches


def summary(expected: Expected) -> dict:
    """Per-channel totals of the prediction, for reports and the target checks."""
    totals = {}
    for channel in range(NUM_CHANNELS):
        reports = [report for report in expected.reports if report.channel == channel]
        reached = [report for report in reports if not report.discarded]
        totals[channel] = {
            "events": len(reports),
            "flux": len(reached),
            "admitted": len(expected.admitted[channel]),
            "lost": len(reached) - len(expected.admitted[channel]),
            "vetoed": sum(report.vetoed for report in reports),
            "live": int(expected.channels[channel].live.sum()),
        }
    return totals
