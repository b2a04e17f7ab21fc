"""Waveform snapshots: candidates, records, commands, ring upsets and the packet words."""

from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from hdq_model import config, packets, snapshots, spectra
from hdq_model.channel import NEVER
from hdq_model.config import ChannelConfig, SnapConfig, SystemConfig
from hdq_model.model import Timeline, TimeScale

SAMPLES = 40_000


def channel(number, qualified=(), applied=None, x=None, trap=None):
    """A channel result with a ramp on every tap, so each sample word names its sample."""
    index = np.arange(SAMPLES, dtype=np.int64)
    return SimpleNamespace(
        channel=number,
        qualified=np.array(qualified, dtype=np.int64),
        applied=applied or [(0, ChannelConfig(), True, False)],
        valid=np.ones(SAMPLES, dtype=bool),
        x=index % 20000 - 1000 if x is None else x,
        sat=np.zeros(SAMPLES, dtype=bool),
        y=index % 3000,
        fast=index % 5000 - 2500,
        trap=(index << 6) if trap is None else trap,
    )


def settings(**changes):
    snap = replace(SnapConfig(), **changes)
    return SystemConfig(snap=snap)


def run(results, changes, commands=(), bursts=(), departures=(), stream=(), flips=(), loads=(), realigns=(), pattern=(), timeline=None):
    timeline = timeline or Timeline(0)
    scale = TimeScale()
    scale.loads = list(loads)
    notes = []
    result = snapshots.predict(results, timeline, scale, list(changes), list(commands), list(bursts), list(departures), list(stream), list(pattern), list(realigns), list(flips), 0, SAMPLES, notes)
    return result, notes


def example_channels():
    # the specification's example: channel 5 qualifies at 10,018 with RISE_QUAL 12
    return [channel(number, qualified=(10_018,) if number == 5 else ()) for number in range(16)]


EXAMPLE = settings(captures=((5, True), (1, False), (2, False), (3, False)), mode=config.SNAP_SINGLE, trig_mask=0x20, pre=100, length=400)
# an ARM written in 35,997 acts in 35,998, and the fill starts at 9,000 (M(9,000) = 36,000)
ARM_AT_9000 = 35_997


def sent(packet, first):
    """The stream's view of a predicted packet, first word accepted in `first`."""
    return packets.decode_packet(packet.words, first, first + len(packet.words) - 1)


def test_pre_used_gives_an_even_start():
    assert snapshots.pre_used(10_007, 100) == 101
    assert snapshots.pre_used(10_008, 100) == 100
    assert snapshots.pre_used(10_007, 0) == 1
    assert (10_007 - snapshots.pre_used(10_007, 511)) % 2 == 0


def test_example_of_the_specification():
    result, notes = run(example_channels(), [(-1, EXAMPLE)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})])
    assert not notes
    [record] = result.records
    assert (record.first, record.last, record.pre_used, record.candidate.reference, record.candidate.decision) == (9906, 10_305, 101, 10_007, 10_024)
    [packet] = record.packets
    assert len(packet.words) == 205
    assert packet.words[3] == 0x0190_0065
    assert packet.words[1] == 5 << 16 and packet.words[2] == 10_007
    assert packet.words[0] >> 26 & 7 == packets.TYPE_WAVE and packet.words[0] >> 16 & 0xF == 5
    # RAW words: bit 15 the saturation flag, bits 14:0 x, sample 9,906 in bits 15:0 of word 4
    x = (9906 % 20000 - 1000) & 0x7FFF
    assert packet.words[4] & 0xFFFF == x and packet.words[54] >> 16 == (10_007 % 20000 - 1000) & 0x7FFF
    assert packet.words[-1] == 0
    assert [what for _, _, what in result.counts] == ["captured"]
    assert record.ready_low == 4 * 10_305 + 20 and record.ready_high == 4 * 10_305 + 40


