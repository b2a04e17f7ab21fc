"""Integer trapezoid against float64 lfilter, a direct convolution and the ideal pole-zero."""

import numpy as np
import pytest

from hdq_model import adc, shaping

SHAPES = [(1, 0), (4, 0), (16, 2), (32, 16), (45, 7), (128, 128)]


def exponential_pulses(seed: int, samples: int, decay: float, amplitude: float = 3000.0) -> np.ndarray:
    rng = np.random.default_rng(seed)
    y = rng.normal(0.0, 2.0, samples)
    n = np.arange(samples)
    for start in rng.integers(64, samples - 64, 12):
        tail = n[start:] - start
        y[start:] += amplitude * rng.uniform(0.2, 1.0) * np.exp(-tail / decay)
    return np.round(y).astype(np.int64)


@pytest.mark.parametrize("rise,flat", SHAPES)
def test_integer_equals_lfilter(rise, flat):
    y = exponential_pulses(3, 20000, 67.0)
    for pz_shift, pz_m in ((0, 66), (4, 1064), (8, 17060)):
        exact = shaping.trapezoid(y, rise, flat, pz_m, pz_shift)
        reference = shaping.trapezoid_float(y, rise, flat, pz_m, pz_shift)
        assert np.max(np.abs(reference)) < 2.0**53
        assert np.array_equal(exact, reference.astype(np.int64))


@pytest.mark.parametrize("rise,flat", SHAPES)
def test_integer_equals_convolution(rise, flat):
    y = exponential_pulses(5, 6000, 40.0)
    kernel = shaping.trapezoid_kernel(rise, flat, 1234, 5)
    direct = np.convolve(y, kernel)[: len(y)]
    assert np.array_equal(shaping.trapezoid(y, rise, flat, 1234, 5), shaping.wrap_signed(direct, shaping.TRAP_WIDTH))


@pytest.mark.parametrize("decay", [20.0, 67.5, 300.0])
@pytest.mark.parametrize("pz_shift", [0, 3, 8])
def test_rounded_pole_zero_within_bound(decay, pz_shift):
    y = exponential_pulses(11, 30000, decay)
    rise, flat = 32, 16
    ideal = shaping.ideal_pz(decay, pz_shift)
    pz_m = int(np.floor(ideal + 0.5))
    exact = shaping.trapezoid(y, rise, flat, pz_m, pz_shift).astype(np.float64)
    reference = shaping.trapezoid_float(y, rise, flat, ideal, pz_shift)
    bound = shaping.rounding_bound(y, rise, flat, pz_m, ideal)
    slack = 1e-9 * np.max(np.abs(reference)) + 1e-6
    assert np.all(np.abs(exact - reference) <= bound + slack)
    assert abs(pz_m - ideal) <= 0.5


def test_flat_top_height():
    decay, rise, flat, pz_shift = 67.5, 24, 12, 6
    ideal = shaping.ideal_pz(decay, pz_shift)
    n = np.arange(400)
    amplitude = 2**20
    y = np.zeros(2000, dtype=np.int64)
    y[100:500] = np.round(amplitude * np.exp(-n / decay)).astype(np.int64)
    pz_m = int(np.floor(ideal + 0.5))
    trap = shaping.trapezoid(y, rise, flat, pz_m, pz_shift)
    expected = amplitude * (2**pz_shift + ideal) * rise
    top = trap[100 + rise : 100 + rise + flat]
    assert np.all(np.abs(top - expected) / expected < 2e-3)
    # back to zero once the pulse has left the filter
    assert np.all(np.abs(trap[500 + rise + flat + rise + 2 :]) == 0)


def test_wraps_at_40_bits():
    y = np.full(600, 32767, dtype=np.int64)
    trap = shaping.trapezoid(y, 128, 128, 65535, 15)
    wide = shaping.trapezoid_float(y, 128, 128, 65535, 15)
    assert np.max(np.abs(wide)) > 2.0**39
    assert np.array_equal(trap, shaping.wrap_signed(wide.astype(np.int64), 40))
    assert np.max(trap) < 2**39 and np.min(trap) >= -(2**39)


def test_energy_of_generated_pulse():
    shape = adc.PulseShape(undershoot_depth=0.0)
    y = np.zeros(3000, dtype=np.int64)
    y[500:] = np.round(1000.0 * shape.evaluate((np.arange(2500)) * adc.SAMPLE_NS)).astype(np.int64)
    decay = shape.decay_ns / adc.SAMPLE_NS
    pz_shift = 0
    pz_m = int(round(shaping.ideal_pz(decay, pz_shift)))
    trap = shaping.trapezoid(y, 32, 16, pz_m, pz_shift)
    open_sample = 500 + 5
    value = shaping.energy(trap[open_sample + 40], trap[open_sample - 1], 6)
    assert 0 < value < 65535
    assert shaping.energy(0, 10**9, 0) == 0
    assert shaping.energy(2**30, 0, 0) == 65535
    # the difference is taken modulo 2^40, so a wrapped pair still gives its true height
    assert shaping.energy(-(2**39) + 5, 2**39 - 5, 0) == 10


@pytest.mark.parametrize("fast_shift", [0, 1, 2, 3])
def test_fast_filter_floor(fast_shift):
    rng = np.random.default_rng(fast_shift)
    u = rng.integers(-3000, 3000, 500)
    f = shaping.fast_filter(u, fast_shift)
    width = 1 << fast_shift
    padded = np.concatenate([np.zeros(width - 1, dtype=np.int64), u])
    for n in range(len(u)):
        assert f[n] == int(np.floor(padded[n : n + width].sum() / width))
