#!/usr/bin/env python3
"""Draws one-line RTL mutants across the units and appends them to mutants.csv.

Lines are drawn with shuf from a random source made from a fixed seed, half
of them in control logic. Each line gets one fault from a fixed list of
operators, picked the same way among those that apply to it. Rows are only
ever appended, and a line that the table already holds is not drawn again.
"""

import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "seed"]

# Sub-modules are tested by the testbench of the unit they belong to
PARENT_UNIT = {
    "frame_align": "lane_in", "shaper_delay": "shaper", "shaper_fast": "shaper", "pulse": "trigger",
    "secded_enc": "evbuf", "secded_dec": "evbuf", "sched_admit": "sched", "sched_poll": "sched",
    "sched_fifo": "sched", "ctrl_config": "ctrl", "cfd_divide": "cfd", "pair": "pairveto",
    "spectra_lane": "spectra", "spectra_bin": "spectra", "spectra_readout": "spectra",
    "burst_ctrl_config": "burst_ctrl", "sched_credit": "sched", "snap_capture": "snap",
    "snap_decide": "snap", "snap_record": "snap", "snap_window": "snap", "snap_flag": "snap",
    "snap_readout": "snap",
}

# The burst trigger's units share the block's testbench, so each is tested by the block test
# aimed at it
BLOCK_TESTS = {
    "burst": "burst_short", "burst_count": "burst_bin_boundary", "burst_windows": "burst_long",
    "burst_background": "burst_restart_in_holdoff", "burst_test": "burst_retrigger",
    "burst_ctrl": "burst_commit",
}

# Wrappers and shared definitions hold no unit logic
EXCLUDED = {"hdq_pkg.sv", "hdq_burst_pkg.sv", "hdq_ram_sp.sv", "hdq_sync.sv", "hdq_rst_sync.sv"}
SKIPPED_LINE = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|localparam|parameter|typedef|import|module|endmodule|"
    r"function|endfunction|task|endtask|genvar|`|\.\w+\s*\(|\)|\);)|\bif\s*\(\s*!\s*rst_n\w*\s*\)")
CHECKS = re.compile(r"assert|assume|cover|property|sequence|\$(error|fatal|display|warning|info)")
CHECK_BLOCK = re.compile(r"^\s*`(ifndef\s+SYNTHESIS|ifdef\s+FORMAL)\b")
# An elaboration check: a generate block that holds only an error message
ELABORATION_CHECK = re.compile(r"^\s*(if|for)\s*\(")
ELABORATION_END = re.compile(r"\bbegin\s*:\s*\w+\s*$")
DECLARATION = re.compile(r"^\s*(localparam|parameter)\b")
CONTROL_WORDS = {
    "state", "count", "counter", "cnt", "valid", "ready", "grant", "req", "request", "busy", "pending",
    "enable", "en", "full", "empty", "ptr", "head", "tail", "credit", "sel", "select", "done", "start",
    "lock", "locked", "commit", "flush", "wrap", "timer", "stall", "last", "first", "tick", "hold",
    "dead", "push", "pop", "phase", "slot", "fire", "ce", "we", "ack", "idle", "armed", "open", "close",
    "mode", "stop", "clear", "load", "index", "next",
}
ENABLE_WORDS = {
    "en", "enable", "valid", "ready", "we", "ce", "wr", "rd", "write", "read", "push", "pop", "req",
    "grant", "load", "clear", "start", "fire", "go", "ack",
}
# An operand starts at a word boundary that is no literal's base ('d, 'b) or cast
OPERAND = r"(?<![\w'])!?[A-Za-z_][\w.]*(?:\[[^\]]*\])*"
TERM_END = r"(?=\s*(?:\)|;|&&|\|\||\?|$))"
ASSIGNMENT = re.compile(r"^(?:assign\s+)?(\w+)(?:\[[^\]]*\])*\s*(<=|=)\s*(.+);$")


def words_of(code):
    """Identifier parts, split at underscores."""
    return {part.lower() for name in re.findall(r"[A-Za-z_]\w*", code) for part in name.split("_") if part}


def is_control(code):
    return bool(re.search(r"\bif\s*\(|\bcase\b|\?", code)) or bool(words_of(code) & CONTROL_WORDS)


