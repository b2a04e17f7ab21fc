"""Spectra prediction on hand-made reports and boundaries, with a short millisecond to keep the arrays small."""

from dataclasses import dataclass, replace
from types import SimpleNamespace

import numpy as np
import pytest

from hdq_model import adc, compare, config, logs, model, packets, read_packet_log, run_model, spectra

MS = 1000
FIRST_EDGE = 28
TIMELINE = model.Timeline(FIRST_EDGE)
CHANNEL = 5
LANE, SLOT = divmod(CHANNEL, 4)
MASK = 1 << CHANNEL


def swap(boundary: int) -> int:
    return TIMELINE.edge_of(boundary * MS) + spectra.SWAP_DELAY


@dataclass
class FakeEvent:
    event_class: int
    energy: int


def report(cycle, energy=1000, event_class=packets.CLASS_NORMAL, channel=CHANNEL, **flags):
    return model.Report(channel, FakeEvent(event_class, energy), cycle, **flags)


def system_changes(*steps, **initial):
    """(cycle, settings) as the model keeps them, each step changing some fields from the one before."""
    settings = replace(config.SystemConfig(), spec_mask=MASK, spec_period_ms=1, **initial)
    changes = [(-1, settings)]
    for cycle, fields in steps:
        settings = replace(settings, **fields)
        changes.append((cycle, settings))
    return changes


def channel_results(applied=None, samples=12 * MS):
    results = []
    for channel in range(16):
        takes = [(0, config.ChannelConfig(), True, False)] + (applied if channel == CHANNEL and applied else [])
        live = np.zeros(samples, dtype=bool)
        live[::3] = channel == CHANNEL
        results.append(SimpleNamespace(channel=channel, applied=takes, live=live))
    return results


def departures(*cycles):
    return [packets.Packet("spectrum", (), 0, {}, cycle - packets.SPEC_WORDS + 1, cycle) for cycle in cycles]


def predict(changes, reports=(), sent=(), flips=(), reads=(), applied=None, run_end=None):
    results = channel_results(applied)
    sums = [np.concatenate([[0], np.cumsum(result.live, dtype=np.int64)]) for result in results]
    notes = []
    result = spectra.predict(
        list(reports),
        results,
        sums,
        TIMELINE,
        model.TimeScale(),
        changes,
        departures(*sent),
        list(flips),
        list(reads),
        run_end or swap(10),
        1,
        notes,
        samples_per_ms=MS,
    )
    return result, notes


def enabled_at(cycle, **fields):
    return system_changes((cycle, dict(spec_enable=True, **fields)))


# bins


@pytest.mark.parametrize(
    "event_class, energy, offset, shift, want",
    [
        (packets.CLASS_NORMAL, 99, 100, 0, 0),
        (packets.CLASS_NORMAL, 100, 100, 0, 1),
        (packets.CLASS_NORMAL, 100 + 506, 100, 0, 507),
        (packets.CLASS_NORMAL, 100 + 507, 100, 0, 508),
        (packets.CLASS_NORMAL, 100 + 508, 100, 0, 509),
        (packets.CLASS_NORMAL, 65535, 0, 0, 509),
        (packets.CLASS_NORMAL, 1000, 0, 7, 8),
        (packets.CLASS_NORMAL, 508 * 128 - 1, 0, 7, 508),
        (packets.CLASS_NORMAL, 508 * 128, 0, 7, 509),
        (packets.CLASS_NORMAL, 32767, 0, 15, 1),
        (packets.CLASS_NORMAL, 32768, 0, 15, 2),
        (packets.CLASS_NORMAL, 65535, 0, 15, 2),
        (packets.CLASS_NORMAL, 65534, 65535, 0, 0),
        (packets.CLASS_NORMAL, 0, 65535, 15, 0),
        (packets.CLASS_ULTRAWIDE, 3, 65535, 0, 510),
        (packets.CLASS_ULTRAWIDE, 65535, 0, 15, 510),
        (packets.CLASS_SATURATED, 0, 0, 0, 511),
        (packets.CLASS_SATURATED, 65535, 65535, 15, 511),
    ],
)
def test_bin_map_edges(event_class, energy, offset, shift, want):
    assert spectra.bin_of(event_class, energy, offset, shift) == want


def test_packet_words_by_hand():
    bins = [0] * 512
    bins[1], bins[511] = 7, (1 << 32) + 3
    words = packets.encode_spectrum(9, 0x1234_5678_9ABC, 1 << 33, 77, bins, 0x1_0005, True, False, True, instance_id=2)
    assert len(words) == 517
    assert words[0] == (2 << 29) | (4 << 26) | (9 << 16) | 0x1234
    assert words[1:4] == (0x5678_9ABC, 0xFFFF_FFFF, 77)
    # counts and the length saturate
    assert words[5] == 7 and words[515] == 0xFFFF_FFFF
    assert words[516] == (5 << 16) | 0b101
    fields = packets.decode_packet(words).fields
    assert (fields["channel"], fields["start"], fields["sequence"]) == (9, 0x1234_5678_9ABC, 5)
    assert (fields["extended"], fields["uncorrectable"], fields["settings"]) == (True, False, True)
    assert fields["bins"][1] == 7
    with pytest.raises(packets.DecodeError):
        packets.decode_packet(words[:-1])


