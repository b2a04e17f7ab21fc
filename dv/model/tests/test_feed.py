"""Burst feed, live bit and burst packets of the instance model."""

from dataclasses import dataclass, replace

from hdq_model import config, feed, logs, model, packets, spectra
from hdq_model.channel import NEVER
from hdq_model.logs import ApbAccess


def _write(cycle, address, data):
    return ApbAccess(cycle, True, address, data, 0xF, False)


def test_live_follows_acq_en_lock_and_pattern_two_cycles_late():
    apb = [_write(100, config.REG_CTRL, 1), _write(300, config.REG_CTRL, 1 | 1 << 5), _write(400, config.REG_CTRL, 1)]
    on = feed.live_on(release=10, stop=NEVER, apb=apb, lock_spans=[(50, NEVER)], changes=[])
    # ACQ_EN from 101, so live at the port from 103; TEST_PATTERN from 301 to 400
    assert on == [(103, 303), (403, NEVER)]


def test_live_waits_for_the_lock_and_drops_at_a_realign():
    apb = [_write(20, config.REG_CTRL, 1)]
    on = feed.live_on(release=10, stop=5000, apb=apb, lock_spans=[(200, 900), (1000, NEVER)], changes=[])
    assert on == [(202, 902), (1002, 5000)]


def test_a_valid_gap_clears_live():
    apb = [_write(20, config.REG_CTRL, 1)]
    on = feed.live_on(release=10, stop=NEVER, apb=apb, lock_spans=[(15, NEVER)], changes=[], gaps=[(400, 800)])
    assert on == [(23, 402), (802, NEVER)]


def test_a_change_cycle_clears_live_for_one_cycle():
    apb = [_write(20, config.REG_CTRL, 1)]
    on = feed.live_on(release=10, stop=NEVER, apb=apb, lock_spans=[(15, NEVER)], changes=[500, 501, 700])
    assert on == [(23, 502), (504, 702), (703, NEVER)]


@dataclass
class _Result:
    channel: int
    applied: list


class _Timeline:
    def edge_of(self, sample, slot=0):
        return 1000 + 4 * sample + slot


def test_change_cycles_of_takes_and_commits():
    base = config.ChannelConfig()
    lowered = replace(base, thr_hi=30)
    results = [
        _Result(5, [(0, base, True, False), (100, lowered, False, False), (300, lowered, False, False)]),
        # a forced apply at a is recorded as a take at a - 1
        _Result(2, [(0, base, True, False), (199, lowered, True, True)]),
    ]
    settings = config.SettingSet()
    mapped = replace(settings, system=replace(settings.system, spec_bins=((3, 5),) + settings.system.spec_bins[1:]))
    budget = replace(mapped, system=replace(mapped.system, link_budget=100))
    window = replace(budget, channels=tuple(replace(channel, veto_window=8) for channel in budget.channels))
    action = replace(window, system=replace(window.system, veto_discard=True))
    cycles = feed.change_cycles(results, _Timeline(), [(50, mapped), (60, budget), (70, budget), (80, window), (90, action)])
    # Channel 5 (slot 1) at M(100) + 1 + 18, channel 2 (slot 2) at M(200) + 2 + 14,
    # the bin map at 50 and VETO.ACTION at 90. VETO_WINDOW counts at the takes.
    assert cycles == [50, 90, 1000 + 400 + 1 + 18, 1000 + 800 + 2 + 14]


@dataclass
class _Event:
    event_class: int
    energy: int


@dataclass
class _Report:
    channel: int
    event: _Event
    vetoed: bool = False
    discarded: bool = False


def test_entries_bin_with_the_map_of_the_admission_cycle():
    # a COMMIT completing in cycle 500 makes the map active from 501
    old = config.SystemConfig()
    new = replace(old, spec_bins=((1000, 4),) * 16, cpd_mask=1)
    changes = [(-1, old), (501, new)]
    decisions = [
        (500, _Report(6, _Event(packets.CLASS_NORMAL, 3000))),
        (501, _Report(6, _Event(packets.CLASS_NORMAL, 3000), vetoed=True)),
        (600, _Report(13, _Event(packets.CLASS_SATURATED, 9), vetoed=True, discarded=True)),
        (700, _Report(13, _Event(packets.CLASS_ULTRAWIDE, 9))),
        (998, _Report(0, _Event(packets.CLASS_NORMAL, 9))),
    ]
    found = feed.entries(decisions, lambda cycle: model._system_at(changes, cycle), stop=1000)
    assert found == [
        feed.Entry(502, 1, 2, False, spectra.bin_of(packets.CLASS_NORMAL, 3000, 0, 7)),
        feed.Entry(503, 1, 2, True, 1 + (3000 - 1000 >> 4)),
        feed.Entry(702, 3, 1, False, spectra.BIN_ULTRAWIDE),
    ]


