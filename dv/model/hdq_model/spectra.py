"""Energy spectra: integrations on the millisecond grid, bank errors and the spectrum packets."""

from __future__ import annotations

from bisect import bisect_left
from dataclasses import dataclass, field

from . import packets
from .channel import NEVER

NUM_CHANNELS = 16
NUM_SLOTS = 4
SAMPLES_PER_MS = 112_500
BINS = 512
NORMAL_BINS = BINS - 4
BIN_UNDERFLOW = 0
BIN_OVERFLOW = BINS - 3
BIN_ULTRAWIDE = BINS - 2
BIN_SATURATED = BINS - 1
COUNT_MAX = (1 << 32) - 1
SEQUENCE_MASK = 0xFFFF
COUNTER_MAX = 0xFFFF

# Port timing of the specification, in cycles
SWAP_DELAY = 33  # swap of the boundary at sample n in cycle M(n) + 33
ADMISSION_DELAY = 33  # a take at sample n counts like a report admitted at M(n) + s + 33
BANK_FREE_DELAY = 2052  # a bank is free this long after its readout's last word, or after an enable
DETECTION_DELAY = 16  # SPEC_ERRORS shows a detection within this many cycles

# The specification gives no latency from a report's admission to its bank
# read, so a read is matched to the one counted report of its bin admitted up
# to this many cycles before it. Reports of one channel are at least 64
# cycles apart, which keeps the match unique.
ACCUMULATION_READ_WINDOW = 40
# SPEC_OVERRUNS has no stated delay after the swap cycle, so a read this
# close to a deferred boundary may show it either way.
OVERRUN_DOUBT = 16


def bin_of(event_class: int, energy: int, offset: int, shift: int) -> int:
    if event_class == packets.CLASS_ULTRAWIDE:
        return BIN_ULTRAWIDE
    if event_class == packets.CLASS_SATURATED:
        return BIN_SATURATED
    if energy < offset:
        return BIN_UNDERFLOW
    value = (energy - offset) >> shift
    return 1 + value if value < NORMAL_BINS else BIN_OVERFLOW


@dataclass
class Integration:
    sequence: int
    open_sample: int
    open_cycle: int
    period: int
    mask: int
    bin_map: tuple
    start: int
    close_sample: int = NEVER
    close_cycle: int = NEVER
    extended: bool = False
    settings: int = 0
    uncorrectable: int = 0
    # cycle the last word of its readout was accepted, and the cycle its bank is free from
    last_cycle: int = NEVER
    free_cycle: int = NEVER
    # per channel: the admission cycles of the counted reports, by bin
    reports: dict = field(default_factory=dict)
    # per (channel, bin): index of the last report that restarted the bin after a double error
    restarts: dict = field(default_factory=dict)
    # (channel, bin) that the readout found uncorrectable and sends as 0
    zeroed: set = field(default_factory=set)

    @property
    def bank(self) -> int:
        return self.sequence & 1

    @property
    def closed(self) -> bool:
        return self.close_cycle != NEVER

    def channels(self) -> list[int]:
        return [channel for channel in range(NUM_CHANNELS) if self.mask >> channel & 1]


@dataclass
class SpectrumPacket:
    integration: Integration
    channel: int
    words: tuple
    flux: int


@dataclass
class Clear:
    """A clear pass over one bank: from `start` it may write any word, and by `end` it has written all."""

    bank: int
    start: int
    end: int


@dataclass
class Spectra:
    integrations: list = field(default_factory=list)
    packets: list = field(default_factory=list)
    # swap cycles of the deferred boundaries
    overruns: list = field(default_factory=list)
    # (read cycle, bits) of every flipped bank word that a read found
    errors: list = field(default_factory=list)
    clears: list = field(default_factory=list)
    word_cycles: float = 1.0


def _settings_at(changes, cycle: int):
    current = changes[0][1]
    for start, settings in changes:
        if start <= cycle:
            current = settings
    return current


def _enable_rises(changes) -> list[int]:
    """Cycles at which the active SPEC_CTRL.ENABLE goes from 0 to 1."""
    rises = []
    previous = changes[0][1].spec_enable
    for start, settings in changes[1:]:
        if settings.spec_enable and not previous:
            rises.append(start)
        previous = settings.spec_enable
    return rises