def test_register_fields_decode():
    registers = config.RegisterFile()
    assert registers.settings().system.spec_bins[3] == (0, 7)
    registers.write(config.REG_CHANNEL_BASE + 3 * config.CHANNEL_STRIDE + config.CH_SPEC_OFFSET, 0x000F_0123)
    registers.write(config.REG_SPEC_CTRL, 1)
    registers.write(config.REG_SPEC_MASK, 0x8001)
    registers.write(config.REG_SPEC_PERIOD, 250)
    system = registers.settings().system
    assert system.spec_bins[3] == (0x123, 15)
    assert (system.spec_enable, system.spec_mask, system.spec_period_ms) == (True, 0x8001, 250)


# enable and boundaries


@pytest.mark.parametrize("early, boundary", [(2052, 1), (2051, 2)])
def test_first_integration_waits_for_the_clear(early, boundary):
    result, notes = predict(enabled_at(swap(1) - early))
    assert notes == []
    assert result.integrations[0].open_sample == boundary * MS
    assert result.integrations[0].open_cycle == swap(boundary)
    assert [clear.bank for clear in result.clears[:2]] == [0, 1]


def test_enable_withdrawn_before_its_boundary_opens_nothing():
    changes = system_changes((100, dict(spec_enable=True)), (200, dict(spec_enable=False)))
    result, _ = predict(changes)
    assert result.integrations == []
    # enabled again, it clears again and opens at the first boundary 2,052 cycles on
    changes = system_changes((100, dict(spec_enable=True)), (200, dict(spec_enable=False)), (swap(3) - 10, dict(spec_enable=True)))
    result, _ = predict(changes)
    assert result.integrations[0].open_cycle == swap(4)


def test_enable_off_at_the_first_boundary_needs_a_new_enable():
    changes = system_changes((100, dict(spec_enable=True)), (swap(1) - 1, dict(spec_enable=False)), (swap(1) + 1, dict(spec_enable=True)))
    result, _ = predict(changes)
    assert result.integrations[0].open_cycle == swap(2)


def test_reports_fall_by_admission_cycle_around_the_swap():
    reports = [report(swap(2) - 1, energy=128), report(swap(2), energy=256), report(swap(2) + 1, event_class=packets.CLASS_SATURATED)]
    result, notes = predict(enabled_at(100), reports, sent=(swap(2) + 1000, swap(3) + 600), run_end=swap(3))
    assert notes == []
    first, second = result.packets[:2]
    assert first.words[4 + 2] == 1 and sum(first.words[4:516]) == 1
    assert second.words[4 + 3] == 1 and second.words[4 + 511] == 1 and sum(second.words[4:516]) == 2
    assert [packet.integration.sequence for packet in result.packets] == [0, 1]
    assert first.words[516] >> 16 == 0 and second.words[516] >> 16 == 1
    # start time, length and live samples of the integration from sample MS to 2 * MS
    assert first.words[1] == MS and first.words[2] == MS
    live = np.zeros(12 * MS, dtype=bool)
    live[::3] = True
    assert first.words[3] == int(live[MS : 2 * MS].sum())


def test_reports_outside_flux_and_mask_are_not_counted():
    reports = [report(swap(1) + 10, absorbed=True), report(swap(1) + 20, discarded=True), report(swap(1) + 30, channel=6), report(swap(1) + 40)]
    result, _ = predict(enabled_at(100), reports, sent=(swap(2) + 600,), run_end=swap(2))
    assert sum(result.packets[0].words[4:516]) == 1
    assert [packet.channel for packet in result.packets] == [CHANNEL]


def test_deferred_swap_extends_the_integration():
    # the first readout ends one cycle too late for the next boundary to swap
    late = swap(3) - spectra.BANK_FREE_DELAY + 1
    result, _ = predict(enabled_at(100), sent=(late, swap(4) + 600), run_end=swap(4))
    first, second = result.integrations[:2]
    assert result.overruns == [swap(3)]
    assert (first.open_sample, first.close_sample, first.extended) == (MS, 2 * MS, False)
    assert (second.open_sample, second.close_sample, second.extended) == (2 * MS, 4 * MS, True)
    assert result.packets[1].words[2] == 2 * MS
    assert result.packets[1].words[516] & 0b100
    assert not result.packets[0].words[516] & 0b100


def test_readout_free_exactly_at_the_swap_does_not_defer():
    result, _ = predict(enabled_at(100), sent=(swap(3) - spectra.BANK_FREE_DELAY,), run_end=swap(3))
    assert result.overruns == []
    assert [integration.close_cycle for integration in result.integrations[:2]] == [swap(2), swap(3)]


