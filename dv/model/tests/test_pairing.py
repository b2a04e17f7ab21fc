"""Pairing rules on hand-made events: the match window, the setting cycle, the first report and the saturation rule."""

from dataclasses import dataclass, replace

from hdq_model import config, packets, pairing
from hdq_model.model import Report, Timeline

FIRST_EDGE = 1000
TIMELINE = Timeline(FIRST_EDGE)


@dataclass
class Event:
    channel: int
    qualified: int
    report: int
    close: int = 0
    close_last: int = 0
    first_sat: int = -1


def system(pairs=((True, 4, 5),), window=4):
    padded = tuple(pairs) + ((False, 0, 0),) * (config.NUM_PAIRS - len(pairs))
    return config.SystemConfig(pairs=padded, pair_window=window)


def run(events, changes=((-1, system()),)):
    def system_at(cycle):
        current = changes[0][1]
        for start, settings in changes:
            if start <= cycle:
                current = settings
        return current

    reports = [Report(event.channel, event, TIMELINE.edge_of(event.report, event.channel % 4) + 33) for event in events]
    for report in reports:
        report.packet = packets.Event(channel=report.channel, event_class=0, time=0)
    absorbed = pairing.apply_pairing(reports, events, TIMELINE, system_at)
    return reports, absorbed


def outcome(reports):
    return [(r.channel, r.absorbed, r.packet.paired, r.packet.gain_low) for r in reports]


def test_window_edge_inclusive():
    for gap, matched in ((4, True), (5, False), (0, True)):
        reports, absorbed = run([Event(4, 100, 150), Event(5, 100 + gap, 160)])
        assert bool(absorbed) == matched
        if matched:
            # the high gain reports first and has not saturated, so it is kept
            assert outcome(reports) == [(4, False, True, False), (5, True, False, False)]
        else:
            assert outcome(reports) == [(4, False, False, False), (5, False, False, False)]


def test_window_zero_matches_only_same_sample():
    changes = ((-1, system(window=0)),)
    assert run([Event(4, 100, 150), Event(5, 100, 150)], changes)[1]
    assert not run([Event(4, 100, 150), Event(5, 101, 150)], changes)[1]


def test_first_report_decides_on_saturation_by_r1():
    # the low gain reports first at 140; the high gain saturates at 130
    reports, _ = run([Event(4, 100, 8000, close=7900, close_last=7990, first_sat=130), Event(5, 101, 140)])
    assert outcome(reports) == [(4, True, False, False), (5, False, True, True)]
    # it saturates only after the first report point: the high gain is kept
    reports, _ = run([Event(4, 100, 8000, close=7900, close_last=7990, first_sat=141), Event(5, 101, 140)])
    assert outcome(reports) == [(4, False, True, False), (5, True, False, False)]
    # saturation on the first report point counts
    reports, _ = run([Event(4, 100, 8000, close=7900, close_last=7990, first_sat=140), Event(5, 101, 140)])
    assert reports[1].packet.gain_low


def test_samples_after_a_qualified_close_are_left_out():
    # closed at 120, fall run qualified at 131, saturated at 135 in the hold-off
    high = Event(4, 100, 170, close=120, close_last=131, first_sat=135)
    reports, _ = run([high, Event(5, 101, 140)])
    assert not reports[1].packet.paired
    # fall run not yet qualified by R1: the sample after the close counts
    high = replace(high, close_last=141)
    reports, _ = run([high, Event(5, 101, 140)])
    assert reports[1].packet.gain_low


def test_tie_goes_to_the_high_gain():
    # same report point and slot, two lanes: the high gain is first, saturated, so the low gain is kept
    high = Event(4, 100, 150, close=140, close_last=150, first_sat=110)
    low = Event(8, 100, 150)
    reports, _ = run([low, high], ((-1, system(((True, 4, 8),))),))
    assert outcome(reports) == [(8, False, True, True), (4, True, False, False)]
    # a lower slot on the same report point reaches the stage first
    low = Event(1, 100, 150)
    reports, _ = run([high, low], ((-1, system(((True, 4, 1),))),))
    assert reports[1].packet.gain_low and reports[0].absorbed


def test_settings_at_the_later_qualification():
    early, late = Event(4, 100, 150), Event(5, 103, 160)
    cycle = TIMELINE.edge_of(103) + pairing.PAIR_SETTING_CYCLE
    # disabled from exactly that cycle: no match, though the first qualified under the pair
    assert not run([early, late], ((-1, system()), (cycle, system(((False, 4, 5),)))))[1]
    # disabled one cycle later: matched, and the match holds
    assert run([early, late], ((-1, system()), (cycle + 1, system(((False, 4, 5),)))))[1]
    # a window widened at that cycle
    assert run([Event(4, 100, 150), Event(5, 110, 160)], ((-1, system()), (TIMELINE.edge_of(110) + 22, system(window=15))))[1]


def test_matched_event_is_not_matched_again():
    # low gain events at 100 and 150 (after its report), high gain at 103 and 152
    events = [Event(5, 100, 130), Event(4, 103, 140), Event(5, 150, 180), Event(4, 152, 190)]
    reports, absorbed = run(events)
    assert [r.channel for r in absorbed] == [5, 5]


def test_partner_reported_before_the_qualification_goes_alone():
    # an early forced report at 102, before the partner qualifies at 103
    reports, absorbed = run([Event(4, 99, 102), Event(5, 103, 160)])
    assert not absorbed and not any(r.packet.paired for r in reports)
    # a report point on the qualifying sample itself still matches
    _, absorbed = run([Event(4, 99, 103), Event(5, 103, 160)])
    assert absorbed


def test_pair_register_checks():
    registers = config.RegisterFile()
    pair = lambda hi, lo, on=True: hi | lo << 4 | int(on) << 8  # noqa: E731
    assert registers.refusal(config.REG_PAIR_BASE, pair(4, 4)) is not None
    assert registers.refusal(config.REG_PAIR_BASE, pair(4, 4, False)) is None
    registers.write(config.REG_PAIR_BASE, pair(4, 5))
    assert registers.refusal(config.REG_PAIR_BASE + 4, pair(6, 5)) is not None
    assert registers.refusal(config.REG_PAIR_BASE + 4, pair(4, 7)) is not None
    assert registers.refusal(config.REG_PAIR_BASE + 4, pair(6, 7)) is None
    # rewriting the same pair is no conflict with itself
    assert registers.refusal(config.REG_PAIR_BASE, pair(5, 4)) is None
    # enabling by the byte strobe alone
    registers.write(config.REG_PAIR_BASE + 4, pair(5, 6, False))
    assert registers.refusal(config.REG_PAIR_BASE + 4, 0x100, 0b0010) is not None
    assert registers.refusal(config.REG_PAIR_WINDOW, 15) is None
    assert registers.refusal(config.REG_PAIR_WINDOW, 16) is not None
    assert registers.refusal(config.REG_PAIR_WINDOW, 0x1000) is None


def test_event_open_at_the_end_still_matches():
    # the high gain never closes before the epoch ends; the low gain reported first is kept
    high = Event(4, 100, 1 << 62, close=1 << 62, close_last=1 << 62, first_sat=105)
    reports, absorbed = run([high, Event(5, 101, 140)])
    low = [r for r in reports if r.channel == 5][0]
    assert low.packet.paired and low.packet.gain_low
