#!/usr/bin/env python3
"""Ackee-PDC checks of the trigger, store and table cases"""

import argparse
import bisect
import json
import os
import sys
from collections import Counter, defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ak_compare import read_streams        # noqa: E402
from ak_e2e_check import align             # noqa: E402
from ak_e2e_verdict import Checks, verdict  # noqa: E402

F_LATE, F_FULL, F_CORR, F_UNC = 1 << 6, 1 << 7, 1 << 8, 1 << 9
F_OVERFLOW, F_EXPIRED, F_RESYNC = 1 << 10, 1 << 11, 1 << 12
TICK_DELAY = 16
SLACK = 64
READOUT_BASE = 96
READOUT_BASE_MULTI = 98
EXPIRY_FREE_BASE = 44
EXPIRY_FREE_BASE_MULTI = 52
EXPIRY_PASS_BASE_MULTI = 44
CATCH_UP_FIXED = 56

# Allowances of the testbench, not of the reference: edges from a logged strobe to the due edge, edges from a
# change of STORE_USED to the read that shows it, and crossings of descriptors held between the writer and the
# zone reader when the lag is judged from end markers
DUE_EDGE_DELAY = 2
REGISTER_READ_DELAY = 2
LAG_MARGIN = 4
F_OVERFLOW_LINK, F_INCOMPLETE = 1 << 2, 1 << 5
STARVE_DEFAULT = 16
REG_STARVE = 0x02C
CAUSE_RETIRED, SOURCE_WRITER = 16, 18

# Sources that log the reads of each memory: the writer, store, zone reader and trigger unit for the store,
# the writer and trigger unit for the descriptor table
SOURCES = {"store": (18, 19, 20, 21), "desc": (18, 21), "xlt0": (17,), "xlt1": (17,), "mask": (22,)}


def report(text):
    print(f"[trig] {text}", flush=True)


def read_notes(path):
    """Notes of a case log by key, and its V lines as named values."""
    notes, values = defaultdict(list), {}
    with open(path) as log:
        for line in log:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "V":
                values[fields[1]] = int(fields[2])
            else:
                notes[fields[0]].append(fields[1:])
    return notes, values


def split_events(readout):
    """Events as header cycle, header, records, trailer, trailer cycle."""
    events, current = [], []
    for cycle, beat, last in readout:
        current.append((cycle, beat))
        if last:
            events.append((current[0][0], current[0][1], [b for _, b in current[1:-1]], current[-1][1],
                           current[-1][0]))
            current = []
    return events


class Run(Checks):
    def __init__(self, args):
        folder = args.folder
        with open(os.path.join(folder, "expected.json")) as source:
            self.expected = json.load(source)
        self.zones, readout = read_streams(os.path.join(folder, "streams.log"))
        self.accepts, self.strobes, self.writes, self.upsets = [], [], [], []
        with open(os.path.join(folder, "stim.log")) as log:
            for line in log:
                kind = line[:2]
                if kind == "A ":
                    fields = line.split()
                    self.accepts.append((int(fields[1]), int(fields[2])))
                elif kind == "S ":
                    self.strobes.append(int(line.split()[1]))
                elif kind == "W ":
                    fields = line.split()
                    self.writes.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16), int(fields[5])))
                elif kind == "U ":
                    fields = line.split()
                    self.upsets.append((int(fields[1]), fields[2], int(fields[3]), int(fields[4], 16),
                                        int(fields[5], 16)))
        self.notes, self.values = read_notes(os.path.join(folder, "trig.log"))
        self.events = split_events(readout)
        self.crossings = {entry["crossing"]: entry for entry in self.expected["crossings"]}
        super().__init__(report)

    def tick(self, absolute):
        entry = self.crossings.get(absolute)
        return None if entry is None else entry["tick"]

    def store_samples(self):
        high = self.expected["counters"].get("store_peak_hi", 0)
        samples = [(int(cycle), int(value), tag) for cycle, value, tag in self.notes["U"]]
        over = [sample for sample in samples if sample[1] > min(high + 64, 4092)]
        report(f"STORE_USED: {len(samples)} samples, highest {max((s[1] for s in samples), default=0)}, "
               f"model peak at most {high}")
        if over:
            self.fail(f"STORE_USED {over[0][1]} at cycle {over[0][0]} ({over[0][2]}) above the model's peak "
                      f"{high} plus 64")


def kind(event):
    final = (event[3] >> 32) & 0xFFFF
    if final & F_OVERFLOW:
        return "overflow"
    if final & F_EXPIRED:
        return "expired"
    if final & F_RESYNC:
        return "resync"
    return "full"


def starve_limit(writes, cycle):
    """STARVE_LIMIT in force at a cycle, from the logged APB writes."""
    value = STARVE_DEFAULT
    for when, address, data, slverr in sorted(writes):
        if when < cycle and address == REG_STARVE and not slverr:
            value = data & 0xFF
    return value


def readout_bound(events, expected, zones, writes, ready_changes, skip, fail, bound_of=None, name=None):
    """Trailer of every event within 96 + (STARVE_LIMIT + 1) N ready cycles of its start, or within the
    bound that bound_of(start, end, N, STARVE_LIMIT) gives."""
    first_end = {}
    for zone, entry, cycle, end, records in align(zones, expected["crossings"]):
        first_end[entry["crossing"]] = min(first_end.get(entry["crossing"], cycle), cycle)

    # Ready-low stretches of the readout, from the logged changes of ak_ro_tready
    low, since = [], None
    for cycle, value in sorted(ready_changes):
        if not value and since is None:
            since = cycle
        elif value and since is not None:
            low.append((since, cycle))
            since = None
    if since is not None:
        low.append((since, 1 << 60))

    def ready_cycles(begin, end):
        stalled = sum(max(0, min(end, b) - max(begin, a)) for a, b in low)
        return end - begin - stalled

    previous = None
    checked = 0
    worst_slack = filled_slack = None
    over = []
    for index, (event, wanted) in enumerate(zip(events, expected["events"])):
        start = wanted["cycle"]
        if previous is not None:
            start = max(start, previous)
        previous = event[4]
        if kind(event) == "full":
            ends = [first_end[a["crossing"]] for a in wanted["alternatives"]
                    if a["kind"] == "full" and a["crossing"] in first_end]
            if ends and min(ends) > start:
                start = min(ends)
        if skip(index, event):
            continue
        if bound_of is None:
            bound = READOUT_BASE + (starve_limit(writes, start) + 1) * len(event[2])
        else:
            bound = bound_of(start, event[4], len(event[2]), starve_limit(writes, start))
        took = ready_cycles(start, event[4])
        checked += 1
        worst_slack = took - bound if worst_slack is None else max(worst_slack, took - bound)
        if event[2]:
            filled_slack = took - bound if filled_slack is None else max(filled_slack, took - bound)
        if took > bound:
            over.append((index, took, bound))
    name = name or "96 + (STARVE_LIMIT + 1) N"
    report(f"readout bound {name}: {checked} events checked, {len(over)} over the bound, worst margin "
           f"{-worst_slack if checked else 0} cycles, {-filled_slack if filled_slack is not None else 0} for an event "
           "with records")
    for index, took, bound in over[:3]:
        fail(f"event {index} ended {took} ready cycles after its start, bound {name} = {bound}")
    return checked


