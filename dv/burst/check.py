#!/usr/bin/env python3
"""Check one run of the burst trigger block's testbench against the reference model.

Reads the stimulus (feed.bin, params.txt) and the testbench logs (inputs.log
with every APB transfer and reset, outputs.log with every trigger pulse and
change of irq), runs the model on what was driven and compares every
trigger, every read and the PSLVERR of every transfer, and irq in every
cycle. It then checks that the model saw what the test is about. Every
mismatch is printed as (test, seed, cycle, expected, seen), and any mismatch
or missing input makes the exit status non-zero.
"""

import argparse
import os
import sys

from dataclasses import dataclass

import numpy as np

# The block model is loaded on its own, without the instance model and SciPy
# that the package imports, which take seconds.
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model", "hdq_model"))

import burst as bm  # noqa: E402
import logs  # noqa: E402
from failures import Failures  # noqa: E402

MISMATCHES_SHOWN = 50


class Run:
    """What the testbench drove and saw."""

    def __init__(self, directory):
        self.accesses = []
        self.resets = []
        self.end = None
        self.feed_records = None
        self.triggers = []
        self.irq = []
        # (cycle, set, word place, copy, bit, bulk) of each upset of a settings copy
        self.upsets = []
        asserted = None
        path = os.path.join(directory, "inputs.log")
        for number, fields in logs.rows(path):
            try:
                cycle, kind = int(fields[0]), fields[1]
                if kind == "APBW":
                    self.accesses.append(bm.Access(cycle, int(fields[6]), True, int(fields[2], 16),
                                                   int(fields[3], 16), int(fields[4], 16), fields[5] == "1"))
                elif kind == "APBR":
                    self.accesses.append(bm.Access(cycle, int(fields[5]), False, int(fields[2], 16),
                                                   int(fields[3], 16), 0, fields[4] == "1"))
                elif kind == "RESET_ASSERT":
                    asserted = cycle
                elif kind == "RESET_RELEASE":
                    if asserted is not None:
                        self.resets.append((asserted, cycle))
                    asserted = None
                elif kind == "UPSET":
                    self.upsets.append((cycle, *(int(x) for x in fields[2:7])))
                elif kind == "FEED_END":
                    self.feed_records = int(fields[2])
                elif kind == "END":
                    self.end = cycle
                else:
                    raise logs.LogError(f"{path}:{number}: unknown line {kind}")
            except (IndexError, ValueError) as error:
                raise logs.LogError(f"{path}:{number}: {error}") from error
        if self.end is None:
            raise logs.LogError(f"{path} has no END line: the simulation did not finish")
        path = os.path.join(directory, "outputs.log")
        for number, fields in logs.rows(path):
            try:
                cycle, kind = int(fields[0]), fields[1]
                if kind == "TRIG":
                    self.triggers.append((cycle, *(int(x) for x in fields[2:6])))
                elif kind == "IRQ":
                    self.irq.append((cycle, int(fields[2])))
                else:
                    raise logs.LogError(f"{path}:{number}: unknown line {kind}")
            except (IndexError, ValueError) as error:
                raise logs.LogError(f"{path}:{number}: {error}") from error


REGISTER_NAMES = {"ID", "VERSION", "CTRL", "COMMIT", "STATUS", "IRQ_STATUS", "IRQ_MASK", "BIN_NUMBER", "INST_STATE",
                  "TRIGGERS", "SATURATED_BINS", "CONFIG_CORRECTIONS", "REC_BIN", "REC_INFO", "BIN_CYCLES", "BANDS",
                  "COUNTING", "AVERAGE", "TESTS", "RANGES", "MIN_EXCESS", "HOLDOFF"}


def register_name(address):
    for name in REGISTER_NAMES:
        if getattr(bm, name) == address:
            return name
    for index in range(bm.NUM_INSTANCES):
        if address == bm.rec_s(index):
            return f"REC_S({index})"
        if address == bm.rec_b(index):
            return f"REC_B({index})"
    for level in range(bm.NUM_LEVELS):
        if address == bm.k2_address(level):
            return f"K2({level})"
    for pair in range(2):
        if address == bm.ch_mask_address(pair):
            return f"CH_MASK({2 * pair},{2 * pair + 1})"
    return f"address {address:03x}"


