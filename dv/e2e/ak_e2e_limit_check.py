#!/usr/bin/env python3
"""Ackee-PDC checks of the accept-loss and late-link cases"""

import argparse
import bisect
import json
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ak_compare import read_streams          # noqa: E402
from ak_e2e_check import align               # noqa: E402
from ak_e2e_trig_check import kind, read_notes, readout_bound, split_events  # noqa: E402
from ak_e2e_verdict import Checks, verdict                                   # noqa: E402

QUEUE = 32
ANSWERED = 1023
CAUSE_OVERFLOW, SOURCE_TRIGGER = 10, 21
F_LATE = 1 << 6
BEHIND_TICK = 2


def report(text):
    print(f"[limit] {text}", flush=True)


class Run(Checks):
    def __init__(self, folder):
        with open(os.path.join(folder, "expected.json")) as source:
            self.expected = json.load(source)
        self.zones, readout = read_streams(os.path.join(folder, "streams.log"))
        self.accepts, self.writes = [], []
        with open(os.path.join(folder, "stim.log")) as log:
            for line in log:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "A":
                    self.accepts.append((int(fields[1]), int(fields[2])))
                elif fields[0] == "W":
                    self.writes.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16), int(fields[5])))
        self.notes, self.values = read_notes(os.path.join(folder, "limit.log"))
        self.events = split_events(readout)
        super().__init__(report)

    def value(self, name):
        if name not in self.values:
            self.fail(f"value {name} missing from limit.log")
            return -1
        return self.values[name]

    def crossing_at(self, cycle):
        """Current crossing number at a cycle, from the ticks of the model."""
        ticks = sorted((e["tick"], e["cn"]) for e in self.expected["crossings"] if e["tick"] is not None)
        position = bisect.bisect_right([tick for tick, _ in ticks], cycle)
        return ticks[position - 1][1] if position else 0


