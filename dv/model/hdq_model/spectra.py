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

# Bank word timing of the specification. Cycle 0 of the 8-cycle accumulation
# frame is the second edge after the reset release edge, and slot s reads at
# frame cycle 2s, from the third cycle after admission on. The increment is
# written five cycles after its read, and a clear that starts in cycle c
# writes word a in cycle c + 3 + a.
FRAME_ORIGIN_DELAY = 2
FRAME_CYCLES = 8
ACCUMULATION_READ_DELAY = 3
ACCUMULATION_WRITE_DELAY = 5
CLEAR_WRITE_DELAY = 3

# Bank word code: 32 count bits, 6 check bits, and the parity of all 38 on top
COUNT_BITS = 32
CHECK_BITS = 6
CODE_LAST_POSITION = COUNT_BITS + CHECK_BITS
# SPEC_OVERRUNS counts a deferred swap within 16 cycles of its boundary, so a
# read this close to one may show it either way.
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
    # channels with a bin that a bit flip left other than its report count
    altered: int = 0
    # cycle the last word of its readout was accepted, and the cycle its bank is free from
    last_cycle: int = NEVER
    free_cycle: int = NEVER
    # per channel: the first and last handshake cycles of its packet on the stream
    sent: dict = field(default_factory=dict)
    # per channel: the admission cycles of the counted reports, by bin
    reports: dict = field(default_factory=dict)
    # per (channel, bin): the count its packet carries, for the bins with a bit flip
    counts: dict = field(default_factory=dict)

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
    # (read cycle, 1 corrected or 2 uncorrectable) of every read that found flipped bits
    errors: list = field(default_factory=list)
    # (cycle, what) of bank reads of flipped words that the testbench saw and the
    # specification does not place, or that it places and the testbench did not see
    misplaced: list = field(default_factory=list)
    clears: list = field(default_factory=list)
    word_cycles: float = 1.0
    # corner cases of the enable and the bank flips that the run reached, by name
    cases: set = field(default_factory=set)


def _settings_at(changes, cycle: int):
    current = changes[0][1]
    for start, settings in changes:
        if start <= cycle:
            current = settings
    return current


def _enable_edges(changes, value: bool) -> list[int]:
    """Cycles at which the active SPEC_CTRL.ENABLE takes the value from the other one."""
    edges = []
    previous = changes[0][1].spec_enable
    for start, settings in changes[1:]:
        if settings.spec_enable == value and previous != value:
            edges.append(start)
        previous = settings.spec_enable
    return edges


def _windows(timeline, scale, system_changes, departures, run_end, samples_per_ms, notes) -> Spectra:
    """Open and close every integration on the boundaries, with deferrals and the enable clears.

    The cycle a readout ends is that of the observed packet at its place in
    the stream, so a readout the stream has not finished keeps its bank busy
    to the end of the run.
    """
    spectra = Spectra()
    rises = _enable_edges(system_changes, True)
    sent = sorted((packet.last_cycle, packet.first_cycle) for packet in departures if packet.kind == "spectrum")
    taken = 0
    current = None
    previous = None
    idle_since = -1
    armed = None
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
                for channel, (last, first) in zip(current.channels(), sent[taken : taken + count]):
                    current.sent[channel] = (first, last)
                taken += count
                current.last_cycle = sent[taken - 1][0]
                current.free_cycle = current.last_cycle + BANK_FREE_DELAY
            spectra.clears.append(Clear(current.bank, current.last_cycle, current.free_cycle))
            previous, current = current, None
            opens = settings.spec_enable
            if not opens:
                idle_since = swap

        # open after an enable and its clear. The wait is timed from the enable that
        # started it, and ENABLE counts only in the swap cycles it meets.
        else:
            waiting = [rise for rise in rises if idle_since < rise <= swap]
            if not waiting:
                continue
            rise = waiting[0]
            if rise != armed:
                armed = rise
                _enable_clears(spectra, previous, rise)
            if rise + BANK_FREE_DELAY > swap:
                if not settings.spec_enable:
                    spectra.cases.add("ENABLE off at a boundary inside the clear of its wait")
                continue
            if not settings.spec_enable:
                spectra.cases.add("a wait ended by ENABLE off at a boundary")
                idle_since = swap
                continue
            opens = True
            if len(waiting) > 1:
                spectra.cases.add("ENABLE off and on again in a wait")
                if waiting[-1] + BANK_FREE_DELAY > swap:
                    spectra.cases.add("a wait opened within 2,052 cycles of its last enable")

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
    # a wait that the run ends in has cleared all the same
    if current is None:
        waiting = [rise for rise in rises if idle_since < rise <= run_end]
        if waiting and waiting[0] != armed:
            _enable_clears(spectra, previous, waiting[0])
    falls = _enable_edges(system_changes, False)
    for closed, opened in zip(spectra.integrations, spectra.integrations[1:]):
        if opened.open_cycle == closed.close_cycle and any(closed.open_cycle < fall < closed.close_cycle for fall in falls):
            spectra.cases.add("ENABLE off and on again inside an integration")
    return spectra


