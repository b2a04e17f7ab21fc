"""Block-level checks on a small run folder: each check passes on a stream that follows the rules and fails on one that does not."""

from dataclasses import replace

import numpy as np
import pytest

from hdq_model import adc, compare, config, model, packets, read_packet_log, run_model
from hdq_model.channel import NEVER, UnsupportedCase

PULSES = ((5, 4000.25, 2000.0), (5, 6000.5, 1200.0), (9, 5000.0, 3000.0))


def write_run(directory, extra_inputs="", pulses=PULSES):
    config = adc.StimConfig(samples=9000, pulses=pulses, quiet_samples=4000)
    adc.write_stimulus(adc.generate_stimulus(config, 3), directory)
    lines = ["0 INSTANCE 1"] + [f"0 SKEW {lane} 0" for lane in range(4)]
    lines += ["0 RESET_ASSERT", "10 RESET_RELEASE", "40 APBW 008 00000001 f 0 0"]
    (directory / "inputs.log").write_text("\n".join(lines) + "\n" + extra_inputs)
    (directory / "packets.log").write_text("")


def stream_from(expected, gap=40):
    """A stream that sends every admitted event some cycles after its admission."""
    lines = []
    for report in sorted((r for queue in expected.admitted.values() for r in queue), key=lambda r: r.cycle):
        words = packets.encode_event(report.packet, expected.instance_id)
        first = report.cycle + gap
        lines.append((first, first + 1, words))
    return lines


def write_packets(directory, lines):
    text = "".join(f"{first} {last} {len(words)} " + " ".join(f"{word:08x}" for word in words) + "\n" for first, last, words in lines)
    (directory / "packets.log").write_text(text)


@pytest.fixture
def run(tmp_path):
    write_run(tmp_path)
    expected = run_model(tmp_path, workers=1)
    lines = stream_from(expected)
    write_packets(tmp_path, lines)
    return tmp_path, expected, lines


def test_three_events_predicted(run):
    _, expected, lines = run
    assert [len(expected.admitted[channel]) for channel in (5, 9)] == [2, 1]
    # admission at M(R) + slot + 33
    for report in expected.reports:
        assert report.cycle == expected.first_edge + 4 * report.event.report + report.channel % 4 + 33
    assert len(lines) == 3


def test_matching_stream_passes(run):
    directory, expected, _ = run
    assert compare(expected, read_packet_log(directory / "packets.log")) == []


def test_missing_event_is_reported(run):
    directory, expected, lines = run
    write_packets(directory, [lines[0], lines[2]])
    expected = run_model(directory, workers=1)
    kinds = [m.kind for m in compare(expected, read_packet_log(directory / "packets.log"))]
    assert any(kind.startswith("event missing") for kind in kinds)


def test_missing_event_excused_at_end_of_run(run):
    directory, expected, lines = run
    write_packets(directory, lines[:-1])
    last = max(queue[-1].cycle for queue in expected.admitted.values() if queue)
    mismatches = compare(expected, read_packet_log(directory / "packets.log"), drained_at=last + 10)
    assert not [m for m in mismatches if m.kind.startswith("event missing")]


def test_wrong_energy_is_reported(run):
    directory, expected, lines = run
    first, last, (word0, word1) = lines[0]
    lines[0] = (first, last, (word0 ^ 1, word1))
    write_packets(directory, lines)
    assert any(m.kind.startswith("event 0") for m in compare(expected, read_packet_log(directory / "packets.log")))


def test_group_reads(run):
    directory, _, lines = run
    done = lines[-1][1] + 100
    good = f"{done} {done - 4} 5 2 0 2 0\n"
    (directory / "reads.log").write_text(good)
    expected = run_model(directory, workers=1)
    assert compare(expected, read_packet_log(directory / "packets.log")) == []
    (directory / "reads.log").write_text(f"{done} {done - 4} 5 2 0 1 1\n")
    expected = run_model(directory, workers=1)
    kinds = [m.kind for m in compare(expected, read_packet_log(directory / "packets.log"))]
    assert "group read of channel 5: SENT" in kinds


def _event_lines(expected, reports, gap=40):
    lines = []
    for report in reports:
        first = report.cycle + gap
        lines.append((first, first + 1, packets.encode_event(report.packet, expected.instance_id)))
    return lines


