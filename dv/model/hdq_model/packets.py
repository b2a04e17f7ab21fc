"""Stream packets: encode and decode the event, time, engineering and spectrum packets word by word."""

from __future__ import annotations

from dataclasses import dataclass, field

NUM_CHANNELS = 16
COUNTER_NAMES = (
    "flux",
    "lost",
    "sent",
    "resident",
    "live",
    "normal",
    "ultrawide",
    "saturated",
    "pileup",
    "merged",
    "vetoed",
)

CLASS_NORMAL = 0
CLASS_ULTRAWIDE = 1
CLASS_SATURATED = 2
CLASS_NAMES = {CLASS_NORMAL: "NORMAL", CLASS_ULTRAWIDE: "ULTRAWIDE", CLASS_SATURATED: "SATURATED"}

TYPE_CARRY = 0
TYPE_PPS = 1
TYPE_UTC = 2
TYPE_ENG = 3
TYPE_SPEC = 4
TYPE_BURST = 5
TYPE_WAVE = 6
TIME_TYPES = (TYPE_CARRY, TYPE_PPS, TYPE_UTC, TYPE_BURST)
# kinds of the packets that pass the time packet FIFO
TIME_KINDS = ("carry", "pps", "utc", "burst")

ENG_WORDS = 189
ENG_COUNTER_WORD = 3
ENG_BASELINE_WORD = ENG_COUNTER_WORD + NUM_CHANNELS * len(COUNTER_NAMES)
ENG_STATUS_WORD = ENG_BASELINE_WORD + NUM_CHANNELS // 2
ENG_ERROR_WORD = ENG_STATUS_WORD + 1

SPEC_BINS = 512
SPEC_HEAD_WORDS = 4
SPEC_WORDS = SPEC_HEAD_WORDS + SPEC_BINS + 1
SPEC_STATUS_BITS = {"extended": 2, "uncorrectable": 1, "settings": 0}

WAVE_HEAD_WORDS = 4
WAVE_MAX_WORDS = WAVE_HEAD_WORDS + 512 + 1
WAVE_STATUS_BITS = {"corrected": 0, "uncorrectable": 1, "invalid": 2, "test_pattern": 3, "realign": 4, "settings": 5, "time_set": 6}
WAVE_SOURCES = ("open", "force", "burst")

FLAG_BITS = {"piled_up": 22, "paired": 21, "gain_low": 20, "veto": 19, "no_cfd": 18, "forced": 17}
MASK24 = (1 << 24) - 1
MASK32 = (1 << 32) - 1


