"""Burst trigger model on hand-worked cases: windows, averages, test arithmetic, timing and registers."""

from dataclasses import replace

import numpy as np
import pytest

from hdq_model import burst as b

QUIET = [False] * b.NUM_INSTANCES


def flat(value):
    return [[value] * b.NUM_BANDS for _ in range(b.NUM_INSTANCES)]


def write(done, address, data, strobe=0xF):
    return b.Access(done, done - 2, True, address, data, strobe)


def read(done, address):
    return b.Access(done, done - 2, False, address, 0)


# windows


def test_window_recurrence_equals_brute_force_sum():
    rng = np.random.default_rng(5)
    bins = 1500
    counts = rng.integers(0, 1000, size=(bins, b.NUM_INSTANCES, b.NUM_BANDS))
    engine = b.Engine()
    cfg = b.Settings(level_en=0)
    checked = [0] * b.NUM_LEVELS
    for number in range(bins):
        result = engine.run_pass(number, counts[number].tolist(), QUIET, False, cfg)
        for level in range(b.NUM_LEVELS):
            stepped = b.level_steps(level, number)
            for instance in range(b.NUM_INSTANCES):
                for band in range(b.NUM_BANDS):
                    window = result.windows[instance][band][level]
                    assert (window is not None) == stepped
                    if stepped and number + 1 >= 1 << level:
                        first = number - (1 << level) + 1
                        assert window == counts[first:number + 1, instance, band].sum()
                        checked[level] += 1
    assert all(checked)


def test_level_phases():
    # level t >= 2 steps when n + 1 is a multiple of 2^(t - 1)
    assert [n for n in range(20) if b.level_steps(3, n)] == [3, 7, 11, 15, 19]
    assert [n for n in range(10) if b.level_steps(2, n)] == [1, 3, 5, 7, 9]
    assert all(b.level_steps(1, n) and b.level_steps(0, n) for n in range(10))
    assert [n for n in range(1100) if b.level_steps(9, n)] == [255, 511, 767, 1023]


def test_restart_keeps_half_sums_and_windows_wait_for_history():
    cfg = b.Settings(tau=0, latch=0, level_en=0x3, min_detectors=1, min_excess=0, holdoff=0, k2=(0,) * 10)
    engine = b.Engine()
    for number in range(6):
        engine.run_pass(number, flat(3), QUIET, False, cfg)
    lost = [True, False, False, False]
    result = engine.run_pass(6, flat(3), lost, False, cfg)
    assert result.restarted == (True, False, False, False)
    assert engine.instances[0].history == 0 and engine.instances[1].history == 7
    # level 1 needs two bins of the new history, and two latches after the mean
    members = []
    for number in range(7, 10):
        result = engine.run_pass(number, flat(3), QUIET, False, replace(cfg, level_en=0x2), keep_tests=True)
        members.append(sorted({key[2] for key in result.tests}))
    assert members == [[1, 2, 3], [0, 1, 2, 3], [0, 1, 2, 3]]
    assert result.windows[0][0][1] == 6


# averages


def test_starting_mean_and_running_average_by_hand():
    cfg = b.Settings(tau=2, latch=12, level_en=0)
    engine = b.Engine()
    inst = engine.instances[0]
    for number, count in enumerate((1, 2, 3, 4)):
        engine.run_pass(number, [[count, 0, 0, 0]] + [[0] * 4] * 3, QUIET, False, cfg)
    # mean of 1, 2, 3 and 4 is 2.5
    assert inst.warmup == 4 and inst.average[0] == 163_840
    engine.run_pass(4, [[0] * 4] * 4, QUIET, False, cfg)
    assert inst.average[0] == 122_880  # 2.5 + (0 - 2.5) / 4
    engine.run_pass(5, [[1] + [0] * 3] + [[0] * 4] * 3, QUIET, False, cfg)
    assert inst.average[0] == 108_544  # 1.875 + (1 - 1.875) / 4


