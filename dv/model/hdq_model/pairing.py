"""Dual-gain pairing: match events at their qualification, keep one report of each matched pulse."""

from __future__ import annotations

from dataclasses import dataclass, replace

NUM_SLOTS = 4

# Port timing of the specification, in cycles
PAIR_SETTING_CYCLE = 22  # PAIR and PAIR_WINDOW at M(q) + 22, q the later qualification
STAGE_CYCLE = 31  # a report passes, or is absorbed by, the stage at M(R) + slot + 31


@dataclass
class Match:
    high: object  # ChannelEvent of the high-gain channel
    low: object
    first: object | None = None  # the event whose report decides
    keep_low: bool = False


def stage_cycle(timeline, event) -> int:
    return timeline.edge_of(event.report, event.channel % NUM_SLOTS) + STAGE_CYCLE


def pair_of(system, channel: int):
    """(high, low) of the enabled pair that names the channel, or None."""
    for enable, high, low in system.pairs:
        if enable and channel in (high, low):
            return high, low
    return None


def match_events(events, timeline, system_at) -> dict:
    """Match events by their qualification samples; returns a Match for each event matched.

    Events are taken in order of qualification. An event that qualifies at q
    is matched with the other channel's event that qualified at q' with
    q - q' <= PAIR_WINDOW and is not matched yet, under PAIR and PAIR_WINDOW
    in force at M(q) + 22. A channel has at most one event in any 16
    samples, because its report point is at least q + 16. An event whose
    report point lies before q (only after a forced apply) is not matched.
    """
    matches = {}
    latest = {}  # channel -> its last event so far
    for event in sorted(events, key=lambda event: (event.qualified, event.channel)):
        setting_cycle = timeline.edge_of(event.qualified) + PAIR_SETTING_CYCLE
        system = system_at(setting_cycle)
        names = pair_of(system, event.channel)
        if names is not None:
            high, low = names
            other = low if event.channel == high else high
            partner = latest.get(other)
            # a forced apply can report the partner before this event
            # qualifies, and then it went out alone
            if partner is not None and id(partner) not in matches and event.qualified - partner.qualified <= system.pair_window:
                if partner.report >= event.qualified:
                    pair = (event, partner) if event.channel == high else (partner, event)
                    match = Match(*pair)
                    matches[id(event)] = matches[id(partner)] = match
        latest[event.channel] = event
    return matches


def saturated_by(event, report_point: int) -> bool:
    """A sample of the event from its open to the report point is saturated.

    Samples after the close are left out when the fall run has qualified by
    the report point.
    """
    if event.first_sat < 0:
        return False
    last = event.close if event.close_last <= report_point else report_point
    return event.first_sat <= last


def decide(match: Match) -> None:
    """The first report to reach the stage decides; the high gain counts first in a tie."""
    high, low = match.high, match.low
    order_high = (high.report, high.channel % NUM_SLOTS, 0)
    order_low = (low.report, low.channel % NUM_SLOTS, 1)
    match.first = high if order_high <= order_low else low
    match.keep_low = saturated_by(high, match.first.report)


def apply_pairing(reports: list, events, timeline, system_at) -> list:
    """Mark kept reports PAIRED (and GAIN_LOW) and absorbed reports; returns the absorbed.

    `reports` carry their own veto verdict and packet. An absorbed report
    never reaches admission and counts only in MERGED, at its stage cycle.
    """
    matches = match_events(events, timeline, system_at)
    for match in {id(match): match for match in matches.values()}.values():
        decide(match)
    absorbed = []
    for report in reports:
        match = matches.get(id(report.event))
        if match is None:
            continue
        kept = match.low if match.keep_low else match.high
        if report.event is kept:
            report.packet = replace(report.packet, paired=True, gain_low=match.keep_low)
        else:
            report.absorbed = True
            absorbed.append(report)
    return absorbed
