#!/usr/bin/env python3
"""Ackee-PDC checks of the resync cases: step 8 in time, and the events of the accepts around each restart"""

import argparse
import bisect
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))

from ak_compare import read_streams, zone_members  # noqa: E402
from ak_e2e_verdict import verdict                  # noqa: E402
from ak_resync import resync_spans, walk, zone_ends  # noqa: E402
from ak_stim import RESYNC_MAX, read_log  # noqa: E402

REG_CTRL = 0x008
REG_STATUS = 0x00C
STATUS_WAIT_MARK = 1 << 8
# Edges by which a STATUS read may trail the status bit it returns
READ_EDGES = 4
F_RESYNC = 1 << 12


def report(text):
    print(f"[resync] {text}", flush=True)


def split_events(readout):
    """Events of the readout: cycle of the header, event number, header count and final flags."""
    events, beats = [], []
    for cycle, beat, last in readout:
        beats.append((cycle, beat))
        if last:
            header, trailer = beats[0][1], beats[-1][1]
            events.append((beats[0][0], (header >> 12) & 0xFF, (header >> 36) & 0x3FFF,
                           (trailer >> 32) & 0xFFFF, len(beats) - 2))
            beats = []
    return events


def event_checks(stim, spans, timeline, readout):
    """Every accept gets exactly one event, in accept order, numbered from 0 after the reset and after each
    restart, and an accept sampled from a resync write to its marked strobe gets an empty event flagged
    resync."""
    errors = []
    starts = sorted(era.start for era in timeline.eras)
    accepts = sorted(cycle for cycle, _ in stim.accepts if not timeline.in_reset(cycle))
    numbers, counted = [], {}
    for cycle in accepts:
        run = bisect.bisect_right(starts, cycle) - 1
        numbers.append(counted.get(run, 0) & 0xFF)
        counted[run] = counted.get(run, 0) + 1
    events = split_events(readout)
    report(f"{len(accepts)} accepts in {len(counted)} runs of event numbers, {len(events)} events")
    if len(events) != len(accepts):
        errors.append(f"{len(events)} events for {len(accepts)} accepts")
    windows = [(span["write"], span["restart"]) for span in spans if span["restart"] is not None]
    wrong_number, not_resync, in_resync = [], [], 0
    for index, (cycle, (start, number, count, final, records)) in enumerate(zip(accepts, events)):
        if number != numbers[index]:
            wrong_number.append((index, cycle, number, numbers[index]))
        if any(write <= cycle <= restart for write, restart in windows):
            in_resync += 1
            if count or records or not final & F_RESYNC:
                not_resync.append((index, cycle, count, records, final))
    report(f"{in_resync} accepts sampled from a resync write to its marked strobe, {len(not_resync)} of them "
           f"not answered by an empty resync event; {len(wrong_number)} events numbered out of their run")
    if wrong_number:
        index, cycle, number, want = wrong_number[0]
        errors.append(f"{len(wrong_number)} events numbered out of their run, first event {index} for the accept "
                      f"at cycle {cycle}: number {number}, expected {want}")
    if not_resync:
        index, cycle, count, records, final = not_resync[0]
        errors.append(f"{len(not_resync)} accepts in a resync not answered by an empty resync event, first event "
                      f"{index} for the accept at cycle {cycle}: count {count}, {records} records, final flags "
                      f"0x{final:04x}")
    return errors


