#!/usr/bin/env python3
"""Applies each mutant of mutants.csv to a copy of the tree and runs its test there."""

import argparse
import concurrent.futures
import csv
import json
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.list"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "seed"]
SKIP = shutil.ignore_patterns("build", ".git", "__pycache__", "*.pyc")


def read_table(path):
    """Rows of the table; lines that begin with # are comments."""
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(lines))
    if rows and list(rows[0].keys()) != COLUMNS:
        raise ValueError(f"{path}: columns must be {','.join(COLUMNS)}")
    return rows


def read_waivers(path):
    waivers = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split(maxsplit=1)
            if words:
                if len(words) < 2:
                    raise ValueError(f"{path}: a waiver needs a reason: {line}")
                waivers[words[0]] = words[1]
    if len(waivers) > 2:
        raise ValueError(f"{path}: at most two mutants may be waived")
    return waivers


def copy_tree(destination):
    """Copies the source tree, leaving out build folders, so a copy never holds another."""
    if destination.exists():
        shutil.rmtree(destination)

    def skip(folder, names):
        left_out = set(SKIP(folder, names))
        for name in names:
            path = pathlib.Path(folder, name)
            if name.startswith("build") and path.is_dir():
                left_out.add(name)
            elif path.resolve() in (destination.resolve(), *destination.resolve().parents):
                left_out.add(name)
        return left_out

    shutil.copytree(ROOT, destination, ignore=skip, symlinks=True)


def apply(tree, row):
    """Replaces the old text on its line, or on the nearest line that holds it if edits above
    moved it. Returns the line changed, None if no line holds the text any more."""
    path = tree / row["file"]
    if not path.is_file():
        return None
    lines = path.read_text().split("\n")
    holders = [number for number, line in enumerate(lines)
               if line.split("//", 1)[0].strip() == row["old"].strip()]
    if not holders:
        return None
    index = min(holders, key=lambda number: abs(number - (int(row["line"]) - 1)))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip()
    path.write_text("\n".join(lines))
    return index + 1


def run_test(tree, test, seed, timeout):
    """Runs one test in a tree and returns the status that its runner recorded."""
    command = ["make", "--no-print-directory", "test", f"TEST={test}", f"SEED={seed}",
               f"TEST_TIMEOUT={timeout}", f"BUILD={tree / 'build'}"]
    log = tree / "mutant.log"
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            process.wait(timeout=timeout + 120)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return {"status": "timeout", "step": "make", "reason": "make did not end"}
    result = tree / "build" / "test" / test / str(seed) / "result.json"
    if not result.is_file():
        return {"status": "error", "step": "make", "reason": f"no result, see {log}"}
    try:
        return json.loads(result.read_text())
    except (OSError, ValueError) as error:
        return {"status": "error", "step": "make", "reason": f"unreadable result {result}: {error}"}


# The test runner's status, as a mutant sees it
VERDICTS = {"fail": "killed", "pass": "survived", "build": "no build", "timeout": "time-out"}


