#!/usr/bin/env python3
"""Merges the Verilator coverage of a test run and reports line and branch coverage of rtl/.

A point counts as reached when any instance of its module reached it in any
test. Lines are those inside the spans of the line and branch points, and
branches are the arms of every if, else if, case and ?: point.

Every cover property of rtl/, dv/tb/ and dv/burst/ and every covergroup bin must be
reached, unless dv/tests/coverage_unreached.list names it with a reason. A
listed point that was reached after all, a listed name that matches no point
and a hit illegal bin fail the run too.

Code between a coverage_off and a coverage_on pragma leaves no point at all, so
every such span is listed in the report with its reason, the comment line
directly above the coverage_off. A span without a reason, or a pragma without
its partner, fails the run.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
POINT = re.compile(r"C '(.*)' (\d+)")
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
PRAGMA = re.compile(r"(?://|/\*)\s*verilator\s+coverage_(off|on|block_off)\b")
CONFIG_RULE = re.compile(r"\s*coverage_off\b")
COVER_DIRS = ("rtl", "dv/tb", "dv/burst")
UNREACHED = ROOT / "dv" / "tests" / "coverage_unreached.list"


def listed_tests(path):
    """The (name, seed) rows of a test list."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2 or not words[1].isdigit():
            raise ValueError(f"{path}:{number}: expected 'name seed'")
        rows.append((words[0], int(words[1])))
    return rows


def unreached_list(path):
    """Points allowed to stay unreached, as {name: reason}."""
    allowed = {}
    if not path.is_file():
        return allowed
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split(None, 1) if not line.startswith("#") else []
        if not words:
            continue
        if len(words) != 2:
            raise ValueError(f"{path}:{number}: expected 'point reason'")
        if words[0] in allowed:
            raise ValueError(f"{path}:{number}: {words[0]} is listed twice")
        allowed[words[0]] = words[1].strip()
    return allowed


def span_lines(span):
    """Source lines of a span such as 113-115,118."""
    if not span:
        return []
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def reason_above(lines, index):
    """The comment line just above line index, or None."""
    if index == 0:
        return None
    above = lines[index - 1].strip()
    if not above.startswith("//") or PRAGMA.search(above):
        return None
    return above[2:].strip() or None


def exclusions():
    """Spans of rtl/ that coverage skips, as (source, first, last, reason)."""
    spans = []
    for path in sorted((ROOT / "rtl").rglob("*")):
        if path.suffix not in (".sv", ".svh", ".v", ".vlt"):
            continue
        source = str(path.relative_to(ROOT))
        lines = path.read_text().splitlines()
        opened = None
        for index, line in enumerate(lines):
            # A configuration file names its span in the rule itself
            if path.suffix == ".vlt" and CONFIG_RULE.match(line):
                reason = reason_above(lines, index)
                if reason is None:
                    raise ValueError(f"{source}:{index + 1}: coverage_off without a reason above it")
                spans.append((source, index + 1, index + 1, f"{reason} [{line.strip()}]"))
                continue
            match = PRAGMA.search(line)
            if not match:
                continue
            if match.group(1) == "block_off":
                # Skips the rest of its block, so it has no partner
                reason = reason_above(lines, index)
                if reason is None:
                    raise ValueError(f"{source}:{index + 1}: coverage_block_off without a reason above it")
                spans.append((source, index + 1, index + 1, f"{reason} [rest of the block]"))
            elif match.group(1) == "off":
                if opened is not None:
                    raise ValueError(f"{source}:{index + 1}: coverage_off inside the span "
                                     f"opened at line {opened[0] + 1}")
                reason = reason_above(lines, index)
                if reason is None:
                    raise ValueError(f"{source}:{index + 1}: coverage_off without a reason above it")
                opened = (index, reason)
            else:
                if opened is None:
                    raise ValueError(f"{source}:{index + 1}: coverage_on without a coverage_off")
                spans.append((source, opened[0] + 2, index, opened[1]))
                opened = None
        if opened is not None:
            raise ValueError(f"{source}:{opened[0] + 1}: coverage_off never turned back on")
    return spans