def zero_checks(expected, zones, timeline, late_hits):
    """After every restart the new crossing 0 closes early only once every enabled link is complete through
    it, and otherwise at its latest tick, so none of its end markers comes before the earliest close of the
    model. Its records and flags are those of the model, and LATE_HITS stays within the model's late hits."""
    errors = []
    crossings = expected["crossings"]
    by_number = {entry["crossing"]: entry for entry in crossings}
    seen = {zone: walk(zone_ends(zones[zone]), crossings)[0] for zone in range(8)}
    restarts = [era for era in timeline.eras if era.kind == "resync"]
    checked = 0
    for number, era in enumerate(restarts):
        entry = by_number.get(era.base)
        if entry is None or entry["optional"] or entry["wild"]:
            report(f"restart {number} at cycle {era.start}: the model leaves the new crossing 0 open, not checked")
            continue
        checked += 1
        tick, lo = entry["tick"], entry["lo"]
        ends, early, counts, flagged = [], [], [], []
        for zone in range(8):
            found = seen[zone].get(era.base, [])
            if len(found) != 1:
                errors.append(f"restart {number}, zone {zone}: {len(found)} end markers for the new crossing 0")
                continue
            cycle, _, flags, count, _ = found[0]
            ends.append((cycle, zone, flags, count))
            definite = sum(1 for record in entry["records"] if zone_members(record, zone))
            maybe = sum(1 for record in entry["maybe"] if zone_members(record, zone))
            if cycle < lo:
                early.append((cycle, zone, flags, count))
            if not definite <= count <= definite + maybe:
                counts.append((zone, cycle, count, definite, maybe))
            if flags & entry["must"] != entry["must"] or flags & ~entry["may"]:
                flagged.append((zone, cycle, flags))
        if ends:
            first, last = min(ends), max(ends)
            report(f"restart {number}: new crossing 0 ticked at cycle {tick}, closing {entry['closing']} at cycle "
                   f"{lo} or later ({lo - tick} cycles after its strobe), end markers at cycles {first[0]} to "
                   f"{last[0]} ({first[0] - tick} to {last[0] - tick} after), flags 0x{first[2]:04x}, "
                   f"{len(entry['records'])} records expected")
        if early:
            cycle, zone, flags, count = min(early)
            reason = "by which every enabled link had sent its frame end of it" if entry["closing"] == "early" \
                else "its earliest close, at its latest tick or once every enabled link had sent its frame end of it"
            errors.append(f"restart {number}: the new crossing 0 ended on {len(early)} zones before cycle {lo} "
                          f"({lo - tick} cycles after its strobe at cycle {tick}), {reason}, first on zone {zone} "
                          f"at cycle {cycle} ({cycle - tick} after) with flags 0x{flags:04x} and {count} records")
        if counts:
            zone, cycle, count, definite, maybe = counts[0]
            errors.append(f"restart {number}: the new crossing 0 sent records other than the model's on {len(counts)} "
                          f"zones, first zone {zone}: {count} records at cycle {cycle}, the model expects {definite}"
                          + (f" to {definite + maybe}" if maybe else ""))
        if flagged:
            zone, cycle, flags = flagged[0]
            errors.append(f"restart {number}: the new crossing 0 ended with flags other than the model's on "
                          f"{len(flagged)} zones, first zone {zone}: 0x{flags:04x} at cycle {cycle}, the model "
                          f"expects 0x{entry['must']:04x} to 0x{entry['may']:04x}")
    if restarts and not checked:
        errors.append(f"{len(restarts)} restarts, and the model predicts the new crossing 0 of none of them")

    # Hits dropped as late, against the model's sure and timing-dependent late hits
    low = expected["counters"].get("late_hits", 0)
    high = low + sum(len(entry["maybe"]) for entry in crossings)
    report(f"LATE_HITS {late_hits}, the model allows {low} to {high}")
    if late_hits < 0:
        errors.append("LATE_HITS not passed to the check")
    elif not low <= late_hits <= high:
        errors.append(f"LATE_HITS {late_hits}, the model allows {low} to {high}")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    parser.add_argument("--late-hits", type=int, default=-1)
    args = parser.parse_args()

    stim = read_log(os.path.join(args.folder, "stim.log"), progress=lambda text: None, links=False)
    zones, readout = read_streams(os.path.join(args.folder, "streams.log"))
    with open(os.path.join(args.folder, "resync.log")) as source:
        notes = [line.split() for line in source if line.strip()]
    errors = []

    # Resyncs of the run and the restart each one settles
    spans, timeline = resync_spans(stim)
    runs = sum(1 for fields in notes if fields[0] == "RESYNC")
    ignored = sum(1 for fields in notes if fields[0] == "IGNORED")
    report(f"{runs} resyncs written at period {args.period}, {len(spans)} found in the stimulus log, "
           f"{ignored} writes on a marked strobe ignored")
    if runs == 0 or len(spans) != runs:
        errors.append(f"{runs} resyncs written, {len(spans)} found in the stimulus log")

    # Writes that follow a marked strobe closely, and whether the model takes them as a resync
    marks = [cycle for cycle, mark in stim.strobes if mark]
    started = {span["write"] for span in spans}
    near = []
    for cycle, address, data, _, slverr in stim.writes:
        before = bisect.bisect_right(marks, cycle) - 1
        if address == REG_CTRL and data & 1 and not slverr and before >= 0 and cycle - marks[before] <= 64:
            near.append(f"{cycle - marks[before]} ({'a resync' if cycle in started else 'ignored'})")
    if near:
        report(f"CTRL.RESYNC written a number of edges after a marked strobe: {', '.join(near)}")

    # Step 8 within AK_RESYNC_MAX of the write
    for number, span in enumerate(spans):
        end = span["restart"] if span["restart"] is not None else stim.end
        reads = [(cycle, data) for cycle, address, data, _ in stim.reads
                 if address == REG_STATUS and span["write"] < cycle <= end]
        waiting = next((cycle for cycle, data in reads if data & STATUS_WAIT_MARK), None)
        late = [cycle for cycle, data in reads
                if not data & STATUS_WAIT_MARK and cycle >= span["write"] + RESYNC_MAX + READ_EDGES]
        report(f"resync {number}: written at cycle {span['write']}, RESYNC_WAIT_MARK "
               + (f"read 1 {waiting - span['write']} cycles later" if waiting is not None else "never read 1")
               + f", {len(reads)} STATUS reads, restart "
               + (f"at cycle {span['restart']}" if span["restart"] is not None else "not settled"))
        if late:
            errors.append(f"resync {number} at period {args.period}: RESYNC_WAIT_MARK clear at cycle {late[0]}, "
                          f"{late[0] - span['write']} cycles after the write, where steps 1 to 7 take at most "
                          f"{RESYNC_MAX}")
        if span["restart"] is None:
            errors.append(f"resync {number}: no restart settled by a marked strobe")

    # Events of the accepts around each restart
    errors += event_checks(stim, spans, timeline, readout)

    # The new crossing 0 of every restart
    with open(os.path.join(args.folder, "expected.json")) as source:
        expected = json.load(source)
    errors += zero_checks(expected, zones, timeline, args.late_hits)

    return verdict(errors, report, 20)


if __name__ == "__main__":
    sys.exit(main())