def check_accept_open(run, args):
    if len(run.events) != len(run.accepts):
        run.fail(f"{len(run.events)} events for {len(run.accepts)} accepts")
    kinds = [kind(event) for event in run.events]
    if any(k != "full" for k in kinds):
        run.fail(f"accepts of age 0 to W answered by {sum(k != 'full' for k in kinds)} events that are not full")
    early = 0
    for index, (event, expected) in enumerate(zip(run.events, run.expected["events"])):
        cid = (event[1] >> 50) & 0x3FF
        match = [a for a in expected["alternatives"] if a["kind"] == "full" and a["cid"] == cid]
        if not match:
            continue
        following = run.tick(match[0]["crossing"] + 1)
        if following is not None and event[0] <= following:
            early += 1
            run.fail(f"event {index} for crossing {match[0]['crossing']} starts at cycle {event[0]}, before "
                     f"the tick of the next crossing at {following}")
    filled = sum(1 for event in run.events if event[2])
    report(f"accepts before close: {len(run.events)} events, {filled} with records, {early} sent before close")
    if filled < len(run.events) // 2:
        run.fail(f"only {filled} of {len(run.events)} events carry records")


def check_expiry(run, args):
    start = run.marker("start")[0]
    phase = [index for index, (cycle, _) in enumerate(run.accepts) if cycle > start]
    kinds = defaultdict(int)
    records = 0
    for index in phase[:2 * len(run.marker("offset"))]:
        if index < len(run.events):
            kinds[kind(run.events[index])] += 1
            records += len(run.events[index][2])
    report(f"expiry boundary: {dict(kinds)}, {records} records in the full events")
    if kinds["full"] < len(run.marker("offset")) - 2 or kinds["expired"] < len(run.marker("offset")) - 2:
        run.fail("the sweep over the strobe period did not give both live and expired accepts")
    if records == 0:
        run.fail("no record in the events of age L")
    run.store_samples()


def check_two_accepts(run, args):
    cid = int(run.notes["T"][0][0])
    pair = [event for event in run.events if (event[1] >> 50) & 0x3FF == cid and kind(event) == "full"
            and event[2]]
    report(f"two accepts for crossing id {cid}: {len(pair)} full events, "
           f"{[len(event[2]) for event in pair]} records")
    if len(pair) != 2:
        run.fail(f"{len(pair)} full events for crossing id {cid}, expected 2")
    else:
        first, second = pair
        if first[1] & ~(0xFF << 12) != second[1] & ~(0xFF << 12) or first[2] != second[2] or \
                first[3] >> 32 != second[3] >> 32:
            run.fail(f"the two events for crossing id {cid} differ")
        if (second[1] >> 12) & 0xFF != ((first[1] >> 12) + 1) & 0xFF:
            run.fail("the two events are not in accept order")
        if len(first[2]) < 12:
            run.fail(f"{len(first[2])} records in the event, at least the 12 added expected")
    run.store_samples()


def check_overflow(run, args):
    threshold = args.threshold

    # With the readout stalled no trailer is sent, so every accept still holds its entry
    samples = [tuple(map(int, fields)) for fields in run.notes["Q"]]
    rise = [(count, busy, status) for _, count, busy, status in samples if count < 40]
    for count, busy, status in rise:
        if count <= threshold and (busy or status):
            run.fail(f"{count} queued accepts: ak_busy_o {busy}, STATUS.L1_BUSY {status}, expected 0 at "
                     f"threshold {threshold}")
        if count > threshold and not (busy and status):
            run.fail(f"{count} queued accepts: ak_busy_o {busy}, STATUS.L1_BUSY {status}, expected 1 at "
                     f"threshold {threshold}")
    edge = [s for s in rise if s[0] == threshold + 1]
    report(f"busy rise: {len(rise)} samples, at {threshold + 1} entries busy {edge[0][1] if edge else '?'}")

    # Fall of busy at the trailer that leaves the threshold's number of entries held
    start = run.marker("busy")[0]
    first = [index for index, (cycle, _) in enumerate(run.accepts) if cycle > start][0]
    count = len(rise)
    trailers = [event[4] for event in run.events[first:first + count]]
    falls = [int(cycle) for cycle, value in run.notes["B"] if value == "0" and int(cycle) > samples[count - 1][0]]
    if len(trailers) == count and falls:
        high_until = trailers[count - threshold - 1]
        low_by = high_until + 16
        report(f"busy fall at cycle {falls[0]}, allowed {high_until} to {low_by}")
        if not high_until <= falls[0] <= low_by:
            run.fail(f"ak_busy_o fell at cycle {falls[0]}, expected between {high_until} and {low_by}")
    else:
        run.fail("no fall of ak_busy_o after the queue drained")

    # Bursts into a stalled readout
    if len(run.events) != len(run.accepts):
        run.fail(f"{len(run.events)} events for {len(run.accepts)} accepts")
    bursts = run.marker("burst")
    for number, begin in enumerate(bursts):
        members = [index for index, (cycle, _) in enumerate(run.accepts) if begin < cycle < begin + 200]
        kinds = [kind(run.events[index]) for index in members if index < len(run.events)]
        first_overflow = kinds.index("overflow") if "overflow" in kinds else len(kinds)
        report(f"burst {number}: {len(members)} accepts, {first_overflow} queued, "
               f"{kinds.count('overflow')} overflow events")
        if len(members) != 40:
            run.fail(f"burst {number} has {len(members)} accepts")
        if first_overflow != 32:
            run.fail(f"burst {number}: overflow after {first_overflow} accepts, the queue holds 32 and no "
                     "trailer was sent")
        if first_overflow == len(kinds):
            run.fail(f"burst {number}: 40 accepts into a stalled readout gave no overflow")
        if any(k != "overflow" for k in kinds[first_overflow:]):
            run.fail(f"burst {number}: an accept after the first overflow was queued while the readout stalled")
        for index in members:
            event = run.events[index] if index < len(run.events) else None
            if event is not None and kind(event) == "overflow" and \
                    ((event[1] >> 50) & 0x3FF != 0x3FF or event[2] or (event[3] >> 32) & 0xFFFF != F_OVERFLOW):
                run.fail(f"overflow event {index} is not empty with id 0x3FF and flag 10 only")
    for _, _, busy, status in [s for s in samples if s[1] == 40]:
        if not (busy and status):
            run.fail("ak_busy_o or STATUS.L1_BUSY low with a full queue")

    # Counters of the events
    kinds = [kind(event) for event in run.events]
    for flag, name in ((10, "overflow"), (11, "expired"), (12, "resync")):
        if run.values.get(f"flag{flag}") != kinds.count(name):
            run.fail(f"FLAG_COUNT[{flag}] reads {run.values.get(f'flag{flag}')}, {kinds.count(name)} {name} events")
    if run.values.get("events") != len(run.events):
        run.fail(f"EVENTS reads {run.values.get('events')}, {len(run.events)} events sent")


