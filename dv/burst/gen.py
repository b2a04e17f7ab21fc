#!/usr/bin/env python3
"""Write the feed and the parameters of one test of the burst trigger block's testbench.

The output folder gets feed.bin (the port value of every cycle with a valid
entry or a change of live, see hdq_model.burst.write_feed), params.txt (the
integers the test procedure reads by name) and, for scripted tests, apb.txt
(the transfers the testbench makes, one a line: done cycle, R or W, address,
data, and pprot and pstrb as one hex number, pprot in bits 6:4).
"""

import argparse
import os
import sys

import numpy as np

# The block model is loaded on its own, without the instance model and SciPy
# that the package imports, which take seconds.
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model", "hdq_model"))

import burst as bm  # noqa: E402

SPECTRUM_BINS = 512
# power-on reset released for this edge, and the edge at which live rises
RELEASE_AT = 20
LIVE_FROM = 10
# the configure procedure writes at most 21 registers, 4 cycles each
ENABLE_AT = 400
SHORT_BIN = 4096


def settings_params(settings: bm.Settings, prefix: str = "") -> dict:
    """Parameters that the testbench's write_settings writes, one per register."""
    images = settings.images()
    params = {
        "bin_cycles": images[bm.BIN_CYCLES],
        "bands": images[bm.BANDS],
        "ch_mask_0": images[bm.CH_MASK_BASE],
        "ch_mask_1": images[bm.CH_MASK_BASE + 4],
        "counting": images[bm.COUNTING],
        "average": images[bm.AVERAGE],
        "tests": images[bm.TESTS],
        "ranges": images[bm.RANGES],
        "min_excess": images[bm.MIN_EXCESS],
        "holdoff": images[bm.HOLDOFF],
    }
    for level in range(bm.NUM_LEVELS):
        params[f"k2_{level}"] = images[bm.k2_address(level)]
    return {prefix + key: value for key, value in params.items()}


def changed_params(old: bm.Settings, new: bm.Settings, prefix: str) -> dict:
    """Parameters of the registers that differ between two sets."""
    before = settings_params(old)
    return {prefix + key: value for key, value in settings_params(new).items() if before[key] != value}


class Plan:
    """Feed entries, live changes and parameters of one test."""

    def __init__(self, seed, end):
        self.rng = np.random.default_rng(seed)
        self.end = int(end)
        self.params = {"release_at": RELEASE_AT, "end": self.end, "cycle_budget": self.end + 200_000}
        self.rows = []
        self.live = [(LIVE_FROM, instance, 1) for instance in range(bm.NUM_INSTANCES)]
        self.script = []
        self.held = []

    def set(self, **values):
        self.params.update({key: int(value) for key, value in values.items()})

    def settings(self, settings: bm.Settings, prefix=""):
        self.params.update(settings_params(settings, prefix))

    def background(self, starts, lengths, rates, edges=(8, 32, 128), veto=0.0):
        """Poisson counts per bin, instance and band; rates[n][i][b] is the mean count of bin n.

        Entries take random cycles and lanes of their bin, with at most one a
        lane and cycle, a random slot and a spectrum bin uniform in the band.
        A share veto of them carries the VETO flag, on top of the rate.
        """
        rng = self.rng
        starts = np.asarray(starts, dtype=np.int64)
        lengths = np.asarray(lengths, dtype=np.int64)
        rates = np.asarray(rates, dtype=float)
        if veto:
            rates = rates * (1.0 + veto)
        counts = rng.poisson(rates)
        bins, instances, bands = np.nonzero(counts)
        repeat = counts[bins, instances, bands]
        bin_of = np.repeat(bins, repeat)
        instance = np.repeat(instances, repeat)
        band = np.repeat(bands, repeat)
        position = (rng.random(len(bin_of)) * lengths[bin_of] * bm.NUM_LANES).astype(np.int64)
        key = (bin_of * bm.NUM_INSTANCES + instance) * (int(lengths.max()) * bm.NUM_LANES) + position
        first = bm.first_of_each(key)
        bin_of, instance, band, position = bin_of[first], instance[first], band[first], position[first]
        low = np.array([0, *edges])
        high = np.array([*edges, SPECTRUM_BINS])
        span = np.maximum(high - low, 0)
        keep = span[band] > 0
        bin_of, instance, band, position = bin_of[keep], instance[keep], band[keep], position[keep]
        spectrum_bin = low[band] + (rng.random(len(band)) * span[band]).astype(np.int64)
        cycle = starts[bin_of] + position // bm.NUM_LANES
        lane = position % bm.NUM_LANES
        slot = rng.integers(0, bm.NUM_SLOTS, len(band))
        flagged = (rng.random(len(band)) < (veto / (1.0 + veto) if veto else 0)).astype(np.int64)
        self.rows.append(np.stack([cycle, instance, lane, slot, flagged, spectrum_bin], axis=1))

    def place(self, rows):
        """Entries on given cycles and lanes, which take the place of any background entry there."""
        self.rows.append(("placed", np.array(rows, dtype=np.int64).reshape(-1, 6)))

    def hold(self, rows, cycles):
        """Entries that hold on their lanes for the given number of cycles, one record for all of them.

        Every other entry in those cycles is dropped.
        """
        rows = np.array(rows, dtype=np.int64).reshape(-1, 6)
        self.held.append((rows, int(cycles)))

    def gap(self, instance, first, end):
        """live low on cycles first to end - 1"""
        self.live += [(first, instance, 0), (end, instance, 1)]

    def feed(self) -> bm.Feed:
        placed = [rows for item in self.rows if isinstance(item, tuple) for rows in [item[1]]]
        drawn = [item for item in self.rows if not isinstance(item, tuple)]
        drawn = np.concatenate(drawn) if drawn else np.zeros((0, 6), dtype=np.int64)
        placed = np.concatenate(placed) if placed else np.zeros((0, 6), dtype=np.int64)

        def key(rows):
            return (rows[:, 0] * bm.NUM_INSTANCES + rows[:, 1]) * bm.NUM_LANES + rows[:, 2]

        # Two backgrounds can overlap in time (burst_reset_alone draws one on each side of its
        # reset), so we keep the first entry drawn for each lane and cycle.
        drawn = drawn[bm.first_of_each(key(drawn))]
        if len(placed) and len(drawn):
            drawn = drawn[~np.isin(key(drawn), key(placed))]
        rows = np.concatenate([drawn, placed])
        if not self.held:
            return bm.make_feed(rows, self.live)
        for held, cycles in self.held:
            first = held[0, 0]
            rows = rows[(rows[:, 0] < first) | (rows[:, 0] >= first + cycles)]
        repeat = [np.ones(len(rows), dtype=np.int64)] + [np.full(len(held), cycles) for held, cycles in self.held]
        rows = np.concatenate([rows] + [held for held, _ in self.held])
        return bm.make_feed(rows, self.live, np.concatenate(repeat))

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        records = bm.write_feed(os.path.join(out, "feed.bin"), self.feed(), self.end)
        self.params["feed_records"] = records
        with open(os.path.join(out, "params.txt"), "w", encoding="ascii") as handle:
            for key, value in sorted(self.params.items()):
                handle.write(f"{key} {int(value)}\n")
        if self.script:
            with open(os.path.join(out, "apb.txt"), "w", encoding="ascii") as handle:
                for done, kind, address, data, strobe in sorted(self.script):
                    handle.write(f"{done} {kind} {address:03x} {data:08x} {strobe:x}\n")