def test_average_step_rounds_toward_minus_infinity():
    assert b.average_step(5, 0, 1) == 2
    assert b.average_step(3, 0, 1) == 1
    assert b.average_step(0, 1, 16) == 1
    assert b.average_step(65_537, 1, 12) == 65_536
    assert b.average_step(0xFFFF_FFFF, 0, 0) == 0
    assert b.average_step(0, 0xFFFF, 0) == 0xFFFF_0000
    rng = np.random.default_rng(3)
    for _ in range(2000):
        average = int(rng.integers(0, 1 << 32))
        count = int(rng.integers(0, 1 << 16))
        tau = int(rng.integers(0, 13))
        # floor division rounds toward minus infinity like the arithmetic shift
        assert b.average_step(average, count, tau) == average + ((count << 16) - average) // (1 << tau)


def test_frozen_pass_leaves_average_and_warmup():
    cfg = b.Settings(tau=1, latch=12, level_en=0)
    engine = b.Engine()
    engine.run_pass(0, flat(10), QUIET, False, cfg)
    engine.last_trigger = (0, 3, True)
    for number in (1, 2, 3):
        result = engine.run_pass(number, flat(99), QUIET, False, cfg)
        assert result.frozen
    assert engine.instances[0].warmup == 1 and engine.instances[0].average[0] == 10
    assert engine.instances[0].history == 4
    engine.run_pass(4, flat(20), QUIET, False, cfg)
    assert engine.instances[0].average[0] == 15 << 16


def test_latch_count_starts_with_the_mean_in_place():
    cfg = b.Settings(tau=2, latch=1, level_en=0)
    engine = b.Engine()
    latches = []
    for number in range(8):
        engine.run_pass(number, flat(4), QUIET, False, cfg)
        latches.append(engine.instances[0].latches)
    # latches at n = 1, 3, 5, 7; the mean is in place after n = 3, and that latch counts
    assert latches == [0, 0, 0, 1, 1, 2, 2, 2]
    assert engine.instances[0].latch_previous[0] == 4 << 16


# test arithmetic


def test_significance_edges():
    # 16 E^2 >= K2 B with K2 = 25.0: E = 50 against B = 100 is exactly five sigma
    assert b.passes(150, 100, 16, 400)
    assert not b.passes(149, 100, 16, 400)
    # MIN_EXCESS edge
    assert b.passes(20, 4, 16, 0)
    assert not b.passes(19, 4, 16, 0)
    # K2 with four fraction bits: E = 12 against B = 16 passes K2 = 9.0 (144) exactly
    assert b.passes(28, 16, 3, 144)
    assert not b.passes(28, 16, 3, 145)
    assert not b.passes(27, 16, 3, 144)
    # a deficit never passes, even with MIN_EXCESS and B at 0
    assert not b.passes(0, 1, 0, 0)
    assert b.passes(0, 0, 0, 0)
    # widest values: S and B of 27 bits, K2 of 12
    top = (1 << 27) - 1
    assert b.passes(top, 0, 0xFFFF, 0xFFF)
    assert not b.passes(0, top, 0, 0)


def test_background_scaling_rounds_down():
    # latches 1.5 and 2.25 in 16.16 over bands 1 and 2, level 3: (3.75 * 8) = 30
    latches = [7 << 16, 3 << 15, 9 << 14, 1 << 16]
    assert b.background_sum(latches, 0b0110, 3) == 30
    # 0.5 + 0.25 at level 0 rounds down to 0
    assert b.background_sum([1 << 15, 1 << 14, 0, 0], 0b0011, 0) == 0
    assert b.background_sum([1 << 15, 1 << 14, 0, 0], 0b0011, 2) == 3
    assert b.signal_sum([1, 10, 100, 1000], 0b1010) == 1010


def test_band_edges():
    edges = (8, 32, 128)
    assert [b.band_of(x, edges) for x in (0, 7, 8, 31, 32, 127, 128, 511)] == [0, 0, 1, 1, 2, 2, 3, 3]
    # edges out of order still follow the sum of the three compares
    assert b.band_of(50, (100, 10, 40)) == 2


# engine: coincidence, hold-off, freeze and retrigger


