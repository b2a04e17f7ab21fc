"""One channel from ADC codes to Schmitt opens, events and live samples."""

from __future__ import annotations

from dataclasses import dataclass, replace

import numpy as np

from . import cfd, shaping
from .config import MODE_FIXED, ChannelConfig

ADC_FULL_SCALE = 16383
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
DURATION_MAX = 65535
BASELINE_BLOCKS = 8
NEVER = 1 << 62

# Window lengths. A busy window must usually reach past the close plus the
# undershoot guard, so it is longer than a quiet one.
QUIET_HORIZON = 256
BUSY_HORIZON = 768
LARGEST_HORIZON = 1 << 16

CLASS_NORMAL = 0
CLASS_ULTRAWIDE = 1
CLASS_SATURATED = 2


class UnsupportedCase(RuntimeError):
    """The stimulus reaches a case that the model does not cover, so no result is given."""


@dataclass
class ChannelEvent:
    channel: int
    open: int
    qualified: int
    close: int
    close_last: int
    forced: bool
    saturated: bool
    config: ChannelConfig
    energy: int = 0
    event_class: int = CLASS_NORMAL
    duration: int = 0
    piled_up: bool = False
    report: int = 0
    # set taken by a forced apply that reported this event before its report point
    early_set: ChannelConfig | None = None
    # first saturated sample from the open on, -1 for none
    first_sat: int = -1
    # constant-fraction timing: the crossing n0 (None without one) and its fraction
    crossing: int | None = None
    fraction: int = 0
    no_cfd: bool = True


@dataclass
class Commit:
    """A pending set: first sample whose status may take it, the sample after the forced apply's, and the last sample that may take it idle."""

    sample: int
    config: ChannelConfig
    timeout: int = NEVER
    last_idle: int = NEVER


@dataclass
class ChannelResult:
    channel: int
    events: list
    opens: np.ndarray
    live: np.ndarray
    trap: np.ndarray
    y: np.ndarray
    baseline: np.ndarray
    applied: list
    qualified: np.ndarray | None = None
    # an event still open at the end of the record, which pairing can match
    open_event: ChannelEvent | None = None
    # samples of the rising crossings that the pile-up rule counts
    crossings: np.ndarray | None = None
    # trimmed sample, its saturation flag and the fast filter, for the snapshot taps
    x: np.ndarray | None = None
    sat: np.ndarray | None = None
    fast: np.ndarray | None = None
    # (first sample, first settled sample) of every restart and reacquisition
    unsettled: list | None = None


def _spans_mask(length: int, spans) -> np.ndarray:
    edges = np.zeros(length + 1, dtype=np.int32)
    for start, end in spans:
        start, end = max(start, 0), min(end, length)
        if start < end:
            edges[start] += 1
            edges[end] -= 1
    return np.cumsum(edges[:-1]) > 0


def _holdoff(sat: np.ndarray, length: int) -> np.ndarray:
    counts = np.concatenate([[0], np.cumsum(sat, dtype=np.int64)])
    index = np.arange(1, len(sat) + 1)
    return (counts[index] - counts[np.maximum(index - length, 0)]) > 0


def _first_run(flags: np.ndarray, positions, start: int, need: int, carry: int):
    """First run of `need` flagged samples from local index `start`, counting valid samples only.

    Returns (hit, carried, tail, tail_start): hit is the local index where the run
    qualifies or None, carried tells that the run began before `start`, and tail
    and tail_start describe the run still open at the end of the window.
    """
    if positions is None:
        index = None
        seq = flags[start:]
        offset = start
    else:
        index = positions[np.searchsorted(positions, start) :]
        seq = flags[index]
        offset = 0

    def local(k):
        return int(index[k]) if index is not None else offset + k

    size = len(seq)
    begin = 0
    if carry:
        more = need - carry
        falses = np.flatnonzero(~seq[: more])
        if not len(falses):
            if size >= more:
                return local(more - 1), True, 0, None
            return None, True, carry + size, None
        begin = int(falses[0]) + 1
    rest = seq[begin:]
    if len(rest) >= need:
        sums = np.cumsum(rest, dtype=np.int32)
        window = sums[need - 1 :].copy()
        window[1:] -= sums[: len(sums) - need]
        hits = np.flatnonzero(window == need)
        if len(hits):
            end = begin + int(hits[0]) + need - 1
            return local(end), False, 0, local(end - need + 1)
    falses = np.flatnonzero(~rest)
    tail = len(rest) - (int(falses[-1]) + 1 if len(falses) else 0)
    if tail == 0:
        return None, False, 0, None
    if tail == len(rest) and carry and begin == 0:
        return None, True, carry + tail, None
    return None, False, tail, local(size - tail)


def _valid_after(valid_positions: np.ndarray, at: int, count: int, end: int) -> int:
    """Sample `count` valid samples after valid_positions[at], or `end` past the run."""
    return int(valid_positions[at + count]) if at + count < len(valid_positions) else end


def _timing_reach(opened: int, qualified: int, cfg: ChannelConfig) -> int:
    """Report point terms for the pair partner's qualification and the CFD window's last crossing."""
    return max(qualified + 16, opened + cfg.cfd_window + 1)


