#!/usr/bin/env python3
"""Chooses the runs of the coverage list from the per-test data of a make coverage run.

The runs are chosen by a greedy set cover weighted by processor time: each
step takes the run that reaches the most points not yet reached per processor
second, where a run of a testbench not yet chosen also pays that testbench's
Verilator build. When every line, branch and cover point of the data is
reached, chosen runs are dropped again, the costliest first, as long as every
cover point and bin stays reached and lines and branches stay at or above
--lines and --branches percent.

With --write, dv/tests/coverage_skip.list is written anew. A run of the CI list
that the data holds and that was not chosen gets a line that names the chosen
runs reaching what it reaches, or the lines and branches that only it reaches.
A run without data keeps its line of the list as it stood, or stays in the
coverage list if it had none.
"""

import argparse
import collections
import json
import pathlib
import sys
import types

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import coverage  # noqa: E402
import runtest  # noqa: E402

ROOT = coverage.ROOT
SKIP_LIST = ROOT / "dv" / "tests" / "coverage_skip.list"
CI_LIST = ROOT / "dv" / "tests" / "ci.list"
HEADER = """\
# Runs of the CI list that make coverage leaves out: name, seed, reason.
# The simulator still runs every one of them in make test.
# Written by dv/scripts/coverage_select.py (lines {lines:g} %, branches {branches:g} %, least
# saving {saving:g} s) from the per-test data of
# {data}.
# Runs that this data did not hold keep the reason they were given against the list of that
# time, and have not been checked against this one.
"""


def run_points(path):
    """The points of one run's data that it reached, and every point the data names."""
    lines, arms, covers, bins, bin_types = coverage.read_points(path)
    reached, named = set(), set()
    for source, counts in lines.items():
        for line, count in counts.items():
            named.add(("line", source, line))
            if count:
                reached.add(("line", source, line))
    for source, counts in arms.items():
        for arm, count in counts.items():
            named.add(("arm", source, arm))
            if count:
                reached.add(("arm", source, arm))
    for point, count in covers.items():
        named.add(("cover", point))
        if count:
            reached.add(("cover", point))
    for name, count in bins.items():
        if bin_types[name] in ("ignore", "illegal"):
            continue
        named.add(("bin", name))
        if count:
            reached.add(("bin", name))
    return reached, named


def build_key(name, seed):
    options = types.SimpleNamespace(build=ROOT / "build", random_init=True, netlist=None)
    return runtest.Test(name, seed, options).build_key


def load(build, rows):
    """Per-run data of the rows that have coverage data and a result in the build."""
    runs = {}
    builds = collections.defaultdict(float)
    for name, seed in rows:
        folder = build / "test" / name / str(seed)
        data, result = folder / "coverage.dat", folder / "result.json"
        if not data.is_file() or not result.is_file():
            continue
        coverage.check_data(data)
        record = json.loads(result.read_text())
        steps = record.get("steps", {})
        build_cpu = steps.get("build", {}).get("cpu", 0.0)
        key = build_key(name, seed)
        builds[key] = max(builds[key], build_cpu)
        reached, named = run_points(data)
        runs[(name, seed)] = {"cpu": record["cpu"] - build_cpu, "build": key,
                              "reached": reached, "named": named}
    return runs, builds


def tally(points, every):
    """Lines and branches reached, as percentages of every line and branch."""
    shares = []
    for kind in ("line", "arm"):
        total = sum(point[0] == kind for point in every)
        hit = sum(point[0] == kind for point in points)
        shares.append(100.0 * hit / total if total else 100.0)
    return shares


def functional(points):
    return {point for point in points if point[0] in ("cover", "bin")}


def sources(points):
    return {point[1] for point in points if point[0] in ("line", "arm")}


def choose(runs, builds, options, paid_before=frozenset()):
    every = set().union(*(run["named"] for run in runs.values()))
    wanted = set().union(*(run["reached"] for run in runs.values()))
    chosen, reached = [], set()

    def cost(key, paid):
        run = runs[key]
        return max(run["cpu"], 1.0) + (0.0 if run["build"] in paid else builds[run["build"]])

    # greedy cover of every point reached
    while reached != wanted:
        paid = {runs[key]["build"] for key in chosen} | paid_before
        best = max((key for key in runs if key not in chosen),
                   key=lambda key: (len(runs[key]["reached"] - reached) / cost(key, paid), key))
        chosen.append(best)
        reached |= runs[best]["reached"]

    # Drop runs again, costliest first. A run that alone reaches a line or branch goes only
    # if it saves --least-saving processor seconds, and every file of rtl/ in the data must
    # keep a run that builds it, since a file without one drops out of the report unseen.
    needed = functional(wanted)
    files = sources(every)
    for key in sorted(chosen, key=lambda key: -runs[key]["cpu"]):
        rest = [other for other in chosen if other != key]
        points = set().union(*(runs[other]["reached"] for other in rest))
        if runs[key]["reached"] <= points:
            chosen = rest
            continue
        paid = {runs[other]["build"] for other in rest} | paid_before
        saving = cost(key, paid)
        named = set().union(*(runs[other]["named"] for other in rest))
        shares = tally(points, every)
        if (needed <= points and files <= sources(named) and saving >= options.least_saving
                and shares[0] >= options.lines and shares[1] >= options.branches):
            chosen = rest
    return chosen, every, wanted