def test_flush_removes_resident_events(tmp_path):
    write_run(tmp_path)
    plain = run_model(tmp_path, workers=1)
    cycles = sorted(report.cycle for queue in plain.admitted.values() for report in queue)
    act = cycles[1] + 100
    status = f"{act + 20} APBR 014 0000000f 0\n{act + 1000} APBR 014 00000007 0\n"
    write_run(tmp_path, f"{act - 1} APBW 010 00000002 f 0 0\n" + status)
    expected = run_model(tmp_path, workers=1)
    left = [report for queue in expected.admitted.values() for report in queue]
    assert [report.cycle for report in left] == cycles[2:]
    assert sum(count for _, _, count in expected.flush_losses) == 2
    assert all(report.flushed for report in expected.reports if report.cycle in cycles[:2])

    # only the event admitted after the flush may leave
    write_packets(tmp_path, _event_lines(expected, left))
    assert compare(expected, read_packet_log(tmp_path / "packets.log")) == []
    flushed = [report for report in expected.reports if report.flushed]
    write_packets(tmp_path, _event_lines(expected, flushed[:1], gap=200) + _event_lines(expected, left))
    assert compare(expected, read_packet_log(tmp_path / "packets.log"))


def test_flush_keeps_the_presented_packet(tmp_path):
    write_run(tmp_path)
    plain = run_model(tmp_path, workers=1)
    reports = sorted((report for queue in plain.admitted.values() for report in queue), key=lambda report: report.cycle)
    act = reports[1].cycle + 100
    # the first event's packet was presented before the flush and completes after it
    first = act - 5
    held = (first, act + 30, packets.encode_event(reports[0].packet, plain.instance_id))
    write_packets(tmp_path, [held])
    status = f"{act + 20} APBR 014 0000000f 0\n{act + 1000} APBR 014 00000007 0\n"
    write_run(tmp_path, f"{act - 1} APBW 010 00000002 f 0 0\n" + status)
    write_packets(tmp_path, [held] + _event_lines(plain, reports[2:]))
    expected = run_model(tmp_path, workers=1)
    assert sum(count for _, _, count in expected.flush_losses) == 1
    assert compare(expected, read_packet_log(tmp_path / "packets.log")) == []



def test_flush_keeps_the_packet_held_by_a_stalled_sink(tmp_path):
    write_run(tmp_path)
    plain = run_model(tmp_path, workers=1)
    reports = sorted((report for queue in plain.admitted.values() for report in queue), key=lambda report: report.cycle)
    act = reports[1].cycle + 100
    # the sink stalls through the flush and takes the held packet long after it
    words = packets.encode_event(reports[0].packet, plain.instance_id)
    held = (act + 2000, act + 2001, words)
    status = f"{act + 20} APBR 014 0000000f 0\n{act + 1000} APBR 014 00000007 0\n"
    write_run(tmp_path, f"{act - 1} APBW 010 00000002 f 0 0\n{act} STREAM 1 {words[0]:08x}\n" + status)
    write_packets(tmp_path, [held] + _event_lines(plain, reports[2:]))
    expected = run_model(tmp_path, workers=1)
    assert sum(count for _, _, count in expected.flush_losses) == 1
    assert compare(expected, read_packet_log(tmp_path / "packets.log")) == []
    # with nothing in progress at the flush, the same packet is a flushed event
    write_run(tmp_path, f"{act - 1} APBW 010 00000002 f 0 0\n{act} STREAM 0 00000000\n" + status)
    write_packets(tmp_path, [held] + _event_lines(plain, reports[2:]))
    expected = run_model(tmp_path, workers=1)
    assert sum(count for _, _, count in expected.flush_losses) == 2
    assert any(m.kind.startswith("extra event") for m in compare(expected, read_packet_log(tmp_path / "packets.log")))

def test_flush_without_status_reads_is_undecided(tmp_path):
    write_run(tmp_path)
    plain = run_model(tmp_path, workers=1)
    act = min(report.cycle for queue in plain.admitted.values() for report in queue) + 100
    write_run(tmp_path, f"{act - 1} APBW 010 00000002 f 0 0\n")
    expected = run_model(tmp_path, workers=1)
    assert any(m.kind == "model undecided" for m in compare(expected, []))


