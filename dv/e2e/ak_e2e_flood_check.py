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


def end_markers(run, args, bounded_here=None, since=""):
    """Every end marker on every zone within (W + 1) P + 64 cycles of its strobe, one more cycle per record for a
    crossing that closes at its latest tick. Without a choice of crossings the zone outputs must be ready in every
    cycle, and the resync rule chooses them."""
    base = (args.window + 1) * args.period + TRANSPORT_MAX
    if bounded_here is None:
        if any(mask != 0xFF for _, mask in run.ready):
            run.fail("a zone output was not ready in every cycle, so the end-marker bound does not apply")
        bounded_here = resync_bound(run, base)
    walked = defaultdict(int)
    for zone, entry, cycle, end, records in run.matched:
        walked[entry["crossing"]] += sum(1 for record in records if (record >> 17) & 7 == zone)
    worst = (None, -1, 0, 0)
    over, behind, checked = [], (0, None), 0
    strobes = set(run.strobes)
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
        if worst[0] is None or lag - bound > worst[1] - worst[2]:
            worst = (entry, lag, bound, zone)
        if lag > bound:
            over.append((zone, entry, lag, bound, flags))
        if zone == 0:
            late = run.current(cycle) - entry["crossing"]
            if late > behind[0]:
                behind = (late, entry["cn"])
    ticked = [e for e in run.expected["crossings"] if e["tick"] in strobes and not e["optional"]
              and e["crossing"] + args.window + 1 <= len(run.strobes) and bounded_here(e)]
    if not ticked:
        run.fail(f"no crossing{since} has had its latest tick, the run is too short")
    if checked < 8 * len(ticked):
        run.fail(f"{checked} end markers{since} matched on the zones, {8 * len(ticked)} expected")
    entry, lag, bound, zone = worst
    if entry is not None:
        report(f"end-marker latency{since}: worst {lag} cycles against {bound} (crossing {entry['cn']}, zone {zone}) "
               f"over {checked} end markers, base bound {base}; end markers at most {behind[0]} crossings behind the "
               f"counter (crossing {behind[1]}), W + 1 = {args.window + 1}")
    if over:
        zone, entry, lag, bound, flags = over[0]
        crossings = sorted({item[1]["cn"] for item in over})
        run.fail(f"{len(over)} end markers on {len(crossings)} crossings{since} later than their bound, first "
                 f"crossing {entry['cn']} on zone {zone} {lag} cycles after its strobe against {bound}, flags "
                 f"0x{flags:04x}; the latest {max(item[2] for item in over)} cycles")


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
    if args.case not in ("top_flood_slipped", "top_flood_stall") and burst <= TOKEN_BURST:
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
    if args.case in ("top_flood_slipped", "top_flood_stall"):
        stamps = [run.links.get(link, {}).get(7, 0) for link in range(16)]
        wanted = len(run.strobes) - 100
        if min(stamps) < wanted:
            run.fail(f"a link counted {min(stamps)} time-stamp errors, expected one per frame, at least {wanted}")


# Zone stall under a slipped flood. The bound of Zone outputs, Latency, holds only while every zone output is
# ready, so it is applied from a settling point after the release. The writer then has the ticks held in the
# stall to close, and the model allows it 16 cycles per held crossing to catch up (28 crossings at period 24
# for a stall of 40). The settling point of 64 crossings after the release is more than twice that.
STALL_SETTLE = 64


def stall_release(run):
    """Strobes of the stall and of the release, from the ready masks of the stimulus log."""
    stalls = [cycle for cycle, mask in run.ready if mask == 0x00]
    releases = [cycle for cycle, mask in run.ready if mask == 0xFF]
    if len(stalls) != 1 or len(releases) != 1 or releases[0] < stalls[0]:
        run.fail(f"zone ready changes {run.ready}, expected one stall of every zone and one release")
        return None
    return run.current(stalls[0]), run.current(releases[0]), releases[0]