def run_mutant(row, build, timeout, baseline):
    tree = build / row["id"]
    start = time.monotonic()
    key = (row["test"], row["seed"])
    if baseline.get(key) != "pass":
        return row, "baseline fails", 0.0
    copy_tree(tree)
    changed = apply(tree, row)
    if changed is None:
        return row, "line gone", 0.0
    # The nearest holder of a text that occurs twice may not be the line that was drawn
    if changed != int(row["line"]):
        print(f"{row['id']}: line {row['line']} moved, changed line {changed} instead; check and"
              f" update the row", flush=True)
    result = run_test(tree, row["test"], row["seed"], timeout)
    verdict = VERDICTS.get(result["status"], "error")
    if verdict == "killed" and result.get("step") == "setup":
        verdict = "error"
    # A killed mutant's build is of no further use and can fill a small disk
    if verdict == "killed":
        shutil.rmtree(tree / "build", ignore_errors=True)
    return row, verdict, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a test")
    parser.add_argument("--only", nargs="*", help="ids to run")
    parser.add_argument("--baseline-from", type=pathlib.Path,
                        help="build folder of a make test of this same tree, whose passes stand for the baseline")
    options = parser.parse_args()
    options.build = options.build.resolve()
    options.build.mkdir(parents=True, exist_ok=True)

    try:
        rows = read_table(options.table)
        waivers = read_waivers(WAIVERS)
    except (OSError, ValueError) as error:
        print(error)
        return 1
    if options.only:
        rows = [row for row in rows if row["id"] in options.only]
    if not rows:
        print(f"no mutants in {options.table}")
        print("killed/total: 0/0")
        return 1

    # Each test must pass on the unchanged tree, or a failure kills nothing. A pass that
    # make test recorded on this tree (CI runs it just before) stands, and the rest run here.
    baseline = {}
    base_tree = options.build / "baseline"
    copy_tree(base_tree)
    pairs = sorted({(row["test"], row["seed"]) for row in rows})
    if options.baseline_from:
        for test, seed in pairs:
            recorded = options.baseline_from / "test" / test / seed / "result.json"
            try:
                if json.loads(recorded.read_text()).get("status") == "pass":
                    baseline[(test, seed)] = "pass"
            except (OSError, ValueError):
                pass
        print(f"baseline: {len(baseline)} of {len(pairs)} tests passed in {options.baseline_from}")
        pairs = [pair for pair in pairs if pair not in baseline]
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for (test, seed), result in zip(pairs, pool.map(
                lambda pair: run_test(base_tree, pair[0], pair[1], options.timeout), pairs)):
            baseline[(test, seed)] = result["status"]
            if result["status"] != "pass":
                print(f"baseline {test} seed {seed}: {result['status']} ({result.get('reason', '')})")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        work = [pool.submit(run_mutant, row, options.build, options.timeout, baseline) for row in rows]
        for future in concurrent.futures.as_completed(work):
            row, verdict, seconds = future.result()
            print(f"{row['id']:6} {verdict:14} {row['file']}:{row['line']} {row['test']} seed {row['seed']}"
                  f" ({seconds:.0f} s)", flush=True)
            results.append((row, verdict))

    # A survivor with a committed equivalence proof is rerun through it here: an eqy script,
    # or a SymbiYosys job that shows on the mutated copy that the changed value is never read
    for index, (row, verdict) in enumerate(results):
        proofs = [ROOT / "dv" / "mutants" / f"{row['id']}_equivalence.{kind}" for kind in ("eqy", "sby")]
        proof = next((path for path in proofs if path.is_file()), None)
        if verdict == "survived" and proof:
            start = time.monotonic()
            results[index] = (row, prove_equivalent(row, proof, options))
            print(f"{row['id']:6} {results[index][1]:14} {proof.relative_to(ROOT)}"
                  f" ({time.monotonic() - start:.0f} s)", flush=True)

    print()
    print(f"{'id':6} {'unit':12} {'where':28} {'test':28} {'result'}")
    for row, verdict in sorted(results, key=lambda item: item[0]["id"]):
        shown = verdict
        if verdict == "survived" and row["id"] in waivers:
            shown = f"waived: {waivers[row['id']]}"
        print(f"{row['id']:6} {row['unit']:12} {row['file'] + ':' + row['line']:28} "
              f"{row['test'] + ' ' + row['seed']:28} {shown}")
    killed = sum(1 for _, verdict in results if verdict == "killed")
    equivalent = sum(1 for _, verdict in results if verdict == "equivalent")
    waived = sum(1 for row, verdict in results if verdict == "survived" and row["id"] in waivers)
    if waived > 2:
        print(f"{waived} waivers, at most two are allowed")
        return 1
    notes = [f"{equivalent} proved equivalent"] if equivalent else []
    notes += [f"{waived} waived"] if waived else []
    print(f"killed/total: {killed}/{len(results)}" + (f" ({', '.join(notes)})" if notes else ""))
    return 0 if killed + equivalent + waived == len(results) else 1


def prove_equivalent(row, proof, options):
    """Runs the row's equivalence proof against its mutated copy; only a proof that passes counts."""
    work = options.build / f"{row['id']}_equivalence"
    shutil.rmtree(work, ignore_errors=True)
    script = options.build / proof.name
    script.write_text(proof.read_text().replace("@ROOT@", str(ROOT))
                      .replace("@MUTANT@", str(options.build / row["id"])))
    command = (["eqy", "-f", script.name, "-j", str(options.jobs)] if proof.suffix == ".eqy"
               else ["sby", "-f", script.name])
    try:
        done = subprocess.run(command, cwd=options.build, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=options.timeout)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(f"{row['id']}: equivalence proof did not finish: {error}")
        return "survived"
    if done.returncode == 0 and "DONE (PASS" in done.stdout:
        return "equivalent"
    print(done.stdout[-2000:])
    return "survived"



if __name__ == "__main__":
    sys.exit(main())
