#!/usr/bin/env python3
"""Ackee-PDC top-level comparison and test checks"""

import argparse
import json
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))

from ak_compare import Compare, read_streams   # noqa: E402
from ak_e2e_front_check import front_checks      # noqa: E402
from ak_e2e_verdict import verdict               # noqa: E402
from ak_resync import check_resync_markers, resync_markers, resync_spans, resync_switch  # noqa: E402
from ak_stim import read_log                     # noqa: E402

F_RECEIVER = (1 << 0) | (1 << 1) | (1 << 2) | (1 << 4)
F_INCOMPLETE, F_LATE, F_FULL = 1 << 5, 1 << 6, 1 << 7
F_EXPIRED, F_RESYNC = 1 << 11, 1 << 12


def report(text):
    print(f"[check] {text}", flush=True)


def align(zones, crossings):
    """End markers of every zone matched to the expected crossings in order."""
    matched = []
    for zone in range(8):
        position, records = 0, []
        for cycle, beat, last in zones[zone]:
            if not last:
                records.append(beat)
                continue
            cid = (beat >> 52) & 0x3FF
            while position < len(crossings) and crossings[position]["cid"] != cid \
                    and crossings[position]["optional"]:
                position += 1
            if position >= len(crossings) or crossings[position]["cid"] != cid:
                break
            matched.append((zone, crossings[position], cycle, beat, records))
            records = []
            position += 1
    return matched


def cut_at_reset(zones, readout, expected, reset_at, args):
    """Drop what the reset cut short: partial events and zone groups, and the crossings and events it lost."""
    reset_at += 1
    for zone in range(8):
        beats = zones[zone]
        last_end = max((i for i, (cycle, _, last) in enumerate(beats) if last and cycle < reset_at), default=-1)
        zones[zone] = beats[:last_end + 1] + [b for b in beats[last_end + 1:] if b[0] >= reset_at]
    last_trailer = max((i for i, (cycle, _, last) in enumerate(readout) if last and cycle < reset_at), default=-1)
    sent_before = sum(1 for cycle, _, last in readout if last and cycle < reset_at)
    cut = sum(1 for b in readout[last_trailer + 1:] if b[0] < reset_at)
    readout[:] = readout[:last_trailer + 1] + [b for b in readout[last_trailer + 1:] if b[0] >= reset_at]
    horizon = reset_at - ((args.window + 3) * args.period + 600)
    lost = 0
    for entry in expected["crossings"]:
        if entry["tick"] is not None and horizon <= entry["tick"] < reset_at and not entry["optional"]:
            entry["optional"] = True
            lost += 1
    before = [event for event in expected["events"] if event["cycle"] < reset_at]
    after = [event for event in expected["events"] if event["cycle"] >= reset_at]
    dropped = before[sent_before:]
    expected["events"] = before[:sent_before] + after
    report(f"reset at cycle {reset_at}: {cut} readout beats of a cut event dropped, {sent_before} events sent "
           f"before it, {len(dropped)} queued events lost, {lost} crossings near it made optional")


def list_upsets(folder):
    """Cycles of the double store upsets on word 0 of a page, which can hit a free-list link."""
    cycles = []
    with open(os.path.join(folder, "stim.log")) as log:
        for line in log:
            if line.startswith("U "):
                _, cycle, memory, index, flips, _ = line.split()
                if memory == "store" and bin(int(flips, 16)).count("1") == 2 and int(index) % 4 == 0:
                    cycles.append(int(cycle))
    return sorted(cycles)


