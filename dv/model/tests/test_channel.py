"""The vectorized channel model against a sample-by-sample reading of the same rules."""

from dataclasses import replace

import numpy as np
import pytest

from hdq_model import adc, config
from hdq_model import shaping
from hdq_model.channel import ChannelModel, Commit

NEVER = 1 << 62


def reference_channel(code, over_range, valid, acq, cfg, loads=()):
    """Walk the channel one sample at a time, exactly as the rules read.

    Blocks run from one sample whose counter value is a multiple of the block
    size to the next, and `loads` lists the TIME_SET loads as (sample, value).
    A load ends the block in progress, and the samples after it up to the next
    multiple belong to no block. The result of a block is used from the first
    block start 2^B + 1 or more samples after its last sample.
    """
    samples = len(code)
    corrected = adc.FULL_SCALE - code if cfg.invert else code
    x = corrected.astype(np.int64) + cfg.trim
    sat = (over_range | (corrected == adc.FULL_SCALE)) & valid
    size = 1 << cfg.baseline_shift
    width = 1 << cfg.fast_shift

    b = 0
    b_used = 0
    pending = []  # (last sample, b after the block, whether it settles the channel)
    window = []
    reacquiring = True
    recovery = False
    accept_from = 0
    settled_from = NEVER
    shaping_settled = 2 * cfg.rise + cfg.flat
    block_ok = True
    loaded = dict(loads)
    count = 0
    block_first = 0
    block_length = 0
    block_jump = False

    restart_f = 0
    last_report = -1
    eventable = np.zeros(samples, dtype=bool)

    trig_open = False
    rise_count = fall_count = 0
    rise_start = fall_start = -1
    opened = qualified = first_sat = -1
    is_event = False
    dead_end = guard_end = 0
    armed = True
    last_sat = -NEVER

    y = np.zeros(samples, dtype=np.int64)
    u = np.zeros(samples, dtype=np.int64)
    live = np.zeros(samples, dtype=bool)
    events, opens, crossings = [], [], []
    in_holdoff_before = False

    for n in range(samples):
        if n in loaded:
            count = loaded[n]
            # samples up to the next multiple belong to no block
            block_first, block_length, block_jump = n, 0, True
        if count % size == 0:
            block_first, block_length, block_jump = n, 0, False
            while pending and pending[0][0] + size + 1 <= n:
                _, b_used, settles = pending.pop(0)
                if settles:
                    settled_from = n
        block_length += 1
        count += 1
        if n and valid[n] and not valid[n - 1]:
            # the filters restart at the first valid sample after a gap
            restart_f = n
            shaping_settled = max(shaping_settled, n + 2 * cfg.rise + cfg.flat)
        if valid[n]:
            y[n] = min(max(x[n] - ((b_used + 8) >> 4), -32768), 32767)
            u[n] = x[n] if cfg.mode == config.MODE_FIXED else y[n]
        total = sum(int(u[m]) for m in range(max(restart_f, n - width + 1), n + 1))
        f = total >> cfg.fast_shift
        above = valid[n] and f > cfg.thr_hi
        below = valid[n] and f < cfg.thr_lo

        if sat[n]:
            last_sat = n
        holdoff = n - last_sat < cfg.sat_holdoff
        if in_holdoff_before and not holdoff:
            recovery = True
        in_holdoff_before = holdoff

        settled = n >= settled_from and n >= shaping_settled
        closed_before = not trig_open
        eventable[n] = bool(valid[n] and cfg.enable and acq[n] and settled and closed_before and n >= dead_end and n > last_report and not holdoff)
        live[n] = eventable[n] and not above
        idle = closed_before and not above and n >= dead_end and n > last_report and not holdoff
        gate = sat[n] or not idle or n < guard_end

        forced_now = False
        close = None
        if valid[n]:
            if above and armed:
                crossings.append(n)
                armed = False
            elif below:
                armed = True
            if not trig_open:
                if above:
                    if rise_count == 0:
                        rise_start = n
                    rise_count += 1
                    if rise_count == cfg.rise_qual:
                        trig_open = True
                        opened, qualified = rise_start, n
                        is_event = bool(eventable[opened])
                        seen = np.flatnonzero(sat[opened : n + 1])
                        first_sat = opened + int(seen[0]) if len(seen) else -1
                        fall_count = 0
                        rise_count = 0
                        opens.append((opened, is_event))
                else:
                    rise_count = 0
            elif n > qualified:
                if sat[n] and first_sat < 0:
                    first_sat = n
                allowed = first_sat < 0 or n >= opened + cfg.sat_holdoff
                if below and allowed:
                    if fall_count == 0:
                        fall_start = n
                    fall_count += 1
                    if fall_count == cfg.fall_qual:
                        close = (fall_start, n)
                else:
                    fall_count = 0
        if trig_open and n > qualified:
            if is_event and n >= opened + cfg.max_duration:
                close = (opened + cfg.max_duration, opened + cfg.max_duration)
                forced_now = True
            if close is not None:
                c, last = close
                saturated = 0 <= first_sat <= c
                guard_end = max(guard_end, c + cfg.normal_deadtime)
                if is_event:
                    end = max(opened + cfg.normal_deadtime, c)
                    if saturated:
                        end = max(end, opened + cfg.sat_holdoff)
                    dead_end = max(dead_end, end)
                    last_report = max(last, opened + cfg.peak_delay + cfg.pileup_guard, opened + cfg.veto_window + cfg.rise_qual - 1, qualified + 16)
                    events.append((opened, qualified, c, last, forced_now, saturated))
                trig_open = False
                fall_count = 0

        mask_ok = valid[n] and (not (sat[n] or holdoff) if reacquiring else not gate)
        block_ok = block_ok and mask_ok
        if n + 1 in loaded or count % size == 0:
            accepted = block_ok and block_first >= accept_from and block_length == size and not block_jump
            settles = False
            if accepted:
                window.append(int(x[block_first : block_first + size].sum()))
                window = window[-8:]
                target = sum(window) >> (cfg.baseline_shift - 1)
                if reacquiring:
                    if len(window) == 8:
                        reacquiring = False
                        b = target
                        settles = True
                elif recovery:
                    step = target - b
                    if abs(step) <= cfg.baseline_slew:
                        b, recovery = target, False
                    else:
                        b += cfg.baseline_slew if step > 0 else -cfg.baseline_slew
                else:
                    b = target
            pending.append((n, b, settles))
            block_ok = True

        if forced_now:
            window = []
            reacquiring = True
            settled_from = NEVER
            pending = [(end, value, False) for end, value, _ in pending]
            accept_from = n + 1

    return events, opens, live, y, crossings


