"""Register map and settings: shadow, pending and active sets as APB writes leave them."""

from __future__ import annotations

from dataclasses import dataclass, field, replace

NUM_CHANNELS = 16
NUM_PAIRS = 8

MODE_BASELINE_SUB = 0
MODE_FIXED = 1

NUM_CAPTURES = 4
SNAP_OFF = 0
SNAP_SINGLE = 1
SNAP_CONTINUOUS = 2
TAP_RAW = 0
TAP_BASELINE_SUB = 1
TAP_FAST = 2
TAP_SHAPED = 3
SNAP_LENGTH_MAX = 1024
SNAP_PRE_MAX = 512


@dataclass(frozen=True)
class ChannelConfig:
    enable: bool = True
    mode: int = MODE_BASELINE_SUB
    invert: bool = False
    trim: int = 0
    thr_lo: int = 40
    thr_hi: int = 64
    rise: int = 32
    flat: int = 16
    pz_m: int = 0
    pz_shift: int = 0
    fast_shift: int = 2
    baseline_shift: int = 4
    baseline_slew: int = 16
    rise_qual: int = 12
    fall_qual: int = 12
    normal_deadtime: int = 450
    sat_holdoff: int = 7875
    max_duration: int = 15750
    peak_delay: int = 40
    pileup_guard: int = 8
    energy_shift: int = 6
    cfd_delay: int = 4
    cfd_fraction: int = 4
    cfd_window: int = 16
    cfd_arm: int = 512
    veto_window: int = 0

    PRE_TRIGGER = ("enable", "mode", "invert", "trim", "rise", "flat", "pz_m", "pz_shift", "fast_shift", "baseline_shift", "baseline_slew")

    def restarts_from(self, other: "ChannelConfig") -> bool:
        """A change of any setting used before the trigger restarts the channel."""
        return any(getattr(self, name) != getattr(other, name) for name in self.PRE_TRIGGER)


@dataclass(frozen=True)
class SnapConfig:
    """The SNAP_ registers that the snapshot unit takes when it arms."""

    # (channel, enable) of every capture channel
    captures: tuple[tuple[int, bool], ...] = tuple((capture, False) for capture in range(NUM_CAPTURES))
    mode: int = SNAP_OFF
    tap: int = 0
    burst: bool = False
    trig_mask: int = 0
    prescale: int = 1
    pre: int = 256
    length: int = 1024

    def enabled(self) -> list[tuple[int, int]]:
        """(capture channel, channel) of every enabled capture channel, in order."""
        return [(capture, channel) for capture, (channel, enable) in enumerate(self.captures) if enable]


@dataclass(frozen=True)
class SystemConfig:
    cpd_mask: int = 0
    veto_discard: bool = False
    pair_window: int = 4
    pairs: tuple[tuple[bool, int, int], ...] = ((False, 0, 0),) * NUM_PAIRS
    link_budget: int = 4500
    budget_burst: int = 64
    min_reserve: int = 16
    share: int = 256
    ramp: int = 6
    lfsr_seed: int = 0xACE1
    eng_period_ms: int = 1000
    spec_enable: bool = False
    spec_period_ms: int = 1000
    spec_mask: int = 0xFFFF
    spec_budget: int = 4500
    spec_burst: int = 1024
    # (OFFSET, SHIFT) of CH_SPEC for every channel
    spec_bins: tuple[tuple[int, int], ...] = ((0, 7),) * NUM_CHANNELS
    snap: SnapConfig = SnapConfig()
    wave_budget: int = 4500
    wave_burst: int = 1024


@dataclass(frozen=True)
class SettingSet:
    channels: tuple[ChannelConfig, ...] = (ChannelConfig(),) * NUM_CHANNELS
    system: SystemConfig = SystemConfig()