def compare(run, out, failures):
    """Every trigger, irq change, read and PSLVERR against the model."""
    expected = [(t.cycle, t.number, t.level, t.range_index, t.instances) for t in out.triggers if t.cycle <= run.end]
    fields = "cycle number level range instances"
    for index in range(max(len(expected), len(run.triggers))):
        want = expected[index] if index < len(expected) else None
        seen = run.triggers[index] if index < len(run.triggers) else None
        if want != seen:
            cycle = (want or seen)[0]
            failures.mismatch(cycle, f"trigger {index} ({fields}) {want}", f"{seen}")
            if want and seen and want[0] != seen[0]:
                break

    irq_expected = [change for change in out.irq[1:] if change[0] <= run.end]
    for index in range(max(len(irq_expected), len(run.irq))):
        want = irq_expected[index] if index < len(irq_expected) else None
        seen = run.irq[index] if index < len(run.irq) else None
        if want != seen:
            failures.mismatch((want or seen)[0], f"irq change (cycle, value) {want}", f"{seen}")
            break

    by_access = {id(e.access): e for e in out.accesses}
    for access in run.accesses:
        expectation = by_access.get(id(access))
        kind = "write" if access.write else "read"
        name = register_name(access.address)
        if expectation is None:
            failures.error(f"the model did not reach the {kind} of {name} done at {access.done}")
            continue
        if expectation.error != access.error:
            failures.mismatch(access.done, f"{kind} of {name}: PSLVERR {int(expectation.error)}",
                              f"PSLVERR {int(access.error)}")
        elif not access.write and not access.error and expectation.data != access.data:
            failures.mismatch(access.done, f"read of {name}: {expectation.data:08x}", f"{access.data:08x}")


# corrections of upset settings


@dataclass
class Upset:
    cycle: int
    settings_set: int
    word: int
    copy: int
    bit: int
    bulk: bool
    # first load of the word near the upset, or None
    load: int | None = None
    rise: int | None = None
    proven_lost: bool = False


def load_near(loads, upset):
    """First load of the upset word from two cycles before the upset to the end of its bound.

    A load overwrites all three copies, so an upset it meets before the scrubber does is never
    counted. The two cycles before allow for the edge at which a write or COMMIT loads.
    """
    address = 0x080 + 4 * upset.word
    for cycle, settings_set, loaded in loads:
        if settings_set != upset.settings_set or (loaded is not None and loaded != address):
            continue
        if upset.cycle - 2 <= cycle <= upset.cycle + bm.CORRECTION_BOUND:
            return cycle
    return None