def condition_span(code):
    """Start and end of the condition inside the first 'if (...)'."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def invert_condition(code):
    span = condition_span(code)
    if not span:
        return None
    start, end = span
    return f"{code[:start]}!({code[start:end]}){code[end:]}"


def swap_equality(code):
    for old, new in ((" == ", " != "), (" != ", " == ")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def relax_compare(code):
    for old, new in ((" < ", " <= "), (" > ", " >= "), (" >= ", " > ")):
        if old in code:
            return code.replace(old, new, 1)
    span = condition_span(code)
    if span and " <= " in code[span[0]:span[1]]:
        start, end = span
        return code[:start] + code[start:end].replace(" <= ", " < ", 1) + code[end:]
    return None


def off_by_one(code):
    match = re.search(r"(\d+)'d(\d+)", code)
    if match:
        width, value = int(match.group(1)), int(match.group(2))
        changed = value + 1 if value + 1 < (1 << width) else value - 1
        return f"{code[:match.start()]}{width}'d{changed}{code[match.end():]}"
    match = re.search(r"(?<=[\s(+\-*])(\d+)(?=[\s);,])", code)
    if match and not re.search(r"\[[^\]]*$", code[:match.start()]):
        return f"{code[:match.start()]}{int(match.group(1)) + 1}{code[match.end():]}"
    return None


def drop_term(code):
    match = re.search(rf" (&&|\|\||&|\||\+) ({OPERAND}){TERM_END}", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


def swap_operands(code):
    match = re.search(rf"({OPERAND}) (-|<|>) ({OPERAND})", code)
    if not match or match.group(1) == match.group(3):
        return None
    left, operator, right = match.groups()
    return f"{code[:match.start()]}{right} {operator} {left}{code[match.end():]}"


def stuck_enable(code):
    match = ASSIGNMENT.match(code.strip())
    if not match or not words_of(match.group(1)) & ENABLE_WORDS:
        return None
    if re.fullmatch(r"'[01]|\d*'[bdh][0-9a-fA-F_]+", match.group(3).strip()):
        return None
    indent = code[: len(code) - len(code.lstrip())]
    return f"{indent}{code.strip()[: match.start(3)]}'0;"


def swap_logic(code):
    for old, new in ((" && ", " || "), (" || ", " && "), (" & ", " | "), (" | ", " & ")):
        if old in code:
            return code.replace(old, new, 1)
    return None


def swap_add(code):
    for old, new in ((" + ", " - "), (" - ", " + ")):
        if old in code:
            return code.replace(old, new, 1)
    return None


OPERATORS = {
    "invert condition": invert_condition,
    "swap == and !=": swap_equality,
    "< to <=": relax_compare,
    "off-by-one constant": off_by_one,
    "drop a term": drop_term,
    "swap operands": swap_operands,
    "stuck-at enable": stuck_enable,
    "swap and/or": swap_logic,
    "swap +/-": swap_add,
}


def elaboration_checks(codes):
    """Line numbers of generate headers whose block opens with an error message, and of the
    later lines of declarations that span several lines."""
    skipped = set()
    for index, code in enumerate(codes):
        if DECLARATION.match(code):
            end = index
            while not codes[end].rstrip().endswith(";") and end + 1 < len(codes):
                end += 1
                skipped.add(end + 1)
        if not ELABORATION_END.search(code):
            continue
        body = next((later.strip() for later in codes[index + 1:] if later.strip()), "")
        if not re.match(r"\$(error|fatal)\b", body):
            continue
        start = index
        while start > 0 and not ELABORATION_CHECK.match(codes[start]):
            start -= 1
        skipped.update(range(start + 1, index + 2))
    return skipped


def candidates(files):
    """(unit, file, line number, code, kind) for lines that some operator changes."""
    found = []
    for path in files:
        unit = path.stem.removeprefix("hdq_")
        codes = [line.split("//", 1)[0].rstrip() for line in path.read_text().splitlines()]
        skipped = elaboration_checks(codes)
        # Depth of nested conditionals inside a block of checks
        check_depth = 0
        # Inside a check statement that spans several lines
        in_check = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            code = line.split("//", 1)[0].rstrip()
            if in_check:
                in_check = not code.endswith(";")
                continue
            if check_depth:
                if re.match(r"^\s*`if(n)?def\b", code):
                    check_depth += 1
                elif re.match(r"^\s*`endif\b", code):
                    check_depth -= 1
                continue
            if CHECK_BLOCK.match(code):
                check_depth = 1
                continue
            if CHECKS.search(code):
                in_check = not code.endswith(";")
                continue
            if not code.strip() or SKIPPED_LINE.search(code) or number in skipped:
                continue
            if any(operator(code) for operator in OPERATORS.values()):
                kind = "control" if is_control(code) else "data"
                found.append((unit, str(path.relative_to(ROOT)), number, code, kind))
    return found


def random_source(seed, label, path):
    """A fixed stream of bytes for shuf, the same on every machine."""
    blocks = [hashlib.sha256(f"{seed}:{label}:{index}".encode()).digest() for index in range(8192)]
    path.write_bytes(b"".join(blocks))
    return path


def shuffled(items, seed, label, work):
    source = random_source(seed, label, work / "random_source")
    text = "".join(f"{item}\n" for item in items)
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def spread(lines, count):
    """Takes lines from the units in turn, in their drawn order."""
    by_unit = {}
    for line in lines:
        by_unit.setdefault(line[0], []).append(line)
    picked = []
    while len(picked) < count and any(by_unit.values()):
        for unit in list(by_unit):
            if by_unit[unit] and len(picked) < count:
                picked.append(by_unit[unit].pop(0))
    return picked


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2026, help="seed of the random source")
    parser.add_argument("--default-test", help="test for units without a unit test of their own")
    parser.add_argument("--test-seed", type=int, default=1)
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--rtl", type=pathlib.Path, default=ROOT / "rtl")
    parser.add_argument("--work", type=pathlib.Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--files", nargs="+", help="draw only from these RTL files (by name)")
    parser.add_argument("--match", help="draw only lines whose code matches this regular expression")
    options = parser.parse_args()
    options.work.mkdir(parents=True, exist_ok=True)
    options.rtl = options.rtl.resolve()

    existing = []
    if options.table.is_file():
        with open(options.table, newline="") as handle:
            existing = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    taken = {(row["file"], int(row["line"])) for row in existing}
    files = sorted(path for path in options.rtl.glob("hdq_*.sv") if path.name not in EXCLUDED)
    if options.files:
        wanted = {pathlib.Path(name).name for name in options.files}
        unknown = wanted - {path.name for path in files}
        if unknown:
            print(f"no unit file {', '.join(sorted(unknown))} in {options.rtl}", file=sys.stderr)
            return 1
        files = [path for path in files if path.name in wanted]
    pool = [item for item in candidates(files) if (item[1], item[2]) not in taken]
    if options.match:
        pool = [item for item in pool if re.search(options.match, item[3])]

    keys = {f"{item[1]}:{item[2]}": item for item in pool}
    control = [keys[key] for key in shuffled([k for k, v in keys.items() if v[4] == "control"],
                                              options.seed, "control", options.work)]
    data = [keys[key] for key in shuffled([k for k, v in keys.items() if v[4] == "data"],
                                           options.seed, "data", options.work)]
    control_count = min(options.count // 2, len(control))
    chosen = spread(control, control_count)
    chosen += spread(data, min(options.count - control_count, len(data)))
    if len(chosen) < options.count:
        chosen += spread([item for item in control if item not in chosen], options.count - len(chosen))
    if len(chosen) < options.count:
        print(f"only {len(chosen)} lines can be mutated", file=sys.stderr)

    next_id = 1 + max((int(row["id"].lstrip("m")) for row in existing), default=0)
    rows = []
    for unit, file, number, code, kind in chosen:
        names = [name for name, operator in OPERATORS.items() if operator(code)]
        name = shuffled(names, options.seed, f"{file}:{number}", options.work)[0]
        owner = PARENT_UNIT.get(unit, unit)
        test = f"unit_{owner}" if (ROOT / "dv" / "unit" / owner / "files.f").is_file() else options.default_test
        test = BLOCK_TESTS.get(owner, test)
        if not test:
            print(f"{unit} has no unit test: give --default-test", file=sys.stderr)
            return 1
        rows.append({"id": f"m{next_id:03d}", "unit": unit, "file": file, "line": number,
                     "old": code.strip(), "new": OPERATORS[name](code).strip(), "test": test,
                     "seed": options.test_seed})
        print(f"m{next_id:03d} {kind:7} {name:20} {file}:{number}")
        next_id += 1

    new_table = not options.table.is_file()
    with open(options.table, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        if new_table:
            writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows appended to {options.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
