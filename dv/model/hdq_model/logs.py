"""Testbench logs: resets, APB accesses, PPS, UTC, burst triggers, lane skew and gaps, sink modes, the burst feed."""

from __future__ import annotations

import os
from dataclasses import dataclass, field
from pathlib import Path


@dataclass(frozen=True)
class ApbAccess:
    cycle: int
    write: bool
    address: int
    data: int
    strobe: int
    error: bool


@dataclass
class RunInputs:
    instance_id: int = 0
    skew: list = field(default_factory=lambda: [0, 0, 0, 0])
    skew_changes: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    pps: list = field(default_factory=list)
    utc: list = field(default_factory=list)
    gaps: list = field(default_factory=list)
    sink: list = field(default_factory=list)
    stream: list = field(default_factory=list)
    ecc: list = field(default_factory=list)
    ecc_reads: list = field(default_factory=list)
    upsets: list = field(default_factory=list)
    spec_ecc: list = field(default_factory=list)
    spec_ecc_reads: list = field(default_factory=list)
    # (cycle, ring address, flipped bits) of every upset of a snapshot ring word
    snap_ecc: list = field(default_factory=list)
    # (cycle, number, level, range, instances) of each burst trigger sampled at the port
    bursts: list = field(default_factory=list)


class LogError(ValueError):
    pass


def rows(path: str | Path):
    """Line number and words of every line that is neither blank nor a comment."""
    if not os.path.exists(path):
        raise LogError(f"{path} is missing")
    with open(path, encoding="ascii") as log:
        for number, line in enumerate(log, 1):
            text = line.strip()
            if text and not text.startswith("#"):
                yield number, text.split()


def read_params(path: str | Path) -> dict:
    """The "name value" integers of a parameter file."""
    params = {}
    for number, parts in rows(path):
        if len(parts) != 2:
            raise LogError(f"{path}:{number}: expected 'name value'")
        params[parts[0]] = int(parts[1])
    return params


def read_inputs(path: str | Path) -> RunInputs:
    """Parse the input log; an unknown or malformed line raises LogError."""
    inputs = RunInputs()
    for number, parts in rows(path):
        try:
            cycle, kind, rest = int(parts[0]), parts[1], parts[2:]
            if kind == "INSTANCE":
                inputs.instance_id = int(rest[0])
            elif kind == "SKEW":
                lane, cycles = int(rest[0]), int(rest[1])
                if cycle == 0:
                    inputs.skew[lane] = cycles
                else:
                    inputs.skew_changes.append((cycle, lane, cycles))
            elif kind == "RESET_ASSERT":
                inputs.resets.append(("assert", cycle))
            elif kind == "RESET_RELEASE":
                inputs.resets.append(("release", cycle))
            elif kind in ("APBW", "APBR"):
                write = kind == "APBW"
                address = int(rest[0], 16)
                data = int(rest[1], 16)
                strobe = int(rest[2], 16) if write else 0
                error = bool(int(rest[4] if write else rest[2]))
                inputs.apb.append(ApbAccess(cycle, write, address, data, strobe, error))
            elif kind == "PPS":
                inputs.pps.append(cycle)
            elif kind == "UTC":
                inputs.utc.append((cycle, int(rest[0], 16)))
            elif kind == "GAP":
                # the line's cycle is the first edge without valid
                lane, length = int(rest[0]), int(rest[1])
                inputs.gaps.append((cycle, lane, length))
            elif kind == "SINK":
                inputs.sink.append((cycle, rest))
            elif kind == "STREAM":
                # packet in progress (1 or 0) and its header ahead of this edge
                inputs.stream.append((cycle, bool(int(rest[0])), int(rest[1], 16)))
            elif kind == "ECC":
                # bits flipped in a RAM word, and the cycle that word was written when it was
                # flipped while resident
                written = int(rest[3]) if len(rest) > 3 else None
                inputs.ecc.append((cycle, rest[0], int(rest[1]), int(rest[2]), written))
            elif kind == "ECC_READ":
                inputs.ecc_reads.append((cycle, rest[0], int(rest[1])))
            elif kind == "SPEC_ECC":
                # lane, bank, number of bits flipped, bank address (512 * slot + bin)
                # and the flipped bits of the 39-bit word
                pattern = int(rest[4], 16)
                if bin(pattern).count("1") != int(rest[2]) or pattern >> 39:
                    raise ValueError(f"flipped bits {rest[4]} of a {rest[2]}-bit flip")
                inputs.spec_ecc.append((cycle, int(rest[0]), int(rest[1]), pattern, int(rest[3])))
            elif kind == "SPEC_ECC_READ":
                inputs.spec_ecc_reads.append((cycle, int(rest[0]), int(rest[1]), int(rest[2])))
            elif kind == "SNAP_ECC":
                # number of bits flipped, ring address and the flipped bits of the 39-bit word
                pattern = int(rest[2], 16)
                if bin(pattern).count("1") != int(rest[0]) or pattern >> 39:
                    raise ValueError(f"flipped bits {rest[2]} of a {rest[0]}-bit flip")
                inputs.snap_ecc.append((cycle, int(rest[1]), pattern))
            elif kind == "BURST":
                number, level, range_index, instances = (int(value, 16) for value in rest[:4])
                inputs.bursts.append((cycle, number, level, range_index, instances))
            elif kind == "UPSET":
                # one copy of a configuration word, which the vote hides and the scrubber
                # corrects, so the model takes no action on it
                inputs.upsets.append((cycle, int(rest[0]), int(rest[1]), int(rest[2])))
            else:
                raise LogError(f"{path}:{number}: unknown entry {kind}")
        except (IndexError, ValueError) as error:
            raise LogError(f"{path}:{number}: cannot parse '{' '.join(parts)}': {error}") from error
    return inputs



