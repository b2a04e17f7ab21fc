"""Reference model and stimulus of the Hawkesbury-DAQ block, for the top-level testbench."""

from pathlib import Path

from . import adc
from .model import Expected, Mismatch, compare, run_model, summary
from .packets import read_packet_log


def generate(test_config: adc.StimConfig, seed: int, directory: str | Path) -> dict:
    """Write adc.bin and the truth for one test and seed, and return the files and lane parameters."""
    stimulus = adc.generate_stimulus(test_config, seed)
    files = adc.write_stimulus(stimulus, directory)
    files["params"] = adc.lane_params(test_config.lanes)
    return files


__all__ = ["Expected", "Mismatch", "adc", "compare", "generate", "read_packet_log", "run_model", "summary"]