def test_force_before_the_fill_has_pre_samples_is_missed():
    # a FORCE acting at 9,050 needs samples from 8,950, before the fill start
    commands = [(ARM_AT_9000, config.CMD_SNAP_ARM, {}), (4 * 9050 - 2, config.CMD_SNAP_FORCE, {})]
    result, _ = run(example_channels(), [(-1, EXAMPLE)], commands=commands)
    assert [what for _, _, what in result.counts] == ["missed", "captured"]
    assert result.records[0].candidate.source == snapshots.SOURCE_OPEN


def test_arm_and_force_in_one_write_needs_pre_zero():
    commands = [(ARM_AT_9000, config.CMD_SNAP_ARM | config.CMD_SNAP_FORCE, {})]
    even = settings(captures=((5, True),) + ((0, False),) * 3, mode=config.SNAP_SINGLE, pre=0, length=64)
    result, _ = run(example_channels(), [(-1, even)], commands=commands)
    assert [record.first for record in result.records] == [9000]
    result, _ = run(example_channels(), [(-1, replace(even, snap=replace(even.snap, pre=2)))], commands=commands)
    assert not result.records and [what for _, _, what in result.counts] == ["missed"]


def test_an_idle_unit_ignores_every_candidate():
    result, _ = run(example_channels(), [(-1, EXAMPLE)], commands=[(4 * 9050 - 2, config.CMD_SNAP_FORCE, {})])
    assert not result.records and not result.counts


def test_prescale_keeps_every_nth_open():
    qualified = tuple(12_000 + 1500 * index for index in range(7))
    results = [channel(number, qualified=qualified if number == 2 else ()) for number in range(16)]
    system = settings(captures=((2, True),) + ((0, False),) * 3, mode=config.SNAP_CONTINUOUS, trig_mask=0x4, prescale=3, pre=10, length=32)
    result, _ = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})])
    # kept: the 3rd and 6th; the second record needs the first one's readout to end
    assert [record.candidate.decision for record in result.records] == [qualified[2] + 6]
    assert [what for _, _, what in result.counts] == ["captured", "missed"]


def test_a_single_record_ending_in_a_period_makes_its_candidates_missed():
    results = [channel(number, qualified=(12_000, 12_600) if number == 2 else ()) for number in range(16)]
    system = settings(captures=((2, True), (0, False), (0, False), (0, False)), mode=config.SNAP_SINGLE, trig_mask=0x4, pre=10, length=32)
    first, _ = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})])
    packet = first.records[0].packets[0]
    decision = 4 * (12_600 + 6)
    for done, counted in ((decision - 2, []), (decision - 1, ["missed"]), (decision + 3, ["missed"])):
        stream = [packets.decode_packet(packet.words, done - len(packet.words) + 1, done)]
        result, notes = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})], departures=stream)
        assert not notes and [what for _, _, what in result.counts][1:] == counted, done


def test_continuous_rearms_after_the_last_word():
    qualified = (12_000, 14_000)
    results = [channel(number, qualified=qualified if number == 2 else ()) for number in range(16)]
    system = settings(captures=((2, True), (2, True), (0, False), (0, False)), mode=config.SNAP_CONTINUOUS, trig_mask=0x4, pre=10, length=32)
    first, _ = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})])
    record = first.records[0]
    stream = [sent(record.packets[0], record.ready_high + 5), sent(record.packets[1], record.ready_high + 30)]
    result, notes = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})], departures=stream)
    assert not notes
    assert [packet.observed is not None for packet in result.packets] == [True, True, False, False]
    assert len(result.records) == 2 and result.records[1].sequence == 1
    assert [what for _, _, what in result.counts] == ["captured", "captured"]


def test_abort_while_a_packet_is_on_the_stream_waits_for_it():
    qualified = (12_000, 12_060)
    results = [channel(number, qualified=qualified if number == 2 else ()) for number in range(16)]
    system = settings(captures=((2, True), (3, True), (0, False), (0, False)), mode=config.SNAP_SINGLE, trig_mask=0x4, pre=10, length=1024)
    first, _ = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})])
    record = first.records[0]
    start = record.ready_high + 2
    # packet 0 stalls for 40,000 cycles and an ABORT and an ARM come meanwhile
    packet = packets.decode_packet(record.packets[0].words, start, start + 40_000)
    commands = [(4000, config.CMD_SNAP_ARM, {}), (start + 100, config.CMD_SNAP_ABORT, {}), (start + 200, config.CMD_SNAP_ARM, {})]
    result, notes = run(results, [(-1, system)], commands=commands, departures=[packet])
    assert not notes and not result.extra
    assert [item.capture for item in result.packets] == [0]
    assert result.records[0].dropped == start + 101
    # the open at 12,060 is decided while the unit waits and is missed
    assert [what for _, _, what in result.counts] == ["captured", "missed"]


