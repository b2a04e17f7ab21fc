"""Block-level checks on a small run folder: each check passes on a stream that follows the rules and fails on one that does not."""

import numpy as np
import pytest

from hdq_model import adc, compare, packets, read_packet_log, run_model
from hdq_model.channel import UnsupportedCase

PULSES = ((5, 4000.25, 2000.0), (5, 6000.5, 1200.0), (9, 5000.0, 3000.0))


def write_run(directory, extra_inputs=""):
    config = adc.StimConfig(samples=9000, pulses=PULSES, quiet_samples=4000)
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


def test_flush_is_unsupported(tmp_path):
    write_run(tmp_path, "5000 APBW 010 00000002 f 0 0\n")
    with pytest.raises(UnsupportedCase):
        run_model(tmp_path, workers=1)


def test_time_set_moves_event_times(tmp_path):
    load = "60 APBW 024 00000003 f 0 0\n64 APBW 028 00000100 f 0 0\n69 APBW 010 00000004 f 0 0\n"
    write_run(tmp_path, load)
    expected = run_model(tmp_path, workers=1)
    first = expected.timeline.first_starting_at(69 + 2)
    for report in expected.reports:
        count = (3 << 24) + 0x100 + report.event.open - first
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
