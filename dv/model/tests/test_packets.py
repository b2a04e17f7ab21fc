"""Packet encoding and decoding, checked against the field table by hand-built words."""

import pytest

from hdq_model import packets


def test_event_words_by_hand():
    event = packets.Event(channel=9, event_class=packets.CLASS_NORMAL, time=0xABCDEF1, energy=0x1234, piled_up=True, veto=True)
    word0, word1 = packets.encode_event(event, instance_id=2)
    assert word0 == (1 << 31) | (2 << 29) | (9 << 25) | (0 << 23) | (1 << 22) | (1 << 19) | (1 << 18) | 0x1234
    assert word1 == (0xABCDEF1 << 4)
    decoded = packets.decode_packet([word0, word1]).fields["event"]
    assert decoded.key() == event.key()


@pytest.mark.parametrize("energy", [0, 1, 7, 8, 9, 15, 16, 100, 1000, 4095, 40000, 65535])
def test_compressed_energy(energy):
    code = packets.compress_energy(energy)
    assert code < 128
    value = packets.expand_energy(code)
    assert value <= energy
    assert energy - value < max(1, energy >> 3) or energy < 8
    if energy >= 8:
        msb = energy.bit_length() - 1
        assert code >> 3 == msb - 2
        assert code & 7 == (energy >> (msb - 3)) & 7


def test_ultrawide_payload():
    event = packets.Event(channel=3, event_class=packets.CLASS_ULTRAWIDE, time=5, energy=5000, duration=20000, forced=True)
    word0, _ = packets.encode_event(event, 0)
    assert word0 & 0x3FF == 1023 if 20000 >> 4 > 1023 else 20000 >> 4
    assert (word0 >> 10) & 0x7F == packets.compress_energy(5000)
    assert word0 >> 17 & 1
    decoded = packets.decode_packet(packets.encode_event(event, 0)).fields["event"]
    assert decoded.payload() == event.payload()


def test_time_packets_round_trip():
    carry = packets.decode_packet(packets.encode_carry(0x123456, True, 3))
    assert carry.kind == "carry" and carry.fields == {"stime": 0x123456, "load": True} and carry.instance_id == 3
    pps = packets.decode_packet(packets.encode_pps(7, 0xFFFFFF, 12, 450_000_000, 1))
    assert pps.fields == {"stime": 7, "ptime": 0xFFFFFF, "fraction": 12, "period": 450_000_000}
    assert pps.words[0] >> 26 & 7 == packets.TYPE_PPS and not pps.words[0] >> 31
    utc = packets.decode_packet(packets.encode_utc(1, 2, 4, 0xDEADBEEF, 0))
    assert utc.fields["utc_word"] == 0xDEADBEEF


def test_engineering_round_trip():
    counters = [{name: channel * 100 + index for index, name in enumerate(packets.COUNTER_NAMES)} for channel in range(16)]
    baselines = [channel * 3 - 20 for channel in range(16)]
    words = packets.encode_engineering(5, 9, 1234, counters, baselines, 4000, 0x3, 0xF, 0x01020304, 2)
    assert len(words) == packets.ENG_WORDS
    fields = packets.decode_packet(words).fields
    assert fields["counters"] == counters and fields["baselines"] == baselines
    assert fields["free_entries"] == 4000 and fields["align_error"] == 3 and fields["lane_locked"] == 15


@pytest.mark.parametrize(
    "words",
    [[], [1 << 31], [(1 << 31) | (3 << 23), 0], [7 << 26], [0, 0], [1 << 26, 0, 0, 0], [1 << 26, 1 << 28, 0]],
)
def test_malformed_packets_raise(words):
    with pytest.raises(packets.DecodeError):
        packets.decode_packet(words)
