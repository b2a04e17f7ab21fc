"""ADC stimulus: SiPM pulses on 16 channels, lane interleave and the testbench replay file."""

from __future__ import annotations

import json
from dataclasses import asdict, dataclass, field
from pathlib import Path

import numpy as np

NUM_LANES = 4
NUM_SLOTS = 4
NUM_CHANNELS = NUM_LANES * NUM_SLOTS
SAMPLE_RATE_HZ = 112.5e6
SAMPLE_NS = 1e9 / SAMPLE_RATE_HZ
ADC_BITS = 14
FULL_SCALE = (1 << ADC_BITS) - 1
PHASES = 256

OVR_BIT = 14

# Seed streams, so that adding one feature never moves the draws of another
STREAM_ARRIVALS = 1
STREAM_ENERGY = 2
STREAM_NOISE = 3
STREAM_COINCIDENCE = 4


@dataclass(frozen=True)
class PulseShape:
    """Preamplifier output for one photon, peak of the main lobe normalized to one."""

    rise_ns: float = 150.0
    decay_ns: float = 600.0
    undershoot_depth: float = 0.06
    undershoot_peak_ns: float = 2500.0
    undershoot_order: int = 16
    ringing: float = 0.0
    ringing_mhz: float = 2.0
    ringing_decay_ns: float = 600.0
    length_samples: int = 640

    def main_lobe(self, t_ns: np.ndarray) -> np.ndarray:
        t = np.maximum(t_ns, 0.0)
        lobe = np.exp(-t / self.decay_ns) - np.exp(-t / self.rise_ns)
        return np.where(t_ns > 0.0, lobe / self._main_peak(), 0.0)

    def _main_peak(self) -> float:
        tr, td = self.rise_ns, self.decay_ns
        t_peak = np.log(td / tr) * tr * td / (td - tr)
        return float(np.exp(-t_peak / td) - np.exp(-t_peak / tr))

    def peak_ns(self) -> float:
        tr, td = self.rise_ns, self.decay_ns
        return float(np.log(td / tr) * tr * td / (td - tr))

    def evaluate(self, t_ns: np.ndarray) -> np.ndarray:
        t_ns = np.asarray(t_ns, dtype=np.float64)
        t = np.maximum(t_ns, 0.0)
        y = self.main_lobe(t_ns)

        # undershoot lobe, a gamma bump of unit peak
        if self.undershoot_depth:
            order = self.undershoot_order
            scale = self.undershoot_peak_ns / order
            x = t / scale
            with np.errstate(divide="ignore"):
                log_bump = order * np.log(np.where(x > 0, x, 1.0)) - x - (order * np.log(order) - order)
            bump = np.where(x > 0, np.exp(log_bump), 0.0)
            y = y - self.undershoot_depth * bump

        # ringing of the high-gain amplifier, starting at the peak
        if self.ringing:
            tp = self.peak_ns()
            tau = np.maximum(t - tp, 0.0)
            ring = np.exp(-tau / self.ringing_decay_ns) * np.sin(2 * np.pi * self.ringing_mhz * 1e-3 * tau)
            y = y + self.ringing * np.where(t > tp, ring, 0.0)

        return np.where(t_ns > 0.0, y, 0.0)

    def table(self, phases: int = PHASES) -> np.ndarray:
        """Row p holds the pulse sampled at (j + p/phases) samples after its start."""
        offsets = np.arange(phases)[:, None] / phases + np.arange(self.length_samples)[None, :]
        return self.evaluate(offsets * SAMPLE_NS)


