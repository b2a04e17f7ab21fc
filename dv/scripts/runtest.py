#!/usr/bin/env python3
"""Runs one test, or a list of tests in parallel, and prints the results."""

import argparse
import concurrent.futures
import fcntl
import json
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

import slots

ROOT = pathlib.Path(__file__).resolve().parents[2]
PYTHON = sys.executable or "python3"
PASS_LINE = re.compile(r"^TEST PASSED", re.MULTILINE)
# Lines of a top-level check script: one a failed check, and the closing line
CHECK_FAILED = re.compile(r"^CHECK FAILED ([A-Za-z0-9_]+): ", re.MULTILINE)
CHECKS_ENDED = re.compile(r"^CHECKS ENDED: (\d+) run, (\d+) failed$")
CHECK_NAME = re.compile(r"^[a-z][a-z0-9_]*(,[a-z][a-z0-9_]*)*$")

# Testbenches other than the top level's, each a folder of dv/ with its own tests/
BENCHES = ("burst", "quad")

# Exit codes of the simulator wrapper
SIM_FAILED = 1
SIM_NO_BUILD = 2

# Verilator builds whose test coroutines are compiled apart, see verilator_command
UNGROUPED_BUILDS = ("burst", "top")

# Verilator builds that failed or timed out in this run, with the reason
FAILED_BUILDS = {}


