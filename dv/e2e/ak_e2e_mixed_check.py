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
from ak_e2e_front_check import counters        # noqa: E402
from ak_e2e_trig_check import check_desc_table  # noqa: E402

# A stalled zone holds the walk of every zone, and the backlog drains at the rate left over by the
# target load (1 - 0.84 cluster per cycle), so a stall of S cycles is cleared within 8 S
DRAIN_FACTOR = 8
STORE_USED = 0x054


def report(text):
    print(f"[mixed] {text}", flush=True)


class Run:
    """The parts of the trigger checker's run that its descriptor check reads."""

    def __init__(self, expected, notes):
        self.crossings = {entry["crossing"]: entry for entry in expected["crossings"]}
        self.notes = {"D": notes["D"]}
        self.errors = []

    def fail(self, text):
        self.errors.append(text)
        report(f"FAIL: {text}")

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
    late = []
    for zone, entry, cycle, end, _ in align(zones, expected["crossings"]):
        if entry["tick"] is None or entry["closing"] == "resync" or entry["optional"] or entry["wild"]:
            continue
        tick = entry["tick"]
        if any(tick + bound >= start and tick <= stop + DRAIN_FACTOR * (stop - start) for start, stop in stalls):
            exempt += 1
            continue
        checked += 1
        if cycle - tick > bound:
            late.append((zone, entry["cn"], cycle - tick))
    report(f"end markers: {checked} checked against {bound} cycles, {exempt} behind one of {len(stalls)} zone "
           f"stalls, {len(late)} late")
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    parser.add_argument("--latency", type=int, default=1000)
    parser.add_argument("--counters-only", action="store_true",
                        help="compare only the counters read after the run, for the directed cases")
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

    if args.counters_only:
        errors = counters(notes, args.folder, expected, readout, report)
        for fields in notes["DISABLE"] + notes["ENABLE"]:
            if int(fields[2]) == 0:
                errors.append(f"link {fields[0]} was not inside a frame at cycle {fields[1]}")
        report(f"{len(notes['DISABLE'])} disables and {len(notes['ENABLE'])} enables inside frames")
        if not notes["DISABLE"]:
            errors.append("no link disabled")
        for error in errors[:20]:
            report(f"FAIL: {error}")
        if errors:
            print(f"TEST FAILED: {len(errors)} check failures")
            return 1
        report("all checks passed")
        return 0

    errors = stimulus(args.folder, notes)
    errors += on_time(args, expected, zones, notes)
    errors += counter_reads(expected, notes)
    errors += counters(notes, args.folder, expected, readout, report)
    run = Run(expected, notes)
    check_desc_table(run, args)
    errors += run.errors

    for error in errors[:20]:
        report(f"FAIL: {error}")
    if errors:
        print(f"TEST FAILED: {len(errors)} check failures")
        return 1
    report("all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