def test_group_read_during_flush_takes_a_range(tmp_path):
    write_run(tmp_path)
    plain = run_model(tmp_path, workers=1)
    cycles = sorted(report.cycle for queue in plain.admitted.values() for report in queue)
    act = cycles[1] + 100
    status = f"{act + 200} APBR 014 0000000f 0\n{act + 1000} APBR 014 00000007 0\n"
    write_run(tmp_path, f"{act - 1} APBW 010 00000002 f 0 0\n" + status)
    done = act + 50
    channel = plain.reports[0].channel
    (tmp_path / "reads.log").write_text(f"{done} {done - 4} {channel} 1 0 0 1\n")
    expected = run_model(tmp_path, workers=1)
    assert not [m for m in compare(expected, []) if "group read" in m.kind]
    (tmp_path / "reads.log").write_text(f"{done} {done - 4} {channel} 1 2 0 0\n")
    expected = run_model(tmp_path, workers=1)
    assert [m for m in compare(expected, []) if "group read" in m.kind]


def test_second_reset_starts_again(tmp_path):
    # the third pulse comes after the free-list rebuild of the second reset
    pulses = PULSES[:2] + ((5, 8000.5, 1200.0),)
    write_run(tmp_path, pulses=pulses)
    plain = run_model(tmp_path, workers=1)
    reports = sorted((report for queue in plain.admitted.values() for report in queue), key=lambda report: report.cycle)
    assert len(reports) == 3
    # reset between the second and the third event, then acquire again
    assert_at = reports[1].cycle + 10
    release = assert_at + 30
    lines = f"{assert_at} RESET_ASSERT\n{release} RESET_RELEASE\n{release + 40} APBW 008 00000001 f 0 0\n"
    write_run(tmp_path, lines, pulses=pulses)
    expected = run_model(tmp_path, workers=1)
    assert len(expected.epochs) == 2
    first, second = expected.epochs
    assert second is expected and second.start == release and first.stop == assert_at
    assert sum(len(queue) for queue in first.admitted.values()) == 2
    # the second lock counts samples from 0 again, on the same file periods
    again = [report for queue in second.admitted.values() for report in queue]
    assert len(again) == 1
    shift = (second.first_edge - first.first_edge) // 4
    assert again[0].event.open == reports[2].event.open - shift
    assert not again[0].packet.no_cfd
    assert again[0].packet.time == reports[2].event.crossing - 1 - shift

    # the first event left, the second was lost with the reset
    write_packets(tmp_path, _event_lines(expected, [reports[0]]) + _event_lines(expected, again))
    assert compare(expected, read_packet_log(tmp_path / "packets.log")) == []
    # an event sent after the reset from before it is a mismatch
    write_packets(tmp_path, _event_lines(expected, [reports[0]]) + [(release + 100, release + 101, packets.encode_event(reports[1].packet, 1))])
    assert compare(expected, read_packet_log(tmp_path / "packets.log"))


def test_short_reset_without_lock(tmp_path):
    write_run(tmp_path, "2000 RESET_ASSERT\n2004 RESET_RELEASE\n2008 RESET_ASSERT\n2013 RESET_RELEASE\n")
    expected = run_model(tmp_path, workers=1)
    assert len(expected.epochs) == 3
    assert expected.epochs[1].first_edge > expected.epochs[1].stop
    assert compare(expected, []) == []


def test_test_pattern_makes_the_lane_invalid(tmp_path):
    # lane 1 (channels 4 to 7) in test-pattern mode from the start
    write_run(tmp_path, "60 APBW 008 00000021 f 0 0\n")
    expected = run_model(tmp_path, workers=1)
    assert [len(expected.admitted[channel]) for channel in (5, 9)] == [0, 1]
    assert not expected.channels[5].valid[100:].any()
    assert not expected.channels[5].live.any()
    # and switched off again: the lane is valid and restarts
    write_run(tmp_path, "60 APBW 008 00000021 f 0 0\n400 APBW 008 00000001 f 0 0\n")
    expected = run_model(tmp_path, workers=1)
    assert [len(expected.admitted[channel]) for channel in (5, 9)] == [2, 1]
    assert not expected.channels[5].valid[20:80].any() and expected.channels[5].valid[120:].all()


