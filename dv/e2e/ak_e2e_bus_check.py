#!/usr/bin/env python3
"""Ackee-PDC checks of the bus, table-readback, writer-lag and backlog cases"""

import argparse
import json
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ak_compare import read_streams                        # noqa: E402
from ak_e2e_trig_check import F_CORR, F_UNC, kind, readout_bound, starve_limit   # noqa: E402
from ak_e2e_verdict import Checks, verdict                                       # noqa: E402

LAG_BUSY = 992
LAG_LIMIT = 1984
QUEUE_BUSY = 24
READ_WAIT_MAX = 18
READBACK_CROSSINGS = 2000
READ_CYCLES_MAX = 24
CATCH_UP_FIXED = 40 + 16
WRITE_LOAD_ENTRIES = 256
READ_HOLD_GAP = 16


def report(text):
    print(f"[bus] {text}", flush=True)


class Run(Checks):
    def __init__(self, folder):
        with open(os.path.join(folder, "expected.json")) as source:
            self.expected = json.load(source)
        self.zones, readout = read_streams(os.path.join(folder, "streams.log"))
        self.strobes, self.writes, self.accepts = [], [], []
        with open(os.path.join(folder, "stim.log")) as log:
            for line in log:
                fields = line.split()
                if not fields or fields[0] not in ("S", "W", "A"):
                    continue
                if fields[0] == "S":
                    self.strobes.append(int(fields[1]))
                elif fields[0] == "A":
                    self.accepts.append(int(fields[1]))
                else:
                    self.writes.append((int(fields[1]), int(fields[2], 16), int(fields[3], 16), int(fields[5])))
        self.notes = defaultdict(list)
        self.values = {}
        with open(os.path.join(folder, "bus.log")) as log:
            for line in log:
                fields = line.split()
                if fields and fields[0] == "V":
                    self.values[fields[1]] = int(fields[2])
                elif fields:
                    self.notes[fields[0]].append(fields[1:])
        self.events, current = [], []
        for cycle, beat, last in readout:
            current.append((cycle, beat))
            if last:
                self.events.append((current[0][0], current[0][1], [b for _, b in current[1:-1]], current[-1][1],
                                    current[-1][0]))
                current = []
        super().__init__(report)

    def strobes_between(self, first, last):
        return sum(1 for cycle in self.strobes if first < cycle <= last)


def check_swap_no_wait(run, args):
    refused = run.notes["X"]
    report(f"{len(refused)} shadow writes while the swap is pending: "
           + ", ".join(f"{' '.join(f[1:-3])} PSLVERR {f[-3]} waits {f[-2]}" for f in refused))
    if len(refused) < 5:
        run.fail(f"{len(refused)} shadow writes made, the case makes 5")
    for fields in refused:
        if fields[-3] != "1" or fields[-2] != "0":
            run.fail(f"shadow write {' '.join(fields[1:-3])}: PSLVERR {fields[-3]} after {fields[-2]} wait cycles, "
                     "expected PSLVERR with no wait state")
    for cycle, copy, held in run.notes["Q"]:
        if int(held) > READ_WAIT_MAX:
            run.fail(f"read of copy {copy} at cycle {cycle} waited {held} cycles")
    stopped, resync, restart = run.marker("strobe stopped"), run.marker("resync"), run.marker("restart")
    if not (stopped and resync and restart):
        run.fail("the case did not reach the resync and the restart")
        return
    quiet = run.strobes_between(stopped[0], restart[0] - 60)
    report(f"strobes between the stop and the marked strobe: {quiet}; resync written at {resync[0]}, restart "
           f"seen at {restart[0]}")
    if quiet:
        run.fail(f"{quiet} strobes while the strobe should be stopped")


def check_xlt_readback(run, args):
    begin, end = run.marker("readback"), run.marker("readback end")
    reads, worst = run.values.get("reads", 0), run.values.get("worst_wait", -1)
    crossings = run.strobes_between(begin[0], end[0]) if begin and end else 0
    report(f"readback of both copies over {crossings} crossings: {reads} table reads, longest wait {worst} cycles")
    if crossings < READBACK_CROSSINGS:
        run.fail(f"readback ran over {crossings} crossings, at least {READBACK_CROSSINGS} required")
    # A read takes three transfers of at least 3 cycles each, so a continuous readback leaves no stretch idle
    if begin and end and reads * READ_CYCLES_MAX < end[0] - begin[0]:
        run.fail(f"{reads} table reads in {end[0] - begin[0]} cycles is not a continuous readback")