def test_arm_drops_a_frozen_record_with_no_packet_out():
    results = [channel(number, qualified=(12_000,) if number == 2 else ()) for number in range(16)]
    system = settings(captures=((2, True), (0, False), (0, False), (0, False)), mode=config.SNAP_SINGLE, trig_mask=0x4, pre=10, length=64)
    commands = [(4000, config.CMD_SNAP_ARM, {}), (4 * 12_100, config.CMD_SNAP_ARM, {})]
    result, notes = run(results, [(-1, system)], commands=commands, stream=[(4 * 12_100 + 1, False, 0)])
    assert not notes
    assert result.records[0].dropped == 4 * 12_100 + 1 and not result.packets


def test_sample_words_of_each_tap():
    result = channel(0)
    result.valid[105] = False
    result.sat[101] = True
    result.x[102] = 20_000
    shifts = np.full(SAMPLES, 6, dtype=np.int64)
    shifts[103:] = 4
    raw = snapshots.sample_words(result, config.TAP_RAW, 100, 105, shifts)
    assert raw[1] >> 15 == 1 and raw[2] == 16383 and raw[5] == 0
    assert snapshots.sample_words(result, config.TAP_BASELINE_SUB, 100, 101, shifts) == [100, 101]
    assert snapshots.sample_words(result, config.TAP_FAST, 100, 100, shifts) == [(100 - 2500) & 0xFFFF]
    shaped = snapshots.sample_words(result, config.TAP_SHAPED, 102, 104, shifts)
    assert shaped == [102, 103 << 2, 104 << 2]
    result.trap[110] = 1 << 30
    assert snapshots.sample_words(result, config.TAP_SHAPED, 110, 110, shifts) == [0x7FFF]


def test_energy_shift_of_a_take_acts_two_samples_later():
    applied = [(0, ChannelConfig(), True, False), (500, ChannelConfig(energy_shift=3), False, False)]
    shifts = snapshots.energy_shifts(SimpleNamespace(applied=applied), 1000)
    assert shifts[501] == 6 and shifts[502] == 3


def test_status_flags_cover_the_record_to_the_decision():
    applied = [(0, ChannelConfig(), True, False), (9901, ChannelConfig(thr_hi=80), False, False)]
    results = example_channels()
    results[5].applied = applied
    results[5].valid[10_320] = False
    result, _ = run(results, [(-1, EXAMPLE)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})], loads=[(10_100, 1 << 30)], realigns=[4 * 10_300], pattern=[(1, 0, 4 * 9906)])
    status = result.records[0].packets[0].words[-1]
    bits = packets.WAVE_STATUS_BITS
    # the take at 9,901 is f - 5, the invalid sample lies after l, the pattern ends at M(f)
    assert status >> bits["settings"] & 1 and status >> bits["time_set"] & 1 and status >> bits["realign"] & 1
    assert not status >> bits["invalid"] & 1 and not status >> bits["test_pattern"] & 1
    # the words of the samples five periods either side of the REALIGN's period are left open
    assert sorted(result.records[0].packets[0].open_words) == list(range(4 + (10_295 - 9906) // 2, 4 + (10_305 - 9906) // 2 + 1))
    # a REALIGN in period e + 5 flags nothing and leaves every word specified
    result, _ = run(results, [(-1, EXAMPLE)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})], realigns=[4 * 10_310])
    assert not result.records[0].packets[0].words[-1] >> bits["realign"] & 1 and not result.records[0].packets[0].open_words