@dataclass(frozen=True)
class LinearEdgeShape:
    """A straight leading edge to a unit peak, an exponential decay and an undershoot lobe.

    The undershoot is a sine-squared lobe from the peak to undershoot_end_ns.
    With the defaults the waveform crosses zero at 2.0 us and comes back to it
    at 4.0 us, where the lobe has faded under the decay's tail.
    """

    rise_samples: float = 34.0
    decay_ns: float = 600.0
    undershoot_depth: float = 0.06
    undershoot_end_ns: float = 4200.0
    length_samples: int = 900

    def peak_ns(self) -> float:
        return self.rise_samples * SAMPLE_NS

    def evaluate(self, t_ns: np.ndarray) -> np.ndarray:
        t_ns = np.asarray(t_ns, dtype=np.float64)
        peak = self.peak_ns()
        edge = np.clip(t_ns / peak, 0.0, 1.0)
        tail = np.exp(-np.maximum(t_ns - peak, 0.0) / self.decay_ns)
        y = np.where(t_ns < peak, edge, tail)
        phase = np.clip((t_ns - peak) / (self.undershoot_end_ns - peak), 0.0, 1.0)
        y = y - self.undershoot_depth * np.sin(np.pi * phase) ** 2
        return np.where(t_ns > 0.0, y, 0.0)

    def table(self, phases: int = PHASES) -> np.ndarray:
        """Row p holds the pulse sampled at (j + p/phases) samples after its start."""
        offsets = np.arange(phases)[:, None] / phases + np.arange(self.length_samples)[None, :]
        return self.evaluate(offsets * SAMPLE_NS)


@dataclass(frozen=True)
class Line:
    energy_kev: float
    weight: float
    fwhm: float = 0.03


@dataclass(frozen=True)
class Spectrum:
    lines: tuple[Line, ...] = (Line(662.0, 0.6, 0.03),)
    continuum: float = 0.4
    continuum_kev: tuple[float, float] = (30.0, 480.0)
    overload: float = 0.0
    overload_kev: tuple[float, float] = (12000.0, 60000.0)

    def draw(self, rng: np.random.Generator, count: int) -> tuple[np.ndarray, np.ndarray]:
        """Energies in keV and the line index of each (-1 continuum, -2 overload)."""
        weights = np.array([line.weight for line in self.lines] + [self.continuum, self.overload], dtype=float)
        weights = weights / weights.sum()
        pick = rng.choice(len(weights), size=count, p=weights)
        energy = np.empty(count)
        label = np.full(count, -1, dtype=np.int16)
        for index, line in enumerate(self.lines):
            chosen = pick == index
            sigma = line.fwhm * line.energy_kev / 2.3548
            energy[chosen] = rng.normal(line.energy_kev, sigma, chosen.sum())
            label[chosen] = index
        chosen = pick == len(self.lines)
        energy[chosen] = rng.uniform(*self.continuum_kev, chosen.sum())
        chosen = pick == len(self.lines) + 1
        energy[chosen] = rng.uniform(*self.overload_kev, chosen.sum())
        label[chosen] = -2
        return np.maximum(energy, 0.0), label


@dataclass(frozen=True)
class ChannelStim:
    rate_cps: float = 0.0
    pedestal: float = 1000.0
    noise: float = 2.0
    gain: float = 2.0
    invert: bool = False
    shape: PulseShape | LinearEdgeShape = PulseShape()
    spectrum: Spectrum = Spectrum()


@dataclass(frozen=True)
class GainPair:
    """One detector read twice: the low-gain channel sees the high-gain pulses times ratio."""

    hi: int
    lo: int
    ratio: float = 0.125
    delay_samples: float = 0.0


@dataclass(frozen=True)
class Coincidence:
    """Particles seen at once by a charged-particle detector and other channels."""

    rate_cps: float
    channels: tuple[int, ...]
    scales: tuple[float, ...]
    energy_kev: tuple[float, float] = (2000.0, 20000.0)
    delays: tuple[float, ...] = ()


@dataclass(frozen=True)
class LaneOptions:
    skew: tuple[int, ...] = (0, 0, 0, 0)
    gaps: tuple[tuple[int, int, int], ...] = ()


@dataclass(frozen=True)
class StimConfig:
    samples: int
    channels: tuple[ChannelStim, ...] = field(default_factory=lambda: (ChannelStim(),) * NUM_CHANNELS)
    pairs: tuple[GainPair, ...] = ()
    coincidences: tuple[Coincidence, ...] = ()
    pulses: tuple[tuple[int, float, float], ...] = ()
    quiet_samples: int = 2048
    lanes: LaneOptions = LaneOptions()

    def to_json(self) -> str:
        return json.dumps(asdict(self), sort_keys=True)


TRUTH_DTYPE = np.dtype(
    [
        ("channel", np.int16),
        ("time", np.float64),
        ("amplitude", np.float64),
        ("energy_kev", np.float64),
        ("line", np.int16),
        ("source", np.int16),
        ("saturated", np.bool_),
    ]
)

