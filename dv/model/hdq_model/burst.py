"""Burst trigger block: counts, engine passes, triggers and registers, bin by bin."""

from __future__ import annotations

import heapq
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

NUM_INSTANCES = 4
NUM_LANES = 4
NUM_SLOTS = 4
NUM_CHANNELS = NUM_LANES * NUM_SLOTS
NUM_BANDS = 4
NUM_LEVELS = 10
NUM_RANGES = 4
NUM_STREAMS = NUM_INSTANCES * NUM_BANDS

COUNT_MAX = (1 << 16) - 1
HISTORY_MAX = 1 << (NUM_LEVELS - 1)
LATCHES_NEEDED = 2
AVERAGE_MASK = (1 << 32) - 1
AVERAGE_FRACTION = 16
NUMBER_MASK = 0xFF
BIN_NUMBER_MASK = (1 << 32) - 1
COUNTER_MAX = (1 << 32) - 1
CORRECTIONS_MAX = (1 << 16) - 1

# Cycles from the boundary cycle that ends a bin to the cycle its results show
RESULT_LATENCY = 1024
# A read takes its value in the first cycle of the access phase, which follows
# the setup cycle
READ_SAMPLE_DELAY = 1

BIN_CYCLES_MIN = 4096
BIN_CYCLES_MAX = 1 << 23
TAU_MAX = 12
LATCH_MAX = 12

ID_VALUE = 0x48444254
VERSION_VALUE = 0x00010200

# Register map
ID = 0x000
VERSION = 0x004
CTRL = 0x008
COMMIT = 0x00C
STATUS = 0x010
IRQ_STATUS = 0x014
IRQ_MASK = 0x018
BIN_NUMBER = 0x01C
INST_STATE = 0x020
TRIGGERS = 0x024
SATURATED_BINS = 0x028
CONFIG_CORRECTIONS = 0x02C
REC_BIN = 0x030
REC_INFO = 0x034
REC_BASE = 0x040
BIN_CYCLES = 0x080
BANDS = 0x084
CH_MASK_BASE = 0x088
COUNTING = 0x090
AVERAGE = 0x094
TESTS = 0x098
RANGES = 0x09C
MIN_EXCESS = 0x0A0
HOLDOFF = 0x0A4
K2_BASE = 0x0C0


def rec_s(instance: int) -> int:
    return REC_BASE + 8 * instance


def rec_b(instance: int) -> int:
    return REC_BASE + 8 * instance + 4


def k2_address(level: int) -> int:
    return K2_BASE + 4 * level


def ch_mask_address(pair: int) -> int:
    return CH_MASK_BASE + 4 * pair


IRQ_TRIGGER = 1 << 0
IRQ_SATURATED = 1 << 1
IRQ_CONFIG_UPSET = 1 << 2
IRQ_BITS = 0x7

# Sets of the triplicated settings, as the scrubber visits them
SHADOW_SET = 0
PENDING_SET = 1
ACTIVE_SET = 2
NUM_SETS = 3
SCRUB_PLACES = 32
SCRUB_PERIOD = NUM_SETS * SCRUB_PLACES
# an upset is counted within this many cycles
CORRECTION_BOUND = 98

STATUS_ENABLED = 1 << 0
STATUS_COMMIT_PENDING = 1 << 1
STATUS_FROZEN = 1 << 2
STATUS_HOLDOFF = 1 << 3

# Writable bits of each shadowed register and their reset images
SHADOW_FIELDS = {
    BIN_CYCLES: 0xFFFFFF,
    BANDS: 0x1FF | (0x1FF << 10) | (0x1FF << 20),
    CH_MASK_BASE: 0xFFFFFFFF,
    CH_MASK_BASE + 4: 0xFFFFFFFF,
    COUNTING: 0x1,
    AVERAGE: 0xF | (0xF << 8),
    TESTS: 0x3FF | (0xF << 16) | (0xF << 24) | (0x7 << 28),
    RANGES: 0xFFFF,
    MIN_EXCESS: 0xFFFF,
    HOLDOFF: 0xFFFF,
    **{K2_BASE + 4 * level: 0xFFF for level in range(NUM_LEVELS)},
}

RW_FIELDS = {CTRL: 0x1, IRQ_MASK: IRQ_BITS}
RO_REGISTERS = {ID, VERSION, STATUS, BIN_NUMBER, INST_STATE, TRIGGERS, SATURATED_BINS, CONFIG_CORRECTIONS, REC_BIN,
                REC_INFO} | {rec_s(i) for i in range(NUM_INSTANCES)} | {rec_b(i) for i in range(NUM_INSTANCES)}


