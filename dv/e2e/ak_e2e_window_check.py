#!/usr/bin/env python3
"""Ackee-PDC checks of the writer-lag wrap, WINDOW change and adopt-mode frame-end cases"""

import argparse
import json
import os
import sys
from collections import Counter, defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ak_compare import read_streams, zone_members          # noqa: E402
from ak_e2e_trig_check import kind, split_events, starve_limit   # noqa: E402
from ak_e2e_verdict import verdict                               # noqa: E402

F_INCOMPLETE = 1 << 5
CATCH_UP_FIXED = 56
TRANSPORT_MAX = 64
READOUT_BASE = 96
LAG_SLACK = 64
CROSSING_RANGE = 4096
DESC_ENTRIES = 1024


def report(text):
    print(f"[window] {text}", flush=True)


def record_key(beat):
    return ((beat >> 37) & 0x7FFF, (beat >> 22) & 0x7FFF, (beat >> 21) & 1, (beat >> 17) & 0xF, (beat >> 16) & 1)


def strip(records, zone):
    return [(r[0], r[1], r[2], r[3], r[5]) for r in records if zone_members(r, zone)]


class Run:
    def __init__(self, args):
        folder = args.folder
        with open(os.path.join(folder, "expected.json")) as source:
            self.expected = json.load(source)
        zones, readout = read_streams(os.path.join(folder, "streams.log"))
        self.events = split_events(readout)
        self.strobes, self.accepts, self.writes = [], [], []
        release = 0
        with open(os.path.join(folder, "stim.log")) as log:
            for line in log:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "RST" and fields[2] == "1":
                    release = int(fields[1]) + 1
                elif fields[0] == "S":
                    self.strobes.append(int(fields[1]))
                elif fields[0] == "A":
                    self.accepts.append((int(fields[1]), int(fields[2])))
                elif fields[0] == "W":
                    self.writes.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16), int(fields[5])))
        self.strobes = [cycle for cycle in self.strobes if cycle >= release]

        # Crossings end in order on every zone from crossing 0 at the release, so the n-th group is crossing n
        self.groups = {}
        for zone in range(8):
            groups, records = [], []
            for cycle, beat, last in zones[zone]:
                if last:
                    groups.append((cycle, beat, records))
                    records = []
                else:
                    records.append(beat)
            self.groups[zone] = groups
        self.notes, self.values = defaultdict(list), {}
        with open(os.path.join(folder, "window.log")) as log:
            for line in log:
                fields = line.split()
                if fields and fields[0] == "V":
                    self.values[fields[1]] = int(fields[2])
                elif fields:
                    self.notes[fields[0]].append(fields[1:])
        self.counters = {}
        front = os.path.join(folder, "front.log")
        if os.path.exists(front):
            with open(front) as log:
                for line in log:
                    fields = line.split()
                    if len(fields) == 3 and fields[0] == "COUNTER":
                        self.counters[fields[1]] = int(fields[2])
        self.errors = []

    def fail(self, text):
        self.errors.append(text)
        report(f"FAIL: {text}")

    def marker(self, name):
        return [int(fields[0]) for fields in self.notes["P"] if fields[1] == name]

    def tick(self, crossing):
        return self.strobes[crossing - 1] if 0 < crossing <= len(self.strobes) else None

    def crossing_at(self, cycle):
        """Crossing current at a cycle, a strobe counting from the cycle after it."""
        return sum(1 for strobe in self.strobes if strobe < cycle)

    def group(self, zone, crossing):
        groups = self.groups[zone]
        if crossing >= len(groups):
            return None
        cycle, end, records = groups[crossing]
        if (end >> 52) & 0x3FF != crossing % DESC_ENTRIES:
            self.fail(f"zone {zone}: end marker {crossing} names crossing id {(end >> 52) & 0x3FF}")
        return cycle, end, records