def resolve_corrections(run, out, failures):
    """The cycles in which CONFIG_CORRECTIONS counts, from the upsets and the irq they raised.

    The specification fixes that each word whose copies disagree is counted once, within 98 cycles
    of its upset, unless a load meets it first, and that the scrubber reads each word once every 96
    cycles. It fixes neither the order nor the phase of the scrubber, so a watched upset (irq
    unmasked for CONFIG_UPSET alone and cleared after each correction) is checked against those
    bounds and its correction taken in the cycle irq rose. An upset that a load meets is counted
    at most once, and not at all when an earlier correction of the same word shows that the
    scrubber cannot read it before the load. A bulk upset is taken as counted at the end of its
    bound, and no read may depend on when within the bound that is.
    """
    upsets = [Upset(cycle, settings_set, word, copy, bit, bool(bulk))
              for cycle, settings_set, word, copy, bit, bulk in sorted(run.upsets)]
    for upset in upsets:
        upset.load = load_near(out.loads, upset)
    # a write to IRQ_MASK raises irq from the cycle it acts, with no correction
    unmasked = {a.done + 1 for a in run.accesses if a.write and a.address == bm.IRQ_MASK}
    rises = [cycle for cycle, value in run.irq if value == 1 and cycle not in unmasked]
    used = set()
    watched = [u for u in upsets if not u.bulk]
    bulk = [u for u in upsets if u.bulk]
    corrections = []
    for index, upset in enumerate(watched):
        following = [u.cycle for u in upsets[upsets.index(upset) + 1:]]
        until = following[0] if following else run.end + 1
        seen = [r for r in rises if upset.cycle <= r < until]
        used.update(seen)
        where = (f"upset of {['shadow', 'pending', 'active'][upset.settings_set]} word {0x080 + 4 * upset.word:03x} "
                 f"copy {upset.copy} bit {upset.bit}")
        late = [r for r in seen if r > upset.cycle + bm.CORRECTION_BOUND]
        if late:
            failures.mismatch(upset.cycle, f"{where}: counted by cycle {upset.cycle + bm.CORRECTION_BOUND}",
                              f"irq rise in cycle {late[0]}")
        if len(seen) > 1:
            failures.mismatch(upset.cycle, f"{where}: one correction", f"irq rises in cycles {seen}")
        if upset.load is None:
            if not seen:
                failures.mismatch(upset.cycle, f"{where}: one correction within {bm.CORRECTION_BOUND} cycles",
                                  "no irq rise")
        else:
            # an earlier correction of the word puts its next scrub at least 96 cycles after that upset
            upset.proven_lost = any(
                p.rise is not None and p.rise < upset.cycle and upset.load + 2 < p.cycle + bm.SCRUB_PERIOD
                for p in watched[:index] if (p.settings_set, p.word) == (upset.settings_set, upset.word))
            if upset.proven_lost and seen:
                failures.mismatch(upset.cycle, f"{where}: no correction, the load in cycle {upset.load} wins",
                                  f"irq rise in cycle {seen[0]}")
        if seen:
            upset.rise = seen[0]
            corrections.append(seen[0])
    stray = [r for r in rises if r not in used]
    if run.upsets and stray:
        failures.mismatch(stray[0], "no irq rise without an upset", f"irq rises in cycles {stray[:5]}")

    if bulk:
        last = {}
        for upset in bulk:
            key = (upset.settings_set, upset.word)
            if upset.load is not None:
                failures.error(f"bulk upset in cycle {upset.cycle} meets a load in cycle {upset.load}")
            if key in last and upset.cycle - last[key] <= bm.CORRECTION_BOUND:
                failures.error(f"bulk upsets of one word in cycles {last[key]} and {upset.cycle}")
            last[key] = upset.cycle
            corrections.append(upset.cycle + bm.CORRECTION_BOUND)
        spans = sorted({(u.cycle, u.cycle + bm.CORRECTION_BOUND) for u in bulk})
        starts = np.array([first for first, _ in spans])
        ends = np.array([last_cycle for _, last_cycle in spans])
        for access in run.accesses:
            if access.write or access.address not in (bm.CONFIG_CORRECTIONS, bm.IRQ_STATUS):
                continue
            sample = access.setup + bm.READ_SAMPLE_DELAY
            index = np.searchsorted(starts, sample, side="right") - 1
            if index >= 0 and np.max(ends[:index + 1]) >= sample:
                failures.error(f"the read of {register_name(access.address)} in cycle {sample} falls inside "
                               "the bound of a bulk upset")
        if [r for r in rises if starts[0] <= r <= ends.max()]:
            failures.error("irq rises while bulk upsets are outstanding")
    return upsets, sorted(corrections)


# what each test is about, on the model's side


def passes_of(out):
    return [result for _, result in out.passes]


