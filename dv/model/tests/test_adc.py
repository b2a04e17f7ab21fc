"""Stimulus generator: pulse shape, seeds, saturation and the replay file."""

import numpy as np

from hdq_model import adc


def test_pulse_shape_matches_the_reference_figures():
    shape = adc.PulseShape()
    t = np.arange(0.0, 8000.0, 1.0)
    y = shape.evaluate(t)
    assert 250 <= t[np.argmax(y)] <= 350
    assert y.min() < -0.02
    zero = t[np.argmax(y)] + np.argmax(y[np.argmax(y) :] < 0)
    assert 1500 <= zero <= 2600
    assert 3500 <= t[np.flatnonzero(np.abs(y) > 0.005)[-1]] <= 4500


def test_same_seed_same_stimulus_and_rate():
    cfg = adc.StimConfig(samples=200_000, channels=(adc.ChannelStim(rate_cps=100e3),) * 16)
    first = adc.generate_stimulus(cfg, 11)
    second = adc.generate_stimulus(cfg, 11)
    other = adc.generate_stimulus(cfg, 12)
    assert np.array_equal(first.codes, second.codes) and np.array_equal(first.truth, second.truth)
    assert not np.array_equal(first.codes, other.codes)
    expected = 100e3 * (cfg.samples - cfg.quiet_samples) / adc.SAMPLE_RATE_HZ
    per_channel = np.bincount(first.truth["channel"], minlength=16)
    assert np.all(np.abs(per_channel - expected) < 5 * np.sqrt(expected))


def test_saturation_sets_over_range():
    spectrum = adc.Spectrum(lines=(), continuum=0.0, overload=1.0)
    cfg = adc.StimConfig(samples=20_000, channels=(adc.ChannelStim(rate_cps=50e3, spectrum=spectrum),) * 16)
    stim = adc.generate_stimulus(cfg, 3)
    assert stim.truth["saturated"].all()
    assert np.all(stim.codes[stim.over_range] % adc.FULL_SCALE == 0)
    assert np.all(stim.codes <= adc.FULL_SCALE)


def test_replay_file_round_trip(tmp_path):
    cfg = adc.StimConfig(samples=5000, channels=(adc.ChannelStim(rate_cps=80e3),) * 16, pairs=(adc.GainPair(2, 3),))
    stim = adc.generate_stimulus(cfg, 5)
    files = adc.write_stimulus(stim, tmp_path)
    codes, over_range = adc.read_adc_file(files["adc"])
    assert np.array_equal(codes, stim.codes) and np.array_equal(over_range, stim.over_range)
    raw = files["adc"].read_bytes()
    assert len(raw) == 32 * cfg.samples
    assert int.from_bytes(raw[2:4], "big") == int(stim.codes[1, 0]) | int(stim.over_range[1, 0]) << 14
    hi = stim.truth[stim.truth["channel"] == 2]
    lo = stim.truth[(stim.truth["channel"] == 3) & (stim.truth["source"] == adc.SOURCE_PAIR)]
    assert np.array_equal(hi["time"], lo["time"]) and np.allclose(lo["amplitude"], hi["amplitude"] * 0.125)