def _enable_clears(spectra: Spectra, previous, rise: int) -> None:
    """An enable clears every bank that no readout holds."""
    for bank in (0, 1):
        if previous is None or previous.bank != bank or previous.free_cycle <= rise:
            spectra.clears.append(Clear(bank, rise, rise + BANK_FREE_DELAY))
        else:
            spectra.cases.add("an enable during the last readout")


def _count_reports(spectra: Spectra, reports) -> None:
    """Admission cycles of the counted reports by channel and bin, the open integration's too."""
    counted = sorted((report for report in reports if not report.absorbed and not report.discarded), key=lambda report: report.cycle)
    cycles = [report.cycle for report in counted]
    for integration in spectra.integrations:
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


def _position(index: int) -> int:
    """Position of count bit `index` in the code: the integers from 3 up that are not powers of two."""
    position = 2
    for _ in range(index + 1):
        position += 1
        while position & (position - 1) == 0:
            position += 1
    return position


POSITIONS = tuple(_position(index) for index in range(COUNT_BITS))


def _check_of(count: int) -> int:
    check = 0
    for index, position in enumerate(POSITIONS):
        if count >> index & 1:
            check ^= position
    return check


def encode(count: int) -> int:
    """The 39-bit bank word of a count: parity, check bits, count."""
    check = _check_of(count)
    parity = bin(check).count("1") + bin(count).count("1") & 1
    return parity << CODE_LAST_POSITION | check << COUNT_BITS | count


def decode(word: int) -> tuple[int, int]:
    """Count and finding (0 none, 1 corrected, 2 uncorrectable) of a bank word as a read takes it."""
    count = word & COUNT_MAX
    syndrome = (word >> COUNT_BITS & (1 << CHECK_BITS) - 1) ^ _check_of(count)
    odd = bin(word).count("1") & 1
    if not odd:
        return count, 0 if syndrome == 0 else 2
    if syndrome > CODE_LAST_POSITION:
        return count, 2
    if syndrome in POSITIONS:
        count ^= 1 << POSITIONS.index(syndrome)
    return count, 1


def accumulation_read(admitted: int, slot: int, origin: int) -> int:
    """Cycle in which the increment of a report admitted in `admitted` reads its bank word."""
    first = admitted + ACCUMULATION_READ_DELAY
    return first + (origin + 2 * slot - first) % FRAME_CYCLES


def _bank_flips(spectra: Spectra, flips, reads, origin: int, notes: list) -> None:
    """Play every bank word that took a bit flip through its accesses, in cycle order.

    The increments and the clears come from the specification's timing. The
    readout's reads come from the testbench, which logs every read of a word
    flipped since its last write, and a readout that read the word before any
    flip sends the stored count.
    """
    flipped = {}
    for cycle, lane, bank, pattern, address in flips:
        flipped.setdefault((lane, bank, address), []).append((cycle, pattern))
    seen = {}
    for cycle, lane, bank, address in reads:
        seen.setdefault((lane, bank, address), set()).add(cycle)
    for key in sorted(set(flipped) | set(seen)):
        _play_word(spectra, key, flipped.get(key, []), seen.get(key, set()), origin, notes)


