"""Waveform snapshots: arming, candidates, records, ring upsets and the waveform packets."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from . import config, packets, spectra
from .channel import NEVER

NUM_SLOTS = 4
TIME_MASK = (1 << 48) - 1
SEQUENCE_MASK = 0xFFFF
COUNTER_MAX = 0xFFFF
RING_REGION = 512
WAVE_TYPE = packets.TYPE_WAVE

SOURCE_OPEN = 0
SOURCE_FORCE = 1
SOURCE_BURST = 2

# Port timing of the specification, in cycles
OPEN_DECISION = 6  # an open that qualifies at q is decided in period q + 6
FORCE_DELAY = 2  # a FORCE written in w takes the first period with M(r) >= w + 2
COMMAND_ACT = 1  # ARM, FORCE and ABORT act in the cycle after the write
READY_FIRST = 20  # the record is ready from M(e) + 20
READY_LAST = 40  # and no later than M(e) + 40
SETTINGS_BEFORE = 5  # a take at m >= f - 5 acts on a sample of the record
SHIFT_DELAY = 2  # a take at m acts on the SHAPED words from m + 2
REALIGN_SPAN = 5  # samples this many periods either side of a REALIGN's period are left open
COUNT_SEEN = 12  # candidates of period D show to reads from M(D) + 12
COUNT_HIDDEN = 4  # and to none that start before M(D) + 4
ERROR_SHOW = 16  # SNAP_ERRORS shows a word within 16 cycles of its presentation
STATE_SHOW = 8  # STATUS shows a change of state within 8 cycles
DECISION_SETTINGS = 2  # a decision of period D takes the settings of an arming up to M(D) + 2
RAW_LOW = -16384
RAW_HIGH = 16383
SAMPLE_LOW = -32768
SAMPLE_HIGH = 32767

# Order of the sources decided in one period
ORDER = {SOURCE_FORCE: 0, SOURCE_BURST: 1, SOURCE_OPEN: 2}


@dataclass
class Candidate:
    source: int
    decision: int
    reference: int
    channel: int = 0
    number: int = 0
    cycle: int = 0  # the FORCE write or the burst port cycle, for the order within one source

    def key(self):
        return (self.decision, ORDER[self.source], self.channel, self.cycle)


@dataclass
class Record:
    sequence: int
    candidate: Candidate
    settings: config.SnapConfig
    first: int
    last: int
    end: int
    pre_used: int
    reference_time: int
    ready_low: int
    ready_high: int
    packets: list = field(default_factory=list)
    # cycle from which no packet of it goes out any more, NEVER while all may
    dropped: int = NEVER
    # last word of its last packet, NEVER while the readout runs
    done: int = NEVER
    # packets a command dropped before they started
    unsent: list = field(default_factory=list)


@dataclass
class WavePacket:
    record: Record
    capture: int
    channel: int
    words: list
    # word indices whose content the specification leaves open
    open_words: set = field(default_factory=set)
    # (word index, 1 corrected or 2 uncorrectable) of every upset found
    errors: list = field(default_factory=list)
    observed: object = None


@dataclass
class Snapshots:
    records: list = field(default_factory=list)
    # the records' packets in stream order, then those the run did not show
    packets: list = field(default_factory=list)
    # (decision period, cycle M(D), "captured" or "missed")
    counts: list = field(default_factory=list)
    # changes of the state that STATUS shows: (earliest cycle, latest cycle, state)
    states: list = field(default_factory=list)
    # corner cases the run reached, by name
    cases: set = field(default_factory=set)
    word_cycles: float = 1.0
    # waveform packets seen that no record explains
    extra: list = field(default_factory=list)
    # (active cycle, WAVE_BUDGET, WAVE_BURST) of every system setting change
    wave_changes: list = field(default_factory=list)
    # (cycle, mode words) of the sink's modes, for the packets a command dropped
    sink: list = field(default_factory=list)
    # (arming cycle, fill start, settings taken) of every arming
    armings: list = field(default_factory=list)
    # (decision period, channel, number since the fill start, prescale judged with) of every open numbered
    numbered: list = field(default_factory=list)


def pre_used(reference: int, pre: int) -> int:
    """PRE, or PRE + 1 when the reference less PRE is odd on the ring count."""
    return pre if (reference - pre) % 2 == 0 else pre + 1


def sample_words(result, tap: int, first: int, last: int, shifts: np.ndarray) -> list[int]:
    """Sample words of samples first to last of one channel at one tap."""
    span = slice(first, last + 1)
    valid = result.valid[span]
    if tap == config.TAP_RAW:
        values = np.clip(result.x[span], RAW_LOW, RAW_HIGH) & 0x7FFF
        values = values | result.sat[span].astype(np.int64) << 15
    elif tap == config.TAP_BASELINE_SUB:
        values = result.y[span] & 0xFFFF
    elif tap == config.TAP_FAST:
        values = result.fast[span] & 0xFFFF
    else:
        values = np.clip(result.trap[span] >> shifts[span], SAMPLE_LOW, SAMPLE_HIGH) & 0xFFFF
    values = np.where(valid, values, 0)
    return [int(value) for value in values]


def energy_shifts(result, samples: int) -> np.ndarray:
    """ENERGY_SHIFT in force on the SHAPED tap of every sample: a take at m acts from m + 2."""
    shifts = np.full(samples, result.applied[0][1].energy_shift, dtype=np.int64)
    for at, cfg, _, _ in result.applied[1:]:
        shifts[min(at + SHIFT_DELAY, samples) :] = cfg.energy_shift
    return shifts


def _settings_at(changes, cycle: int) -> config.SystemConfig:
    current = changes[0][1]
    for start, settings in changes:
        if start <= cycle:
            current = settings
    return current


def _rise_qual_at(result, sample: int) -> int:
    """RISE_QUAL in force at a sample: a take at n acts on the trigger from n + 1."""
    value = result.applied[0][1].rise_qual
    for at, cfg, _, _ in result.applied[1:]:
        if at + 1 <= sample:
            value = cfg.rise_qual
    return value


def candidates(results, timeline, commands, bursts, samples: int) -> list[Candidate]:
    """Every candidate that the sources make, before the armed settings choose among them.

    Opens are listed for every channel. The decision keeps those of the armed
    SNAP_TRIG_MASK, and bursts only while the armed SNAP_CTRL.BURST is set.
    """
    found = []
    for result in results:
        if result.qualified is None:
            continue
        for qualified in result.qualified:
            qualified = int(qualified)
            reference = qualified - (_rise_qual_at(result, qualified) - 1)
            decision = qualified + OPEN_DECISION
            if decision < samples:
                found.append(Candidate(SOURCE_OPEN, decision, reference, channel=result.channel))
    forced = set()
    for cycle, data, _ in commands:
        if data & config.CMD_SNAP_FORCE:
            # FORCE writes whose references fall in one period make one candidate
            reference = timeline.first_counted_at(cycle + FORCE_DELAY)
            if reference not in forced:
                forced.add(reference)
                found.append(Candidate(SOURCE_FORCE, reference, reference, cycle=cycle))
    for cycle, number, *_ in bursts:
        if cycle < timeline.first_edge:
            continue
        reference = timeline.sample_at(cycle)
        found.append(Candidate(SOURCE_BURST, reference + 1, reference, number=number, cycle=cycle))
    found.sort(key=Candidate.key)
    return found


def _stream_at(stream, cycle: int):
    """(busy, header) of the STREAM line logged for the edge `cycle`, or None."""
    for at, busy, header in stream:
        if at == cycle:
            return busy, header
    return None


def _is_wave(header: int) -> bool:
    return not header >> 31 & 1 and header >> 26 & 7 == WAVE_TYPE


class _Unit:
    """The snapshot unit through one reset epoch, event by event in cycle order.

    The waveform packets seen on the stream are matched with the held
    record's packets as the events pass them, so a record's readout ends
    where the log says, and a command drops exactly the packets that had not
    started.
    """

    def __init__(self, context):
        self.context = context
        self.result = Snapshots()
        # idle, armed or busy (filling, frozen or sending)
        self.state = "idle"
        self.settings = config.SnapConfig()
        self.fill_start = NEVER
        self.opens_numbered = 0
        self.held = None
        self.sequence = 0
        # armings not yet in force, as (fill start, settings taken, arming cycle),
        # and the ends of SINGLE records, with no settings
        self.pending = []
        self.observed = [packet for packet in context.departures if packet.kind == "waveform"]
        self.next_observed = 0
        self.extra = []
        # the packet of the unit that the stream took last
        self.last_matched = None

    def note(self, text: str) -> None:
        self.context.notes.append(text)

    # readout

    def _match_until(self, cycle: int, include_next: bool = False) -> None:
        """Match the packets seen whose first word was accepted before `cycle` with the held record's."""
        while self.next_observed < len(self.observed):
            seen = self.observed[self.next_observed]
            if seen.first_cycle >= cycle and not include_next:
                return
            include_next = False
            self.next_observed += 1
            record = self.held
            waiting = [packet for packet in record.packets if packet.observed is None] if record is not None else []
            if not waiting:
                self.extra.append(seen)
                continue
            packet = waiting[0]
            packet.observed = seen
            self.last_matched = packet
            self.result.packets.append(packet)
            if packet is record.packets[-1]:
                record.done = seen.last_cycle

    def _finish(self, cycle: int) -> None:
        """End the held record if its last word was accepted before `cycle` - 1.

        The record ends in the cycle X after its last word. Its re-arming, or
        in SINGLE mode its change to idle, waits in `pending` like any arming,
        so the state changes from the periods with M(D) >= X + 1 only.
        """
        record = self.held
        if record is None or record.done == NEVER or record.done + 1 >= cycle:
            return
        self.held = None
        end = record.done + 1
        if record.settings.mode == config.SNAP_CONTINUOUS:
            self._state(end, end)
            self._arm(end)
        else:
            self._state(end, end, "idle")
            self.pending.append((self.context.timeline.first_counted_at(end + 1), None, end))

    def advance(self, cycle: int) -> None:
        self._match_until(cycle)
        self._finish(cycle)
        self._match_until(cycle)

    # arming

    def _arm(self, cycle: int) -> None:
        settings = _settings_at(self.context.system_changes, cycle).snap
        fill_start = self.context.timeline.first_counted_at(cycle + 1)
        self.pending.append((fill_start, settings, cycle))
        self.result.armings.append((cycle, fill_start, settings))

    def take_armings(self, period: int) -> None:
        while self.pending and self.pending[0][0] <= period:
            fill_start, settings, arming = self.pending.pop(0)
            if settings is None:
                # the end of a SINGLE record
                self.state = "idle"
                self.fill_start = NEVER
                continue
            self.settings = settings
            self.opens_numbered = 0
            if self.held is not None:
                # accepted before the fill start of an arming that was under way
                self.held.dropped = self.context.timeline.counted_edge_of(fill_start)
                self.held.packets = [packet for packet in self.held.packets if packet.observed is not None]
                self.result.cases.add("a record dropped at the fill start")
                self.held = None
            if settings.mode == config.SNAP_OFF:
                self.state = "idle"
                self.fill_start = NEVER
            else:
                self.state = "armed"
                self.fill_start = fill_start
            # STATUS may show the new state from the arming cycle on
            self._state(arming, self.context.timeline.counted_edge_of(fill_start))

    def command(self, cycle: int) -> None:
        """SNAP_ARM or SNAP_ABORT written in `cycle`: drop what is not on the stream, then arm.

        A packet of the unit that is on the stream in the acting cycle
        completes, and the arming waits for its last word, whichever record
        it belongs to.
        """
        act = cycle + COMMAND_ACT
        self.advance(act)
        # an earlier arming whose fill start has come has already dropped the held record
        self.take_armings(self.context.timeline.first_counted_at(act + 1) - 1)
        record = self.held
        waited = self.last_matched if self.last_matched is not None and self.last_matched.observed.last_cycle >= act else None
        if waited is None and record is not None:
            line = _stream_at(self.context.stream, act)
            if line is None:
                self.note(f"no STREAM line for the snapshot command acting at cycle {act}")
            elif line[0] and _is_wave(line[1]):
                # presented in the acting cycle and accepted later
                before = self.last_matched
                self._match_until(act, include_next=True)
                if self.last_matched is not before:
                    waited = self.last_matched
        if record is not None:
            matched = [packet for packet in record.packets if packet.observed is not None]
            if len(matched) < len(record.packets):
                self.result.cases.add("a command drops packets of a held record")
            record.unsent = [packet for packet in record.packets if packet.observed is None]
            record.packets = matched
            record.dropped = act
            if waited is not None and waited.record is record:
                record.done = waited.observed.last_cycle
            self.held = None
        if waited is not None:
            self.result.cases.add("a command while a waveform packet is on the stream")
            self._arm(waited.observed.last_cycle + 1)
        else:
            self._arm(act)

    # decisions

    def decide(self, candidate: Candidate) -> None:
        period = candidate.decision
        timeline = self.context.timeline
        cycle = timeline.edge_of(period)
        self.advance(cycle)
        self.take_armings(period)
        if self.state == "idle":
            return
        # The last arming up to M(D) + 2 gives the decision its settings, though
        # the state it finds is the one before that arming. A record whose last
        # word is accepted by then re-arms by then.
        self._finish(cycle + DECISION_SETTINGS + 1)
        # After a cut period, whose next period counts as starting at M(D) + 4,
        # such a record's end can change the state that D + 1 sees as well.
        self.take_armings(period)
        if self.state == "idle":
            return
        settings, latest = self.settings, None
        for _, taken, arming in self.pending:
            if taken is not None and arming <= cycle + DECISION_SETTINGS and (latest is None or arming >= latest):
                settings, latest = taken, arming
        if candidate.source == SOURCE_OPEN:
            # a period that a relock cut to k cycles decides the opens of lanes 0 to k - 1 only
            length = timeline.edge_of(period + 1) - cycle
            if candidate.channel // NUM_SLOTS >= length:
                self.result.cases.add("an open left undecided in a period cut by a relock")
                return
            if not settings.trig_mask >> candidate.channel & 1:
                return
            self.opens_numbered += 1
            self.result.numbered.append((period, candidate.channel, self.opens_numbered, settings.prescale))
            if self.opens_numbered % settings.prescale:
                self.result.cases.add("a candidate dropped by the prescale")
                return
        elif candidate.source == SOURCE_BURST and not settings.burst:
            return
        used = pre_used(candidate.reference, settings.pre)
        first = candidate.reference - used
        if self.state == "armed" and first >= self.fill_start:
            self._accept(candidate, used, first, cycle, settings)
        else:
            self.result.counts.append((period, cycle, "missed"))
            self.result.cases.add("a missed candidate, " + ("not ready" if self.state == "armed" else "unit busy"))

    def _accept(self, candidate: Candidate, used: int, first: int, cycle: int, settings: config.SnapConfig) -> None:
        context = self.context
        last = first + settings.length - 1
        end = max(last, candidate.decision)
        reference_time = (context.scale.count(candidate.decision) - (candidate.decision - candidate.reference)) & TIME_MASK
        ready = context.timeline.edge_of(end)
        record = Record(
            sequence=self.sequence,
            candidate=candidate,
            settings=settings,
            first=first,
            last=last,
            end=end,
            pre_used=used,
            reference_time=reference_time,
            ready_low=ready + READY_FIRST,
            ready_high=ready + READY_LAST,
        )
        self.sequence += 1
        self.result.records.append(record)
        self.result.counts.append((candidate.decision, cycle, "captured"))
        if used != settings.pre:
            self.result.cases.add("an odd start")
        self.result.cases.add(f"a record from source {candidate.source}")
        self.result.cases.add(f"a record on tap {settings.tap}")
        self.state = "busy"
        self.held = record
        self._state(cycle, cycle + NUM_SLOTS - 1, "filling")
        for capture, channel in settings.enabled():
            record.packets.append(context.packet(record, capture, channel))

    def _state(self, low: int, high: int, shown: str | None = None) -> None:
        """A change of the STATUS bits in a cycle from `low` to `high`."""
        self.result.states.append((low, high, shown or self.state))