def test_reference_time_across_a_load_between_reference_and_decision():
    result, _ = run(example_channels(), [(-1, EXAMPLE)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})], loads=[(10_010, 5000)])
    # count(D) = 5000 + 14, less D - r = 17
    assert result.records[0].reference_time == 4997


def test_ring_upsets_found_before_the_first_packet():
    results = example_channels()
    system = replace(EXAMPLE, snap=replace(EXAMPLE.snap, captures=((5, True), (5, True), (0, False), (0, False))))
    first, _ = run(results, [(-1, system)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})])
    record = first.records[0]
    start = record.ready_high + 500
    # a PPS packet holds the stream until the record's first packet
    ahead = packets.decode_packet(packets.encode_pps(0, 0, 0, 0, 0), start - 3, start - 1)
    stream = [ahead, sent(record.packets[0], start), sent(record.packets[1], start + 300)]
    word = (record.first >> 1) + 6
    flips = [(record.ready_high + 10, word % 512, 0x8), (record.ready_high + 10, 512 + (word + 1) % 512, 0x3), (record.ready_high + 10, 512 + 300, 0x3)]
    result, notes = run(results, [(-1, system)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})], departures=stream, flips=flips)
    assert not notes
    zero, one = result.records[0].packets
    assert zero.words[-1] == 1 and one.words[-1] == 2
    assert zero.words[10] == first.records[0].packets[0].words[10]
    assert one.words[11] == 0 and one.errors == [(11, 2)]
    # the first words of the record may be read as soon as it is ready
    flips = [(record.ready_high + 10, ((record.first >> 1) + 3) % 512, 0x8)]
    _, notes = run(results, [(-1, system)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})], departures=stream, flips=flips)
    assert notes and "may have read" in notes[0]


def test_ring_upset_before_the_freeze_is_left_open():
    results = example_channels()
    first, _ = run(results, [(-1, EXAMPLE)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})])
    record = first.records[0]
    stream = [sent(record.packets[0], record.ready_high + 500)]
    flips = [(record.ready_low, ((record.first >> 1) + 3) % 512, 0x8)]
    _, notes = run(results, [(-1, EXAMPLE)], commands=[(ARM_AT_9000, config.CMD_SNAP_ARM, {})], departures=stream, flips=flips)
    assert notes and "surely frozen" in notes[0]


def test_secded_of_a_ring_word():
    word = 0x1234_ABCD
    assert spectra.decode(spectra.encode(word) ^ 0x8) == (word, 1)
    assert spectra.decode(spectra.encode(word) ^ (1 << 38)) == (word, 1)
    assert spectra.decode(spectra.encode(word) ^ 0x3)[1] == 2


@pytest.mark.parametrize(
    "changes, refused",
    [
        ({}, False),
        ({config.REG_SNAP_LENGTH: 63}, True),
        ({config.REG_SNAP_LENGTH: 0}, True),
        ({config.REG_SNAP_LENGTH: 1026}, True),
        ({config.REG_SNAP_LENGTH: 1024, config.REG_SNAP_PRE: 513}, True),
        ({config.REG_SNAP_LENGTH: 64, config.REG_SNAP_PRE: 66}, True),
        ({config.REG_SNAP_LENGTH: 64, config.REG_SNAP_PRE: 64}, False),
        ({config.REG_SNAP_CTRL: 3}, True),
        ({config.REG_SNAP_CTRL: config.SNAP_CONTINUOUS}, True),
        ({config.REG_SNAP_CTRL: config.SNAP_CONTINUOUS, config.REG_SNAP_CAPTURE_BASE + 8: 0x105}, False),
    ],
)
def test_refused_commits(changes, refused):
    registers = config.RegisterFile()
    for address, value in changes.items():
        registers.write(address, value)
    assert (registers.commit_refusal() is not None) == refused


def test_write_ranges_of_the_snapshot_settings():
    registers = config.RegisterFile()
    assert registers.refusal(config.REG_SNAP_PRESCALE, 0) and not registers.refusal(config.REG_SNAP_PRESCALE, 1)
    assert registers.refusal(config.REG_WAVE_BUDGET, 4501) and not registers.refusal(config.REG_WAVE_BUDGET, 4500)
    assert registers.refusal(config.REG_WAVE_BURST, 516) and not registers.refusal(config.REG_WAVE_BURST, 517)