def allow_retired_lists(args, expected, zones, first):
    """Allow store full, and the records lost to it, on crossings open after a free list can have retired."""

    # Which list such an upset hits, and when a pop reads it, follows the writer's page choice, which the
    # model does not predict, so the losses are checked against FULL_DROPS and RETIRED afterwards
    full = set()
    for zone, entry, cycle, end, records in align(zones, expected["crossings"]):
        if (end >> 22) & F_FULL:
            full.add(entry["crossing"])
    # A drop needs 4,092 pages in use, and chains hold at most the model's peak, so the rest must be retired
    peak = expected["counters"].get("store_peak_hi", 0)
    possible = first is not None and args.retired > 0 and args.retired + peak + 64 >= 4092
    relaxed = {}
    for entry in expected["crossings"]:
        if not possible or entry["hi"] <= first:
            continue
        relaxed[entry["crossing"]] = (len(entry["records"]), len(entry["maybe"]), entry["wild"])
        entry["may"] |= F_FULL
        if entry["crossing"] in full:
            entry["maybe"] = entry["maybe"] + entry["records"]
            entry["records"] = []
    for event in expected["events"]:
        for alternative in event["alternatives"]:
            if alternative["kind"] == "full" and alternative["crossing"] in relaxed:
                alternative["may"] |= F_FULL
    report(f"free-list upsets: {len(list_upsets(args.folder))} double upsets on word 0 of a page, first at cycle "
           f"{first}; RETIRED {args.retired} and the model's peak {peak}, so {len(relaxed)} crossings may carry "
           "store full and "
           f"{len(full & set(relaxed))} flagged ones may miss records")
    return relaxed, full


def retired_lists(args, expected, matched, relaxed, full):
    """Drops for a full store only after a list can have been retired, and counters that agree."""
    errors = []
    if min(args.full_drops, args.retired, args.store_used) < 0:
        return ["FULL_DROPS, RETIRED or STORE_USED not passed to the check"]
    seen, ended = defaultdict(int), set()
    for zone, entry, cycle, end, records in matched:
        seen[entry["crossing"]] += sum(1 for r in records if (r >> 17) & 7 == zone)
        ended.add(entry["crossing"])
    missing_lo = missing_hi = 0
    for crossing, (definite, maybe, wild) in relaxed.items():
        if crossing not in ended:
            missing_hi += definite + maybe
            continue
        if crossing not in full:
            continue
        lost = definite + maybe - seen[crossing]
        if lost <= 0 and not wild:
            errors.append(f"crossing {crossing} carries store full with every record sent")
        missing_lo += 0 if wild else max(definite - seen[crossing], 0)
        missing_hi += max(lost, 0)
    allowed = {entry["crossing"] for entry in expected["crossings"] if entry["may"] & F_FULL}
    stray = sorted(full - allowed)
    if stray:
        errors.append(f"{len(stray)} crossings carry store full before a free list can have been retired, "
                      f"first {stray[0]}")
    model = expected["counters"]
    low = model.get("full_drops", 0) + missing_lo
    high = model.get("full_drops", 0) + model.get("full_timing_dependent", 0) + missing_hi
    report(f"full store: FULL_DROPS {args.full_drops}, {len(full)} crossings flagged, records missing on them "
           f"allow {low} to {high}; RETIRED {args.retired}, STORE_USED {args.store_used}")
    if not low <= args.full_drops <= high:
        errors.append(f"FULL_DROPS {args.full_drops} outside the {low} to {high} that the flagged crossings allow")
    if (args.full_drops or full) and not relaxed:
        errors.append(f"FULL_DROPS {args.full_drops} with RETIRED {args.retired}, too few retired pages to fill "
                      "the store")
    if not args.retired <= args.store_used <= 4096:
        errors.append(f"RETIRED {args.retired} and STORE_USED {args.store_used}: retired pages are in use")

    # Pages held by chains are at most the model's highest occupancy
    peak = model.get("store_peak_hi", 0)
    if args.store_used - args.retired > peak + 64:
        errors.append(f"STORE_USED {args.store_used} less RETIRED {args.retired} is above the model's peak {peak} "
                      "plus 64")
    return errors