def flat_rates(bins, per_band=(12, 20, 15, 6), spread=0.2, rng=None):
    """Rates of every bin: per band, scaled by a factor of each instance."""
    scale = np.ones(bm.NUM_INSTANCES) if rng is None else 1.0 + spread * (rng.random(bm.NUM_INSTANCES) - 0.5) * 2
    base = np.outer(scale, np.asarray(per_band, dtype=float))
    return np.broadcast_to(base, (bins, bm.NUM_INSTANCES, bm.NUM_BANDS)).copy()


def grid(first, bins, length=SHORT_BIN):
    starts = first + length * np.arange(bins)
    return starts, np.full(bins, length)


def boundaries_of(accesses, end):
    """Boundary cycles of every bin under a planned APB schedule, from the model's timing."""
    out = bm.run_block(bm.Feed.empty(), accesses, end=end)
    return [result.boundary for _, result in out.passes] + [result.boundary for result in out.dropped]


def with_fields(settings: bm.Settings, **fields) -> bm.Settings:
    return bm.Settings(**{**settings.__dict__, **fields})


def add_commit(accesses, previous, settings, done):
    """Planned transfers of a change of settings committed in cycle done."""
    for address, value in sorted(settings.images().items()):
        if previous.images()[address] != value:
            accesses.append(bm.Access(done - 100, done - 102, True, address, value))
    accesses.append(bm.Access(done, done - 2, True, bm.COMMIT, 1))


def planned_setup(settings: bm.Settings, enable_at=ENABLE_AT):
    """The transfers of the configure procedure as the model sees them (done cycles are nominal)."""
    accesses = []
    done = 100
    for address, value in sorted(settings.images().items()):
        accesses.append(bm.Access(done, done - 2, True, address, value))
        done += 4
    accesses.append(bm.Access(done, done - 2, True, bm.COMMIT, 1))
    accesses.append(bm.Access(enable_at, enable_at - 2, True, bm.CTRL, 1))
    return accesses


# stimulus of each test


def burst_quiet(seed):
    bins = 3100
    settings = bm.Settings(bin_cycles=SHORT_BIN)
    start = ENABLE_AT + 1
    plan = Plan(seed, start + bins * SHORT_BIN + 1500)
    plan.settings(settings)
    # Then a probe: every test passes at S >= B, and only level 9 with all four bands is tried, so
    # the record of bin 3,071 shows B of the level-9 window, which carries the rounding of the
    # running average at TAU 8. Instance 0 gets an excess over the window to make sure it fires.
    probe = with_fields(settings, k2=(0,) * 10, min_excess=0, min_detectors=1, holdoff=0, level_en=0x200,
                        ranges=(0xF, 0xF, 0xF, 0xF))
    plan.params.update(changed_params(settings, probe, "probe_"))
    plan.end = start + 3072 * SHORT_BIN + bm.RESULT_LATENCY + 1500
    plan.set(end=plan.end, cycle_budget=plan.end + 200_000)
    plan.set(enable_at=ENABLE_AT, bins=bins, read_every=250 * SHORT_BIN, quiet_bins=3010,
             probe_commit_at=start + 3010 * SHORT_BIN + 300, probe_bin=3071,
             probe_result=start + 3072 * SHORT_BIN + bm.RESULT_LATENCY)
    rates = flat_rates(bins, rng=plan.rng)
    rates[3040:3072, 0, 1] += 20
    plan.background(*grid(start, bins), rates, veto=0.05)
    return plan


SPIKE_BIN = 80
SPIKE_INSTANCES = 0b0110


def burst_short(seed):
    bins = 130
    settings = bm.Settings(bin_cycles=SHORT_BIN, tau=4, latch=4, level_en=0x1F, holdoff=32)
    start = ENABLE_AT + 1
    plan = Plan(seed, start + bins * SHORT_BIN + 1500)
    plan.settings(settings)
    plan.set(enable_at=ENABLE_AT, spike_bin=SPIKE_BIN, spike_instances=SPIKE_INSTANCES,
             spike_result=start + (SPIKE_BIN + 1) * SHORT_BIN + bm.RESULT_LATENCY)
    rates = flat_rates(bins, per_band=(20, 20, 20, 10), rng=plan.rng)
    for instance in range(bm.NUM_INSTANCES):
        if SPIKE_INSTANCES >> instance & 1:
            rates[SPIKE_BIN:SPIKE_BIN + 2, instance, 1:3] += 60
    plan.background(*grid(start, bins), rates)
    return plan


def burst_long(seed):
    bins = 560
    rise_from = 300
    rise_bins = 40
    settings = bm.Settings(bin_cycles=SHORT_BIN, tau=7, latch=7, level_en=0xFF, holdoff=300)
    start = ENABLE_AT + 1
    plan = Plan(seed, start + bins * SHORT_BIN + 1500)
    plan.settings(settings)
    plan.set(enable_at=ENABLE_AT, rise_from=rise_from, min_level=5)
    rates = flat_rates(bins, per_band=(20, 20, 20, 20), rng=plan.rng)
    # bands 1 to 3 of every instance rise by 7 % over 40 bins and stay there, about 0.3 sigma a bin
    rise = np.clip((np.arange(bins) - rise_from) / rise_bins, 0, 1) * 0.07
    rates[:, :, 1:] *= (1.0 + rise)[:, None, None]
    plan.background(*grid(start, bins), rates)
    return plan


def burst_latch_rule(seed):
    bins = 150
    settings = bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=5, level_en=0x3F, holdoff=16)
    start = ENABLE_AT + 1
    plan = Plan(seed, start + bins * SHORT_BIN + 1500)
    plan.settings(settings)
    # refused: LATCH 4 under level 5, with settings that would stop every trigger
    refused = bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=4, level_en=0x3F, holdoff=16, min_excess=0xFFFF,
                          k2=(0xFFF,) * 10)
    plan.params.update(changed_params(settings, refused, "refused_"))
    # a valid set, then a refused one before the same boundary: the valid one stays pending
    pending = bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=5, level_en=0x3F, holdoff=40)
    plan.params.update(changed_params(refused, pending, "pending_"))
    plan.params.update(changed_params(pending, bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=5, level_en=0x3FF,
                                                           holdoff=40), "late_"))
    boundary = lambda n: start + n * SHORT_BIN  # noqa: E731
    plan.set(enable_at=ENABLE_AT, refused_commit_at=boundary(20) + 600, first_burst=70,
             pending_commit_at=boundary(90) + 200, late_commit_at=boundary(90) + 400, second_burst=110,
             pending_boundary=boundary(91))
    rates = flat_rates(bins, per_band=(20, 20, 20, 10), rng=plan.rng)
    for first in (70, 110):
        rates[first:first + 2, 0:3, 1] += 70
    plan.background(*grid(start, bins), rates)
    return plan


# (bin, instances, MIN_DETECTORS in force, fires)
COINCIDENCE_PHASES = ((40, 0b0100, 2, False), (70, 0b0100, 1, True), (100, 0b1001, 2, True),
                      (130, 0b1011, 4, False), (160, 0b1111, 4, True))


def burst_coincidence(seed):
    bins = 190
    start = ENABLE_AT + 1
    plan = Plan(seed, start + bins * SHORT_BIN + 1500)
    settings = bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=3, level_en=0xF, holdoff=16, min_detectors=2)
    plan.settings(settings)
    plan.set(enable_at=ENABLE_AT)
    rates = flat_rates(bins, per_band=(20, 20, 20, 10), rng=plan.rng)
    for phase, (first, instances, detectors, fires) in enumerate(COINCIDENCE_PHASES):
        for instance in range(bm.NUM_INSTANCES):
            if instances >> instance & 1:
                rates[first, instance, 1] += 80
        plan.params.update(settings_params(
            bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=3, level_en=0xF, holdoff=16, min_detectors=detectors),
            f"phase{phase}_"))
        plan.set(**{f"phase{phase}_commit_at": start + (first - 15) * SHORT_BIN + 100,
                    f"phase{phase}_bin": first, f"phase{phase}_instances": instances,
                    f"phase{phase}_fires": int(fires),
                    f"phase{phase}_result": start + (first + 1) * SHORT_BIN + bm.RESULT_LATENCY})
    plan.set(phases=len(COINCIDENCE_PHASES))
    plan.background(*grid(start, bins), rates)
    return plan


