#!/usr/bin/env python3
"""Sign-off checks of a finished layout: routing, router DRC and slack at every corner."""

import argparse
import json
import pathlib
import re
import sys


def load_metrics(log_dir, stage):
    path = log_dir / f"{stage}.json"
    if not path.is_file():
        raise FileNotFoundError(f"{path} not found")
    return json.loads(path.read_text())


def metric(metrics, key):
    if key not in metrics:
        raise KeyError(f"metric {key} not reported")
    return float(metrics[key])


def unrouted_nets(def_path):
    """Nets of two or more connections that carry no routing in the DEF."""
    unrouted = []
    in_nets = False
    statement = []
    with open(def_path) as handle:
        for line in handle:
            stripped = line.strip()
            if stripped.startswith("NETS "):
                in_nets = True
                continue
            if stripped.startswith("END NETS"):
                break
            if not in_nets:
                continue
            statement.append(stripped)
            if stripped.endswith(";"):
                text = " ".join(statement)
                statement = []
                name = text.split()[1]
                connections = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", text.split("+", 1)[0]))
                if connections >= 2 and "ROUTED" not in text:
                    unrouted.append(name)
    if not in_nets:
        raise ValueError(f"{def_path} has no NETS section")
    return unrouted


CORNER_LINE = re.compile(r"corner (\S+) (max|min)$")
GROUP_LINE = re.compile(r"(\S+)\s+(-?\d+(?:\.\d+)?)$")


def corner_slacks(report_path, corners):
    """Worst slack by (corner, delay) from the slack tables of corner_slack.tcl."""
    if not report_path.is_file():
        raise FileNotFoundError(f"{report_path} not found")
    slacks = {}
    key = None
    for number, line in enumerate(report_path.read_text().splitlines(), start=1):
        stripped = line.strip()
        if not stripped or set(stripped) == {"-"} or stripped.split() == ["Group", "Slack"]:
            continue
        corner = CORNER_LINE.match(stripped)
        group = GROUP_LINE.match(stripped)
        if corner:
            key = (corner.group(1), corner.group(2))
            if key in slacks:
                raise ValueError(f"{report_path}:{number}: {stripped} given twice")
            slacks[key] = None
        elif group and key is not None:
            value = float(group.group(2))
            slacks[key] = value if slacks[key] is None else min(slacks[key], value)
        else:
            raise ValueError(f"{report_path}:{number}: unparsed line: {stripped}")
    for corner in corners:
        for delay in ("max", "min"):
            if slacks.get((corner, delay)) is None:
                raise ValueError(f"{report_path}: no {delay} slack for corner {corner}")
    return slacks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--logs", type=pathlib.Path, required=True, help="the flow's LOG_DIR")
    parser.add_argument("--results", type=pathlib.Path, required=True, help="the flow's RESULTS_DIR")
    parser.add_argument("--reports", type=pathlib.Path, required=True, help="the flow's REPORTS_DIR")
    parser.add_argument("--corners", nargs="+", required=True, help="corners that must be timed")
    options = parser.parse_args()

    failures = []
    try:
        route = load_metrics(options.logs, "5_2_route")
        global_route = load_metrics(options.logs, "5_1_grt")
        final = load_metrics(options.logs, "6_report")
        checks = [
            ("global route errors", metric(global_route, "globalroute__flow__errors__count"), "== 0"),
            ("detailed route errors", metric(route, "detailedroute__flow__errors__count"), "== 0"),
            ("router DRC violations", metric(route, "detailedroute__route__drc_errors"), "== 0"),
            ("worst setup slack (ps)", metric(final, "finish__timing__setup__ws"), ">= 0"),
            ("worst hold slack (ps)", metric(final, "finish__timing__hold__ws"), ">= 0"),
        ]
        slacks = corner_slacks(options.reports / "6_corner_slack.rpt", options.corners)
        for corner in options.corners:
            checks.append((f"setup slack {corner} (ps)", slacks[(corner, "max")], ">= 0"))
            checks.append((f"hold slack {corner} (ps)", slacks[(corner, "min")], ">= 0"))
        unrouted = unrouted_nets(options.results / "6_final.def")
    except (OSError, KeyError, ValueError) as error:
        print(f"FAIL layout checks: {error}")
        return 1

    for name, value, rule in checks:
        ok = value == 0 if rule == "== 0" else value >= 0
        print(f"{'PASS' if ok else 'FAIL'} {name:26} {value:g}")
        if not ok:
            failures.append(name)
    print(f"{'PASS' if not unrouted else 'FAIL'} {'unrouted nets':26} {len(unrouted)}")
    if unrouted:
        print("  " + " ".join(unrouted[:20]))
        failures.append("unrouted nets")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