def ready_engine(cfg, bins=4, count=10):
    engine = b.Engine()
    for number in range(bins):
        engine.run_pass(number, flat(count), QUIET, False, cfg)
    return engine


def spike(instances, band, value, base=10):
    counts = flat(base)
    for instance in instances:
        counts[instance][band] = value
    return counts


def test_coincidence_and_firing_order():
    cfg = b.Settings(tau=0, latch=0, level_en=0x3, ranges=(0x1, 0x3, 0, 0xF), range_en=0xF, min_detectors=2,
                     min_excess=5, k2=(400,) * 10)
    engine = ready_engine(cfg)
    result = engine.run_pass(4, spike([1], 0, 40), QUIET, False, cfg)
    assert result.fire is None
    engine = ready_engine(cfg)
    result = engine.run_pass(4, spike([1, 3], 0, 40), QUIET, False, cfg)
    fire = result.fire
    assert (fire.level, fire.range_index, fire.instances) == (0, 0, 0b1010)
    # every instance in tests is recorded, passing or not
    assert fire.signal == (10, 40, 10, 40) and fire.background == (10, 10, 10, 10)
    # MIN_DETECTORS 1 fires on one instance
    engine = ready_engine(replace(cfg, min_detectors=1))
    result = engine.run_pass(4, spike([2], 0, 40), QUIET, False, replace(cfg, min_detectors=1))
    assert result.fire.instances == 0b0100
    # a disabled range is skipped, and a range with no bands too
    cfg2 = replace(cfg, range_en=0b1110, min_detectors=1)
    engine = ready_engine(cfg2)
    result = engine.run_pass(4, spike([2], 0, 40), QUIET, False, cfg2)
    assert (result.fire.level, result.fire.range_index) == (0, 1)
    # INST_EN leaves an instance out, with S and B of 0
    cfg3 = replace(cfg, inst_en=0b0111, min_detectors=1)
    engine = ready_engine(cfg3)
    result = engine.run_pass(4, spike([3], 0, 40), QUIET, False, cfg3)
    assert result.fire is None


def test_holdoff_freeze_and_retrigger():
    cfg = b.Settings(tau=2, latch=0, level_en=0x1, ranges=(0x1, 0, 0, 0), range_en=0x1, min_detectors=1,
                     min_excess=5, holdoff=3, k2=(400,) * 10)
    engine = ready_engine(cfg, bins=6)
    fires = []
    frozen = []
    for number in range(6, 20):
        result = engine.run_pass(number, spike([0], 0, 200), QUIET, False, cfg)
        fires.append(result.fire is not None and (number, result.fire.retrigger))
        frozen.append(result.frozen)
    # first trigger at 6 freezes 7 to 9, the one at 10 follows within 2^TAU = 4 bins
    # and does not freeze, so the averages learn the new rate and it fires no more
    assert [f for f in fires if f] == [(6, False), (10, True)]
    assert frozen[:4] == [False, True, True, True]
    assert not any(frozen[4:])
    assert engine.instances[0].average[0] > 190 << 16


def test_trigger_after_quiet_tau_freezes_again():
    cfg = b.Settings(tau=1, latch=0, level_en=0x1, ranges=(0x1, 0, 0, 0), range_en=0x1, min_detectors=1,
                     min_excess=5, holdoff=2, k2=(400,) * 10)
    engine = ready_engine(cfg, bins=4)
    assert engine.run_pass(4, spike([0], 0, 200), QUIET, False, cfg).fire is not None
    for number in (5, 6, 7):
        engine.run_pass(number, flat(10), QUIET, False, cfg)
    # the trigger at 4 lies outside bins 6 and 7, the 2^TAU bins before 8
    result = engine.run_pass(8, spike([0], 0, 200), QUIET, False, cfg)
    assert result.fire is not None and not result.fire.retrigger
    assert engine.run_pass(9, flat(10), QUIET, False, cfg).frozen