def burst_warmup(seed):
    bins = 600
    gap_bin = 300
    start = ENABLE_AT + 1
    plan = Plan(seed, start + bins * SHORT_BIN + 1500)
    plan.settings(bm.Settings(bin_cycles=SHORT_BIN, tau=6, latch=6, level_en=0x7F))
    plan.set(enable_at=ENABLE_AT, gap_bin=gap_bin)
    rates = flat_rates(bins, per_band=(20, 20, 20, 20), rng=plan.rng)
    # no report in the first bin after enable, nor for instances 0 and 1 in the
    # first bin of their new histories after a live gap
    rates[0] = 0
    rates[gap_bin + 1, 0:2] = 0
    plan.background(*grid(start, bins), rates)
    for instance in (0, 1):
        plan.gap(instance, start + gap_bin * SHORT_BIN + 1000, start + gap_bin * SHORT_BIN + 1100)
    return plan


def burst_retrigger(seed):
    bins = 180
    holdoff = 6
    first = 100
    start = ENABLE_AT + 1
    plan = Plan(seed, start + bins * SHORT_BIN + 1500)
    plan.settings(bm.Settings(bin_cycles=SHORT_BIN, tau=4, latch=4, level_en=0x1F, holdoff=holdoff))
    plan.set(enable_at=ENABLE_AT, burst_bin=first, burst_bins=3 * (holdoff + 1))
    rates = flat_rates(bins, per_band=(20, 20, 20, 10), rng=plan.rng)
    rates[first:first + 3 * (holdoff + 1), 0:3, 1:3] += 60
    plan.background(*grid(start, bins), rates)
    return plan


def burst_restart_in_holdoff(seed):
    bins = 140
    first = 60
    holdoff = 20
    start = ENABLE_AT + 1
    plan = Plan(seed, start + bins * SHORT_BIN + 1500)
    plan.settings(bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=3, level_en=0xF, holdoff=holdoff))
    rates = flat_rates(bins, per_band=(20, 20, 20, 10), rng=plan.rng)
    rates[first:first + 2, 0:3, 1] += 80
    plan.background(*grid(start, bins), rates)
    boundary = lambda n: start + n * SHORT_BIN  # noqa: E731
    # instance 3 drops live in bin 65 and instance 0 in bin 72, both inside the freeze of bins 61 to 80
    plan.gap(3, boundary(65) + 1000, boundary(65) + 3000)
    plan.gap(0, boundary(72) + 10, boundary(72) + 20)
    plan.set(enable_at=ENABLE_AT, burst_bin=first, gap_read_at=boundary(65) + 2000,
             pending_read_at=boundary(66) + bm.RESULT_LATENCY + 100,
             freeze_read_at=boundary(first + holdoff + 1) + bm.RESULT_LATENCY + 100,
             warming_read_at=boundary(first + holdoff + 2) + bm.RESULT_LATENCY + 100)
    return plan


# Reports around a boundary: offset from the boundary cycle -> {instance: [(lane, slot, veto, bin)]}.
# Bins 7, 31, 127 and 511 sit at the top of bands 0 to 3, and 8, 32 and 128 at their bottoms. In
# every bin some instance has no more counts than in the bin before, so every observed bin fires.
BOUNDARY_PATTERNS = (
    {-2: {0: [(0, 0, 0, 8), (1, 1, 0, 128), (2, 2, 0, 7), (3, 3, 0, 511)]},
     -1: {0: [(0, 1, 0, 31), (1, 2, 0, 32)], 2: [(0, 0, 0, 8), (1, 0, 0, 128), (2, 3, 0, 300), (3, 0, 0, 9)]},
     0: {1: [(0, 0, 0, 8), (1, 1, 0, 8), (2, 2, 0, 130), (3, 3, 0, 127)], 2: [(0, 1, 0, 200), (3, 3, 0, 20)],
         3: [(0, 0, 1, 8), (1, 0, 0, 8)]},
     1: {1: [(2, 0, 0, 40)], 3: [(0, 0, 0, 128), (1, 1, 0, 128), (2, 2, 0, 128), (3, 3, 0, 128)]},
     2: {0: [(3, 3, 0, 9)], 2: [(2, 2, 0, 33), (1, 1, 0, 31)]}},
    {-1: {i: [(lane, lane, 0, 8 + 40 * lane) for lane in range(4)] for i in (0, 1, 2)},
     0: {i: [(lane, 3 - lane, 0, 7 + 40 * lane) for lane in range(4)] for i in (0, 2, 3)}},
)
# channel 13 of instance 2 is masked
BOUNDARY_MASK = (0xFFFF, 0xFFFF, 0xFFFF & ~(1 << 13), 0xFFFF)


def burst_bin_boundary(seed):
    start = ENABLE_AT + 1
    base = bm.Settings(bin_cycles=SHORT_BIN, tau=0, latch=0, level_en=0x1, range_en=0x1, ranges=(0b1010, 0, 0, 0),
                       min_detectors=1, min_excess=0, holdoff=0, k2=(0,) * 10, ch_mask=BOUNDARY_MASK)
    other_bands = with_fields(base, ranges=(0b0101, 0, 0, 0))
    longer = with_fields(other_bands, bin_cycles=5000)
    boundary = lambda n: start + n * SHORT_BIN  # noqa: E731
    # the band mask changes at B(5) - 2, so it acts at B(5); it goes back at B(7) - 1, so it acts at B(8);
    # 5,000-cycle bins come at B(10) - 2, which restarts every history at B(10)
    commits = ((boundary(5) - 2, other_bands, "a_"), (boundary(7) - 1, base, "b_"), (boundary(10) - 2, longer, "c_"))
    accesses = planned_setup(base)
    previous = base
    plan = Plan(seed, 0)
    plan.settings(base)
    for done, settings, prefix in commits:
        add_commit(accesses, previous, settings, done)
        plan.params.update(changed_params(previous, settings, prefix))
        plan.params[prefix + "commit_at"] = done
        previous = settings
    # then exact edges of the test: K2(0) 9.0 and MIN_EXCESS 10 from B(14)
    edges = with_fields(longer, k2=(144,) + (0,) * 9, min_excess=10)
    edge_commit = boundary(10) + 3 * 5000 + 200
    add_commit(accesses, longer, edges, edge_commit)
    plan.params.update(changed_params(longer, edges, "d_"))
    plan.params["d_commit_at"] = edge_commit
    bounds = [start] + sorted(boundaries_of(accesses, boundary(10) + 8 * 5000))

    def band_mask(number):
        """band mask of range 0 in the pass of bin number"""
        return other_bands.ranges[0] if 4 <= number <= 6 or number >= 9 else base.ranges[0]

    plan.end = bounds[16] + bm.RESULT_LATENCY + 2000
    plan.set(end=plan.end, cycle_budget=plan.end + 200_000, enable_at=ENABLE_AT)
    # reports around boundaries 3, 5, 7, 8 and 12
    observed = {3: 0, 5: 1, 7: 0, 8: 1, 12: 1}
    rows = []
    for number, pattern_index in observed.items():
        for offset, per_instance in BOUNDARY_PATTERNS[pattern_index].items():
            for instance, entries in per_instance.items():
                for lane, slot, veto, spectrum_bin in entries:
                    rows.append((bounds[number] + offset, instance, lane, slot, veto, spectrum_bin))
    # instance 3 gets ten more reports a band in the middle of each bin than in the bin before, so it
    # passes every test (K2 0 and MIN_EXCESS 0 pass when S is at least B, the count of the bin before)
    for number in range(13):
        for index in range(10 * number):
            for lane, band_bin in enumerate((3, 20, 60, 300)):
                rows.append((bounds[number] + 1500 + index, 3, lane, 0, 0, band_bin))
    # Bin 14 sets B of bin 15 (TAU 0 and LATCH 0 make B the count of the bin before), in band 0 of the
    # range. Instance 0 sits on the K2 edge (E 12 on B 16: 16 E^2 = K2 B) and instance 1 on MIN_EXCESS
    # (E 10 on B 4), so both pass; instances 2 and 3 are one count short of each and fail.
    edge_counts = ((16, 28), (4, 14), (16, 27), (1, 10))
    for instance, (before, after) in enumerate(edge_counts):
        for number, total in ((14, before), (15, after)):
            for index in range(total):
                rows.append((bounds[number] + 100 + index, instance, index % 4, 0, 0, 3))
    plan.set(edge_bin=15, edge_result=bounds[16] + bm.RESULT_LATENCY, edge_instances=0b0011)
    plan.place(rows)
    # S of each instance in the bins either side of each boundary, counted here report by report
    observed_bins = sorted({n for number in observed for n in (number - 1, number)})
    for number in observed_bins:
        first, last = bounds[number], bounds[number + 1]
        for instance in range(bm.NUM_INSTANCES):
            total = 0
            for cycle, inst, lane, slot, veto, spectrum_bin in rows:
                counted = inst == instance and first <= cycle < last and not veto
                if not counted or not BOUNDARY_MASK[instance] >> (4 * lane + slot) & 1:
                    continue
                band = 0 if spectrum_bin < 8 else 1 if spectrum_bin < 32 else 2 if spectrum_bin < 128 else 3
                total += band_mask(number) >> band & 1
            plan.params[f"s_{number}_{instance}"] = total
    plan.set(observed=len(observed_bins))
    for index, number in enumerate(observed_bins):
        plan.params[f"observed_{index}"] = number
        plan.params[f"result_{number}"] = bounds[number + 1] + bm.RESULT_LATENCY
    return plan