def check_accepts_lost(run, args):
    burst, released, after = run.marker("burst")[0], run.marker("released")[0], run.marker("after")[0]
    members = [index for index, (cycle, _) in enumerate(run.accepts) if burst < cycle < released]
    total = len(members)
    beyond = total - QUEUE - ANSWERED
    report(f"{total} accepts into the stalled readout: {QUEUE} take an entry, {ANSWERED} are answered by "
           f"overflow events and {beyond} get no event")
    if beyond <= 0:
        run.fail(f"only {total} accepts in the burst, too few to pass {ANSWERED} overflow events")
        return
    first = members[0]
    if first != run.value("accepts_before"):
        run.fail(f"ACCEPTS {run.value('accepts_before')} before the burst, {first} accepts logged")

    # Counters with the readout stalled
    lost = run.value("stalled_lost")
    report(f"stalled: ACCEPTS {run.value('stalled_accepts')}, EVENTS {run.value('stalled_events')}, "
           f"ACCEPTS_LOST {lost}")
    if run.value("stalled_accepts") != first + total:
        run.fail(f"ACCEPTS {run.value('stalled_accepts')} after the burst, {first + total} accepts sent")
    if run.value("stalled_events") != first:
        run.fail(f"EVENTS {run.value('stalled_events')} with the readout stalled, {first} before the burst")
    if lost != beyond:
        run.fail(f"ACCEPTS_LOST {lost}, {beyond} accepts beyond the {ANSWERED} answered ones")

    # The log holds the first lost accepts in order, and what it could not hold is counted in LOST
    lost_cids = [run.accepts[index] for index in members[QUEUE + ANSWERED:]]
    entries = [(int(c), int(f, 16), int(d, 16)) for c, f, d, tag in run.notes["E"] if tag == "stalled"]
    fill, dropped = run.value("stalled_fill"), run.value("stalled_log_lost")
    report(f"error log: FILL {fill}, LOST {dropped}, {len(entries)} entries popped")
    if fill != QUEUE:
        run.fail(f"ERRLOG_STATUS.FILL {fill} after {beyond} lost accepts, expected a full log of {QUEUE}")
    if len(entries) + dropped != beyond:
        run.fail(f"{len(entries)} entries popped and {dropped} dropped, {beyond} accepts lost")
    for number, ((cycle, first_word, detail), (accepted, cid)) in enumerate(zip(entries, lost_cids)):
        cause, source, cn = (first_word >> 26) & 0x1F, (first_word >> 21) & 0x1F, first_word & 0xFFF
        near = {run.crossing_at(accepted + step) for step in (0, 1, 2)}
        if cause != CAUSE_OVERFLOW or source != SOURCE_TRIGGER or detail & 0xFFFF != cid or cn not in near:
            run.fail(f"log entry {number}: cause {cause}, source {source}, crossing {cn}, detail 0x{detail:04x}; "
                     f"expected cause 10, source 21, crossing {sorted(near)}, detail 0x{cid:04x} of the accept at "
                     f"cycle {accepted}")
            break
    else:
        report(f"log entries: the {min(len(entries), beyond)} popped name the lost accepts in order")

    # Events of the burst in accept order: 32 full, 1,023 overflow, then the accept after the drain
    burst_events = [event for event in run.events if event[0] > burst]
    kinds = [kind(event) for event in burst_events]
    report(f"events after the burst: {len(burst_events)}, {kinds[:QUEUE].count('full')} full of the first "
           f"{QUEUE}, {kinds[QUEUE:QUEUE + ANSWERED].count('overflow')} overflow of the next {ANSWERED}")
    if len(burst_events) != QUEUE + ANSWERED + 1:
        run.fail(f"{len(burst_events)} events after the burst, expected {QUEUE + ANSWERED} and one for the accept "
                 "after the drain")
    if kinds[:QUEUE] != ["full"] * QUEUE:
        run.fail(f"the first {QUEUE} events of the burst are not all full events: {kinds[:QUEUE]}")
    if kinds[QUEUE:QUEUE + ANSWERED] != ["overflow"] * ANSWERED:
        run.fail(f"events {QUEUE} to {QUEUE + ANSWERED - 1} of the burst are not all overflow events")
    for offset, event in enumerate(burst_events[:QUEUE + ANSWERED]):
        number = (event[1] >> 12) & 0xFF
        if number != (first + offset) & 0xFF:
            run.fail(f"event {offset} of the burst has number {number}, expected {(first + offset) & 0xFF}")
            break
    if len(burst_events) == QUEUE + ANSWERED + 1:
        last = burst_events[-1]
        number, wanted = (last[1] >> 12) & 0xFF, (first + total) & 0xFF
        report(f"event of the accept after the drain: {kind(last)}, number {number}, expected {wanted}")
        if number != wanted or kind(last) != "full" or last[0] < after:
            run.fail(f"event of the accept after the drain: {kind(last)}, number {number}, expected a full event "
                     f"numbered {wanted}")

    # ACCEPTS is EVENTS plus ACCEPTS_LOST once the queue has drained
    for stage in ("drained", "final"):
        accepts, events, lost = (run.value(f"{stage}_{name}") for name in ("accepts", "events", "lost"))
        report(f"{stage}: ACCEPTS {accepts}, EVENTS {events}, ACCEPTS_LOST {lost}")
        if accepts != events + lost:
            run.fail(f"{stage}: ACCEPTS {accepts} is not EVENTS {events} plus ACCEPTS_LOST {lost}")
    if run.value("drained_overflow") != ANSWERED:
        run.fail(f"FLAG_COUNT[10] {run.value('drained_overflow')} after the drain, {ANSWERED} overflow events")

    # The model agrees on the lost accepts
    lost_lo, lost_hi = run.expected["counters"].get("accepts_lost", [0, 0])
    report(f"model: {lost_lo} to {lost_hi} accepts get no event")
    if not lost_lo <= beyond <= lost_hi:
        run.fail(f"the model places {lost_lo} to {lost_hi} lost accepts, the burst loses {beyond}")

    # Readout bound over the events that were sent, counted in ready cycles
    kept = [wanted for index, wanted in enumerate(run.expected["events"])
            if index not in set(members[QUEUE + ANSWERED:])]
    readout_bound(run.events, {"events": kept, "crossings": run.expected["crossings"]}, run.zones, run.writes,
                  [(int(c), int(v)) for c, v in run.notes["R"]], lambda index, event: False, run.fail)