def test_restart_in_freeze_waits():
    cfg = b.Settings(tau=0, latch=0, level_en=0x1, ranges=(0x1, 0, 0, 0), range_en=0x1, min_detectors=1,
                     min_excess=5, holdoff=4, k2=(400,) * 10)
    engine = ready_engine(cfg)
    assert engine.run_pass(4, spike([0], 0, 200), QUIET, False, cfg).fire is not None
    lost = [False, False, True, False]
    result = engine.run_pass(5, flat(10), lost, False, cfg)
    assert result.frozen and result.deferred == (False, False, True, False)
    assert result.restart_pending == (False, False, True, False)
    assert engine.instances[2].history == 6
    for number in (6, 7, 8):
        result = engine.run_pass(number, flat(10), QUIET, False, cfg)
        assert result.restart_pending[2] and not result.ready[2]
    # bin 9 is the first pass out of the freeze: the restart happens there
    result = engine.run_pass(9, flat(10), QUIET, False, cfg)
    assert not result.frozen and result.restarted == (False, False, True, False)
    assert engine.instances[2].history == 0 and result.warming[2]


def test_ready_warming_pending_are_exclusive():
    cfg = b.Settings(tau=1, latch=1, level_en=0x1)
    engine = b.Engine()
    states = []
    for number in range(8):
        result = engine.run_pass(number, flat(10), QUIET, False, cfg)
        states.append((result.ready[0], result.warming[0], result.restart_pending[0]))
    assert states[0] == (False, True, False)
    # mean in place after bin 1, latches at 1 and 3
    assert states[2] == (False, True, False) and states[3] == (True, False, False)


# the block: bins, commits, enable, registers


def setup_accesses(bin_cycles=4096, tau=0, latch=0, level_en=0x1, enable_done=100, **fields):
    tests = level_en | 0xF << 16 | 0xF << 24 | fields.get("min_detectors", 1) << 28
    accesses = [write(10, b.BIN_CYCLES, bin_cycles), write(14, b.AVERAGE, tau | latch << 8),
                write(18, b.TESTS, tests), write(22, b.COMMIT, 1), write(enable_done, b.CTRL, 1)]
    return accesses


def test_bin_boundaries_and_entry_in_boundary_cycle():
    enable_done = 100
    start = enable_done + 1
    # one entry in the last cycle of bin 0 and one in the first cycle of bin 1
    feed = b.make_feed([(start + 4095, 0, 0, 0, 0, 10), (start + 4096, 0, 1, 0, 0, 10),
                        (start - 1, 0, 2, 0, 0, 10)], [(0, i, 1) for i in range(4)])
    out = b.run_block(feed, setup_accesses(), end=start + 3 * 4096 + 2000)
    passes = [result for _, result in out.passes]
    assert [p.boundary for p in passes] == [start + 4096, start + 2 * 4096, start + 3 * 4096]
    assert [p.counts[0][1] for p in passes] == [1, 1, 0]
    assert [cycle for cycle, _ in out.passes] == [p.boundary + 1024 for p in passes]


def test_commit_becomes_active_at_boundary_after_two_cycles():
    enable_done = 100
    start = enable_done + 1
    boundary = start + 4096
    for done, expected in ((boundary - 2, boundary + 8192), (boundary - 1, boundary + 4096 + 8192)):
        accesses = setup_accesses() + [write(done - 4, b.BIN_CYCLES, 8192), write(done, b.COMMIT, 1)]
        out = b.run_block(b.make_feed([], [(0, i, 1) for i in range(4)]), accesses, end=start + 8 * 4096)
        boundaries = [p.boundary for _, p in out.passes]
        assert expected in boundaries
        restarts = [p.number for _, p in out.passes if p.history_restart]
        assert len(restarts) == 1


def test_commit_in_cycle_before_boundary_replaces_pending_set():
    start = 101
    boundary = start + 4096
    accesses = setup_accesses() + [write(boundary - 300, b.HOLDOFF, 7), write(boundary - 200, b.COMMIT, 1),
                                   write(boundary - 5, b.HOLDOFF, 9), write(boundary - 1, b.COMMIT, 1),
                                   read(boundary + 20, b.STATUS), read(boundary + 4096 + 20, b.STATUS)]
    out = b.run_block(b.Feed.empty(), accesses)
    active = [(cycle, settings.holdoff) for cycle, settings in out.commits if cycle > 100]
    # the set with HOLDOFF 7 never becomes active
    assert active == [(boundary + 4096, 9)]
    assert [e.data for e in out.accesses if not e.access.write] == [0b11, 0b01]


