#!/usr/bin/env python3
"""A pool of core slots that the test, coverage, proof and fault runners share."""

import argparse
import contextlib
import fcntl
import os
import pathlib
import subprocess
import sys
import threading
import time

# Folder of the pool that .ci/run sets up; without it every runner works alone
POOL_VARIABLE = "HDQ_CORE_POOL"
# Rank of the runs of a step: the waiter of lowest rank, then lowest order, gets the next slot
RANK_VARIABLE = "HDQ_POOL_RANK"
POLL_SECONDS = 0.2


def allowed_cpus():
    """The processors this process may run on, which taskset can narrow below os.cpu_count()."""
    try:
        return sorted(os.sched_getaffinity(0))
    except AttributeError:
        return list(range(os.cpu_count() or 1))


def create(folder, size):
    folder = pathlib.Path(folder)
    (folder / "waiting").mkdir(parents=True, exist_ok=True)
    cpus = allowed_cpus()
    for index in range(size):
        (folder / f"slot.{index}").write_text(f"{cpus[index % len(cpus)]}\n")
    return folder


class Pool:
    """Slots are files held with flock, so a slot comes free when its holder ends, however
    it ends. A waiter holds a lock on its own file in waiting/ for the same reason."""

    def __init__(self, folder):
        self.folder = pathlib.Path(folder)
        self.slots = sorted(self.folder.glob("slot.*"), key=lambda path: int(path.suffix[1:]))
        if not self.slots:
            raise ValueError(f"{self.folder} holds no slots")
        self.rank = int(os.environ.get(RANK_VARIABLE) or 0)

    @classmethod
    def from_environment(cls):
        folder = os.environ.get(POOL_VARIABLE)
        return cls(folder) if folder else None

    def waiting_ahead(self, own):
        """Whether a live waiter sorts before own. A waiter file whose lock is free was left
        by a process that died, and is removed."""
        for entry in sorted(os.listdir(self.folder / "waiting")):
            if entry >= own:
                return False
            try:
                with open(self.folder / "waiting" / entry) as handle:
                    fcntl.flock(handle, fcntl.LOCK_SH | fcntl.LOCK_NB)
                with contextlib.suppress(FileNotFoundError):
                    (self.folder / "waiting" / entry).unlink()
            except BlockingIOError:
                return True
            except FileNotFoundError:
                pass
        return False

    def try_take(self, count, least):
        taken = []
        for slot in self.slots:
            handle = open(slot)
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            taken.append(handle)
            if len(taken) == count:
                return taken
        if len(taken) >= least:
            return taken
        for handle in taken:
            handle.close()
        return None

    @contextlib.contextmanager
    def hold(self, count=1, order=0, least=None):
        """Waits for count slots, or for least of them if fewer are free, and yields the
        processors they stand for."""
        count = max(1, min(count, len(self.slots)))
        least = count if least is None else max(1, min(least, count))
        key = f"{self.rank:03d}.{order + 1:08d}.{time.time_ns():020d}.{os.getpid()}.{threading.get_ident()}"
        # The waiter file is locked before it is moved into waiting/, so no one sees it unlocked
        draft = self.folder / f".{key}"
        marker = open(draft, "w")
        fcntl.flock(marker, fcntl.LOCK_EX)
        os.rename(draft, self.folder / "waiting" / key)
        try:
            while True:
                if not self.waiting_ahead(key):
                    taken = self.try_take(count, least)
                    if taken:
                        break
                time.sleep(POLL_SECONDS)
        finally:
            with contextlib.suppress(FileNotFoundError):
                (self.folder / "waiting" / key).unlink()
            marker.close()
        try:
            yield [int(handle.read()) for handle in taken]
        finally:
            for handle in taken:
                handle.close()


def held(pool, count=1, order=0, least=None):
    """pool.hold, or a context that yields no processors when there is no pool."""
    return pool.hold(count, order, least) if pool else contextlib.nullcontext([])


def pinned(cpus):
    """A preexec_fn that keeps a child, and every thread it starts, on the given processors."""
    if not cpus:
        return None
    return lambda: os.sched_setaffinity(0, cpus)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    actions = parser.add_subparsers(dest="action", required=True)
    make = actions.add_parser("create", help="set up a pool of SIZE slots in FOLDER")
    make.add_argument("folder", type=pathlib.Path)
    make.add_argument("size", type=int)
    run = actions.add_parser("run", help="run a command in one slot of the pool in $" + POOL_VARIABLE)
    run.add_argument("--order", type=int, default=0)
    run.add_argument("command", nargs=argparse.REMAINDER)
    options = parser.parse_args()
    if options.action == "create":
        create(options.folder, options.size)
        return 0
    command = options.command[1:] if options.command[:1] == ["--"] else options.command
    if not command:
        parser.error("run needs a command")
    pool = Pool.from_environment()
    with held(pool, 1, options.order) as cpus:
        return subprocess.run(command, check=False, preexec_fn=pinned(cpus)).returncode


if __name__ == "__main__":
    sys.exit(main())