def reaching(key, chosen, runs):
    """A few chosen runs that together reach what the run reaches, and what none reaches."""
    left = set(runs[key]["reached"])
    names = []
    while left:
        best = max(chosen, key=lambda other: (len(runs[other]["reached"] & left), other))
        gained = runs[best]["reached"] & left
        if not gained:
            break
        names.append(best)
        left -= gained
    return names, left


def describe_lost(points):
    """Lines and branches as file:line lists."""
    parts = []
    for kind, label in (("line", "line"), ("arm", "branch")):
        where = collections.defaultdict(set)
        for point in points:
            if point[0] == kind:
                where[point[1]].add(point[2] if kind == "line" else point[2][0])
        if where:
            spots = ", ".join(f"{pathlib.Path(source).name} {','.join(map(str, sorted(numbers)))}"
                              for source, numbers in sorted(where.items()))
            count = sum(point[0] == kind for point in points)
            plural = "" if count == 1 else ("es" if kind == "arm" else "s")
            parts.append(f"{count} {label}{plural} ({spots})")
    return " and ".join(parts)


def run_names(keys):
    names = [f"{name} {seed}" for name, seed in keys]
    return names[0] if len(names) == 1 else ", ".join(names[:-1]) + " and " + names[-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", type=pathlib.Path, required=True, help="build folder of a make coverage run")
    parser.add_argument("--list", type=pathlib.Path, default=CI_LIST, help="the CI list")
    parser.add_argument("--lines", type=float, default=99.0, help="least line coverage to keep, in percent")
    parser.add_argument("--branches", type=float, default=98.0, help="least branch coverage to keep, in percent")
    parser.add_argument("--least-saving", type=float, default=120.0,
                        help="processor seconds that leaving out a run must save to lose what it alone reaches")
    parser.add_argument("--data-name", default="", help="how the written list names the run of the data")
    parser.add_argument("--write", action="store_true", help="write dv/tests/coverage_skip.list")
    options = parser.parse_args()

    rows = coverage.listed_tests(options.list)
    runs, builds = load(options.build.resolve(), rows)
    if not runs:
        print(f"no coverage data in {options.build}")
        return 1
    previous = {}
    if SKIP_LIST.is_file():
        for line in SKIP_LIST.read_text().splitlines():
            words = line.split(None, 2)
            if len(words) == 3 and not line.startswith("#"):
                previous[(words[0], int(words[1]))] = words[2]
    # runs that stay in the coverage list without data still pay their builds
    kept = [key for key in rows if key not in runs and key not in previous]
    paid_before = {build_key(*key) for key in kept}
    chosen, every, wanted = choose(runs, builds, options, paid_before)
    reached = set().union(*(runs[key]["reached"] for key in chosen))
    if functional(wanted) - reached:
        print("a cover point of the data is left unreached")
        return 1

    full, kept = tally(wanted, every), tally(reached, every)
    paid = {runs[key]["build"] for key in chosen} | (paid_before & set(builds))
    run_cpu = sum(runs[key]["cpu"] for key in chosen)
    build_cpu = sum(builds[key] for key in paid)
    all_cpu = sum(run["cpu"] for run in runs.values()) + sum(builds.values())
    print(f"{len(runs)} runs with data: lines {full[0]:.2f} %, branches {full[1]:.2f} %, "
          f"{len(functional(wanted))} cover points and bins, {all_cpu / 60:.1f} processor min")
    print(f"{len(chosen)} chosen: lines {kept[0]:.2f} %, branches {kept[1]:.2f} %, "
          f"{len(functional(reached))} cover points and bins, {(run_cpu + build_cpu) / 60:.1f} processor min "
          f"({build_cpu / 60:.1f} of them in {len(paid)} builds)")
    for key in sorted(chosen, key=lambda key: -runs[key]["cpu"]):
        print(f"  {key[0]} {key[1]}: {runs[key]['cpu']:.0f} s, build {runs[key]['build']}")

    # reasons of the runs left out
    reasons = {}
    for key in runs:
        if key in chosen:
            continue
        names, left = reaching(key, chosen, runs)
        if runs[key]["build"] in paid:
            spent = f"takes {runs[key]['cpu']:.0f} processor s"
        else:
            spent = f"takes {runs[key]['cpu'] + builds[runs[key]['build']]:.0f} processor s with its build"
        if left and names:
            reasons[key] = (f"alone reaches {describe_lost(left)} and {spent}, "
                            f"and the rest of what it reaches is reached by {run_names(names)}")
        elif left:
            reasons[key] = f"alone reaches {describe_lost(left)} and {spent}"
        else:
            reasons[key] = f"every line, branch and cover point it reaches is reached by {run_names(names)}"
    for key, reason in reasons.items():
        print(f"left out {key[0]} {key[1]}: {reason}")
    if not options.write:
        return 0

    text = HEADER.format(lines=options.lines, branches=options.branches, saving=options.least_saving,
                         data=options.data_name or str(options.build))
    for key in rows:
        if key in reasons:
            text += f"{key[0]} {key[1]} {reasons[key]}\n"
        elif key not in runs and key in previous:
            text += f"{key[0]} {key[1]} {previous[key]}\n"
        elif key not in runs:
            print(f"kept without data: {key[0]} {key[1]}")
    SKIP_LIST.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