@dataclass
class Context:
    results: list
    timeline: object
    scale: object
    system_changes: list
    departures: list
    stream: list
    pattern: list
    realigns: list
    instance_id: int
    notes: list
    shifts: dict = field(default_factory=dict)

    def packet(self, record: Record, capture: int, channel: int) -> WavePacket:
        result = self.results[channel]
        settings = record.settings
        samples = sample_words(result, settings.tap, record.first, record.last, self.shifts[channel])
        status = self.status(record, channel)
        candidate = record.candidate
        words = packets.encode_waveform(
            source=candidate.source,
            tap=settings.tap,
            capture=capture,
            channel=channel,
            sequence=record.sequence & SEQUENCE_MASK,
            number=candidate.number if candidate.source == SOURCE_BURST else 0,
            opener=candidate.channel if candidate.source == SOURCE_OPEN else 0,
            reference=record.reference_time,
            length=settings.length,
            pre_used=record.pre_used,
            samples=samples,
            status=status,
            instance_id=self.instance_id,
        )
        packet = WavePacket(record, capture, channel, list(words))
        for act in self.realigns:
            period = self.timeline.sample_at(act)
            if not record.first - REALIGN_SPAN <= period <= record.end + REALIGN_SPAN - 1:
                continue
            low = max(period - REALIGN_SPAN, record.first) - record.first
            high = min(period + REALIGN_SPAN, record.last) - record.first
            packet.open_words |= {packets.WAVE_HEAD_WORDS + index // 2 for index in range(low, high + 1)}
        return packet

    def status(self, record: Record, channel: int) -> int:
        """INVALID, TEST_PATTERN, REALIGN, SETTINGS and TIME_SET of one capture channel."""
        result = self.results[channel]
        timeline = self.timeline
        first, end = record.first, record.end
        low, high = timeline.edge_of(first), timeline.edge_of(end) + 3
        bits = packets.WAVE_STATUS_BITS
        status = 0
        if not result.valid[first : end + 1].all():
            status |= 1 << bits["invalid"]
        lane = channel // NUM_SLOTS
        for pattern_lane, start, stop in self.pattern:
            if pattern_lane == lane and start <= high and stop > low:
                status |= 1 << bits["test_pattern"]
        for act in self.realigns:
            if first - REALIGN_SPAN <= timeline.sample_at(act) <= end + REALIGN_SPAN - 1:
                status |= 1 << bits["realign"]
        for (_, before, _, _), (sample, after, _, _) in zip(result.applied, result.applied[1:]):
            if after != before and first - SETTINGS_BEFORE <= sample <= end - 1:
                status |= 1 << bits["settings"]
        for sample, _ in self.scale.loads:
            if first < sample <= end:
                status |= 1 << bits["time_set"]
        return status


# a ring word is read no earlier than the presentation of the word this many
# places before it, counting every word of the record's packets in order
READ_AHEAD = 8


def _presentation_bounds(record: Record, departures) -> list:
    """(place, earliest and latest presentation cycle) of every word of the record's sent packets."""
    ends = sorted(packet.last_cycle for packet in departures)
    bounds = []
    for packet in record.packets:
        seen = packet.observed
        if seen is None:
            break
        before = [end for end in ends if end < seen.first_cycle]
        size = len(seen.words)
        for index in range(size):
            low = max(record.ready_low, before[-1] + 1 if before else 0) if index == 0 else seen.first_cycle + index
            bounds.append((packet, index, low, seen.last_cycle - (size - 1 - index)))
    return bounds


def _apply_flips(result: Snapshots, flips, departures, timeline, notes: list) -> None:
    """Upsets of ring words that the readout of a sent packet finds.

    A flip made before the fill writes its word is written over, and the
    ring is frozen by the ready point at the latest. The read of a word comes
    after the record is ready, before the word is presented and not before
    the word eight places earlier has been presented, so a flip that lands
    after M(e) + 40 and no later than the earliest presentation of that
    earlier word is found, and one after the word's own presentation is not.
    Anything in between the specification leaves open, and the model takes
    no side.
    """
    flipped = {}
    placed = {}
    for cycle, address, pattern in flips:
        capture, word = divmod(address, RING_REGION)
        for record in result.records:
            if id(record) not in placed:
                placed[id(record)] = _presentation_bounds(record, departures)
            bounds = placed[id(record)]
            for place, (packet, position, low, high) in enumerate(bounds):
                index = position - packets.WAVE_HEAD_WORDS
                if packet.capture != capture or not 0 <= index < record.settings.length // 2:
                    continue
                if (word - (record.first >> 1)) % RING_REGION != index:
                    continue
                if cycle <= timeline.edge_of(record.first + 2 * index):
                    continue
                if cycle > high:
                    continue
                if cycle <= record.ready_high:
                    notes.append(f"ring word {address} flipped at cycle {cycle}, before record {record.sequence} is surely frozen")
                elif place < READ_AHEAD or cycle > bounds[place - READ_AHEAD][2]:
                    notes.append(f"ring word {address} flipped at cycle {cycle}, which record {record.sequence} may have read before")
                elif position in packet.open_words:
                    notes.append(f"ring word {address} flipped at cycle {cycle} holds samples the specification leaves open")
                else:
                    key = (id(packet), position)
                    flipped[key] = (packet, position, flipped.get(key, (None, None, 0))[2] ^ pattern)
                    result.cases.add("a ring word flipped before its read")
    for packet, position, pattern in flipped.values():
        value, kind = spectra.decode(spectra.encode(packet.words[position]) ^ pattern)
        if kind == 0:
            continue
        packet.errors.append((position, kind))
        if kind == 2:
            packet.words[position] = 0
            packet.words[-1] |= 1 << packets.WAVE_STATUS_BITS["uncorrectable"]
            result.cases.add("an uncorrectable ring word")
        else:
            packet.words[position] = value
            packet.words[-1] |= 1 << packets.WAVE_STATUS_BITS["corrected"]
            result.cases.add("a corrected ring word")


def predict(results, timeline, scale, system_changes, commands, bursts, departures, stream, pattern, realigns, flips, instance_id: int, samples: int, notes: list) -> Snapshots:
    """Every waveform packet of one reset epoch in stream order, with the counts of the candidates."""
    context = Context(results, timeline, scale, system_changes, departures, stream, pattern, realigns, instance_id, notes)
    tapped = set()
    for _, system in system_changes:
        tapped |= {channel for _, channel in system.snap.enabled()}
    for channel in sorted(tapped):
        if results[channel].x is None:
            notes.append(f"channel {channel} is captured but its taps were not kept")
            return Snapshots()
        context.shifts[channel] = energy_shifts(results[channel], len(results[channel].valid))
    unit = _Unit(context)
    armings = sorted(cycle for cycle, data, _ in commands if data & (config.CMD_SNAP_ARM | config.CMD_SNAP_ABORT))
    index = 0
    for candidate in candidates(results, timeline, commands, bursts, samples):
        cycle = timeline.edge_of(candidate.decision)
        # a command acting up to two cycles into the period gives it its settings
        while index < len(armings) and armings[index] + COMMAND_ACT <= cycle + DECISION_SETTINGS:
            unit.command(armings[index])
            index += 1
        unit.decide(candidate)
    for cycle in armings[index:]:
        unit.command(cycle)
    unit.advance(NEVER)
    # an arming still under way drops a record accepted before its fill start
    unit.take_armings(NEVER)
    result = unit.result
    result.extra = unit.extra
    # a record that was not dropped before it was ready shows as sending from then
    for record in result.records:
        if record.dropped > record.ready_low:
            result.states.append((record.ready_low, min(record.ready_high, record.dropped), "sending"))
    result.states.sort(key=lambda change: (change[0], change[1]))
    # the held record's packets that the run did not show
    for record in result.records:
        if record.dropped == NEVER:
            result.packets += [packet for packet in record.packets if packet.observed is None]
    _apply_flips(result, flips, departures, timeline, notes)
    return result
