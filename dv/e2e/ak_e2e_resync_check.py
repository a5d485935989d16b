#!/usr/bin/env python3
"""Ackee-PDC checks of the resync end-marker and strobe-period cases"""

import argparse
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))

from ak_compare import Compare, read_streams      # noqa: E402
from ak_e2e_verdict import verdict                  # noqa: E402
from ak_resync import resync_markers, resync_spans  # noqa: E402
from ak_stim import RESYNC_MAX, read_log            # noqa: E402

REG_STATUS = 0x00C
STATUS_WAIT_MARK = 1 << 8
# Edges by which a STATUS read may trail the status bit it returns
READ_EDGES = 4
F_RESYNC = 1 << 12


def report(text):
    print(f"[resync] {text}", flush=True)


def spans_text(numbers):
    """Crossing numbers as runs, for instance 64 to 135."""
    runs, start = [], None
    for index, number in enumerate(numbers):
        if start is None:
            start = number
        if index + 1 == len(numbers) or numbers[index + 1] != number + 1:
            runs.append(f"{start}" if start == number else f"{start} to {number}")
            start = None
    return ", ".join(runs)


def markers(zones):
    """End markers of every zone: cycle, crossing id, flags and record count."""
    found = {}
    for zone, beats in zones.items():
        found[zone] = [(cycle, (beat >> 52) & 0x3FF, (beat >> 22) & 0xFFFF, (beat >> 38) & 0x3FFF)
                       for cycle, beat, last in beats if last and beat >> 62 == 2]
    return found


def walk(found, crossings):
    """End markers matched to the nearest expected crossing of their id, so every gap shows."""
    seen, stray = {}, {}
    for zone, ends in found.items():
        position = 0
        seen[zone], stray[zone] = {}, []
        for cycle, cid, flags, count in ends:
            match = next((k for k in range(position, min(position + 1024, len(crossings)))
                          if crossings[k]["cid"] == cid), None)
            if match is None:
                stray[zone].append((cycle, cid))
                continue
            seen[zone][crossings[match]["crossing"]] = (cycle, flags, count)
            position = match + 1
    return seen, stray


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    args = parser.parse_args()

    stim = read_log(os.path.join(args.folder, "stim.log"), progress=lambda text: None)
    with open(os.path.join(args.folder, "expected.json")) as source:
        expected = json.load(source)
    zones, readout = read_streams(os.path.join(args.folder, "streams.log"))
    with open(os.path.join(args.folder, "resync.log")) as source:
        notes = [line.split() for line in source if line.strip()]
    errors = []

    # Resyncs of the run and the restart each one settles
    spans, timeline = resync_spans(stim)
    runs = sum(1 for fields in notes if fields[0] == "RESYNC")
    report(f"{runs} resyncs written at period {args.period}, {len(spans)} found in the stimulus log")
    if runs == 0 or len(spans) != runs:
        errors.append(f"{runs} resyncs written, {len(spans)} found in the stimulus log")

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

    # The model with an end marker for every crossing ticked in a resync
    required = resync_markers(expected, spans)
    report(f"model: {required} crossings ticked during the resyncs, each closed at once with the resync flag")
    compare = Compare(expected)
    compare.zones(zones)
    compare.events(readout)
    report(f"comparison with the model: {len(compare.errors)} mismatches")
    for text in compare.errors[:12]:
        report(f"mismatch: {text}")
    if compare.errors:
        errors.append(f"{len(compare.errors)} mismatches with the model, first: {compare.errors[0]}")

    # End markers of every crossing ticked before each restart, on every zone
    found = markers(zones)
    seen, stray = walk(found, expected["crossings"])
    for number, span in enumerate(spans):
        if span["restart"] is None:
            continue
        ticked = span["ticked"]
        cn = {entry["crossing"]: entry["cn"] for entry in expected["crossings"]}
        report(f"resync {number}: {len(ticked)} crossings ticked from the write to the restart "
               + (f"(crossings {cn.get(ticked[0])} to {cn.get(ticked[-1])})" if ticked else ""))
        worst, unflagged = 0, 0
        for zone in range(8):
            missing = [absolute for absolute in ticked if absolute not in seen[zone]]
            for absolute in ticked:
                if absolute in seen[zone]:
                    cycle, flags, count = seen[zone][absolute]
                    worst = max(worst, cycle - span["ticks"][absolute])
                    unflagged += not flags & F_RESYNC
            if missing:
                names = [cn.get(absolute, absolute) for absolute in missing]
                which = ", the last one ticked before the marked strobe among them" if ticked[-1] in missing else ""
                report(f"resync {number}, zone {zone}: no end marker for {len(missing)} of {len(ticked)} "
                       f"crossings, {spans_text(names)}{which}")
                errors.append(f"resync {number}, zone {zone}: no end marker for {len(missing)} crossings ticked "
                              f"before the restart, {spans_text(names)}{which}")
        report(f"resync {number}: end markers of these crossings up to {worst} cycles after their tick, "
               f"{unflagged} of them without the resync flag")
    for zone in range(8):
        if stray[zone]:
            cycle, cid = stray[zone][0]
            report(f"zone {zone}: {len(stray[zone])} end markers match no expected crossing, first crossing id "
                   f"{cid} at cycle {cycle}")

    return verdict(errors, report, 20)


if __name__ == "__main__":
    sys.exit(main())