def check_writer_lag(run, args):
    stall, release = run.marker("stall"), run.marker("release")
    if not stall or not release:
        run.fail("no zone stall in the log")
        return
    held_crossings = run.strobes_between(stall[0], release[0])
    report(f"zone outputs stalled from cycle {stall[0]} to {release[0]}, {held_crossings} strobes")

    def lag(cycle):
        if not stall[0] < cycle:
            return 0, 2
        held = run.strobes_between(stall[0], min(cycle, release[0]))
        if cycle <= release[0]:
            return max(0, held - 64), held + 2
        return 0, held + 2 + run.strobes_between(release[0], cycle)

    # Catch-up: consecutive end markers of every zone from the release until the zone outputs
    # fall quiet before the C record, at most 40 + 2 STARVE_LIMIT + 16 cycles apart plus one
    # cycle per record of the later crossing
    caught = run.marker("caught up")
    if not caught:
        run.fail("no caught-up record in the log")
    else:
        bound_fixed = CATCH_UP_FIXED + 2 * starve_limit(run.writes, release[0])
        worst, closes, over = 0, 0, []
        for zone in range(8):
            previous = release[0]
            for cycle, beat, last in run.zones[zone]:
                if not last or cycle <= release[0] or cycle > caught[0] - 400:
                    continue
                records = (beat >> 38) & 0x3FFF
                gap = cycle - previous
                worst = max(worst, gap - records)
                closes += zone == 0
                if gap > bound_fixed + records:
                    over.append((zone, cycle, gap, records))
                previous = cycle
        report(f"catch-up: {closes} crossings closed between the release and cycle {caught[0] - 400}, worst gap "
               f"between end markers {worst} cycles less records, bound {bound_fixed}")
        if closes < held_crossings:
            run.fail(f"only {closes} crossings closed in the catch-up after a stall of {held_crossings} strobes")
        for zone, cycle, gap, records in over[:3]:
            run.fail(f"zone {zone}: end marker at cycle {cycle} came {gap} cycles after the one before, with "
                     f"{records} records, bound {bound_fixed} plus one per record")

    # Liveness and overflow of every accept, as the model states them
    deep_live = limit_overflow = 0
    for index, wanted in enumerate(run.expected["events"]):
        lo, hi = wanted.get("lag") or (0, 2)
        kinds = sorted({a["kind"] for a in wanted["alternatives"]})
        seen = kind(run.events[index]) if index < len(run.events) else None
        cid = wanted["alternatives"][0]["cid"] if wanted["alternatives"] else "?"
        report(f"accept {index} at cycle {wanted['cycle']}, id {cid}: lag {lo} to {hi}, model {kinds}, seen {seen}")
        if seen is None:
            run.fail(f"no event for accept {index}")
            continue
        if seen not in kinds:
            run.fail(f"accept {index} at lag {lo} to {hi} answered {seen}, the model allows {kinds}")
        if kinds == ["full"] and lo >= LAG_BUSY:
            deep_live += 1
        if kinds == ["overflow"] and lo >= LAG_LIMIT:
            limit_overflow += 1
            event = run.events[index]
            if (event[1] >> 50) & 0x3FF != 0x3FF or event[2] or (event[3] >> 32) & 0xFFFF != 1 << 10:
                run.fail(f"accept {index} at the lag limit: event is not empty with id 0x3FF and flag 10 only")
    report(f"{deep_live} live accepts beyond the busy level, {limit_overflow} accepts at the limit")
    if deep_live < 4 or limit_overflow < 4:
        run.fail("the case did not place live accepts beyond the busy level and accepts at the limit")

    # STATUS.L1_BUSY against the lag, with fewer entries held than L1_BUSY_THRESH
    checked = 0
    for cycle, status, busy in run.notes["L"]:
        cycle, status, busy = int(cycle), int(status), int(busy)
        lo, hi = lag(cycle - 2)
        held = sum(1 for accept in run.accepts if accept < cycle)
        if lo >= LAG_BUSY and not (status and busy):
            run.fail(f"lag at least {lo} at cycle {cycle}: STATUS.L1_BUSY {status}, ak_busy_o {busy}")
        if hi < LAG_BUSY and held <= QUEUE_BUSY and status:
            run.fail(f"lag at most {hi} at cycle {cycle} with {held} accepts: STATUS.L1_BUSY set")
        checked += 1
    report(f"STATUS.L1_BUSY: {checked} samples checked against the busy level {LAG_BUSY}")
    if checked < 100:
        run.fail(f"only {checked} samples of STATUS.L1_BUSY")