def check_store_full(run, args):
    counters = run.expected["counters"]
    low, spread = counters.get("full_drops", 0), counters.get("full_timing_dependent", 0)
    drops, late = run.values.get("full_drops", -1), run.values.get("late_hits", -1)
    report(f"FULL_DROPS {drops}, model {low} to {low + spread}, LATE_HITS {late}")
    if drops <= 0:
        run.fail("the store never filled")
    if not low <= drops <= low + spread:
        run.fail(f"FULL_DROPS {drops} outside the model's {low} to {low + spread}")

    # Records missing from the zones against the flags of their crossings
    matched = align(run.zones, run.expected["crossings"])
    seen, flags, ends = defaultdict(int), defaultdict(int), {}
    for zone, entry, cycle, end, records in matched:
        seen[entry["crossing"]] += sum(1 for r in records if (r >> 17) & 7 == zone)
        flags[entry["crossing"]] |= (end >> 22) & 0xFFFF
        if zone == 0:
            ends[entry["crossing"]] = (end >> 22) & 0xFFFF
    missing_total = unflagged = 0
    for absolute, entry in run.crossings.items():
        if absolute not in ends or entry["wild"]:
            continue
        missing = len(entry["records"]) + len(entry["maybe"]) - seen[absolute]
        missing_total += max(missing, 0)
        if missing > 0 and not flags[absolute] & (F_FULL | F_LATE):
            unflagged += 1
            if unflagged <= 3:
                run.fail(f"crossing {entry['cn']} lost {missing} records with no store-full or late flag")
    full_crossings = sum(1 for value in ends.values() if value & F_FULL)

    # A drop needs every list at its last page and an empty buffer, so STORE_USED at 4,092
    samples = [tuple(map(int, fields)) for fields in run.notes["F"]]
    early = [(first, second) for first, second in zip(samples, samples[1:])
             if second[2] > first[2] and max(first[1], second[1]) <= 4092 - 16 and second[0] - first[0] <= 12]
    report(f"{len(samples)} samples of STORE_USED and FULL_DROPS while frees start, {len(early)} drops with "
           "16 or more pages free on both sides")
    if not samples:
        run.fail("no samples of STORE_USED and FULL_DROPS")
    if early:
        first, second = early[0]
        run.fail(f"FULL_DROPS rose from {first[2]} to {second[2]} between cycles {first[0]} and {second[0]} "
                 f"while STORE_USED read {first[1]} and {second[1]}")
    report(f"{missing_total} records the model left open missing on the zones, {low} dropped as the model "
           f"requires, {full_crossings} crossings flagged store full, FLAG_COUNT[7] {run.values.get('flag7')}")
    if low + missing_total != drops + late:
        run.fail(f"{low} required drops and {missing_total} open records missing on the zones, "
                 f"FULL_DROPS + LATE_HITS {drops + late}")
    if run.values.get("flag7") != full_crossings:
        run.fail(f"FLAG_COUNT[7] {run.values.get('flag7')}, {full_crossings} end markers flagged store full")
    run.store_samples()


def check_resync_event(run, args):
    cid = int(run.notes["T"][0][0])
    resync = [cycle for cycle, address, data, slverr in run.writes if address == 0x008 and data & 1 and not slverr]
    restart = run.marker("restart")
    if not resync or not restart:
        run.fail("no resync write or no restart in the logs")
        return
    written, restarted = resync[0], restart[0]
    target = [event for event in run.events if (event[1] >> 50) & 0x3FF == cid and event[0] < written + 100]
    if not target:
        run.fail(f"no event for crossing id {cid} around the resync")
    else:
        event = target[0]
        report(f"event for crossing id {cid}: header at {event[0]}, trailer at {event[4]}, resync written at "
               f"{written}, {len(event[2])} records, final flags 0x{(event[3] >> 32) & 0xFFFF:04x}")
        if not event[4] > written:
            run.fail("the event was finished before the resync write")
        if len(event[2]) < 40 or (event[1] >> 36) & 0x3FFF != len(event[2]) or kind(event) != "full":
            run.fail("the event in progress was not finished with its own records, at least the 40 added")
    during = [index for index, (cycle, _) in enumerate(run.accepts) if written < cycle < restarted - 100]
    kinds = [kind(run.events[index]) for index in during if index < len(run.events)]
    report(f"{len(during)} accepts during the resync: {kinds.count('resync')} resync events")
    if not during or any(k != "resync" for k in kinds) or len(kinds) != len(during):
        run.fail("accepts during the resync were not all answered by empty resync events")
    after = [run.events[index] for index, (cycle, _) in enumerate(run.accepts) if cycle > restarted + 2000
             and index < len(run.events)]
    full = [event for event in after if kind(event) == "full"]
    report(f"{len(after)} events after the restart, {len(full)} full, first number "
           f"{(after[0][1] >> 12) & 0xFF if after else None}")
    if not full:
        run.fail("no full event after the restart")


def check_desc_table(run, args):
    window, latency = args.window, args.latency
    by_cid = defaultdict(list)
    for absolute, entry in run.crossings.items():
        by_cid[entry["cid"]].append(absolute)
    checked = zeros = skipped = 0
    for cycle, index, word, status in run.notes["D"]:
        cycle, index, word, status = int(cycle), int(index), int(word, 16), int(status)
        if status:
            run.fail(f"descriptor {index}: TBL_STATUS {status} with no upset")
        candidates = [a for a in sorted(by_cid[index]) if run.tick(a + 1) is not None and run.tick(a + 1) <= cycle]
        if not candidates:
            zeros += 1
            if word != 0:
                run.fail(f"descriptor {index} read at cycle {cycle} is 0x{word:016x}, never written since the sweep")
            continue
        absolute = candidates[-1]
        entry = run.crossings[absolute]
        closed_by = run.tick(absolute + window + 3)
        if closed_by is None or closed_by > cycle or entry["wild"] or entry["optional"]:
            skipped += 1
            continue
        checked += 1
        head, tail, before = word & 0xFFF, (word >> 12) & 0xFFF, (word >> 24) & 0xFFF
        count, flags = (word >> 36) & 0x3FFF, (word >> 50) & 0x3FF
        expired, high, valid = (word >> 60) & 1, (word >> 61) & 3, word >> 63
        problems = []
        if not valid:
            problems.append("valid clear")
        if high != (entry["cn"] >> 10) & 3:
            problems.append(f"crossing bits {high}, expected {(entry['cn'] >> 10) & 3}")
        if not len(entry["records"]) <= count <= len(entry["records"]) + len(entry["maybe"]):
            problems.append(f"count {count}, expected {len(entry['records'])}")
        if flags & entry["must"] & 0x3FF != entry["must"] & 0x3FF or flags & ~entry["may"]:
            problems.append(f"flags 0x{flags:03x}, expected 0x{entry['must'] & 0x3FF:03x} "
                            f"to 0x{entry['may'] & 0x3FF:03x}")
        # The expired bit of a crossing with no records, which has no chain to free, is left open
        expiry = run.tick(absolute + latency + 1)
        if count == 0:
            pass
        elif expiry is None or cycle < expiry:
            if expired:
                problems.append("expired before age L + 1")
        elif cycle > expiry + TICK_DELAY + SLACK and not expired:
            problems.append("not expired well after age L + 1")
        if 1 <= count <= 4 and not head == tail == before:
            problems.append(f"one page but head {head}, tail {tail}, before tail {before}")
        if 5 <= count <= 8 and (head == tail or before != head):
            problems.append(f"two pages but head {head}, tail {tail}, before tail {before}")
        if count > 8 and len({head, tail, before}) != 3:
            problems.append(f"{(count + 3) // 4} pages but head {head}, tail {tail}, before tail {before}")
        if problems:
            run.fail(f"descriptor {index} of crossing {entry['cn']} read at cycle {cycle} "
                     f"(0x{word:016x}): " + ", ".join(problems))
    empty = sum(1 for fields in run.notes["D"] if (int(fields[2], 16) >> 36) & 0x3FFF == 0 and int(fields[2], 16))
    report(f"descriptor table: {len(run.notes['D'])} reads, {checked} checked against the model, {zeros} never "
           f"written, {skipped} near a close, {empty} of crossings with no records")
    if checked < 100:
        run.fail(f"only {checked} descriptors checked")