def test_unsent_readout_defers_every_later_boundary():
    result, _ = predict(enabled_at(100), run_end=swap(6))
    assert result.overruns == [swap(3), swap(4), swap(5), swap(6)]
    assert len(result.packets) == 1


def test_disable_ends_at_the_next_boundary_and_still_sends():
    changes = system_changes((100, dict(spec_enable=True)), (swap(1) + 10, dict(spec_enable=False)))
    result, _ = predict(changes, sent=(swap(2) + 600,))
    assert [(item.open_cycle, item.close_cycle) for item in result.integrations] == [(swap(1), swap(2))]
    assert len(result.packets) == 1


def test_reenable_during_the_last_readout_keeps_it():
    changes = system_changes((100, dict(spec_enable=True)), (swap(1) + 10, dict(spec_enable=False)), (swap(2) + 100, dict(spec_enable=True)))
    last = swap(3) + 500
    result, _ = predict(changes, sent=(last, swap(4) + 600), run_end=swap(4))
    first, second = result.integrations[:2]
    assert (first.bank, second.bank) == (0, 1)
    assert second.open_cycle == swap(3)
    # only the bank that is not being read out is cleared by the second enable
    assert [(clear.bank, clear.start) for clear in result.clears if clear.start == swap(2) + 100] == [(1, swap(2) + 100)]
    assert second.close_cycle == swap(4) and result.overruns == []


def test_mask_of_zero_sends_nothing_and_frees_the_bank():
    result, _ = predict(enabled_at(100, spec_mask=0))
    assert result.packets == [] and result.overruns == []
    assert result.integrations[0].free_cycle == swap(2) + spectra.BANK_FREE_DELAY


@pytest.mark.parametrize("late", [0, 1])
def test_context_is_latched_at_the_opening_swap(late):
    changes = system_changes(
        (100, dict(spec_enable=True, spec_period_ms=2)),
        (swap(3) + late, dict(spec_mask=MASK | 1 << 6, spec_period_ms=1, spec_bins=((0, 0),) * 16)),
    )
    reports = [report(swap(2), energy=1000, channel=CHANNEL), report(swap(3) + 50, energy=1000, channel=CHANNEL)]
    result, _ = predict(changes, reports, sent=(swap(3) + 600, swap(4) + 600, swap(4) + 1200, swap(6) + 600))
    first, second = result.integrations[:2]
    assert (first.open_cycle, first.close_cycle, first.mask) == (swap(1), swap(3), MASK)
    assert result.packets[0].words[4 + 8] == 1
    if late:
        # the new settings wait for the next opening
        assert (second.close_cycle, second.mask) == (swap(5), MASK)
        assert result.packets[1].words[4 + 8] == 1
    else:
        assert (second.close_cycle, second.mask) == (swap(4), MASK | 1 << 6)
        assert result.packets[1].words[4 + 509] == 1
        assert [packet.channel for packet in result.packets[1:3]] == [CHANNEL, 6]


def test_settings_flag_follows_the_take_sample():
    changed = replace(config.ChannelConfig(), energy_shift=5)
    applied = [(2 * MS - 1, changed, False, False), (2 * MS, changed, False, False), (3 * MS, replace(changed, thr_hi=90), False, False)]
    result, _ = predict(enabled_at(100), sent=(swap(2) + 600, swap(3) + 600, swap(4) + 600), applied=applied)
    flags = [packet.words[516] & 1 for packet in result.packets[:3]]
    # the take at 2 * MS leaves the set unchanged, and the one at 3 * MS counts after the boundary
    assert flags == [1, 0, 1]


# bank errors

ONE_BIT, TWO_BITS, OTHER_BIT = 0x8, 0x3, 0x10


def _address(bin_number):
    return 512 * SLOT + bin_number


def _increment_read(admitted):
    return spectra.accumulation_read(admitted, SLOT, spectra.FRAME_ORIGIN_DELAY)


def test_code_corrects_one_bit_and_flags_two():
    for count in (0, 1, 0xDEAD_BEEF, spectra.COUNT_MAX):
        word = spectra.encode(count)
        assert spectra.decode(word) == (count, 0)
        for bit in range(39):
            assert spectra.decode(word ^ 1 << bit) == (count, 1)
            for other in range(bit + 1, 39):
                assert spectra.decode(word ^ 1 << bit ^ 1 << other)[1] == 2
    assert spectra.encode(0) == 0
    # data bits 0 to 3 sit at positions 3, 5, 6 and 7
    assert spectra.POSITIONS[:4] == (3, 5, 6, 7)


def test_increment_reads_on_its_slot_of_the_frame():
    for admitted in range(100, 108):
        read = _increment_read(admitted)
        assert admitted + 3 <= read <= admitted + 10
        assert (read - spectra.FRAME_ORIGIN_DELAY - 2 * SLOT) % 8 == 0