def stall_end_markers(run, args):
    """Every end marker of a crossing ticked from the settling point on within (W + 1) P + 64 cycles of its
    strobe, one more cycle per record for a crossing that closes at its latest tick."""
    found = stall_release(run)
    if found is None:
        return
    first, last, released = found
    held = last - first
    settle = last + STALL_SETTLE
    report(f"zone stall from crossing {first} to {last} ({held} strobes), release at cycle {released}, end-marker "
           f"bound from crossing {settle}")
    if held < 40:
        run.fail(f"the zone outputs were stalled for {held} strobes, expected 40 or more")
    end_markers(run, args, lambda entry: entry["crossing"] >= settle, f" from crossing {settle}")


def stall_overflow(run, args):
    """A link held back by the stall may overflow its FIFO, but no crossing ticked from the settling point on
    carries the overflow flag."""
    found = stall_release(run)
    if found is None:
        return
    settle = found[1] + STALL_SETTLE
    flagged = sorted({entry["crossing"] for zone, entry, cycle, end, _ in run.matched if (end >> 22) & F_OVERFLOW})
    counted = sum(counts.get(LINK_OVERFLOW, 0) for counts in run.links.values())
    late = [crossing for crossing in flagged if crossing >= settle]
    report(f"link FIFO overflow: {len(flagged)} crossings flagged, {len(late)} of them from crossing {settle}, "
           f"{counted} overflows counted over {len(run.links)} links")
    if late:
        run.fail(f"{len(late)} crossings from {settle} flagged with a link FIFO overflow, first {late[0]}")
# Error log under a flood of closed crossings

CAUSE_TIMESTAMP = 4


def log_accounting(run):
    """Every entry read is one that the model raises, with its cause, source, crossing and detail, and the entries
    read and LOST add up to the entries raised."""
    predicted = run.expected["errlog"]
    sure = [entry for entry in predicted if entry["status"] == "must"]
    open_entries = len(predicted) - len(sure)
    by_key = defaultdict(list)
    for index, entry in enumerate(predicted):
        by_key[(entry["source"], entry["cause"], entry["cn"] % 4096)].append(index)
    taken, read, unexpected = set(), [], []
    for cycle, cause, source, cn, detail in run.entries:
        candidates = [index for index in by_key.get((source, cause, cn), []) if index not in taken
                      and predicted[index]["cycle"] <= cycle
                      and detail & predicted[index]["detail_must"] == predicted[index]["detail_must"]
                      and not detail & ~predicted[index]["detail_may"]]
        if not candidates:
            unexpected.append((cycle, cause, source, cn, detail))
            continue
        index = min(candidates, key=lambda i: predicted[i]["crossing"])
        taken.add(index)
        read.append((cycle, predicted[index], detail))
    lost = run.values.get("lost")
    closes = sum(1 for entry in sure if entry["source"] == SOURCE_WRITER)

    # An entry that the model leaves open counts as raised once it has been read
    opened = [predicted[index] for index in taken if predicted[index]["status"] != "must"]
    raised = len(sure) + len(opened)
    report(f"error log: the model raises {len(sure)} entries ({closes} incomplete closes, {len(sure) - closes} "
           f"tokens of closed crossings) and leaves {open_entries} open, {len(opened)} of them read; "
           f"{len(run.entries)} read, LOST {lost}")
    for cycle, cause, source, cn, detail in unexpected[:5]:
        run.fail(f"entry read at cycle {cycle}: cause {cause}, source {source}, crossing {cn}, detail 0x{detail:04x}, "
                 "which the model does not raise")
    if lost is None:
        run.fail("ERRLOG_STATUS.LOST not read")
        return read
    if open_entries > len(opened):
        unread = sorted({entry["crossing"] for index, entry in enumerate(predicted)
                         if entry["status"] != "must" and index not in taken})
        run.fail(f"the model leaves {open_entries - len(opened)} entries open that were not read (crossings "
                 f"{unread[0]} to {unread[-1]}), so the count of entries raised is not exact")
    if len(run.entries) + lost != raised:
        run.fail(f"{len(run.entries)} entries read and LOST {lost} add up to {len(run.entries) + lost}, "
                 f"{raised} raised")
    if lost == 0:
        run.fail("LOST 0, so the log never filled under the flood")
    if not closes or closes == len(sure):
        run.fail(f"{closes} incomplete closes among {len(sure)} entries, the flood needs both kinds")
    return read