def read_rows(path):
    """Lines of a list file split into words, without comments and blank lines."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if words:
            rows.append((number, words))
    return rows


def expand_file_list(path, relative_to, output, seen, replace=None):
    """Writes a file list with absolute paths, expanding nested -f and -F lists.

    A nested list named in replace gives way to the files it maps to.
    """
    path = path.resolve()
    if replace and path in replace:
        output.extend(replace[path])
        return
    if path in seen:
        raise ValueError(f"{path}: file list includes itself")
    seen = seen | {path}
    text = re.sub(r"//.*", "", path.read_text())
    text = re.sub(r"#.*", "", text)
    words = shlex.split(text)
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-f", "-F", "-v", "-y", "-I", "-incdir"):
            if index >= len(words):
                raise ValueError(f"{path}: {word} without an argument")
            argument = words[index]
            index += 1
            base = path.parent if word == "-F" else relative_to
            target = (base / argument).resolve()
            if word in ("-f", "-F"):
                expand_file_list(target, relative_to, output, seen, replace)
            else:
                output.append(f"{word} {target}")
        elif word.startswith("+incdir+"):
            dirs = [d for d in word[len("+incdir+"):].split("+") if d]
            output.append("+incdir+" + "+".join(str((relative_to / d).resolve()) for d in dirs))
        elif word.startswith(("+", "-")):
            output.append(word)
        else:
            source = (relative_to / word).resolve()
            if not source.is_file():
                raise ValueError(f"{path}: source {word} not found")
            output.append(str(source))


def run_logged(command, cwd, log, timeout, usage=None, cpus=None):
    """Runs a command into a log, on the given processors if any; on a time-out its whole
    process group is killed.

    The processor seconds (user plus system) of the command and the children it waited
    for are added to usage["cpu"].
    """
    if cpus:
        command = ["taskset", "--cpu-list", ",".join(map(str, cpus))] + list(command)
    with open(log, "ab") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    # os.wait4 rather than Popen.wait, for the resource use of the whole tree
    timer = threading.Timer(timeout, expire)
    timer.start()
    try:
        _, status, resources = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    if usage is not None:
        usage["cpu"] = usage.get("cpu", 0.0) + resources.ru_utime + resources.ru_stime
    if expired.is_set():
        raise subprocess.TimeoutExpired(command, timeout)
    return process.returncode


def write_file_list(source, destination, replace=None):
    """Writes the expanded list. A source that two nested lists share (the package, the
    reset synchronizer) is kept once, where it first appears."""
    lines = []
    expand_file_list(source, ROOT, lines, frozenset(), replace)
    kept, seen = [], set()
    for line in lines:
        if not line.startswith(("+", "-")):
            if line in seen:
                continue
            seen.add(line)
        kept.append(line)
    destination.write_text("\n".join(kept) + "\n")


class Test:
    def __init__(self, name, seed, options):
        self.name = name
        self.seed = int(seed)
        self.options = options
        self.dir = options.build / "test" / name / str(self.seed)
        self.steps = []
        self.random_init = []
        self.missing = None
        self.top = "tb"
        # Place in the list, which puts the longest runs first; it orders the waiters of the pool
        self.order = 0
        # Wall and processor seconds of each step, the simulator's build as a step of its own
        self.times = {}
        if name.startswith("unit_"):
            self.setup_unit(name[len("unit_"):])
        elif name.startswith("proof_"):
            self.setup_proof(name[len("proof_"):])
        elif self.bench_of(name):
            self.setup_bench(self.bench_of(name))
        else:
            self.setup_top()

    @staticmethod
    def bench_of(name):
        """The testbench folder of dv/ other than the top level's whose tests/ holds the test."""
        for bench in BENCHES:
            if (ROOT / "dv" / bench / "tests" / f"{name}.svh").is_file():
                return bench
        return None

    def setup_checked_run(self, folder, files, build_key):
        """The steps of a top-level test: gen.py of folder, the simulation of files (top tb)
        and check.py of folder. False when one of the three is missing."""
        self.files = files
        self.build_key = build_key
        gen = folder / "gen.py"
        check = folder / "check.py"
        for required in (self.files, gen, check):
            if not required.is_file():
                self.missing = f"{required.relative_to(ROOT)} not found"
                return False
        self.steps = [
            ("gen", [PYTHON, str(gen), "--test", self.name, "--seed", str(self.seed), "--out", str(self.dir)]),
            ("sim", None),
            ("check", [PYTHON, str(check), "--test", self.name, "--seed", str(self.seed), "--dir", str(self.dir)]),
        ]
        self.plusargs = [f"+test={self.name}", f"+seed={self.seed}", f"+dir={self.dir}"]
        return True

    def setup_bench(self, bench):
        """A test of another testbench folder, with the steps of a top-level test."""
        bench_dir = ROOT / "dv" / bench
        if not self.setup_checked_run(bench_dir, bench_dir / "files.f", bench):
            return
        random_init = bench_dir / "random_init"
        if random_init.is_file() and self.options.random_init and not self.options.netlist:
            self.random_init = [words[0] for _, words in read_rows(random_init)]

    def setup_unit(self, unit):
        unit_dir = ROOT / "dv" / "unit" / unit
        self.files = unit_dir / "files.f"
        self.build_key = f"unit_{unit}"
        if not self.files.is_file():
            self.missing = f"{self.files.relative_to(ROOT)} not found"
            return
        gen = unit_dir / "gen.py"
        check = unit_dir / "check.py"
        if gen.is_file():
            self.steps.append(("gen", [PYTHON, str(gen), "--seed", str(self.seed), "--out", str(self.dir)]))
        self.steps.append(("sim", None))
        if check.is_file():
            self.steps.append(("check", [PYTHON, str(check), "--seed", str(self.seed), "--dir", str(self.dir)]))
        self.plusargs = [f"+seed={self.seed}", f"+dir={self.dir}"]
        random_init = unit_dir / "random_init"
        if random_init.is_file() and self.options.random_init:
            self.random_init = [words[0] for _, words in read_rows(random_init)]

    def setup_proof(self, unit):
        """A proof harness of formal/ driven by its random testbench, so its properties run in
        simulation too."""
        self.files = ROOT / "formal" / "sim" / f"{unit}.f"
        self.top = f"hdq_{unit}_formal_tb"
        self.build_key = f"proof_{unit}"
        if not self.files.is_file():
            self.missing = f"{self.files.relative_to(ROOT)} not found"
            return
        self.steps.append(("sim", None))
        self.plusargs = [f"+seed={self.seed}"]

    def setup_top(self):
        if not self.setup_checked_run(ROOT / "dv" / "model", ROOT / "dv" / "tb" / "tb.f", "top"):
            return
        # A netlist starts from unknown values, as the silicon would
        if self.options.random_init and not self.options.netlist:
            self.random_init = ["hdq_top"]

    def run(self):
        start = time.monotonic()
        self.deadline = start + self.options.timeout
        self.times = {}
        if self.dir.exists():
            shutil.rmtree(self.dir)
        self.dir.mkdir(parents=True)
        if self.missing:
            result = ("fail", "setup", self.missing)
        else:
            result = ("pass", "", "")
            for step, command in self.steps:
                try:
                    outcome = self.run_step(step, command)
                except OSError as error:
                    outcome = ("fail", step, f"could not run: {error}")
                if outcome:
                    result = outcome
                    break
        status, step, reason = result
        record = {
            "name": self.name,
            "seed": self.seed,
            "status": status,
            "step": step,
            "reason": reason,
            "failed_checks": self.failed_checks() if (status, step) == ("fail", "check") else None,
            "seconds": round(time.monotonic() - start, 1),
            "cpu": round(sum(usage["cpu"] for usage in self.times.values()), 1),
            "steps": {name: {key: round(value, 1) for key, value in usage.items()}
                      for name, usage in self.times.items()},
            "dir": str(self.dir),
        }
        (self.dir / "result.json").write_text(json.dumps(record, indent=1) + "\n")
        return record

    def failed_checks(self):
        """The checks that a failed check step names, or None when its log does not end in
        the closing line of every check, or names none, or disagrees with that line."""
        try:
            text = (self.dir / "check.log").read_text(errors="replace")
        except OSError:
            return None
        lines = text.rstrip().splitlines()
        closing = CHECKS_ENDED.match(lines[-1]) if lines else None
        names = CHECK_FAILED.findall(text)
        if not closing or not names or int(closing.group(2)) != len(names):
            return None
        return sorted(set(names))

    def run_step(self, step, command):
        log = self.dir / f"{step}.log"
        if step == "sim":
            command = self.sim_command(log)
            if isinstance(command, tuple):
                return command
        # The time spent waiting for a core does not count against the test
        waiting = time.monotonic()
        with slots.held(self.options.pool, 1, self.order) as cpus:
            self.deadline += time.monotonic() - waiting
            remaining = self.deadline - time.monotonic()
            if remaining <= 0:
                return ("timeout", step, f"no time left for {step}")
            try:
                returncode = self.timed(step, command, self.dir, log, remaining, cpus)
            except subprocess.TimeoutExpired:
                return ("timeout", step, f"wall-clock limit of {self.options.timeout:g} s")
        if step == "sim" and returncode == SIM_NO_BUILD:
            return ("build", step, "the testbench or design did not compile")
        if returncode != 0:
            return ("fail", step, f"exit {returncode}, see {log.name}")
        if step == "sim" and not PASS_LINE.search(log.read_text(errors="replace")):
            return ("fail", step, f"no TEST PASSED line in {log.name}")
        return None

    def timed(self, step, command, cwd, log, timeout, cpus=None):
        usage = self.times.setdefault(step, {"wall": 0.0, "cpu": 0.0})
        start = time.monotonic()
        try:
            return run_logged(command, cwd, log, timeout, usage, cpus)
        finally:
            usage["wall"] += time.monotonic() - start

    def sim_command(self, log):
        """The command that runs the simulation, after any build it needs."""
        files = self.dir / "files.f"
        replace = None
        if self.options.netlist:
            # The netlist with its cell and macro models stands in for the RTL list
            models = [str(pathlib.Path(model).resolve()) for model in self.options.cell_models.split()]
            replace = {self.options.netlist_for.resolve(): models + [str(self.options.netlist)]}
        try:
            write_file_list(self.files, files, replace)
            if self.options.netlist:
                # The testbench leaves out what reaches into the RTL hierarchy
                files.write_text("+define+HDQ_GATE_LEVEL\n" + files.read_text())
        except (OSError, ValueError) as error:
            return ("build", "sim", str(error))
        if self.options.sim == "verilator":
            return self.verilator_command(log)
        command = [self.options.sim_run, "--files", str(files), "--top", self.top, "--dir", str(self.dir),
                   "--seed", str(self.seed), "--cache", str(self.options.build / "sim-cache")]
        if self.options.netlist:
            command.append("--gate")
        for module in self.random_init:
            command += ["--random-init", module]
        return command + ["--"] + self.plusargs

    def verilator_command(self, log):
        key = self.build_key + ("-coverage" if self.options.coverage else "")
        build_dir = self.options.build / "verilator" / key
        build_dir.mkdir(parents=True, exist_ok=True)
        build = [
            "verilator", "--binary", "--timing", "--assert", "--top-module", self.top,
            "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique",
            "-Wno-fatal", "-Werror-USERFATAL", "-Werror-USERERROR",
            "-j", str(self.options.build_jobs), "-Mdir", str(build_dir / "obj"),
            "-f", str(build_dir / "files.f"),
            # -Og rather than Verilator's -Os for the fast-path code. At -O2 the top-level
            # coverage build took twice as long and a 5 ms run only 10 % less.
            "-MAKEFLAGS", f"OPT_FAST={self.options.opt_fast}",
        ]
        if self.options.opt_slow:
            build += ["-MAKEFLAGS", f"OPT_SLOW={self.options.opt_slow}"]
        if self.options.opt_global:
            build += ["-MAKEFLAGS", f"OPT_GLOBAL={self.options.opt_global}"]
        if self.build_key in self.options.ungrouped:
            # Each test becomes one large coroutine, which the added make file compiles at -O0
            # in files that hold only coroutines, so the files are left ungrouped. The
            # top-level coverage build took 718 processor seconds that way against 809 grouped.
            build += ["--output-groups", "0",
                      "-MAKEFLAGS", "-f " + shlex.quote(str(ROOT / "dv" / "scripts" / "verilator_coroutines.mk"))]
        if self.options.coverage:
            # Lines and branches are counted in rtl/ only, so the testbench files get no line
            # points. Their cover properties and covergroups stay. The rule must come before
            # the sources it names, and it names them by absolute path.
            sources = build.index("-f")
            build[sources:sources] = [str(build_dir / "coverage.vlt")]
            build += ["--coverage-line", "--coverage-user"]
        # Tests of one build wait for each other here, so it is made once. The build has a
        # time-out of its own, and neither it nor the wait counts against the test's time,
        # so the test that makes the build keeps its whole time. A failed build is not retried.
        with open(build_dir / "lock", "w") as lock:
            waiting = time.monotonic()
            fcntl.flock(lock, fcntl.LOCK_EX)
            if build_dir in FAILED_BUILDS:
                return ("build", "sim", FAILED_BUILDS[build_dir])
            write_file_list(self.files, build_dir / "files.f")
            if self.options.coverage:
                (build_dir / "coverage.vlt").write_text("`verilator_config\n" + "".join(
                    f'coverage_off -file "{ROOT / folder}/*"\n' for folder in ("dv", "formal")))
            # The build goes ahead of every run in the pool, and compiles in as many jobs as
            # it got cores, up to --build-jobs, rather than hold a free core idle for the next
            try:
                with slots.held(self.options.pool, self.options.build_jobs, -1, 1) as cpus:
                    if cpus:
                        build[build.index("-j") + 1] = str(len(cpus))
                    returncode = self.timed("build", build, build_dir, log, self.options.timeout, cpus)
            except subprocess.TimeoutExpired:
                FAILED_BUILDS[build_dir] = f"the build of {self.name} seed {self.seed} ran past its time-out"
                return ("timeout", "sim", "wall-clock limit reached in the build")
            finally:
                self.deadline += time.monotonic() - waiting
            if returncode != 0:
                FAILED_BUILDS[build_dir] = f"the build failed in {self.name} seed {self.seed}"
                return ("build", "sim", f"the build failed, see {log.name}")
        # Verilator takes seed 0 as a request for a random seed
        run = [str(build_dir / "obj" / f"V{self.top}")] + self.plusargs + [f"+verilator+seed+{self.seed or 1}",
                                                           "+verilator+error+limit+50"]
        if self.random_init:
            run.append("+verilator+rand+reset+2")
        if self.options.coverage:
            run.append(f"+verilator+coverage+file+{self.dir / 'coverage.dat'}")
        return run