def test_double_error_read_by_the_accumulation_restarts_the_bin():
    admissions = [swap(1) + 100, swap(1) + 300, swap(1) + 500]
    reports = [report(cycle, energy=1000) for cycle in admissions]
    flips = [(swap(1) + 200, LANE, 0, TWO_BITS, _address(8))]
    reads = [(_increment_read(admissions[1]), LANE, 0, _address(8))]
    result, notes = predict(enabled_at(100), reports, sent=(swap(2) + 600,), flips=flips, reads=reads)
    assert notes == [] and result.misplaced == []
    words = result.packets[0].words
    assert words[4 + 8] == 2
    assert words[516] & 0b010
    assert result.errors == [(_increment_read(admissions[1]), 2)]


def test_double_error_read_by_the_readout_sends_zero():
    reports = [report(swap(1) + 100, energy=1000)]
    flips = [(swap(1) + 200, LANE, 0, TWO_BITS, _address(8))]
    reads = [(swap(2) + 300, LANE, 0, _address(8))]
    result, notes = predict(enabled_at(100), reports, sent=(swap(2) + 900, swap(3) + 600), flips=flips, reads=reads)
    assert notes == [] and result.misplaced == []
    first, second = result.packets[:2]
    assert first.words[4 + 8] == 0 and first.words[516] & 0b010
    assert not second.words[516] & 0b010


def test_single_error_only_counts():
    reports = [report(swap(1) + 100, energy=1000)]
    flips = [(swap(1) + 200, LANE, 0, ONE_BIT, _address(8)), (swap(1) + 50, LANE, 0, ONE_BIT, _address(9))]
    reads = [(swap(2) + 300, LANE, 0, _address(8)), (swap(2) + 301, LANE, 0, _address(9))]
    result, notes = predict(enabled_at(100), reports, sent=(swap(2) + 900,), flips=flips, reads=reads)
    assert notes == [] and result.misplaced == []
    assert result.packets[0].words[4 + 8] == 1 and not result.packets[0].words[516] & 0b010
    assert sorted(bits for _, bits in result.errors) == [1, 1]


def test_flip_cleared_before_any_read_does_nothing():
    flips = [(50, LANE, 1, TWO_BITS, _address(8))]
    result, notes = predict(enabled_at(100), sent=(swap(2) + 600, swap(3) + 600), flips=flips)
    assert notes == [] and result.errors == [] and result.misplaced == []


@pytest.mark.parametrize("after, found", [(0, False), (1, True)])
def test_flip_in_a_clear_pass_is_erased_only_before_its_word(after, found):
    # the enable in cycle 100 clears bin 8 of the slot in cycle 100 + 3 + address
    written = 100 + spectra.CLEAR_WRITE_DELAY + _address(8)
    flips = [(written + after, LANE, 0, TWO_BITS, _address(8))]
    reads = [(swap(2) + 300, LANE, 0, _address(8))] if found else []
    result, notes = predict(enabled_at(100), sent=(swap(2) + 900,), flips=flips, reads=reads)
    assert notes == [] and result.misplaced == []
    assert bool(result.packets[0].words[516] & 0b010) == found
    assert result.errors == ([(swap(2) + 300, 2)] if found else [])


def test_flip_in_the_clear_after_a_readout():
    sent = swap(2) + 600
    written = sent + spectra.CLEAR_WRITE_DELAY + _address(8)
    # bin 8 is erased by the clear, bin 7 was cleared before its flip and is found by the
    # first increment of the next integration in bank 0
    flips = [(written, LANE, 0, TWO_BITS, _address(8)), (written, LANE, 0, ONE_BIT, _address(7))]
    admitted = swap(3) + 100
    reports = [report(admitted, energy=800)]
    reads = [(_increment_read(admitted), LANE, 0, _address(7))]
    result, notes = predict(enabled_at(100), reports, sent=(sent, swap(3) + 600, swap(4) + 600), flips=flips, reads=reads, run_end=swap(4))
    assert notes == [] and result.misplaced == []
    assert result.errors == [(_increment_read(admitted), 1)]
    assert result.packets[2].words[4 + 7] == 1 and result.packets[2].integration.sequence == 2


@pytest.mark.parametrize("flip_at, restarted", [("before the read", True), ("between read and write", False), ("after the write", False)])
def test_late_increment_after_the_swap(flip_at, restarted):
    # a report admitted two cycles before the swap is read after it, in the closed bank
    admitted = swap(2) - 2
    read = _increment_read(admitted)
    assert read >= swap(2)
    reports = [report(swap(1) + 100, energy=1000), report(admitted, energy=1000)]
    flip = {"before the read": read, "between read and write": read + 1, "after the write": read + 6}[flip_at]
    flips = [(flip, LANE, 0, TWO_BITS, _address(8))]
    reads = [(read, LANE, 0, _address(8))] if restarted else []
    if flip_at == "after the write":
        reads = [(swap(2) + 300, LANE, 0, _address(8))]
    result, notes = predict(enabled_at(100), reports, sent=(swap(2) + 900, swap(3) + 600), flips=flips, reads=reads)
    assert notes == [] and result.misplaced == []
    first, second = result.packets[:2]
    assert first.integration.sequence == 0 and not second.words[516] & 0b010
    assert ("a flip between an increment's read and write" in result.cases) == (flip_at == "between read and write")
    assert ("a flip found by an increment after the swap" in result.cases) == restarted
    assert ("a flip found by the readout after a late increment" in result.cases) == (flip_at == "after the write")
    if flip_at == "before the read":
        assert first.words[4 + 8] == 1 and first.words[516] & 0b010
    elif flip_at == "between read and write":
        assert first.words[4 + 8] == 2 and not first.words[516] & 0b010 and result.errors == []
    else:
        assert first.words[4 + 8] == 0 and first.words[516] & 0b010