def _last_increment_write(integration: Integration, lane: int, origin: int) -> int:
    """Cycle of the last increment write into the integration's bank of one lane, or its swap cycle."""
    last = integration.close_cycle
    for slot in range(NUM_SLOTS):
        for cycles in integration.reports.get(NUM_SLOTS * lane + slot, {}).values():
            for admitted in cycles:
                last = max(last, accumulation_read(admitted, slot, origin) + ACCUMULATION_WRITE_DELAY)
    return last


def _readout_window(integration: Integration, lane: int, channel: int, where: int, origin: int):
    """Cycles (low, high, late) of the readout read of one bin.

    The read must come after the last increment write of the bank, so from
    `low` on, and before the bin's word is presented on the stream. Within a
    packet the stream moves a word at every handshake, so that word is
    presented in the cycle after the handshake of the word before it. The
    log gives the first and last handshake of each packet only, so the read
    is certainly early enough up to `high` and certainly late from `late` on,
    and the two meet when the packet ran without a stall.
    """
    low = _last_increment_write(integration, lane, origin) + 1
    if channel not in integration.sent:
        return low, NEVER, NEVER
    first, last = integration.sent[channel]
    word = packets.SPEC_HEAD_WORDS + where
    high = first + word - 1
    late = last - (packets.SPEC_WORDS - word) + 1
    return low, high, late


def _play_word(spectra: Spectra, key, flips, seen: set, origin: int, notes: list) -> None:
    lane, bank, address = key
    slot, where = divmod(address, BINS)
    channel = NUM_SLOTS * lane + slot
    name = f"lane {lane} bank {bank} word {address}"
    if slot >= NUM_SLOTS or not 0 <= lane < NUM_CHANNELS // NUM_SLOTS:
        notes.append(f"{name} lies outside the banks")
        return

    # Events as (cycle, order, kind, integration). A flip lands before the edge of
    # its cycle, so it goes ahead of an access in the same cycle.
    events = [(cycle, 0, "flip", pattern) for cycle, pattern in flips]
    increments = set()
    for integration in spectra.integrations:
        if integration.bank != bank:
            continue
        for admitted in integration.reports.get(channel, {}).get(where, []):
            read = accumulation_read(admitted, slot, origin)
            increments.add(read)
            events.append((read, 1, "increment", integration))
            events.append((read + ACCUMULATION_WRITE_DELAY, 1, "write", integration))
        if integration.closed and integration.mask >> channel & 1:
            events.append((integration.last_cycle, 2, "sent", integration))
    for clear in spectra.clears:
        if clear.bank == bank:
            events.append((clear.start + CLEAR_WRITE_DELAY + address, 1, "clear", None))
    windows = {}
    for cycle in sorted(seen - increments):
        holder = next((item for item in spectra.integrations if item.bank == bank and item.closed and item.mask >> channel & 1 and item.close_cycle < cycle <= item.last_cycle), None)
        if holder is None:
            spectra.misplaced.append((cycle, f"read of flipped {name}, which is neither an increment nor a readout read"))
            continue
        if id(holder) in windows:
            spectra.misplaced.append((cycle, f"second readout read of flipped {name} for sequence {holder.sequence}"))
            continue
        low, high, late = windows[id(holder)] = _readout_window(holder, lane, channel, where, origin)
        if cycle < low:
            spectra.misplaced.append((cycle, f"readout read of flipped {name} before the last increment write of its bank (cycle {low - 1})"))
        elif cycle >= late:
            spectra.misplaced.append((cycle, f"readout read of flipped {name} after its word was presented on the stream (by cycle {late})"))
        elif cycle > high:
            spectra.misplaced.append((cycle, f"readout read of flipped {name} in cycles {high + 1} to {late - 1}, where a stall inside the packet hides whether its word was presented"))
        events.append((cycle, 1, "readout", holder))
    # A flip that is still unwritten when the readout may first read its word
    # must be found by that read, so the read must be logged.
    for integration in spectra.integrations:
        if integration.bank == bank and integration.closed and integration.mask >> channel & 1 and id(integration) not in windows and channel in integration.sent:
            windows[id(integration)] = None
            low, _, _ = _readout_window(integration, lane, channel, where, origin)
            events.append((low, 3, "window", integration))
    # a window opening goes after the accesses of its cycle
    events.sort(key=lambda event: (event[0], event[1]))

    count = None
    pattern = 0
    flips_since_write = 0
    flips_at_read = 0
    result = 0
    read_out = set()
    for cycle, _, kind, item in events:
        if kind == "flip":
            pattern ^= item
            flips_since_write += 1
            for clear in spectra.clears:
                if clear.bank == bank and clear.start <= cycle < clear.end:
                    written = clear.start + CLEAR_WRITE_DELAY + address
                    spectra.cases.add("a flip in a clear pass before its word" if cycle <= written else "a flip in a clear pass after its word")
        elif kind == "window":
            if flips_since_write and count is not None:
                spectra.misplaced.append((cycle, f"flipped {name} not read by the readout of sequence {item.sequence}, which may read it from cycle {cycle} on"))
        elif kind in ("clear", "write"):
            if kind == "write" and flips_since_write > flips_at_read:
                spectra.cases.add("a flip between an increment's read and write")
            count = 0 if kind == "clear" else result
            pattern = 0
            flips_since_write = 0
        elif count is None:
            notes.append(f"{name} is read at cycle {cycle} before any clear has written it")
            return
        elif kind == "sent":
            if id(item) not in read_out:
                _set_count(item, channel, where, count)
        else:
            if flips_since_write and kind == "increment" and cycle not in seen:
                spectra.misplaced.append((cycle, f"increment read of flipped {name}, which the testbench did not see"))
            if flips_since_write and kind == "increment" and cycle >= item.close_cycle:
                spectra.cases.add("a flip found by an increment after the swap")
            if flips_since_write and kind == "readout" and any(item.close_cycle - 16 <= admitted < item.close_cycle for admitted in item.reports.get(channel, {}).get(where, [])):
                spectra.cases.add("a flip found by the readout after a late increment")
            if flips_since_write > 1:
                spectra.cases.add(f"two flips found by one {'increment' if kind == 'increment' else 'readout'} read")
                if pattern == 0:
                    spectra.cases.add("two flips that cancel")
                elif bin(pattern).count("1") > 2:
                    spectra.cases.add("three flipped bits")
            value, found = decode(encode(count) ^ pattern)
            if found:
                spectra.errors.append((cycle, found))
            if found == 2:
                item.uncorrectable |= 1 << channel
            if kind == "increment":
                result = 1 if found == 2 else min(value + 1, COUNT_MAX)
                flips_at_read = flips_since_write
            else:
                read_out.add(id(item))
                _set_count(item, channel, where, 0 if found == 2 else value)