@dataclass(frozen=True)
class Settings:
    """One decoded set of the shadowed registers."""
    bin_cycles: int = 7_200_000
    edges: tuple = (8, 32, 128)
    ch_mask: tuple = (0xFFFF,) * NUM_INSTANCES
    exclude_veto: int = 1
    tau: int = 8
    latch: int = 9
    level_en: int = 0x3FF
    range_en: int = 0xF
    inst_en: int = 0xF
    min_detectors: int = 2
    ranges: tuple = (0x2, 0x6, 0xE, 0xF)
    min_excess: int = 16
    holdoff: int = 256
    k2: tuple = (400,) * NUM_LEVELS

    def history(self) -> tuple:
        """The settings whose change restarts every history."""
        return (self.bin_cycles, self.edges, self.ch_mask, self.exclude_veto, self.tau, self.latch)

    def latch_rule_holds(self) -> bool:
        return all(level <= self.latch for level in range(NUM_LEVELS) if self.level_en >> level & 1)

    def images(self) -> dict:
        """Register images of this set."""
        images = {
            BIN_CYCLES: self.bin_cycles,
            BANDS: self.edges[0] | self.edges[1] << 10 | self.edges[2] << 20,
            CH_MASK_BASE: self.ch_mask[0] | self.ch_mask[1] << 16,
            CH_MASK_BASE + 4: self.ch_mask[2] | self.ch_mask[3] << 16,
            COUNTING: self.exclude_veto,
            AVERAGE: self.tau | self.latch << 8,
            TESTS: self.level_en | self.range_en << 16 | self.inst_en << 24 | self.min_detectors << 28,
            RANGES: sum(mask << 4 * r for r, mask in enumerate(self.ranges)),
            MIN_EXCESS: self.min_excess,
            HOLDOFF: self.holdoff,
        }
        for level in range(NUM_LEVELS):
            images[k2_address(level)] = self.k2[level]
        return images

    @staticmethod
    def from_images(images: dict) -> Settings:
        bands = images[BANDS]
        average = images[AVERAGE]
        tests = images[TESTS]
        ranges = images[RANGES]
        masks = (images[CH_MASK_BASE], images[CH_MASK_BASE + 4])
        return Settings(
            bin_cycles=images[BIN_CYCLES],
            edges=(bands & 0x1FF, bands >> 10 & 0x1FF, bands >> 20 & 0x1FF),
            ch_mask=(masks[0] & 0xFFFF, masks[0] >> 16, masks[1] & 0xFFFF, masks[1] >> 16),
            exclude_veto=images[COUNTING] & 1,
            tau=average & 0xF,
            latch=average >> 8 & 0xF,
            level_en=tests & 0x3FF,
            range_en=tests >> 16 & 0xF,
            inst_en=tests >> 24 & 0xF,
            min_detectors=tests >> 28 & 0x7,
            ranges=tuple(ranges >> 4 * r & 0xF for r in range(NUM_RANGES)),
            min_excess=images[MIN_EXCESS],
            holdoff=images[HOLDOFF],
            k2=tuple(images[k2_address(level)] for level in range(NUM_LEVELS)),
        )


def field_in_range(address: int, image: int) -> bool:
    """Range rules of the shadowed registers, on the image a write would leave."""
    if address == BIN_CYCLES:
        return BIN_CYCLES_MIN <= image <= BIN_CYCLES_MAX
    if address == AVERAGE:
        return (image & 0xF) <= TAU_MAX and (image >> 8 & 0xF) <= LATCH_MAX
    if address == TESTS:
        return 1 <= (image >> 28 & 0x7) <= NUM_INSTANCES
    return True


def band_of(spectrum_bin, edges):
    """Band of a spectrum bin, for an int or an array of them."""
    return (spectrum_bin >= edges[0]) * 1 + (spectrum_bin >= edges[1]) * 1 + (spectrum_bin >= edges[2]) * 1


def strobe_mask(strobe: int) -> int:
    return sum(0xFF << 8 * byte for byte in range(4) if strobe >> byte & 1)


# Test arithmetic


def signal_sum(windows, band_mask: int) -> int:
    """S: the window of each band of the range, summed."""
    return sum(windows[band] for band in range(NUM_BANDS) if band_mask >> band & 1)


def background_sum(latches, band_mask: int, level: int) -> int:
    """B: the latch before the latest one, summed over the range, scaled to the window and rounded down."""
    total = sum(latches[band] for band in range(NUM_BANDS) if band_mask >> band & 1)
    return (total << level) >> AVERAGE_FRACTION


def passes(signal: int, background: int, min_excess: int, k2: int) -> bool:
    excess = signal - background
    return excess >= min_excess and 16 * excess * excess >= k2 * background


def average_step(average: int, count: int, tau: int) -> int:
    """One step of the running average once the starting mean is in place."""
    difference = (count << AVERAGE_FRACTION) - average
    return (average + (difference >> tau)) & AVERAGE_MASK


def level_steps(level: int, number: int) -> bool:
    return level <= 1 or (number + 1) % (1 << (level - 1)) == 0


# Engine