def _bits(word: int, msb: int, lsb: int) -> int:
    return (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def compress_energy(energy: int) -> int:
    if energy < 8:
        return energy
    msb = energy.bit_length() - 1
    return ((msb - 2) << 3) | ((energy >> (msb - 3)) & 7)


def expand_energy(code: int) -> int:
    exponent, mantissa = code >> 3, code & 7
    if exponent == 0:
        return mantissa
    return (8 + mantissa) << (exponent - 1)


def duration_field(duration: int) -> int:
    return min(duration >> 4, 1023)


@dataclass(frozen=True)
class Event:
    channel: int
    event_class: int
    time: int
    fraction: int = 0
    energy: int = 0
    duration: int = 0
    piled_up: bool = False
    paired: bool = False
    gain_low: bool = False
    veto: bool = False
    no_cfd: bool = True
    forced: bool = False

    def payload(self) -> int:
        if self.event_class == CLASS_NORMAL:
            return self.energy & 0xFFFF
        return (compress_energy(self.energy) << 10) | duration_field(self.duration)

    def key(self) -> tuple:
        """The fields that the stream carries, for comparison."""
        return (
            self.channel,
            self.event_class,
            self.time & ((1 << 28) - 1),
            self.fraction,
            self.payload(),
            self.piled_up,
            self.paired,
            self.gain_low,
            self.veto,
            self.no_cfd,
            self.forced,
        )


@dataclass(frozen=True)
class Packet:
    kind: str
    words: tuple[int, ...]
    instance_id: int
    fields: dict = field(default_factory=dict, compare=False)
    first_cycle: int = -1
    last_cycle: int = -1


def encode_event(event: Event, instance_id: int) -> tuple[int, int]:
    word0 = (1 << 31) | (instance_id << 29) | (event.channel << 25) | (event.event_class << 23) | event.payload()
    for name, bit in FLAG_BITS.items():
        if getattr(event, name):
            word0 |= 1 << bit
    word1 = ((event.time & ((1 << 28) - 1)) << 4) | event.fraction
    return word0, word1


def _header(packet_type: int, instance_id: int, low: int) -> int:
    return (instance_id << 29) | (packet_type << 26) | low


def encode_carry(stime: int, load: bool, instance_id: int) -> tuple[int]:
    return (_header(TYPE_CARRY, instance_id, (int(load) << 25) | (stime & MASK24)),)


def encode_pps(stime: int, ptime: int, fraction: int, period: int, instance_id: int) -> tuple[int, int, int]:
    return (_header(TYPE_PPS, instance_id, stime & MASK24), ((ptime & MASK24) << 4) | fraction, period & MASK32)


def encode_utc(stime: int, ptime: int, fraction: int, utc_word: int, instance_id: int) -> tuple[int, int, int]:
    return (_header(TYPE_UTC, instance_id, stime & MASK24), ((ptime & MASK24) << 4) | fraction, utc_word & MASK32)


def encode_burst(stime: int, ptime: int, fraction: int, number: int, level: int, range_index: int, instances: int, instance_id: int) -> tuple[int, int, int]:
    fields = (number & 0xFF) | (level & 0xF) << 8 | (range_index & 0x3) << 12 | (instances & 0xF) << 16
    return (_header(TYPE_BURST, instance_id, stime & MASK24), ((ptime & MASK24) << 4) | fraction, fields)


def encode_engineering(
    sequence: int,
    stime: int,
    ptime: int,
    counters: list[dict[str, int]],
    baselines: list[int],
    free_entries: int,
    align_error: int,
    lane_locked: int,
    error_counts: int,
    instance_id: int,
) -> tuple[int, ...]:
    words = [_header(TYPE_ENG, instance_id, sequence & 0xFFFF), stime & MASK24, (ptime & MASK24) << 4]
    for channel in range(NUM_CHANNELS):
        words.extend(counters[channel][name] & MASK32 for name in COUNTER_NAMES)
    for pair in range(NUM_CHANNELS // 2):
        words.append(((baselines[2 * pair + 1] & 0xFFFF) << 16) | (baselines[2 * pair] & 0xFFFF))
    words.append(((free_entries & 0xFFFF) << 16) | ((align_error & 0xF) << 4) | (lane_locked & 0xF))
    words.append(error_counts & MASK32)
    return tuple(words)


def encode_spectrum(
    channel: int,
    start: int,
    length: int,
    live: int,
    bins,
    sequence: int,
    extended: bool,
    uncorrectable: bool,
    settings: bool,
    instance_id: int,
) -> tuple[int, ...]:
    header = _header(TYPE_SPEC, instance_id, (channel & 0xF) << 16 | (start >> 32) & 0xFFFF)
    status = (sequence & 0xFFFF) << 16 | int(extended) << 2 | int(uncorrectable) << 1 | int(settings)
    words = [header, start & MASK32, min(length, MASK32), live & MASK32]
    words.extend(min(count, MASK32) for count in bins)
    words.append(status)
    return tuple(words)


def waveform_words(length: int) -> int:
    return WAVE_HEAD_WORDS + length // 2 + 1


def encode_waveform(
    source: int,
    tap: int,
    capture: int,
    channel: int,
    sequence: int,
    number: int,
    opener: int,
    reference: int,
    length: int,
    pre_used: int,
    samples,
    status: int,
    instance_id: int,
) -> tuple[int, ...]:
    """Header, reference time, LENGTH and PRE used, two 16-bit sample words a word, status."""
    header = _header(TYPE_WAVE, instance_id, (source & 3) << 24 | (tap & 3) << 22 | (capture & 3) << 20 | (channel & 0xF) << 16 | sequence & 0xFFFF)
    words = [header, (number & 0xFF) << 20 | (opener & 0xF) << 16 | (reference >> 32) & 0xFFFF, reference & MASK32, (length & 0x7FF) << 16 | pre_used & 0x3FF]
    for index in range(0, len(samples), 2):
        words.append((samples[index] & 0xFFFF) | (samples[index + 1] & 0xFFFF) << 16)
    words.append(status)
    return tuple(words)


def _signed16(value: int) -> int:
    return value - 0x10000 if value & 0x8000 else value


class DecodeError(ValueError):
    pass


def decode_packet(words: tuple[int, ...] | list[int], first_cycle: int = -1, last_cycle: int = -1) -> Packet:
    """Decode one packet (all its words up to TLAST); a malformed packet raises DecodeError."""
    words = tuple(int(word) & MASK32 for word in words)
    if not words:
        raise DecodeError("empty packet")
    head = words[0]
    instance_id = _bits(head, 30, 29)

    if head >> 31:
        if len(words) != 2:
            raise DecodeError(f"event packet of {len(words)} words")
        event_class = _bits(head, 24, 23)
        if event_class not in CLASS_NAMES:
            raise DecodeError(f"event class {event_class}")
        payload = _bits(head, 16, 0)
        if event_class == CLASS_NORMAL:
            if payload >> 16:
                raise DecodeError("bit 16 set in a NORMAL payload")
            energy, duration = payload, 0
        else:
            energy, duration = expand_energy(payload >> 10), (payload & 1023) << 4
        flags = {name: bool((head >> bit) & 1) for name, bit in FLAG_BITS.items()}
        event = Event(
            channel=_bits(head, 28, 25),
            event_class=event_class,
            time=_bits(words[1], 31, 4),
            fraction=_bits(words[1], 3, 0),
            energy=energy,
            duration=duration,
            **flags,
        )
        fields = {"event": event, "payload": payload}
        return Packet("event", words, instance_id, fields, first_cycle, last_cycle)

    packet_type = _bits(head, 28, 26)
    if packet_type == TYPE_WAVE:
        return _decode_waveform(words, instance_id, first_cycle, last_cycle)
    expected_length = {TYPE_CARRY: 1, TYPE_PPS: 3, TYPE_UTC: 3, TYPE_BURST: 3, TYPE_ENG: ENG_WORDS, TYPE_SPEC: SPEC_WORDS}.get(packet_type)
    if expected_length is None:
        raise DecodeError(f"packet type {packet_type}")
    if len(words) != expected_length:
        raise DecodeError(f"type {packet_type} packet of {len(words)} words, expected {expected_length}")

    if packet_type == TYPE_CARRY:
        fields = {"stime": _bits(head, 23, 0), "load": bool(_bits(head, 25, 25))}
        return Packet("carry", words, instance_id, fields, first_cycle, last_cycle)
    if packet_type in (TYPE_PPS, TYPE_UTC, TYPE_BURST):
        fields = {"stime": _bits(head, 23, 0), "ptime": _bits(words[1], 27, 4), "fraction": _bits(words[1], 3, 0)}
        if _bits(words[1], 31, 28):
            raise DecodeError("time word 1 bits 31:28 not zero")
        if packet_type == TYPE_BURST:
            fields.update(number=_bits(words[2], 7, 0), level=_bits(words[2], 11, 8), range_index=_bits(words[2], 13, 12), instances=_bits(words[2], 19, 16))
            return Packet("burst", words, instance_id, fields, first_cycle, last_cycle)
        if packet_type == TYPE_PPS:
            fields["period"] = words[2]
            return Packet("pps", words, instance_id, fields, first_cycle, last_cycle)
        fields["utc_word"] = words[2]
        return Packet("utc", words, instance_id, fields, first_cycle, last_cycle)

    if packet_type == TYPE_SPEC:
        status = words[-1]
        fields = {
            "channel": _bits(head, 19, 16),
            "start": _bits(head, 15, 0) << 32 | words[1],
            "length": words[2],
            "live": words[3],
            "bins": words[SPEC_HEAD_WORDS:-1],
            "sequence": _bits(status, 31, 16),
        }
        fields.update({name: bool((status >> bit) & 1) for name, bit in SPEC_STATUS_BITS.items()})
        return Packet("spectrum", words, instance_id, fields, first_cycle, last_cycle)

    counters = []
    for channel in range(NUM_CHANNELS):
        base = ENG_COUNTER_WORD + channel * len(COUNTER_NAMES)
        counters.append(dict(zip(COUNTER_NAMES, words[base : base + len(COUNTER_NAMES)])))
    baselines = []
    for word in words[ENG_BASELINE_WORD:ENG_STATUS_WORD]:
        baselines += [_signed16(word & 0xFFFF), _signed16(word >> 16)]
    status = words[ENG_STATUS_WORD]
    fields = {
        "sequence": _bits(head, 15, 0),
        "stime": _bits(words[1], 23, 0),
        "ptime": _bits(words[2], 27, 4),
        "counters": counters,
        "baselines": baselines,
        "free_entries": status >> 16,
        "align_error": _bits(status, 7, 4),
        "lane_locked": _bits(status, 3, 0),
        "error_counts": words[ENG_ERROR_WORD],
    }
    return Packet("eng", words, instance_id, fields, first_cycle, last_cycle)


def _decode_waveform(words, instance_id, first_cycle, last_cycle) -> Packet:
    if len(words) < WAVE_HEAD_WORDS + 2:
        raise DecodeError(f"waveform packet of {len(words)} words")
    head = words[0]
    length = _bits(words[3], 26, 16)
    if len(words) != waveform_words(length):
        raise DecodeError(f"waveform packet of {len(words)} words with LENGTH {length}")
    samples = []
    for word in words[WAVE_HEAD_WORDS:-1]:
        samples += [word & 0xFFFF, word >> 16]
    status = words[-1]
    fields = {
        "source": _bits(head, 25, 24),
        "tap": _bits(head, 23, 22),
        "capture": _bits(head, 21, 20),
        "channel": _bits(head, 19, 16),
        "sequence": _bits(head, 15, 0),
        "number": _bits(words[1], 27, 20),
        "opener": _bits(words[1], 19, 16),
        "reference": _bits(words[1], 15, 0) << 32 | words[2],
        "length": length,
        "pre_used": _bits(words[3], 9, 0),
        "samples": samples,
        "status": status,
    }
    fields.update({name: bool(status >> bit & 1) for name, bit in WAVE_STATUS_BITS.items()})
    return Packet("waveform", words, instance_id, fields, first_cycle, last_cycle)


def read_packet_log(path) -> list[Packet]:
    """Read the stream monitor's log: "first_cycle last_cycle words data..." per packet."""
    packets = []
    with open(path) as log:
        for number, line in enumerate(log, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split()
            first, last, count = int(parts[0]), int(parts[1]), int(parts[2])
            words = [int(word, 16) for word in parts[3:]]
            if len(words) != count:
                raise DecodeError(f"{path}:{number}: {count} words announced, {len(words)} found")
            packets.append(decode_packet(words, first, last))
    return packets