def point_quiet(out, params, run, failures):
    passes = passes_of(out)
    quiet = [t for t in out.triggers if t.bin_number < params["probe_bin"]]
    if quiet:
        failures.error(f"the model predicts {len(quiet)} triggers on background alone")
    if len([p for p in passes if p.number < params["quiet_bins"]]) < 3000:
        failures.error(f"only {len(passes)} bins")
    ready = sum(1 for p in passes if all(p.ready))
    if ready < 2000:
        failures.error(f"all four instances ready in only {ready} bins")
    probe = [(t.bin_number, t.level) for t in out.triggers if t.bin_number >= params["probe_bin"]]
    if probe != [(params["probe_bin"], 9)]:
        failures.error(f"the probe's triggers are {probe}, expected one at level 9")


def point_short(out, params, run, failures):
    fired = [(t.bin_number, t.instances, t.level) for t in out.triggers]
    if fired != [(params["spike_bin"], params["spike_instances"], 0)]:
        failures.error(f"the model's triggers {fired}, expected one at the spike")


def point_long(out, params, run, failures):
    if not out.triggers:
        failures.error("the model predicts no trigger on the rise")
        return
    first = out.triggers[0]
    if first.level < params["min_level"] or first.bin_number < params["rise_from"]:
        failures.error(f"the model's first trigger is at bin {first.bin_number}, level {first.level}")


def point_latch_rule(out, params, run, failures):
    refused = [e for e in out.accesses if e.access.write and e.access.address == bm.COMMIT and e.error]
    if len(refused) != 2:
        failures.error(f"the model refuses {len(refused)} commits, expected 2")
    after = [t for t in out.triggers if t.bin_number >= params["first_burst"]]
    if len(after) < 2:
        failures.error("the model predicts no triggers on the bursts after the refused commit")


def point_coincidence(out, params, run, failures):
    fired = {t.bin_number: t.instances for t in out.triggers}
    for phase in range(params["phases"]):
        number = params[f"phase{phase}_bin"]
        fires = params[f"phase{phase}_fires"]
        if bool(fires) != (number in fired):
            failures.error(f"phase {phase}: the model {'misses' if fires else 'fires'} at bin {number}")
    if len(out.triggers) != sum(params[f"phase{phase}_fires"] for phase in range(params["phases"])):
        failures.error(f"the model predicts triggers {sorted(fired.items())}")


class SingleBinStart(bm.Engine):
    """The rule the specification replaced: the average starts from the first bin of a history."""

    @staticmethod
    def learn(inst, counts, tau):
        if inst.warmup == 0:
            inst.average = [count << bm.AVERAGE_FRACTION for count in counts]
            inst.warmup = 1 << tau
        else:
            inst.average = [bm.average_step(a, counts[band], tau) for band, a in enumerate(inst.average)]


def point_warmup(out, params, run, failures, feed=None):
    passes = passes_of(out)
    if out.triggers:
        failures.error(f"the model predicts {len(out.triggers)} triggers")
    if passes and any(any(row) for row in passes[0].counts):
        failures.error("the first bin is not empty")
    # the same run with the average started from one bin fires, so the test can tell the rules apart
    other = bm.run_block(feed, run.accesses, run.resets, run.end, engine=SingleBinStart)
    if not other.triggers:
        failures.error("starting the average from the first bin fires no trigger either, so the test shows nothing")


def point_retrigger(out, params, run, failures):
    burst = [t for t in out.triggers if params["burst_bin"] <= t.bin_number < params["burst_bin"] + params["burst_bins"]]
    if len(burst) < 3:
        failures.error(f"the model predicts {len(burst)} triggers in the burst, expected one and two or more retriggers")
        return
    if burst[0].retrigger or not all(t.retrigger for t in burst[1:]):
        failures.error("only the first trigger of the burst should freeze")
    frozen = [p.number for p in passes_of(out) if p.frozen]
    if frozen != list(range(burst[0].bin_number + 1, burst[0].bin_number + 1 + params["holdoff"])):
        failures.error(f"frozen passes {frozen}")