@pytest.mark.parametrize(
    "patterns, count, found, flagged",
    [
        ((ONE_BIT, ONE_BIT), 2, [], False),
        ((TWO_BITS, TWO_BITS), 2, [], False),
        ((ONE_BIT, OTHER_BIT), 1, [2], True),
        # three bits look like one flipped check bit, and the count keeps its three flipped bits
        ((ONE_BIT, TWO_BITS), (1 ^ 0b1011) + 1, [1], False),
    ],
)
def test_two_flips_found_by_one_read(patterns, count, found, flagged):
    admissions = [swap(1) + 100, swap(1) + 300]
    reports = [report(cycle, energy=1000) for cycle in admissions]
    read = _increment_read(admissions[1])
    flips = [(swap(1) + 150, LANE, 0, patterns[0], _address(8)), (swap(1) + 250, LANE, 0, patterns[1], _address(8))]
    result, notes = predict(enabled_at(100), reports, sent=(swap(2) + 600,), flips=flips, reads=[(read, LANE, 0, _address(8))])
    assert notes == [] and result.misplaced == []
    assert result.packets[0].words[4 + 8] == count
    assert bool(result.packets[0].words[516] & 0b010) == flagged
    assert [bits for _, bits in result.errors] == found


def test_reads_off_the_specification_timing_are_mismatches():
    admitted = swap(1) + 300
    reports = [report(admitted, energy=1000)]
    flips = [(swap(1) + 200, LANE, 0, ONE_BIT, _address(8))]
    # the read comes one frame late and no readout runs then
    reads = [(_increment_read(admitted) + 8, LANE, 0, _address(8))]
    result, _ = predict(enabled_at(100), reports, sent=(swap(2) + 600,), flips=flips, reads=reads)
    assert [(cycle, what.split(",")[0]) for cycle, what in result.misplaced] == [
        (_increment_read(admitted) + 8, f"read of flipped lane {LANE} bank 0 word {_address(8)}"),
        (_increment_read(admitted), f"increment read of flipped lane {LANE} bank 0 word {_address(8)}"),
    ]



# The one packet of integration 0 ends at swap(2) + 900, so bin 8 (word 12) is
# presented in cycle swap(2) + 900 - 516 + 12 and must be read before it.
READOUT_END = 900
BIN_WORD_PRESENTED = READOUT_END - (packets.SPEC_WORDS - 1) + packets.SPEC_HEAD_WORDS + 8


def _readout_case(read_offsets, others=(), first=None):
    reports = [report(swap(1) + 100, energy=1000)] + list(others)
    flips = [(swap(1) + 200, LANE, 0, ONE_BIT, _address(8))]
    reads = [(swap(2) + offset, LANE, 0, _address(8)) for offset in read_offsets]
    # channel 5's packet ends at swap(2) + READOUT_END, after channel 4's when it has one
    mask = MASK | (1 << (CHANNEL - SLOT) if others else 0)
    ends = [swap(2) + READOUT_END - packets.SPEC_WORDS] if others else []
    sent = departures(*ends, swap(2) + READOUT_END, swap(3) + 600)
    if first is not None:
        sent[-2] = packets.Packet("spectrum", (), 0, {}, swap(2) + first, swap(2) + READOUT_END)
    results = channel_results()
    sums = [np.concatenate([[0], np.cumsum(result.live, dtype=np.int64)]) for result in results]
    notes = []
    changes = system_changes((100, dict(spec_enable=True, spec_mask=mask)))
    result = spectra.predict(reports, results, sums, TIMELINE, model.TimeScale(), changes, sent, flips, reads, swap(10), 1, notes, samples_per_ms=MS)
    return result, notes


def test_readout_read_just_before_its_word_is_presented():
    result, notes = _readout_case([BIN_WORD_PRESENTED - 1])
    assert notes == [] and result.misplaced == []
    assert result.packets[0].words[4 + 8] == 1


@pytest.mark.parametrize("offset", [BIN_WORD_PRESENTED, BIN_WORD_PRESENTED + 1, READOUT_END - 1])
def test_readout_read_once_its_word_is_presented_is_a_mismatch(offset):
    result, _ = _readout_case([offset])
    assert [what.split(" (")[0] for _, what in result.misplaced] == [f"readout read of flipped lane {LANE} bank 0 word {_address(8)} after its word was presented on the stream"]


