#!/usr/bin/env python3
"""Ackee-PDC checks of the token-flood cases"""

import argparse
import bisect
import json
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ak_compare import read_streams     # noqa: E402
from ak_e2e_check import align          # noqa: E402
from ak_e2e_verdict import Checks, verdict  # noqa: E402

TRANSPORT_MAX = 64
F_OVERFLOW, F_STAMP, F_INCOMPLETE = 1 << 2, 1 << 4, 1 << 5
REG_ERRLOG0, REG_ERRLOG1 = 0x048, 0x04C
REG_LINK_ENABLE = 0x010
CAUSE_INCOMPLETE, SOURCE_WRITER = 5, 18
LINK_FIELDS = {1: "frames", 2: "crc", 3: "align", 5: "long"}
LINK_OVERFLOW = 4
REG_LATE_HITS, REG_FULL_DROPS, REG_CLOSED = "0x140", "0x144", "0x168"

# Flags that a crossing carries from its close on, counted once per closed crossing. The late flag can also
# be set after the end marker has left, and the ECC flags come from the walk as well.
COUNTED_FLAGS = (0, 1, 2, 3, 4, 5, 7)

# Tokens of a burst that the grant slack covers, as the model takes it
TOKEN_BURST = 32


def report(text):
    print(f"[flood] {text}", flush=True)


class Run(Checks):
    def __init__(self, args):
        super().__init__(report)
        folder = args.folder
        with open(os.path.join(folder, "expected.json")) as source:
            self.expected = json.load(source)
        self.zones, _ = read_streams(os.path.join(folder, "streams.log"))
        self.strobes, self.entries, self.ready, self.enables = [], [], [], []
        release, pending = 0, None
        with open(os.path.join(folder, "stim.log")) as log:
            for line in log:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "RST" and fields[2] == "1":
                    release = int(fields[1]) + 1
                elif fields[0] == "S":
                    self.strobes.append(int(fields[1]))
                elif fields[0] == "Z":
                    self.ready.append((int(fields[1]), int(fields[2], 16)))
                elif fields[0] == "W" and int(fields[2], 16) == REG_LINK_ENABLE and fields[5] == "0":
                    self.enables.append((int(fields[1]), int(fields[3], 16)))
                elif fields[0] == "R":
                    address, data = int(fields[2], 16), int(fields[3], 16)
                    if address == REG_ERRLOG0:
                        pending = (int(fields[1]), data) if data >> 31 else None
                    elif address == REG_ERRLOG1 and pending is not None:
                        cycle, first = pending
                        self.entries.append((cycle, (first >> 26) & 0x1F, (first >> 21) & 0x1F, first & 0xFFF,
                                             data & 0xFFFF))
                        pending = None
        self.strobes = [cycle for cycle in self.strobes if cycle >= release]
        self.values, self.links, self.notes = {}, defaultdict(dict), defaultdict(list)
        with open(os.path.join(folder, "flood.log")) as log:
            for line in log:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "V":
                    self.values[fields[1]] = int(fields[2])
                elif fields[0] == "L":
                    self.links[int(fields[1])][int(fields[2])] = int(fields[3])
                else:
                    self.notes[fields[0]].append(fields[1:])
        self.matched = align(self.zones, self.expected["crossings"])

    def current(self, cycle):
        """Crossing current at a cycle, counted in strobes from the release edge."""
        return bisect.bisect_right(self.strobes, cycle)