def check_expired_read(run, args):
    """Handed-over and expired descriptors answer APB reads and later accepts as expired."""
    by_cid = defaultdict(list)
    for absolute, entry in run.crossings.items():
        by_cid[entry["cid"]].append(absolute)
    reads = [(int(c), int(i), int(w, 16), int(st), tag) for c, i, w, st, tag in run.notes["D"]]
    if len(reads) != 3:
        run.fail(f"{len(reads)} descriptor reads noted, expected 3")
    for cycle, index, word, status, tag in reads:
        owners = [a for a in sorted(by_cid[index]) if run.tick(a) is not None and run.tick(a) < cycle]
        if not owners:
            run.fail(f"descriptor {index} ({tag}) names no crossing of the model")
            continue
        entry = run.crossings[owners[-1]]
        count, expired, high, valid = (word >> 36) & 0x3FFF, (word >> 60) & 1, (word >> 61) & 3, word >> 63
        report(f"descriptor {index} ({tag}) of crossing {entry['cn']} read at cycle {cycle}: 0x{word:016x}, "
               f"count {count}, expired bit {expired}, model count {len(entry['records'])}")
        if status:
            run.fail(f"descriptor {index} ({tag}): TBL_STATUS {status} with no upset")
        if not valid or high != (entry["cn"] >> 10) & 3:
            run.fail(f"descriptor {index} ({tag}): valid {valid}, crossing bits {high}, expected 1 and "
                     f"{(entry['cn'] >> 10) & 3}")
        if not len(entry["records"]) <= count <= len(entry["records"]) + len(entry["maybe"]) or not count:
            run.fail(f"descriptor {index} ({tag}): count {count}, model {len(entry['records'])}")
        if not expired:
            run.fail(f"descriptor {index} ({tag}) of crossing {entry['cn']} read at cycle {cycle} after the "
                     "crossing expired has the expired bit clear")

    # The held accept gets the full crossing, every later one an empty event flagged expired
    handed = [int(fields[0]) for fields in run.notes["T"] if fields[1] == "handover"]
    late = [int(fields[0]) for fields in run.notes["T"] if fields[1] == "late"]
    full = [e for e in run.events if handed and (e[1] >> 50) & 0x3FF == handed[0] and kind(e) == "full"]
    if len(full) != 1 or len(full[0][2]) < 12:
        run.fail(f"{len(full)} full events for the handed-over crossing id {handed}, expected one of at least "
                 "12 records")
    for cid in set(late):
        answers = [e for e in run.events if (e[1] >> 50) & 0x3FF == cid and kind(e) == "expired"]
        want = late.count(cid)
        report(f"crossing id {cid}: {want} late accepts, {len(answers)} empty events flagged expired")
        if len(answers) != want:
            run.fail(f"crossing id {cid}: {len(answers)} expired events for {want} late accepts")
        for event in answers:
            if event[2] or (event[1] >> 36) & 0x3FFF or (event[3] >> 32) & 0xFFFF != F_EXPIRED:
                run.fail(f"crossing id {cid}: expired event is not empty with flag 11 only")