def _windows(timeline, scale, system_changes, departures, run_end, samples_per_ms, notes) -> Spectra:
    """Open and close every integration on the boundaries, with deferrals and the enable clears.

    The cycle a readout ends is that of the observed packet at its place in
    the stream, so a readout the stream has not finished keeps its bank busy
    to the end of the run.
    """
    spectra = Spectra()
    rises = _enable_rises(system_changes)
    sent = sorted(packet.last_cycle for packet in departures if packet.kind == "spectrum")
    taken = 0
    current = None
    previous = None
    idle_since = -1
    sequence = 0
    due = 0
    boundary = 0
    while True:
        sample = boundary * samples_per_ms
        swap = timeline.edge_of(sample) + SWAP_DELAY
        if swap > run_end:
            break
        settings = _settings_at(system_changes, swap)
        boundary += 1
        opens = False

        # close or defer the open integration
        if current is not None:
            if boundary - 1 != due:
                continue
            if previous is not None and previous.free_cycle > swap:
                current.extended = True
                spectra.overruns.append(swap)
                due += current.period
                continue
            current.close_sample, current.close_cycle = sample, swap
            count = bin(current.mask).count("1")
            if count == 0:
                current.last_cycle, current.free_cycle = swap, swap + BANK_FREE_DELAY
            elif taken + count <= len(sent):
                taken += count
                current.last_cycle = sent[taken - 1]
                current.free_cycle = current.last_cycle + BANK_FREE_DELAY
            spectra.clears.append(Clear(current.bank, current.last_cycle, current.free_cycle))
            previous, current = current, None
            opens = settings.spec_enable
            if not opens:
                idle_since = swap

        # open after an enable and its clear
        else:
            waiting = [rise for rise in rises if idle_since < rise <= swap]
            if not waiting:
                continue
            if waiting[-1] + BANK_FREE_DELAY > swap:
                if waiting[0] + BANK_FREE_DELAY <= swap and settings.spec_enable:
                    notes.append(f"SPEC_CTRL.ENABLE went to 0 and back to 1 at cycle {waiting[-1]}, after the enable of cycle {waiting[0]} and before its boundary at {swap}, and the specification does not say which enable the boundary waits for")
                continue
            rise = waiting[-1]
            if not settings.spec_enable:
                idle_since = swap
                continue
            opens = True
            for bank in (0, 1):
                if previous is None or previous.bank != bank or previous.free_cycle <= rise:
                    spectra.clears.append(Clear(bank, rise, rise + BANK_FREE_DELAY))

        if opens:
            current = Integration(
                sequence=sequence,
                open_sample=sample,
                open_cycle=swap,
                period=settings.spec_period_ms,
                mask=settings.spec_mask,
                bin_map=settings.spec_bins,
                start=scale.count(sample),
            )
            sequence += 1
            spectra.integrations.append(current)
            due = boundary - 1 + current.period
    return spectra


def _count_reports(spectra: Spectra, reports) -> None:
    counted = sorted((report for report in reports if not report.absorbed and not report.discarded), key=lambda report: report.cycle)
    cycles = [report.cycle for report in counted]
    for integration in spectra.integrations:
        if not integration.closed:
            continue
        low, high = bisect_left(cycles, integration.open_cycle), bisect_left(cycles, integration.close_cycle)
        for report in counted[low:high]:
            channel = report.channel
            if not integration.mask >> channel & 1:
                continue
            offset, shift = integration.bin_map[channel]
            where = bin_of(report.event.event_class, report.event.energy, offset, shift)
            integration.reports.setdefault(channel, {}).setdefault(where, []).append(report.cycle)


def _holder(spectra: Spectra, cycle: int):
    """The integration whose flips a cycle's reports and takes land in."""
    for integration in spectra.integrations:
        if integration.open_cycle <= cycle < integration.close_cycle:
            return integration
    return None


def _flag_settings(spectra: Spectra, channels, timeline) -> None:
    """SETTINGS of the integration a report at the take's sample would count in."""
    for result in channels:
        slot = result.channel % NUM_SLOTS
        for (_, before, _, _), (sample, after, _, _) in zip(result.applied, result.applied[1:]):
            if after == before:
                continue
            integration = _holder(spectra, timeline.edge_of(sample, slot) + ADMISSION_DELAY)
            if integration is not None:
                integration.settings |= 1 << result.channel


def _bank_flips(spectra: Spectra, flips, reads, notes: list) -> None:
    """Find the read that consumes every flipped bank word, and what it does to the counts.

    A flip is consumed by the first read of its word at or after it, unless a
    clear writes the word first. A clear that was running at the flip may
    have passed the word before it, so that case is left undecided.
    """
    reads = sorted(reads)
    found = {}
    for flip_cycle, lane, bank, bits, address in sorted(flips):
        read = next((cycle for cycle, read_lane, read_bank, read_address in reads if (read_lane, read_bank, read_address) == (lane, bank, address) and cycle >= flip_cycle), NEVER)
        where = f"lane {lane} bank {bank} word {address} flipped at cycle {flip_cycle}"
        if bits not in (1, 2):
            notes.append(f"{where} has {bits} flipped bits, which the model does not cover")
            continue
        if read == NEVER:
            continue
        if any(clear.bank == bank and flip_cycle < clear.start and clear.end <= read for clear in spectra.clears):
            continue
        if any(clear.bank == bank and clear.start <= flip_cycle < clear.end for clear in spectra.clears):
            notes.append(f"{where} lies in a clear pass, which may have written it before or after")
            continue
        # two flips that one read finds may hit the same bit or two bits of one word
        key = (read, lane, bank, address)
        if key in found:
            notes.append(f"{where} is read at cycle {read} together with the flip of cycle {found[key]}")
            continue
        found[key] = flip_cycle
        _consume(spectra, read, lane, bank, bits, address, where, notes)