def burst_saturated_bin(seed):
    bin_cycles = 70_000
    start = ENABLE_AT + 1
    bins = 6
    plan = Plan(seed, start + bins * bin_cycles + bm.RESULT_LATENCY + 2000)
    plan.settings(bm.Settings(bin_cycles=bin_cycles, tau=0, latch=0, level_en=0x1, range_en=0x1,
                              ranges=(0xF, 0, 0, 0), min_detectors=1, min_excess=0, holdoff=0, k2=(0,) * 10))
    boundary = lambda n: start + n * bin_cycles  # noqa: E731
    rows = []
    # bin 2: instance 0 floods every band (lane L in band L) for 66,000 cycles
    for cycle in range(boundary(2) + 10, boundary(2) + 66_010):
        for lane in range(4):
            rows.append((cycle, 0, lane, lane, 0, (0, 8, 32, 128)[lane]))
    # instance 1 band 0: 65,534, not saturated; instance 2 band 3: 65,535, saturated with no entry lost
    for instance, total, spectrum_bin in ((1, 65_534, 3), (2, 65_535, 200)):
        for index in range(total):
            cycle, lane = divmod(index, 4)
            rows.append((boundary(2) + 5 + cycle, instance, lane, 0, 0, spectrum_bin))
    # bin 4: instance 3 band 1, 65,540
    for index in range(65_540):
        cycle, lane = divmod(index, 4)
        rows.append((boundary(4) + cycle, 3, lane, 1, 0, 20))
    plan.place(rows)
    plan.set(enable_at=ENABLE_AT, before_read_at=boundary(3) + bm.RESULT_LATENCY - 20,
             first_read_at=boundary(3) + bm.RESULT_LATENCY + 100, first_saturated=5,
             second_read_at=boundary(5) + bm.RESULT_LATENCY + 100, second_saturated=6)
    return plan


def burst_commit(seed):
    start = ENABLE_AT + 1
    base = bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=3, level_en=0xF, holdoff=8)
    thresholds = with_fields(base, k2=(300,) * 10, min_excess=20, holdoff=12)
    tau = with_fields(thresholds, tau=2)
    length = with_fields(tau, bin_cycles=4500)
    # (settings, bin in which the commit lands, restarts); None rewrites BIN_CYCLES and AVERAGE as they are
    steps = ((thresholds, 40, False), (None, 55, False), (tau, 70, True), (length, 100, True))
    plan = Plan(seed, 0)
    plan.settings(base)
    accesses = planned_setup(base)
    previous = base
    bounds = [start + n * SHORT_BIN for n in range(200)]
    for index, (settings, number, restarts) in enumerate(steps):
        done = bounds[number] + 300
        prefix = f"step{index}_"
        if settings is None:
            plan.params[prefix + "bin_cycles"] = previous.bin_cycles
            plan.params[prefix + "average"] = previous.images()[bm.AVERAGE]
            accesses.append(bm.Access(done - 100, done - 102, True, bm.BIN_CYCLES, previous.bin_cycles))
            accesses.append(bm.Access(done, done - 2, True, bm.COMMIT, 1))
        else:
            plan.params.update(changed_params(previous, settings, prefix))
            add_commit(accesses, previous, settings, done)
            previous = settings
        bounds = [start] + sorted(boundaries_of(accesses, start + 200 * 4500))
        active = next(b for b in bounds if b >= done + 2)
        plan.set(**{prefix + "commit_at": done, prefix + "restarts": int(restarts),
                    prefix + "read_at": active + bm.RESULT_LATENCY + 200})
    plan.set(steps=len(steps))
    # two commits before one boundary: HOLDOFF 3, then EXCLUDE_VETO 0 as well, which restarts
    double = with_fields(previous, holdoff=3, exclude_veto=0)
    plan.set(double_first_at=bounds[130] - 600, double_second_at=bounds[130] - 60,
             double_read_at=bounds[130] + bm.RESULT_LATENCY + 200, double_holdoff=3, double_counting=0)
    add_commit(accesses, previous, with_fields(previous, holdoff=3), bounds[130] - 600)
    add_commit(accesses, with_fields(previous, holdoff=3), double, bounds[130] - 60)
    # a COMMIT in the cycle before a boundary replaces the pending set: MIN_EXCESS 25 is never active,
    # and LATCH 4 acts one boundary later and restarts there
    plan.set(replace_first_at=bounds[160] - 300, replace_second_at=bounds[160] - 1, replace_min_excess=25,
             replace_min_excess_back=double.min_excess,
             replace_average=with_fields(double, latch=4).images()[bm.AVERAGE], replace_boundary=bounds[160],
             replace_next=bounds[161])
    # a commit still pending when ENABLE is cleared acts at once: 6,000-cycle bins after the new enable
    plan.set(disable_commit_at=bounds[170] + 200, disable_at=bounds[170] + 400, reenable_at=bounds[170] + 1000,
             disable_bin_cycles=6000)
    length = 6000
    second = bounds[170] + 1001
    # then triggers at known result cycles: an interrupt clear in the cycle before the first, a disable in
    # the cycle before the second (the trigger stays), a disable two cycles before the third (it is dropped
    # and its number not used), and a fourth after that
    def result_of(enable, number):
        return enable + (number + 1) * length + bm.RESULT_LATENCY

    plan.set(clear_result=result_of(second, 40), given_result=result_of(second, 55))
    third = plan.params["given_result"] + 500
    plan.set(third_enable_at=third - 1, dropped_result=result_of(third, 40))
    fourth = plan.params["dropped_result"] + 500
    plan.set(fourth_enable_at=fourth - 1, fourth_result=result_of(fourth, 40))
    plan.end = fourth + 55 * length
    plan.set(end=plan.end, cycle_budget=plan.end + 200_000, enable_at=ENABLE_AT)
    # background everywhere, and bursts after the threshold change, after the double commit and in each enable
    rates = flat_rates(170, per_band=(20, 20, 20, 10), rng=plan.rng)
    rates[48:50, 0:3, 1] += 70
    rates[150:152, 1:4, 2] += 70
    plan.background(np.array(bounds[:170]), np.diff(np.array(bounds[:171])), rates, veto=0.1)
    # LATCH 4 makes the instances ready 32 bins after an enable
    for enable, until, bursts in ((second, third, (40, 55)), (third, fourth, (40,)), (fourth, plan.end, (40,))):
        bins = (until - enable) // length
        rates = flat_rates(bins, per_band=(20, 20, 20, 10), rng=plan.rng)
        for number in bursts:
            rates[number, 0:3, 1] += 80
        plan.background(*grid(enable, bins, length), rates, veto=0.1)
    return plan