def known_issues(path):
    """Rows of the known-issue list as {(name, seed): (checks, reason)}, checks joined by commas."""
    issues = {}
    if path.is_file():
        for number, words in read_rows(path):
            if len(words) < 4 or not words[1].isdigit() or not CHECK_NAME.match(words[2]):
                raise ValueError(f"{path}:{number}: expected 'name seed check reason'")
            key = (words[0], int(words[1]))
            if key in issues:
                raise ValueError(f"{path}:{number}: {words[0]} seed {words[1]} is listed twice")
            issues[key] = (words[2], " ".join(words[3:]))
    return issues


def verdict(record, issue):
    """pass, fail, known (the row's checks failed and no other) or unexpected (a listed run passed)."""
    if issue is None:
        return "pass" if record["status"] == "pass" else "fail"
    if record["status"] == "pass":
        return "unexpected"
    return "known" if sorted(record.get("failed_checks") or []) == sorted(issue[0].split(",")) else "fail"


def failure_text(record):
    """What failed in a run, in the words of the closing summary."""
    checks = record.get("failed_checks")
    if checks:
        return ("check " if len(checks) == 1 else "checks ") + ", ".join(checks) + " failed"
    if (record["status"], record["step"]) == ("fail", "check"):
        return "the check step failed without naming its checks to the end"
    return f"the {record['step']} step ended in {record['status']}"