# register offsets
REG_CTRL = 0x008
REG_COMMIT = 0x00C
REG_CMD = 0x010
REG_STATUS = 0x014
REG_IRQ_STATUS = 0x01C
REG_IRQ_MASK = 0x020
REG_TIME_LOAD_HI = 0x024
REG_TIME_LOAD_LO = 0x028
REG_NORMAL_DEADTIME = 0x080
REG_SAT_HOLDOFF = 0x084
REG_MAX_DURATION = 0x088
REG_QUAL = 0x08C
REG_FILTER = 0x090
REG_ENERGY = 0x094
REG_CFD = 0x098
REG_VETO = 0x09C
REG_CPD_MASK = 0x0A0
REG_PAIR_WINDOW = 0x0A4
REG_LINK_BUDGET = 0x0A8
REG_BUDGET_BURST = 0x0AC
REG_MIN_RESERVE = 0x0B0
REG_SHARE = 0x0B4
REG_RAMP = 0x0B8
REG_LFSR_SEED = 0x0BC
REG_ENG_PERIOD = 0x0C0
REG_SPEC_CTRL = 0x0C4
REG_SPEC_PERIOD = 0x0C8
REG_SPEC_MASK = 0x0CC
REG_SPEC_BUDGET = 0x0D0
REG_SPEC_BURST = 0x0D4
REG_SPEC_OVERRUNS = 0x058
REG_SPEC_ERRORS = 0x05C
REG_SNAP_CAPTURES = 0x064
REG_SNAP_MISSED = 0x068
REG_SNAP_ERRORS = 0x06C
REG_SNAP_CAPTURE_BASE = 0x300
REG_SNAP_CTRL = 0x310
REG_SNAP_TRIG_MASK = 0x314
REG_SNAP_PRESCALE = 0x318
REG_SNAP_PRE = 0x31C
REG_SNAP_LENGTH = 0x320
REG_WAVE_BUDGET = 0x324
REG_WAVE_BURST = 0x328
REG_PAIR_BASE = 0x0E0
REG_CHANNEL_BASE = 0x100
CHANNEL_STRIDE = 0x20
CH_SPEC_OFFSET = 0x14
REG_COUNTER_BASE = 0x400
COUNTER_STRIDE = 0x40

CMD_REALIGN = 1 << 0
CMD_FLUSH = 1 << 1
CMD_TIME_SET = 1 << 2
CMD_SNAP_ARM = 1 << 3
CMD_SNAP_FORCE = 1 << 4
CMD_SNAP_ABORT = 1 << 5

STATUS_FLUSH_BUSY = 3
STATUS_SNAP_ARMED = 7
STATUS_SNAP_FILLING = 8
STATUS_SNAP_SENDING = 9
IRQ_SNAP_READY = 13