def test_readout_read_before_the_last_increment_write_is_a_mismatch():
    # A report of the lane's slot 0, admitted two cycles before the swap, writes
    # the bank after it, and the readout of slot 1 must wait for that write too.
    admitted = swap(2) - 2
    write = _increment_read(admitted) - 2 * SLOT + spectra.ACCUMULATION_WRITE_DELAY
    late = report(admitted, energy=1000, channel=CHANNEL - SLOT)
    for read, misplaced in ((write, True), (write + 1, False)):
        result, _ = _readout_case([read - swap(2)], others=[late])
        assert bool(result.misplaced) == misplaced, read - write
        if misplaced:
            assert "before the last increment write of its bank" in result.misplaced[0][1]


def test_second_readout_read_is_a_mismatch():
    result, _ = _readout_case([100, 101])
    assert [cycle for cycle, _ in result.misplaced] == [swap(2) + 101]
    assert "second readout read" in result.misplaced[0][1]


def test_flip_the_readout_must_read_is_a_mismatch_when_unread():
    result, _ = _readout_case([])
    assert len(result.misplaced) == 1 and "not read by the readout" in result.misplaced[0][1]


def test_readout_read_hidden_by_a_stall_is_undecided():
    # the packet started 100 cycles before it could have without a stall
    result, _ = _readout_case([BIN_WORD_PRESENTED - 50], first=READOUT_END - (packets.SPEC_WORDS - 1) - 100)
    assert len(result.misplaced) == 1 and "a stall inside the packet" in result.misplaced[0][1]
    result, notes = _readout_case([BIN_WORD_PRESENTED - 101], first=READOUT_END - (packets.SPEC_WORDS - 1) - 100)
    assert notes == [] and result.misplaced == []

# comparison


def _expected(result, reports=()):
    return SimpleNamespace(spectra=result, reports=list(reports), apb_reads=[])


def _observed(result, cycles):
    return [packets.decode_packet(packet.words, cycle - packets.SPEC_WORDS + 1, cycle) for packet, cycle in zip(result.packets, cycles)]


def test_compare_checks_every_word_and_the_total():
    reports = [report(swap(1) + 100, energy=1000), report(swap(1) + 900, energy=50)]
    sent = (swap(2) + 600, swap(3) + 600)
    result, _ = predict(enabled_at(100), reports, sent=sent)
    expected = _expected(result, reports)
    mismatches = []
    model._check_spectra(expected, _observed(result, sent), mismatches, "t", 1, swap(4))
    assert mismatches == []

    # a count moved to the next bin is one word each way, and the total still holds
    observed = _observed(result, sent)
    words = list(observed[0].words)
    words[4 + 8], words[4 + 9] = 0, 1
    observed[0] = packets.decode_packet(words, observed[0].first_cycle, observed[0].last_cycle)
    mismatches = []
    model._check_spectra(expected, observed, mismatches, "t", 1, swap(4))
    assert [m.kind for m in mismatches] == ["spectrum packet 0 (channel 5, sequence 0) word 12", "spectrum packet 0 (channel 5, sequence 0) word 13"]

    # a lost count breaks the total as well
    words[4 + 9] = 0
    observed[0] = packets.decode_packet(words, observed[0].first_cycle, observed[0].last_cycle)
    mismatches = []
    model._check_spectra(expected, observed, mismatches, "t", 1, swap(4))
    assert any("FLUX increase" in m.kind for m in mismatches)


def test_compare_reports_missing_extra_and_early_packets():
    sent = (swap(2) + 600, swap(3) + 600)
    result, _ = predict(enabled_at(100), sent=sent, run_end=swap(3) + 700)
    expected = _expected(result)
    observed = _observed(result, sent)
    mismatches = []
    model._check_spectra(expected, observed[:1], mismatches, "t", 1, swap(3) + 40_000)
    assert [m.kind.split(" (")[0] for m in mismatches] == ["spectrum packet 1 missing"]
    mismatches = []
    model._check_spectra(expected, observed[:1], mismatches, "t", 1, swap(3) + 700)
    assert mismatches == []
    extra = observed + [observed[1]]
    mismatches = []
    model._check_spectra(expected, extra, mismatches, "t", 1, swap(4))
    assert [m.kind for m in mismatches] == ["extra spectrum packet"]
    early = [packets.decode_packet(observed[0].words, swap(2) - 5, swap(2) + 600)] + observed[1:]
    mismatches = []
    model._check_spectra(expected, early, mismatches, "t", 1, swap(4))
    assert [m.kind.split(") ")[-1] for m in mismatches] == ["left before its integration closed"]