def burst_reset_alone(seed):
    start = ENABLE_AT + 1
    settings = bm.Settings(bin_cycles=SHORT_BIN, tau=2, latch=2, level_en=0x7, holdoff=8)
    boundary = lambda n: start + n * SHORT_BIN  # noqa: E731
    reset_at = boundary(35) + 500
    release = reset_at + 24
    # the first cycle after the internal reset is release + 2: an APB setup phase and a feed entry there
    first_cycle = release + 2
    reenable = first_cycle + 400
    restart = reenable + 1
    end = restart + 50 * SHORT_BIN + 2000
    plan = Plan(seed, end)
    plan.settings(settings)
    plan.set(enable_at=ENABLE_AT, reset_at=reset_at, reset_release=release, first_cycle=first_cycle,
             reenable_at=reenable, burst_bin=30, first_result=boundary(31) + bm.RESULT_LATENCY)
    rates = flat_rates(36, per_band=(20, 20, 20, 10), rng=plan.rng)
    rates[30:32, 0:3, 1] += 80
    plan.background(*grid(start, 36), rates)
    rates = flat_rates(50, per_band=(20, 20, 20, 10), rng=plan.rng)
    rates[30:32, 1:4, 2] += 80
    plan.background(*grid(restart, 50), rates)
    plan.place([(first_cycle, 0, 0, 0, 0, 20), (first_cycle, 1, 3, 2, 0, 300), (restart - 1, 2, 1, 1, 0, 40),
                (restart, 3, 2, 3, 0, 40)])
    return plan