@dataclass
class Instance:
    history: int = 0
    warmup: int = 0
    latches: int = 0
    restart_pending: bool = False
    average: list = field(default_factory=lambda: [0] * NUM_BANDS)
    latch_current: list = field(default_factory=lambda: [0] * NUM_BANDS)
    latch_previous: list = field(default_factory=lambda: [0] * NUM_BANDS)
    # half[band][level], level 0 unused
    half: list = field(default_factory=lambda: [[0] * NUM_LEVELS for _ in range(NUM_BANDS)])

    def restart(self):
        self.history = 0
        self.warmup = 0
        self.latches = 0
        self.restart_pending = False
        self.average = [0] * NUM_BANDS


@dataclass
class Fire:
    level: int
    range_index: int
    instances: int
    signal: tuple
    background: tuple
    retrigger: bool


@dataclass
class PassResult:
    number: int
    boundary: int
    counts: tuple
    saturated: tuple
    live_lost: tuple
    history_restart: bool
    frozen: bool
    holdoff: bool
    restarted: tuple
    deferred: tuple
    fire: Fire | None
    ready: tuple
    warming: tuple
    restart_pending: tuple
    frozen_after: bool
    holdoff_after: bool
    # (level, range, instance) -> (S, B, passed) for every test tried
    tests: dict = field(default_factory=dict)
    windows: tuple = ()


class Engine:
    """Histories, averages, latches, windows and tests of the four instances, one pass a bin."""

    def __init__(self):
        self.instances = [Instance() for _ in range(NUM_INSTANCES)]
        # (bin, holdoff, freezes) of the last trigger since enable
        self.last_trigger = None

    def in_holdoff(self, number: int) -> bool:
        if self.last_trigger is None:
            return False
        trigger, holdoff, _ = self.last_trigger
        return trigger < number <= trigger + holdoff

    def in_freeze(self, number: int) -> bool:
        return self.in_holdoff(number) and self.last_trigger[2]

    def run_pass(self, number: int, counts, live_lost, history_restart: bool, cfg: Settings,
                 boundary: int = 0, saturated=None, keep_tests: bool = False) -> PassResult:
        start_size = 1 << cfg.tau
        frozen = self.in_freeze(number)
        holdoff = self.in_holdoff(number)

        # restart
        restarted = [False] * NUM_INSTANCES
        deferred = [False] * NUM_INSTANCES
        for index, inst in enumerate(self.instances):
            if live_lost[index] or history_restart or inst.restart_pending:
                if frozen:
                    deferred[index] = not inst.restart_pending
                    inst.restart_pending = True
                else:
                    inst.restart()
                    restarted[index] = True

        # history and average
        for index, inst in enumerate(self.instances):
            if restarted[index]:
                continue
            inst.history = min(inst.history + 1, HISTORY_MAX)
            if not frozen:
                self.learn(inst, counts[index], cfg.tau)

        # latch
        if (number + 1) % (1 << cfg.latch) == 0:
            for inst in self.instances:
                inst.latch_previous = inst.latch_current
                inst.latch_current = list(inst.average)
                if inst.warmup == start_size:
                    inst.latches = min(inst.latches + 1, LATCHES_NEEDED)

        # windows
        windows = []
        for index, inst in enumerate(self.instances):
            per_band = []
            for band in range(NUM_BANDS):
                window = [None] * NUM_LEVELS
                window[0] = counts[index][band]
                for level in range(1, NUM_LEVELS):
                    if level_steps(level, number):
                        window[level] = window[level - 1] + inst.half[band][level]
                        inst.half[band][level] = window[level - 1]
                per_band.append(window)
            windows.append(per_band)

        # tests
        fire = None
        tests = {}
        if not holdoff or keep_tests:
            fire = self._tests(number, cfg, windows, restarted, tests, holdoff)

        if fire is not None:
            retrigger = self.last_trigger is not None and self.last_trigger[0] >= number - start_size
            fire.retrigger = retrigger
            self.last_trigger = (number, cfg.holdoff, not retrigger)

        ready = tuple(inst.latches == LATCHES_NEEDED and not inst.restart_pending for inst in self.instances)
        pending = tuple(inst.restart_pending for inst in self.instances)
        warming = tuple(not r and not p for r, p in zip(ready, pending))
        return PassResult(
            number=number, boundary=boundary, counts=tuple(tuple(c) for c in counts),
            saturated=tuple(tuple(s) for s in saturated) if saturated is not None else ((False,) * 4,) * 4,
            live_lost=tuple(bool(x) for x in live_lost), history_restart=history_restart, frozen=frozen,
            holdoff=holdoff, restarted=tuple(restarted), deferred=tuple(deferred), fire=fire, ready=ready,
            warming=warming, restart_pending=pending, frozen_after=self.in_freeze(number + 1),
            holdoff_after=self.in_holdoff(number + 1), tests=tests,
            windows=tuple(tuple(tuple(w) for w in inst) for inst in windows))

    @staticmethod
    def learn(inst: Instance, counts, tau: int):
        """One bin into the average: the sum of the first 2^TAU bins, then the running average."""
        if inst.warmup < 1 << tau:
            for band in range(NUM_BANDS):
                inst.average[band] += counts[band]
            inst.warmup += 1
            if inst.warmup == 1 << tau:
                inst.average = [(a << (AVERAGE_FRACTION - tau)) & AVERAGE_MASK for a in inst.average]
        else:
            inst.average = [average_step(a, counts[band], tau) for band, a in enumerate(inst.average)]

    def _tests(self, number, cfg, windows, restarted, tests, holdoff):
        for level in range(NUM_LEVELS):
            if not (level_steps(level, number) and cfg.level_en >> level & 1):
                continue
            members = [index for index, inst in enumerate(self.instances)
                       if cfg.inst_en >> index & 1 and not restarted[index] and not inst.restart_pending
                       and inst.latches == LATCHES_NEEDED and inst.history >= 1 << level]
            if not members:
                continue
            for range_index in range(NUM_RANGES):
                band_mask = cfg.ranges[range_index]
                if not (cfg.range_en >> range_index & 1) or band_mask == 0:
                    continue
                signal = [0] * NUM_INSTANCES
                background = [0] * NUM_INSTANCES
                passing = 0
                for index in members:
                    inst = self.instances[index]
                    signal[index] = signal_sum([windows[index][band][level] for band in range(NUM_BANDS)],
                                               band_mask)
                    background[index] = background_sum(inst.latch_previous, band_mask, level)
                    ok = passes(signal[index], background[index], cfg.min_excess, cfg.k2[level])
                    tests[(level, range_index, index)] = (signal[index], background[index], ok)
                    if ok:
                        passing |= 1 << index
                if bin(passing).count("1") >= cfg.min_detectors and not holdoff:
                    return Fire(level, range_index, passing, tuple(signal), tuple(background), False)
        return None