class ChannelModel:
    def __init__(self, channel, code, over_range, valid, acq, config: ChannelConfig, commits=(), pad: int = 0, loads=(), relocks=()):
        self.channel = channel
        code = np.asarray(code, dtype=np.int64)
        over_range = np.asarray(over_range, dtype=bool)
        valid = np.asarray(valid, dtype=bool)
        acq = np.asarray(acq, dtype=bool)
        if pad:
            # the replay repeats the last record after the file ends
            code = np.concatenate([code, np.full(pad, code[-1])])
            over_range = np.concatenate([over_range, np.full(pad, over_range[-1])])
        if len(valid) < len(code):
            valid = np.concatenate([valid, np.full(len(code) - len(valid), valid[-1])])
        if len(acq) < len(code):
            acq = np.concatenate([acq, np.full(len(code) - len(acq), acq[-1])])
        valid, acq = valid[: len(code)], acq[: len(code)]
        self.code, self.over_range, self.valid, self.acq = code, over_range, valid, acq
        self.samples = len(code)
        n = self.samples

        self.x = np.zeros(n, dtype=np.int64)
        self.sat = np.zeros(n, dtype=bool)
        self.y = np.zeros(n, dtype=np.int64)
        self.u = np.zeros(n, dtype=np.int64)
        self.f = np.zeros(n, dtype=np.int64)
        self.above = np.zeros(n, dtype=bool)
        self.below = np.zeros(n, dtype=bool)
        self.ok = np.zeros(n, dtype=bool)
        self.b_used = np.zeros(n, dtype=np.int64)
        self.enable = np.zeros(n, dtype=bool)

        # the filters restart at the first valid sample after an invalid one
        first_valid = np.flatnonzero(valid & ~np.concatenate([[False], valid[:-1]]))
        self.gap_restarts = first_valid[first_valid > 0]
        self.fstart = np.zeros(n, dtype=np.int64)
        marks = np.zeros(n, dtype=np.int64)
        marks[self.gap_restarts] = self.gap_restarts
        self.fstart = np.maximum.accumulate(marks)

        self.commits = sorted(commits, key=lambda commit: commit.sample)
        # TIME_SET loads as (first sample of the new count, loaded value), and
        # the first valid sample after each relock
        self.loads = sorted(loads)
        self.relocks = sorted(relocks)
        self.zero = 0
        self.origin = 0
        self.rejected: set[int] = set()
        # last samples of the blocks around TIME_SET loads, and the b each
        # block would use but for a load that delayed a result
        self.block_ends: dict[int, int] = {}
        self.patched: dict[int, int] = {}
        self.pending = None
        self.scheduled = None
        self.tcfg = config
        self.fcfg = config
        self.applied = [(0, config, True, False)]
        # samples from which the first rising crossing needs no re-arm
        self.rearms: list[int] = [0]

        self.trig_open = False
        self.rise_count = 0
        self.rise_start = -1
        self.fall_count = 0
        self.fall_start = -1
        self.open = self.qualified = -1
        self.first_sat = -1
        self.is_event = False
        self.dead_end = 0
        self.guard_end = 0
        # the guard before the last close and that close's last sample, for a forced apply
        # that takes the place of the decision that closed it
        self.guard_before_close = 0
        self.last_close = -1
        self.last_report = -1

        self.opens: list[tuple[int, bool]] = []
        self.open_qualified: list[int] = []
        self.open_spans: list[tuple[int, int]] = []
        self.dead_spans: list[tuple[int, int]] = []
        self.await_spans: list[tuple[int, int]] = []
        self.unsettled: list[tuple[int, int]] = []
        self.events: list[ChannelEvent] = []
        self.restarts: list[int] = []

        self.b = 0
        self.window: list[int] = []
        self.recovery = False
        self._set_input(config, 0)
        self._set_holdoff(config, 0)

    # input, hold-off and block sums

    def _set_input(self, cfg: ChannelConfig, start: int) -> None:
        corrected = ADC_FULL_SCALE - self.code[start:] if cfg.invert else self.code[start:]
        self.x[start:] = corrected + cfg.trim
        self.sat[start:] = (self.over_range[start:] | (corrected == ADC_FULL_SCALE)) & self.valid[start:]
        self.prefix = np.concatenate([[0], np.cumsum(self.x)])
        self.x_low, self.x_high = int(self.x.min()), int(self.x.max())
        self.all_valid = bool(self.valid.all())
        self.sat_positions = np.flatnonzero(self.sat)

    def _set_holdoff(self, cfg: ChannelConfig, start: int) -> None:
        if start == 0:
            self.holdoff = _holdoff(self.sat, cfg.sat_holdoff)
        else:
            self.holdoff[start:] = _holdoff(self.sat[start:], cfg.sat_holdoff)
        ends = np.flatnonzero(self.holdoff[:-1] & ~self.holdoff[1:]) + 1
        self.holdoff_ends = ends

    # Blocks start where the sample counter is a multiple of the block size,
    # so block j covers [origin + j * size, origin + (j + 1) * size) between
    # two TIME_SET loads.

    def _start(self, block):
        return self.origin + block * self.size

    def _block_of(self, sample: int) -> int:
        return (sample - self.origin) // self.size

    def _block_sums(self, first: int, last: int) -> np.ndarray:
        size = self.size
        starts = np.clip(self._start(np.arange(first, last)), 0, self.samples)
        ends = np.clip(starts + size, 0, self.samples)
        return self.prefix[ends] - self.prefix[starts]

    def _blocks_clean(self, mask: np.ndarray, first: int, last: int) -> np.ndarray:
        """Per block from first to last (exclusive): every sample flagged, the block whole and not across a load."""
        count = max(last - first, 0)
        result = np.zeros(count, dtype=bool)
        begin = self._start(first)
        skip = 0
        while skip < count and begin + skip * self.size < 0:
            skip += 1
        end = self._start(last)
        if end > begin + skip * self.size:
            whole = mask[begin + skip * self.size : end]
            if len(whole) == (count - skip) * self.size:
                result[skip:] = whole.reshape(-1, self.size).all(axis=1)
        for block in self.rejected:
            if first <= block < last:
                result[block - first] = False
        return result

    # baseline

    def _restart(self, sample: int, unsettled_from: int) -> None:
        cfg = self.fcfg
        self.restarts.append(sample)
        self.fstart[sample:] = np.maximum(self.fstart[sample:], sample)
        self.size = 1 << cfg.baseline_shift
        self.shift = cfg.baseline_shift
        self.origin = self.zero % self.size - self.size if self.zero % self.size else 0
        self.rejected = set()
        self.b_after = np.full((self.samples - self.origin) // self.size + 8, self.b, dtype=np.int64)
        self.decided = self._block_of(sample)
        self.recovery = False
        self.shaping_settled = sample + 2 * cfg.rise + cfg.flat
        self._reacquire(sample, unsettled_from)

    def _reacquire(self, sample: int, unsettled_from: int) -> None:
        """Empty the window and find the eighth block accepted from `sample` on."""
        self.mode = "reacq"
        self.window = []
        self.accept_from = sample
        self._plan_reacquisition(unsettled_from)

    def _plan_reacquisition(self, unsettled_from: int) -> None:
        size = self.size
        first = -(-(self.accept_from - self.origin) // size)
        blocks = (self.samples - self.origin) // size
        needed = BASELINE_BLOCKS - len(self.window)
        clean = self.valid & ~self.sat & ~self.holdoff
        self.j8 = None
        count = 256
        while first < blocks:
            last = min(first + count, blocks)
            ok = self._blocks_clean(clean, first, last)
            hits = np.flatnonzero(ok)
            if len(hits) >= needed:
                picked = first + hits[:needed]
                self.j8 = int(picked[-1])
                sums = [int(value) for value in self.prefix[self._start(picked + 1)] - self.prefix[self._start(picked)]]
                self.reacq_window = (self.window + sums)[-BASELINE_BLOCKS:]
                break
            needed -= len(hits)
            first = last
            count *= 4
        settled = NEVER if self.j8 is None else max(self._start(self.j8 + 2), self.shaping_settled)
        if self.unsettled and self.unsettled[-1][0] == unsettled_from:
            self.unsettled[-1] = (unsettled_from, settled)
        else:
            self.unsettled.append((unsettled_from, settled))

    def _finish_reacquisition(self) -> None:
        self.window = self.reacq_window
        target = sum(self.window) >> (self.shift - 1)
        self.b = target
        self.b_after[self.j8 + 2] = target
        self.decided = self.j8 + 1
        self.mode = "normal"

    def _sync_recovery(self, sample: int) -> None:
        if len(self.holdoff_ends) and self.holdoff_ends[0] <= sample:
            passed = np.searchsorted(self.holdoff_ends, sample, side="right")
            if passed:
                self.recovery = True
                self.holdoff_ends = self.holdoff_ends[passed:]

    def _decide(self, first: int, accepted: np.ndarray, commit: bool) -> np.ndarray:
        """b after each block from `first` on, given which are accepted."""
        count = len(accepted)
        values = np.empty(count, dtype=np.int64)
        window = list(self.window)
        b, recovery = self.b, self.recovery
        sums = self._block_sums(first, first + count)
        index = 0
        slew = self.fcfg.baseline_slew
        while index < count and recovery:
            if accepted[index]:
                window = (window + [int(sums[index])])[-BASELINE_BLOCKS:]
                target = sum(window) >> (self.shift - 1)
                step = target - b
                if abs(step) <= slew:
                    b, recovery = target, False
                else:
                    b += slew if step > 0 else -slew
            values[index] = b
            index += 1
        if index < count:
            picked = np.flatnonzero(accepted[index:]) + index
            if len(picked):
                history = np.concatenate([np.array(window, dtype=np.int64), sums[picked]])
                rolling = np.cumsum(history)
                rolling[BASELINE_BLOCKS:] -= rolling[:-BASELINE_BLOCKS].copy()
                if len(window) < BASELINE_BLOCKS:
                    raise UnsupportedCase("a normal block decision with fewer than eight blocks in the window")
                targets = rolling[len(window) :] >> np.int64(self.shift - 1)
                steps = np.zeros(count - index, dtype=np.int64)
                steps[picked - index] = 1
                which = np.cumsum(steps)
                values[index:] = np.concatenate([[b], targets])[which]
                window = [int(value) for value in history[-BASELINE_BLOCKS:]]
                b = int(values[-1])
            else:
                values[index:] = b
        if commit:
            self.window, self.b, self.recovery = window, b, recovery
            self.b_after[first + 2 : first + 2 + count] = values
            self.decided = first + count
        return values

    # filters over a window

    def _filters(self, start: int, stop: int):
        cfg, tcfg = self.fcfg, self.tcfg
        size = self.size
        first, last = self._block_of(start), self._block_of(stop - 1)
        begin = self._start(first)
        used = np.repeat(self.b_after[first : last + 1], size)[start - begin : stop - begin]
        valid = self.valid[start:stop]
        x = self.x[start:stop]
        y = x - ((used + 8) >> 4)
        if self.x_low - self.b_after[first : last + 1].max() // 16 - 1 < SAMPLE_MIN or self.x_high - self.b_after[first : last + 1].min() // 16 + 1 > SAMPLE_MAX:
            np.clip(y, SAMPLE_MIN, SAMPLE_MAX, out=y)
        gaps = not self.all_valid and not valid.all()
        if gaps:
            y[~valid] = 0
        u = x.copy() if cfg.mode == MODE_FIXED else y
        if gaps:
            u[~valid] = 0
        width = 1 << cfg.fast_shift
        base = start - width + 1
        if base >= 0 and self.fstart[stop - 1] <= base:
            sums = np.cumsum(np.concatenate([[0], self.u[base:start], u]))
            f = (sums[width:] - sums[:-width]) >> np.int64(cfg.fast_shift)
        else:
            base = max(base, 0)
            sums = np.cumsum(np.concatenate([[0], self.u[base:start], u]))
            index = np.arange(start, stop)
            low = np.maximum(np.maximum(index - width + 1, self.fstart[start:stop]), base)
            f = (sums[index - base + 1] - sums[low - base]) >> np.int64(cfg.fast_shift)
        above = f > tcfg.thr_hi
        below = f < tcfg.thr_lo
        if gaps:
            above &= valid
            below &= valid
        self.b_used[start:stop] = used
        self.y[start:stop], self.u[start:stop], self.f[start:stop] = y, u, f
        self.above[start:stop], self.below[start:stop] = above, below
        return valid, above, below

    # phases

    def _quiet(self, pos: int, stop: int) -> int:
        """Trigger closed and every block accepted until the first sample that is not."""
        self._sync_recovery(pos)
        first = self._block_of(pos)
        last = self._block_of(stop - 1)
        accepted = np.ones(last - first + 1, dtype=bool)
        begin = self._start(first)
        if pos != begin and (begin < 0 or not self.ok[begin:pos].all()):
            accepted[0] = False
        accepted &= self._start(np.arange(first, last + 1)) >= self.accept_from
        for block in self.rejected:
            if first <= block <= last:
                accepted[block - first] = False
        saved = self.b_after[first + 2 : last + 3].copy()
        recovering = self.recovery
        speculated = self._decide(first, accepted, commit=False)
        self.b_after[first + 2 : last + 3] = speculated
        valid, above, _ = self._filters(pos, stop)
        breaks = np.flatnonzero(~valid | self.sat[pos:stop] | above)
        end = pos + int(breaks[0]) if len(breaks) else stop
        landing = None
        if self.pending is not None and max(pos, self.pending.sample) < end and max(pos, self.pending.sample) <= self.pending.last_idle:
            landing = max(pos, self.pending.sample)
            end = landing + 1
        self.b_after[first + 2 : last + 3] = saved
        self.ok[pos:end] = True
        self.rise_count = 0
        done = self._block_of(end)
        if done > first and recovering:
            accepted = self._blocks_clean(self.ok, first, done)
            accepted &= self._start(np.arange(first, done)) >= self.accept_from
            self._decide(first, accepted, commit=True)
        elif done > first:
            # blocks that end before the break were accepted as guessed
            count = done - first
            picked = np.flatnonzero(accepted[:count])
            if len(picked):
                sums = self._block_sums(first, done)[picked]
                self.window = (self.window + [int(value) for value in sums])[-BASELINE_BLOCKS:]
            self.b = int(speculated[count - 1])
            self.b_after[first + 2 : done + 2] = speculated[:count]
            self.decided = done
        if landing is not None:
            self._land(landing)
        return end

    def _busy(self, pos: int, stop: int, stop_when_quiet: bool) -> int:
        """Blocks rejected (or decided by reacquisition) while the trigger state machine runs."""
        first = self.decided
        self.b_after[first + 2 : self._block_of(stop - 1) + 3] = self.b
        valid, above, below = self._filters(pos, stop)
        end, reason = self._machine(pos, stop, valid, above, below, stop_when_quiet)
        self.ok[pos:end] = False
        if self.mode == "normal":
            done = self._block_of(end)
            if done > self.decided:
                self._decide(self.decided, np.zeros(done - self.decided, dtype=bool), commit=True)
        if reason == "forced":
            self._reacquire(end, end - 1)
        elif reason == "land":
            self._land(end - 1)
        return end

    def _eventable(self, sample: int) -> bool:
        if not (self.enable[sample] and self.acq[sample] and self.valid[sample]):
            return False
        if sample < self.dead_end or sample <= self.last_report or self.holdoff[sample]:
            return False
        for start, end in reversed(self.unsettled):
            if start <= sample < end:
                return False
        index = np.searchsorted(self.gap_restarts, sample, side="right") - 1
        if index >= 0:
            gap = int(self.gap_restarts[index])
            if sample < gap + 2 * self.fcfg.rise + self.fcfg.flat:
                return False
        return True

    def _machine(self, pos, stop, valid, above, below, stop_when_quiet):
        cfg = self.tcfg
        length = stop - pos
        positions = None if valid.all() else np.flatnonzero(valid)
        sat = self.sat[pos:stop]
        holdoff = self.holdoff[pos:stop]
        quiet_at = idle_at = None
        i = 0
        while i < length:
            if not self.trig_open:
                hit, carried, tail, tail_start = _first_run(above, positions, i, cfg.rise_qual, self.rise_count)
                stops = []
                if stop_when_quiet:
                    if quiet_at is None:
                        quiet_at = np.flatnonzero(valid & ~above & ~sat & ~holdoff)
                    frm = max(i, self.dead_end - pos, self.guard_end - pos, self.last_report + 1 - pos)
                    k = np.searchsorted(quiet_at, frm)
                    if k < len(quiet_at):
                        stops.append((int(quiet_at[k]), "quiet"))
                if self.pending is not None and self.pending.sample < stop:
                    if idle_at is None:
                        idle_at = np.flatnonzero(valid & ~above & ~holdoff)
                    frm = max(i, self.dead_end - pos, self.pending.sample - pos, self.last_report + 1 - pos)
                    k = np.searchsorted(idle_at, frm)
                    if k < len(idle_at) and pos + int(idle_at[k]) <= self.pending.last_idle:
                        stops.append((int(idle_at[k]), "land"))
                if stops:
                    at, reason = min(stops)
                    if hit is None or at < hit:
                        self.rise_count = 0
                        if reason == "land":
                            return pos + at + 1, reason
                        return pos + at, reason
                if hit is None:
                    self.rise_count = tail
                    if tail_start is not None:
                        self.rise_start = pos + tail_start
                    return stop, None
                opened = self.rise_start if carried else pos + tail_start
                self._open(opened, pos + hit)
                i = hit + 1
                continue

            holdoff_end = self.open + cfg.sat_holdoff
            flags = below
            if 0 <= self.first_sat < holdoff_end and self.first_sat < stop and holdoff_end > pos:
                flags = below.copy()
                flags[max(self.first_sat - pos, 0) : max(holdoff_end - pos, 0)] = False
            hit, carried, tail, tail_start = _first_run(flags, positions, i, cfg.fall_qual, self.fall_count)
            limit = self.open + cfg.max_duration if self.is_event else NEVER
            if limit <= self.qualified:
                raise UnsupportedCase("MAX_DURATION shorter than the rise qualification")
            if hit is not None and pos + hit < limit:
                close = self.fall_start if carried else pos + tail_start
                self._close(close, pos + hit, False)
                i = hit + 1
                continue
            if limit < stop:
                self._close(limit, limit, True)
                return limit + 1, "forced"
            self.fall_count = tail
            if tail_start is not None:
                self.fall_start = pos + tail_start
            return stop, None
        return stop, None

    def _open(self, opened: int, qualified: int) -> None:
        self.trig_open = True
        self.open, self.qualified = opened, qualified
        self.is_event = self._eventable(opened)
        index = np.searchsorted(self.sat_positions, opened)
        self.first_sat = int(self.sat_positions[index]) if index < len(self.sat_positions) else -1
        self.rise_count = 0
        self.fall_count = 0
        self.opens.append((opened, self.is_event))
        self.open_qualified.append(qualified)

    def _close(self, close: int, last: int, forced: bool) -> None:
        cfg = self.tcfg
        saturated = 0 <= self.first_sat <= close
        self.guard_before_close, self.last_close = self.guard_end, last
        self.guard_end = max(self.guard_end, close + cfg.normal_deadtime)
        self.open_spans.append((self.qualified + 1, last + 1))
        if self.is_event:
            dead = max(self.open + cfg.normal_deadtime, close)
            if saturated:
                dead = max(dead, self.open + cfg.sat_holdoff)
            self.dead_end = max(self.dead_end, dead)
            self.dead_spans.append((self.open, dead))
            report = max(last, self.open + cfg.peak_delay + cfg.pileup_guard, self.open + cfg.veto_window + cfg.rise_qual - 1, _timing_reach(self.open, self.qualified, cfg))
            self.last_report = report
            self.await_spans.append((self.open, report + 1))
            event = ChannelEvent(self.channel, self.open, self.qualified, close, last, forced, saturated, cfg)
            event.report = report
            event.first_sat = self.first_sat
            self.events.append(event)
        self.trig_open = False
        self.rise_count = 0
        self.fall_count = 0

    def _time_load(self, sample: int, value: int) -> None:
        """The counter jumps at `sample`, so the block in progress is cut and the grid moves."""
        size = self.size
        if self.mode == "reacq":
            self._keep_reacquired(sample)
        self.zero = (sample - value) % (1 << 6)
        last = self._block_of(sample - 1)
        aligned = self._start(last + 1) == sample
        start = sample + (-value) % size
        # last samples of the blocks whose results are not in use yet, on the old grid
        ends = {block: self.block_ends.get(block, self._start(block + 1) - 1) for block in range(last - 2, last)}
        first_new = last + 1
        if aligned and start != sample:
            # the samples up to the next multiple form a block with no start
            ends[last] = sample - 1
            self.rejected.add(last + 1)
            self.origin = start - (last + 2) * size
            first_new = last + 2
        elif not aligned or start != sample:
            self.rejected.add(last)
            self.origin = start - (last + 1) * size
        else:
            ends[last] = sample - 1
        for block in range(last, first_new):
            ends.setdefault(block, start - 1)
        done = self._block_of(sample)
        if self.mode == "normal" and done > self.decided:
            # a block cut short at the load ends here
            self._decide(self.decided, np.zeros(done - self.decided, dtype=bool), commit=True)
        if self.mode == "reacq":
            self._plan_reacquisition(self.unsettled[-1][0])
        else:
            self._delay_results(ends, first_new)

    def _delay_results(self, ends: dict, first_new: int) -> None:
        """Use each block's result from the first block start 2^B + 1 or more periods after its last sample.

        Without a load that is block j + 2, which is where the block decisions
        put it, so only the blocks just before a load can move. `ends` holds
        the last sample of each of them, and `first_new` is the first block
        of the new grid.
        """
        size = self.size
        self.block_ends.update(ends)
        uses = {}
        for block, end in ends.items():
            if block + 2 < first_new:
                continue
            use = first_new
            while self._start(use) < end + size + 1:
                use += 1
            uses[block] = use
        if not uses:
            return
        for block in range(first_new, max(uses.values()) + 1):
            taken = [other for other, use in uses.items() if use <= block]
            source = max(taken) if taken else None
            if source == block - 2:
                continue
            if block not in self.patched:
                self.patched[block] = int(self.b_after[block])
            if source is None:
                self.b_after[block] = self.b_after[first_new - 1]
            else:
                self.b_after[block] = self.patched.get(source + 2, self.b_after[source + 2])

    def _keep_reacquired(self, sample: int) -> None:
        """Move the blocks accepted before a load into the window and plan the rest from the load."""
        first = -(-(self.accept_from - self.origin) // self.size)
        last = self._block_of(sample)
        clean = self.valid & ~self.sat & ~self.holdoff
        picked = first + np.flatnonzero(self._blocks_clean(clean, first, last))
        sums = self.prefix[self._start(picked + 1)] - self.prefix[self._start(picked)]
        self.window = (self.window + [int(value) for value in sums])[-BASELINE_BLOCKS:]
        self.accept_from = sample

    # configuration

    def _land(self, sample: int, forced: bool = False) -> None:
        """Take the pending set at `sample`: trigger settings from the next sample, filters from sample + 4."""
        new = self.pending.config
        old = self.fcfg
        self.pending = None
        restart = forced or new.restarts_from(old)
        self.applied.append((sample, new, restart, forced))
        self.tcfg = new
        if new.invert != old.invert or new.trim != old.trim:
            self._set_input(new, min(sample + 5, self.samples))
        self._set_holdoff(new, min(sample + 1, self.samples))
        self.scheduled = (sample + 4, new, restart)
        if restart:
            # a forced apply's own sample is no crossing, so it re-arms one sample later
            self.rearms.append(sample + 2 if forced else sample + 1)
            self.unsettled.append((sample + 1, NEVER))
        elif self.mode == "reacq":
            self._plan_reacquisition(self.unsettled[-1][0])

    def _switch_filters(self, sample: int) -> None:
        _, new, restart = self.scheduled
        self.scheduled = None
        self.fcfg = new
        self.enable[sample:] = new.enable
        if restart:
            self._restart(sample, self.unsettled[-1][0])

    def _force_apply(self, sample: int) -> None:
        """The commit time-out: close what is open, end dead time and hold-off, restart."""
        last = sample - 1
        new = self.pending.config
        # The trigger takes no decision at the apply sample, so a rise run that
        # qualified there never opened, and an event whose fall run qualified
        # there is still open and closes by force.
        if self.trig_open and self.qualified == last:
            self.trig_open = False
            self.opens.pop()
            self.open_qualified.pop()
        elif not self.trig_open and self.last_close == last:
            # the fall run never qualified, so its guard gives way to the forced close's
            self.guard_end = max(self.guard_before_close, last + new.normal_deadtime)
            if self.events and self.events[-1].close_last == last and not self.events[-1].forced:
                event = self.events[-1]
                event.close = event.close_last = last
                event.saturated = 0 <= event.first_sat <= last
                if self.last_report < sample:
                    self._report_at_forced_apply(event, last, new)
        if self.last_report >= sample:
            self._report_at_forced_apply(self.events[-1], last, new)
        if self.trig_open:
            if self.is_event:
                self._close(last, last, True)
                self._report_at_forced_apply(self.events[-1], last, new)
            else:
                self._close(last, last, False)
            # the forced close guards with the new NORMAL_DEADTIME, which acts from its sample
            self.guard_end = max(self.guard_before_close, last + new.normal_deadtime)
        self.dead_end = min(self.dead_end, sample)
        self.dead_spans = [(start, min(end, sample)) for start, end in self.dead_spans]
        self.rise_count = 0
        # the apply acts as a take at the sample before it
        self._land(last - 1, forced=True)

    def _report_at_forced_apply(self, event: ChannelEvent, apply: int, new: ChannelConfig) -> None:
        """An event awaiting its report, open or closed, leaves at the forced apply's sample with FORCED.

        It is classified and scaled with the new set (NORMAL_DEADTIME and
        ENERGY_SHIFT) and keeps the rest of the set it opened with, PEAK_DELAY
        included, and its energy takes the trapezoid of the apply sample when
        that comes before its flat-top sample.
        """
        event.forced = True
        event.report = apply
        event.early_set = new
        event.config = replace(event.config, normal_deadtime=new.normal_deadtime, energy_shift=new.energy_shift)
        self.last_report = apply
        self.await_spans[-1] = (event.open, apply + 1)

    # main loop

    def run(self) -> ChannelResult:
        self.enable[:] = self.fcfg.enable
        self._restart(0, 0)
        pos = 0
        horizon = BUSY_HORIZON
        quiet_horizon = QUIET_HORIZON
        while pos < self.samples:
            while self.commits and self.commits[0].sample <= pos:
                self.pending = self.commits.pop(0)
            limits = [self.samples]
            if self.commits:
                limits.append(self.commits[0].sample)
            if self.scheduled is not None:
                limits.append(self.scheduled[0])
            if self.pending is not None:
                limits.append(self.pending.timeout)
            if self.mode == "reacq" and self.j8 is not None:
                limits.append(self._start(self.j8 + 1))
            if self.loads:
                limits.append(self.loads[0][0])
            if self.relocks:
                limits.append(self.relocks[0])
            boundary = min(limits)
            if boundary <= pos:
                if self.scheduled is not None and self.scheduled[0] <= pos:
                    self._switch_filters(pos)
                elif self.pending is not None and self.pending.timeout <= pos:
                    self._force_apply(pos)
                elif self.mode == "reacq" and self.j8 is not None and self._start(self.j8 + 1) <= pos:
                    self._sync_recovery(pos)
                    self._finish_reacquisition()
                elif self.loads and self.loads[0][0] <= pos:
                    self._time_load(*self.loads.pop(0))
                elif self.relocks and self.relocks[0] <= pos:
                    self.relocks.pop(0)
                    self.rearms.append(pos)
                    self.unsettled.append((pos, NEVER))
                    self._restart(pos, pos)
                continue

            quiet = (
                self.mode == "normal"
                and not self.trig_open
                and self.rise_count == 0
                and pos >= self.dead_end
                and pos >= self.guard_end
                and pos > self.last_report
                and not self.holdoff[pos]
            )
            if quiet:
                stop = min(boundary, pos + quiet_horizon)
                end = self._quiet(pos, stop)
                quiet_horizon = QUIET_HORIZON if end < stop else min(quiet_horizon * 2, LARGEST_HORIZON)
                if end == pos:
                    quiet = False
            if not quiet:
                stop = min(boundary, pos + horizon)
                end = self._busy(pos, stop, self.mode == "normal")
                horizon = BUSY_HORIZON if end < stop else min(horizon * 2, LARGEST_HORIZON)
            pos = end
        return self._finish()

    # events after the whole record

    def _filter_config(self, sample: int) -> ChannelConfig:
        cfg = self.applied[0][1]
        for at, candidate, _, _ in self.applied[1:]:
            if at + 4 <= sample:
                cfg = candidate
        return cfg

    def _time_events(self) -> None:
        """Constant-fraction timing of every event, with the settings in force at each sample.

        The CFD settings are trigger settings, acting from the sample after the
        take, and FAST_SHIFT acts from the restart four samples later.
        """
        n = self.samples
        delay, fraction, arm, shift = (np.zeros(n, dtype=np.int64) for _ in range(4))
        for index, (at, cfg, _, _) in enumerate(self.applied):
            trigger_from, filter_from = (0, 0) if index == 0 else (at + 1, at + 4)
            delay[trigger_from:], fraction[trigger_from:], arm[trigger_from:] = cfg.cfd_delay, cfg.cfd_fraction, cfg.cfd_arm
            shift[filter_from:] = cfg.fast_shift
        restart = np.zeros(n, dtype=bool)
        restart[[sample for sample in self.restarts if sample < n]] = True
        # Only a forced apply reports an event before its window has passed. Its
        # report point is the apply sample, a filter restart, so the timing
        # takes crossings up to the sample before it.
        events = []
        for event in self.events:
            reach = event.report - 1 if event.early_set is not None else event.report
            events.append(cfd.CfdEvent(event.open, event.qualified, reach, event.config.cfd_window, reach <= event.open + event.config.cfd_window))
        times = cfd.cfd_times(self.y, self.sat, restart, delay, fraction, shift, arm, events, valid=self.valid)
        for event, timing in zip(sorted(self.events, key=lambda item: item.open), times):
            event.crossing, event.fraction, event.no_cfd = timing.crossing, timing.fraction, timing.no_cfd

    def _finish(self) -> ChannelResult:
        n = self.samples
        cuts = sorted(set(self.restarts) | set(int(v) for v in self.gap_restarts) | {n})
        trap = np.zeros(n, dtype=np.int64)
        for start, stop in zip(cuts[:-1], cuts[1:]):
            cfg = self._filter_config(start)
            trap[start:stop] = shaping.trapezoid(self.y[start:stop], cfg.rise, cfg.flat, cfg.pz_m, cfg.pz_shift)
        trap[~self.valid] = 0

        # Rising crossings, re-armed from the first sample under a restarting
        # set, which comes before the filter restart. The trigger takes no
        # decision at a forced apply's sample, so it is never a crossing.
        index = np.arange(n)
        last_above = np.maximum.accumulate(np.where(self.above, index, -1))
        last_below = np.maximum.accumulate(np.where(self.below, index, -1))
        above_before = np.concatenate([[-1], last_above[:-1]])
        below_before = np.concatenate([[-1], last_below[:-1]])
        rearms = np.array([sample for sample in self.rearms if sample < n], dtype=np.int64)
        segment = np.zeros(n, dtype=np.int64)
        segment[rearms] = rearms
        segment = np.maximum.accumulate(segment)
        armed = (below_before > above_before) | (above_before < segment)
        forced_applies = [sample + 1 for sample, _, _, forced in self.applied if forced]
        crossings = np.setdiff1d(np.flatnonzero(self.above & armed), forced_applies)

        valid_positions = np.flatnonzero(self.valid)
        for event in self.events:
            cfg = event.config
            # The flat-top delay and the pile-up guard count valid samples, like
            # the trigger's other ages, so a gap moves the flat top later.
            at = int(np.searchsorted(valid_positions, event.open))
            peak = _valid_after(valid_positions, at, cfg.peak_delay, n)
            before = valid_positions[at - 1]
            # a forced apply before the flat top takes the trapezoid of its own sample
            sampled = min(peak, event.report) if event.early_set is not None else peak
            if sampled >= n or not self.valid[sampled]:
                event.energy = -1
            else:
                event.energy = shaping.energy(trap[sampled], trap[before], cfg.energy_shift)
            event.duration = min(event.close - event.open, DURATION_MAX)
            if event.saturated:
                event.event_class = CLASS_SATURATED
            elif event.duration >= cfg.normal_deadtime:
                event.event_class = CLASS_ULTRAWIDE
            else:
                event.event_class = CLASS_NORMAL
            shape = self._filter_config(event.open)
            reach = 2 * shape.rise + shape.flat + cfg.pileup_guard
            early = np.searchsorted(crossings, event.open - reach), np.searchsorted(crossings, event.open)
            late_end = _valid_after(valid_positions, at, cfg.peak_delay + cfg.pileup_guard, n)
            if event.early_set is not None:
                # like its timing, an early report counts crossings up to the sample before its apply
                late_end = min(late_end, event.report - 1)
            late = np.searchsorted(crossings, event.open + 1), np.searchsorted(crossings, late_end, side="right")
            event.piled_up = bool(early[1] > early[0] or late[1] > late[0])

        self._time_events()

        open_mask = _spans_mask(n, self.open_spans)
        if self.trig_open:
            open_mask[self.qualified + 1 :] = True
        live = (
            self.valid
            & self.enable
            & self.acq
            & ~_spans_mask(n, self.unsettled)
            & ~open_mask
            & ~self.above
            & ~_spans_mask(n, self.dead_spans)
            & ~_spans_mask(n, self.await_spans)
            & ~self.holdoff
        )
        for gap in self.gap_restarts:
            live[gap : gap + 2 * self.fcfg.rise + self.fcfg.flat] = False
        return ChannelResult(
            channel=self.channel,
            events=self.events,
            opens=np.array(self.opens, dtype=np.int64).reshape(-1, 2),
            live=live,
            trap=trap,
            y=self.y,
            baseline=self.b_used,
            applied=self.applied,
            qualified=np.array(self.open_qualified, dtype=np.int64),
            open_event=self._open_event(),
            crossings=crossings,
            x=self.x,
            sat=self.sat,
            fast=self.f,
            unsettled=list(self.unsettled),
        )

    def _open_event(self) -> ChannelEvent | None:
        if not (self.trig_open and self.is_event):
            return None
        event = ChannelEvent(self.channel, self.open, self.qualified, NEVER, NEVER, False, False, self.tcfg, report=NEVER)
        event.first_sat = self.first_sat
        return event