def check_link_backlog(run, args):
    values = run.values
    for link in (0, 1):
        report(f"link {link}: {values.get(f'link{link}_1')} good frames, {values.get(f'link{link}_2')} CRC errors, "
               f"{values.get(f'link{link}_3')} losses, {values.get(f'link{link}_4')} overflows, "
               f"{values.get(f'link{link}_7')} time-stamp errors")
        if values.get(f"link{link}_4", 0) == 0:
            run.fail(f"link {link} counted no overflow, so its frames never waited in the stall")
        if values.get(f"link{link}_7", -1) != 0:
            run.fail(f"link {link} counted {values.get(f'link{link}_7')} time-stamp errors, the range rows count "
                     "none and nothing slipped")
    if values.get("link1_3", 0) == 0:
        run.fail("link 1 lost no alignment while every word was corrupted")

    # The long loss: one range of the 32 crossings before the relock marker, logged once on its closed first crossing
    corrupt, clean = run.marker("corrupt"), run.marker("clean")
    if not corrupt or not clean:
        run.fail("no corrupted stretch in the log")
        return
    ranges = [r for r in run.expected.get("ranges", []) if r[1] == 1 and r[0] > clean[0]]
    report(f"model ranges of link 1 after the corruption: {ranges}")
    if len(ranges) != 1 or ranges[0][3] - ranges[0][2] != 31:
        run.fail("the model gives no single 32-crossing range for the loss of more than 2,047 frames")
        return
    cycle, _, first, last, flags = ranges[0]
    cause = (flags & -flags).bit_length() - 1
    entries = [tuple(map(int, fields)) for fields in run.notes["E"]]
    link_entries = [e for e in entries if e[2] == 1 and corrupt[0] + 200 * args.period < e[0]]
    report(f"{len(entries)} error-log entries popped, LOST {values.get('lost')}; link 1 entries after the "
           f"corruption began: {[(e[1], e[3], e[4]) for e in link_entries]}")
    wanted = [e for e in link_entries if e[3] == first % 4096 and e[1] == cause and e[4] == 0]
    if len(wanted) != 1:
        run.fail(f"{len(wanted)} log entries of link 1 with cause {cause} on crossing {first % 4096}, expected one")
    others = [e for e in link_entries if e not in wanted]
    if others:
        run.fail(f"{len(others)} further log entries of link 1, whose tokens named open crossings, first "
                 f"cause {others[0][1]} crossing {others[0][3]}")
    for entry in entries:
        if entry[2] < 16 and (entry[1] not in (0, 1, 2, 3, 4, 17) or entry[4] != 0):
            run.fail(f"log entry of link {entry[2]} with cause {entry[1]} and detail {entry[4]}")