def stimulus(seed, samples, rate, **channel):
    stim = adc.ChannelStim(rate_cps=rate, **channel)
    cfg = adc.StimConfig(samples=samples, channels=(stim,) + (adc.ChannelStim(),) * 15, quiet_samples=300)
    return adc.generate_stimulus(cfg, seed)


CASES = [
    ("plain", dict(rate=150e3), dict()),
    ("short blocks", dict(rate=250e3), dict(baseline_shift=3, fast_shift=0, rise_qual=3, fall_qual=4, normal_deadtime=60, rise=8, flat=2)),
    ("fixed mode", dict(rate=150e3), dict(mode=config.MODE_FIXED, thr_lo=1040, thr_hi=1064, fast_shift=3)),
    (
        "saturating",
        dict(rate=120e3, spectrum=adc.Spectrum(continuum=0.3, overload=0.3)),
        dict(sat_holdoff=900, max_duration=700, normal_deadtime=120, baseline_slew=4, rise_qual=5, fall_qual=6),
    ),
    ("inverted", dict(rate=150e3, invert=True, pedestal=15000.0), dict(invert=True, trim=-200, baseline_shift=5)),
    (
        "forced closes",
        dict(rate=300e3, spectrum=adc.Spectrum(continuum=0.5, overload=0.1)),
        dict(max_duration=40, normal_deadtime=16, sat_holdoff=60, rise_qual=2, fall_qual=20, thr_lo=4, thr_hi=8),
    ),
]


@pytest.mark.parametrize("name,stim,changes", CASES, ids=[case[0] for case in CASES])
@pytest.mark.parametrize("seed", [1, 2])
def test_channel_matches_reference(name, stim, changes, seed):
    record = stimulus(seed, 12000, **stim)
    code, over_range = record.codes[0].astype(np.int64), record.over_range[0]
    valid = np.ones(record.samples, dtype=bool)
    valid[7000:7013] = False
    acq = np.ones(record.samples, dtype=bool)
    acq[:500] = False
    cfg = replace(config.ChannelConfig(pz_m=67), **changes)

    result = ChannelModel(0, code, over_range, valid, acq, cfg).run()
    events, opens, live, y, crossings = reference_channel(code, over_range, valid, acq, cfg)

    got = [(e.open, e.qualified, e.close, e.close_last, e.forced, e.saturated) for e in result.events]
    assert got == events
    assert [tuple(map(int, row)) for row in result.opens] == [(o, int(e)) for o, e in opens]
    assert np.array_equal(result.y, y)
    assert np.array_equal(result.live, live)
    assert len(events) > 3