def test_waveform_packet_round_trip():
    words = packets.encode_waveform(2, 3, 1, 9, 0x1234, 0xAB, 0, (0x123 << 32) | 0x456, 4, 1, [1, 2, 3, 0xFFFF], 0x41, 2)
    packet = packets.decode_packet(words)
    assert packet.kind == "waveform" and len(words) == 7
    fields = packet.fields
    assert (fields["source"], fields["tap"], fields["capture"], fields["channel"], fields["sequence"]) == (2, 3, 1, 9, 0x1234)
    assert (fields["number"], fields["reference"], fields["length"], fields["pre_used"]) == (0xAB, (0x123 << 32) | 0x456, 4, 1)
    assert fields["samples"] == [1, 2, 3, 0xFFFF] and fields["corrected"] and fields["time_set"]
    with pytest.raises(packets.DecodeError):
        packets.decode_packet(words[:-1])


@pytest.mark.parametrize("arming, pre", [(40_000, 4), (40_002, 4), (40_003, 10)])
def test_a_decision_takes_the_settings_of_an_arming_up_to_two_cycles_into_its_period(arming, pre):
    # armed long before with PRE 10; the FORCE is decided in period 10,000 (M = 40,000)
    results = [channel(number) for number in range(16)]
    old = settings(captures=((2, True),) + ((0, False),) * 3, mode=config.SNAP_SINGLE, pre=10, length=64)
    new = replace(old, snap=replace(old.snap, pre=3))
    commands = [(4000, config.CMD_SNAP_ARM, {}), (39_998, config.CMD_SNAP_FORCE, {}), (arming - 1, config.CMD_SNAP_ARM, {})]
    result, _ = run(results, [(-1, old), (20_000, new)], commands=commands)
    [record] = result.records
    assert record.pre_used == pre
    # the record is taken against the state before the arming, and dropped at its fill start
    assert record.dropped <= 4 * 10_001 + 4


def test_a_period_cut_by_a_relock_decides_the_opens_of_its_first_lanes_only():
    timeline = Timeline(0, [(10_001, 4 * 10_000 + 2)])
    results = [channel(number, qualified=(10_000 - 6,) if number in (1, 9) else ()) for number in range(16)]
    system = settings(captures=((2, True),) + ((0, False),) * 3, mode=config.SNAP_SINGLE, trig_mask=0x202, pre=10, length=64)
    notes = []
    scale = TimeScale()
    result = snapshots.predict(results, timeline, scale, [(-1, system)], [(4000, config.CMD_SNAP_ARM, {})], [], [], [], [], [], [], 0, SAMPLES, notes)
    # period 10,000 lasts two cycles: channel 1 (lane 0) is decided, channel 9 (lane 2) is not
    assert [record.candidate.channel for record in result.records] == [1]
    assert len(result.counts) == 1


# old period 12,605 starts at 50,420 and a relock cuts it to `cut` cycles
CUT_PERIOD = 12_605


def cut_timeline(cut):
    return Timeline(0, [(CUT_PERIOD + 1, 4 * CUT_PERIOD + cut)])


@pytest.mark.parametrize("cut", [1, 2, 3])
def test_the_period_after_a_cut_period_counts_as_starting_four_cycles_after_it(cut):
    timeline = cut_timeline(cut)
    start = 4 * CUT_PERIOD
    assert timeline.edge_of(CUT_PERIOD + 1) == start + cut
    assert timeline.counted_edge_of(CUT_PERIOD + 1) == start + 4
    assert timeline.counted_edge_of(CUT_PERIOD + 2) == start + cut + 4
    assert timeline.counted_edge_of(CUT_PERIOD) == start
    assert [timeline.first_counted_at(start + offset) for offset in range(6)] == [CUT_PERIOD] + [CUT_PERIOD + 1] * 4 + [CUT_PERIOD + 2]
    assert timeline.first_starting_at(start + cut + 1) == CUT_PERIOD + 2
    # a grid that never moved counts every period from its own start
    assert Timeline(0).first_counted_at(start + 1) == Timeline(0).first_starting_at(start + 1) == CUT_PERIOD + 1