def test_state_fields_read_zero_while_disabled_and_until_first_result():
    start = 101
    accesses = setup_accesses(tau=0, latch=0) + [
        read(start + 5 * 4096, b.INST_STATE), write(start + 5 * 4096 + 100, b.CTRL, 0),
        read(start + 5 * 4096 + 200, b.INST_STATE), read(start + 5 * 4096 + 210, b.BIN_NUMBER),
        write(start + 5 * 4096 + 300, b.CTRL, 1), read(start + 5 * 4096 + 300 + 4096 + 1000, b.INST_STATE),
        read(start + 5 * 4096 + 300 + 4096 + 1030, b.INST_STATE)]
    out = b.run_block(b.make_feed([], [(0, i, 1) for i in range(4)]), accesses)
    reads = [e.data for e in out.accesses if not e.access.write]
    assert reads == [0xF00F, 0xF000, 3, 0xF000, 0xF0F0]


def test_commit_without_history_change_does_not_restart():
    accesses = setup_accesses() + [write(3000, b.MIN_EXCESS, 3), write(3004, b.COMMIT, 1),
                                   write(9000, b.AVERAGE, 1), write(9004, b.COMMIT, 1)]
    out = b.run_block(b.make_feed([], [(0, i, 1) for i in range(4)]), accesses, end=101 + 6 * 4096)
    restarts = [p.number for _, p in out.passes if p.history_restart]
    # the MIN_EXCESS set is active at bin boundary 1, TAU at boundary 3 (ends bin 2)
    assert restarts == [2]
    assert out.commits[-1][1].tau == 1 and out.commits[-2][1].min_excess == 3


def test_status_commit_pending_and_pending_set_on_disable():
    accesses = setup_accesses() + [write(300, b.HOLDOFF, 9), write(304, b.COMMIT, 1), read(310, b.STATUS),
                                   read(4300, b.STATUS), write(5000, b.HOLDOFF, 7), write(5004, b.COMMIT, 1),
                                   read(5010, b.STATUS), write(5020, b.CTRL, 0), read(5030, b.STATUS)]
    out = b.run_block(b.make_feed([], []), accesses)
    reads = [e.data for e in out.accesses if not e.access.write]
    assert reads == [0b11, 0b01, 0b11, 0b00]
    assert out.commits[-1] == (5021, replace(out.commits[-1][1], holdoff=7))


def test_saturation_at_65535_and_masks():
    enable_done = 100
    start = enable_done + 1
    bin_cycles = 20_000
    rows = []
    # instance 0 band 0: 65,534 entries; instance 1 band 0: 65,535, which is saturated with no entry lost
    for instance, total in ((0, 65_534), (1, 65_535)):
        for index in range(total):
            cycle, lane = divmod(index, 4)
            rows.append((start + cycle, instance, lane, 0, 0, 0))
    # masked channel 4 * 2 + 3 on instance 2, and a veto on instance 3
    rows += [(start + 5, 2, 2, 3, 0, 0), (start + 5, 2, 1, 3, 0, 0), (start + 6, 3, 0, 0, 1, 0)]
    feed = b.make_feed(rows, [(0, i, 1) for i in range(4)])
    accesses = setup_accesses(bin_cycles=bin_cycles)
    accesses.insert(3, write(20, b.CH_MASK_BASE + 4, 0xFFFF_0000 | 0xFFFF & ~(1 << 11)))
    accesses += [read(start + bin_cycles + 1100, b.SATURATED_BINS), read(start + bin_cycles + 1110, b.IRQ_STATUS)]
    out = b.run_block(feed, accesses)
    first = out.passes[0][1]
    assert first.counts[0][0] == 65_534 and not first.saturated[0][0]
    assert first.counts[1][0] == 65_535 and first.saturated[1][0]
    assert first.counts[2][0] == 1 and first.counts[3][0] == 0
    assert [e.data for e in out.accesses if not e.access.write] == [1, b.IRQ_SATURATED]


