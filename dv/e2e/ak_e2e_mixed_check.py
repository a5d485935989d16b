#!/usr/bin/env python3
"""Ackee-PDC checks of the mixed random run"""

import argparse
import json
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ak_compare import read_streams            # noqa: E402
from ak_e2e_check import align                 # noqa: E402
from ak_e2e_front_check import bounded, counters  # noqa: E402
from ak_e2e_trig_check import check_desc_table  # noqa: E402
from ak_e2e_verdict import Checks, verdict     # noqa: E402
from ak_stim import read_log                   # noqa: E402

# A stalled zone holds the walk of every zone, and the backlog drains at the rate left over by the
# target load (1 - 0.84 cluster per cycle), so a stall of S cycles is cleared within 8 S. The end-marker
# bound of the reference needs every zone ready and the store at its budget rates, which a drain exceeds,
# so those end markers are only reported.
DRAIN_FACTOR = 8
STORE_USED = 0x054
REG_CTRL = 0x008
CTRL_COUNTER_CLEAR, CTRL_ERRLOG_CLEAR = 1 << 3, 1 << 2
F_INCOMPLETE = 1 << 5
CAUSE_INCOMPLETE, SOURCE_WRITER = 5, 18

# Cycles either side of a clear in which an increment may or may not survive it
CLEAR_MARGIN = 2

# Cycles from the commit of a cluster to its store, as the model's grant slack
STORE_SLACK = 64

# Entries that can wait through an error-log clear: the writer's own queue and its queue of the log
WRITER_WAITING = 16 + 2


def report(text):
    print(f"[mixed] {text}", flush=True)


class Run(Checks):
    """The parts of the trigger checker's run that its descriptor check reads."""

    def __init__(self, expected, notes):
        self.crossings = {entry["crossing"]: entry for entry in expected["crossings"]}
        self.notes = {"D": notes["D"]}
        super().__init__(report)

    def tick(self, absolute):
        entry = self.crossings.get(absolute)
        return None if entry is None else entry["tick"]


def read_notes(folder):
    notes = defaultdict(list)
    with open(os.path.join(folder, "mixed.log")) as source:
        for line in source:
            fields = line.split()
            if fields:
                notes[fields[0]].append(fields[1:])
    return notes


def on_time(args, expected, zones, notes):
    """End markers within (W + 1) P + 64 cycles of the tick, except behind a zone stall."""
    errors = []
    stalls = [(int(start), int(end)) for start, end, _ in notes["STALL"]]
    bound = (args.window + 1) * args.period + 64
    checked = exempt = 0
    late, exempt_late = [], []
    for zone, entry, cycle, end, _ in align(zones, expected["crossings"]):
        if entry["tick"] is None or entry["closing"] == "resync" or entry["optional"] or entry["wild"]:
            continue
        tick = entry["tick"]
        if any(tick + bound >= start and tick <= stop + DRAIN_FACTOR * (stop - start) for start, stop in stalls):
            exempt += 1
            if cycle - tick > bound:
                exempt_late.append(cycle - tick)
            continue
        checked += 1
        if cycle - tick > bound:
            late.append((zone, entry["cn"], cycle - tick))
    report(f"end markers: {checked} checked against {bound} cycles, {exempt} behind one of {len(stalls)} zone "
           f"stalls, {len(late)} late")
    report(f"end markers behind stalls, not bounded by the reference: {len(exempt_late)} beyond {bound} cycles"
           + (f", the latest at {max(exempt_late)}" if exempt_late else ""))
    if late:
        zone, cn, lag = late[0]
        errors.append(f"{len(late)} end markers later than {bound} cycles, first zone {zone} crossing {cn} "
                      f"at {lag} cycles")
    if checked < exempt:
        errors.append(f"only {checked} end markers checked for latency, {exempt} left out behind stalls")
    return errors


def counter_reads(expected, notes):
    """Counters read during traffic never fall, and STORE_USED stays within the model's peak."""
    errors = []
    last = {}
    peak = expected["counters"].get("store_peak_hi", 0)
    restarts = [int(fields[0]) for fields in notes["RESTART"]]
    for cycle, address, value in notes["C"]:
        cycle, address, value = int(cycle), int(address, 16), int(value)
        if address == STORE_USED:
            if value > min(peak + 64, 4092):
                errors.append(f"STORE_USED {value} at cycle {cycle}, model peak {peak} plus 64")
            continue
        if address in last and value < last[address][1]:
            errors.append(f"counter 0x{address:03x} fell from {last[address][1]} at cycle {last[address][0]} "
                          f"to {value} at cycle {cycle}")
        last[address] = (cycle, value)
    report(f"counter reads: {len(notes['C'])} during traffic over {len(last)} counters, "
           f"{len(restarts)} resync restarts, none may fall")
    return errors