def end_markers(run, args):
    """Every end marker on every zone within (W + 1) P + 64 cycles of its strobe, one more cycle per record for a
    crossing that closes at its latest tick."""
    if any(mask != 0xFF for _, mask in run.ready):
        run.fail("a zone output was not ready in every cycle, so the end-marker bound does not apply")
    walked = defaultdict(int)
    for zone, entry, cycle, end, records in run.matched:
        walked[entry["crossing"]] += sum(1 for record in records if (record >> 17) & 7 == zone)
    base = (args.window + 1) * args.period + TRANSPORT_MAX
    worst = (None, -1, 0, 0)
    over, behind, checked = [], (0, None), 0
    strobes = set(run.strobes)
    bounded_here = resync_bound(run, base)
    for zone, entry, cycle, end, records in run.matched:
        # Crossing 0 starts at the release edge and has no strobe, and a crossing whose latest tick never came
        # closes only when the progress reaches it
        if entry["tick"] not in strobes or entry["crossing"] + args.window + 1 > len(run.strobes):
            continue
        if not bounded_here(entry):
            continue
        flags = (end >> 22) & 0xFFFF
        latest = flags & F_INCOMPLETE or entry["closing"] != "early"
        bound = base + (walked[entry["crossing"]] if latest else 0)
        lag = cycle - entry["tick"]
        checked += 1
        if lag - bound > worst[1] - worst[2]:
            worst = (entry, lag, bound, zone)
        if lag > bound:
            over.append((zone, entry, lag, bound, flags))
        if zone == 0:
            late = run.current(cycle) - entry["crossing"]
            if late > behind[0]:
                behind = (late, entry["cn"])
    ticked = [e for e in run.expected["crossings"] if e["tick"] in strobes and not e["optional"]
              and e["crossing"] + args.window + 1 <= len(run.strobes) and bounded_here(e)]
    if checked < 8 * len(ticked):
        run.fail(f"{checked} end markers matched on the zones, {8 * len(ticked)} expected")
    entry, lag, bound, zone = worst
    if entry is not None:
        report(f"end-marker latency: worst {lag} cycles against {bound} (crossing {entry['cn']}, zone {zone}) over "
               f"{checked} end markers, base bound {base}; end markers at most {behind[0]} crossings behind the "
               f"counter (crossing {behind[1]}), W + 1 = {args.window + 1}")
    if over:
        zone, entry, lag, bound, flags = over[0]
        crossings = sorted({item[1]["cn"] for item in over})
        run.fail(f"{len(over)} end markers on {len(crossings)} crossings later than their bound, first crossing "
                 f"{entry['cn']} on zone {zone} {lag} cycles after its strobe against {bound}, flags 0x{flags:04x}; "
                 f"the latest {max(item[2] for item in over)} cycles")


def resync_bound(run, base):
    """Crossings held to the end-marker bound: all of them without a resync, and with one those ticked from the
    restart on and those whose bound ran out before the resync write."""
    writes = [int(fields[0]) for fields in run.notes["P"] if fields[1] == "resync"]
    restarts = [int(fields[0]) for fields in run.notes["P"] if fields[1] == "restart"]
    if not writes:
        return lambda entry: True
    write, restart = writes[0], restarts[0] if restarts else None
    held = [e for e in run.expected["crossings"] if e["tick"] is not None
            and (restart is not None and e["tick"] >= restart or e["tick"] + base < write)]
    report(f"resync written at cycle {write}, restart at cycle {restart}: the end-marker bound is held on "
           f"{len(held)} crossings, those ticked from the restart on and those whose bound ran out before the write")
    return lambda entry: entry["tick"] is not None and (restart is not None and entry["tick"] >= restart
                                                        or entry["tick"] + base < write)


def overflow(run):
    """No crossing flagged with a link FIFO overflow and no overflow counted at these loads."""
    flagged = sorted({entry["cn"] for zone, entry, cycle, end, _ in run.matched if (end >> 22) & F_OVERFLOW})
    counted = {link: counts.get(LINK_OVERFLOW, -1) for link, counts in run.links.items()}
    report(f"link FIFO overflow: {len(flagged)} crossings flagged, overflows counted "
           f"{sum(counted.values())} over {len(counted)} links")
    if flagged:
        run.fail(f"{len(flagged)} crossings flagged with a link FIFO overflow, first {flagged[0]}")
    for link, count in sorted(counted.items()):
        if count != 0:
            run.fail(f"LINK[{link}] overflows {count}, expected 0")
    if len(counted) != 16:
        run.fail(f"counters of {len(counted)} links read, expected 16")


def bounded(run, name, value, low, high):
    if value is None or not low <= value <= high:
        run.fail(f"{name} {value}, the model allows {low} to {high}")
        return False
    return True


