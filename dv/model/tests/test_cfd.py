"""The constant-fraction timing against the specification's examples and a sample-by-sample reading."""

import numpy as np
import pytest

from hdq_model.cfd import CfdEvent, cfd_times


def timing(y, events, delay=4, fraction=4, shift=0, arm=512, saturated=None, restart=None, valid=None):
    length = len(y)
    saturated = np.zeros(length, dtype=bool) if saturated is None else saturated
    return cfd_times(np.asarray(y), saturated, restart, delay, fraction, shift, arm, events, valid=valid)


def step(height, at, length=200):
    y = np.zeros(length, dtype=np.int64)
    y[at:] = height
    return y


def event(opened, window=16, rise_qual=12, report=None, early=False):
    qualified = opened + rise_qual - 1
    if report is None:
        report = max(qualified + 16, opened + window + 1)
    return CfdEvent(opened, qualified, report, window, early)


@pytest.mark.parametrize("fraction", range(1, 8))
@pytest.mark.parametrize("delay", [1, 4, 15])
def test_step_gives_twice_the_fraction(delay, fraction):
    [result] = timing(step(1000, 50), [event(50, window=20)], delay=delay, fraction=fraction)
    assert not result.no_cfd
    assert result.crossing == 50 + delay
    assert result.sample == 50 + delay - 1
    assert result.fraction == 2 * fraction


@pytest.mark.parametrize("height", [800, 2000, 5000, 16000])
def test_linear_rise_crosses_at_the_same_time_whatever_the_height(height):
    # 8D / (8 - F) = 8 samples after the start with the defaults
    y = np.zeros(300, dtype=np.int64)
    y[100:160] = (np.arange(60) * height) // 40
    y[160:] = y[159]
    [result] = timing(y, [event(101)], shift=2)
    assert not result.no_cfd
    time = result.sample + result.fraction / 16
    # the four-sample sum lags the rise by 1.5 samples
    assert abs(time - (100 + 8 + 1.5)) <= 1 / 16 + 1e-9


def test_too_small_to_arm():
    # b falls to -F * A = -4 * 100, above -CFD_ARM
    [result] = timing(step(100, 50), [event(50)])
    assert (result.crossing, result.sample, result.fraction, result.no_cfd) == (None, 50, 0, True)
    [result] = timing(step(128, 50), [event(50)])
    assert not result.no_cfd


def test_slow_rise_crosses_after_the_window():
    y = np.zeros(400, dtype=np.int64)
    y[100:300] = np.arange(200) * 50
    y[300:] = y[299]
    # b falls to about -16 * 50 and crosses 8 samples after the start, 4 after the window
    [result] = timing(y, [event(101, window=4)])
    assert result.no_cfd and result.sample == 101
    [result] = timing(y, [event(101, window=16)])
    assert not result.no_cfd


def test_saturated_edge_gives_no_timing():
    y = step(5000, 50)
    saturated = np.zeros(len(y), dtype=bool)
    saturated[50 - 4 + 4] = True
    [result] = timing(y, [event(50)], saturated=saturated)
    assert result.no_cfd
    # a saturated sample just before n0 - D - 2^S does not count
    saturated[:] = False
    saturated[54 - 4 - 1 - 1] = True
    [result] = timing(y, [event(50)], saturated=saturated, shift=0)
    assert not result.no_cfd
    saturated[:] = False
    saturated[54 - 4 - 1] = True
    [result] = timing(y, [event(50)], saturated=saturated, shift=0)
    assert result.no_cfd


def test_forced_report_before_the_crossing():
    [result] = timing(step(1000, 50), [event(50, report=53, early=True)])
    assert result.no_cfd and result.sample == 50
    [result] = timing(step(1000, 50), [event(50, report=54, early=True)])
    assert result.crossing == 54


def test_restart_between_arming_and_crossing():
    y = step(1000, 50)
    restart = np.zeros(len(y), dtype=bool)
    restart[52] = True
    # after the restart b = -4 G again and the crossing comes D samples later
    [result] = timing(y, [event(50)], restart=restart)
    assert result.crossing == 56
    valid = np.ones(len(y), dtype=bool)
    valid[52] = False
    [result] = timing(y, [event(50, window=5)], valid=valid)
    assert result.no_cfd
    [result] = timing(y, [event(50, window=6)], valid=valid)
    # the window counts valid samples, so it now reaches 57
    assert result.crossing == 57
    # a restart after q leaves the event's crossing alone, one at or before q drops it
    y = np.zeros(200, dtype=np.int64)
    y[40:] = 1000
    restart = np.zeros(len(y), dtype=bool)
    restart[50] = True
    [result] = timing(y, [event(41, rise_qual=8)], restart=restart)
    assert result.crossing == 44
    # the restarted history arms again and crosses D samples after the restart
    [result] = timing(y, [event(41, rise_qual=10)], restart=restart)
    assert result.crossing == 54