def point_restart_in_holdoff(out, params, run, failures):
    passes = {p.number: p for p in passes_of(out)}
    if not out.triggers or out.triggers[0].bin_number != params["burst_bin"]:
        failures.error("the model's first trigger is not at the burst")
        return
    if not passes[65].deferred[3] or not passes[72].deferred[0]:
        failures.error("the model defers no restart in the freeze")
    first_free = params["burst_bin"] + params["holdoff"] + 1
    if passes[first_free].restarted != (True, False, False, True):
        failures.error(f"restarts of pass {first_free}: {passes[first_free].restarted}")


def point_bin_boundary(out, params, run, failures):
    fired = {t.bin_number: t.instances for t in out.triggers}
    for index in range(params["observed"]):
        number = params[f"observed_{index}"]
        if number not in fired:
            failures.error(f"the model does not fire at observed bin {number}")
    if fired.get(params["edge_bin"]) != params["edge_instances"]:
        failures.error(f"the model's instances on the test edges: {fired.get(params['edge_bin'])}")


def point_saturated_bin(out, params, run, failures):
    saturated = [sum(sum(row) for row in p.saturated) for p in passes_of(out)]
    if saturated[2] != params["first_saturated"] or sum(saturated) != params["second_saturated"]:
        failures.error(f"saturated counts per bin {saturated}")


def point_commit(out, params, run, failures):
    restarted = [p.number for p in passes_of(out) if p.history_restart]
    expected = sum(params[f"step{index}_restarts"] for index in range(params["steps"])) + 2
    if len(restarted) != expected:
        failures.error(f"the model restarts every history in passes {restarted}, expected {expected} of them")
    if any(settings.min_excess == params["replace_min_excess"] for _, settings in out.commits):
        failures.error("the replaced set became active")
    fired = {t.cycle for t in out.triggers}
    for key in ("clear_result", "given_result", "fourth_result"):
        if params[key] not in fired:
            failures.error(f"the model predicts no trigger in cycle {params[key]} ({key})")
    if not any(r.fire for r in out.dropped) or params["dropped_result"] in fired:
        failures.error("the model drops no firing pass at the disable")


def point_reset_alone(out, params, run, failures):
    if not out.dropped:
        failures.error("no pass was in progress at the reset")
    after = [t for t in out.triggers if t.cycle > params["reset_at"]]
    if not after or after[0].number != 0:
        failures.error("the model predicts no trigger numbered 0 after the reset")


def point_random(out, params, run, failures):
    if len(out.triggers) < 3:
        failures.error(f"the model predicts only {len(out.triggers)} triggers")
    if len(out.commits) < 4:
        failures.error(f"only {len(out.commits)} sets made active")


def point_level_sweep(out, params, run, failures):
    fired = {(t.cycle, t.level, t.range_index) for t in out.triggers}
    for phase in range(params["phases"]):
        want = (params[f"phase{phase}_result"], params[f"phase{phase}_level"], params[f"phase{phase}_range"])
        if want not in fired:
            failures.error(f"phase {phase}: the model predicts no trigger (cycle, level, range) {want}")
    if not out.dropped:
        failures.error("the disable drops no pass")


def point_config_upset(out, params, run, failures, upsets):
    watched = [u for u in upsets if not u.bulk]
    covered = {(u.settings_set, u.word, u.copy) for u in watched}
    for settings_set in range(bm.NUM_SETS):
        for copy in range(3):
            if not any((settings_set, word, copy) in covered for word in (0, 6, 8, 16)):
                failures.error(f"no upset of copy {copy} of the key words of set {settings_set}")
    loaded = [u for u in watched if u.load is not None]
    if not any(u.settings_set == bm.PENDING_SET for u in loaded) or \
            not any(u.settings_set == bm.ACTIVE_SET for u in loaded):
        failures.error("no upset of a pending and an active word just before their load")
    lost = sum(1 for u in loaded if u.proven_lost)
    if not any(u.proven_lost and u.settings_set == bm.PENDING_SET for u in loaded):
        failures.error("no pending upset is shown lost to the COMMIT that loads its word")
    latencies = sorted(u.rise - u.cycle for u in watched if u.rise is not None)
    print(f"check: {len(watched)} watched upsets, {len(upsets) - len(watched)} bulk upsets, {len(loaded)} met by a "
          f"load ({lost} of them shown lost to it), cycles from upset to count {latencies[0]} to {latencies[-1]}")
    if len(out.triggers) < 4:
        failures.error(f"the model predicts only {len(out.triggers)} triggers")
    final = [e.data for e in out.accesses if not e.access.write and e.access.address == bm.CONFIG_CORRECTIONS]
    if not final or final[-1] != bm.CORRECTIONS_MAX:
        failures.error("CONFIG_CORRECTIONS is not read at its top value")
    if not any(p.history_restart for _, p in out.passes):
        failures.error("the TAU commit restarts no history")