def check_upsets(run, args):
    upsets = [(int(c), memory, int(index), int(flips), int(cid)) for c, memory, index, flips, cid in run.notes["Y"]]
    singles = sum(1 for u in upsets if u[3] == 1)
    doubles = len(upsets) - singles
    corrected, uncorrectable = run.values.get("ecc_corrected", -1), run.values.get("ecc_uncorrectable", -1)
    report(f"{len(upsets)} upsets ({singles} single, {doubles} double), ECC_CORRECTED {corrected}, "
           f"ECC_UNCORRECTABLE {uncorrectable}")
    if not singles or not doubles:
        run.fail("no single or no double upset placed")

    # Every read of an upset word counts once, and the model predicts the reads of this run exactly
    for name, value in (("ECC_CORRECTED", corrected), ("ECC_UNCORRECTABLE", uncorrectable)):
        low, high = run.expected["counters"][name.lower()]
        report(f"{name} {value}, model {low} to {high}")
        if low != high:
            run.fail(f"the model predicts {name} only as {low} to {high}, see the upset notes in model.log")
        elif value != low:
            run.fail(f"{name} reads {value}, the model counts {low} reads of upset words")

    # Stored records: the event that reads the word flags the record and the event
    originals = {(u[0], u[2]): u[4] for u in run.upsets}
    for cycle, memory, index, flips, cid in upsets:
        if memory != "store":
            continue
        events = [e for e in run.events if (e[1] >> 50) & 0x3FF == cid and e[0] > cycle]
        if not events:
            run.fail(f"no event for crossing id {cid} after its store upset at cycle {cycle}")
            continue
        event = events[0]
        final = (event[3] >> 32) & 0xFFFF
        want = F_CORR if flips == 1 else F_UNC
        original = originals.get((cycle, index))
        flagged = [beat for beat in event[2] if beat & (1 if flips == 1 else 2)]
        report(f"store upset of {flips} bits at cycle {cycle}, crossing id {cid}: event of {len(event[2])} records, "
               f"{len(flagged)} flagged, final flags 0x{final:04x}")
        if not final & want:
            run.fail(f"event for crossing id {cid} after a {flips}-bit store upset has final flags 0x{final:04x}")
        if flips == 1 and not any(beat >> 12 == original >> 12 and beat & 1 for beat in event[2]):
            run.fail(f"event for crossing id {cid}: the corrected record is missing or not flagged corrected")
        if flips == 2 and not flagged:
            run.fail(f"event for crossing id {cid}: no record flagged uncorrectable")

    # Table upsets: the model's required flags hold also on crossings whose contents it cannot predict
    matched = align(run.zones, run.expected["crossings"])
    ends = {}
    for zone, entry, cycle, end, records in matched:
        ends.setdefault(entry["crossing"], 0)
        ends[entry["crossing"]] |= (end >> 22) & 0xFFFF
    required = [entry for entry in run.expected["crossings"] if entry["must"] & (F_CORR | F_UNC)]
    for entry in required:
        got = ends.get(entry["crossing"])
        if got is not None and got & entry["must"] & (F_CORR | F_UNC) != entry["must"] & (F_CORR | F_UNC):
            run.fail(f"crossing {entry['cn']} end markers 0x{got:04x} miss ECC flags "
                     f"0x{entry['must'] & (F_CORR | F_UNC):04x}")
    tables = [u for u in upsets if u[1] in ("mask", "xlt1")]
    for flag, flips in ((F_CORR, 1), (F_UNC, 2)):
        placed = sum(1 for u in tables if u[3] == flips)
        found = sum(1 for entry in required if entry["must"] & flag)
        report(f"table upsets of {flips} bits: {placed}, crossings the model flags 0x{flag:03x}: {found}")
        if found < placed:
            run.fail(f"the model flags {found} crossings for {placed} table upsets of {flips} bits")

    # Flag counters against the end markers
    for flag, bit in ((8, F_CORR), (9, F_UNC)):
        marked = sum(1 for value in ends.values() if value & bit)
        if run.values.get(f"flag{flag}") != marked:
            run.fail(f"FLAG_COUNT[{flag}] {run.values.get(f'flag{flag}')}, {marked} crossings with the flag")

    # Quarantined chains: RETIRED counts the pages of those with a correctable descriptor, and the chain of an
    # uncorrectable descriptor stays in use without a count. The reference leaves open which record of a page
    # gives a walk its link, so a chain whose walk read an uncorrectable record counts as quarantined exactly
    # when the event's walk was cut there.
    retired, used = run.values.get("tail_retired", -1), run.values.get("tail_used", -1)
    counted = held = raised = 0
    exact = True
    for chain in run.expected.get("quarantines", []):
        if not chain["sure"]:
            exact = False
            report(f"quarantine not predicted exactly: {chain}")
            continue
        pages = chain["pages"][0]
        if chain["kind"] == "descriptor":
            held += pages
            raised += 1
            report(f"crossing id {chain['cid']}: uncorrectable descriptor, {pages} pages held outside RETIRED")
            continue
        events = [e for e in run.events if (e[1] >> 50) & 0x3FF == chain["cid"] and kind(e) == "full"]
        if not events:
            exact = False
            run.fail(f"no full event of crossing id {chain['cid']}, whose walk reads an uncorrectable record")
            continue
        header_count, sent = (events[-1][1] >> 36) & 0x3FFF, len(events[-1][2])
        cut = sent < header_count
        report(f"crossing id {chain['cid']}: uncorrectable record read by the event, {sent} of {header_count} "
               f"records sent, walk {'cut, chain of' if cut else 'not cut, chain of'} {pages} pages "
               f"{'quarantined' if cut else 'spliced'}")
        if cut:
            counted += pages
            raised += 1
    report(f"RETIRED {retired}, expected {counted}; STORE_USED after every chain expired {used}, expected "
           f"{counted + held}; {raised} quarantines")
    if not exact:
        run.fail("the model does not predict every quarantine exactly, see the quarantine notes in model.log")
    else:
        if retired != counted:
            run.fail(f"RETIRED {retired}, expected {counted} pages of chains quarantined with a correctable "
                     "descriptor")
        if used != counted + held:
            run.fail(f"STORE_USED {used} after every chain expired, expected {counted} retired pages and {held} "
                     "pages of chains with an uncorrectable descriptor")
        if run.values.get("irq_retired") != int(raised > 0):
            run.fail(f"IRQ_STATUS.RETIRED {run.values.get('irq_retired')} after {raised} quarantines")

    # ECC results in the error log against the model's reads of each upset word, while nothing was lost
    entries = []
    for cycle, first, detail in run.notes["E"]:
        first, detail = int(first, 16), int(detail, 16)
        entries.append(((first >> 26) & 0x1F, (first >> 21) & 0x1F, first & 0xFFF, detail & 0xFFFF))
    lost = run.values.get("errlog_lost", -1)
    report(f"error log: {len(entries)} entries popped, LOST {lost}")
    if lost != 0:
        run.fail(f"error log LOST {lost}, so its ECC entries cannot be matched to the upsets")
    else:
        for upset in run.expected.get("ecc_reads", []):
            memory, index, bits = upset["memory"], upset["index"], upset["bits"]
            if memory in ("xlt0", "xlt1"):
                detail = int(memory[-1]) << 11 | index
            else:
                detail = index
            cause = 8 if bits == 1 else 9
            logged = sum(1 for e in entries if e[0] == cause and e[1] in SOURCES[memory] and e[3] == detail)
            low, high = upset["reads"]
            report(f"upset of {bits} bits in {memory} word {index}: {logged} log entries, model {low} to {high} reads")
            if not low <= logged <= high:
                run.fail(f"{memory} word {index}: {logged} log entries of cause {cause}, the model reads the upset "
                         f"word {low} to {high} times")

    # Each quarantine of an uncorrectable descriptor is logged as a retired chain with its crossing id
    for chain in run.expected.get("quarantines", []):
        if chain["kind"] == "descriptor" and chain["sure"]:
            retired_entries = [e for e in entries if e[0] == CAUSE_RETIRED and e[1] == SOURCE_WRITER]
            if not any(e[3] == chain["cid"] for e in retired_entries):
                run.fail(f"no retired-chain entry (cause 16, source 18) with crossing id {chain['cid']} as detail "
                         f"for its uncorrectable descriptor, entries of cause 16: {retired_entries}")


def starve_notes(run):
    """K notes as cycle, bank, number of starved requests and the mask of their requesters."""
    return sorted((int(fields[0]), int(fields[1]), int(fields[2]), int(fields[3], 16)) for fields in run.notes["K"])


def multi_starve_spans(run):
    """Stretches in which two or more requests of one bank were starved at once, from the K notes."""
    spans, since = [], {}
    for cycle, bank, count, _ in starve_notes(run):
        if count >= 2 and bank not in since:
            since[bank] = cycle
        elif count < 2 and bank in since:
            spans.append((since.pop(bank), cycle, bank))
    spans += [(begin, 1 << 60, bank) for bank, begin in since.items()]
    return sorted(spans)


def starve_counts(run):
    """Times and cycles with exactly 2 and 3 requests of one bank starved at once, and how often each set of
    requesters was starved together."""
    rises, cycles, level, since, sets = defaultdict(int), defaultdict(int), defaultdict(int), {}, defaultdict(int)
    for cycle, bank, count, mask in starve_notes(run):
        if level[bank] >= 2:
            cycles[level[bank]] += cycle - since[bank]
        if count > level[bank] and count >= 2:
            rises[count] += 1
        if count >= 2:
            sets[mask] += 1
        level[bank], since[bank] = count, cycle
    return rises, cycles, sets


def store_used_samples(folder):
    """STORE_USED as read over APB, from the R lines of the stimulus log."""
    samples = []
    with open(os.path.join(folder, "stim.log")) as log:
        for line in log:
            if line.startswith("R "):
                fields = line.split()
                if int(fields[2], 16) == 0x054 and fields[4] == "0":
                    samples.append((int(fields[1]), int(fields[3], 16) & 0x1FFF))
    return samples


