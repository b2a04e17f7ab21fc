"""Trapezoid, fast filter and energy of one channel in exact integers, plus the float64 references."""

from __future__ import annotations

import numpy as np

TRAP_WIDTH = 40
ENERGY_MAX = 65535


def wrap_signed(values: np.ndarray | int, width: int) -> np.ndarray:
    values = np.asarray(values, dtype=np.int64)
    half = np.int64(1) << np.int64(width - 1)
    mask = (np.int64(1) << np.int64(width)) - 1
    return ((values + half) & mask) - half


def _delayed(y: np.ndarray, delay: int) -> np.ndarray:
    out = np.zeros_like(y)
    if delay < len(y):
        out[delay:] = y[: len(y) - delay]
    return out


def difference(y: np.ndarray, rise: int, flat: int) -> np.ndarray:
    """d(n) = y(n) - y(n-k) - y(n-l) + y(n-k-l), with y = 0 before the first sample."""
    y = np.asarray(y, dtype=np.int64)
    k, l = rise, rise + flat
    return y - _delayed(y, k) - _delayed(y, l) + _delayed(y, k + l)


def trapezoid(y: np.ndarray, rise: int, flat: int, pz_m: int, pz_shift: int) -> np.ndarray:
    """T(n) from a restart at y[0], modulo 2^40 as a signed value."""
    d = difference(y, rise, flat)
    p = np.cumsum(d)
    # The true s is a bounded FIR output, so the int64 running sum never overflows.
    s = np.cumsum((p << np.int64(pz_shift)) + np.int64(pz_m) * d)
    return wrap_signed(s, TRAP_WIDTH)


def trapezoid_coefficients(rise: int, flat: int, pz_m: float, pz_shift: int) -> tuple[np.ndarray, np.ndarray]:
    """Numerator and denominator of T(z)/Y(z) for lfilter."""
    k, l = rise, rise + flat
    comb_k = np.zeros(k + 1)
    comb_k[0], comb_k[k] = 1.0, -1.0
    comb_l = np.zeros(l + 1)
    comb_l[0], comb_l[l] = 1.0, -1.0
    pole_zero = np.array([2.0**pz_shift + pz_m, -float(pz_m)])
    numerator = np.convolve(np.convolve(comb_k, comb_l), pole_zero)
    return numerator, np.array([1.0, -2.0, 1.0])


def trapezoid_float(y: np.ndarray, rise: int, flat: int, pz_m: float, pz_shift: int) -> np.ndarray:
    # Imported here, because loading SciPy takes about two seconds and only the float reference needs it
    from scipy import signal

    numerator, denominator = trapezoid_coefficients(rise, flat, pz_m, pz_shift)
    return signal.lfilter(numerator, denominator, np.asarray(y, dtype=np.float64))


def trapezoid_kernel(rise: int, flat: int, pz_m: int, pz_shift: int) -> np.ndarray:
    """Impulse response of the trapezoid in integers, for a direct convolution."""
    k, l = rise, rise + flat
    length = k + l + 1
    impulse = np.zeros(length, dtype=np.int64)
    impulse[0] = 1
    d = difference(impulse, rise, flat)
    p = np.cumsum(d)
    return np.cumsum((p << np.int64(pz_shift)) + np.int64(pz_m) * d)


def ideal_pz(decay_samples: float, pz_shift: int) -> float:
    """Real-valued M * 2^F that cancels an exponential decay of the given time constant."""
    return 2.0**pz_shift / np.expm1(1.0 / decay_samples)


def rounding_bound(y: np.ndarray, rise: int, flat: int, pz_m: int, pz_ideal: float) -> np.ndarray:
    """|M - M_ideal 2^F| times the running sum of |d|, the bound between T and the ideal trapezoid."""
    return abs(pz_m - pz_ideal) * np.cumsum(np.abs(difference(y, rise, flat)))


def fast_filter(u: np.ndarray, fast_shift: int) -> np.ndarray:
    """f(n) = floor(sum of the last 2^S samples / 2^S), with u = 0 before the first sample."""
    u = np.asarray(u, dtype=np.int64)
    total = np.cumsum(u)
    length = 1 << fast_shift
    total[length:] = total[length:] - total[:-length].copy()
    return total >> np.int64(fast_shift)


def energy(trap_peak: int, trap_before: int, energy_shift: int) -> int:
    height = int(wrap_signed(int(trap_peak) - int(trap_before), TRAP_WIDTH))
    return min(max(height >> energy_shift, 0), ENERGY_MAX)