@pytest.mark.parametrize(
    "loads",
    [((3001, (5 << 24) + 7), (8003, 123_457)), ((4100, 40),), ((70, 1_000_003),)],
    ids=["two loads", "one load", "load in reacquisition"],
)
def test_channel_blocks_follow_time_loads(loads):
    record = stimulus(3, 12000, rate=150e3)
    code, over_range = record.codes[0].astype(np.int64), record.over_range[0]
    valid = np.ones(record.samples, dtype=bool)
    acq = np.ones(record.samples, dtype=bool)
    acq[:500] = False
    cfg = config.ChannelConfig(pz_m=67)

    result = ChannelModel(0, code, over_range, valid, acq, cfg, loads=loads).run()
    events, opens, live, y, _ = reference_channel(code, over_range, valid, acq, cfg, loads)
    plain = ChannelModel(0, code, over_range, valid, acq, cfg).run()

    assert [(e.open, e.qualified, e.close, e.close_last, e.forced, e.saturated) for e in result.events] == events
    assert [tuple(map(int, row)) for row in result.opens] == [(o, int(e)) for o, e in opens]
    assert np.array_equal(result.y, y)
    assert np.array_equal(result.live, live)
    # the grid moved, so the baseline is not the one without the loads
    assert not np.array_equal(result.y, plain.y)


def test_load_on_a_block_end_ends_that_block():
    record = stimulus(3, 9000, rate=10e3)
    code, over_range = record.codes[0].astype(np.int64), record.over_range[0]
    valid = np.ones(record.samples, dtype=bool)
    acq = np.ones(record.samples, dtype=bool)
    cfg = config.ChannelConfig(pz_m=67)
    # 16-sample blocks from 0, so 3008 ends a block and 5 is not a multiple
    loads = ((3008, 5),)
    result = ChannelModel(0, code, over_range, valid, acq, cfg, loads=loads).run()
    events, _, live, y, _ = reference_channel(code, over_range, valid, acq, cfg, loads)
    assert [(e.open, e.qualified, e.close, e.close_last, e.forced, e.saturated) for e in result.events] == events
    assert np.array_equal(result.y, y) and np.array_equal(result.live, live)


def test_load_back_onto_a_block_start_delays_the_result():
    # A step in the input makes each block's result differ from the one
    # before. 8-sample blocks: 3007 ends a block, and a load at 3009, 3010 or
    # 3011 gives it the count of 3008 again, so the new block starts at the
    # load and the result of the block ending at 3007 is used from 3017 or
    # later instead of 3009 (or 3010, 3011 for a second load close behind).
    code = np.full(6000, 1000, dtype=np.int64) + (np.arange(6000) % 3)
    code[2990:] += 40
    over_range = np.zeros(6000, dtype=bool)
    valid = np.ones(6000, dtype=bool)
    acq = np.ones(6000, dtype=bool)
    cfg = config.ChannelConfig(baseline_shift=3, thr_lo=10000, thr_hi=12000)
    for loads in (((3009, 3008),), ((3010, 3008),), ((3011, 3008),), ((3009, 3008), (3013, 3008))):
        result = ChannelModel(0, code, over_range, valid, acq, cfg, loads=loads).run()
        _, _, live, y, _ = reference_channel(code, over_range, valid, acq, cfg, loads)
        assert np.array_equal(result.y, y) and np.array_equal(result.live, live), loads
    plain = ChannelModel(0, code, over_range, valid, acq, cfg).run()
    assert not np.array_equal(result.y, plain.y)


def test_no_idle_take_after_the_idle_limit():
    # the report point is 840, so 841 is the first idle sample
    code, over_range, valid, acq = square_record(1500, [(600, 30)])
    cfg = replace(SQUARE, peak_delay=40, pileup_guard=200)
    taken = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(640, cfg, timeout=843, last_idle=841)]).run()
    assert [(sample, forced) for sample, _, _, forced in taken.applied[1:]] == [(841, False)]
    # idle at 841, but past the last sample that may take the set idle, so
    # forced at 842, which is recorded as a take at 841
    forced = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(640, cfg, timeout=843, last_idle=840)]).run()
    assert [(sample, forced) for sample, _, _, forced in forced.applied[1:]] == [(841, True)]
    assert not forced.events[0].forced


def square_record(samples, pulses, level=1000):
    code = np.full(samples, 1000, dtype=np.int64)
    for start, length in pulses:
        code[start : start + length] += level
    return code, np.zeros(samples, dtype=bool), np.ones(samples, dtype=bool), np.ones(samples, dtype=bool)


SQUARE = config.ChannelConfig(mode=config.MODE_FIXED, thr_lo=1400, thr_hi=1600, fast_shift=0, rise_qual=2, fall_qual=4, normal_deadtime=16)


def test_commit_waits_for_the_report():
    code, over_range, valid, acq = square_record(1500, [(600, 30)])
    cfg = replace(SQUARE, peak_delay=200)
    new = replace(cfg, peak_delay=10, thr_hi=1700)
    result = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(640, new)]).run()
    (event,) = result.events
    assert event.report == 600 + 200 + 8 and event.config.peak_delay == 200
    assert [sample for sample, *_ in result.applied[1:]] == [event.report + 1]