@pytest.mark.parametrize("cut", [1, 2, 3])
@pytest.mark.parametrize("offset", [0, 1, 2, 3, 4])
def test_an_arming_after_a_cut_period_fills_from_the_next_period_up_to_three_cycles_into_it(cut, offset):
    # channel 1 opens twice under prescale 5, and the second open is decided
    # in D + 1. A SNAP_ARM acts in M(D) + offset: up to M(D) + 3 it fills from
    # D + 1 and the open is number 1 of the new fill, later it is number 2.
    results = [channel(number, qualified=(12_000, CUT_PERIOD + 1 - 6) if number == 1 else ()) for number in range(16)]
    system = settings(captures=((1, True),) + ((0, False),) * 3, mode=config.SNAP_SINGLE, trig_mask=0x2, prescale=5, pre=10, length=64)
    commands = [(4000, config.CMD_SNAP_ARM, {}), (4 * CUT_PERIOD + offset - 1, config.CMD_SNAP_ARM, {})]
    result, notes = run(results, [(-1, system)], commands=commands, timeline=cut_timeline(cut))
    assert not notes
    fill_start = CUT_PERIOD + 1 if offset <= 3 else CUT_PERIOD + 2
    assert [(cycle, fill) for cycle, fill, _ in result.armings][1:] == [(4 * CUT_PERIOD + offset, fill_start)]
    assert [(period, number) for period, _, number, _ in result.numbered] == [(12_006, 1), (CUT_PERIOD + 1, 1 if offset <= 3 else 2)]
    assert not result.counts


@pytest.mark.parametrize("cut", [1, 2, 3])
@pytest.mark.parametrize("offset", [0, 1, 2, 3])
def test_a_force_after_a_cut_period_takes_the_next_period_up_to_two_cycles_into_it(cut, offset):
    results = [channel(number) for number in range(16)]
    system = settings(captures=((2, True),) + ((0, False),) * 3, mode=config.SNAP_SINGLE, pre=0, length=64)
    commands = [(4000, config.CMD_SNAP_ARM, {}), (4 * CUT_PERIOD + offset, config.CMD_SNAP_FORCE, {})]
    result, notes = run(results, [(-1, system)], commands=commands, timeline=cut_timeline(cut))
    assert not notes
    [record] = result.records
    reference = CUT_PERIOD + 1 if offset <= 2 else CUT_PERIOD + 2
    assert (record.candidate.reference, record.candidate.decision) == (reference, reference)


@pytest.mark.parametrize("offset, counted", [(2, []), (3, []), (4, ["missed"])])
def test_a_single_record_ending_after_a_cut_period_is_seen_by_the_next_period_up_to_three_cycles_into_it(offset, counted):
    # the record of channel 2's first open ends in M(D) + offset of a
    # two-cycle D, and the second open is decided in D + 1
    results = [channel(number, qualified=(12_000, CUT_PERIOD + 1 - 6) if number == 2 else ()) for number in range(16)]
    system = settings(captures=((2, True), (0, False), (0, False), (0, False)), mode=config.SNAP_SINGLE, trig_mask=0x4, pre=10, length=32)
    timeline = cut_timeline(2)
    first, _ = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})], timeline=timeline)
    packet = first.records[0].packets[0]
    done = 4 * CUT_PERIOD + offset - 1
    stream = [packets.decode_packet(packet.words, done - len(packet.words) + 1, done)]
    result, notes = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})], departures=stream, timeline=timeline)
    assert not notes and [what for _, _, what in result.counts][1:] == counted


