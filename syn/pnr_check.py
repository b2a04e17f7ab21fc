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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--logs", type=pathlib.Path, required=True, help="the flow's LOG_DIR")
    parser.add_argument("--results", type=pathlib.Path, required=True, help="the flow's RESULTS_DIR")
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
    # Slacks are the worst over the corners that the flow times (CORNERS)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