def test_live_gap_restarts_at_next_boundary():
    start = 101
    feed = b.make_feed([], [(0, i, 1) for i in range(4)] + [(start + 2 * 4096 - 1, 1, 0), (start + 2 * 4096, 1, 1)])
    out = b.run_block(feed, setup_accesses(), end=start + 5 * 4096)
    passes = [p for _, p in out.passes]
    # the gap is the last cycle of bin 1; live back in the boundary cycle is bin 2's
    assert [p.live_lost[1] for p in passes] == [False, True, False, False]
    assert [p.restarted[1] for p in passes] == [False, True, False, False]
    assert not any(p.live_lost[0] for p in passes)


def test_register_rules():
    accesses = [
        write(10, b.BIN_CYCLES, 4095), write(14, b.BIN_CYCLES, (1 << 23) + 1), write(18, b.BIN_CYCLES, 1 << 23),
        write(22, b.AVERAGE, 13), write(26, b.TESTS, 0), write(30, b.TESTS, 5 << 28), write(34, b.ID, 0),
        write(38, 0x039, 0), write(42, 0x038, 0), write(46, b.TRIGGERS, 1),
        # a byte write leaves the other bytes, and is range checked on the result
        write(50, b.BIN_CYCLES, 0x00, 0b0100),
        write(54, b.AVERAGE, 0x0D00, 0b0010),
        read(60, b.BIN_CYCLES), read(64, b.AVERAGE), read(68, b.COMMIT), read(72, 0x060), read(76, b.ID),
        read(80, b.VERSION), read(84, b.RANGES), read(88, b.K2_BASE + 36), read(92, b.BANDS),
        # reserved bits read as 0
        write(96, b.COUNTING, 0xFFFF_FFFE), read(100, b.COUNTING), write(104, b.HOLDOFF, 0xFFFF_1234),
        read(108, b.HOLDOFF),
    ]
    out = b.run_block(b.Feed.empty(), accesses)
    errors = [e.error for e in out.accesses]
    assert errors[:12] == [True, True, False, True, True, True, True, True, True, True, True, True]
    reads = [e.data for e in out.accesses[12:]]
    assert reads[:9] == [1 << 23, 0x908, 0, 0, b.ID_VALUE, b.VERSION_VALUE, 0xFE62, 400,
                         8 | 32 << 10 | 128 << 20]
    assert out.accesses[15].error and not out.accesses[14].error
    assert reads[10] == 0 and reads[12] == 0x1234


def test_latch_rule_refuses_commit_and_changes_nothing():
    accesses = [write(10, b.AVERAGE, 8 | 5 << 8), write(14, b.TESTS, 0x03F | 0xF << 16 | 0xF << 24 | 2 << 28),
                write(18, b.COMMIT, 1), write(30, b.HOLDOFF, 5), write(34, b.COMMIT, 1),
                write(40, b.TESTS, 0x07F | 0xF << 16 | 0xF << 24 | 2 << 28), write(44, b.COMMIT, 1),
                write(50, b.AVERAGE, 8 | 6 << 8), write(54, b.COMMIT, 1)]
    block = b.Block(b.Feed.empty(), accesses)
    out = block.run()
    errors = [e.error for e in out.accesses if e.access.address == b.COMMIT]
    assert errors == [False, False, True, False]
    assert block.active.latch == 6 and block.active.level_en == 0x7F and block.active.holdoff == 5
    # the refused one left the set of the commit before it
    assert out.commits[1][1].holdoff == 5 and out.commits[1][1].level_en == 0x3F