def bank_grants(run, limit):
    """Every store request granted within STARVE_LIMIT + 2 refusals in a row, and a bank with starved requests
    granting the one refused longest."""
    names = ("zone reader", "record queue", "free-list manager", "trigger unit")
    worst = [run.values.get(f"refused_worst{port}", -1) for port in range(4)]
    report(f"longest run of refusals: zone reader {worst[0]}, record queue {worst[1]}, free-list manager "
           f"{worst[2]}, trigger unit {worst[3]}; STARVE_LIMIT + 2 is {limit + 2}")
    for cycle, port, bank in run.notes["G"][:3]:
        run.fail(f"{names[int(port)]} request in bank {bank} refused {limit + 3} cycles in a row at cycle {cycle}")
    if run.values.get("refused_over", 0) > 3:
        run.fail(f"{run.values['refused_over']} requests refused more than STARVE_LIMIT + 2 cycles in a row")

    # A bank with starved requests grants the one refused longest
    order = run.values.get("order_errors", -1)
    report(f"grants of a bank with starved requests that went to another request: {order}")
    if order != 0:
        run.fail(f"{order} grants of a bank with starved requests did not go to the one refused longest")
        for cycle, bank, granted, _ in run.notes["O"][:3]:
            run.fail(f"bank {bank} at cycle {cycle}: grant mask 0x{granted} while an older starved request waited")


def check_starve_banks(run, args):
    limit = run.values.get("starve_limit", -1)
    written = starve_limit(run.writes, 1 << 60)
    report(f"STARVE_LIMIT {written} as written, {limit} in the testbench's count")
    if limit != written or limit < 1:
        run.fail(f"STARVE_LIMIT {written} written over APB, the testbench counted starvation at {limit}")
        return

    # Several starved requests in one bank. The ports do not show the store's banks, so the testbench counts
    # them from the request and grant of each requester at the store (the probes of the stall monitor).
    rises, cycles, sets = starve_counts(run)
    names = ("zone reader", "record queue", "free-list manager", "trigger unit")
    report(f"starved requests of one bank: 2 at once reached {rises[2]} times ({cycles[2]} cycles), 3 at once "
           f"reached {rises[3]} times ({cycles[3]} cycles), 4 at once {rises[4]} times")
    for mask, count in sorted(sets.items(), key=lambda item: -item[1]):
        report(f"  starved together {count} times: " + ", ".join(names[port] for port in range(4) if mask >> port & 1))
    if rises[2] + rises[3] == 0:
        run.fail("the stimulus never starved two or more requests of one bank at once")
    elif not any(mask & 0x8 for mask in sets):
        run.fail("the trigger unit was never among several starved requests of one bank")
    if rises[4]:
        run.fail(f"four requests of one bank starved at once {rises[4]} times, the reference allows three")
    bank_grants(run, limit)

    # Readout: the larger bound while several requests of a bank are starved, the usual one otherwise
    spans = multi_starve_spans(run)
    starts = [span[0] for span in spans]

    def overlaps(begin, end):
        # A span that began before the event and is still open, or one that began inside it
        position = bisect.bisect_right(starts, end)
        return any(spans[i][1] > begin for i in range(max(0, position - 64), position))

    multi = {"count": 0}

    def bound_of(start, end, records, starve):
        if overlaps(start, end):
            multi["count"] += 1
            return READOUT_BASE_MULTI + (starve + 3) * records
        return READOUT_BASE + (starve + 1) * records

    checked = readout_bound(run.events, run.expected, run.zones, run.writes,
                            [(int(c), int(v)) for c, v in run.notes["R"]],
                            lambda index, event: kind(event) == "resync" or (event[3] >> 32) & (F_CORR | F_UNC),
                            run.fail, bound_of,
                            "98 + (STARVE_LIMIT + 3) N with several starved, else 96 + (STARVE_LIMIT + 1) N")
    sizes = [len(event[2]) for event in run.events if kind(event) == "full"]
    report(f"readout: {checked} events, {multi['count']} of them beside several starved requests of a bank, "
           f"{len(sizes)} full events of {min(sizes, default=0)} to {max(sizes, default=0)} records")
    if multi["count"] == 0:
        run.fail("no event was read while several requests of a bank were starved")

    # Return of each expired chain: STORE_USED falls by the chain's pages at the splice, and rises by one
    # at each page take, at most one a cycle
    begin, end = run.marker("start"), run.marker("poll")
    if not begin or not end:
        run.fail("no start or end of the STORE_USED reads in the case log")
        return
    samples = [sample for sample in store_used_samples(args.folder) if begin[0] <= sample[0] <= end[0]]
    if len(samples) < 1000:
        run.fail(f"only {len(samples)} reads of STORE_USED")
        return
    period = args.period
    pass_bound = EXPIRY_PASS_BASE_MULTI + 2 * limit
    if period <= pass_bound + DUE_EDGE_DELAY:
        run.fail(f"period {period} does not exceed the pass bound {pass_bound}, so the due edges are not known")
        return
    bound = EXPIRY_FREE_BASE_MULTI + 4 * limit
    single = EXPIRY_FREE_BASE + 4 * limit
    # Pages of each chain from the records that the zones sent, each counted on the zone of its own code
    last_end, stored = {}, defaultdict(int)
    for zone, entry, cycle, end, records in align(run.zones, run.expected["crossings"]):
        last_end[entry["crossing"]] = max(last_end.get(entry["crossing"], 0), cycle)
        stored[entry["crossing"]] += sum(1 for beat in records if (beat >> 17) & 7 == zone)
    trailers = defaultdict(list)
    for event, wanted in zip(run.events, run.expected["events"]):
        for alternative in wanted["alternatives"]:
            if alternative["kind"] == "full" and (event[1] >> 50) & 0x3FF == alternative["cid"]:
                trailers[alternative["crossing"]].append((event[4], event[0]))
    times = [cycle for cycle, _ in samples]
    measured, skipped, late, slow, handovers = [], defaultdict(int), [], [], []
    handed_bound = 2 * limit + 7
    def falls(begin, end, pages):
        """Falls of STORE_USED by at least a chain's pages less the takes between the two reads."""
        found = []
        for index in range(max(bisect.bisect_left(times, begin), 1), len(samples)):
            before, after = samples[index - 1], samples[index]
            if before[0] > end:
                break
            if before[1] - after[1] >= max(1, pages - (after[0] - before[0])):
                found.append((before[0] - REGISTER_READ_DELAY + 1, after[0]))
        return found

    # The due edge of a crossing is at its age L + 1, with its end markers out of every zone FIFO and the
    # crossing before passed, which is bounded by that crossing's own due edge and pass, or its splice
    passed_by = 0
    for absolute in sorted(run.crossings):
        entry = run.crossings[absolute]
        pages = (stored[absolute] + 3) // 4
        due_tick = run.tick(absolute + args.latency + 1)
        if due_tick is None or absolute not in last_end or passed_by is None:
            passed_by = None
            skipped["no due edge"] += 1
            continue
        due = max(due_tick + DUE_EDGE_DELAY, last_end[absolute], passed_by)
        passed_by = due + pass_bound
        if due_tick < times[0] + 8 or due + bound + 16 > times[-1]:
            skipped["outside the reads"] += 1
            continue
        if entry["ecc"]:
            skipped["ECC result on the crossing"] += 1
            continue
        if pages < 4:
            skipped["fewer than 4 pages"] += 1
            continue

        # A chain whose event may still be read at the due edge can be handed over, and is then freed after
        # the trailer of the newest such event
        handed, header = max(((trailer, head) for trailer, head in trailers[absolute]
                              if trailer > due_tick - 4 * period), default=(None, None))
        if handed is not None:
            # Passed while its event was queued or read, so freed by the event once its walk has started. Other
            # chains fall in that stretch too, so this passes on any fall of the chain's size by the bound, and
            # reports the fall nearest to the trailer.
            latest = max(due + bound, handed + handed_bound)
            if latest + 16 > times[-1]:
                skipped["handed over after the reads"] += 1
                continue
            surely = handed > due + pass_bound
            candidates = falls((header if surely else min(header, due)) - DUE_EDGE_DELAY, latest + 2 * period,
                               pages)
            if not any(splice_lo <= latest for splice_lo, _ in candidates):
                late.append((absolute, entry["cn"], pages, latest - bound, candidates[0][1] if candidates else None))
            elif surely:
                nearest = min(candidates, key=lambda fall: abs(fall[1] - handed))
                handovers.append(nearest[1] - handed)
            continue
        candidates = falls(due_tick + 1, due + bound + 2 * period, pages)
        if not candidates:
            late.append((absolute, entry["cn"], pages, due, None))
            continue
        splice_lo, seen = candidates[0]
        took = splice_lo - due
        measured.append((seen - due_tick, took, absolute))
        if took > bound:
            late.append((absolute, entry["cn"], pages, due, seen))
        else:
            passed_by = min(passed_by, seen)
            if took > single and not overlaps(due, seen):
                slow.append((entry["cn"], pages, due, seen))
    worst = max((m[0] for m in measured), default=0)
    longest = max((m[1] for m in measured), default=0)
    report(f"expiry: {len(measured)} chains of 4 or more pages seen back in a free list, at most {worst} cycles "
           f"after the strobe that made them due and at most {longest} cycles after the due edge (bound {bound}, "
           f"{single} with one starved request), {len(slow)} past {single} with no two starved requests in a "
           f"bank; left out: {dict(skipped)}")
    report(f"expiry: {len(handovers)} chains handed over (trailer more than {pass_bound} cycles after the due edge), "
           f"each back in a free list within {handed_bound} cycles of its trailer; the fall nearest to the trailer "
           f"{min(handovers, default=0)} to {max(handovers, default=0)} cycles after it")
    if not handovers:
        run.fail("no chain was handed over to an event")
    if len(measured) < 50:
        run.fail(f"only {len(measured)} chain returns measured")
    for cn, pages, due, seen in slow[:3]:
        run.fail(f"chain of crossing {cn} ({pages} pages), due by cycle {due}: returned after cycle {due + single}, "
                 f"seen at {seen}, with no two requests of a bank starved at once")
    for absolute, cn, pages, due, seen in late[:3]:
        if seen is None:
            run.fail(f"chain of crossing {cn} ({pages} pages), due by cycle {due}: STORE_USED shows no splice "
                     f"within {bound} cycles")
        else:
            run.fail(f"chain of crossing {cn} ({pages} pages), due by cycle {due}: returned after cycle "
                     f"{due + bound}, seen at {seen}")
    high = run.expected["counters"].get("store_peak_hi", 0)
    top = max(value for _, value in samples)
    report(f"STORE_USED: {len(samples)} reads, highest {top}, model peak at most {high}")
    if top > min(high + 64, 4092):
        run.fail(f"STORE_USED {top} above the model's peak {high} plus 64")