def describe(record, issue=None):
    line = (f"{record['status'].upper():8} {record['name']} seed {record['seed']} "
            f"({record['seconds']} s, cpu {record['cpu']} s)")
    if record["status"] != "pass":
        line += f" {record['step']}: {record['reason']}"
        if record.get("failed_checks"):
            line += f" (failed checks: {', '.join(record['failed_checks'])})"
    if issue:
        outcome = {
            "known": "known issue",
            "unexpected": "listed as a known issue, but passed",
            "fail": "listed as a known issue, but failed otherwise",
        }[verdict(record, issue)]
        line += f" [{outcome}, check {issue[0]}: {issue[1]}]"
    return line


def run_one(options):
    try:
        issues = known_issues(options.known_issues)
    except ValueError as error:
        print(error)
        return 1
    record = Test(options.test, options.seed, options).run()
    print(describe(record, issues.get((record["name"], record["seed"]))))
    if record["status"] != "pass":
        print(f"logs in {record['dir']}")
    return 0 if record["status"] == "pass" else 1


def run_list(options):
    try:
        issues = known_issues(options.known_issues)
    except ValueError as error:
        print(error)
        print("0 passed, 1 failed")
        return 1
    if not options.list.is_file():
        print(f"test list {options.list} not found")
        print("0 passed, 1 failed")
        return 1
    tests = []
    for number, words in read_rows(options.list):
        if len(words) != 2 or not words[1].isdigit():
            print(f"{options.list}:{number}: expected 'name seed'")
            print("0 passed, 1 failed")
            return 1
        if any(test.name == words[0] and test.seed == int(words[1]) for test in tests):
            print(f"{options.list}:{number}: {words[0]} seed {words[1]} is listed twice")
            print("0 passed, 1 failed")
            return 1
        tests.append(Test(words[0], words[1], options))
    if not tests:
        print(f"{options.list} lists no test")
        print("0 passed, 1 failed")
        return 1

    # The reference model of each check gets its share of the cores, not a worker a core.
    # os.cpu_count() would count the processors that taskset leaves out.
    os.environ.setdefault("HDQ_MODEL_WORKERS", str(max(1, len(slots.allowed_cpus()) // options.jobs)))

    # Verilator builds first. The first test of each build starts ahead of the rest, so
    # the small builds run beside the top level's instead of after it, while the other
    # top-level tests would only wait for its lock.
    if options.sim == "verilator":
        firsts = {}
        for test in tests:
            firsts.setdefault(getattr(test, "build_key", test.name), test)
        tests = list(firsts.values()) + [test for test in tests if test not in firsts.values()]
    for order, test in enumerate(tests):
        test.order = order

    records = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for future in concurrent.futures.as_completed([pool.submit(test.run) for test in tests]):
            record = future.result()
            print(describe(record, issues.get((record["name"], record["seed"]))), flush=True)
            records.append(record)

    # A listed run is a known issue only when its row's checks failed and nothing else did.
    # A listed run that passes fails the list, so that its row is taken out.
    verdicts = {id(r): verdict(r, issues.get((r["name"], r["seed"]))) for r in records}
    passed = [r for r in records if verdicts[id(r)] == "pass"]
    known = [r for r in records if verdicts[id(r)] == "known"]
    failed = [r for r in records if verdicts[id(r)] in ("fail", "unexpected")]
    print()
    for record in failed:
        issue = issues.get((record["name"], record["seed"]))
        if verdicts[id(record)] == "unexpected":
            print(f"failed: {record['name']} seed {record['seed']} passed, but is listed as a known issue of "
                  f"check {issue[0]}, logs in {record['dir']}")
        elif issue:
            print(f"failed: {record['name']} seed {record['seed']}: {failure_text(record)}, where the known "
                  f"issue allows check {issue[0]} and nothing else, logs in {record['dir']}")
        else:
            print(f"failed: {record['name']} seed {record['seed']}, logs in {record['dir']}")
    for record in known:
        check, reason = issues[(record["name"], record["seed"])]
        print(f"known issue: {record['name']} seed {record['seed']}, check {check}: {reason}")
    print(f"{len(known)} known issues")
    print(f"processor time of the tests {sum(r['cpu'] for r in records) / 60:.1f} min")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", help="run this test alone")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", type=pathlib.Path, default=ROOT / "dv" / "tests" / "ci.list")
    parser.add_argument("--known-issues", type=pathlib.Path, default=ROOT / "dv" / "tests" / "known_issues.list")
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build")
    parser.add_argument("--sim", choices=("team", "verilator"), default="team")
    parser.add_argument("--sim-run", default=os.environ.get("SIM_RUN", ""))
    parser.add_argument("--jobs", type=int, default=len(slots.allowed_cpus()))
    # Verilator splits a build into one group of files a job, and each group compiles the
    # headers again. The top-level coverage build took 6.3 processor minutes in one job and
    # about 13 in eight, so builds take two jobs whatever the number of cores.
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900, help="wall-clock seconds per test")
    parser.add_argument("--opt-fast", default="-Og", help="gcc optimization of Verilator's fast-path code")
    parser.add_argument("--opt-slow", default="", help="gcc optimization of the slow path, Verilator's own if empty")
    parser.add_argument("--opt-global", default="", help="gcc optimization of the run-time library, likewise")
    parser.add_argument("--ungrouped", nargs="*", default=list(UNGROUPED_BUILDS),
                        help="builds whose files are left ungrouped, with their coroutine files at -O0")
    parser.add_argument("--pin", action="store_true",
                        help="hold each step of a test to one processor, from a pool of --jobs slots")
    parser.add_argument("--no-random-init", dest="random_init", action="store_false")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--netlist", type=pathlib.Path, help="gate netlist in place of the --netlist-for list")
    parser.add_argument("--netlist-for", type=pathlib.Path, default=ROOT / "rtl" / "hdq.f",
                        help="the RTL file list that the netlist stands in for")
    parser.add_argument("--cell-models", default="", help="simulation models of the netlist's cells")
    options = parser.parse_args()
    if options.netlist:
        options.netlist = options.netlist.resolve()
        if not options.netlist.is_file():
            parser.error(f"netlist {options.netlist} not found")
        if options.sim == "verilator":
            parser.error("gate-level runs use the team simulator")
    options.build = options.build.resolve()
    if options.sim_run:
        options.sim_run = str(pathlib.Path(options.sim_run).resolve())
    if options.sim == "team" and not options.sim_run:
        parser.error("--sim-run (or SIM_RUN) must name the simulator wrapper")
    # Runs in a pool are pinned, so a check's model runs in one process
    options.pool = slots.Pool.from_environment()
    if options.pin and not options.pool:
        options.pool = slots.Pool(slots.create(tempfile.mkdtemp(prefix="slots.", dir=options.build), options.jobs))
    if options.pool:
        os.environ["HDQ_MODEL_WORKERS"] = "1"
    if options.test:
        return run_one(options)
    return run_list(options)


if __name__ == "__main__":
    sys.exit(main())
