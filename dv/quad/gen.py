#!/usr/bin/env python3
"""Write the ADC stimulus of one test of the four-instance testbench.

Every instance gets a folder of its own (inst0 to inst3) with the reference
model's stimulus files, so that the instance model runs on it as on a
top-level run. params.txt in the run folder holds the integers that the
testbench and the test procedure read by name, the block settings among them.
"""

import argparse
import os
import sys
from dataclasses import replace

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from hdq_model import adc  # noqa: E402

NUM_INSTANCES = 4
NUM_CHANNELS = 16
CYCLES_PER_SAMPLE = 4
SAMPLES_PER_BIN = 1024
BIN_CYCLES = SAMPLES_PER_BIN * CYCLES_PER_SAMPLE
# Results of bin n appear in cycle B(n + 1) + 1,024.
RESULT_DELAY = 1024

# Lane skews of each instance, so that the four lock on different cycles
SKEWS = ((0, 0, 0, 0), (1, 1, 1, 1), (0, 1, 0, 1), (2, 2, 3, 3))

# Acquisition starts once every buffer is rebuilt (about 4,100 cycles after
# power-on), so that no report meets the end of a rebuild, and the block is
# enabled by a write that starts at this edge. The write completes four edges
# later and bin 0 starts in the cycle after that.
ENABLE_AT = 4400
FIRST_BIN_CYCLE = ENABLE_AT + 5
# Background on every channel, from a few hundred samples after power-on
BACKGROUND_CPS = 100e3
FIRST_SAMPLE = 200
# A burst pulse reaches the feed about this many samples after it starts.
REPORT_LEAD = 250
# Burst pulses a channel a bin, placed this far apart so that each falls
# outside the normal dead time of the one before
BURST_PER_CHANNEL = 2
BURST_SPACING = SAMPLES_PER_BIN // BURST_PER_CHANNEL
BURST_AMPLITUDE = (300.0, 1500.0)
# Small pulses under the reset threshold (THR_HI 64) and over the lowered one
SMALL_AMPLITUDE = 48.0
SMALL_CPS = 400e3
# cycles after the run for the streams to drain and the group reads
TAIL_CYCLES = 20_000


def bin_start(number):
    """Edge of the boundary cycle that starts bin `number`."""
    return FIRST_BIN_CYCLE + number * BIN_CYCLES


def result_cycle(number):
    return bin_start(number + 1) + RESULT_DELAY


class QuadPlan:
    """Stimulus of the four instances and the parameters of the run."""

    def __init__(self, run_end):
        self.run_end = int(run_end)
        # pulses end with the run, so that the streams drain at once
        self.samples = self.run_end // CYCLES_PER_SAMPLE + 200
        self.channels = [[replace(adc.ChannelStim(), rate_cps=BACKGROUND_CPS)] * NUM_CHANNELS for _ in range(NUM_INSTANCES)]
        self.pulses = [[] for _ in range(NUM_INSTANCES)]
        self.params = {
            "bin_cycles": BIN_CYCLES,
            "enable_at": ENABLE_AT,
            "run_end": self.run_end,
            "ready_percent": 70,
            "min_excess": 10,
            "min_detectors": 2,
            "holdoff": 4,
            # 9.0, a 3 sigma excess, since the burst adds only 12 to 18 counts a bin
            # to a background of about ten and two instances must pass at once
            "k2": 144,
            "cycle_budget": self.run_end + TAIL_CYCLES + 100_000,
        }

    def average(self, tau, latch, level_enable):
        self.params.update({"tau": tau, "latch": latch, "level_enable": level_enable})

    def burst(self, instance, bins, seed):
        """Two pulses a channel in each of `bins`, timed so that their reports fall in those bins."""
        rng = np.random.default_rng([seed, 77, instance])
        for number in bins:
            start = bin_start(number) // CYCLES_PER_SAMPLE - REPORT_LEAD
            for channel in range(NUM_CHANNELS):
                for index in range(BURST_PER_CHANNEL):
                    at = start + 16 + 29 * channel + index * BURST_SPACING + float(rng.uniform(0, 8))
                    self.pulses[instance].append((channel, at, float(rng.uniform(*BURST_AMPLITUDE))))

    def small_pulses(self, instance):
        """Add pulses on every channel that only count once the thresholds are lowered."""
        for channel in range(NUM_CHANNELS):
            stim = self.channels[instance][channel]
            total = stim.rate_cps + SMALL_CPS
            share = stim.rate_cps / total
            small = adc.Line(SMALL_AMPLITUDE / stim.gain, SMALL_CPS / total, 0.02)
            lines = (small,) + tuple(replace(line, weight=line.weight * share) for line in stim.spectrum.lines)
            spectrum = replace(stim.spectrum, lines=lines, continuum=stim.spectrum.continuum * share)
            self.channels[instance][channel] = replace(stim, rate_cps=total, spectrum=spectrum)

    def write(self, out, seed):
        for instance in range(NUM_INSTANCES):
            folder = os.path.join(out, f"inst{instance}")
            config = adc.StimConfig(
                samples=self.samples,
                channels=tuple(self.channels[instance]),
                pulses=tuple(self.pulses[instance]),
                quiet_samples=FIRST_SAMPLE,
                lanes=adc.LaneOptions(skew=SKEWS[instance]),
            )
            stim = adc.generate_stimulus(config, seed * NUM_INSTANCES + instance)
            adc.write_stimulus(stim, folder)
            for lane, cycles in enumerate(SKEWS[instance]):
                self.params[f"inst{instance}_lane_skew_{lane}"] = cycles
        os.makedirs(os.path.join(out, "block"), exist_ok=True)
        with open(os.path.join(out, "params.txt"), "w", encoding="ascii") as handle:
            for key, value in sorted(self.params.items()):
                handle.write(f"{key} {int(value)}\n")


