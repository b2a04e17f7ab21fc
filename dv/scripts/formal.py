#!/usr/bin/env python3
"""Runs every SymbiYosys job in formal/, one line per task, and fails unless all pass."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

import slots

ROOT = pathlib.Path(__file__).resolve().parents[2]


def tasks_of(job):
    listed = subprocess.run(["sby", "--dumptasks", str(job)], capture_output=True, text=True, check=False)
    if listed.returncode != 0:
        raise RuntimeError(f"{job.name}: sby --dumptasks failed\n{listed.stderr}")
    return listed.stdout.split() or [None]


def settings(job, task):
    """Mode, depth and engine as the job states them for this task, None where it states none.
    Property directed reachability has no depth."""
    command = ["sby", "--dumpcfg", str(job)] + ([task] if task else [])
    config = subprocess.run(command, capture_output=True, text=True, check=False).stdout
    options = config.split("[options]", 1)[-1].split("[", 1)[0]
    engines = config.split("[engines]", 1)[-1].split("[", 1)[0].split()
    mode = re.search(r"^\s*mode\s+(\S+)", options, re.MULTILINE)
    depth = re.search(r"^\s*depth\s+(\d+)", options, re.MULTILINE)
    engine = " ".join(engines) or None
    if depth:
        depth = depth.group(1)
    elif engine and engine.startswith("abc pdr") and mode and mode.group(1) == "prove":
        depth = "unbounded"
    return (mode.group(1) if mode else None), depth, engine


def properties(workdir):
    """Assertions and cover statements in the task's model, None if it has no model."""
    model = workdir / "model" / "design.il"
    if not model.is_file():
        return None
    flavors = re.findall(r'^\s*parameter \\FLAVOR "(\w+)"', model.read_text(), re.MULTILINE)
    return flavors.count("assert"), flavors.count("cover")


def run(job, task, build, timeout, pool=None, order=0):
    """Runs one task, in a slot of the pool if there is one. The task's solvers share the
    slot's core, and the time-out starts once it has the slot."""
    with slots.held(pool, 1, order) as cpus:
        return run_task(job, task, build, timeout, cpus)


def run_task(job, task, build, timeout, cpus):
    name = job.stem + (f"_{task}" if task else "")
    workdir = build / name
    mode, depth, engine = settings(job, task)
    start = time.monotonic()
    command = ["sby", "-f", "-d", str(workdir), str(job)] + ([task] if task else [])
    if cpus:
        command = ["taskset", "--cpu-list", ",".join(map(str, cpus))] + command
    with open(build / f"{name}.log", "w") as log:
        process = subprocess.Popen(command, cwd=job.parent, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            returncode = None
    status_file = workdir / "status"
    words = status_file.read_text().split() if status_file.is_file() else []
    status = words[0] if words else "ERROR"
    counts = properties(workdir)
    # Only a clean exit with a PASS status counts, on a task that states its mode and depth
    # and whose model holds what that mode checks
    if returncode is None:
        status = "TIMEOUT"
    elif returncode != 0 and status == "PASS":
        status = "ERROR"
    elif mode is None or depth is None or counts is None:
        status = "ERROR"
    elif counts[1 if mode == "cover" else 0] == 0:
        status = "EMPTY"
    seconds = time.monotonic() - start
    log_name = build / f"{name}.log"
    if log_name.is_relative_to(ROOT):
        log_name = log_name.relative_to(ROOT)
    checked = f"{counts[0]} assertions, {counts[1]} covers" if counts else "no model"
    return status, (f"{status:7} {name:24} {mode} by {engine}, depth {depth}, {checked} "
                    f"({seconds:.0f} s, {log_name})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "formal")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--proofs", type=pathlib.Path, default=ROOT / "formal", help="folder of .sby files")
    parser.add_argument("--timeout", type=float, default=900, help="wall-clock seconds a task")
    parser.add_argument("names", nargs="*", help="jobs to run (file names without .sby), all if none")
    options = parser.parse_args()
    options.build = options.build.resolve()
    options.build.mkdir(parents=True, exist_ok=True)

    jobs = sorted(options.proofs.resolve().glob("*.sby"))
    missing = set(options.names) - {job.stem for job in jobs}
    if options.names:
        jobs = [job for job in jobs if job.stem in options.names]
    if not jobs or missing:
        print(f"no proofs in {options.proofs}" if not missing else f"no such proof: {' '.join(sorted(missing))}")
        print("0 passed, 1 failed")
        return 1
    work = []
    try:
        for job in jobs:
            work += [(job, task) for task in tasks_of(job)]
    except RuntimeError as error:
        print(error)
        print("0 passed, 1 failed")
        return 1

    passed = failed = 0
    pool = slots.Pool.from_environment()
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as threads:
        for status, line in threads.map(lambda item: run(item[1][0], item[1][1], options.build, options.timeout,
                                                         pool, item[0]), enumerate(work)):
            print(line, flush=True)
            if status == "PASS":
                passed += 1
            else:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