def check_lag_wrap(run, args):
    stall, release, stop = run.marker("stall"), run.marker("release"), run.marker("stop")
    resume = run.marker("resume")
    if not (stall and release and stop and resume):
        run.fail("the case log lacks its stall, release, stop or resume record")
        return
    stall, release, stop, resume = stall[0], release[0], stop[0], resume[0]
    current = run.values["current"]
    limit = starve_limit(run.writes, release)
    gap_fixed = CATCH_UP_FIXED + 2 * limit
    held = sum(1 for strobe in run.strobes if stall < strobe <= release)
    report(f"zone outputs stalled for {held} strobes, so the writer lagged at least {held - LAG_SLACK} crossings "
           f"at the release; strobe stopped at crossing {current}, {run.values['behind']} crossings not closed")
    if held - LAG_SLACK <= CROSSING_RANGE:
        run.fail(f"the stall of {held} strobes does not take the lag past {CROSSING_RANGE}")

    # While the lag is above 1, consecutive end markers at most 56 + 2 STARVE_LIMIT cycles apart plus one cycle
    # per record. The last crossing closes early on its link's frame end, so it also has the transport time.
    over, worst, caught = [], 0, []
    for zone in range(8):
        previous = release
        last = None
        for crossing, (cycle, end, records) in enumerate(run.groups[zone]):
            if cycle <= release or crossing >= current:
                continue
            allowed = gap_fixed + len(records) + (TRANSPORT_MAX if crossing == current - 1 else 0)
            worst = max(worst, cycle - previous - len(records))
            if cycle - previous > allowed:
                over.append((zone, crossing, cycle, cycle - previous, allowed))
            previous = cycle
            last = (crossing, cycle)
        if last is None or last[0] < current - 1:
            closed = last[0] + 1 if last else 0
            quiet = max(cycle for cycle, _, _ in run.groups[zone]) if run.groups[zone] else 0
            run.fail(f"zone {zone}: crossing {current - 1} not closed when the strobe resumed, the writer stopped "
                     f"with {current - closed} crossings not closed, last end marker at cycle {quiet} (strobe "
                     f"stopped at cycle {stop})")
        else:
            caught.append(last[1])
    report(f"catch-up: worst gap between end markers {worst} cycles less records, bound {gap_fixed}")
    for zone, crossing, cycle, gap, allowed in over[:3]:
        run.fail(f"zone {zone}: end marker of crossing {crossing} at cycle {cycle} came {gap} cycles after the "
                 f"one before, bound {allowed}")
    if len(over) > 3:
        run.fail(f"{len(over)} gaps over the bound in all")
    if len(caught) == 8:
        bound = stop + run.values["behind"] * gap_fixed + TRANSPORT_MAX
        report(f"lag back at 0 or 1 by cycle {max(caught)}, {max(caught) - stop} cycles after the strobe stopped, "
               f"bound {bound - stop}")
        if max(caught) > bound:
            run.fail(f"lag back at 0 or 1 only {max(caught) - stop} cycles after the strobe stopped, bound "
                     f"{bound - stop}")

    # Busy once the lag is 0 or 1, no accept is queued and the link FIFO is empty
    for cycle, busy, l1_busy, tag in run.notes["B"]:
        report(f"ak_busy_o {busy}, STATUS.L1_BUSY {l1_busy} at cycle {cycle} ({tag})")
        if tag != "stalled" and (busy != "0" or l1_busy != "0"):
            run.fail(f"ak_busy_o {busy} and STATUS.L1_BUSY {l1_busy} at cycle {cycle} ({tag}), after the catch-up")

    # End-marker bound for the crossings ticked after the resume whose close cannot wait for the engine, which
    # had passed every crossing of age L + 1 or more when the strobe resumed
    bound = (args.window + 1) * args.period + TRANSPORT_MAX
    last = current + DESC_ENTRIES - 1 - args.latency
    checked, worst, late, flagged = 0, 0, [], []
    for crossing in range(current + 1, len(run.strobes) + 1):
        tick = run.tick(crossing)
        for zone in range(8):
            group = run.group(zone, crossing)
            if group is None:
                if crossing <= last:
                    late.append((zone, crossing, None))
                continue
            latency = group[0] - tick
            if crossing > last:
                continue
            checked += 1
            worst = max(worst, latency)
            if latency > bound:
                late.append((zone, crossing, latency))
            if (group[1] >> 22) & 0xFFFF:
                flagged.append((zone, crossing, (group[1] >> 22) & 0xFFFF))
    report(f"after the resume: {checked} end markers of crossings {current + 1} to {last} checked, worst "
           f"{worst} cycles, bound {bound}")
    for zone, crossing, latency in late[:3]:
        run.fail(f"zone {zone}: end marker of crossing {crossing} "
                 + ("missing" if latency is None else f"{latency} cycles after its strobe, bound {bound}"))
    for zone, crossing, flags in flagged[:3]:
        run.fail(f"zone {zone}: crossing {crossing} of the healthy link flagged 0x{flags:04x}")

    # Every accept after the resume names a live crossing: a full event within the readout bound
    previous = 0
    full = 0
    for index, ((cycle, cid), event) in enumerate(zip(run.accepts, run.events)):
        now = run.crossing_at(cycle)
        crossing = now - (now - cid) % DESC_ENTRIES
        seen = kind(event)
        if seen != "full" or (event[1] >> 50) & 0x3FF != cid:
            run.fail(f"accept {index} at cycle {cycle} for crossing {crossing}: {seen} event for crossing id "
                     f"{(event[1] >> 50) & 0x3FF}, the reference gives a full event")
            previous = event[4]
            continue
        full += 1
        ends = [group[0] for group in (run.group(zone, crossing) for zone in range(8)) if group is not None]
        start = max([cycle, previous] + ([min(ends)] if ends else []))
        bound_events = READOUT_BASE + (limit + 1) * len(event[2])
        if event[4] - start > bound_events:
            run.fail(f"event {index} ended {event[4] - start} cycles after its start, bound {bound_events}")
        previous = event[4]
    report(f"{len(run.accepts)} accepts after the resume, {len(run.events)} events, {full} full")
    if len(run.events) != len(run.accepts) or not run.accepts:
        run.fail(f"{len(run.accepts)} accepts and {len(run.events)} events")