def check_lag_records(run, args):
    stall, release = run.marker("stall"), run.marker("release")
    if not stall or not release:
        run.fail("no zone stall or release in the case log")
        return
    stall, release = stall[0], release[0]
    limit = starve_limit(run.writes, release)
    bank_grants(run, limit)
    ticks = sorted((entry["tick"], absolute) for absolute, entry in run.crossings.items()
                   if entry["tick"] is not None)
    tick_times = [tick for tick, _ in ticks]
    held = sum(1 for tick in tick_times if stall < tick <= release)
    report(f"zone outputs stalled from cycle {stall} to {release}, {held} strobes, STARVE_LIMIT {limit}")

    def current(cycle):
        position = bisect.bisect_right(tick_times, cycle)
        return ticks[position - 1][1] if position else None

    # End markers of each crossing by zone
    matched = align(run.zones, run.expected["crossings"])
    markers = defaultdict(dict)
    for zone, entry, cycle, end, records in matched:
        markers[entry["crossing"]][zone] = (cycle, (end >> 38) & 0x3FFF, (end >> 22) & 0xFFFF)
    complete = {a: max(c for c, _, _ in z.values()) for a, z in markers.items() if len(z) == 8}
    first_seen = sorted((min(c for c, _, _ in z.values()), a) for a, z in markers.items())

    # Oldest crossing without its end marker on every zone at a cycle, and the newest with one on any zone
    order = sorted(complete)
    reached, highest = [], -1
    for absolute in order:
        highest = max(highest, complete[absolute])
        reached.append(highest)

    def oldest_open(cycle):
        position = bisect.bisect_right(reached, cycle)
        return order[position] if position < len(order) else (order[-1] + 1 if order else 0)

    newest_cycles = [c for c, _ in first_seen]
    newest_running = []
    best = -1
    for _, absolute in first_seen:
        best = max(best, absolute)
        newest_running.append(best)

    def newest_closed(cycle):
        position = bisect.bisect_right(newest_cycles, cycle)
        return newest_running[position - 1] if position else None

    # Records sent in the lagging crossings, those open or ticked while the zone outputs were stalled
    lagging = [absolute for absolute, entry in run.crossings.items()
               if entry["tick"] is not None and entry["tick"] <= release and
               (run.tick(absolute + args.window + 1) or 1 << 60) > stall]
    lag_records = sum(count for a in lagging for _, count, _ in markers[a].values())
    report(f"{len(lagging)} lagging crossings, {lag_records} records sent from them on the zones")
    if lag_records == 0:
        run.fail("no record in the lagging crossings")

    # Catch-up: consecutive end markers of a zone while the lag is surely above 1. The lag is at least the
    # current crossing less the oldest crossing without every end marker out, less W + 1 for its latest close
    # and a margin for descriptors held between the writer and the zone reader.
    fixed = CATCH_UP_FIXED + 2 * limit
    gaps = worst = with_records = 0
    over = []
    for zone in range(8):
        previous = None
        for cycle, beat, last in run.zones[zone]:
            if not last or cycle <= release:
                continue
            if previous is not None:
                lag_lo = current(previous) - oldest_open(cycle) - args.window - 1 - LAG_MARGIN
                if lag_lo >= 2:
                    records = (beat >> 38) & 0x3FFF
                    gaps += 1
                    with_records += records > 0
                    worst = max(worst, cycle - previous - records)
                    if cycle - previous > fixed + records:
                        over.append((zone, cycle, cycle - previous, records))
            previous = cycle
    report(f"catch-up: {gaps} gaps between end markers while the lag was above 1, {with_records} of them to a "
           f"crossing with records, worst gap less records {worst} cycles, bound {fixed}")
    if gaps < held:
        run.fail(f"only {gaps} end-marker gaps checked in the catch-up after a stall of {held} strobes")
    if with_records == 0:
        run.fail("no end-marker gap of the catch-up led to a crossing with records")
    for zone, cycle, gap, records in over[:3]:
        run.fail(f"zone {zone}: end marker at cycle {cycle} came {gap} cycles after the one before, with "
                 f"{records} records, bound {fixed} plus one per record")
    if len(over) > 3:
        run.fail(f"{len(over)} end-marker gaps over the catch-up bound")

    # Back to the end-marker bound: from the first end marker that shows a lag of at most 1, every crossing
    # ticked after it has its end marker on every zone within (W + 1) P + 64 cycles of its strobe
    caught = None
    for cycle, absolute in first_seen:
        if cycle <= release:
            continue
        newest = newest_closed(cycle)
        if current(cycle) - newest - 1 <= 1:
            caught = cycle
            break
    if caught is None:
        run.fail("the lag never came back to 1 or less after the release")
        return
    bound = (args.window + 1) * args.period + 64
    report(f"caught up at cycle {caught}, {caught - release} cycles after the release "
           f"({sum(1 for tick in tick_times if release < tick <= caught)} strobes)")
    checked, late, latest = 0, [], 0
    for tick, absolute in ticks:
        if tick <= caught:
            continue
        entry = run.crossings[absolute]
        if entry["optional"] and absolute not in complete:
            continue
        if absolute not in complete:
            late.append((entry["cn"], tick, None))
            continue
        checked += 1
        latest = max(latest, complete[absolute] - tick)
        if complete[absolute] - tick > bound:
            late.append((entry["cn"], tick, complete[absolute] - tick))
    report(f"end-marker bound after the catch-up: {checked} crossings, latest {latest} cycles, bound {bound}")
    if checked < 100:
        run.fail(f"only {checked} crossings after the catch-up checked")
    for cn, tick, took in late[:3]:
        run.fail(f"crossing {cn} (tick at cycle {tick}) after the catch-up: "
                 + ("no end marker on every zone" if took is None else f"end marker {took} cycles after its strobe"))

    # Records of the lagging crossings against the model's, which leaves their contents open: no record that
    # the model did not store, and a record missing only on a crossing flagged for it
    events_by = defaultdict(list)
    for event, wanted in zip(run.events, run.expected["events"]):
        for alternative in wanted["alternatives"]:
            if alternative["kind"] == "full" and kind(event) == "full" and \
                    (event[1] >> 50) & 0x3FF == alternative["cid"]:
                events_by[alternative["crossing"]].append(event)
    compared = filled = events_compared = 0
    for absolute in sorted(lagging):
        entry = run.crossings[absolute]
        if len(markers[absolute]) != 8:
            continue
        compared += 1
        filled += bool(entry["records"] or entry["maybe"])
        flags = 0
        for _, _, flag in markers[absolute].values():
            flags |= flag
        seen = Counter()
        for zone, got, cycle, end, records in matched:
            if got["crossing"] != absolute:
                continue
            for beat in records:
                key = ((beat >> 37) & 0x7FFF, (beat >> 22) & 0x7FFF, (beat >> 21) & 1, (beat >> 17) & 0xF,
                       (beat >> 16) & 1)
                if key[3] & 7 == zone:
                    seen[key] += 1
        allowed = Counter((r[0], r[1], r[2], r[3], r[5]) for r in entry["records"] + entry["maybe"])
        definite = Counter((r[0], r[1], r[2], r[3], r[5]) for r in entry["records"])
        extra = seen - allowed
        missing = definite - seen
        if extra:
            run.fail(f"lagging crossing {entry['cn']}: {sum(extra.values())} records on the zones that the model "
                     f"did not store, first {next(iter(extra))}")
        if missing and not flags & (F_OVERFLOW_LINK | F_INCOMPLETE | F_LATE):
            run.fail(f"lagging crossing {entry['cn']}: {sum(missing.values())} records missing with flags "
                     f"0x{flags:04x}")
        for event in events_by[absolute]:
            events_compared += 1
            got = Counter()
            for beat in event[2]:
                word = beat & ~0xFFF
                got[((word >> 12) & 0x7FFF, (word >> 27) & 0x7FFF, (word >> 42) & 1, (word >> 43) & 0xF,
                     (word >> 63) & 1)] += 1
            count = (event[1] >> 36) & 0x3FFF
            if got != seen or count != len(event[2]) or (event[3] >> 48) & 0x3FFF != len(event[2]):
                run.fail(f"lagging crossing {entry['cn']}: event of {len(event[2])} records (header {count}) "
                         f"differs from the {sum(seen.values())} records on the zones")
    report(f"lagging crossings: {compared} compared with the model's stored records ({filled} of them with records), "
           f"{events_compared} events compared with the zones")
    if events_compared == 0:
        run.fail("no event of a lagging crossing compared")