def point_saturated_count(out, params, run, failures):
    passes = passes_of(out)
    saturated = [sum(sum(row) for row in p.saturated) for p in passes]
    if sum(saturated) != 271 or max(saturated) != 16:
        failures.error(f"saturated counts per bin {[s for s in saturated if s]}")
    numbers = [t.number for t in out.triggers]
    if 255 not in numbers or len(numbers) < 257 or numbers[numbers.index(255) + 1] != 0:
        failures.error("the trigger number does not wrap")
    long = [p for p in passes if p.boundary > params["long_commit_at"] and p.fire is not None
            and not p.history_restart]
    if not long:
        failures.error("no trigger in a bin of 400,000 cycles")
    reads = [e.data for e in out.accesses if not e.access.write and e.access.address == bm.SATURATED_BINS]
    if not reads or max(reads) <= 255:
        failures.error("SATURATED_BINS is not read above 255")


def point_longest_bin(out, params, run, failures):
    passes = passes_of(out)
    if not passes or passes[0].boundary != params["boundary"] or passes[0].counts[1][2] != bm.COUNT_MAX:
        failures.error("the model's first bin does not end at the longest length with a saturated count")


def point_disable_saturated(out, params, run, failures):
    enables = set(out.enables)
    for step in range(params["steps"]):
        prefix = f"step{step}_"
        boundary, distance = params[prefix + "boundary"], params[prefix + "distance"]
        if (boundary + distance, 0) not in enables:
            failures.error(f"step {step}: ENABLE is not cleared in cycle {boundary + distance}")
        given = [p for _, p in out.passes if p.boundary == boundary]
        dropped = [p for p in out.dropped if p.boundary == boundary]
        if distance == 0:
            if given or dropped:
                failures.error(f"step {step}: a pass starts in the cycle the disable acts")
            continue
        passes = given if params[prefix + "kept"] else dropped
        if len(passes) != 1 or len(given) + len(dropped) != 1:
            failures.error(f"step {step}: the model does not {'give' if params[prefix + 'kept'] else 'drop'} the "
                           f"pass of the boundary in cycle {boundary}, {distance} cycles before the disable acts")
            continue
        saturated = sum(sum(row) for row in passes[0].saturated)
        if saturated != 2 or passes[0].fire is None:
            failures.error(f"step {step}: the pass has {saturated} saturated counts and "
                           f"{'a' if passes[0].fire else 'no'} trigger, expected 2 and one")
    reads = [e.data for e in out.accesses if not e.access.write and e.access.address == bm.SATURATED_BINS]
    if not reads or reads[-1] != params[f"step{params['steps'] - 1}_saturated"]:
        failures.error(f"the model's reads of SATURATED_BINS {reads}")