def test_realign_relocks_and_restarts(tmp_path):
    write_run(tmp_path)
    plain = run_model(tmp_path, workers=1)
    at = plain.timeline.edge_of(3000) + 1
    write_run(tmp_path, f"{at} APBW 010 00000001 f 0 0\n")
    expected = run_model(tmp_path, workers=1)
    for result in expected.channels:
        invalid = np.flatnonzero(~result.valid)
        assert len(invalid) and 3000 <= invalid[0] and invalid[-1] <= 3003
        assert not result.live[3001:3100].any()
        assert result.live[3900:3990].all()
    # the baseline is back before the pulses, so the events are the same
    assert [r.packet for r in expected.reports] == [r.packet for r in plain.reports]


def test_time_set_moves_event_times(tmp_path):
    load = "60 APBW 024 00000003 f 0 0\n64 APBW 028 00000100 f 0 0\n69 APBW 010 00000004 f 0 0\n"
    write_run(tmp_path, load)
    expected = run_model(tmp_path, workers=1)
    first = expected.timeline.first_starting_at(69 + 2)
    for report in expected.reports:
        # the crossing's time code less one
        assert not report.packet.no_cfd
        count = (3 << 24) + 0x100 + report.event.crossing - first - 1
        assert report.packet.time == count & ((1 << 28) - 1)
    assert expected.time_packets[0] == ("carry", 3, True)


def test_time_fifo_drops_when_full(tmp_path):
    pps = "".join(f"{200 + 50 * index} PPS\n" for index in range(40))
    write_run(tmp_path, pps)
    expected = run_model(tmp_path, workers=1)
    mismatches = compare(expected, read_packet_log(tmp_path / "packets.log"), drained_at=0)
    assert expected.time_drops == 40 - 32
    assert not [m for m in mismatches if "time packet" in m.kind]
    assert np.all(np.diff(expected.time_queue) >= 0)


def test_skew_change_keeps_the_old_lock_until_realign(tmp_path):
    # Lane 0 falls one cycle behind lanes 1 to 3. Its slots keep their old
    # phase, so channel 1 takes channel 0's words until REALIGN relocks.
    pulses = ((0, 4000.25, 2000.0), (0, 7000.25, 2000.0))
    write_run(tmp_path, pulses=pulses)
    plain = run_model(tmp_path, workers=1)
    change = plain.timeline.edge_of(3000) + 2
    write_run(tmp_path, f"{change} SKEW 0 1\n", pulses=pulses)
    shifted = run_model(tmp_path, workers=1)
    assert [report.channel for report in shifted.reports] == [1, 1]
    assert shifted.align_errors == [(0, change + 3, NEVER)]

    # A REALIGN now makes lane 0 the latest lane, which moves the grid one
    # cycle later. The relock completes at lane 0's first marker after the
    # act, in sample 5001. The counter keeps the old boundaries, so sample
    # 5002 lasts one cycle and 5003 starts on the new grid.
    at = plain.timeline.edge_of(5000) + 2
    write_run(tmp_path, f"{change} SKEW 0 1\n{at} APBW 010 00000001 f 0 0\n", pulses=pulses)
    moved = run_model(tmp_path, workers=1)
    assert moved.timeline.segments[1:] == [(5003, plain.timeline.edge_of(5002) + 1)]
    assert moved.timeline.sample_at(plain.timeline.edge_of(5002)) == 5002
    assert [report.channel for report in moved.reports] == [1, 0]
    assert moved.reports[1].event.open == plain.reports[1].event.open + 1
    assert moved.reports[1].cycle == plain.reports[1].cycle + 1