def _expected(entries, live, start=10, stop=NEVER):
    expected = model.Expected(instance_id=0, first_edge=0, samples=0, reports=[], admitted={}, time_packets=[], channels=[])
    expected.start, expected.stop = start, stop
    expected.feed, expected.live_on = entries, live
    return expected


def _lane_bits(lane, slot, veto, where):
    return (1 << 12 | slot << 10 | int(veto) << 9 | where) << (13 * lane)


def test_compare_feed_passes_and_fails():
    entries = [feed.Entry(200, 1, 3, True, 77), feed.Entry(200, 2, 0, False, 5), feed.Entry(300, 0, 1, False, 509)]
    expected = _expected(entries, [(103, 400)])
    good = logs.FeedLog(
        lanes=[(200, _lane_bits(1, 3, True, 77) | _lane_bits(2, 0, False, 5)), (201, 0), (300, _lane_bits(0, 1, False, 509)), (301, 0)],
        live=[(2, 0), (103, 1), (400, 0)],
        end=500,
    )
    assert model.compare_feed(expected, good) == []

    wrong_bin = replace(good, lanes=[(200, _lane_bits(1, 3, True, 78) | _lane_bits(2, 0, False, 5))] + good.lanes[1:])
    kinds = [mismatch.kind for mismatch in model.compare_feed(expected, wrong_bin)]
    assert kinds == ["burst feed entry on lane 1 (slot, veto, bin)"]

    missing = replace(good, lanes=good.lanes[:2])
    assert [mismatch.kind for mismatch in model.compare_feed(expected, missing)] == ["burst feed entry missing on lane 0"]

    late_live = replace(good, live=[(2, 0), (104, 1), (400, 0)])
    assert [mismatch.cycle for mismatch in model.compare_feed(expected, late_live)] == [103]

    in_reset = replace(good, lanes=[(11, 1)] + good.lanes)
    assert [mismatch.kind for mismatch in model.compare_feed(expected, in_reset)] == ["burst feed in reset"]


def test_burst_packet_round_trip_and_order():
    words = packets.encode_burst(0x12, 0x345678, 8, 0xAB, 9, 3, 0b1010, instance_id=2)
    packet = packets.decode_packet(words, 5, 7)
    assert packet.kind == "burst"
    assert (packet.fields["number"], packet.fields["level"], packet.fields["range_index"], packet.fields["instances"]) == (0xAB, 9, 3, 0b1010)
    want = ("burst", 0x12, 0x345678, 8, 0xAB, 9, 3, 0b1010)
    assert model._same_time_packet(want, model._time_fields(packet))
    assert not model._same_time_packet(want[:4] + (0xAC,) + want[5:], model._time_fields(packet))
    # a bit that no field names
    spoiled = packets.decode_packet(words[:2] + (words[2] | 1 << 31,), 5, 7)
    assert not model._same_time_packet(want, model._time_fields(spoiled))


def test_burst_packets_follow_burst_en_and_come_last_in_their_cycle():
    inputs = logs.RunInputs()
    inputs.apb = [_write(90, config.REG_CTRL, 1 << 8), _write(200, config.REG_CTRL, 0)]
    inputs.utc = [(150, 0x77)]
    inputs.bursts = [(90, 1, 0, 0, 1), (91, 2, 0, 0, 1), (150, 3, 4, 1, 3), (201, 4, 0, 0, 1)]
    timeline = model.Timeline(100)
    queued, cycles = model._time_packets(inputs, timeline, 1000, model.TimeScale())
    kinds = [(packet[0], packet[4] if packet[0] == "burst" else None) for packet in queued]
    assert kinds == [("burst", 2), ("utc", None), ("burst", 3)]
    assert cycles == [91, 150, 150]
    # before the lock the time is 0 and the fraction open; at 150 sample 12, phase 2
    assert queued[0][1:4] == (0, 0, None)
    assert queued[2][1:4] == (0, 12, 8)