# stimulus of each test


# Pairs of instances that can carry the burst, one picked by the seed
BURST_PAIRS = ((1, 2), (0, 3), (0, 2), (1, 3), (0, 1), (2, 3))
# STime loaded ahead of the wrap near the trigger
WRAP_STIME = 0x5A5A00


def quad_burst(seed):
    # Warm-up over bins 0 to 2 (TAU 1, LATCH 1), in tests from bin 3, and a
    # burst on two instances from bin 4 on, which fires at the result of bin 4.
    trigger = result_cycle(4)
    plan = QuadPlan(trigger + 1000)
    plan.average(tau=1, latch=1, level_enable=0b11)
    pair = BURST_PAIRS[(seed - 1) % len(BURST_PAIRS)]
    for instance in pair:
        plan.burst(instance, (4, 5), seed)
    plan.params.update({
        "burst_instances": sum(1 << instance for instance in pair),
        "burst_first_bin": 4,
        "trigger_at": trigger,
        "wrap_stime": WRAP_STIME,
        "utc_word": 0x5EED0000 | seed,
    })
    if seed % 2:
        # PPS, UTC and the PTime wrap in the trigger cycle. In an instance
        # whose sample period starts there, carry, PPS, UTC and burst packets
        # enter the FIFO in one cycle.
        plan.params.update({"pps_at": trigger, "utc_at": trigger, "wrap_offset": 0, "same_cycle": 1})
    else:
        # UTC strobes one cycle either side of the trigger, PPS with the second
        # one and the wrap in the next sample period, so the burst packet sits
        # between time packets of nearby cycles.
        plan.params.update({"pps_at": trigger + 1, "utc_at": trigger - 1, "utc_again_at": trigger + 1, "wrap_offset": 1, "same_cycle": 0})
    return plan


def quad_commit_thresholds(seed):
    # Instances in tests from bin 1 (TAU 0, LATCH 0, level 0). The thresholds
    # drop late in bin 1, so that bin 2 counts at the new rate and would fire
    # against bin 1. Every history restarts at the pass of bin 1 (or 2 for a
    # late take), and the new histories are in tests in bins 3 to 5.
    plan = QuadPlan(result_cycle(5) + 500)
    plan.average(tau=0, latch=0, level_enable=0b1)
    for instance in range(NUM_INSTANCES):
        plan.small_pulses(instance)
    # A short dead time lets the lowered thresholds more than double the counts.
    plan.params.update({
        "normal_deadtime": 100,
        "min_excess": 12,
        "commit_at": bin_start(2) - 400,
        "thr_lo": 20,
        "thr_hi": 35,
        "restart_read_at": result_cycle(2) + 16,
        "commit_bin": 1,
    })
    return plan


def quad_instance_reset(seed):
    # A burst on instances 0 and 1 in bins 4 and 5 fires at the result of bin
    # 4, while instance 2, reset in the middle of bin 4, is still in reset.
    # Its restart waits for the end of the freeze (HOLDOFF 1, bin 5) and
    # comes in the pass of bin 6. A PPS edge and a UTC strobe meet the
    # trigger while instance 2 is in reset, and a second PPS edge comes after
    # its release, so that its first PPS packet after reset counts 0.
    plan = QuadPlan(result_cycle(6) + 500)
    plan.average(tau=1, latch=1, level_enable=0b11)
    for instance in (0, 1):
        plan.burst(instance, (4, 5), seed)
    plan.params.update({
        "holdoff": 1,
        "burst_instances": 0b0011,
        "reset_instance": 2,
        "reset_at": bin_start(4) + 2000,
        "release_at": result_cycle(4) + 300,
        "state_read_at": result_cycle(5) + 16,
        "pps_at": result_cycle(4),
        "utc_at": result_cycle(4),
        "utc_word": 0x5EED0000 | seed,
        "pps_again_at": result_cycle(5) + 100,
    })
    return plan


def quad_snap_burst(seed):
    # The burst of quad_burst, with every instance armed for a snapshot on the
    # burst trigger pulse, each on another tap. The run goes on for the four
    # records' packets.
    plan = quad_burst(seed)
    plan.run_end += 6000
    plan.samples = plan.run_end // CYCLES_PER_SAMPLE + 200
    plan.params.update({"run_end": plan.run_end, "cycle_budget": plan.run_end + TAIL_CYCLES + 100_000,
                        "snap_pre": 256, "snap_length": 512, "snap_arm_at": ENABLE_AT + 400})
    return plan


TESTS = {
    "quad_burst": quad_burst,
    "quad_commit_thresholds": quad_commit_thresholds,
    "quad_instance_reset": quad_instance_reset,
    "quad_snap_burst": quad_snap_burst,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    if args.test not in TESTS:
        print(f"gen.py: no stimulus for test {args.test}", file=sys.stderr)
        return 2
    plan = TESTS[args.test](args.seed)
    plan.write(args.out, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