def test_latest_crossing_up_to_qualification_then_first_after():
    y = np.zeros(300, dtype=np.int64)
    y[40:44] = 1000
    y[60:] = 1000
    # crossings at 44 and 64, open at 58 qualifying at 69
    [result] = timing(y, [event(58, window=20)])
    assert result.crossing == 64
    # a window of 14 leaves out 44, and 64 is still inside
    [result] = timing(y, [event(58, window=6)])
    assert result.crossing == 64
    [result] = timing(y, [event(58, window=5)])
    assert result.no_cfd
    # qualifying before 64 with 44 in the window takes 44
    [result] = timing(y, [event(58, window=14, rise_qual=2)])
    assert result.crossing == 44
    [result] = timing(y, [event(58, window=13, rise_qual=2)])
    assert result.crossing == 64


def test_crossing_of_the_previous_event_is_not_taken():
    y = np.zeros(300, dtype=np.int64)
    y[40:80] = 1000
    y[100:] = 1000
    first = event(40)
    second = event(98, window=60, rise_qual=1, report=200)
    results = timing(y, [first, second])
    assert results[0].crossing == 44
    # 44 and the crossing at 84 (the fall makes none) lie inside the second window
    assert results[1].crossing == 104
    # a report point at 110 leaves 104 to the first event
    results = timing(y, [CfdEvent(40, 51, 110, 16), CfdEvent(111, 111, 200, 60)])
    assert results[1].no_cfd


def test_settings_are_taken_per_sample():
    y = step(1000, 50)
    delay = np.full(len(y), 4)
    delay[53:] = 2
    # b(52) uses D = 4, b(53) uses D = 2 and G(51) is already 1000
    [result] = timing(y, [event(50)], delay=delay)
    assert result.crossing == 53