def check_late_link(run, args):
    start, stop = run.marker("late")[0], run.marker("on_time")[0]
    crossings = [entry for entry in run.expected["crossings"] if entry["tick"] is not None and not entry["optional"]]
    sent, late = run.value("late_sent"), run.value("late_hits")
    model_late = run.expected["counters"]["late_hits"]

    # Every hit of a slipped link must be committed after the tick that closes its crossing at the
    # latest. Only then is it late whatever the merger's order and the progress, so the reference
    # alone decides it and the counts below can be exact.
    slipped = (0, 1) if args.case == "top_slipped_pair" else (0,)
    ticks = {entry["crossing"]: entry["tick"] for entry in run.expected["crossings"]}
    hits = [(cycle, crossing) for cycle, link, crossing, *_ in run.expected["clusters"] if link in slipped]
    undecided = []
    margins = []
    for cycle, crossing in hits:
        closer = ticks.get(crossing + args.window + 1)
        if closer is None or cycle < closer + BEHIND_TICK:
            undecided.append((cycle, crossing))
        else:
            margins.append(cycle - closer)
    report(f"{len(hits)} hits of links {list(slipped)} committed, {len(margins)} at least {BEHIND_TICK} cycles "
           f"after tick n + W + 1 of their crossing n, least margin {min(margins, default=0)} cycles")
    if len(hits) != sent:
        run.fail(f"the model decoded {len(hits)} hits of links {list(slipped)}, the testbench sent {sent}")
    if undecided:
        cycle, crossing = undecided[0]
        run.fail(f"{len(undecided)} hits committed before their crossing's latest close, which the reference "
                 f"does not make late, first of crossing {crossing} at cycle {cycle}")

    report(f"{sent} hits sent for closed crossings, LATE_HITS {late}, model {model_late}")
    if late != sent or model_late != sent:
        run.fail(f"LATE_HITS {late}, {sent} hits sent for closed crossings and {model_late} late in the model")

    # Every crossing closed, its end marker on every zone
    matched = align(run.zones, run.expected["crossings"])
    zones = defaultdict(set)
    first_end = {}
    for zone, entry, cycle, end, _ in matched:
        zones[entry["crossing"]].add(zone)
        first_end[entry["crossing"]] = min(first_end.get(entry["crossing"], cycle), cycle)
    missing = [entry["cn"] for entry in crossings if len(zones[entry["crossing"]]) != 8]
    report(f"{len(crossings)} crossings the model closes, {len(crossings) - len(missing)} with an end marker on "
           "all 8 zones")
    if missing:
        run.fail(f"{len(missing)} crossings without an end marker on every zone, first {missing[:5]}")
    if run.value("closed") < len(crossings):
        run.fail(f"CLOSED {run.value('closed')}, the model closes {len(crossings)} crossings")

    # End markers against the reference bound, and how long the closes of the late phase waited
    bound = (args.window + 1) * args.period + 64
    phase = [entry for entry in crossings if start <= entry["tick"] < stop and entry["crossing"] in first_end]
    worst = max((first_end[e["crossing"]] - e["tick"] for e in phase), default=0)
    waits = [first_end[e["crossing"]] - e["lo"] for e in phase if e["closing"] == "early"]
    report(f"late phase: {len(phase)} crossings, worst end marker {worst} cycles after its strobe against "
           f"(W + 1) P + 64 = {bound}")
    report(f"late phase: first end marker at most {max(waits, default=0)} cycles after the earliest close the "
           f"model allows, over {len(waits)} early closes; the reference bounds no merger wait behind older "
           "heads, so the progress that closes a crossing early has no bound of its own")
    if worst > bound:
        run.fail(f"an end marker of the late phase came {worst} cycles after its strobe, bound {bound}")
    if not phase:
        run.fail("no crossing in the late phase")

    # Events that read a crossing after its late hits carry the late flag
    flagged = sum(1 for event in run.events if kind(event) == "full" and (event[1] >> 20) & F_LATE)
    report(f"{len(run.events)} events, {flagged} with the late flag in the header")
    if not flagged:
        run.fail("no event header carries the late flag")


CASES = {"top_accepts_lost": check_accepts_lost, "top_slipped_link": check_late_link,
         "top_slipped_pair": check_late_link}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    parser.add_argument("--latency", type=int, default=1000)
    args = parser.parse_args()
    run = Run(args.folder)
    report(f"{args.case}: {len(run.accepts)} accepts, {len(run.events)} events")
    CASES[args.case](run, args)
    return verdict(run.errors, report)


if __name__ == "__main__":
    sys.exit(main())