def stimulus(folder, notes):
    """The run carried every kind of stimulus it was meant to."""
    faults = defaultdict(int)
    with open(os.path.join(folder, "intent.log")) as intent:
        for line in intent:
            fields = line.split()
            if fields and fields[0] == "X":
                faults[fields[3]] += 1
    stalls, bursts, counter_count, table_count, resyncs = (int(v) for v in notes["TALLY"][0])
    report(f"stimulus: {faults['corrupt']} corrupted words, {faults['slip']} forced misalignments, {stalls} zone "
           f"stalls, {bursts} accept bursts, {counter_count} counter reads, {table_count} descriptor reads, "
           f"{resyncs} resyncs, {len(notes['SWAP'])} translator swaps")
    errors = []
    wanted = {"corrupted words": faults["corrupt"], "forced misalignments": faults["slip"], "zone stalls": stalls,
              "accept bursts": bursts, "counter reads": counter_count, "descriptor reads": table_count}
    for name, count in wanted.items():
        if not count:
            errors.append(f"no {name} in the run")
    if resyncs != 1:
        errors.append(f"{resyncs} resyncs run, expected 1")
    return errors


def counters_since_clear(folder, expected, readout, notes):
    """Counters read after the run against what the model and the ports show after the last counter clear."""
    errors = []
    stim = read_log(os.path.join(folder, "stim.log"), progress=lambda text: None)
    clears = [cycle for cycle, address, data, strobes, slverr in stim.writes
              if address == REG_CTRL and data & CTRL_COUNTER_CLEAR and not slverr]
    bursts = notes["CLEAR_BURST"]
    if not clears or not bursts:
        return ["no counter clear in traffic"]
    start, stop, count = (int(value) for value in bursts[0])
    report(f"counter clears: {count + 1} in the burst from cycle {start} to {stop}, {len(clears)} in the run")
    cleared = clears[-1]
    read_at = int(notes["READ"][0][0])
    values = {name: int(value) for name, value in notes["COUNTER"]}
    low_at, high_at = cleared + CLEAR_MARGIN, cleared - CLEAR_MARGIN

    # Accepts and events as seen on the ports
    accepts_lo = sum(1 for cycle, _ in stim.accepts if low_at < cycle < read_at)
    accepts_hi = sum(1 for cycle, _ in stim.accepts if high_at <= cycle < read_at)
    bounded(errors, report, "ACCEPTS", values["0x150"], accepts_lo, accepts_hi)
    trailers_lo = [beat for cycle, beat, last in readout if last and low_at < cycle < read_at]
    trailers_hi = [beat for cycle, beat, last in readout if last and high_at <= cycle < read_at]
    bounded(errors, report, "EVENTS", values["0x154"], len(trailers_lo), len(trailers_hi))
    for flag in range(10, 13):
        low = sum(1 for beat in trailers_lo if (beat >> 32) >> flag & 1)
        high = sum(1 for beat in trailers_hi if (beat >> 32) >> flag & 1)
        bounded(errors, report, f"FLAG_COUNT[{flag}]", values[f"flag{flag}"], low, high)

    # Closes after the clear, from the model's close windows
    closed_lo = [e for e in expected["crossings"] if e["lo"] > low_at and e["hi"] < read_at and not e["optional"]]
    closed_hi = [e for e in expected["crossings"] if e["hi"] >= high_at and e["lo"] < read_at]
    bounded(errors, report, "CLOSED", values["0x168"], len(closed_lo), len(closed_hi))
    for flag in range(10):
        low = sum(1 for e in closed_lo if not e["wild"] and e["must"] >> flag & 1)
        high = sum(1 for e in closed_hi if e["wild"] or e["may"] >> flag & 1)
        bounded(errors, report, f"FLAG_COUNT[{flag}]", values[f"flag{flag}"], low, high)
    # Hits count when they are stored, so a crossing open at the read counts the hits stored so far, and one
    # open at the clear only those stored after it. No hit of a crossing arrives before its tick.
    stored_lo = sum(len(e["records"]) for e in expected["crossings"]
                    if e["tick"] is not None and e["tick"] > low_at and e["hi"] < read_at and not e["wild"])
    stored_hi = sum(len(e["records"]) + len(e["maybe"]) + (1000 if e["wild"] else 0) for e in expected["crossings"]
                    if e["tick"] is not None and e["tick"] < read_at and e["hi"] >= high_at)

    # Crossings that never close leave the expectation, but their hits are stored
    listed = {e["crossing"] for e in expected["crossings"]}
    unlisted = [cluster[0] for cluster in expected["clusters"] if cluster[2] not in listed]
    stored_lo += sum(1 for cycle in unlisted if low_at < cycle and cycle + STORE_SLACK < read_at)
    stored_hi += sum(1 for cycle in unlisted if high_at - STORE_SLACK <= cycle < read_at)
    bounded(errors, report, "CLUSTERS", values["0x164"], stored_lo, stored_hi)
    if not closed_lo or not trailers_lo:
        errors.append("no close or no event after the last counter clear, so the counts cannot fail")
    return errors