def test_forced_report_takes_the_new_set():
    code, over_range, valid, acq = square_record(1500, [(600, 700)])
    cfg = replace(SQUARE, normal_deadtime=2000)
    new = replace(cfg, normal_deadtime=16, energy_shift=2)
    result = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(700, new, timeout=900)]).run()
    event = result.events[0]
    assert event.forced and event.close == 899
    assert event.event_class == 1
    # the same event without the time-out, read with ENERGY_SHIFT 2
    alone = ChannelModel(0, code, over_range, valid, acq, replace(cfg, energy_shift=2)).run()
    assert alone.events[0].energy == event.energy > 0
    # the report keeps the PEAK_DELAY of the set it opened with
    moved = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(700, replace(new, peak_delay=50), timeout=900)]).run()
    assert moved.events[0].energy == event.energy


def test_forced_apply_reports_an_awaiting_event_at_once():
    code, over_range, valid, acq = square_record(1500, [(600, 30)])
    cfg = replace(SQUARE, peak_delay=40, pileup_guard=200)
    plain = ChannelModel(0, code, over_range, valid, acq, cfg).run()
    assert plain.events[0].report == 600 + 40 + 200 and not plain.events[0].forced
    # closed near 633 and awaiting its report at 840 when the time-out lands at 700
    channel = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(640, cfg, timeout=700)])
    result = channel.run()
    (event,) = result.events
    assert event.forced and event.report == 699
    assert event.energy == plain.events[0].energy and event.event_class == plain.events[0].event_class
    # the apply at 699 acts as a take at 698: the channel restarts at 702
    assert [sample for sample, *_ in result.applied[1:]] == [698] and 702 in channel.restarts

    # with the flat top still to come, the energy takes the trapezoid of the apply sample
    late = replace(cfg, peak_delay=200, pileup_guard=8)
    waiting = ChannelModel(0, code, over_range, valid, acq, late, commits=[Commit(640, late, timeout=700)]).run()
    (event,) = waiting.events
    assert event.forced and event.report == 699
    assert event.energy == shaping.energy(waiting.trap[699], waiting.trap[599], late.energy_shift) != plain.events[0].energy
    # a new PEAK_DELAY that points at the apply sample does not move it back
    pointing = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(640, replace(cfg, peak_delay=99), timeout=700)]).run()
    assert pointing.events[0].energy == plain.events[0].energy


def test_early_report_counts_crossings_before_the_apply_sample():
    cfg = replace(SQUARE, peak_delay=40, pileup_guard=200)
    # closed near 630 and awaiting its report at 840 when the apply comes at 699
    for second, crossing, piled_up in ((690, 690, True), (698, 698, True), (699, 700, False), (700, 700, False), (720, 720, False)):
        code, over_range, valid, acq = square_record(1500, [(600, 30), (second, 30)])
        plain = ChannelModel(0, code, over_range, valid, acq, cfg).run()
        assert plain.events[0].piled_up and second in plain.crossings
        result = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(640, cfg, timeout=700)]).run()
        event = result.events[0]
        assert event.forced and event.report == 699
        # the apply sample is no crossing, and the one after it needs no re-arm
        assert 699 not in result.crossings and crossing in result.crossings, second
        assert event.piled_up == piled_up, second
    # still open at the apply sample: a gap of three samples under the fall run of four
    code, over_range, valid, acq = square_record(1500, [(680, 10), (693, 30)])
    for apply in (693, 694, 695):
        result = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(682, cfg, timeout=apply + 1)]).run()
        event = result.events[0]
        assert event.forced and event.open == 680 and event.close == apply == event.report
        assert event.piled_up == (693 < apply), apply


def test_no_trigger_decision_on_the_apply_sample():
    cfg = replace(SQUARE, peak_delay=40, pileup_guard=200)
    # a rise run of two from 698 would qualify at the apply sample 699, so it starts again at 700
    code, over_range, valid, acq = square_record(1500, [(600, 30), (698, 30)])
    result = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(640, cfg, timeout=700)]).run()
    assert [opened for opened, _ in result.opens.tolist()] == [600, 700]
    # a fall run from 696 would qualify at 699, so the event is still open there
    code, over_range, valid, acq = square_record(1500, [(600, 96)])
    plain = ChannelModel(0, code, over_range, valid, acq, cfg).run()
    assert plain.events[0].close == 696
    result = ChannelModel(0, code, over_range, valid, acq, cfg, commits=[Commit(640, cfg, timeout=700)]).run()
    (event,) = result.events
    assert event.forced and event.close == event.report == 699 and event.duration == 99
