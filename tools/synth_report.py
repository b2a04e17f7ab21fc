#!/usr/bin/env python3
"""Prints area and setup slack from the reports of a gatesyn run; fails if any is missing."""

import argparse
import pathlib
import re
import sys

AREA_BUDGET_UM2 = 200_000.0


def fail(message):
    print(f"synth_report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} not found")
    return path.read_text()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=pathlib.Path, required=True, help="SYN_OUT of the run")
    parser.add_argument("--log", type=pathlib.Path, required=True, help="the run's standard error")
    parser.add_argument("--macros", default="fakeram", help="prefix of the macro cells")
    options = parser.parse_args()

    log = read(options.log)
    results = read(options.dir / "results.rpt")
    cells = read(options.dir / "cells.rpt")

    # Constraints that did not apply are only warnings to gatesyn
    sdc_failures = [line for line in log.splitlines() if "[SDC-" in line and line.startswith(("Warning", "ERROR"))]
    if sdc_failures:
        fail("constraints were not all applied:\n" + "\n".join(sdc_failures))

    total = re.search(r"^area\s+([\d.]+)\s*$", results, re.MULTILINE)
    ideal = re.search(r"^worst slack\s+(-?[\d.]+|none)\s*$", results, re.MULTILINE)
    if not total or not ideal:
        fail(f"no area or worst slack in {options.dir / 'results.rpt'}")
    if ideal.group(1) == "none":
        fail("no path was timed")

    macro_area = 0.0
    macro_count = 0
    for match in re.finditer(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)\s*$", cells, re.MULTILINE):
        if match.group(3).startswith(options.macros):
            macro_count += int(match.group(1))
            macro_area += float(match.group(2))
    cell_total = re.search(r"^\s+(\d+)\s+([\d.]+)\s+cells\s*$", cells, re.MULTILINE)
    if not cell_total:
        fail(f"no cell total in {options.dir / 'cells.rpt'}")

    estimate = re.search(
        r"\[FLOW-040\] (\d+) cells, .*the clock of ([\d.]+) ps is (met with ([\d.]+) ps to spare|missed by ([\d.]+) ps)",
        log)
    if not estimate:
        fail(f"no FLOW-040 note in {options.log}")
    if estimate.group(4) is not None:
        estimated_slack = float(estimate.group(4))
    else:
        estimated_slack = -float(estimate.group(5))

    area = float(total.group(1))
    logic_area = area - macro_area
    print(f"cells        {int(cell_total.group(1)) - macro_count} standard cells, {macro_count} macros")
    print(f"area         {logic_area:,.0f} um2 logic + {macro_area:,.0f} um2 macros = {area:,.0f} um2 "
          f"({area / 1e6:.4f} mm2, {'within' if area <= AREA_BUDGET_UM2 else 'OVER'} the 0.2 mm2 budget)")
    print(f"setup slack  {estimated_slack:.0f} ps by the layout estimate, clock {estimate.group(2)} ps "
          f"({'met' if estimated_slack >= 0 else 'MISSED'})")
    print(f"             {float(ideal.group(1)):.0f} ps with ideal clocks and fan-out wires, before repair")


if __name__ == "__main__":
    main()