def recovery(args, expected, matched, flagged, body):
    """Faults flagged, nothing else flagged, links realigned, and every unflagged crossing compared."""
    errors = []
    faults, syncs = [], defaultdict(list)
    with open(os.path.join(args.folder, "intent.log")) as intent:
        for line in intent:
            fields = line.split()
            if fields and fields[0] == "X":
                faults.append((int(fields[1]), int(fields[2]), fields[3], int(fields[4]) if len(fields) > 4 else -1))
            elif fields and fields[0] == "Y":
                syncs[int(fields[1])].append((int(fields[3]), int(fields[2])))

    # The frame of the first sync word sent after each fault, and the crossings the fault may flag
    spans = []
    for link, crossing, kind, cycle in faults:
        following = [entry for entry in syncs[link] if entry[0] > cycle or kind == "slip" and entry[0] == cycle]
        sync_cycle, frame = min(following) if following else (None, None)
        owner = frame if kind == "slip" else crossing
        last = max(crossing + 2, frame if frame is not None else crossing)
        spans.append((link, crossing, kind, owner, frame, sync_cycle, range(crossing - 1, last + 1)))
    affected = set()
    for span in spans:
        affected.update(span[6])

    # Every fault flags the crossing it hits, and nothing away from a fault is flagged
    stray = [(c, f) for c, f in sorted(flagged.items()) if c in body and f and c not in affected]
    missed = [span for span in spans if span[3] is not None and span[3] in body and span[3] in flagged
              and not flagged[span[3]] & F_RECEIVER]
    report(f"recovery: {len(faults)} faults, {len(affected)} crossings near them, "
           f"{sum(1 for c in flagged if flagged[c])} crossings flagged, {len(stray)} away from a fault, "
           f"{len(missed)} faults whose crossing carries no receiver or parser flag")
    if stray:
        errors.append(f"{len(stray)} crossings flagged away from every fault, first {stray[0][0]} "
                      f"flags 0x{stray[0][1]:04x}")
    if missed:
        link, crossing, kind, owner = missed[0][:4]
        errors.append(f"{len(missed)} faults left their crossing unflagged, first link {link} {kind} at crossing "
                      f"{crossing}, crossing {owner} flags 0x{flagged[owner]:04x}")

    # Realignment: the frame of the next sync word completes its crossing within 3 crossings of that word,
    # so its end marker leaves within the transport time and one zone walk after that
    bound = 3 * args.period + 64 + 64
    last_end = defaultdict(int)
    for zone, entry, cycle, end, _ in matched:
        last_end[entry["crossing"]] = max(last_end[entry["crossing"]], cycle)
    checked, slow = 0, []
    for index, (link, crossing, kind, owner, frame, sync_cycle, _) in enumerate(spans):
        if frame is None or frame not in body or frame not in last_end:
            continue
        if any(frame in other[6] for number, other in enumerate(spans) if number != index):
            continue
        checked += 1
        lag = last_end[frame] - sync_cycle
        if lag > bound or flagged.get(frame, 0) & F_INCOMPLETE:
            slow.append((link, kind, frame, lag, flagged.get(frame, 0)))
    report(f"realignment: {checked} faults with an isolated next frame, {len(slow)} not complete within "
           f"{bound} cycles of the next sync word")
    if faults and not checked:
        errors.append("no fault left an isolated next frame, so realignment was not checked")
    if slow:
        link, kind, frame, lag, flags = slow[0]
        errors.append(f"{len(slow)} links not realigned within 3 crossings of the next sync word, first link "
                      f"{link} after a {kind}: crossing {frame} ended {lag} cycles after its sync word, "
                      f"flags 0x{flags:04x}")

    # Every unflagged crossing was compared with the model, except where the model names a timing choice
    timing = set()
    for note in expected["notes"]:
        if note.startswith("TIMING") and "crossings [" in note:
            listed = note.split("crossings [", 1)[1].split("]", 1)[0]
            timing.update(int(number) for number in listed.split(",") if number.strip())
    by_number = {e["crossing"]: e for e in expected["crossings"]}
    uncompared = [c for c in sorted(body) if not flagged.get(c, 1) and c in by_number
                  and (by_number[c]["wild"] or by_number[c]["optional"]) and c not in timing]
    compared = sum(1 for c in body if not flagged.get(c, 1) and c in by_number and not by_number[c]["wild"])
    report(f"recovery: {compared} unflagged crossings compared with the model, {len(uncompared)} left out "
           "without a timing reason")
    if uncompared:
        errors.append(f"{len(uncompared)} unflagged crossings were not compared with the model, first {uncompared[0]}")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    parser.add_argument("--latency", type=int, default=1000)
    parser.add_argument("--latency-bound", action="store_true")
    parser.add_argument("--store-peak", type=int, default=-1)
    parser.add_argument("--late-hits", type=int, default=0)
    parser.add_argument("--full-drops", type=int, default=-1)
    parser.add_argument("--retired", type=int, default=-1)
    parser.add_argument("--store-used", type=int, default=-1)
    parser.add_argument("--reset-at", type=int, default=-1)
    parser.add_argument("--stall-cid", type=int, default=-1)
    parser.add_argument("--front", action="store_true")
    for mode in ("one-link", "healthy", "window-one", "recovery", "reset", "accepts", "upsets", "resync",
                 "free-lists"):
        parser.add_argument(f"--{mode}", action="store_true")
    args = parser.parse_args()

    with open(os.path.join(args.folder, "expected.json")) as source:
        expected = json.load(source)
    zones, readout = read_streams(os.path.join(args.folder, "streams.log"))
    if args.reset:
        cut_at_reset(zones, readout, expected, args.reset_at, args)
    crossings = expected["crossings"]
    errors = []
    if args.upsets or args.free_lists:
        upsets = list_upsets(args.folder)
        relaxed, full = allow_retired_lists(args, expected, zones, upsets[0] if upsets else None)

    # Crossings that each resync restart owes end markers
    spans = []
    if any(note.startswith("resync written at cycle") for note in expected["notes"]):
        stim = read_log(os.path.join(args.folder, "stim.log"), progress=lambda text: None, links=False)
        spans, _ = resync_spans(stim)
        required = resync_markers(expected, spans)
        report(f"resync: {len(spans)} resyncs, {sum(span['restart'] is not None for span in spans)} restarts, "
               f"{required} crossings ticked in them closed at once with the resync flag")
        resync_switch(expected, zones, spans, report)

    # How much of the run the model decided exactly
    exact = [e for e in crossings if not e["optional"] and not e["wild"] and not e["maybe"]
             and e["closing"] != "either" and e["may"] == e["must"]]
    events_exact = [e for e in expected["events"] if len(e["alternatives"]) == 1]
    report(f"model: {len(crossings)} crossings, {len(exact)} decided exactly; {len(expected['events'])} events, "
           f"{len(events_exact)} with one outcome")

    # Transaction comparison
    compare = Compare(expected)
    compare.zones(zones)
    compare.events(readout)
    for line in expected["apb"]:
        compare.fail(line)
    errors += compare.errors
    report(f"comparison: {len(compare.errors)} mismatches")
    if spans:
        errors += check_resync_markers(expected, zones, spans, report)

    matched = align(zones, crossings)
    ticked = [e for e in crossings if e["tick"] is not None and not e["optional"] and not e["wild"]]
    body = {e["crossing"] for e in ticked[20:-20]} if len(ticked) > 40 else set()

    # End-marker latency on every zone
    worst = 0
    bound = (args.window + 1) * args.period + 64
    over = []
    for zone, entry, cycle, end, _ in matched:
        if entry["tick"] is None or entry["closing"] == "resync" or entry.get("drained") or entry["optional"] \
                or entry["wild"]:
            continue
        lag = cycle - entry["tick"]
        worst = max(worst, lag)
        if lag > bound:
            over.append((zone, entry["cn"], lag))
    report(f"end-marker latency: worst {worst} cycles over {len(matched)} end markers, bound {bound}")
    if args.latency_bound and over:
        zone, cn, lag = over[0]
        errors.append(f"{len(over)} end markers later than {bound} cycles, first zone {zone} crossing {cn} "
                      f"at {lag} cycles")

    # Flags of healthy links
    flagged = defaultdict(int)
    for zone, entry, cycle, end, _ in matched:
        flagged[entry["crossing"]] |= (end >> 22) & 0xFFFF
    if args.healthy or args.one_link:
        bad = [(c, f) for c, f in sorted(flagged.items()) if c in body and f]
        if bad:
            errors.append(f"{len(bad)} crossings of healthy links flagged, first {bad[0][0]} flags 0x{bad[0][1]:04x}")
        late = [c for c, f in flagged.items() if f & (F_LATE | F_FULL)]
        if late:
            errors.append(f"{len(late)} crossings flagged late or store full, first {min(late)}")
        report(f"healthy links: {len(body)} crossings checked for flags, {len(bad)} flagged")

    # Records seen on the zones, and the own count of pages in use
    primary = defaultdict(int)
    for zone, entry, cycle, end, records in matched:
        primary[entry["crossing"]] += sum(1 for r in records if (r >> 17) & 7 == zone)
    total = sum(primary.values())
    report(f"{total} records on the zones over {len(primary)} crossings")
    if (args.one_link or args.healthy) and total == 0:
        errors.append("no record reached a zone output")
    if primary:
        pages = [(primary.get(c, 0) + 3) // 4 for c in range(max(primary) + 1)]
        held, peak = 0, 0
        for c, count in enumerate(pages):
            held += count
            if c > args.latency:
                held -= pages[c - args.latency - 1]
            peak = max(peak, held)
        counters = expected.get("counters", {})
        low, high = counters.get("store_peak_lo", 0), counters.get("store_peak_hi", 0)
        report(f"store peak: STORE_PEAK {args.store_peak} pages, own count {peak}, model {low} to {high}")
        if args.store_peak >= 0 and args.healthy and args.latency >= 100 and not low - 16 <= args.store_peak <= high + 64:
            errors.append(f"STORE_PEAK {args.store_peak} outside {low - 16} to {high + 64}")

    # W = 1 cannot cover the transport delay, so late hits are counted against the model's bounds
    if args.window_one:
        late = sum(1 for f in flagged.values() if f & F_LATE)
        bound = sum(e["late"] + len(e["maybe"]) for e in crossings)
        report(f"W = 1: LATE_HITS {args.late_hits}, {late} crossings flagged late, model allows {bound} late hits")
        if args.late_hits > bound:
            errors.append(f"LATE_HITS {args.late_hits} above the model's bound {bound}")

    # Recovery: flags only near an injected fault, and on every fault
    if args.recovery:
        errors += recovery(args, expected, matched, flagged, body)

    # Events, split by trailer
    events, current = [], []
    for cycle, beat, last in readout:
        current.append(beat)
        if last:
            events.append(current)
            current = []
    kinds = defaultdict(int)
    for event in events:
        final = (event[-1] >> 32) & 0xFFFF
        kinds["expired" if final & F_EXPIRED else "resync" if final & F_RESYNC else
              "overflow" if final & (1 << 10) else "full"] += 1
    report("events: " + ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items())))

    # Two accepts for one crossing: two full and equal events
    if args.accepts:
        pair = [i for i, e in enumerate(expected["events"][:len(events)])
                if any(a.get("cid") == args.stall_cid and a["kind"] == "full" for a in e["alternatives"])][-2:]
        if len(pair) != 2:
            errors.append(f"two events for crossing id {args.stall_cid} expected, found {len(pair)}")
        else:
            first, second = (events[i] for i in pair)
            report(f"two accepts for crossing id {args.stall_cid}: events {pair[0]} and {pair[1]}, "
                   f"{len(first) - 2} and {len(second) - 2} records")
            if len(first) < 8:
                errors.append(f"event {pair[0]} for crossing id {args.stall_cid} has {len(first) - 2} records, "
                              "expected at least 6")
            if first[1:-1] != second[1:-1] or first[0] & ~(0xFF << 12) != second[0] & ~(0xFF << 12) \
                    or (first[-1] >> 32) != (second[-1] >> 32):
                errors.append(f"events {pair[0]} and {pair[1]} for crossing id {args.stall_cid} differ")
        if not kinds["expired"]:
            errors.append("no expired event")

    if args.resync:
        resync_closed = sum(1 for c, f in flagged.items() if f & F_RESYNC)
        report(f"resync: {resync_closed} crossings closed with the resync flag, {kinds['resync']} resync events")
        if not resync_closed or not kinds["resync"]:
            errors.append("the resync left no resync flag on a crossing or an event")

    if args.upsets:
        ecc = sum(1 for e in crossings if e["ecc"])
        report(f"upsets: {ecc} crossings tolerated for store upsets")
        if not ecc:
            errors.append("no upset landed on a stored record")
        errors += retired_lists(args, expected, matched, relaxed, full)
    if args.free_lists:
        errors += retired_lists(args, expected, matched, relaxed, full)

    if args.front:
        errors += front_checks(args.folder, expected, readout, flagged, report)

    return verdict(errors, report, 20)


if __name__ == "__main__":
    sys.exit(main())