def counters(run):
    """Per-link counters, LATE_HITS, FULL_DROPS, CLOSED and the flag counts against the model and the zones."""
    model = run.expected["links"]
    for link in range(16):
        counts, want = run.links.get(link, {}), model[str(link)]
        # A frame whose marker is still being checked at a disable is discarded without a count
        disables = sum(1 for index, (_, value) in enumerate(run.enables) if not value >> link & 1
                       and (index == 0 or run.enables[index - 1][1] >> link & 1))
        for offset, name in LINK_FIELDS.items():
            low = want[name] - (disables if name == "frames" else 0)
            bounded(run, f"LINK[{link}] {name}", counts.get(offset), low, want[name])
        for offset, name in ((6, "malformed"), (7, "timestamp")):
            bounded(run, f"LINK[{link}] {name}", counts.get(offset), want.get(f"{name}_low", want[name]),
                    want.get(f"{name}_high", want[name]))
    stamps = [run.links.get(link, {}).get(7, 0) for link in range(16)]
    report(f"per-link counters: {sum(run.links.get(l, {}).get(1, 0) for l in range(16))} good frames, "
           f"time-stamp errors {min(stamps)} to {max(stamps)} per link")

    crossings = run.expected["crossings"]
    late_lo = run.expected["counters"].get("late_hits", 0)
    # Any cluster of a crossing whose contents the model leaves open can be late
    wild = {entry["crossing"] for entry in crossings if entry["wild"]}
    late_hi = sum(entry["late"] + len(entry["maybe"]) for entry in crossings if not entry["wild"]) \
        + sum(1 for cluster in run.expected["clusters"] if cluster[2] in wild)
    ok = bounded(run, "LATE_HITS", run.values.get(REG_LATE_HITS), late_lo, late_hi)
    ok &= bounded(run, "FULL_DROPS", run.values.get(REG_FULL_DROPS), 0, 0)

    ends = [(entry, (end >> 22) & 0xFFFF) for zone, entry, _, end, _ in run.matched if zone == 0]
    ok &= bounded(run, "CLOSED", run.values.get(REG_CLOSED), len(ends), len(ends))
    for flag in COUNTED_FLAGS:
        seen = sum(1 for _, flags in ends if flags >> flag & 1)
        low = sum(1 for entry, _ in ends if entry["must"] >> flag & 1 and not entry["wild"])
        high = sum(1 for entry, _ in ends if entry["may"] >> flag & 1 or entry["wild"])
        ok &= bounded(run, f"FLAG_COUNT[{flag}]", run.values.get(f"flag{flag}"), seen, seen)
        ok &= bounded(run, f"crossings with flag {flag} on zone 0", seen, low, high)
    report(f"counters: LATE_HITS {run.values.get(REG_LATE_HITS)} (model {late_lo} to {late_hi}), CLOSED "
           f"{run.values.get(REG_CLOSED)} against {len(ends)} end markers, incomplete "
           f"{run.values.get('flag5')}, time stamp {run.values.get('flag4')}" + ("" if ok else ", some differ"))


def error_log(run, args):
    """Every entry popped is one that the model predicts, every sure entry is there unless the log lost it, and the
    entries agree with the end markers."""
    predicted = run.expected["errlog"]
    by_key = defaultdict(list)
    for index, entry in enumerate(predicted):
        by_key[(entry["source"], entry["cause"], entry["cn"] % 4096)].append(index)
    taken = set()
    unexpected, owners = [], []
    for cycle, cause, source, cn, detail in run.entries:
        candidates = [index for index in by_key.get((source, cause, cn), []) if index not in taken
                      and predicted[index]["cycle"] <= cycle
                      and detail & predicted[index]["detail_must"] == predicted[index]["detail_must"]
                      and not detail & ~predicted[index]["detail_may"]]
        if not candidates:
            unexpected.append((cycle, cause, source, cn, detail))
            continue
        index = min(candidates, key=lambda i: (predicted[i]["status"] != "must", -predicted[i]["cycle"]))
        taken.add(index)
        owners.append((predicted[index]["crossing"], cause, source, detail))
    lost = run.values.get("lost")
    sure = [index for index, entry in enumerate(predicted) if entry["status"] == "must"]
    missing = [predicted[index] for index in sure if index not in taken]
    report(f"error log: {len(run.entries)} entries popped, LOST {lost}; the model predicts {len(sure)} sure and "
           f"{len(predicted) - len(sure)} possible entries, {len(missing)} sure ones missing, "
           f"{len(unexpected)} popped that it does not predict")
    for cycle, cause, source, cn, detail in unexpected[:5]:
        run.fail(f"error-log entry popped at cycle {cycle}: cause {cause}, source {source}, crossing {cn}, "
                 f"detail 0x{detail:04x}, which the model does not predict")
    if lost is None:
        run.fail("ERRLOG_STATUS.LOST not read")
        return
    if len(missing) > lost:
        first = missing[0]
        run.fail(f"{len(missing)} entries that the model surely predicts are missing and LOST is {lost}, first "
                 f"cause {first['cause']} source {first['source']} crossing {first['cn']}")

    # Agreement with the end markers: an incomplete close for every crossing ended with the incomplete flag, and a
    # token of a closed crossing only on a crossing closed without the token's link
    flags = {entry["crossing"]: (end >> 22) & 0xFFFF for zone, entry, _, end, _ in run.matched if zone == 0}
    closes = {crossing: detail for crossing, cause, source, detail in owners
              if source == SOURCE_WRITER and cause == CAUSE_INCOMPLETE}
    unlogged = sorted(c for c, f in flags.items() if f & F_INCOMPLETE and c not in closes)
    wrong = [(c, d) for c, d in closes.items() if not flags.get(c, 0) & F_INCOMPLETE or not d]
    tokens = sum(1 for _, _, source, _ in owners if source < 16)
    report(f"error log against the zones: {sum(1 for f in flags.values() if f & F_INCOMPLETE)} incomplete end "
           f"markers, {len(closes)} incomplete closes logged, {len(unlogged)} not logged; {tokens} tokens of "
           "closed crossings logged")
    if len(unlogged) > lost:
        run.fail(f"{len(unlogged)} crossings ended incomplete with no incomplete close in the log and LOST {lost}, "
                 f"first {unlogged[0]}")
    if wrong:
        run.fail(f"{len(wrong)} incomplete closes logged on crossings whose end marker carries no incomplete flag "
                 f"or with an empty mask, first crossing {wrong[0][0]} mask 0x{wrong[0][1]:04x}")


