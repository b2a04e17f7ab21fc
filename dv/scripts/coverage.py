#!/usr/bin/env python3
"""Merges the Verilator coverage of a test run and reports line and branch coverage of rtl/."""

import argparse
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, required=True, help="build folder of the run")
    parser.add_argument("--min", type=float, default=90.0, help="least line and branch coverage, in percent")
    options = parser.parse_args()

    data = sorted(str(path) for path in (options.build / "test").glob("*/*/coverage.dat"))
    if not data:
        print(f"no coverage data under {options.build / 'test'}")
        return 1
    info = options.build / "coverage.info"
    subprocess.run(["verilator_coverage", "--write", str(options.build / "coverage.dat")] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(options.build / "coverage.dat")],
                   check=True)

    # lcov records: SF starts a file, DA is a line with its count, BRF and BRH count
    # the branches found and hit
    totals = {}
    source = None
    for record in info.read_text().splitlines():
        kind, _, value = record.partition(":")
        if kind == "SF":
            path = pathlib.Path(value).resolve()
            source = str(path.relative_to(ROOT)) if path.is_relative_to(ROOT / "rtl") else None
        elif source and kind == "DA":
            lines, _ = totals.setdefault(source, ([0, 0], [0, 0]))
            lines[0] += value.split(",")[1] != "0"
            lines[1] += 1
        elif source and kind in ("BRF", "BRH"):
            _, branches = totals.setdefault(source, ([0, 0], [0, 0]))
            branches[1 if kind == "BRF" else 0] += int(value)

    if not totals:
        print("the coverage data holds no file of rtl/")
        return 1
    print(f"{'file':36} {'lines':>16} {'branches':>16}")
    all_lines = [0, 0]
    all_branches = [0, 0]
    for source, (lines, branches) in sorted(totals.items()):
        print(f"{source:36} {lines[0]:7}/{lines[1]:<8} {branches[0]:7}/{branches[1]:<8}")
        for total, tally in ((all_lines, lines), (all_branches, branches)):
            total[0] += tally[0]
            total[1] += tally[1]
    line_share = 100.0 * all_lines[0] / max(all_lines[1], 1)
    branch_share = 100.0 * all_branches[0] / max(all_branches[1], 1)
    print(f"line coverage {line_share:.1f} % ({all_lines[0]}/{all_lines[1]}), "
          f"branch coverage {branch_share:.1f} % ({all_branches[0]}/{all_branches[1]}), least {options.min:g} %")
    return 0 if min(line_share, branch_share) >= options.min else 1


if __name__ == "__main__":
    sys.exit(main())
