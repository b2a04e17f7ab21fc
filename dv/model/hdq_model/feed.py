"""Burst feed of the instance: the entry of every report that counts in FLUX, and the live bit."""

from __future__ import annotations

from dataclasses import dataclass

from . import config, spectra
from .channel import NEVER

NUM_LANES = 4
NUM_SLOTS = 4
LANE_BITS = 13

# Port timing of the specification, in cycles
FEED_LATENCY = 2  # the entry of a report admitted in cycle A is at the port in A + 2
BIN_MAP_DELAY = 0  # its bin uses CH_SPEC as active in A
LIVE_LAG = 2  # live at the port in cycle c is the state of cycle c - 2
INTERNAL_RESET_CYCLES = 2  # the logic leaves reset on the second edge after the release edge
# A channel takes a set in the cycle of its trigger status, M(n) + s + 18
TAKE_STATUS_DELAY = 18
SYSTEM_ACTIVE_DELAY = 1  # system settings are active in the cycle after the COMMIT
LOCK_DELAY = 2  # the lanes count as locked from M(i) + 2, i the first sample of a lock


@dataclass(frozen=True)
class Entry:
    cycle: int
    lane: int
    slot: int
    veto: bool
    bin: int


def entries(decisions, system_at, stop: int) -> list[Entry]:
    """The feed entry of every report that reaches admission, in port cycle order.

    `system_at(cycle)` gives the system settings active in a cycle, whose bin
    map bins the report.
    """
    found = []
    for cycle, report in decisions:
        if report.discarded or cycle + FEED_LATENCY >= stop:
            continue
        event = report.event
        offset, shift = system_at(cycle + BIN_MAP_DELAY).spec_bins[report.channel]
        where = spectra.bin_of(event.event_class, event.energy, offset, shift)
        veto = report.vetoed and not report.discarded
        found.append(Entry(cycle + FEED_LATENCY, report.channel // NUM_SLOTS, report.channel % NUM_SLOTS, veto, where))
    return sorted(found, key=lambda entry: (entry.cycle, entry.lane))


def _system_differs(old: config.SettingSet, new: config.SettingSet) -> bool:
    """A committed set that changes which reports count or their bins: bin maps, pairs, CPD mask or VETO.ACTION.

    VETO_WINDOW is a channel setting, so its change counts at each channel's take.
    """
    before, after = old.system, new.system
    return (
        before.spec_bins != after.spec_bins
        or before.pairs != after.pairs
        or before.pair_window != after.pair_window
        or before.cpd_mask != after.cpd_mask
        or before.veto_discard != after.veto_discard
    )


def change_cycles(channel_results, timeline, commit_sets) -> list[int]:
    """Cycles that clear live for one cycle.

    A channel's take of a set whose channel settings differ from its active
    ones counts in the cycle of the trigger status that takes it, M(n) + s +
    18 for a take at n. The model records a forced apply at a as a take at
    a - 1, which gives M(a) + s + 14, the cycle before its new active set. A
    COMMIT that
    changes a bin map, a pair, PAIR_WINDOW, CPD_MASK or VETO.ACTION counts in
    the cycle its system settings become active.
    """
    cycles = set()
    for result in channel_results:
        slot = result.channel % NUM_SLOTS
        for (_, before, _, _), (sample, after, _, _) in zip(result.applied, result.applied[1:]):
            if after != before:
                cycles.add(int(timeline.edge_of(sample, slot)) + TAKE_STATUS_DELAY)
    previous = config.SettingSet()
    for active, settings in commit_sets:
        if _system_differs(previous, settings):
            cycles.add(active)
        previous = settings
    return sorted(cycles)


def _ctrl_off(value: int) -> bool:
    """ACQ_EN clear or a TEST_PATTERN bit set."""
    return not value & 1 or bool(value >> 4 & 0xF)


def _merge(intervals):
    merged = []
    for start, end in sorted(intervals):
        if start >= end:
            continue
        if merged and start <= merged[-1][1]:
            merged[-1][1] = max(merged[-1][1], end)
        else:
            merged.append([start, end])
    return [(start, end) for start, end in merged]


def live_on(release: int, stop: int, apb, lock_spans, changes, gaps=()) -> list[tuple[int, int]]:
    """Port cycles [start, end) in which live is 1, within one reset epoch.

    The state of cycle x is live when the internal reset has ended, ACQ_EN is
    set, no TEST_PATTERN bit is set, all lanes are locked, adc_valid is high
    on every lane at the port and x is no change cycle. A CTRL write that
    completes in w acts from w + 1. `lock_spans` lists the cycles [from, to)
    in which the lanes are locked, and `gaps` the cycles [from, to) in which a
    lane's adc_valid is low.
    """
    off = [(-NEVER, release + INTERNAL_RESET_CYCLES)]
    ctrl, since = 0, release
    for access in apb:
        if not access.write or access.error or access.address != config.REG_CTRL:
            continue
        if _ctrl_off(ctrl):
            off.append((since, access.cycle + 1))
        ctrl = config.merge_bytes(ctrl, access.data, access.strobe)
        since = access.cycle + 1
    if _ctrl_off(ctrl):
        off.append((since, NEVER))
    locked = _merge((start, end) for start, end in lock_spans)
    edge = -NEVER
    for start, end in locked:
        off.append((edge, start))
        edge = end
    off.append((edge, NEVER))
    off += [(cycle, cycle + 1) for cycle in changes]
    off += list(gaps)
    on = []
    edge = release
    for start, end in _merge(off):
        if start > edge:
            on.append((edge, start))
        edge = max(edge, end)
    if edge < NEVER:
        on.append((edge, NEVER))
    shifted = []
    for start, end in on:
        start, end = max(start + LIVE_LAG, release), min(end + LIVE_LAG, stop)
        if start < end:
            shifted.append((start, end))
    return shifted


def decode_lanes(bits: int):
    """(lane, valid, slot, veto, bin) of each lane in the 52 lane bits of the port."""
    for lane in range(NUM_LANES):
        value = bits >> (LANE_BITS * lane) & ((1 << LANE_BITS) - 1)
        yield lane, bool(value >> 12 & 1), value >> 10 & 3, bool(value >> 9 & 1), value & 0x1FF


def observed_live(changes, end: int) -> list[tuple[int, int]]:
    """Intervals [start, end) of live 1 from the logged changes, up to the last cycle logged."""
    on = []
    start = None
    for cycle, value in changes:
        if value and start is None:
            start = cycle
        elif not value and start is not None:
            on.append((start, cycle))
            start = None
    if start is not None:
        on.append((start, end + 1))
    return on


def interval_differences(want, seen, low: int, high: int):
    """Spans [start, end) inside [low, high) where two interval sets disagree, with the expected value."""
    points = sorted({low, high} | {edge for start, end in want + seen for edge in (start, end) if low < edge < high})

    def inside(intervals, cycle):
        return any(start <= cycle < end for start, end in intervals)

    spans = []
    for start, end in zip(points, points[1:]):
        expected, found = inside(want, start), inside(seen, start)
        if expected != found:
            if spans and spans[-1][1] == start and spans[-1][2] == expected:
                spans[-1] = (spans[-1][0], end, expected)
            else:
                spans.append((start, end, expected))
    return spans