# Feed


@dataclass
class Feed:
    """Entries at the block's port: one row per valid lane entry, and the live bits by change."""
    cycle: np.ndarray
    instance: np.ndarray
    lane: np.ndarray
    slot: np.ndarray
    veto: np.ndarray
    spectrum_bin: np.ndarray
    # per instance: (cycles, values) of each change of live, sorted; live is 0 before the first
    live: list
    # cycles each entry holds on its lane from its cycle on, 1 for all when None
    repeat: np.ndarray | None = None

    @staticmethod
    def empty() -> Feed:
        nothing = np.zeros(0, dtype=np.int64)
        return Feed(nothing, nothing, nothing, nothing, nothing, nothing,
                    [(np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int8)) for _ in range(NUM_INSTANCES)])

    def sort(self) -> Feed:
        order = np.argsort(self.cycle, kind="stable")
        repeat = None if self.repeat is None else self.repeat[order]
        return Feed(self.cycle[order], self.instance[order], self.lane[order], self.slot[order], self.veto[order],
                    self.spectrum_bin[order], self.live, repeat)

    def repeats(self) -> np.ndarray:
        return np.ones(len(self.cycle), dtype=np.int64) if self.repeat is None else self.repeat

    def live_at(self, instance: int, cycle: int) -> int:
        cycles, values = self.live[instance]
        index = np.searchsorted(cycles, cycle, side="right") - 1
        return int(values[index]) if index >= 0 else 0

    def live_lost(self, instance: int, first: int, end: int) -> bool:
        """Whether live was 0 in any cycle of [first, end)."""
        if self.live_at(instance, first) == 0:
            return True
        cycles, values = self.live[instance]
        low = np.searchsorted(cycles, first, side="right")
        high = np.searchsorted(cycles, end, side="left")
        return bool(np.any(values[low:high] == 0))

    def count(self, first: int, end: int, cfg: Settings):
        """Counts of the 16 streams over cycles [first, end), saturated, and their saturation flags."""
        longest = 1 if self.repeat is None or len(self.repeat) == 0 else int(self.repeat.max())
        low = np.searchsorted(self.cycle, first - longest + 1, side="left")
        high = np.searchsorted(self.cycle, end, side="left")
        weight = None
        if longest > 1:
            start = self.cycle[low:high]
            weight = np.clip(np.minimum(start + self.repeat[low:high], end) - np.maximum(start, first), 0, None)
        instance = self.instance[low:high]
        channel = 4 * self.lane[low:high] + self.slot[low:high]
        masks = np.array(cfg.ch_mask, dtype=np.int64)[instance]
        keep = (masks >> channel) & 1 == 1
        if cfg.exclude_veto:
            keep &= self.veto[low:high] == 0
        band = band_of(self.spectrum_bin[low:high], cfg.edges)
        if weight is None:
            raw = np.bincount((instance * NUM_BANDS + band)[keep], minlength=NUM_STREAMS)
        else:
            raw = np.bincount((instance * NUM_BANDS + band)[keep], weights=weight[keep], minlength=NUM_STREAMS)
            raw = np.rint(raw).astype(np.int64)
        raw = raw.reshape(NUM_INSTANCES, NUM_BANDS)
        counts = np.minimum(raw, COUNT_MAX)
        return counts.tolist(), (counts == COUNT_MAX).tolist()


# Block