def _set_count(integration: Integration, channel: int, where: int, count: int) -> None:
    integration.counts[(channel, where)] = count
    if count != len(integration.reports.get(channel, {}).get(where, [])):
        integration.altered |= 1 << channel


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
                counts[where] = len(cycles)
            for (count_channel, where), count in integration.counts.items():
                if count_channel == channel:
                    counts[where] = count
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


def predict(reports, channels, live_sums, timeline, scale, system_changes, departures, flips, flip_reads, run_end: int, instance_id: int, notes: list, samples_per_ms: int = SAMPLES_PER_MS, release: int = 0) -> Spectra:
    """Every spectrum packet of one reset epoch, in stream order, with the overruns and bank errors.

    `live_sums` holds, per channel, the live samples before each sample index
    (a cumulative sum with a leading 0). `flips` are (cycle, lane, bank,
    flipped bits, address) and `release` is the edge of the reset release.
    """
    spectra = _windows(timeline, scale, system_changes, departures, run_end, samples_per_ms, notes)
    _count_reports(spectra, reports)
    _flag_settings(spectra, channels, timeline)
    _bank_flips(spectra, flips, flip_reads, release + FRAME_ORIGIN_DELAY, notes)
    _packets(spectra, live_sums, instance_id)
    return spectra


def counter_range(cycles, seen_at: int, delay: int) -> tuple[int, int]:
    """Least and most a saturating 16-bit counter can show when read at `seen_at`."""
    low = sum(1 for cycle in cycles if cycle + delay <= seen_at)
    high = sum(1 for cycle in cycles if cycle <= seen_at)
    return min(low, COUNTER_MAX), min(high, COUNTER_MAX)