def test_realign_onto_a_skew_that_keeps_the_grid(tmp_path):
    pulses = ((0, 4000.25, 2000.0), (0, 7000.25, 2000.0))
    config = adc.StimConfig(samples=9000, pulses=pulses, quiet_samples=4000)
    adc.write_stimulus(adc.generate_stimulus(config, 3), tmp_path)
    # lane 1 leads the grid by a cycle, then lane 0 moves to the same skew
    head = ["0 INSTANCE 1", "0 SKEW 0 0", "0 SKEW 1 1", "0 SKEW 2 0", "0 SKEW 3 0", "0 RESET_ASSERT", "10 RESET_RELEASE",
            "40 APBW 008 00000001 f 0 0"]
    (tmp_path / "packets.log").write_text("")
    (tmp_path / "inputs.log").write_text("\n".join(head) + "\n")
    plain = run_model(tmp_path, workers=1)
    change = plain.timeline.edge_of(3000) + 1
    at = plain.timeline.edge_of(5000) + 2
    (tmp_path / "inputs.log").write_text("\n".join(head) + f"\n{change} SKEW 0 1\n{at} APBW 010 00000001 f 0 0\n")
    expected = run_model(tmp_path, workers=1)
    assert expected.first_edge == plain.first_edge
    # channel 0's pulse shows on channel 1 while lane 0 is off its phase, and on channel 0 after the relock
    assert [report.channel for report in expected.reports] == [1, 0]
    assert expected.reports[1].event.open == plain.reports[1].event.open
    assert [(lane, high) for lane, _, high in expected.align_errors] == [(0, at + 1)]
    # every channel restarts after the relock, lane 0 on its new phase
    for result in expected.channels:
        invalid = np.flatnonzero(~result.valid)
        assert len(invalid) and 5000 <= invalid[0] and invalid[-1] <= 5003


def test_marker_in_the_realign_cycle_locks_at_once(tmp_path):
    # All lanes move from no skew to one cycle, and REALIGN acts in the cycle
    # of their markers, which counts toward the lock, so the lock completes
    # in that cycle. Sample 5001 is the one-cycle last old period.
    write_run(tmp_path)
    plain = run_model(tmp_path, workers=1)
    change = plain.timeline.edge_of(3000) + 2
    act = plain.timeline.edge_of(5000) + 1
    skews = "".join(f"{change + lane} SKEW {lane} 1\n" for lane in range(4))
    strobes = "".join(f"{edge} UTC {edge:08x}\n" for edge in range(act - 1, act + 6))
    write_run(tmp_path, skews + f"{act - 1} APBW 010 00000001 f 0 0\n" + strobes)
    moved = run_model(tmp_path, workers=1)
    assert moved.notes == []
    assert moved.timeline.segments[1:] == [(5002, act + 4)]
    times = [(fields[2], fields[3]) for fields in moved.time_packets]
    assert times == [(5000, 0), (5000, 4), (5000, 8), (5000, 12), (5001, 0), (5002, 0), (5002, 4)]


def test_pileup_reads_are_checked(run):
    directory, expected, lines = run
    last = max(report.cycle for report in expected.reports) + 20
    reads = f"{last} APBR 560 00000000 0\n"
    write_run(directory, reads)
    write_packets(directory, lines)
    expected = run_model(directory, workers=1)
    assert compare(expected, read_packet_log(directory / "packets.log")) == []
    write_run(directory, reads.replace("560 00000000", "560 00000001"))
    write_packets(directory, lines)
    expected = run_model(directory, workers=1)
    kinds = [m.kind for m in compare(expected, read_packet_log(directory / "packets.log"))]
    assert kinds == ["read of PILEUP(5)"]


def test_skew_change_before_the_first_lock(tmp_path):
    pulses = ((0, 4000.25, 2000.0), (4, 4500.25, 2000.0))
    config = adc.StimConfig(samples=9000, pulses=pulses, quiet_samples=4000)
    adc.write_stimulus(adc.generate_stimulus(config, 3), tmp_path)
    head = ["0 INSTANCE 1", "0 SKEW 0 0", "0 SKEW 1 1", "0 SKEW 2 0", "0 SKEW 3 0", "0 RESET_ASSERT", "10 RESET_RELEASE",
            "40 APBW 008 00000001 f 0 0"]
    (tmp_path / "packets.log").write_text("")
    (tmp_path / "inputs.log").write_text("\n".join(head) + "\n")
    plain = run_model(tmp_path, workers=1)
    # Lane 1 moves to no skew before its first marker, so every lane locks
    # on phase 0 and the grid is one cycle earlier.
    (tmp_path / "inputs.log").write_text("\n".join(head) + "\n11 SKEW 1 0\n")
    early = run_model(tmp_path, workers=1)
    assert early.first_edge == plain.first_edge - 1
    assert [r.packet for r in early.reports] == [r.packet for r in plain.reports]
    assert not early.align_errors
    # Lane 0 moves to one cycle after its first marker: it stays locked on
    # phase 0 and shows ALIGN_ERROR from its first marker at phase 1.
    (tmp_path / "inputs.log").write_text("\n".join(head) + "\n14 SKEW 0 1\n")
    late = run_model(tmp_path, workers=1)
    assert late.first_edge == plain.first_edge
    assert [(lane, low) for lane, low, _ in late.align_errors] == [(0, 17)]
    assert [r.channel for r in late.reports] == [1, 4]