def crossing_records(run, crossing):
    """End-marker flags of a crossing over the zones, and the records each zone sent."""
    flags, seen = 0, {}
    for zone in range(8):
        group = run.group(zone, crossing)
        if group is None:
            return None, None
        flags |= (group[1] >> 22) & 0xFFFF
        seen[zone] = [record_key(beat) for beat in group[2]]
    return flags, seen


def check_window_lower(run, args):
    lowered = run.notes["P"]
    drops = [(int(fields[0]), int(fields[2])) for fields in lowered if fields[1] == "lower"]
    report(f"{len(drops)} WINDOW writes lowering the window in traffic: "
           + ", ".join(f"to {value} at cycle {cycle}" for cycle, value in drops))
    sent = {int(crossing): records for crossing, records in run.expected.get("window_sent", {}).items()}
    if not drops or not sent:
        run.fail("no crossing was open at a WINDOW write")
        return
    complete = incomplete = missing_total = 0
    with_records = 0
    for crossing in sorted(sent):
        records = [tuple(record) for record in sent[crossing]]
        flags, seen = crossing_records(run, crossing)
        if flags is None:
            run.fail(f"crossing {crossing}, open at a WINDOW write, has no end marker")
            continue
        with_records += bool(records)
        if flags & F_INCOMPLETE:
            incomplete += 1
        else:
            complete += 1
        for zone in range(8):
            wanted, got = Counter(strip(records, zone)), Counter(seen[zone])
            extra = got - wanted
            missing = wanted - got
            if extra:
                run.fail(f"zone {zone} crossing {crossing}: {sum(extra.values())} records that no link sent, "
                         f"first {next(iter(extra))}")
            if missing and not flags & F_INCOMPLETE:
                missing_total += sum(missing.values())
                run.fail(f"zone {zone} crossing {crossing} (tick at cycle {run.tick(crossing)}): "
                         f"{sum(missing.values())} of {sum(wanted.values())} records sent before their links' frame "
                         f"ends missing, and flags 0x{flags:04x} carry no incomplete flag")
    report(f"{len(sent)} crossings open at a WINDOW write, {with_records} with records: {complete} closed without "
           f"the incomplete flag, {incomplete} with it; {missing_total} records missing from unflagged crossings")
    if with_records < len(drops):
        run.fail(f"only {with_records} crossings with records were open at the {len(drops)} WINDOW writes")