GROUP_READ_FIELDS = ("done", "setup", "channel", "flux", "lost", "sent", "resident")


def read_group_reads(path: str | Path) -> list[dict]:
    """Group reads as the testbench logs them, one dict per read; a malformed line raises LogError."""
    reads = []
    for number, parts in rows(path):
        if len(parts) != len(GROUP_READ_FIELDS):
            raise LogError(f"{path}:{number}: expected {len(GROUP_READ_FIELDS)} fields in '{' '.join(parts)}'")
        try:
            reads.append(dict(zip(GROUP_READ_FIELDS, (int(part) for part in parts))))
        except ValueError as error:
            raise LogError(f"{path}:{number}: cannot parse '{' '.join(parts)}': {error}") from error
    return reads


@dataclass
class FeedLog:
    """The burst feed as the port showed it: lane entries, live changes and the last cycle logged."""

    # (cycle, 52 lane bits) at every cycle with a valid lane or a change of the lane bits
    lanes: list = field(default_factory=list)
    # (cycle, live) at the first cycle logged and at every change
    live: list = field(default_factory=list)
    # cycles at which some bit of the feed was unknown
    unknown: list = field(default_factory=list)
    end: int = 0


def read_feed(path: str | Path) -> FeedLog:
    """Parse a feed log ("<cycle> F <hex>", "<cycle> L <bit>", "<cycle> X", "<cycle> END")."""
    feed = FeedLog()
    ended = False
    for number, parts in rows(path):
        try:
            cycle, kind = int(parts[0]), parts[1]
            if kind == "F":
                feed.lanes.append((cycle, int(parts[2], 16)))
            elif kind == "L":
                feed.live.append((cycle, int(parts[2])))
            elif kind == "X":
                feed.unknown.append(cycle)
            elif kind == "END":
                feed.end = cycle
                ended = True
            else:
                raise LogError(f"{path}:{number}: unknown entry {kind}")
        except (IndexError, ValueError) as error:
            raise LogError(f"{path}:{number}: cannot parse '{' '.join(parts)}': {error}") from error
    if not ended:
        raise LogError(f"{path}: no END line, the run did not finish its log")
    return feed
