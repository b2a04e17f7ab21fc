"""Constant-fraction timing of one channel, in exact integers."""

from __future__ import annotations

from dataclasses import dataclass

import numpy as np

FRACTION_STEPS = 16
EIGHTHS = 8


@dataclass(frozen=True)
class CfdEvent:
    """What the timing needs of one event: open, qualification, report point and window.

    An early report (by a forced apply) takes no crossing after its report point.
    """

    open: int
    qualified: int
    report: int
    window: int
    early: bool = False


@dataclass(frozen=True)
class CfdTime:
    """The event's timing: crossing n0 (None without one), time sample, fraction and NO_CFD."""

    crossing: int | None
    sample: int
    fraction: int
    no_cfd: bool


@dataclass
class Crossings:
    sample: np.ndarray
    fraction: np.ndarray
    usable: np.ndarray


def _per_sample(value, length: int) -> np.ndarray:
    array = np.asarray(value, dtype=np.int64)
    if array.ndim == 0:
        array = np.full(length, int(array), dtype=np.int64)
    if len(array) != length:
        raise ValueError("a per-sample setting must have one value a sample")
    return array


def segments(restart, valid) -> np.ndarray:
    """First sample of the filter history that each sample belongs to.

    Sample 0 and every flagged sample start a history, and so does the first
    valid sample after an invalid one.
    """
    restart = np.asarray(restart, dtype=bool).copy()
    valid = np.asarray(valid, dtype=bool)
    length = len(restart)
    if length:
        restart[0] = True
        restart[1:] |= valid[1:] & ~valid[:-1]
    index = np.arange(length, dtype=np.int64)
    return np.maximum.accumulate(np.where(restart, index, 0))


def moving_sum(y, shift, start) -> np.ndarray:
    """G(n) = y(n) + ... + y(n - 2^S + 1), with samples before the history's start as 0."""
    y = np.asarray(y, dtype=np.int64)
    index = np.arange(len(y), dtype=np.int64)
    sums = np.concatenate([[0], np.cumsum(y)])
    low = np.maximum(index - (np.int64(1) << shift) + 1, start)
    return sums[index + 1] - sums[low]


def bipolar(total, delay, fraction, start) -> np.ndarray:
    """b(n) = 8 G(n - D) - F G(n), with G before the history's start as 0."""
    index = np.arange(len(total), dtype=np.int64)
    back = index - delay
    delayed = np.where(back >= start, total[np.maximum(back, 0)], 0)
    return EIGHTHS * delayed - fraction * total


def find_crossings(b, arm, saturated, start, valid, delay, shift) -> Crossings:
    """Every crossing with its fraction r and whether it may time an event.

    Armed from b(n) <= -CFD_ARM while b stays at or below 0, within one
    history, and a crossing is the first positive b after an armed sample.
    """
    b = np.asarray(b, dtype=np.int64)
    valid = np.asarray(valid, dtype=bool)
    length = len(b)
    index = np.arange(length, dtype=np.int64)
    low = valid & (b <= 0)
    trigger = valid & (b <= -arm)
    last_trigger = np.maximum.accumulate(np.where(trigger, index, -1))
    last_break = np.maximum.accumulate(np.where(~low, index, -1))
    armed = low & (last_trigger >= np.maximum(last_break + 1, start))
    armed_before = np.concatenate([[False], armed[:-1]])
    hits = np.flatnonzero(valid & (b > 0) & armed_before & (index - 1 >= start))

    before, after = b[hits - 1], b[hits]
    fraction = (FRACTION_STEPS * -before) // (after - before)

    counts = np.concatenate([[0], np.cumsum(np.asarray(saturated, dtype=np.int64))])
    first = np.maximum(hits - delay[hits] - (np.int64(1) << shift[hits]), 0)
    usable = counts[hits + 1] - counts[first] == 0
    return Crossings(hits, fraction.astype(np.int64), usable)


def _step(positions: np.ndarray, sample: int, count: int) -> int:
    """The sample `count` valid samples after `sample` (before it when negative).

    Past either end of the record every sample counts as valid.
    """
    if not len(positions):
        return sample + count
    target = int(np.searchsorted(positions, sample)) + count
    if target < 0:
        return int(positions[0]) + target
    if target >= len(positions):
        return int(positions[-1]) + 1 + target - len(positions)
    return int(positions[target])


def select(found: Crossings, events, start, valid) -> list[CfdTime]:
    """The crossing of every event, in open order, by the window and the previous report point."""
    valid = np.asarray(valid, dtype=bool)
    positions = np.flatnonzero(valid)
    times = found.sample[found.usable]
    fractions = found.fraction[found.usable]
    previous_report = None
    results = []
    for event in sorted(events, key=lambda item: item.open):
        early_edge = _step(positions, event.open, -event.window)
        late_edge = _step(positions, event.open, event.window)
        last = min(late_edge, event.report) if event.early else late_edge
        # a restart after a crossing and at or before q drops it
        floor = max(early_edge, int(start[min(event.qualified, len(start) - 1)]))
        if previous_report is not None:
            floor = max(floor, previous_report + 1)

        chosen = None
        low = np.searchsorted(times, floor)
        high = np.searchsorted(times, min(event.qualified, last), side="right")
        if high > low:
            chosen = high - 1
        else:
            later = np.searchsorted(times, max(event.qualified + 1, floor))
            if later < len(times) and times[later] <= last:
                chosen = later
        if chosen is None:
            results.append(CfdTime(None, event.open, 0, True))
        else:
            crossing = int(times[chosen])
            results.append(CfdTime(crossing, crossing - 1, int(fractions[chosen]), False))
        previous_report = event.report
    return results


def cfd_times(y, saturated, restart, delay, fraction, shift, arm, events, valid=None, total=None) -> list[CfdTime]:
    """The timing of one channel's events.

    y is the baseline-subtracted sample (or give the moving sum G as `total`),
    saturated and restart are per-sample flags, and delay, fraction, shift and
    arm are the settings in force at each sample (one value or an array).
    Events are CfdEvent records.
    """
    source = total if total is not None else y
    length = len(source)
    valid = np.ones(length, dtype=bool) if valid is None else np.asarray(valid, dtype=bool)
    restart = np.zeros(length, dtype=bool) if restart is None else np.asarray(restart, dtype=bool)
    delay = _per_sample(delay, length)
    fraction = _per_sample(fraction, length)
    shift = _per_sample(shift, length)
    arm = _per_sample(arm, length)
    start = segments(restart, valid)
    if total is None:
        values = np.where(valid, np.asarray(y, dtype=np.int64), 0)
        total = moving_sum(values, shift, start)
    total = np.where(valid, np.asarray(total, dtype=np.int64), 0)
    b = bipolar(total, delay, fraction, start)
    found = find_crossings(b, arm, saturated, start, valid, delay, shift)
    return select(found, events, start, valid)