def check_xlt_write_load(run, args):
    """Shadow writes with reads of the same entry beside bursts that keep every link backlogged, then swaps and
    the clusters translated with the written entries."""
    values = run.values
    pairs, cycles, full = values.get("pairs", 0), values.get("pair_cycles", 0), values.get("pair_full", 0)
    report(f"{pairs} shadow writes each read back at once, in {cycles} cycles: every link backlogged in {full}, "
           f"a cluster out of the merger in {values.get('pair_moved')}")
    report(f"writes made with every link backlogged {values.get('writes_full')}, reads {values.get('reads_full')}")
    if pairs != 2 * WRITE_LOAD_ENTRIES:
        run.fail(f"{pairs} shadow writes made, the case makes {2 * WRITE_LOAD_ENTRIES}")
    if values.get("writes_full", 0) < pairs // 2:
        run.fail(f"only {values.get('writes_full', 0)} of {pairs} shadow writes made with every link backlogged")

    # Sort the holds at the translator input by cause. A read requested in a cycle that accepts a cluster holds
    # the next cycle, before the read ends. A downstream stall holds the input only while the translator holds
    # as many beats as it was ever seen to hold and its output stalled in this cycle or the one before.
    most = values.get("fill_most", -1)
    reads = [(int(start[0]), int(end[0])) for start, end in zip(run.notes["J"], run.notes["K"])]
    by_read, by_stall, both, left, in_writes = [], 0, 0, [], 0
    for fields in run.notes["H"]:
        cycle, read_before, write_before, push_before, fill, stall, stall_before = map(int, fields)
        stalled = fill == most and (stall or stall_before)
        read = read_before and push_before and any(start < cycle <= end for start, end in reads)
        if read and stalled:
            both += 1
        elif read:
            by_read.append(cycle)
        elif stalled:
            by_stall += 1
        else:
            left.append(fields)
            in_writes += write_before
    report(f"translator input held {len(run.notes['H'])} cycles: {len(by_read)} by a read beside a lookup, "
           f"{by_stall} by a downstream stall, {both} by both, {len(left)} unexplained ({in_writes} in shadow "
           f"writes), with at most {most} beats held")
    if most < 0 or len(run.notes["J"]) != len(run.notes["K"]):
        run.fail(f"{len(run.notes['J'])} translator reads started and {len(run.notes['K'])} ended, fill "
                 f"{most}")
    if in_writes:
        run.fail(f"the translator held the merger in {in_writes} cycles of shadow writes, which take no lookup "
                 "cycle")
    if left:
        run.fail(f"{len(left)} cycles held at the translator input with neither a read nor a downstream stall, "
                 f"first at cycle {left[0][0]} (read, write, push before, fill, stall, stall before "
                 f"{' '.join(left[0][1:])})")

    # Every read costs at most one cycle, and such cycles come at most once in 16
    per_read = [sum(1 for cycle in by_read if start < cycle <= end) for start, end in reads]
    gaps = [later - earlier for earlier, later in zip(by_read, by_read[1:])]
    longest = max((end - start for start, end in reads), default=-1)
    report(f"{len(reads)} translator table reads of at most {longest} cycles, at most {max(per_read, default=0)} "
           f"held cycles per read, read holds at least {min(gaps, default=-1)} cycles apart")
    for (start, end), count in zip(reads, per_read):
        if count > 1:
            run.fail(f"the table read from cycle {start} to {end} held the merger {count} cycles, at most one")
            break
    for earlier, later in zip(by_read, by_read[1:]):
        if later - earlier < READ_HOLD_GAP:
            run.fail(f"reads took cycles {earlier} and {later} from the merger, at most one in {READ_HOLD_GAP}")
            break

    # Clusters translated with the written entries after each swap
    swaps = run.expected.get("swaps", [])[1:]
    written = defaultdict(set)
    for _, round_number, index, _ in run.notes["T"]:
        written[int(round_number)].add(int(index))
    if len(swaps) != 2 or len(written) != 2:
        run.fail(f"{len(swaps)} swaps and {len(written)} write rounds in the run, the case makes two of each")
        return
    for round_number, (cycle, first, copy) in enumerate(swaps):
        until = swaps[round_number + 1][1] if round_number + 1 < len(swaps) else float("inf")
        later = [cluster for cluster in run.expected["clusters"]
                 if first <= cluster[2] < until and (cluster[3] << 5 | cluster[4]) in written[round_number]]
        report(f"round {round_number}: {len(written[round_number])} entries of copy {copy} written, swap from "
               f"crossing {first} at cycle {cycle}, {len(later)} later clusters on them")
        if not later:
            run.fail(f"no cluster of crossing {first} or later uses an entry written in round {round_number}")


CASES = {"top_swap_no_wait": check_swap_no_wait, "top_swap_restart": check_swap_no_wait,
         "top_xlt_readback": check_xlt_readback,
         "top_writer_lag": check_writer_lag, "top_link_backlog": check_link_backlog,
         "top_xlt_write_load": check_xlt_write_load}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--case", required=True)
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--period", type=int, default=12)
    parser.add_argument("--latency", type=int, default=1000)
    args = parser.parse_args()
    run = Run(args.folder)
    report(f"{args.case}: {len(run.accepts)} accepts, {len(run.events)} events")
    CASES[args.case](run, args)
    if run.accepts:
        readout_bound(run.events, run.expected, run.zones, run.writes,
                      [(int(c), int(v)) for c, v in run.notes["R"]],
                      lambda index, event: kind(event) == "resync" or (event[3] >> 32) & (F_CORR | F_UNC),
                      run.fail)
    return verdict(run.errors, report)


if __name__ == "__main__":
    sys.exit(main())