def check_data(path):
    """A test's own coverage file must hold points and nothing unreadable."""
    records = path.read_text(errors="replace").splitlines()
    if not records or not records[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: no coverage header")
    for number, record in enumerate(records[1:], 2):
        if record.strip() and not POINT.fullmatch(record):
            raise ValueError(f"{path}:{number}: cannot parse '{record[:120]}'")
    if len(records) < 2:
        raise ValueError(f"{path}: no coverage point")


def read_points(merged):
    """Hit counts of the rtl/ lines and branches summed over instances, of the cover properties
    of rtl/, dv/tb/ and dv/burst/ by name, and of the covergroup bins by covergroup, coverpoint and bin."""
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    arms = collections.defaultdict(lambda: collections.defaultdict(int))
    covers = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    bin_types = {}
    for number, record in enumerate(merged.read_text().splitlines(), 1):
        if not record.strip() or record.startswith("#"):
            continue
        match = POINT.fullmatch(record)
        fields = dict(FIELD.findall(match.group(1))) if match else {}
        if not match or not {"f", "l", "n", "page"} <= fields.keys():
            raise ValueError(f"{merged}:{number}: cannot parse '{record[:120]}'")
        count = int(match.group(2))
        kind = fields["page"].split("/")[0]
        if kind == "v_covergroup":
            if "h" not in fields:
                raise ValueError(f"{merged}:{number}: covergroup bin without a name")
            bins[fields["h"]] += count
            bin_types[fields["h"]] = fields.get("bin_type", "")
            continue
        if "o" not in fields:
            raise ValueError(f"{merged}:{number}: cannot parse '{record[:120]}'")
        path = pathlib.Path(fields["f"]).resolve()
        if kind == "v_user" and any(path.is_relative_to(ROOT / folder) for folder in COVER_DIRS):
            covers[(str(path.relative_to(ROOT)), int(fields["l"]), fields["o"])] += count
            continue
        if not path.is_relative_to(ROOT / "rtl"):
            continue
        source = str(path.relative_to(ROOT))
        if kind not in ("v_line", "v_branch"):
            raise ValueError(f"{merged}:{number}: unexpected coverage kind {kind}")
        for line in span_lines(fields.get("S", "")):
            lines[source][line] += count
        if fields["o"] in ARMS:
            arms[source][(int(fields["l"]), int(fields["n"]), fields["o"])] += count
    return lines, arms, covers, bins, bin_types


def functional_report(covers, bins, bin_types, allowed):
    """Prints every cover property and bin that was not reached, and the totals of each
    covergroup. Returns the points reached, the points counted and the faults found."""
    faults = []
    # A cover property goes by its name, or by file, line and name where two share it
    names = collections.Counter(name for _, _, name in covers)
    labels = {point: point[2] if names[point[2]] == 1 else f"{point[0]}:{point[1]}:{point[2]}"
              for point in covers}
    points = {labels[point]: count for point, count in covers.items()}
    groups = collections.defaultdict(lambda: [0, 0])
    for name, count in sorted(bins.items()):
        kind = bin_types[name]
        if kind == "illegal" and count:
            faults.append(f"illegal bin {name} hit {count} times")
        if kind in ("ignore", "illegal"):
            continue
        points[name] = count
        group = groups[name.split(".", 1)[0]]
        group[0] += count > 0
        group[1] += 1
    for group, (hit, total) in sorted(groups.items()):
        print(f"covergroup {group}: {hit}/{total} bins")
    for point, count in sorted(covers.items()):
        if count == 0:
            name = labels[point]
            where = f"cover property {name} ({point[0]}:{point[1]})"
            print(f"{where} not reached: {allowed[name]}" if name in allowed else f"{where} never reached")
    for name, count in sorted(bins.items()):
        if name in points and count == 0:
            print(f"bin {name} not reached: {allowed[name]}" if name in allowed else f"bin {name} never reached")
    for name, count in points.items():
        if count == 0 and name not in allowed:
            faults.append(f"{name} never reached")
    for name in allowed:
        if name not in points:
            faults.append(f"the unreached list names {name}, which is no cover point")
        elif points[name]:
            faults.append(f"the unreached list names {name}, which was reached")
    reached = sum(count > 0 for count in points.values())
    return reached, len(points), faults


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", type=pathlib.Path, required=True, help="build folder of the run")
    parser.add_argument("--list", type=pathlib.Path, default=ROOT / "dv" / "tests" / "ci.list",
                        help="test list of the run, every test of which must have left its data")
    parser.add_argument("--min", type=float, default=90.0, help="least line and branch coverage, in percent")
    parser.add_argument("--unreached", type=pathlib.Path, default=UNREACHED,
                        help="cover points and bins allowed to stay unreached, with their reasons")
    options = parser.parse_args()

    try:
        excluded = exclusions()
    except (OSError, ValueError) as error:
        print(f"coverage exclusion: {error}")
        return 1
    try:
        allowed = unreached_list(options.unreached)
    except (OSError, ValueError) as error:
        print(error)
        return 1

    try:
        tests = listed_tests(options.list)
    except (OSError, ValueError) as error:
        print(f"cannot read the test list: {error}")
        return 1
    data = [options.build / "test" / name / str(seed) / "coverage.dat" for name, seed in tests]
    missing = [path for path in data if not path.is_file()]
    for path in missing:
        print(f"no coverage data at {path}")
    if not data or missing:
        return 1

    try:
        for path in data:
            check_data(path)
    except (OSError, ValueError) as error:
        print(error)
        return 1

    merged = options.build / "coverage.dat"
    annotated = options.build / "annotated"
    commands = (
        ["verilator_coverage", "--write", str(merged)] + [str(path) for path in data],
        ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
    )
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True, check=False)
        if result.returncode != 0:
            print(f"{' '.join(command[:2])} failed: {result.stdout}{result.stderr}")
            return 1

    try:
        lines, arms, covers, bins, bin_types = read_points(merged)
    except (OSError, ValueError) as error:
        print(error)
        return 1
    if not lines:
        print("the coverage data holds no file of rtl/")
        return 1
    if not bins or not covers:
        print("the coverage data holds no covergroup bin or no cover property")
        return 1

    # per file, then the whole of rtl/
    print(f"{'file':30} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    totals = [0, 0, 0, 0]
    for source in sorted(lines):
        tally = (sum(count > 0 for count in lines[source].values()), len(lines[source]),
                 sum(count > 0 for count in arms[source].values()), len(arms[source]))
        below = min(share(*tally[:2]), share(*tally[2:])) < options.min
        print(f"{source:30} {tally[0]:7}/{tally[1]:<7} {share(*tally[:2]):6.1f} "
              f"{tally[2]:7}/{tally[3]:<7} {share(*tally[2:]):6.1f}{'  below' if below else ''}")
        totals = [total + part for total, part in zip(totals, tally)]
    for source, first, last, reason in excluded:
        where = f"{source}:{first}" if first == last else f"{source}:{first}-{last}"
        print(f"excluded {where}: {reason}")
    reached, counted, faults = functional_report(covers, bins, bin_types, allowed)
    for fault in faults:
        print(f"functional coverage: {fault}")
    line_share, branch_share = share(*totals[:2]), share(*totals[2:])
    print(f"line coverage {line_share:.1f} % ({totals[0]}/{totals[1]}), "
          f"branch coverage {branch_share:.1f} % ({totals[2]}/{totals[3]}), least {options.min:g} %, "
          f"cover points and bins {reached}/{counted} reached ({len(allowed)} listed as unreached), "
          f"excluded spans {len(excluded)}, annotated sources in {annotated}")
    return 0 if min(line_share, branch_share) >= options.min and not faults else 1


if __name__ == "__main__":
    sys.exit(main())