def test_counter_reads():
    late = swap(3) - spectra.BANK_FREE_DELAY + 1
    reports = [report(swap(1) + 100, energy=1000)]
    flips = [(swap(1) + 50, LANE, 0, 1, _address(8))]
    reads = [(swap(1) + 110, LANE, 0, _address(8))]
    result, _ = predict(enabled_at(100), reports, sent=(late,), flips=flips, reads=reads)
    expected = _expected(result)
    expected.apb_reads = [
        logs.ApbAccess(swap(3) + 100, False, config.REG_SPEC_OVERRUNS, 1, 0, False),
        logs.ApbAccess(swap(3) - 100, False, config.REG_SPEC_OVERRUNS, 1, 0, False),
        logs.ApbAccess(swap(1) + 140, False, config.REG_SPEC_ERRORS, 1, 0, False),
        logs.ApbAccess(swap(1) + 140, False, config.REG_SPEC_ERRORS, 1 << 16, 0, False),
        logs.ApbAccess(swap(1) + 115, False, config.REG_SPEC_ERRORS, 0, 0, False),
    ]
    mismatches = []
    model._check_spectrum_reads(expected, mismatches, "t", 1)
    assert [(m.cycle, m.kind) for m in mismatches] == [
        (swap(3) - 100, "read of SPEC_OVERRUNS"),
        (swap(1) + 140, "read of SPEC_ERRORS.CORRECTED"),
        (swap(1) + 140, "read of SPEC_ERRORS.UNCORRECTABLE"),
    ]


# a whole run folder on the real millisecond grid

GRID = spectra.SAMPLES_PER_MS
RUN_PULSES = ((5, GRID + 4000.25, 2000.0), (5, GRID + 6000.5, 1200.0), (9, GRID + 5000.0, 3000.0), (9, 2 * GRID - 300.0, 2500.0))


def _write_packets(directory, lines):
    text = "".join(f"{first} {last} {len(words)} " + " ".join(f"{word:08x}" for word in words) + "\n" for first, last, words in lines)
    (directory / "packets.log").write_text(text)


def _spectrum_run(directory, extra=()):
    stimulus = adc.StimConfig(samples=2 * GRID + 2000, pulses=RUN_PULSES, quiet_samples=4000)
    adc.write_stimulus(adc.generate_stimulus(stimulus, 3), directory)
    lines = ["0 INSTANCE 1"] + [f"0 SKEW {lane} 0" for lane in range(4)]
    lines += ["0 RESET_ASSERT", "10 RESET_RELEASE", "40 APBW 008 00000001 f 0 0"]
    # ENABLE, a period of 1 ms and channels 5 and 9, committed long before the first boundary
    lines += ["44 APBW 0c4 00000001 f 0 0", "46 APBW 0c8 00000001 f 0 0", "48 APBW 0cc 00000220 f 0 0", "50 APBW 00c 00000001 f 0 0"]
    lines += [f"{8 * GRID + 60_000} APBR 014 00000000 0", *extra]
    (directory / "inputs.log").write_text("\n".join(lines) + "\n")
    _write_packets(directory, [])
    return run_model(directory, workers=1)


def _stream(expected, close):
    stream = []
    for queued in sorted((report for queue in expected.admitted.values() for report in queue), key=lambda report: report.cycle):
        stream.append((queued.cycle + 40, queued.cycle + 41, packets.encode_event(queued.packet, 1)))
    for index, packet in enumerate(expected.spectra.packets):
        start = close + 200 + 600 * index
        stream.append((start, start + packets.SPEC_WORDS - 1, packet.words))
    return stream


def test_run_counts_its_reports_in_one_integration(tmp_path):
    expected = _spectrum_run(tmp_path)
    first = expected.spectra.integrations[0]
    assert (first.open_sample, first.close_sample) == (GRID, 2 * GRID)
    assert first.open_cycle == expected.first_edge + 4 * GRID + spectra.SWAP_DELAY
    # the last pulse reports just before the second boundary
    assert [report.channel for report in expected.reports if first.open_cycle <= report.cycle < first.close_cycle] == [5, 9, 5, 9]
    assert [(packet.channel, packet.flux) for packet in expected.spectra.packets] == [(5, 2), (9, 2)]

    stream = _stream(expected, first.close_cycle)
    _write_packets(tmp_path, stream)
    expected = run_model(tmp_path, workers=1)
    assert compare(expected, read_packet_log(tmp_path / "packets.log")) == []

    # one count short on channel 9
    words = list(stream[-1][2])
    where = next(index for index in range(4, 516) if words[index])
    words[where] -= 1
    stream[-1] = (stream[-1][0], stream[-1][1], tuple(words))
    _write_packets(tmp_path, stream)
    kinds = [mismatch.kind for mismatch in compare(expected, read_packet_log(tmp_path / "packets.log"))]
    assert kinds == [f"spectrum packet 1 (channel 9, sequence 0) word {where}", "spectrum packet 1 (channel 9, sequence 0) bin total against the FLUX increase of channel 9"]


@pytest.mark.parametrize(
    "address, data, refused",
    [
        (config.REG_SPEC_PERIOD, 0, True),
        (config.REG_SPEC_PERIOD, 1, False),
        (config.REG_SPEC_PERIOD, 1000, False),
        (config.REG_SPEC_PERIOD, 1001, True),
        # only the 10-bit field is checked, and 0x400 leaves it at 0
        (config.REG_SPEC_PERIOD, 0x400, True),
        (config.REG_SPEC_PERIOD, 0xFFFF_F801, False),
        (config.REG_SPEC_BUDGET, 4500, False),
        (config.REG_SPEC_BUDGET, 4501, True),
        (config.REG_SPEC_BURST, 516, True),
        (config.REG_SPEC_BURST, 517, False),
        (config.REG_SPEC_BURST, 0xFFFF, False),
    ],
)
def test_spectrum_setting_ranges(address, data, refused):
    assert (config.RegisterFile().refusal(address, data) is not None) == refused