def test_irq_set_wins_over_clear_in_same_cycle_and_follows_mask():
    enable_done = 100
    start = enable_done + 1
    bin_cycles = 20_000
    rows = [(start + c, 0, lane, 0, 0, 0) for c in range(16_384) for lane in range(4)]
    feed = b.make_feed(rows, [(0, i, 1) for i in range(4)])
    result_cycle = start + bin_cycles + 1024
    base = setup_accesses(bin_cycles=bin_cycles)
    for clear_done, expect_set in ((result_cycle - 1, True), (result_cycle - 2, True), (result_cycle, False)):
        accesses = base + [write(200, b.IRQ_MASK, 0x2), write(clear_done, b.IRQ_STATUS, 0x7),
                           read(result_cycle + 100, b.IRQ_STATUS)]
        out = b.run_block(feed, accesses)
        assert bool(out.accesses[-1].data) == expect_set
        assert out.irq[1][0] == result_cycle
    # irq follows the mask in the cycle after its write
    accesses = base + [write(result_cycle + 50, b.IRQ_MASK, 0x2), write(result_cycle + 60, b.IRQ_MASK, 0x1)]
    out = b.run_block(feed, accesses)
    assert out.irq == [(0, 0), (result_cycle + 51, 1), (result_cycle + 61, 0)]


def test_disable_gives_results_out_by_the_cycle_after_the_write():
    start = 101
    result_cycle = start + 4096 + 1024
    for done, given in ((result_cycle - 1, True), (result_cycle - 2, False)):
        out = b.run_block(b.make_feed([], [(0, i, 1) for i in range(4)]),
                          setup_accesses() + [write(done, b.CTRL, 0), read(done + 10000, b.BIN_NUMBER)],
                          end=done + 20000)
        assert (len(out.passes) == 1) == given
        assert len(out.dropped) == (0 if given else 1)


def test_dropped_pass_adds_no_saturated_count():
    start = 101
    bin_cycles = 20_000
    rows = [(start + c, 0, lane, 0, 0, 0) for c in range(16_384) for lane in range(4)]
    feed = b.make_feed(rows, [(0, i, 1) for i in range(4)])
    result_cycle = start + bin_cycles + 1024
    for done, given in ((result_cycle - 1, True), (result_cycle - 2, False), (start + bin_cycles, False)):
        accesses = setup_accesses(bin_cycles=bin_cycles) + [write(200, b.IRQ_MASK, 0x2), write(done, b.CTRL, 0),
                                                             read(result_cycle + 100, b.SATURATED_BINS),
                                                             read(result_cycle + 110, b.IRQ_STATUS)]
        out = b.run_block(feed, accesses)
        passes = [p for _, p in out.passes] if given else out.dropped
        assert len(passes) == 1 and len(out.passes) + len(out.dropped) == 1
        assert passes[0].saturated[0][0]
        assert [e.data for e in out.accesses[-2:]] == ([1, b.IRQ_SATURATED] if given else [0, 0])
        assert len(out.irq) == (2 if given else 1)


def test_result_in_the_disable_cycle_leaves_state_fields_at_zero():
    start = 101
    result_cycle = start + 4096 + 1024
    accesses = setup_accesses() + [write(result_cycle - 1, b.CTRL, 0), read(result_cycle + 100, b.INST_STATE),
                                   read(result_cycle + 110, b.BIN_NUMBER)]
    out = b.run_block(b.make_feed([], [(0, i, 1) for i in range(4)]), accesses)
    assert len(out.passes) == 1
    assert [e.data for e in out.accesses if not e.access.write] == [0xF000, 0]


def test_enable_again_starts_at_bin_zero_and_keeps_sequence_number():
    cfg_fields = dict(tau=0, latch=0, level_en=0x1)
    accesses = setup_accesses(**cfg_fields) + [write(30_000, b.CTRL, 0), write(30_010, b.CTRL, 1)]
    rows = []
    for start, spike_bin in ((101, 4), (30_011, 4)):
        for number in range(7):
            count = 60 if number == spike_bin else 10
            rows += [(start + number * 4096 + k, i, 0, 0, 0, 10) for i in range(4) for k in range(count)]
    feed = b.make_feed(rows, [(0, i, 1) for i in range(4)])
    out = b.run_block(feed, accesses, end=30_011 + 7 * 4096)
    assert [(t.number, t.bin_number) for t in out.triggers] == [(0, 4), (1, 4)]
    assert out.triggers[1].cycle == 30_011 + 5 * 4096 + 1024