@dataclass
class Access:
    """One APB transfer as the testbench logged it."""
    done: int
    setup: int
    write: bool
    address: int
    data: int
    strobe: int = 0xF
    error: bool = False


@dataclass
class Expectation:
    access: Access
    data: int | None
    error: bool


@dataclass
class Trigger:
    cycle: int
    number: int
    level: int
    range_index: int
    instances: int
    bin_number: int
    signal: tuple
    background: tuple
    retrigger: bool


@dataclass
class Outputs:
    triggers: list = field(default_factory=list)
    # (cycle, value) at each change of irq, with irq 0 before the first
    irq: list = field(default_factory=list)
    accesses: list = field(default_factory=list)
    passes: list = field(default_factory=list)
    # passes whose results a disable or reset dropped
    dropped: list = field(default_factory=list)
    # (cycle, settings) of each set made active
    commits: list = field(default_factory=list)
    # (cycle, value) of each change of ENABLE, from the cycle it acts
    enables: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    # (cycle, set, address) of each load of all three copies of a settings word, address None for
    # every word of the set
    loads: list = field(default_factory=list)


# Order of events within one cycle. A write that completed in the cycle before
# a boundary cycle acts first, so a COMMIT there replaces the pending set
# before the boundary could make it active.
_RESET, _WRITE, _BOUNDARY, _RESULT, _CORRECTION, _READ = range(6)