CASES = {"top_accept_open": check_accept_open, "top_expiry": check_expiry, "top_expiry_short": check_expiry,
         "top_two_accepts": check_two_accepts, "top_overflow": check_overflow,
         "top_store_full": check_store_full, "top_resync_event": check_resync_event,
         "top_desc_table": check_desc_table, "top_upsets": check_upsets, "top_expired_read": check_expired_read,
         "top_starve_banks": check_starve_banks, "top_lag_records": check_lag_records}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--case", required=True)
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--latency", type=int, default=1000)
    parser.add_argument("--threshold", type=int, default=24)
    args = parser.parse_args()
    run = Run(args)
    gaps = sorted(b - a for a, b in zip(run.strobes, run.strobes[1:]))
    args.period = gaps[len(gaps) // 2] if gaps else 0
    report(f"{args.case}: {len(run.accepts)} accepts, {len(run.events)} events")
    CASES[args.case](run, args)

    # The readout bound holds outside a resync and while no ECC error is reported
    if args.case not in ("top_upsets", "top_resync_event", "top_starve_banks"):
        readout_bound(run.events, run.expected, run.zones, run.writes,
                      [(int(c), int(v)) for c, v in run.notes["R"]],
                      lambda index, event: kind(event) == "resync" or (event[3] >> 32) & (F_CORR | F_UNC),
                      run.fail)
    elif args.case == "top_resync_event":
        resync = min((c for c, a, d, e in run.writes if a == 0x008 and d & 1 and not e), default=None)
        readout_bound(run.events, run.expected, run.zones, run.writes,
                      [(int(c), int(v)) for c, v in run.notes["R"]],
                      lambda index, event: kind(event) == "resync" or resync is None or event[4] >= resync,
                      run.fail)
    return verdict(run.errors, report)


if __name__ == "__main__":
    sys.exit(main())