def log_order(run, read):
    """Incomplete closes leave the log in crossing order and the tokens of every link in that link's order."""
    newest = {}
    for cycle, entry, _ in read:
        source = entry["source"]
        if entry["crossing"] < newest.get(source, (-1, 0))[0]:
            run.fail(f"entry of source {source} on crossing {entry['crossing']} read at cycle {cycle} after one on "
                     f"crossing {newest[source][0]} at cycle {newest[source][1]}")
            return
        newest[source] = (entry["crossing"], cycle)
    # A token of crossing m is judged from tick m + W + 1 on, a full period after the latest close of m - 1
    newest_token = (-1, 0)
    for cycle, entry, _ in read:
        if entry["source"] < 16:
            newest_token = max(newest_token, (entry["crossing"], cycle))
        elif entry["crossing"] < newest_token[0]:
            run.fail(f"incomplete close of crossing {entry['crossing']} read at cycle {cycle} after a token of "
                     f"crossing {newest_token[0]} read at cycle {newest_token[1]}")
            return
    for cycle, entry, _ in read:
        if entry["source"] < 16 and entry["cause"] != CAUSE_TIMESTAMP:
            run.fail(f"token of link {entry['source']} on crossing {entry['crossing']} with cause {entry['cause']}, "
                     f"expected the time stamp ({CAUSE_TIMESTAMP})")
            return
    masks = sorted({detail for _, entry, detail in read if entry["source"] == SOURCE_WRITER})
    report(f"error-log order: {len(read)} entries in order over {len(newest)} sources, incomplete masks "
           + ", ".join(f"0x{mask:04x}" for mask in masks))


def log_writer_queue(run):
    """No entry dropped in the writer's own queue."""
    dropped = run.values.get("wr_drop")
    report(f"writer's queue: {dropped} entries dropped")
    if dropped is None:
        run.fail("drops of the writer's queue not counted")
    elif dropped:
        run.fail(f"the writer's queue dropped {dropped} entries, the first at cycle {run.values.get('wr_drop_first')}")


def log_flood(run, args):
    burst = run.expected["counters"].get("token_burst", 0)
    tokens = [entry for entry in run.expected["errlog"] if entry["source"] < 16]
    named = [entry["crossing"] for entry in tokens]
    rate = len(tokens) / (max(named) - min(named) + 1) if named else 0
    report(f"flood: {len(tokens)} tokens of closed crossings on crossings {min(named, default=None)} to "
           f"{max(named, default=None)}, {rate:.1f} a crossing against {args.period - 1} free beats, longest burst "
           f"{burst}")
    if rate < args.period - 3:
        run.fail(f"{rate:.1f} tokens of closed crossings a crossing leave more than 2 of {args.period - 1} free "
                 "beats, no flood")
    end_markers(run, args)
    overflow(run)
    counters(run)
    read = log_accounting(run)
    log_order(run, read)
    log_writer_queue(run)
    return verdict(run.errors, report)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--case", required=True)
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    args = parser.parse_args()
    run = Run(args)
    report(f"case {args.case}: {len(run.strobes)} strobes, {len(run.matched)} end markers matched")
    if args.case == "top_flood_log":
        return log_flood(run, args)
    flood_size(run, args)
    if args.case == "top_flood_stall":
        stall_end_markers(run, args)
        stall_overflow(run, args)
    else:
        end_markers(run, args)
        overflow(run)
    counters(run)
    error_log(run, args)
    return verdict(run.errors, report)


if __name__ == "__main__":
    sys.exit(main())