SOURCE_OWN = 0
SOURCE_PAIR = 1
SOURCE_COINCIDENCE = 2
SOURCE_DIRECTED = 3


@dataclass
class Stimulus:
    codes: np.ndarray
    over_range: np.ndarray
    truth: np.ndarray
    config: StimConfig
    seed: int

    @property
    def samples(self) -> int:
        return self.codes.shape[1]


def _rng(seed: int, stream: int, index: int = 0) -> np.random.Generator:
    return np.random.default_rng([seed, stream, index])


def poisson_times(rng: np.random.Generator, rate_cps: float, start: float, stop: float) -> np.ndarray:
    """Arrival times in samples of a Poisson process on [start, stop)."""
    if rate_cps <= 0 or stop <= start:
        return np.empty(0)
    rate = rate_cps / SAMPLE_RATE_HZ
    expected = (stop - start) * rate
    draws = int(expected + 6 * np.sqrt(expected) + 16)
    times = start + np.cumsum(rng.exponential(1.0 / rate, draws))
    while times[-1] < stop:
        more = times[-1] + np.cumsum(rng.exponential(1.0 / rate, draws))
        times = np.concatenate([times, more])
    return times[times < stop]


def _truth(channel, times, amplitude, energy, line, source) -> np.ndarray:
    rows = np.zeros(len(times), dtype=TRUTH_DTYPE)
    rows["channel"] = channel
    rows["time"] = times
    rows["amplitude"] = amplitude
    rows["energy_kev"] = energy
    rows["line"] = line
    rows["source"] = source
    return rows


def _draw_pulses(config: StimConfig, seed: int) -> np.ndarray:
    rows = []
    own = {}
    for channel, stim in enumerate(config.channels):
        times = poisson_times(_rng(seed, STREAM_ARRIVALS, channel), stim.rate_cps, config.quiet_samples, config.samples)
        energy, line = stim.spectrum.draw(_rng(seed, STREAM_ENERGY, channel), len(times))
        own[channel] = (times, energy, line)
        rows.append(_truth(channel, times, energy * stim.gain, energy, line, SOURCE_OWN))

    for pair in config.pairs:
        times, energy, line = own[pair.hi]
        gain = config.channels[pair.hi].gain * pair.ratio
        rows.append(_truth(pair.lo, times + pair.delay_samples, energy * gain, energy, line, SOURCE_PAIR))

    for index, coincidence in enumerate(config.coincidences):
        rng = _rng(seed, STREAM_COINCIDENCE, index)
        times = poisson_times(rng, coincidence.rate_cps, config.quiet_samples, config.samples)
        energy = rng.uniform(*coincidence.energy_kev, len(times))
        delays = coincidence.delays or (0.0,) * len(coincidence.channels)
        for channel, scale, delay in zip(coincidence.channels, coincidence.scales, delays):
            gain = config.channels[channel].gain * scale
            rows.append(_truth(channel, times + delay, energy * gain, energy, -3, SOURCE_COINCIDENCE))

    for channel, time, amplitude in config.pulses:
        rows.append(_truth(channel, np.array([time]), amplitude, 0.0, -4, SOURCE_DIRECTED))

    truth = np.concatenate(rows) if rows else np.zeros(0, dtype=TRUTH_DTYPE)
    truth = truth[(truth["time"] >= 0) & (truth["time"] < config.samples)]
    # quantize arrivals to the template phase grid so that the truth is exact
    truth["time"] = np.round(truth["time"] * PHASES) / PHASES
    return truth[np.lexsort((truth["time"], truth["channel"]))]