class Block:
    """The block's registers and timing around the engine, driven by a feed, APB transfers and resets."""

    def __init__(self, feed: Feed, accesses: list, resets: list = (), end: int | None = None,
                 keep_tests: bool = False, engine=None, corrections: list = ()):
        self.feed = feed
        self.corrections = sorted(corrections)
        self.end = end
        self.engine_class = engine or Engine
        self.accesses = sorted(accesses, key=lambda a: a.done)
        self.resets = sorted(resets)
        self.keep_tests = keep_tests
        self.out = Outputs()
        self._clear_registers()

    def _clear_registers(self):
        reset = Settings().images()
        self.shadow = dict(reset)
        self.active = Settings()
        self.pending = None  # (settings, done cycle of the COMMIT)
        self.enabled = False
        self.irq_status = 0
        self.irq_mask = 0
        self.bin_number = 0
        self._clear_state()
        self.triggers = 0
        self.saturated_bins = 0
        self.config_corrections = 0
        self.rec_bin = 0
        self.rec_info = 0
        self.rec_signal = [0] * NUM_INSTANCES
        self.rec_background = [0] * NUM_INSTANCES
        self.number = 0
        self.engine = Engine()
        self.bin_start = None
        self.bin_index = 0
        self.bin_cfg = None
        self.epoch = 0
        self.results = []  # (cycle, PassResult) not yet shown
        self.dropped = set()

    # events

    def run(self) -> Outputs:
        events = []
        for order, access in enumerate(self.accesses):
            if access.write:
                events.append((access.done + 1, _WRITE, order, access))
            else:
                events.append((access.setup + READ_SAMPLE_DELAY, _READ, order, access))
        for order, (asserted, released) in enumerate(self.resets):
            events.append((asserted, _RESET, order, released))
        for order, cycle in enumerate(self.corrections):
            events.append((cycle, _CORRECTION, order, None))
        heapq.heapify(events)
        self._events = events
        self._sequence = len(events)
        self._irq_value = 0
        irq = [(0, 0)]
        if self.end is None:
            self.end = max([a.done + 2 for a in self.accesses] + [r[1] for r in self.resets] + [0])
        while events:
            cycle, kind, _, item = heapq.heappop(events)
            if cycle > self.end:
                break
            if kind == _RESET:
                self._reset(cycle)
            elif kind == _BOUNDARY:
                if item == (self.epoch, self.bin_index) and self.enabled:
                    self._boundary(cycle)
            elif kind == _WRITE:
                self._write(cycle, item)
            elif kind == _RESULT:
                if id(item) not in self.dropped:
                    self._result(cycle, item)
            elif kind == _CORRECTION:
                self.config_corrections = min(self.config_corrections + 1, CORRECTIONS_MAX)
                self.irq_status |= IRQ_CONFIG_UPSET
            elif kind == _READ:
                self._read(cycle, item)
            value = int(self.irq_status & self.irq_mask != 0)
            if value != self._irq_value:
                self._irq_value = value
                if irq[-1][0] == cycle:
                    irq.pop()
                if irq[-1][1] != value:
                    irq.append((cycle, value))
        self.out.irq = irq
        return self.out

    def _push(self, cycle, kind, item):
        self._sequence += 1
        heapq.heappush(self._events, (cycle, kind, self._sequence, item))

    def _drop_results(self, after):
        """Results that would show in cycle after or later are never given."""
        for result_cycle, result in self.results:
            if result_cycle >= after:
                self.dropped.add(id(result))
                self.out.dropped.append(result)
        self.results = [(c, r) for c, r in self.results if c < after]

    def _reset(self, cycle):
        self._drop_results(cycle)
        dropped = self.dropped
        epoch = self.epoch
        self._clear_registers()
        self.dropped = dropped
        self.epoch = epoch + 1
        self.out.resets.append(cycle)
        for settings_set in range(NUM_SETS):
            self.out.loads.append((cycle, settings_set, None))

    def _start(self, cycle):
        """ENABLE set: bin 0 starts in this cycle with new histories."""
        self.enabled = True
        self.epoch += 1
        self.engine = self.engine_class()
        self.bin_start = cycle
        self.bin_index = 0
        self.bin_cfg = self.active
        self.out.enables.append((cycle, 1))
        self._push(cycle + self.active.bin_cycles, _BOUNDARY, (self.epoch, 0))

    def _clear_state(self):
        self.status_frozen = False
        self.status_holdoff = False
        self.inst_ready = (False,) * NUM_INSTANCES
        self.inst_warming = (False,) * NUM_INSTANCES
        self.inst_pending = (False,) * NUM_INSTANCES

    def _stop(self, cycle):
        """ENABLE cleared, acting in this cycle: a pass whose results are not out by now gives none."""
        self.enabled = False
        self.epoch += 1
        self._clear_state()
        self.out.enables.append((cycle, 0))
        self._drop_results(cycle + 1)
        if self.pending is not None:
            self._activate(cycle, self.pending[0])

    def _activate(self, cycle, settings):
        self.out.commits.append((cycle, settings))
        self.out.loads.append((cycle, ACTIVE_SET, None))
        self.active = settings
        self.pending = None

    def _boundary(self, cycle):
        number = self.bin_index
        history_restart = False
        if self.pending is not None and self.pending[1] + 2 <= cycle:
            history_restart = self.pending[0].history() != self.active.history()
            self._activate(cycle, self.pending[0])
        counts, saturated = self.feed.count(self.bin_start, cycle, self.bin_cfg)
        live_lost = [self.feed.live_lost(i, self.bin_start, cycle) for i in range(NUM_INSTANCES)]
        result = self.engine.run_pass(number, counts, live_lost, history_restart, self.active, boundary=cycle,
                                      saturated=saturated, keep_tests=self.keep_tests)
        result_cycle = cycle + RESULT_LATENCY
        self.results.append((result_cycle, result))
        self._push(result_cycle, _RESULT, result)
        self.bin_start = cycle
        self.bin_index = number + 1
        self.bin_cfg = self.active
        self._push(cycle + self.active.bin_cycles, _BOUNDARY, (self.epoch, self.bin_index))

    def _result(self, cycle, result: PassResult):
        self.results = [(c, r) for c, r in self.results if r is not result]
        self.out.passes.append((cycle, result))
        self.bin_number = result.number & BIN_NUMBER_MASK
        # a result given in the cycle a disable acts leaves these at 0, as they read while disabled
        if self.enabled:
            self.status_frozen = result.frozen_after
            self.status_holdoff = result.holdoff_after
            self.inst_ready = result.ready
            self.inst_warming = result.warming
            self.inst_pending = result.restart_pending
        saturated = sum(sum(1 for s in row if s) for row in result.saturated)
        if saturated:
            self.saturated_bins = min(self.saturated_bins + saturated, COUNTER_MAX)
            self.irq_status |= IRQ_SATURATED
        fire = result.fire
        if fire is not None:
            number = self.number
            self.number = (self.number + 1) & NUMBER_MASK
            self.triggers = min(self.triggers + 1, COUNTER_MAX)
            self.irq_status |= IRQ_TRIGGER
            self.rec_bin = result.number & BIN_NUMBER_MASK
            self.rec_info = number | fire.level << 8 | fire.range_index << 12 | fire.instances << 16
            self.rec_signal = list(fire.signal)
            self.rec_background = list(fire.background)
            self.out.triggers.append(Trigger(cycle, number, fire.level, fire.range_index, fire.instances,
                                             result.number, fire.signal, fire.background, fire.retrigger))

    # registers

    def _write(self, cycle, access: Access):
        """A write that completed in cycle - 1, acting from this cycle."""
        error = self._write_error(access)
        self.out.accesses.append(Expectation(access, None, error))
        if error:
            return
        address = access.address
        mask = strobe_mask(access.strobe)
        if address in SHADOW_FIELDS:
            self.shadow[address] = self._merged(self.shadow[address], access, SHADOW_FIELDS[address])
            self.out.loads.append((cycle, SHADOW_SET, address))
        elif address == CTRL and access.strobe & 1:
            enable = bool(access.data & 1)
            if enable and not self.enabled:
                self._start(cycle)
            elif not enable and self.enabled:
                self._stop(cycle)
        elif address == IRQ_MASK:
            self.irq_mask = self._merged(self.irq_mask, access, IRQ_BITS)
        elif address == IRQ_STATUS:
            self.irq_status &= ~(access.data & mask & IRQ_BITS)
        elif address == COMMIT and access.strobe & 1 and access.data & 1:
            settings = Settings.from_images(self.shadow)
            self.out.loads.append((cycle, PENDING_SET, None))
            if self.enabled:
                self.pending = (settings, access.done)
            else:
                self._activate(cycle, settings)

    @staticmethod
    def _merged(old, access, fields):
        mask = strobe_mask(access.strobe)
        return ((old & ~mask) | (access.data & mask)) & fields

    def _write_error(self, access: Access) -> bool:
        address = access.address
        if address & 3 or address in RO_REGISTERS:
            return True
        if address in SHADOW_FIELDS:
            return not field_in_range(address, self._merged(self.shadow[address], access, SHADOW_FIELDS[address]))
        if address == COMMIT:
            if access.strobe & 1 and access.data & 1:
                return not Settings.from_images(self.shadow).latch_rule_holds()
            return False
        return address not in (CTRL, IRQ_MASK, IRQ_STATUS)

    def _read(self, cycle, access: Access):
        value = self.register(access.address, cycle)
        self.out.accesses.append(Expectation(access, value if value is not None else 0, value is None))

    def register(self, address: int, cycle: int) -> int | None:
        """Value of a register as a read that samples it in this cycle returns it, None for PSLVERR."""
        if address in SHADOW_FIELDS:
            return self.shadow[address]
        if address == ID:
            return ID_VALUE
        if address == VERSION:
            return VERSION_VALUE
        if address == CTRL:
            return int(self.enabled)
        if address == COMMIT:
            return 0
        if address == STATUS:
            pending = self.pending is not None
            return (int(self.enabled) | int(pending) << 1 | int(self.status_frozen) << 2
                    | int(self.status_holdoff) << 3)
        if address == IRQ_STATUS:
            return self.irq_status
        if address == IRQ_MASK:
            return self.irq_mask
        if address == BIN_NUMBER:
            return self.bin_number
        if address == INST_STATE:
            value = 0
            for index in range(NUM_INSTANCES):
                value |= int(self.inst_ready[index]) << index
                value |= int(self.inst_warming[index]) << (4 + index)
                value |= int(self.inst_pending[index]) << (8 + index)
                # the live bits that the port sampled in the read's setup cycle
                value |= self.feed.live_at(index, cycle - READ_SAMPLE_DELAY) << (12 + index)
            return value
        if address == TRIGGERS:
            return self.triggers
        if address == SATURATED_BINS:
            return self.saturated_bins
        if address == CONFIG_CORRECTIONS:
            return self.config_corrections
        if address == REC_BIN:
            return self.rec_bin
        if address == REC_INFO:
            return self.rec_info
        for index in range(NUM_INSTANCES):
            if address == rec_s(index):
                return self.rec_signal[index]
            if address == rec_b(index):
                return self.rec_background[index]
        return None