def test_reset_abandons_the_readout_and_stops_spectra(tmp_path):
    plain = _spectrum_run(tmp_path)
    close = plain.spectra.integrations[0].close_cycle
    # the reset falls between the two packets of the readout
    reset = close + 200 + 600
    expected = _spectrum_run(tmp_path, [f"{reset} RESET_ASSERT", f"{reset + 10} RESET_RELEASE", f"{reset + 100} APBW 008 00000001 f 0 0"])
    first, second = expected.epochs
    assert len(first.spectra.packets) == 2 and second.spectra.integrations == []
    stream = [line for line in _stream(first, close) if line[1] < reset]
    _write_packets(tmp_path, stream)
    expected = run_model(tmp_path, workers=1)
    assert compare(expected, read_packet_log(tmp_path / "packets.log")) == []
    # a spectrum packet after the reset is one too many
    late = reset + 50_000
    _write_packets(tmp_path, stream + [(late, late + packets.SPEC_WORDS - 1, stream[-1][2])])
    expected = run_model(tmp_path, workers=1)
    assert [m.kind for m in compare(expected, read_packet_log(tmp_path / "packets.log"))] == ["extra spectrum packet"]


def test_bank_flip_lines_are_read_per_epoch(tmp_path):
    (tmp_path / "inputs.log").write_text("0 RESET_ASSERT\n10 RESET_RELEASE\n500 SPEC_ECC 2 1 2 1029 3\n700 SPEC_ECC_READ 2 1 1029\n900 RESET_ASSERT\n910 RESET_RELEASE\n")
    inputs = logs.read_inputs(tmp_path / "inputs.log")
    assert inputs.spec_ecc == [(500, 2, 1, 3, 1029)]
    assert inputs.spec_ecc_reads == [(700, 2, 1, 1029)]
    assert model._epoch_inputs(inputs, 10, 900).spec_ecc == inputs.spec_ecc
    assert model._epoch_inputs(inputs, 910, model.NEVER).spec_ecc_reads == []


def test_reports_of_two_lanes_in_one_cycle_both_count():
    reports = [report(swap(1) + 100, energy=1000), report(swap(1) + 100, energy=1000, channel=9)]
    result, _ = predict(enabled_at(100, spec_mask=MASK | 1 << 9), reports, sent=(swap(2) + 600, swap(2) + 1200), run_end=swap(2))
    assert [(packet.channel, packet.words[4 + 8]) for packet in result.packets] == [(CHANNEL, 1), (9, 1)]


def test_enable_set_again_before_its_boundary_keeps_the_first_clear():
    # the second enable comes too late for a clear of its own before boundary 1
    changes = system_changes((100, dict(spec_enable=True)), (swap(1) - 500, dict(spec_enable=False)), (swap(1) - 400, dict(spec_enable=True)))
    result, notes = predict(changes)
    assert notes == []
    assert result.integrations[0].open_cycle == swap(1)
    assert [clear.start for clear in result.clears if clear.start < swap(3)] == [100, 100]


def test_boundary_met_with_enable_off_before_the_clear_ends_keeps_the_wait():
    # ENABLE is 0 at boundary 1, where the clear is not done, and 1 again at boundary 2
    changes = system_changes((swap(1) - 1000, dict(spec_enable=True)), (swap(1) - 500, dict(spec_enable=False)), (swap(2) - 400, dict(spec_enable=True)))
    result, notes = predict(changes)
    assert notes == []
    assert result.integrations[0].open_cycle == swap(2)
    assert [clear.start for clear in result.clears if clear.start < swap(3)] == [swap(1) - 1000] * 2


def test_boundary_met_with_enable_off_after_the_clear_ends_the_wait():
    changes = system_changes((100, dict(spec_enable=True)), (swap(1) - 500, dict(spec_enable=False)), (swap(2) - 400, dict(spec_enable=True)))
    result, notes = predict(changes)
    assert notes == []
    assert result.integrations[0].open_cycle == swap(3)
    assert [clear.start for clear in result.clears if clear.start < swap(4)] == [100, 100, swap(2) - 400, swap(2) - 400]


def test_enable_toggled_in_an_integration_is_read_only_at_its_boundaries():
    changes = system_changes((100, dict(spec_enable=True)), (swap(1) + 100, dict(spec_enable=False)), (swap(1) + 200, dict(spec_enable=True)))
    result, notes = predict(changes, sent=(swap(2) + 600, swap(3) + 600), run_end=swap(3))
    assert notes == []
    assert [(item.open_cycle, item.close_cycle) for item in result.integrations[:2]] == [(swap(1), swap(2)), (swap(2), swap(3))]