def _consume(spectra: Spectra, read: int, lane: int, bank: int, bits: int, address: int, where: str, notes: list) -> None:
    slot, where_bin = divmod(address, BINS)
    channel = NUM_SLOTS * lane + slot
    holder = next((item for item in spectra.integrations if item.bank == bank and item.open_cycle <= read < item.free_cycle), None)
    if holder is None or slot >= NUM_SLOTS:
        notes.append(f"{where} is read at cycle {read}, when its bank holds no integration")
        return
    cycles = holder.reports.get(channel, {}).get(where_bin, [])
    matched = [index for index, cycle in enumerate(cycles) if read - ACCUMULATION_READ_WINDOW <= cycle <= read]
    if len(matched) > 1:
        notes.append(f"{where} is read at cycle {read}, which {len(matched)} reports could have made")
        return
    if matched and read >= holder.close_cycle:
        notes.append(f"{where} is read at cycle {read}, after the swap, by a late increment or by the readout")
        return
    spectra.errors.append((read, bits))
    if matched:
        if bits == 2:
            key = (channel, where_bin)
            holder.restarts[key] = max(holder.restarts.get(key, -1), matched[0])
            holder.uncorrectable |= 1 << channel
        return
    if read < holder.close_cycle:
        notes.append(f"{where} is read at cycle {read} by the accumulation, and no report of that bin was admitted just before")
        return
    if not holder.mask >> channel & 1 or read > holder.last_cycle:
        notes.append(f"{where} is read at cycle {read}, which is not a read of the readout of integration {holder.sequence}")
        return
    if bits == 2:
        holder.zeroed.add((channel, where_bin))
        holder.uncorrectable |= 1 << channel


def _live_over(live_sums, channel: int, low: int, high: int) -> int:
    cumulative = live_sums[channel]
    high = min(high, len(cumulative) - 1)
    low = min(low, high)
    return int(cumulative[high] - cumulative[low]) & COUNT_MAX


def _packets(spectra: Spectra, live_sums, instance_id: int) -> None:
    for integration in spectra.integrations:
        if not integration.closed:
            continue
        for channel in integration.channels():
            counts = [0] * BINS
            flux = 0
            for where, cycles in integration.reports.get(channel, {}).items():
                flux += len(cycles)
                # a restart by the report at index j leaves that report and those after it
                counts[where] = len(cycles) - integration.restarts.get((channel, where), 0)
            for zero_channel, where in integration.zeroed:
                if zero_channel == channel:
                    counts[where] = 0
            words = packets.encode_spectrum(
                channel=channel,
                start=integration.start,
                length=integration.close_sample - integration.open_sample,
                live=_live_over(live_sums, channel, integration.open_sample, integration.close_sample),
                bins=counts,
                sequence=integration.sequence & SEQUENCE_MASK,
                extended=integration.extended,
                uncorrectable=bool(integration.uncorrectable >> channel & 1),
                settings=bool(integration.settings >> channel & 1),
                instance_id=instance_id,
            )
            spectra.packets.append(SpectrumPacket(integration, channel, words, flux))


def predict(reports, channels, live_sums, timeline, scale, system_changes, departures, flips, flip_reads, run_end: int, instance_id: int, notes: list, samples_per_ms: int = SAMPLES_PER_MS) -> Spectra:
    """Every spectrum packet of one reset epoch, in stream order, with the overruns and bank errors.

    `live_sums` holds, per channel, the live samples before each sample index
    (a cumulative sum with a leading 0).
    """
    spectra = _windows(timeline, scale, system_changes, departures, run_end, samples_per_ms, notes)
    _count_reports(spectra, reports)
    _flag_settings(spectra, channels, timeline)
    _bank_flips(spectra, flips, flip_reads, notes)
    _packets(spectra, live_sums, instance_id)
    return spectra


def counter_range(cycles, seen_at: int, delay: int) -> tuple[int, int]:
    """Least and most a saturating 16-bit counter can show when read at `seen_at`."""
    low = sum(1 for cycle in cycles if cycle + delay <= seen_at)
    high = sum(1 for cycle in cycles if cycle <= seen_at)
    return min(low, COUNTER_MAX), min(high, COUNTER_MAX)