def run_block(feed: Feed, accesses: list, resets: list = (), end: int | None = None,
              keep_tests: bool = False, engine=None, corrections: list = ()) -> Outputs:
    """Everything the block shows up to cycle end (by default the last access).

    corrections gives the cycles in which the scrubber counts a corrected word, which the
    specification bounds but does not fix.
    """
    return Block(feed.sort(), accesses, resets, end, keep_tests, engine, corrections).run()


# Files of the block's testbench

FEED_WORDS = 10


def _sorted_unique(values):
    """Sorted distinct values, by sorting (the hash-based np.unique is slow on large arrays)."""
    ordered = np.sort(values, kind="stable")
    keep = np.ones(len(ordered), dtype=bool)
    keep[1:] = ordered[1:] != ordered[:-1]
    return ordered[keep]


def first_of_each(keys):
    """Index of the first occurrence of each distinct key."""
    order = np.argsort(keys, kind="stable")
    ordered = keys[order]
    keep = np.ones(len(ordered), dtype=bool)
    keep[1:] = ordered[1:] != ordered[:-1]
    return np.sort(order[keep])


def encode_entries(valid, slot, veto, spectrum_bin):
    return (valid.astype(np.int64) << 12) | (slot.astype(np.int64) << 10) | (veto.astype(np.int64) << 9) \
        | spectrum_bin.astype(np.int64)