@pytest.mark.parametrize("second", [config.CMD_SNAP_ARM, config.CMD_SNAP_ABORT])
@pytest.mark.parametrize("offset", [-1, 0, 1, 2])
def test_a_second_arming_before_the_first_fill_start_leaves_the_first_in_force(second, offset):
    # ARM and FORCE complete in M(10,000) - 5, so both take period 10,000; the
    # second command completes in M(10,000) + offset and fills from 10,001
    results = [channel(number) for number in range(16)]
    system = settings(captures=((5, True),) + ((0, False),) * 3, mode=config.SNAP_CONTINUOUS, pre=16, length=64)
    commands = [(4000, config.CMD_SNAP_ARM, {}), (4 * 10_000 - 5, config.CMD_SNAP_ARM | config.CMD_SNAP_FORCE, {}),
                (4 * 10_000 + offset, second, {}), (4 * 10_017 - 2, config.CMD_SNAP_FORCE, {}),
                (4 * 10_018 - 2, config.CMD_SNAP_FORCE, {})]
    result, _ = run(results, [(-1, system)], commands=commands)
    # the first FORCE starts before fill start 10,000, the second before 10,001
    assert [(period, what) for period, _, what in result.counts] == [(10_000, "missed"), (10_017, "missed"), (10_018, "captured")]
    [record] = result.records
    assert (record.sequence, record.first) == (0, 10_002)


@pytest.mark.parametrize("prescale, counted", [(3, ["captured"]), (2, ["captured", "missed"])])
@pytest.mark.parametrize("act", [0, 1, 2])
def test_a_new_prescale_reaches_the_decision_of_an_arming_in_its_first_cycles(prescale, counted, act):
    # channel 1's open fills a record, channel 2's is number 2 and decided in
    # period 10,068, in whose cycle M(D) + act a SNAP_ARM takes the new mask and prescale
    results = [channel(number, qualified={1: (10_002,), 2: (10_062,)}.get(number, ())) for number in range(16)]
    old = settings(captures=((1, True),) + ((0, False),) * 3, mode=config.SNAP_SINGLE, trig_mask=0x2, prescale=1, pre=16, length=200)
    new = replace(old, snap=replace(old.snap, trig_mask=0x6, prescale=prescale))
    commands = [(4000, config.CMD_SNAP_ARM, {}), (4 * 10_068 - 1 + act, config.CMD_SNAP_ARM, {})]
    result, _ = run(results, [(-1, old), (4 * 10_030, new)], commands=commands)
    assert [what for _, _, what in result.counts] == counted


@pytest.mark.parametrize("before, opens, after", [(5, 3, 2), (7, 5, 3), (6, 3, 2)])
@pytest.mark.parametrize("act", [0, 1, 2, 3])
def test_opens_keep_their_number_from_the_fill_start_under_a_new_prescale(before, opens, after, act):
    # Channel 1 opens every 600 samples, all dropped under the first prescale.
    # A smaller one is committed, and a SNAP_ARM acts in M(D) + act of the next
    # open's period D, whose number past the new prescale is a multiple of it.
    qualified = tuple(10_002 + 600 * index for index in range(opens + 1))
    decision = qualified[-1] + 6
    results = [channel(number, qualified=qualified if number == 1 else ()) for number in range(16)]
    old = settings(captures=((0, True),) + ((0, False),) * 3, mode=config.SNAP_SINGLE, trig_mask=0x2, prescale=before, pre=16, length=200)
    new = replace(old, snap=replace(old.snap, prescale=after))
    commands = [(4000, config.CMD_SNAP_ARM, {}), (4 * decision - 1 + act, config.CMD_SNAP_ARM, {}),
                (4 * decision + 400, config.CMD_SNAP_ABORT, {})]
    result, notes = run(results, [(-1, old), (4 * (decision - 300), new)], commands=commands)
    assert not notes
    assert [(period, what) for period, _, what in result.counts] == ([(decision, "captured")] if act <= 2 else [])
    if act <= 2:
        # the record is dropped at the fill start D + 1, before the ABORT acts
        [record] = result.records
        assert record.dropped == 4 * (decision + 1)
        assert [state for low, _, state in result.states if low > 4 * decision + 4] == ["armed"]