def flood_size(run, args):
    """The stimulus raised the tokens it was meant to raise."""
    burst = run.expected["counters"].get("token_burst", 0)
    report(f"longest token burst {burst}, {burst - TOKEN_BURST} beyond what the grant slack covers")
    if args.case != "top_flood_slipped" and burst <= TOKEN_BURST:
        run.fail(f"longest token burst {burst}, no flood")
    if args.case == "top_flood_gap":
        writes = [fields[1:] for fields in run.notes["P"] if fields[1] == "enable"]
        if [fields[1] for fields in writes] != ["0001", "ffff"]:
            run.fail(f"LINK_ENABLE writes {writes}, expected 0x0001 then 0xFFFF")
    if args.case == "top_flood_window":
        lowered = sum(1 for fields in run.notes["P"] if fields[1] == "window")
        resumed = sum(1 for fields in run.notes["P"] if fields[1] == "resume")
        report(f"{resumed} resumes with {lowered} WINDOW writes around them")
        if not resumed or lowered != 2 * resumed:
            run.fail(f"{resumed} resumes and {lowered} WINDOW writes, expected two writes per resume")
    if args.case == "top_flood_resync":
        lowered = [fields[2] for fields in run.notes["P"] if fields[1] == "window"]
        restarts = [fields[0] for fields in run.notes["P"] if fields[1] == "restart"]
        report(f"{len(restarts)} restart, WINDOW written {', '.join(lowered)} after it")
        if len(restarts) != 1 or len(lowered) < 2 or len(lowered) % 2:
            run.fail(f"{len(restarts)} restarts and {len(lowered)} WINDOW writes, expected one restart and WINDOW "
                     "lowered and raised after it")
        flooded = [e for e in run.expected["crossings"] if restarts and e["tick"] is not None
                   and e["tick"] > int(restarts[0])]
        if not any(e["may"] & F_STAMP for e in flooded):
            run.fail("no crossing of the new run may carry the time-stamp flag, so the flood did not resume")
    if args.case == "top_flood_slipped":
        stamps = [run.links.get(link, {}).get(7, 0) for link in range(16)]
        wanted = len(run.strobes) - 100
        if min(stamps) < wanted:
            run.fail(f"a link counted {min(stamps)} time-stamp errors, expected one per frame, at least {wanted}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--case", required=True)
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    args = parser.parse_args()
    run = Run(args)
    report(f"case {args.case}: {len(run.strobes)} strobes, {len(run.matched)} end markers matched")
    flood_size(run, args)
    end_markers(run, args)
    overflow(run)
    counters(run)
    error_log(run, args)
    return verdict(run.errors, report)


if __name__ == "__main__":
    sys.exit(main())