def write_feed(path: str | Path, feed: Feed, end: int) -> int:
    """Write feed.bin: a record for every cycle with a valid entry or a change of live.

    A record is ten big-endian 32-bit words: the cycle, the four live bits,
    then the 16 lane entries (instance-major, two 16-bit entries a word with
    the even lane in the low half), each {valid, slot, veto, bin} as the port
    packs it. Bits 31:8 of the second word give the cycles after the record's
    own in which the port holds its value (entries that repeat), and no other
    record may fall in them. Returns the number of records.
    """
    cycles = [feed.cycle]
    for cycles_i, _ in feed.live:
        cycles.append(cycles_i)
    all_cycles = _sorted_unique(np.concatenate(cycles).astype(np.int64))
    all_cycles = all_cycles[all_cycles < end]
    records = np.zeros((len(all_cycles), FEED_WORDS), dtype=np.uint32)
    records[:, 0] = all_cycles
    for instance in range(NUM_INSTANCES):
        changes, values = feed.live[instance]
        index = np.searchsorted(changes, all_cycles, side="right") - 1
        live = np.where(index >= 0, values[np.maximum(index, 0)] if len(values) else 0, 0)
        records[:, 1] |= (live.astype(np.uint32) & 1) << instance
    keep = feed.cycle < end
    row = np.searchsorted(all_cycles, feed.cycle[keep])
    if feed.repeat is not None:
        hold = feed.repeat[keep].astype(np.int64) - 1
        if len(hold) and (hold.min() < 0 or hold.max() >= 1 << 24):
            raise ValueError("an entry repeats on fewer than 1 or more than 2^24 cycles")
        holds = np.zeros(len(all_cycles), dtype=np.int64)
        np.maximum.at(holds, row, hold)
        if np.any(holds[row] != hold):
            raise ValueError("entries of one cycle repeat on different numbers of cycles")
        if len(all_cycles) > 1 and np.any(all_cycles[:-1] + holds[:-1] >= all_cycles[1:]):
            raise ValueError("a record falls in the cycles of a repeating one")
        records[:, 1] |= (holds.astype(np.uint32) << 8)
    lane_index = feed.instance[keep] * NUM_LANES + feed.lane[keep]
    entry = encode_entries(np.ones(int(keep.sum()), dtype=np.int64), feed.slot[keep], feed.veto[keep],
                           feed.spectrum_bin[keep])
    word = 2 + lane_index // 2
    shift = 16 * (lane_index % 2)
    key = row * FEED_WORDS + word
    if len(_sorted_unique(row * 16 + lane_index)) != len(row):
        raise ValueError("two entries on one lane in one cycle")
    flat = records.reshape(-1)
    np.bitwise_or.at(flat, key, (entry << shift).astype(np.uint32))
    records.astype(">u4").tofile(str(path))
    return len(records)


def read_feed(path: str | Path) -> Feed:
    records = np.fromfile(str(path), dtype=">u4").reshape(-1, FEED_WORDS).astype(np.int64)
    cycles = records[:, 0]
    holds = records[:, 1] >> 8
    columns = {"cycle": [], "instance": [], "lane": [], "slot": [], "veto": [], "spectrum_bin": [], "repeat": []}
    for instance in range(NUM_INSTANCES):
        for lane in range(NUM_LANES):
            index = instance * NUM_LANES + lane
            entry = (records[:, 2 + index // 2] >> (16 * (index % 2))) & 0xFFFF
            valid = (entry >> 12) & 1 == 1
            columns["cycle"].append(cycles[valid])
            columns["instance"].append(np.full(int(valid.sum()), instance))
            columns["lane"].append(np.full(int(valid.sum()), lane))
            columns["slot"].append((entry[valid] >> 10) & 3)
            columns["veto"].append((entry[valid] >> 9) & 1)
            columns["spectrum_bin"].append(entry[valid] & 0x1FF)
            columns["repeat"].append(holds[valid] + 1)
    arrays = {key: np.concatenate(value).astype(np.int64) if value else np.zeros(0, dtype=np.int64)
              for key, value in columns.items()}
    if not np.any(holds):
        arrays["repeat"] = None
    live = []
    for instance in range(NUM_INSTANCES):
        bits = (records[:, 1] >> instance) & 1
        change = np.ones(len(bits), dtype=bool)
        change[1:] = bits[1:] != bits[:-1]
        live.append((cycles[change], bits[change].astype(np.int8)))
    return Feed(live=live, **arrays).sort()


def make_feed(entries: list, live_changes: list = (), repeat=None) -> Feed:
    """A feed from (cycle, instance, lane, slot, veto, bin) rows and (cycle, instance, value) changes of live.

    repeat, when given, holds the cycles on which each entry repeats from its own.
    """
    rows = np.asarray(entries, dtype=np.int64).reshape(-1, 6)
    live = []
    for instance in range(NUM_INSTANCES):
        changes = sorted((c, v) for c, i, v in live_changes if i == instance)
        live.append((np.array([c for c, _ in changes], dtype=np.int64), np.array([v for _, v in changes],
                                                                                 dtype=np.int8)))
    repeat = None if repeat is None else np.asarray(repeat, dtype=np.int64)
    return Feed(rows[:, 0], rows[:, 1], rows[:, 2], rows[:, 3], rows[:, 4], rows[:, 5], live, repeat).sort()


def merge_feeds(*feeds: Feed) -> Feed:
    live = feeds[0].live
    repeat = None
    if any(f.repeat is not None for f in feeds):
        repeat = np.concatenate([f.repeats() for f in feeds])
    return Feed(*(np.concatenate([getattr(f, name) for f in feeds])
                  for name in ("cycle", "instance", "lane", "slot", "veto", "spectrum_bin")), live, repeat).sort()


__all__ = ["Access", "Block", "Engine", "Feed", "Settings", "make_feed", "read_feed", "run_block", "write_feed"]