def point_retrigger_distance(out, params, run, failures):
    planned = {}
    for phase in range(params["phases"]):
        for index in range(params[f"phase{phase}_spikes"]):
            key = f"phase{phase}_spike{index}_"
            planned[params[key + "bin"]] = (phase, not params[key + "frozen"])
    fired = [(t.bin_number, t.retrigger) for t in out.triggers]
    if [number for number, _ in fired] != sorted(planned):
        failures.error(f"the model's triggers at bins {[number for number, _ in fired]}, planned {sorted(planned)}")
        return
    reached = set()
    for (previous, _), (number, retrigger) in zip(fired, fired[1:]):
        phase, planned_retrigger = planned[number]
        span = 1 << params[f"phase{phase}_tau"]
        if retrigger != planned_retrigger:
            failures.error(f"the model's trigger at bin {number}, {number - previous} bins after the one before, "
                           f"is {'' if retrigger else 'not '}a retrigger")
        if number - previous in (span, span + 1) and retrigger == (number - previous == span):
            reached.add((params[f"phase{phase}_tau"], number - previous - span))
    for phase in range(params["phases"]):
        tau = params[f"phase{phase}_tau"]
        for extra in (0, 1):
            if (tau, extra) not in reached:
                failures.error(f"TAU {tau}: no trigger {(1 << tau) + extra} bins after the one before")
    frozen = {p.number for p in passes_of(out) if p.frozen}
    freezes = {n for number, retrigger in fired if not retrigger
               for n in range(number + 1, number + (1 << params[f"phase{planned[number][0]}_tau"]))}
    if frozen != freezes:
        failures.error(f"frozen passes {sorted(frozen)}, expected {sorted(freezes)}")


POINTS = {
    "burst_quiet": point_quiet,
    "burst_short": point_short,
    "burst_long": point_long,
    "burst_latch_rule": point_latch_rule,
    "burst_coincidence": point_coincidence,
    "burst_warmup": point_warmup,
    "burst_retrigger": point_retrigger,
    "burst_restart_in_holdoff": point_restart_in_holdoff,
    "burst_bin_boundary": point_bin_boundary,
    "burst_saturated_bin": point_saturated_bin,
    "burst_commit": point_commit,
    "burst_reset_alone": point_reset_alone,
    "burst_random": point_random,
    "burst_level_sweep": point_level_sweep,
    "burst_config_upset": point_config_upset,
    "burst_saturated_count": point_saturated_count,
    "burst_longest_bin": point_longest_bin,
    "burst_disable_saturated": point_disable_saturated,
    "burst_retrigger_distance": point_retrigger_distance,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args(argv)
    failures = Failures(args.test, args.seed, MISMATCHES_SHOWN)
    if args.test not in POINTS:
        failures.error(f"no check for test {args.test}")
        return 1
    try:
        params = logs.read_params(os.path.join(args.dir, "params.txt"))
        run = Run(args.dir)
        feed_path = os.path.join(args.dir, "feed.bin")
        if not os.path.exists(feed_path):
            raise logs.LogError(f"{feed_path} is missing")
        feed = bm.read_feed(feed_path)
    except logs.LogError as error:
        failures.error(str(error))
        return 1

    records = np.fromfile(feed_path, dtype=">u4").reshape(-1, bm.FEED_WORDS)[:, 0]
    driven_low = int(np.count_nonzero(records <= run.end))
    driven_high = int(np.count_nonzero(records <= run.end + 1))
    if run.feed_records is None or not driven_low <= run.feed_records <= driven_high:
        failures.error(f"the testbench drove {run.feed_records} feed records, the file has {driven_low} up to the end")

    out = bm.run_block(feed, run.accesses, run.resets, run.end)
    upsets = []
    if run.upsets:
        upsets, corrections = resolve_corrections(run, out, failures)
        out = bm.run_block(feed, run.accesses, run.resets, run.end, corrections=corrections)
    compare(run, out, failures)
    point = POINTS[args.test]
    if point is point_warmup:
        point(out, params, run, failures, feed)
    elif point is point_config_upset:
        point(out, params, run, failures, upsets)
    else:
        point(out, params, run, failures)

    reads = sum(1 for access in run.accesses if not access.write)
    print(f"check: {len(run.triggers)} triggers, {len(run.irq)} irq changes, {reads} reads and "
          f"{len(run.accesses) - reads} writes compared over {run.end} cycles and {len(out.passes)} bins")
    if failures.count:
        print(f"check: FAILED, {failures.count} mismatches")
        return 1
    print("check: all match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