def test_reset_drops_results_and_clears_registers():
    start = 101
    result_cycle = start + 4096 + 1024
    accesses = setup_accesses() + [read(result_cycle + 4000, b.CTRL), read(result_cycle + 4010, b.TESTS)]
    out = b.run_block(b.make_feed([], []), accesses, resets=[(result_cycle, result_cycle + 20)])
    assert not out.passes and len(out.dropped) == 1
    assert [e.data for e in out.accesses[-2:]] == [0, 0x3FF | 0xF << 16 | 0xF << 24 | 2 << 28]


def test_feed_file_round_trip(tmp_path):
    rows = [(5, 0, 0, 1, 0, 300), (5, 3, 3, 2, 1, 7), (9, 1, 2, 3, 1, 511), (12, 2, 1, 0, 0, 0)]
    feed = b.make_feed(rows, [(0, 0, 1), (7, 0, 0), (8, 0, 1), (3, 2, 1)])
    path = tmp_path / "feed.bin"
    assert b.write_feed(path, feed, end=100) == 7
    again = b.read_feed(path)
    got = sorted(zip(again.cycle, again.instance, again.lane, again.slot, again.veto, again.spectrum_bin))
    assert got == sorted(rows)
    assert again.live_at(0, 6) == 1 and again.live_at(0, 7) == 0 and again.live_at(0, 8) == 1
    assert again.live_at(2, 2) == 0 and again.live_at(2, 3) == 1 and again.live_at(1, 50) == 0
    with pytest.raises(ValueError):
        b.write_feed(path, b.make_feed(rows + [(5, 0, 0, 2, 0, 1)]), end=100)


def test_repeated_entries_count_on_every_cycle_they_hold(tmp_path):
    rows = [(10, 0, 0, 0, 0, 3), (10, 1, 2, 0, 0, 300), (40, 2, 1, 0, 0, 20)]
    feed = b.make_feed(rows, [(0, i, 1) for i in range(4)], repeat=[20, 20, 1])
    path = tmp_path / "feed.bin"
    b.write_feed(path, feed, end=100)
    again = b.read_feed(path)
    assert sorted(zip(again.cycle, again.instance, again.repeat)) == [(10, 0, 20), (10, 1, 20), (40, 2, 1)]
    counts, _ = again.count(15, 41, b.Settings())
    assert counts[0][0] == 15 and counts[1][3] == 15 and counts[2][1] == 1
    counts, _ = again.count(0, 12, b.Settings())
    assert counts[0][0] == 2 and counts[2][1] == 0
    # a record inside the cycles of a repeating one, and entries of one cycle held differently
    with pytest.raises(ValueError):
        b.write_feed(path, b.make_feed(rows + [(25, 3, 0, 0, 0, 1)], repeat=[20, 20, 1, 1]), end=100)
    with pytest.raises(ValueError):
        b.write_feed(path, b.make_feed(rows, repeat=[20, 19, 1]), end=100)


def test_corrections_count_and_raise_config_upset():
    accesses = [write(100, b.IRQ_MASK, b.IRQ_CONFIG_UPSET), read(200, b.CONFIG_CORRECTIONS),
                read(300, b.CONFIG_CORRECTIONS), write(400, b.IRQ_STATUS, b.IRQ_CONFIG_UPSET),
                read(410, b.IRQ_STATUS), read(500, b.IRQ_STATUS)]
    out = b.run_block(b.make_feed([], []), accesses, corrections=[199, 250, 401])
    assert [e.data for e in out.accesses if not e.access.write] == [1, 2, b.IRQ_CONFIG_UPSET, b.IRQ_CONFIG_UPSET]
    assert out.irq == [(0, 0), (199, 1)]
    out = b.run_block(b.make_feed([], []), accesses, corrections=[199] * 70_000)
    assert [e.data for e in out.accesses if not e.access.write][:2] == [b.CORRECTIONS_MAX] * 2
    loads = [(cycle, s, a) for cycle, s, a in out.loads]
    assert (401, b.SHADOW_SET, b.IRQ_STATUS) not in loads