@pytest.mark.parametrize("act, counted", [(-1, []), (0, []), (2, []), (3, ["missed"])])
def test_a_continuous_rearm_in_the_first_cycles_gives_the_decision_its_settings(act, counted):
    # The first open of channel 2 fills a record under prescale 1, and a COMMIT
    # of prescale 3 follows. The record's last word is accepted so that the
    # unit rearms in M(D) + act of period D of open number 2, which prescale 3
    # drops and prescale 1 keeps and misses, since the rearm fills from D + 1.
    qualified = (12_000, 12_600)
    decision = qualified[1] + 6
    results = [channel(number, qualified=qualified if number == 2 else ()) for number in range(16)]
    old = settings(captures=((2, True),) + ((0, False),) * 3, mode=config.SNAP_CONTINUOUS, trig_mask=0x4, prescale=1, pre=10, length=32)
    new = replace(old, snap=replace(old.snap, prescale=3))
    changes = [(-1, old), (4 * 12_300, new)]
    first, _ = run(results, changes, commands=[(4000, config.CMD_SNAP_ARM, {})])
    packet = first.records[0].packets[0]
    done = 4 * decision + act - 1
    stream = [packets.decode_packet(packet.words, done - len(packet.words) + 1, done)]
    result, notes = run(results, changes, commands=[(4000, config.CMD_SNAP_ARM, {})], departures=stream)
    assert not notes
    assert [what for period, _, what in result.counts if period == decision] == counted
    assert (done + 1, decision + 1 if act >= 0 else decision) in [(cycle, fill) for cycle, fill, _ in result.armings]


@pytest.mark.parametrize("offset, counted", [(-1, ["captured"]), (0, ["captured"]), (1, ["captured"]), (2, ["captured"]), (3, ["captured", "missed"])])
def test_a_continuous_rearming_up_to_two_cycles_into_a_period_gives_its_decision_the_new_prescale(offset, counted):
    # the record of the open at 12,000 re-arms in M(12,606) + offset with a
    # prescale of 3 committed while it was held. Up to M(D) + 2 the second open
    # takes it and is dropped, as number 1 of a fresh fill or number 2 of the old one
    results = [channel(number, qualified=(12_000, 12_600) if number == 2 else ()) for number in range(16)]
    old = settings(captures=((2, True), (0, False), (0, False), (0, False)), mode=config.SNAP_CONTINUOUS, trig_mask=0x4, pre=10, length=32)
    new = replace(old, snap=replace(old.snap, prescale=3))
    changes = [(-1, old), (4 * 12_100, new)]
    commands = [(4000, config.CMD_SNAP_ARM, {})]
    first, _ = run(results, changes, commands=commands)
    packet = first.records[0].packets[0]
    done = 4 * (12_600 + 6) + offset - 1
    stream = [packets.decode_packet(packet.words, done - len(packet.words) + 1, done)]
    result, notes = run(results, changes, commands=commands, departures=stream)
    assert not notes and [what for _, _, what in result.counts] == counted


@pytest.mark.parametrize("act", [1, 2])
def test_a_command_after_its_decision_period_starts_leaves_a_single_record_end_unseen(act):
    # the SINGLE record ends in M(D), so D sees the unit busy, whatever the
    # command acting in M(D) + act that the model takes in first
    results = [channel(number, qualified=(12_000, 12_600) if number == 2 else ()) for number in range(16)]
    system = settings(captures=((2, True), (0, False), (0, False), (0, False)), mode=config.SNAP_SINGLE, trig_mask=0x4, pre=10, length=32)
    first, _ = run(results, [(-1, system)], commands=[(4000, config.CMD_SNAP_ARM, {})])
    packet = first.records[0].packets[0]
    decision = 4 * (12_600 + 6)
    stream = [packets.decode_packet(packet.words, decision - len(packet.words), decision - 1)]
    commands = [(4000, config.CMD_SNAP_ARM, {}), (decision + act - 1, config.CMD_SNAP_ARM, {})]
    result, notes = run(results, [(-1, system)], commands=commands, departures=stream)
    assert not notes and [what for _, _, what in result.counts] == ["captured", "missed"]