def _field(value: int, msb: int, lsb: int) -> int:
    return (value >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def _signed(value: int, width: int) -> int:
    return value - (1 << width) if value >> (width - 1) else value


def merge_bytes(old: int, new: int, strobe: int) -> int:
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (new & mask)


@dataclass
class RegisterFile:
    """Raw shadow words as software wrote them, decoded into a setting set on demand."""

    words: dict[int, int] = field(default_factory=dict)

    def __post_init__(self):
        reset = SettingSet()
        self.words.update(encode_settings(reset))

    def write(self, address: int, data: int, strobe: int = 0xF) -> None:
        self.words[address] = merge_bytes(self.words.get(address, 0), data, strobe)

    def settings(self) -> SettingSet:
        return decode_settings(self.words)

    def commit_refusal(self) -> str | None:
        """Why a COMMIT of the shadow set returns PSLVERR, or None when it is taken."""
        snap = self.settings().system.snap
        if snap.length % 2 or not 2 <= snap.length <= SNAP_LENGTH_MAX:
            return f"SNAP_LENGTH {snap.length}"
        if snap.pre > SNAP_PRE_MAX or snap.pre > snap.length:
            return f"SNAP_PRE {snap.pre} with SNAP_LENGTH {snap.length}"
        if snap.mode == 3:
            return "SNAP_CTRL.MODE 3"
        if snap.mode != SNAP_OFF and not snap.enabled():
            return f"SNAP_CTRL.MODE {snap.mode} with no capture channel enabled"
        return None

    def refusal(self, address: int, data: int, strobe: int = 0xF) -> str | None:
        """Why a write to PAIR(p), PAIR_WINDOW or a ranged spectrum setting returns PSLVERR, or None when it is taken."""
        value = merge_bytes(self.words.get(address, 0), data, strobe)
        if address in SPEC_RANGES:
            name, msb, low, high = SPEC_RANGES[address]
            field_value = _field(value, msb, 0)
            return f"{name} {field_value} outside {low} to {high}" if not low <= field_value <= high else None
        if address == REG_PAIR_WINDOW:
            window = _field(value, 7, 0)
            return f"PAIR_WINDOW {window} above {PAIR_WINDOW_MAX}" if window > PAIR_WINDOW_MAX else None
        pair = (address - REG_PAIR_BASE) // 4
        enable, high, low = bool(_field(value, 8, 8)), _field(value, 3, 0), _field(value, 7, 4)
        if not enable:
            return None
        if high == low:
            return f"PAIR({pair}) enabled with HI_GAIN = LO_GAIN = {high}"
        for other in range(NUM_PAIRS):
            word = self.words.get(REG_PAIR_BASE + 4 * other, 0)
            if other != pair and _field(word, 8, 8) and {high, low} & {_field(word, 3, 0), _field(word, 7, 4)}:
                return f"PAIR({pair}) names a channel of the enabled PAIR({other})"
        return None


PAIR_WINDOW_MAX = 15
# field and legal range of the spectrum settings that have one
SPEC_RANGES = {
    REG_SPEC_PERIOD: ("SPEC_PERIOD", 9, 1, 1000),
    REG_SPEC_BUDGET: ("SPEC_BUDGET", 15, 0, 4500),
    REG_SPEC_BURST: ("SPEC_BURST", 15, 517, 65535),
    REG_SNAP_PRESCALE: ("SNAP_PRESCALE", 15, 1, 65535),
    REG_WAVE_BUDGET: ("WAVE_BUDGET", 15, 0, 4500),
    REG_WAVE_BURST: ("WAVE_BURST", 15, 517, 65535),
}


def is_pair_setting(address: int) -> bool:
    """PAIR(p) and PAIR_WINDOW, whose write checks the model predicts."""
    return address == REG_PAIR_WINDOW or REG_PAIR_BASE <= address < REG_PAIR_BASE + 4 * NUM_PAIRS and address % 4 == 0


def is_checked_setting(address: int) -> bool:
    """Settings whose refusals the model predicts."""
    return is_pair_setting(address) or address in SPEC_RANGES


def encode_settings(settings: SettingSet) -> dict[int, int]:
    first = settings.channels[0]
    system = settings.system
    words = {
        REG_NORMAL_DEADTIME: first.normal_deadtime,
        REG_SAT_HOLDOFF: first.sat_holdoff,
        REG_MAX_DURATION: first.max_duration,
        REG_QUAL: first.rise_qual | first.fall_qual << 8,
        REG_FILTER: first.fast_shift | first.baseline_shift << 4 | first.baseline_slew << 16,
        REG_ENERGY: first.peak_delay | first.pileup_guard << 16 | first.energy_shift << 24,
        REG_CFD: first.cfd_delay | first.cfd_fraction << 4 | first.cfd_window << 8 | first.cfd_arm << 16,
        REG_VETO: first.veto_window | int(system.veto_discard) << 16,
        REG_CPD_MASK: system.cpd_mask,
        REG_PAIR_WINDOW: system.pair_window,
        REG_LINK_BUDGET: system.link_budget,
        REG_BUDGET_BURST: system.budget_burst,
        REG_MIN_RESERVE: system.min_reserve,
        REG_SHARE: system.share,
        REG_RAMP: system.ramp,
        REG_LFSR_SEED: system.lfsr_seed,
        REG_ENG_PERIOD: system.eng_period_ms,
        REG_SPEC_CTRL: int(system.spec_enable),
        REG_SPEC_PERIOD: system.spec_period_ms,
        REG_SPEC_MASK: system.spec_mask,
        REG_SPEC_BUDGET: system.spec_budget,
        REG_SPEC_BURST: system.spec_burst,
        REG_SNAP_CTRL: system.snap.mode | system.snap.tap << 4 | int(system.snap.burst) << 8,
        REG_SNAP_TRIG_MASK: system.snap.trig_mask,
        REG_SNAP_PRESCALE: system.snap.prescale,
        REG_SNAP_PRE: system.snap.pre,
        REG_SNAP_LENGTH: system.snap.length,
        REG_WAVE_BUDGET: system.wave_budget,
        REG_WAVE_BURST: system.wave_burst,
    }
    for capture, (channel, enable) in enumerate(system.snap.captures):
        words[REG_SNAP_CAPTURE_BASE + 4 * capture] = channel | int(enable) << 8
    for pair, (enable, hi, lo) in enumerate(system.pairs):
        words[REG_PAIR_BASE + 4 * pair] = hi | lo << 4 | int(enable) << 8
    for channel, cfg in enumerate(settings.channels):
        base = REG_CHANNEL_BASE + CHANNEL_STRIDE * channel
        words[base + 0x00] = (cfg.thr_lo & 0xFFFF) | (cfg.thr_hi & 0xFFFF) << 16
        words[base + 0x04] = cfg.mode | int(cfg.invert) << 1 | int(cfg.enable) << 2
        words[base + 0x08] = cfg.trim & 0x3FFF
        words[base + 0x0C] = cfg.rise | cfg.flat << 8 | cfg.pz_shift << 16
        words[base + 0x10] = cfg.pz_m
        offset, shift = system.spec_bins[channel]
        words[base + CH_SPEC_OFFSET] = offset | shift << 16
    return words


def decode_settings(words: dict[int, int]) -> SettingSet:
    qual = words[REG_QUAL]
    filt = words[REG_FILTER]
    energy = words[REG_ENERGY]
    cfd = words[REG_CFD]
    veto = words[REG_VETO]
    lane = dict(
        normal_deadtime=_field(words[REG_NORMAL_DEADTIME], 15, 0),
        sat_holdoff=_field(words[REG_SAT_HOLDOFF], 15, 0),
        max_duration=_field(words[REG_MAX_DURATION], 15, 0),
        rise_qual=_field(qual, 7, 0),
        fall_qual=_field(qual, 15, 8),
        fast_shift=_field(filt, 1, 0),
        baseline_shift=_field(filt, 6, 4),
        baseline_slew=_field(filt, 31, 16),
        peak_delay=_field(energy, 9, 0),
        pileup_guard=_field(energy, 23, 16),
        energy_shift=_field(energy, 28, 24),
        cfd_delay=_field(cfd, 3, 0),
        cfd_fraction=_field(cfd, 6, 4),
        cfd_window=_field(cfd, 15, 8),
        cfd_arm=_field(cfd, 31, 16),
        veto_window=_field(veto, 9, 0),
    )
    channels = []
    for channel in range(NUM_CHANNELS):
        base = REG_CHANNEL_BASE + CHANNEL_STRIDE * channel
        thr, mode, trim, shape = (words[base + offset] for offset in (0x00, 0x04, 0x08, 0x0C))
        channels.append(
            ChannelConfig(
                enable=bool(_field(mode, 2, 2)),
                mode=_field(mode, 0, 0),
                invert=bool(_field(mode, 1, 1)),
                trim=_signed(_field(trim, 13, 0), 14),
                thr_lo=_signed(_field(thr, 15, 0), 16),
                thr_hi=_signed(_field(thr, 31, 16), 16),
                rise=_field(shape, 7, 0),
                flat=_field(shape, 15, 8),
                pz_shift=_field(shape, 19, 16),
                pz_m=_field(words[base + 0x10], 15, 0),
                **lane,
            )
        )
    pairs = tuple(
        (bool(_field(words[REG_PAIR_BASE + 4 * pair], 8, 8)), _field(words[REG_PAIR_BASE + 4 * pair], 3, 0), _field(words[REG_PAIR_BASE + 4 * pair], 7, 4))
        for pair in range(NUM_PAIRS)
    )
    spec_words = [words[REG_CHANNEL_BASE + CHANNEL_STRIDE * channel + CH_SPEC_OFFSET] for channel in range(NUM_CHANNELS)]
    system = SystemConfig(
        cpd_mask=_field(words[REG_CPD_MASK], 15, 0),
        veto_discard=bool(_field(veto, 16, 16)),
        pair_window=_field(words[REG_PAIR_WINDOW], 7, 0),
        pairs=pairs,
        link_budget=_field(words[REG_LINK_BUDGET], 15, 0),
        budget_burst=_field(words[REG_BUDGET_BURST], 15, 0),
        min_reserve=_field(words[REG_MIN_RESERVE], 8, 0),
        share=_field(words[REG_SHARE], 11, 0),
        ramp=_field(words[REG_RAMP], 3, 0),
        lfsr_seed=_field(words[REG_LFSR_SEED], 15, 0),
        eng_period_ms=_field(words[REG_ENG_PERIOD], 9, 0),
        spec_enable=bool(_field(words[REG_SPEC_CTRL], 0, 0)),
        spec_period_ms=_field(words[REG_SPEC_PERIOD], 9, 0),
        spec_mask=_field(words[REG_SPEC_MASK], 15, 0),
        spec_budget=_field(words[REG_SPEC_BUDGET], 15, 0),
        spec_burst=_field(words[REG_SPEC_BURST], 15, 0),
        spec_bins=tuple((_field(word, 15, 0), _field(word, 19, 16)) for word in spec_words),
        snap=SnapConfig(
            captures=tuple((_field(words[REG_SNAP_CAPTURE_BASE + 4 * capture], 3, 0), bool(_field(words[REG_SNAP_CAPTURE_BASE + 4 * capture], 8, 8))) for capture in range(NUM_CAPTURES)),
            mode=_field(words[REG_SNAP_CTRL], 1, 0),
            tap=_field(words[REG_SNAP_CTRL], 5, 4),
            burst=bool(_field(words[REG_SNAP_CTRL], 8, 8)),
            trig_mask=_field(words[REG_SNAP_TRIG_MASK], 15, 0),
            prescale=_field(words[REG_SNAP_PRESCALE], 15, 0),
            pre=_field(words[REG_SNAP_PRE], 9, 0),
            length=_field(words[REG_SNAP_LENGTH], 10, 0),
        ),
        wave_budget=_field(words[REG_WAVE_BUDGET], 15, 0),
        wave_burst=_field(words[REG_WAVE_BURST], 15, 0),
    )
    return SettingSet(channels=tuple(channels), system=system)


def with_channel(settings: SettingSet, channel: int, **changes) -> SettingSet:
    channels = list(settings.channels)
    channels[channel] = replace(channels[channel], **changes)
    return replace(settings, channels=tuple(channels))