def check_adopt_reject(run, args):
    clusters = run.expected["clusters"]
    crossings = {entry["crossing"]: entry for entry in run.expected["crossings"]}
    planted = run.notes["K"] + run.notes["J"]
    if not run.notes["K"]:
        run.fail("no cluster planted")
        return
    for fields in planted:
        crossing, device, column, row = int(fields[1]), int(fields[3]), int(fields[4]), int(fields[5])
        pulses = int(fields[6], 16)
        hits = sum(1 for slot in range(4) if pulses >> (4 * slot) & 0xF)
        model = [c for c in clusters if c[1] == 7 and c[3:6] == [device, column, row]]
        what = f"cluster of {hits} hits at device {device} column {column} row {row} in frame {crossing}"
        if len(model) != 1 or model[0][2] != crossing or bin(model[0][6]).count("1") != hits:
            run.fail(f"{what}: the model forms {[(c[2], c[6]) for c in model]}, expected one in crossing {crossing}")
            continue
        entry = crossings.get(crossing)
        if entry is None or not entry["records"]:
            run.fail(f"{what}: the model stores no record in crossing {crossing}")
            continue
        flags, seen = crossing_records(run, crossing)
        if flags is None:
            run.fail(f"{what}: crossing {crossing} has no end marker")
            continue
        # An overlap record goes to its zone and the next one, so count each record on its own zone only
        stored = sum(1 for zone in range(8) for key in seen[zone] if key[3] & 7 == zone)
        report(f"{what}: crossing {crossing} flags 0x{flags:04x}, {stored} records on their own zones, "
               f"model {len(entry['records'])}")
        if not flags & F_INCOMPLETE:
            run.fail(f"crossing {crossing} closed without the incomplete flag, but link 7 is never adopted")
        for zone in range(8):
            wanted, got = Counter(strip([tuple(r) for r in entry["records"]], zone)), Counter(seen[zone])
            if wanted - got:
                run.fail(f"zone {zone} crossing {crossing}: the {what} is not stored, though its frame ended "
                         f"before the crossing closed")
            if got - wanted:
                run.fail(f"zone {zone} crossing {crossing}: {sum((got - wanted).values())} records that the model "
                         f"does not store, first {next(iter(got - wanted))}")
        if stored != len(entry["records"]):
            run.fail(f"crossing {crossing}: {stored} records on their own zones, the model stores "
                     f"{len(entry['records'])}")
    late = run.counters.get("0x140")
    expected_late = run.expected["counters"].get("late_hits")
    report(f"LATE_HITS {late}, model {expected_late}")
    if late is None or late != expected_late:
        run.fail(f"LATE_HITS {late}, the model counts {expected_late} late hits")


CASES = {"top_lag_wrap": check_lag_wrap, "top_window_lower": check_window_lower,
         "top_adopt_reject": check_adopt_reject}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--case", required=True)
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    parser.add_argument("--latency", type=int, default=1000)
    args = parser.parse_args()
    run = Run(args)
    report(f"{args.case}: {len(run.strobes)} strobes, {len(run.groups[0])} end markers on zone 0, "
           f"{len(run.events)} events")
    CASES[args.case](run, args)
    return verdict(run.errors, report)


if __name__ == "__main__":
    sys.exit(main())