def burst_random(seed):
    rng = np.random.default_rng(1000 + seed)
    plan = Plan(seed, 0)
    bin_cycles = int(rng.integers(4096, 6000))
    top = int(rng.integers(1, 7))
    level_en = int(rng.integers(0, 1 << top)) | 1 << top

    def thresholds():
        return dict(min_excess=int(rng.integers(0, 24)), holdoff=int(rng.integers(0, 24)),
                    k2=tuple(int(x) for x in rng.integers(16, 600, 10)), min_detectors=int(rng.integers(1, 3)),
                    ranges=tuple(int(x) for x in rng.integers(0, 16, 4)), range_en=int(rng.integers(1, 16)),
                    inst_en=int(rng.integers(1, 16)))

    settings = bm.Settings(bin_cycles=bin_cycles, tau=int(rng.integers(0, 5)), latch=int(rng.integers(top, top + 2)),
                           level_en=level_en, edges=tuple(sorted(int(x) for x in rng.integers(1, 512, 3))),
                           exclude_veto=int(rng.integers(0, 2)),
                           ch_mask=tuple(0xFFFF & ~(1 << int(rng.integers(0, 16))) for _ in range(4)), **thresholds())
    plan.settings(settings)
    start = ENABLE_AT + 1
    bins = 550
    accesses_end = start + bins * bin_cycles
    # scripted transfers after the enable: reads, commits, interrupt writes, a disable and enable
    script = []
    cycle = start + 2000
    registers = [bm.STATUS, bm.BIN_NUMBER, bm.INST_STATE, bm.IRQ_STATUS, bm.TRIGGERS, bm.REC_BIN, bm.REC_INFO,
                 bm.rec_s(0), bm.rec_b(1), bm.rec_s(2), bm.rec_b(3), bm.SATURATED_BINS, bm.TESTS, bm.CTRL,
                 bm.CONFIG_CORRECTIONS, 0x038, 0x0E8, 0x041]
    # Restarts of every history (history commits, the disable and enable, live gaps) are spaced so that
    # each history gets through the warm-up of the largest TAU and two latches, and then runs tests for
    # a latch period or 24 bins. At LATCH 7 that is 404 bins, so the disable comes late in the run. Once
    # a history could not be ready before the end, restarts may come at any time.
    latch_bins = 1 << settings.latch
    warm_up = (1 << 4) + 2 * latch_bins + 4
    spacing = warm_up + max(latch_bins, 24)
    bin_length = bin_cycles
    restarted_at = start
    # (cycle, bin length) of each restart
    restarts = [(start, bin_cycles)]
    toggled = False
    toggle_from = start + bins * bin_cycles // 2 if 2 * spacing <= bins else start + bins * bin_cycles * 85 // 100
    gaps = 0

    def may_restart(cycle, length):
        """Whether a restart in this cycle, with bins of the given length after it, keeps the spacing."""
        late = restarted_at + warm_up * bin_length >= accesses_end
        if cycle < restarted_at + spacing * bin_length and not late:
            return False
        return toggled or cycle + bin_length + spacing * length <= toggle_from

    def restart(at, length):
        nonlocal restarted_at, bin_length
        restarted_at, bin_length = at, length
        restarts.append((at, length))

    def add_gap(first):
        nonlocal gaps
        gaps += 1
        plan.gap(int(rng.integers(0, 4)), first, first + int(rng.integers(1, 5000)))

    while cycle < accesses_end:
        if not toggled and cycle >= toggle_from and cycle >= restarted_at + spacing * bin_length:
            toggled = True
            script.append((cycle, "W", bm.CTRL, 0, 0xF))
            cycle += int(rng.integers(8, 3000))
            script.append((cycle, "W", bm.CTRL, 1, 0xF))
            restart(cycle, bin_length)
            cycle += 8
            if gaps < 4 and rng.random() < 0.5:
                add_gap(cycle + int(rng.integers(0, bin_length)))
        choice = rng.random()
        if choice < 0.6:
            script.append((cycle, "R", int(rng.choice(registers)), 0, 0))
        elif choice < 0.8:
            # new thresholds, and now and then a history setting, committed
            change = thresholds()
            roll = rng.random()
            if roll < 0.15:
                change["tau"] = int(rng.integers(0, 5))
            elif roll < 0.3:
                change["bin_cycles"] = int(rng.integers(4096, 6000))
            new = bm.Settings(**{**settings.__dict__, **change})
            if new.history() != settings.history():
                if may_restart(cycle, new.bin_cycles):
                    restart(cycle + bin_length + 2, new.bin_cycles)
                    if gaps < 4 and rng.random() < 0.5:
                        add_gap(restarted_at + int(rng.integers(0, bin_length)))
                else:
                    new = with_fields(new, tau=settings.tau, bin_cycles=settings.bin_cycles)
            for address, value in sorted(new.images().items()):
                if value != settings.images()[address] or rng.random() < 0.05:
                    script.append((cycle, "W", address, value, 0xF))
                    cycle += 8
            script.append((cycle, "W", bm.COMMIT, 1, 0xF))
            settings = new
        elif choice < 0.85:
            # a commit refused for a level above LATCH, and a write out of range
            script.append((cycle, "W", bm.TESTS, settings.images()[bm.TESTS] | 1 << 9, 0xF))
            cycle += 8
            script.append((cycle, "W", bm.COMMIT, 1, 0xF))
            cycle += 8
            script.append((cycle, "W", bm.TESTS, settings.images()[bm.TESTS], 0xF))
            cycle += 8
            script.append((cycle, "W", bm.BIN_CYCLES, int(rng.choice([100, 1 << 24, (1 << 23) + 1])), 0xF))
        elif choice < 0.90:
            # access rules: read-only and absent addresses, unaligned ones, byte writes that merge into a
            # shadowed register and are range checked on the result, reserved bits, and pprot
            images = settings.images()
            cases = [
                ("W", int(rng.choice([bm.ID, bm.STATUS, bm.TRIGGERS, bm.REC_INFO, bm.rec_b(2)])), 0x1234, 0xF),
                ("W", int(rng.choice([0x038, 0x060, 0x0A8, 0x0E8, 0x100, 0xFFC])), 0xFFFF_FFFF, 0xF),
                ("W", int(rng.choice([0x081, 0x00A, 0x09F])), 0, 0xF),
                ("R", int(rng.choice([bm.COMMIT, bm.ID, bm.VERSION, bm.BANDS, bm.AVERAGE, bm.RANGES])), 0, 0),
                ("W", bm.BIN_CYCLES, 0x0080_0000 | images[bm.BIN_CYCLES], 0b0100),
                ("W", bm.BIN_CYCLES, 0xFF00_0000, 0b1000),
                ("W", bm.BIN_CYCLES, images[bm.BIN_CYCLES] & 0xFF00, 0b0010),
                ("W", bm.AVERAGE, 0x0D00, 0b0010),
                ("W", bm.AVERAGE, images[bm.AVERAGE] | 0xFFFF_0000, 0b1101),
                ("W", bm.TESTS, 0x5000_0000 | images[bm.TESTS], 0b1000),
                ("W", bm.TESTS, images[bm.TESTS], 0b1000),
                ("W", bm.CTRL, 0xFFFF_FFFF, 0b1110),
                ("W", bm.COMMIT, 0xFFFF_FFFE, 0xF),
            ]
            kind, address, data, strobe = cases[int(rng.integers(0, len(cases)))]
            prot = int(rng.integers(0, 8))
            script.append((cycle, kind, address, data, strobe | prot << 4))
        elif choice < 0.97:
            script.append((cycle, "W", bm.IRQ_STATUS, int(rng.integers(0, 8)), 0xF))
            cycle += 8
            script.append((cycle, "W", bm.IRQ_MASK, int(rng.integers(0, 8)), int(rng.integers(0, 16))))
        elif gaps < 4 and may_restart(cycle, bin_length):
            # a live gap of one instance, spaced as a restart of all
            add_gap(cycle)
            restart(cycle + 5000 + bin_length, bin_length)
        cycle += int(rng.integers(8, 3 * bin_cycles))
    plan.script = script
    end = accesses_end + 8000
    plan.end = end
    plan.params.update({"end": end, "cycle_budget": end + 200_000, "enable_at": ENABLE_AT, "scripted": 1})
    # Background at random rates per instance and band, with bursts of random shape. A third of the
    # bursts fall where the histories can be in tests.
    per_bin = 4096
    count = (end - start) // per_bin + 1
    rates = flat_rates(count, per_band=tuple(rng.integers(5, 40, 4)), spread=0.3, rng=rng)
    stretches = []
    for (at, length), (following, _) in zip(restarts, restarts[1:] + [(end, 0)]):
        first = (at + warm_up * length - start) // per_bin
        last = min((following - start) // per_bin, count - 40)
        if last > first:
            stretches.append((first, last))
    spans = np.array([last - first for first, last in stretches], dtype=float)
    # the lowest level enabled tests once every 2^(t - 1) bins over a window of 2^t
    lowest = 1 << ((level_en & -level_en).bit_length() - 1)
    for index in range(30):
        if index % 3 == 0 and stretches:
            first, last = stretches[int(rng.choice(len(stretches), p=spans / spans.sum()))]
            first = int(rng.integers(first, last))
            length = min(int(rng.integers(lowest, lowest + 30)), count - first)
        else:
            first = int(rng.integers(50, count - 40))
            length = int(rng.integers(1, 30))
        amplitude = float(rng.uniform(0.3, 3.0))
        instances = rng.random(4) < 0.6
        bands = rng.random(4) < 0.6
        shape = np.sin(np.linspace(0, np.pi, length + 2)[1:-1]) * amplitude
        rates[first:first + length] *= 1.0 + shape[:, None, None] * np.outer(instances, bands)[None]
    plan.background(*grid(start, count, per_bin), rates, edges=settings.edges, veto=0.1)
    return plan


# (bin in which the commit lands, levels, ranges, MIN_DETECTORS, instances enabled, bin that fires)
SWEEP_PHASES = ((1100, 0x100, 0x1, 2, 0xF, 1151), (1160, 0x080, 0x1, 3, 0x7, 1215), (1220, 0x040, 0x1, 4, 0xF, 1247),
                (1250, 0x020, 0x1, 1, 0xF, 1263), (1265, 0x010, 0x1, 1, 0xF, 1271), (1273, 0x008, 0x1, 1, 0xF, 1275),
                (1277, 0x004, 0x1, 1, 0xF, 1277), (1279, 0x002, 0x1, 1, 0xF, 1279), (1281, 0x001, 0x1, 1, 0xF, 1281),
                (1283, 0x001, 0x2, 1, 0xF, 1283), (1285, 0x001, 0x4, 1, 0xF, 1285), (1287, 0x001, 0x8, 1, 0xF, 1287))
SWEEP_STEP_BIN = 900
SWEEP_DISABLE_BIN = 1290


def burst_level_sweep(seed):
    start = ENABLE_AT + 1
    bins = SWEEP_DISABLE_BIN + 1
    boundary = lambda n: start + n * SHORT_BIN  # noqa: E731
    plan = Plan(seed, boundary(SWEEP_DISABLE_BIN) + 3000)
    # Only level 9 at first, which fires at bin 1,023, the first bin with two latches after the warm-up. Every
    # test passes when S is at least B, and the rates double at bin 900, while the latch in use until bin
    # 1,535 is the one of bin 511. So each phase fires at the first step of its one level.
    first = bm.Settings(bin_cycles=SHORT_BIN, tau=6, latch=9, level_en=0x200, range_en=0x1, min_detectors=1,
                        min_excess=0, holdoff=0, k2=(0,) * 10)
    plan.settings(first)
    plan.set(enable_at=ENABLE_AT, phases=len(SWEEP_PHASES) + 1, phase0_level=9, phase0_range=0,
             phase0_result=boundary(1024) + bm.RESULT_LATENCY)
    previous = first
    for index, (number, levels, ranges, detectors, instances, fires) in enumerate(SWEEP_PHASES, 1):
        settings = with_fields(previous, level_en=levels, range_en=ranges, min_detectors=detectors,
                               inst_en=instances)
        prefix = f"phase{index}_"
        plan.params.update(changed_params(previous, settings, prefix))
        plan.set(**{prefix + "commit_at": boundary(number) + 300, prefix + "level": levels.bit_length() - 1,
                    prefix + "range": ranges.bit_length() - 1, prefix + "detectors": detectors,
                    prefix + "result": boundary(fires + 1) + bm.RESULT_LATENCY})
        previous = settings
    # then a disable in the middle of a pass
    plan.set(disable_at=boundary(SWEEP_DISABLE_BIN) + 100)
    rates = flat_rates(bins, per_band=(20, 20, 20, 20))
    rates[SWEEP_STEP_BIN:] *= 2
    plan.background(*grid(start, bins), rates)
    return plan


# word places of the settings, by index from 0x080
SETTING_WORDS = tuple(range(10)) + tuple(range(16, 26))
# words whose every copy is upset in each set: BIN_CYCLES, BANDS, TESTS, RANGES, MIN_EXCESS, K2(0)
KEY_WORDS = (0, 1, 6, 7, 8, 16)
BULK_ROUNDS = 1094


def burst_config_upset(seed):
    start = ENABLE_AT + 1
    boundary = lambda n: start + n * SHORT_BIN  # noqa: E731
    base = bm.Settings(bin_cycles=SHORT_BIN, tau=3, latch=3, level_en=0xF, holdoff=8, k2=(300,) * 10, min_excess=20)
    thresholds = with_fields(base, holdoff=12, min_excess=24, k2=(320,) * 10)
    later = with_fields(thresholds, holdoff=10, min_excess=18, k2=(280,) + (320,) * 9)
    history = with_fields(later, tau=2)
    plan = Plan(seed, 0)
    plan.settings(base)
    rng = plan.rng

    # Watched upsets in bins 3 to 29, eight a bin, where no write or COMMIT loads a word. Each flips
    # a bit that is set in the word when there is one, so that a copy taken alone would change it.
    images = base.images()
    upsets = []
    for settings_set in range(bm.NUM_SETS):
        for word in SETTING_WORDS:
            copies = range(3) if word in KEY_WORDS else [(word + settings_set + seed) % 3]
            for copy in copies:
                upsets.append((settings_set, word, copy))
    order = rng.permutation(len(upsets))
    slots = [boundary(n) + 300 + 450 * j for n in range(3, 30) for j in range(8)]
    assert len(slots) >= len(upsets)
    for index, item in enumerate(order):
        settings_set, word, copy = upsets[item]
        address = 0x080 + 4 * word
        used = bm.SHADOW_FIELDS[address]
        candidates = [b for b in range(32) if images[address] >> b & 1] or [b for b in range(32) if used >> b & 1]
        plan.set(**{f"upset{index}_at": slots[index], f"upset{index}_set": settings_set, f"upset{index}_word": word,
                    f"upset{index}_copy": copy, f"upset{index}_bit": int(rng.choice(candidates))})
    # Then upsets of the active words that decide the passes of bursts at bins 32 and 47, each of which
    # would change the trigger or the bins if a copy acted alone. (cycle, word, bit) with the copy turned
    # on for each burst.
    deciding = ((2, 8, 15), (150, 6, 0), (300, 16, 11), (450, 7, 1), (600, 6, 24), (750, 9, 3), (900, 6, 29),
                (4096 - 40, 0, 12), (4096 + 300, 1, 3))
    index = len(upsets)
    for turn, burst in enumerate((32, 47)):
        for step, (offset, word, bit) in enumerate(deciding):
            plan.set(**{f"upset{index}_at": boundary(burst + 1) + offset, f"upset{index}_set": bm.ACTIVE_SET,
                        f"upset{index}_word": word, f"upset{index}_copy": (step + turn) % 3, f"upset{index}_bit": bit})
            index += 1
    plan.set(upsets=index)
    for word in SETTING_WORDS:
        plan.params[f"used_{word}"] = bm.SHADOW_FIELDS[0x080 + 4 * word]

    # commits: thresholds at bin 50, thresholds at bin 55 late in the bin, TAU at bin 70
    plan.params.update(changed_params(base, thresholds, "a_"))
    plan.params.update(changed_params(thresholds, later, "c_"))
    plan.params.update(changed_params(later, history, "d_"))
    plan.set(a_commit_at=boundary(50) + 300, a_active_at=boundary(51), a_min_excess=thresholds.min_excess,
             c_commit_at=boundary(55) + 2000, c_active_at=boundary(56), d_commit_at=boundary(70) + 300,
             d_active_at=boundary(71))

    # bulk upsets from bin 75, with a pause after round 400
    bulk_at = boundary(75) + 100
    bulk_end = bulk_at + 100 * BULK_ROUNDS + 200
    plan.set(bulk_at=bulk_at, bulk_rounds=BULK_ROUNDS, bulk_pause=400)
    bins = (bulk_end + 2000 - start) // SHORT_BIN + 12
    plan.end = boundary(bins) + bm.RESULT_LATENCY + 2000
    plan.set(end=plan.end, cycle_budget=plan.end + 200_000, enable_at=ENABLE_AT)

    rates = flat_rates(bins + 1, per_band=(20, 20, 20, 10), rng=rng)
    for first in (32, 47, 62, 92, 100, bins - 6):
        rates[first:first + 2, 0:3, 1] += 70
    plan.background(*grid(start, bins + 1), rates, veto=0.05)
    return plan


def burst_saturated_count(seed):
    start = ENABLE_AT + 1
    settings = bm.Settings(bin_cycles=SHORT_BIN, tau=0, latch=0, level_en=0x1, range_en=0x1, ranges=(0xF, 0, 0, 0),
                           min_detectors=1, min_excess=0, holdoff=0, k2=(0,) * 10)
    flood_cycles = 65_540
    long_cycles = 400_000
    flood = with_fields(settings, bin_cycles=flood_cycles)
    long = with_fields(settings, bin_cycles=long_cycles)
    short_bins = 270
    flood_bins = 17
    long_bins = 3
    plan = Plan(seed, 0)
    plan.settings(settings)
    accesses = planned_setup(settings)
    short_start = start
    flood_commit = short_start + short_bins * SHORT_BIN + 2000
    add_commit(accesses, settings, flood, flood_commit)
    # the first bin of 65,540 cycles restarts every history and is left empty
    flood_start = short_start + (short_bins + 1) * SHORT_BIN
    first_flood = flood_start + flood_cycles
    long_commit = first_flood + flood_bins * flood_cycles + 300
    add_commit(accesses, flood, long, long_commit)
    long_start = first_flood + (flood_bins + 1) * flood_cycles
    end = long_start + (long_bins + 1) * long_cycles + bm.RESULT_LATENCY + 2000
    bounds = sorted(boundaries_of(accesses, end))
    assert flood_start in bounds and long_start in bounds
    plan.end = end
    plan.params.update(changed_params(settings, flood, "flood_"))
    plan.params.update(changed_params(flood, long, "long_"))

    # Short bins: instance 0 gets n + 10 reports in bin n on lane 0, so every pass from bin 2 on fires
    # (K2 and MIN_EXCESS 0 pass when S is at least B, the count of an earlier bin), and the trigger
    # number wraps.
    rows = []
    for number in range(short_bins):
        for index in range(number + 10):
            rows.append((short_start + number * SHORT_BIN + 100 + index, 0, 0, int(index % 4), 0, 20))
    plan.place(rows)
    rates = flat_rates(short_bins, per_band=(3, 3, 3, 3), rng=plan.rng)
    rates[:, 0] = 0
    plan.background(*grid(short_start, short_bins), rates)

    # Flooded bins: every lane valid for 65,535 cycles, lane L in band L, so all 16 counts end their
    # bin at 65,535, except in bin 5, where lane 1 of instance 2 misses the first cycle.
    spectrum = (3, 20, 60, 300)
    for number in range(flood_bins):
        first = first_flood + number * flood_cycles + 2
        lanes = [(instance, lane) for instance in range(bm.NUM_INSTANCES) for lane in range(bm.NUM_LANES)]
        if number == 5:
            plan.hold([(first, i, lane, lane, 0, spectrum[lane]) for i, lane in lanes if (i, lane) != (2, 1)], 1)
            first += 1
            plan.hold([(first, i, lane, lane, 0, spectrum[lane]) for i, lane in lanes], 65_534)
        else:
            plan.hold([(first, i, lane, lane, 0, spectrum[lane]) for i, lane in lanes], 65_535)

    # Long bins: sparse reports, with instance 0 on a rising count again
    rows = []
    for number in range(long_bins + 1):
        for index in range(50 + 20 * number):
            rows.append((long_start + number * long_cycles + 1000 + 3000 * index, 0, 1, 0, 0, 40))
    plan.place(rows)
    rates = flat_rates(long_bins + 1, per_band=(30, 30, 30, 30), rng=plan.rng)
    rates[:, 0] = 0
    plan.background(*grid(long_start, long_bins + 1, long_cycles), rates)

    result = lambda boundary: boundary + bm.RESULT_LATENCY  # noqa: E731
    plan.set(enable_at=ENABLE_AT, end=end, cycle_budget=end + 200_000, short_bins=short_bins,
             wrap_read_at=result(short_start + short_bins * SHORT_BIN) + 100, flood_commit_at=flood_commit,
             long_commit_at=long_commit, flood_bins=flood_bins,
             saturated_239_at=result(first_flood + 15 * flood_cycles) + 100,
             saturated_255_at=result(first_flood + 16 * flood_cycles) + 100,
             saturated_271_at=result(first_flood + 17 * flood_cycles) + 100,
             long_read_at=result(long_start + long_bins * long_cycles) + 100, long_cycles=long_cycles)
    return plan


def burst_longest_bin(seed):
    start = ENABLE_AT + 1
    longest = bm.BIN_CYCLES_MAX
    plan = Plan(seed, start + longest + bm.RESULT_LATENCY + 2000)
    plan.settings(bm.Settings(bin_cycles=longest, tau=0, latch=0, level_en=0x1))
    # Band 2 of instance 1 ends bin 0 at exactly 65,535, one report every 128 cycles with the last in
    # the bin's last cycle, so the saturated count shows in the result cycle of a bin of the longest
    # length.
    last = start + longest - 1
    # A bin one cycle short would end the count at 65,534, and one cycle long would move the result.
    plan.place([(last - 128 * index, 1, index % 4, 0, 0, 60) for index in range(65_535)])
    rates = flat_rates(1, per_band=(200, 200, 200, 200), rng=plan.rng)
    rates[0, 1, 2] = 0
    plan.background(*grid(start, 1, longest), rates)
    plan.set(enable_at=ENABLE_AT, boundary=start + longest, result=start + longest + bm.RESULT_LATENCY)
    return plan


# cycles after the boundary in which each disable acts: 0 stops the block before the pass, 1 to 1,023
# drop the pass in progress, and 1,024 is its result cycle, which keeps it
DISABLE_DISTANCES = (500, 1, 1021, 1024, 1022, 1023, 0)
SATURATING_BIN = 20_000


def burst_disable_saturated(seed):
    settings = bm.Settings(bin_cycles=SATURATING_BIN, tau=0, latch=0, level_en=0x1, range_en=0x1, min_detectors=1,
                           holdoff=4)
    plan = Plan(seed, 0)
    plan.settings(settings)
    # Each step enables the block, floods band 1 of instance 0 and band 3 of instance 2 on all four lanes
    # for 16,400 cycles of bin 2, which saturates both counts and fires at level 0, and disables it at
    # the distance of the step from the boundary that ends bin 2.
    enable_done = ENABLE_AT
    kept = 0
    for step, distance in enumerate(DISABLE_DISTANCES):
        start = enable_done + 1
        boundary = start + 3 * SATURATING_BIN
        flood = start + 2 * SATURATING_BIN + 500
        plan.hold([(flood, instance, lane, lane, 0, spectrum_bin) for instance, spectrum_bin in ((0, 20), (2, 300))
                   for lane in range(bm.NUM_LANES)], 16_400)
        rates = flat_rates(3, per_band=(10, 10, 10, 10), rng=plan.rng)
        plan.background(*grid(start, 3, SATURATING_BIN), rates)
        kept += 2 * int(distance >= bm.RESULT_LATENCY)
        prefix = f"step{step}_"
        plan.set(**{prefix + "enable_at": enable_done, prefix + "boundary": boundary,
                    prefix + "distance": distance, prefix + "disable_at": boundary + distance - 1,
                    prefix + "read_at": boundary + bm.RESULT_LATENCY + 200, prefix + "saturated": kept,
                    prefix + "kept": int(distance >= bm.RESULT_LATENCY)})
        enable_done = boundary + bm.RESULT_LATENCY + 2000
    plan.end = enable_done
    plan.set(steps=len(DISABLE_DISTANCES), end=plan.end, cycle_budget=plan.end + 200_000)
    return plan


RETRIGGER_TAUS = (1, 2, 3)


def retrigger_spikes(first, span):
    """Spike bins: a trigger, one exactly span bins after it, one span + 1 bins after that, one more
    span + 1 bins on, and one exactly span bins after the last."""
    bins = [first, first + span, first + 2 * span + 1, first + 3 * span + 2, first + 4 * span + 2]
    return bins, [False, True, False, False, True]


def burst_retrigger_distance(seed):
    start = ENABLE_AT + 1
    boundary = lambda n: start + n * SHORT_BIN  # noqa: E731
    base = bm.Settings(bin_cycles=SHORT_BIN, latch=0, level_en=0x1, range_en=0x1, min_detectors=2, min_excess=40,
                       k2=(16,) * 10)
    plan = Plan(seed, 0)
    # Each phase commits its TAU with HOLDOFF 2^TAU - 1, so that a retrigger exactly 2^TAU bins after a
    # trigger is the first bin out of its hold-off. The TAU commit restarts every history, which is ready
    # again 2^TAU + 2 bins later with LATCH 0.
    spikes = []
    number = 10
    previous = None
    for phase, tau in enumerate(RETRIGGER_TAUS):
        span = 1 << tau
        settings = with_fields(base, tau=tau, holdoff=span - 1)
        prefix = f"phase{phase}_"
        if previous is None:
            plan.settings(settings)
            first = number
        else:
            plan.params.update(changed_params(previous, settings, prefix))
            plan.set(**{prefix + "commit_at": boundary(number) + 300})
            first = number + span + 6
        bins, retriggers = retrigger_spikes(first, span)
        for index, (spike, retrigger) in enumerate(zip(bins, retriggers)):
            key = f"{prefix}spike{index}_"
            plan.set(**{key + "bin": spike, key + "result": boundary(spike + 1) + bm.RESULT_LATENCY,
                        key + "frozen": int(not retrigger)})
        spikes += bins
        plan.set(**{prefix + "tau": tau, prefix + "spikes": len(bins)})
        previous = settings
        number = bins[-1] + span + 8
    plan.set(phases=len(RETRIGGER_TAUS), enable_at=ENABLE_AT)
    plan.end = boundary(number) + bm.RESULT_LATENCY + 1500
    plan.set(end=plan.end, cycle_budget=plan.end + 200_000)
    rates = flat_rates(number, per_band=(20, 20, 20, 10), rng=plan.rng)
    for spike in spikes:
        rates[spike, 0, 1] += 300
        rates[spike, 2, 1] += 300
    plan.background(*grid(start, number), rates)
    return plan


TESTS = {
    name: func
    for name, func in list(globals().items())
    if callable(func) and name.startswith("burst_") and getattr(func, "__module__", None) == __name__
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    if args.test not in TESTS:
        print(f"gen.py: no stimulus for test {args.test}", file=sys.stderr)
        return 2
    plan = TESTS[args.test](args.seed)
    plan.write(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