def _eng_changes(*changes):
    """System setting changes as the model keeps them: (cycle, settings)."""
    initial = config.SystemConfig()
    return [(-1, initial)] + [(cycle, replace(initial, eng_period_ms=period)) for cycle, period in changes]


def test_eng_period_change_acts_at_the_next_boundary():
    ms = 112_500
    timeline = model.Timeline(28)
    edge = timeline.edge_of
    # 2 ms, then 1 ms from 2.5 ms, 3 ms from 4.5 ms and 1 ms from 5.5 ms
    changes = _eng_changes((61, 2), (edge(5 * ms // 2), 1), (edge(9 * ms // 2), 3), (edge(11 * ms // 2), 1))
    notes = []
    assert model._eng_ticks(changes, timeline, edge(7 * ms) + 10, notes) == [edge(k * ms) for k in (2, 3, 4, 6, 7)]
    assert not notes
    # unchanged, the first request comes after a full period
    assert model._eng_ticks(_eng_changes((61, 3)), timeline, edge(7 * ms), notes) == [edge(3 * ms), edge(6 * ms)]


def test_eng_period_change_on_a_boundary_is_undecided():
    ms = 112_500
    timeline = model.Timeline(28)
    notes = []
    model._eng_ticks(_eng_changes((61, 2), (timeline.edge_of(ms) - 1, 1)), timeline, timeline.edge_of(3 * ms), notes)
    assert any("ENG_PERIOD" in note for note in notes)


VETO_PULSES = (
    (5, 4000.0, 6000.0), (15, 4020.0, 300.0),
    (15, 5700.0, 300.0), (15, 5980.0, 300.0), (5, 6000.0, 2000.0),
    (9, 7000.0, 2000.0), (15, 7010.0, 300.0),
)


def _mask_commit(cycle, mask):
    return f"{cycle} APBW 0a0 {mask:08x} f 0 0\n{cycle + 4} APBW 00c 00000001 f 0 0\n"


def test_veto_takes_its_settings_at_fixed_cycles(tmp_path):
    window = "44 APBW 09c 00000032 f 0 0\n48 APBW 00c 00000001 f 0 0\n"
    write_run(tmp_path, window, pulses=VETO_PULSES)
    plain = run_model(tmp_path, workers=1)
    edge = plain.timeline.edge_of
    qualified = {channel: [int(q) for q in plain.channels[channel].qualified] for channel in (5, 9, 15)}
    reports = {(r.channel, int(round(r.event.open, -1))): r.event for r in plain.reports}
    cpd = 1 << 15
    q5a, q15a = (min(q for q in qualified[channel] if q > 4000) for channel in (5, 15))
    q15b, q5b = (min(q for q in qualified[channel] if q > 5970) for channel in (15, 5))
    q9 = reports[9, 7000].qualified
    exempt_cycle = edge(reports[9, 7000].report, 9 % 4) + model.VETO_ACTION_CYCLE
    assert reports[15, 4020].report + 12 < reports[5, 4000].report and q5b + 8 < reports[5, 6000].report

    def vetoed_with(steps):
        # each step's mask acts in its own cycle
        write_run(tmp_path, window + "".join(_mask_commit(cycle - 5, mask) for cycle, mask in steps), pulses=VETO_PULSES)
        expected = run_model(tmp_path, workers=1)
        assert not expected.notes
        return {(r.channel, int(round(r.event.open, -1))): r.vetoed for r in expected.reports}

    # Pairs in both orders, with the mask added between the opens and dropped
    # between the CPD report and the detector report. In the second pair the
    # mask returns one cycle after M(q) + 22, and channel 9 joins one cycle
    # after its exemption cycle, so CPD 15 still vetoes it.
    pairs = [
        (edge((q5a + q15a) // 2), cpd),
        (edge(reports[15, 4020].report + 12), 0),
        (edge(reports[15, 5700].report + 12), cpd),
        (edge((q15b + q5b) // 2), 0),
    ]
    late = vetoed_with(pairs + [(edge(q5b) + model.VETO_MASK_CYCLE + 1, cpd), (exempt_cycle + 1, cpd | 1 << 9)])
    assert late == {(5, 4000): True, (15, 4020): False, (15, 5700): False, (5, 6000): False, (9, 7000): True, (15, 7010): False}

    # The mask returning in M(q) + 22 counts. Channel 9 is alone in the mask at
    # its own open and leaves it in its exemption cycle, so its own open vetoes
    # it. Channel 15 is out of the mask by then and channel 9 vetoes it.
    own = vetoed_with(pairs + [(edge(q5b) + model.VETO_MASK_CYCLE, cpd), (edge(q9 - 5), 1 << 9), (exempt_cycle, 0)])
    assert edge(q9 - 5) > edge(reports[5, 6000].report) + model.VETO_ACTION_CYCLE
    assert own == {(5, 4000): True, (15, 4020): False, (15, 5700): False, (5, 6000): True, (9, 7000): True, (15, 7010): True}


def test_buffer_errors_take_their_events(tmp_path):
    # the three events leave 40 cycles after admission, so each is resident for a while
    write_run(tmp_path)
    plain = run_model(tmp_path, workers=1)
    first, second = plain.admitted[5]
    # a double error in the data word written 5 cycles after the first event's admission loses it alone
    read = first.cycle + 20
    data = f"{first.cycle + 10} ECC data 2 17 {first.cycle + 5}\n{read} ECC_READ data 17\n"
    write_run(tmp_path, data)
    write_packets(tmp_path, [line for line in stream_from(plain) if line[0] != first.cycle + 40])
    lost = run_model(tmp_path, workers=1)
    assert [r.event.open for r in lost.admitted[5]] == [second.event.open]
    assert (read, 5, 1) in lost.flush_losses and lost.ecc_counts == [(read, 2)]
    assert compare(lost, read_packet_log(tmp_path / "packets.log")) == []
    # the stream that still sends it shows an extra event
    write_packets(tmp_path, stream_from(plain))
    assert compare(lost, read_packet_log(tmp_path / "packets.log"))

    # a flip that is never read is no prediction
    write_run(tmp_path, f"{first.cycle + 10} ECC data 2 17 {first.cycle + 5}\n")
    assert any("never read" in note for note in run_model(tmp_path, workers=1).notes)

    # A double error in a link word empties the buffer at its read, with the
    # stream quiet and the buffer back by the STATUS read after it.
    read = second.cycle + 10
    status = f"{read + 200} APBR 014 00000005 0\n"
    link = f"{read} ECC link 2 40\n{read} ECC_READ link 40\n{read} STREAM 0 00000000\n{read + 16} STREAM 0 00000000\n"
    write_run(tmp_path, link + status)
    write_packets(tmp_path, [line for line in stream_from(plain) if line[1] < read])
    flushed = run_model(tmp_path, workers=1)
    assert [r.event.open for r in flushed.admitted[5]] == [first.event.open]
    assert (read, 5, 1) in flushed.flush_losses and not flushed.notes
    assert compare(flushed, read_packet_log(tmp_path / "packets.log")) == []
    # an event packet that moves while the flush acts leaves the prediction open
    moved = link.replace(f"{read + 16} STREAM 0 00000000", f"{read + 16} STREAM 1 8a000000")
    write_run(tmp_path, moved + status)
    assert any("stream changed" in note for note in run_model(tmp_path, workers=1).notes)
def test_pairing_keeps_one_report_and_counts_merged(tmp_path):
    # pair 0 of channels 5 (high) and 9 (low) with the PAIR_WINDOW of 4: the
    # pulses at 4000 and 5000 are apart, the low-gain copy of the first
    # qualifies with it, and a PAIR write with HI_GAIN = LO_GAIN is refused
    pulses = PULSES + ((9, 4000.5, 250.0),)
    setup = "44 APBW 0e0 00000955 f 0 1\n48 APBW 0e0 00000195 f 0 0\n52 APBW 00c 00000001 f 0 0\n"
    write_run(tmp_path, setup, pulses=pulses)
    expected = run_model(tmp_path, workers=1)
    assert expected.apb_errors == []
    absorbed = [report for report in expected.reports if report.absorbed]
    assert [(report.channel, report.event.open) for report in absorbed] == [(9, absorbed[0].event.open)]
    kept = [report for report in expected.reports if report.packet.paired]
    assert [report.channel for report in kept] == [5] and not kept[0].packet.gain_low
    assert [len(expected.admitted[channel]) for channel in (5, 9)] == [2, 1]
    assert [channel for _, channel in expected.merged] == [9]
    lines = stream_from(expected)
    write_packets(tmp_path, lines)
    assert compare(expected, read_packet_log(tmp_path / "packets.log")) == []

    # MERGED read after a FLUX read of its channel takes that latch
    stage = expected.merged[0][0]
    reads = f"{stage + 3} APBR 640 00000000 0\n{stage + 10} APBR 664 00000000 0\n{stage + 20} APBR 640 00000000 0\n{stage + 30} APBR 664 00000001 0\n"
    write_run(tmp_path, setup + reads, pulses=pulses)
    expected = run_model(tmp_path, workers=1)
    assert compare(expected, read_packet_log(tmp_path / "packets.log")) == []
    wrong = reads.replace("664 00000001", "664 00000000")
    write_run(tmp_path, setup + wrong, pulses=pulses)
    expected = run_model(tmp_path, workers=1)
    kinds = [m.kind for m in compare(expected, read_packet_log(tmp_path / "packets.log"))]
    assert kinds == ["read of MERGED(9)"]

    # the absorbed report on the stream, and a PSLVERR the model does not expect
    absorbed_line = _event_lines(expected, absorbed, gap=60)
    write_run(tmp_path, setup.replace("0e0 00000955 f 0 1", "0e0 00000955 f 0 0"), pulses=pulses)
    write_packets(tmp_path, lines + absorbed_line)
    expected = run_model(tmp_path, workers=1)
    kinds = [m.kind for m in compare(expected, read_packet_log(tmp_path / "packets.log"))]
    assert "PSLVERR of the write to 0e0" in kinds
    assert any(kind == "extra event on channel 9" or kind.startswith("event 0 of channel 9") for kind in kinds), kinds


@pytest.mark.parametrize("cpd", [15, 12])
def test_veto_reads_enable_of_the_active_set(tmp_path, cpd):
    # The CPD has an event from 4020, whose report point lies VETO_WINDOW
    # (1023) after it, and a Schmitt open from 5000 while it awaits that
    # report. It is idle again when channel 5 qualifies at q5, so a COMMIT
    # that clears its ENABLE is taken there at an idle sample n, active from
    # M(n) + s + 19. The veto reads ENABLE at M(q5) + 22. Slot 3 bounds the
    # delay of 19 from above and slot 0 from below.
    slot = cpd % 4
    pulses = ((cpd, 4020.0, 300.0), (cpd, 5000.0, 300.0), (5, 5200.0, 300.0))
    setup = f"44 APBW 09c 000003ff f 0 0\n45 APBW 0a0 {1 << cpd:08x} f 0 0\n48 APBW 00c 00000001 f 0 0\n"
    write_run(tmp_path, setup, pulses=pulses)
    plain = run_model(tmp_path, workers=1)
    edge = plain.timeline.edge_of
    (q5,) = [int(q) for q in plain.channels[5].qualified if q > 4000]
    assert [r.vetoed for r in plain.reports if r.channel == 5] == [True]
    assert [opened for opened, _ in plain.channels[cpd].opens.tolist()][1:] == [4021, 5001]
    mode = config.REG_CHANNEL_BASE + config.CHANNEL_STRIDE * cpd + 4

    def vetoed_with_take_at(sample):
        # the status of `sample` is the first at or after the COMMIT's completion plus 1
        commit = edge(sample) + slot + model.COMMIT_STATUS_DELAY - model.COMMIT_FIRST_STATUS
        write_run(tmp_path, setup + f"{commit - 4} APBW {mode:03x} 00000000 f 0 0\n{commit} APBW 00c 00000001 f 0 0\n", pulses=pulses)
        expected = run_model(tmp_path, workers=1)
        assert not expected.notes
        assert [at for at, _, _, _ in expected.channels[cpd].applied[2:]] == [sample]
        return [r.vetoed for r in expected.reports if r.channel == 5]

    # a take at q5 is active by the read on both slots, one at q5 + 1 is not
    assert vetoed_with_take_at(q5) == [False]
    assert vetoed_with_take_at(q5 + 1) == [True]