def errlog_after_clear(expected, notes):
    """Error-log entries popped after the clear in traffic against the model's incomplete crossings."""
    errors = []
    if not notes["ERRLOG_CLEAR"] or not notes["ERRLOG_DRAINED"]:
        return ["no error-log clear in traffic"]
    cleared = int(notes["ERRLOG_CLEAR"][0][0])
    drained = int(notes["ERRLOG_DRAINED"][0][0])
    entries = [(int(cycle), int(first, 16), int(detail, 16)) for cycle, first, detail in notes["ENTRY"]]
    first_pop = entries[0][0] if entries else drained
    incomplete = [e for e in expected["crossings"] if e["tick"] is not None and e["must"] & F_INCOMPLETE
                  and not e["optional"]]

    # Every entry is an incomplete close of link 2 on a crossing the model closes incomplete
    named = []
    for cycle, first, detail in entries:
        cause, source, cn, mask = (first >> 26) & 0x1F, (first >> 21) & 0x1F, first & 0xFFF, detail & 0xFFFF
        owners = [e for e in expected["crossings"] if e["cn"] == cn and e["tick"] is not None
                  and e["tick"] < cycle and e["lo"] < cycle]
        owner = max(owners, key=lambda e: e["tick"]) if owners else None
        if cause != CAUSE_INCOMPLETE or source != SOURCE_WRITER or mask != 1 << 2:
            errors.append(f"entry popped at cycle {cycle}: cause {cause}, source {source}, detail 0x{mask:04x}, "
                          f"expected an incomplete close of link 2 (cause 5, source 18, detail 0x0004)")
        elif owner is None or not owner["may"] & F_INCOMPLETE:
            errors.append(f"entry popped at cycle {cycle} names crossing {cn}, which the model does not close "
                          "incomplete")
        else:
            named.append(owner)

    # In crossing order, with nothing from before the clear but what the writer's queues can hold
    order = [e["crossing"] for e in named]
    if order != sorted(set(order)):
        errors.append(f"entries after the clear are not in crossing order or repeat: {[e['cn'] for e in named]}")
    older = [e for e in named if e["hi"] < cleared]
    if len(older) > WRITER_WAITING:
        errors.append(f"{len(older)} entries closed before the clear, the writer's queues hold {WRITER_WAITING}")

    # Every crossing surely closed incomplete between the clear and the first pop is there
    wanted = [e for e in incomplete if e["lo"] > cleared + CLEAR_MARGIN and e["hi"] < first_pop]
    missing = [e["cn"] for e in wanted if e["crossing"] not in order]
    report(f"error log: cleared at cycle {cleared}, {len(entries)} entries popped from cycle {first_pop}, "
           f"{len(older)} of crossings closed before the clear, {len(wanted)} incomplete closes the model places "
           f"after the clear, {len(missing)} of them missing")
    if not wanted:
        errors.append("the model places no incomplete close between the clear and the first pop")
    if missing:
        errors.append(f"incomplete closes after the clear missing from the log: crossings {missing}")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    parser.add_argument("--latency", type=int, default=1000)
    parser.add_argument("--counters-only", action="store_true",
                        help="compare only the counters read after the run, for the directed cases")
    parser.add_argument("--clears", action="store_true",
                        help="compare the counters and the error log after the clears in traffic")
    args = parser.parse_args()

    with open(os.path.join(args.folder, "expected.json")) as source:
        expected = json.load(source)
    zones, readout = read_streams(os.path.join(args.folder, "streams.log"))
    notes = read_notes(args.folder)
    front = defaultdict(list)
    for fields in open(os.path.join(args.folder, "front.log")) if os.path.exists(
            os.path.join(args.folder, "front.log")) else []:
        fields = fields.split()
        if fields:
            front[fields[0]].append(fields[1:])
    notes["SWAP"] = front["SWAP"]

    if args.clears:
        errors = counters_since_clear(args.folder, expected, readout, notes)
        errors += errlog_after_clear(expected, notes)
        return verdict(errors, report, 20)

    if args.counters_only:
        errors = counters(notes, args.folder, expected, readout, report)
        for fields in notes["DISABLE"] + notes["ENABLE"]:
            if int(fields[2]) == 0:
                errors.append(f"link {fields[0]} was not inside a frame at cycle {fields[1]}")
        report(f"{len(notes['DISABLE'])} disables and {len(notes['ENABLE'])} enables inside frames")
        if not notes["DISABLE"]:
            errors.append("no link disabled")
        return verdict(errors, report, 20)

    errors = stimulus(args.folder, notes)
    errors += on_time(args, expected, zones, notes)
    errors += counter_reads(expected, notes)
    errors += counters(notes, args.folder, expected, readout, report)
    run = Run(expected, notes)
    check_desc_table(run, args)
    errors += run.errors

    return verdict(errors, report, 20)


if __name__ == "__main__":
    sys.exit(main())