def _deposit(analog: np.ndarray, table: np.ndarray, times: np.ndarray, amplitude: np.ndarray) -> None:
    samples = analog.shape[0]
    length = table.shape[1]
    ticks = np.round(times * PHASES).astype(np.int64)
    first = -(-ticks // PHASES)
    phase = first * PHASES - ticks
    taps = np.arange(length)
    chunk = 8192
    for begin in range(0, len(times), chunk):
        end = begin + chunk
        index = first[begin:end, None] + taps[None, :]
        value = amplitude[begin:end, None] * table[phase[begin:end]]
        inside = index < samples
        analog += np.bincount(index[inside], weights=value[inside], minlength=samples)


def generate_stimulus(config: StimConfig, seed: int) -> Stimulus:
    """Draw every channel's waveform and the list of true pulses at a fixed seed."""
    if len(config.channels) != NUM_CHANNELS:
        raise ValueError(f"expected {NUM_CHANNELS} channel settings, got {len(config.channels)}")
    truth = _draw_pulses(config, seed)
    samples = config.samples
    codes = np.empty((NUM_CHANNELS, samples), dtype=np.uint16)
    over_range = np.empty((NUM_CHANNELS, samples), dtype=bool)
    tables = {}

    for channel, stim in enumerate(config.channels):
        analog = _rng(seed, STREAM_NOISE, channel).normal(0.0, stim.noise, samples) if stim.noise else np.zeros(samples)
        rows = truth[truth["channel"] == channel]
        if len(rows):
            if stim.shape not in tables:
                tables[stim.shape] = stim.shape.table()
            _deposit(analog, tables[stim.shape], rows["time"], rows["amplitude"])
        level = stim.pedestal - analog if stim.invert else stim.pedestal + analog
        level = np.floor(level + 0.5)
        over_range[channel] = (level > FULL_SCALE) | (level < 0)
        codes[channel] = np.clip(level, 0, FULL_SCALE).astype(np.uint16)

    # a pulse counts as saturated if any sample near its peak clipped
    clipped = np.concatenate([np.zeros((NUM_CHANNELS, 1), dtype=np.int64), np.cumsum(over_range, axis=1)], axis=1)
    for channel, stim in enumerate(config.channels):
        rows = np.nonzero(truth["channel"] == channel)[0]
        if not len(rows):
            continue
        first = np.ceil(truth["time"][rows]).astype(np.int64)
        window = int(np.ceil(3 * stim.shape.peak_ns() / SAMPLE_NS)) + 1
        stop = np.minimum(first + window, samples)
        truth["saturated"][rows] = clipped[channel, stop] > clipped[channel, np.minimum(first, samples)]

    return Stimulus(codes=codes, over_range=over_range, truth=truth, config=config, seed=seed)


def write_adc_file(stim: Stimulus, path: str | Path) -> Path:
    """Write the replay file of the testbench ADC model.

    One record per sample period holds 16 big-endian 16-bit words in channel
    order, each {1'b0, adc_ovr, adc_data[13:0]}. The testbench adds the frame
    markers, lane skew and valid gaps itself.
    """
    path = Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    words = stim.codes.astype(np.uint16) | (stim.over_range.astype(np.uint16) << OVR_BIT)
    np.ascontiguousarray(words.T).astype(">u2").tofile(path)
    return path


def lane_params(lanes: LaneOptions) -> dict[str, int]:
    """Testbench parameters for the lane options (skew, and at most one valid gap per lane)."""
    params = {f"lane_skew_{lane}": int(cycles) for lane, cycles in enumerate(lanes.skew)}
    seen = set()
    for lane, start, length in lanes.gaps:
        if lane in seen:
            raise ValueError(f"the testbench takes one valid gap per lane, lane {lane} has more")
        seen.add(lane)
        params[f"gap_start_{lane}"] = int(start)
        params[f"gap_cycles_{lane}"] = int(length)
    return params


def write_stimulus(stim: Stimulus, directory: str | Path) -> dict[str, Path]:
    """Write adc.bin, the truth table and the generator settings into a run folder."""
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    files = {"adc": write_adc_file(stim, directory / "adc.bin")}
    files["truth"] = directory / "truth.npy"
    np.save(files["truth"], stim.truth)
    files["settings"] = directory / "stimulus.json"
    files["settings"].write_text(json.dumps({"seed": stim.seed, "samples": stim.samples, "config": json.loads(stim.config.to_json())}, indent=1))
    return files


def read_adc_file(path: str | Path) -> tuple[np.ndarray, np.ndarray]:
    """Codes and over-range flags per channel and sample period, as the testbench replays them."""
    words = np.fromfile(Path(path), dtype=">u2").astype(np.uint16)
    if words.size % NUM_CHANNELS:
        raise ValueError(f"{path}: {words.size} words is not a whole number of sample periods")
    words = words.reshape(-1, NUM_CHANNELS).T
    return (words & FULL_SCALE).astype(np.uint16), ((words >> OVR_BIT) & 1).astype(bool)