def reference_times(y, saturated, valid, restart, delay, fraction, shift, arm, events):
    """One sample at a time, as the specification's rules read."""
    length = len(y)
    history = 0
    armed = False
    crossings = []
    totals = [0] * length
    b = [0] * length
    for n in range(length):
        if not valid[n]:
            armed = False
            continue
        if n == 0 or restart[n] or not valid[n - 1]:
            history = n
            armed_before = False
        else:
            armed_before = armed
        width = 1 << shift[n]
        totals[n] = sum(int(y[k]) for k in range(max(n - width + 1, history), n + 1))
        back = n - delay[n]
        delayed = totals[back] if back >= history else 0
        b[n] = 8 * delayed - fraction[n] * totals[n]
        if armed_before and b[n] > 0:
            first = max(n - delay[n] - (1 << shift[n]), 0)
            usable = not any(saturated[first : n + 1])
            crossings.append((n, 16 * -b[n - 1] // (b[n] - b[n - 1]), usable, history))
            armed = False
        else:
            armed = (armed_before and b[n] <= 0) or b[n] <= -arm[n]
    valid_samples = [n for n in range(length) if valid[n]]
    starts = []
    history = 0
    for n in range(length):
        if valid[n] and (n == 0 or restart[n] or not valid[n - 1]):
            history = n
        starts.append(history)

    def move(sample, count):
        at = valid_samples.index(sample) + count
        if at < 0:
            return valid_samples[0] + at
        if at >= len(valid_samples):
            return valid_samples[-1] + 1 + at - len(valid_samples)
        return valid_samples[at]

    results = []
    previous = -1
    for item in events:
        low, high = move(item.open, -item.window), move(item.open, item.window)
        last = min(high, item.report) if item.early else high
        candidates = [
            (n, r) for n, r, usable, history in crossings if usable and n > previous and n >= starts[item.qualified] and low <= n <= last
        ]
        before = [c for c in candidates if c[0] <= item.qualified]
        after = [c for c in candidates if c[0] > item.qualified]
        if before:
            results.append((before[-1][0], before[-1][0] - 1, before[-1][1], False))
        elif after:
            results.append((after[0][0], after[0][0] - 1, after[0][1], False))
        else:
            results.append((None, item.open, 0, True))
        previous = item.report
    return results


@pytest.mark.parametrize("seed", range(20))
def test_against_the_sample_by_sample_reading(seed):
    rng = np.random.default_rng(seed)
    length = 600
    y = np.zeros(length, dtype=np.int64)
    for start in sorted(rng.integers(0, length - 60, 8)):
        rise = int(rng.integers(1, 30))
        height = int(rng.integers(50, 3000))
        ramp = np.minimum(np.arange(length - start) * height // rise, height)
        y[start:] += ramp * (np.arange(length - start) < 60)
    y += rng.integers(-20, 21, length)
    saturated = rng.random(length) < 0.01
    valid = rng.random(length) > 0.01
    restart = rng.random(length) < 0.005
    delay = np.repeat(rng.integers(1, 16, 6), 100)
    fraction = np.repeat(rng.integers(1, 8, 6), 100)
    shift = np.repeat(rng.integers(0, 4, 3), 200)
    arm = np.repeat(rng.integers(0, 2000, 6), 100)
    opens = [n for n in sorted(set(int(v) for v in rng.integers(20, length - 40, 10))) if valid[n]]
    events = []
    last_report = -1
    for opened in opens:
        if opened <= last_report:
            continue
        window = int(rng.integers(0, 40))
        qualified = opened + int(rng.integers(0, 12))
        report = max(qualified + 16, opened + window + 1)
        early = bool(rng.random() < 0.2)
        if early:
            report = opened + int(rng.integers(0, 20))
        events.append(CfdEvent(opened, qualified, report, window, early))
        last_report = report
    got = cfd_times(y, saturated, restart, delay, fraction, shift, arm, events, valid=valid)
    want = reference_times(y, saturated, valid, restart, delay, fraction, shift, arm, events)
    assert [tuple(item.__dict__.values()) for item in got] == want


def test_time_order_check_catches_a_tag_that_goes_back():
    import sys
    from pathlib import Path

    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    import check  # pylint: disable=import-outside-toplevel
    from hdq_model import packets

    def stream(tags):
        events = []
        for index, (channel, time, fraction) in enumerate(tags):
            event = packets.Event(channel=channel, event_class=0, time=time, fraction=fraction, no_cfd=False)
            events.append(packets.Packet("event", (), 0, {"event": event}, 10 * index, 10 * index + 1))
        return events

    class Stream:
        def __init__(self, tags, loads=()):
            self.tags, self.loads = tags, loads

        def events(self):
            return stream(self.tags)

        def register_writes(self):
            return [(cycle, 0x010, 0x4) for cycle in self.loads]

    def failures_of(run):
        failures = check.Failures("time_order", 1)
        check.check_time_order(run, failures)
        return failures.count

    wrap = (1 << 28) - 1
    assert failures_of(Stream([(0, 100, 3), (1, 90, 0), (0, 100, 4)])) == 0
    assert failures_of(Stream([(0, wrap - 5, 3), (0, wrap, 15), (0, 2, 0)])) == 0
    assert failures_of(Stream([(0, 100, 3), (0, 100, 2)])) == 1
    assert failures_of(Stream([(0, 100, 3), (0, 99, 15)])) == 1
    # a TIME_SET load between the two starts a new scale
    assert failures_of(Stream([(0, 100, 3), (0, 50, 0)], loads=(5,))) == 0


def test_timing_check_pairs_events_by_their_open_under_pileup():
    import sys
    from pathlib import Path
    from types import SimpleNamespace

    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    import check  # pylint: disable=import-outside-toplevel
    from hdq_model import adc, packets

    def run_of(arrivals, events, rate_arrivals):
        """arrivals as (time, height), events as (open, tag or None for NO_CFD), all on channel 0."""
        # the generator's truth is in order of channel and time
        arrivals = sorted(arrivals)
        truth = np.zeros(len(arrivals), dtype=adc.TRUTH_DTYPE)
        truth["time"] = [time for time, _ in arrivals]
        truth["amplitude"] = [height for _, height in arrivals]
        stream, reports = [], []
        for index, (opened, tag) in enumerate(events):
            time, fraction = (opened, 0) if tag is None else (int(tag // 1), int(tag % 1 * 16))
            event = packets.Event(channel=0, event_class=0, time=time, fraction=fraction, no_cfd=tag is None)
            stream.append(packets.Packet("event", (), 0, {"event": event}, 10 * index, 10 * index + 1))
            reports.append(SimpleNamespace(channel=0, packet=event, event=SimpleNamespace(open=opened)))
        run = SimpleNamespace(truth=truth, params={"rate_arrivals": int(rate_arrivals)}, events=lambda: stream)
        return run, SimpleNamespace(epochs=None, first_period=0, reports=reports)

    def failed(arrivals, events, rate_arrivals=False):
        failures = check.Checks("cfd", 1)
        check.check_cfd(*run_of(arrivals, events, rate_arrivals), failures, ("cfd_events", "cfd_timing"))
        return {name for name, count in failures.results.items() if count}

    # 16 pulses far apart, whose tags reach every fraction
    far = [(1000.0 + 1200 * index + index / 16, 500.0 + 100 * index) for index in range(16)]
    timed = [(int(time) + 10, time + 7.5) for time, _ in far]
    assert not failed(far, timed)
    # one event a pulse unless the stimulus says otherwise
    assert "cfd_events" in failed(far + [(21000.0, 700.0)], timed)
    assert not failed(far + [(21000.0, 700.0)], timed, rate_arrivals=True)
    # a crossing before its own arrival still pairs by the open, and fails the timing
    early = timed[:5] + [(timed[5][0], far[5][0] - 4.5)] + timed[6:]
    assert failed(far, early, rate_arrivals=True) == {"cfd_timing"}
    # a second arrival on the edge of the first makes one event of two pulses, left out of the timing
    assert not failed(far + [(far[3][0] + 6.0, 800.0)], timed[:3] + [(timed[3][0], far[3][0] + 9.5)] + timed[4:],
                      rate_arrivals=True)
    # an open long after every arrival, or two events for one arrival
    assert "cfd_events" in failed(far, timed + [(21000, 20997.5)], rate_arrivals=True)
    assert "cfd_events" in failed(far, timed[:1] + [(timed[0][0] + 20, timed[0][1] + 20)] + timed[1:],
                                  rate_arrivals=True)
