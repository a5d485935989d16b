#!/usr/bin/env python3
"""Ackee-PDC checks of the writer-lag wrap, WINDOW change and adopt-mode frame-end cases"""

import argparse
import bisect
import json
import os
import sys
from collections import Counter, defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ak_compare import read_streams, zone_members          # noqa: E402
from ak_e2e_trig_check import kind, split_events, starve_limit   # noqa: E402
from ak_e2e_verdict import Checks, verdict                       # noqa: E402

F_INCOMPLETE = 1 << 5
F_LINK_LOSS = 0x7
FLAG_COUNTED = 10
LINK_CRC, LINK_OVERFLOW, LINK_TOO_LONG = 2, 4, 5
CATCH_UP_FIXED = 56
TRANSPORT_MAX = 64
READOUT_BASE = 96
LAG_SLACK = 64
CROSSING_RANGE = 4096
DESC_ENTRIES = 1024
LAG_BUSY = 992
LAG_LIMIT = 1984
OVERFLOW_CID = 0x3FF
CLOSE_TO_END = 64
STATUS_FOLLOW = 2
LONG_STALL_LAG = 65600


def report(text):
    print(f"[window] {text}", flush=True)


def record_key(beat):
    return ((beat >> 37) & 0x7FFF, (beat >> 22) & 0x7FFF, (beat >> 21) & 1, (beat >> 17) & 0xF, (beat >> 16) & 1)


def strip(records, zone):
    return [(r[0], r[1], r[2], r[3], r[5]) for r in records if zone_members(r, zone)]


class Run(Checks):
    def __init__(self, args):
        super().__init__(report)
        folder = args.folder
        self.folder = folder
        self.model = None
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
        self.end_cycles = {zone: [cycle for cycle, _, _ in self.groups[zone]] for zone in range(8)}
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

    @property
    def expected(self):
        """The model's expectation, which only the WINDOW and adopt-mode cases read."""
        if self.model is None:
            with open(os.path.join(self.folder, "expected.json")) as source:
                self.model = json.load(source)
        return self.model

    def tick(self, crossing):
        return self.strobes[crossing - 1] if 0 < crossing <= len(self.strobes) else None

    def periods(self, crossing, window):
        """Strobe periods from the tick of a crossing to the tick that closes it at the latest."""
        return {self.strobes[index] - self.strobes[index - 1]
                for index in range(max(1, crossing), min(crossing + window, len(self.strobes) - 1) + 1)}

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


def stall_release(run, least=CROSSING_RANGE + 1):
    """Release cycle, failing a stall that does not take the lag to least crossings."""
    stall, release = run.marker("stall"), run.marker("release")
    if not (stall and release):
        run.fail("the case log lacks its stall or release record")
        return None
    held = sum(1 for strobe in run.strobes if stall[0] < strobe <= release[0])
    report(f"zone outputs stalled for {held} strobes, so the writer lagged at least {held - LAG_SLACK} crossings "
           f"at the release at cycle {release[0]}")
    if held - LAG_SLACK < least:
        run.fail(f"the stall of {held} strobes does not take the lag to {least}")
    return release[0]


def ends_by(run, cycle):
    """Crossings with an end marker by a cycle, on the zone that has the most."""
    return max(bisect.bisect_right(run.end_cycles[zone], cycle) for zone in range(8))


def lag_bounds(run, cycle, window):
    """Bounds of the writer lag at a cycle from the end markers. The writer has taken the tick of every crossing
    that has ended, and not the tick that closes at the latest the first crossing with no end marker by then.
    Up to LAG_SLACK crossings can be closed and wait in the zone FIFOs of a stalled output."""
    current = run.crossing_at(cycle)
    newest = ends_by(run, cycle) - 1
    first_open = ends_by(run, cycle + CLOSE_TO_END) + LAG_SLACK
    return max(0, current - (first_open + window + 1)), current - newest


def catch_up_gaps(run, release, first_back, allowance):
    """Gaps between consecutive end markers on every zone from the release up to crossing first_back, which the
    lag is above 1 for, against 56 + 2 STARVE_LIMIT cycles plus one per record plus allowance(crossing)."""
    gap_fixed = CATCH_UP_FIXED + 2 * starve_limit(run.writes, release)
    over, worst, checked = [], 0, 0
    for zone in range(8):
        previous = release
        for crossing, (cycle, end, records) in enumerate(run.groups[zone]):
            if cycle <= release or crossing >= first_back:
                continue
            allowed = gap_fixed + len(records) + allowance(crossing)
            worst = max(worst, cycle - previous - len(records))
            checked += 1
            if cycle - previous > allowed:
                over.append((zone, crossing, cycle, cycle - previous, allowed))
            previous = cycle
    report(f"catch-up: {checked} gaps between end markers, worst {worst} cycles less records, bound {gap_fixed}")
    for zone, crossing, cycle, gap, allowed in over[:3]:
        run.fail(f"zone {zone}: end marker of crossing {crossing} at cycle {cycle} came {gap} cycles after the "
                 f"one before, bound {allowed}")
    if len(over) > 3:
        run.fail(f"{len(over)} gaps over the bound in all")
    return gap_fixed


def end_sequence(run):
    """Exactly one end marker on every zone for every crossing up to the one before the last strobe, in order."""
    wanted = len(run.strobes)
    for zone in range(8):
        ids = [(end >> 52) & 0x3FF for _, end, _ in run.groups[zone]]
        wrong = [crossing for crossing, cid in enumerate(ids) if cid != crossing % DESC_ENTRIES]
        if wrong:
            first = wrong[0]
            run.fail(f"zone {zone}: end marker {first} at cycle {run.groups[zone][first][0]} names crossing id "
                     f"{ids[first]}, expected {first % DESC_ENTRIES} (tick at cycle {run.tick(first)}), "
                     f"{len(wrong)} out of order")
        if len(ids) != wanted:
            run.fail(f"zone {zone}: {len(ids)} end markers, crossings 0 to {wanted - 1} ended before the last "
                     f"strobe")
    report(f"end markers of crossings 0 to {wanted - 1} on every zone checked for order and count")


def check_busy(run, args):
    """STATUS.L1_BUSY and ak_busy_o set at the samples where the lag is surely at the busy level, and clear
    once the catch-up is over. A link FIFO still above its threshold after the catch-up keeps STATUS.BUSY set
    through STATUS.MRG_BUSY, which the same read shows."""
    for cycle, busy, l1_busy, tag, *merger in run.notes["B"]:
        cycle = int(cycle)
        lag_lo, lag_hi = lag_bounds(run, cycle - STATUS_FOLLOW, args.window)
        report(f"ak_busy_o {busy}, STATUS.L1_BUSY {l1_busy} at cycle {cycle} ({tag}), lag {lag_lo} to {lag_hi}"
               + (f", STATUS.MRG_BUSY {merger[0]}, STATUS.BUSY {merger[1]}" if merger else ""))
        if tag in ("stalled", "lagging"):
            if lag_lo >= LAG_BUSY and (busy != "1" or l1_busy != "1"):
                run.fail(f"ak_busy_o {busy} and STATUS.L1_BUSY {l1_busy} at cycle {cycle} ({tag}) with a lag of "
                         f"at least {lag_lo}")
            continue
        held = (merger[1] != "0" and merger[0] != "1") if merger else busy != "0"
        if l1_busy != "0" or held:
            run.fail(f"ak_busy_o {busy} and STATUS.L1_BUSY {l1_busy} at cycle {cycle} ({tag}), after the catch-up"
                     + (f", with STATUS.MRG_BUSY {merger[0]} and STATUS.BUSY {merger[1]}" if merger else ""))


def check_accepts(run, args):
    """Every accept answered as its lag gives: at the limit a trigger-overflow event, below it a full event of a
    young crossing, each within the readout bound of its start."""
    previous, counts = 0, Counter()
    for index, ((cycle, cid), event) in enumerate(zip(run.accepts, run.events)):
        now = run.crossing_at(cycle)
        crossing = now - (now - cid) % DESC_ENTRIES
        lag_lo, lag_hi = lag_bounds(run, cycle + 1, args.window)
        if lag_lo >= LAG_LIMIT:
            wanted = {"overflow"}
        elif lag_hi < LAG_LIMIT:
            wanted = {"full"}
        else:
            wanted = {"overflow", "full"}
        seen = kind(event)
        seen_cid = (event[1] >> 50) & 0x3FF
        counts[seen] += 1
        if seen not in wanted or seen_cid != (cid if seen == "full" else OVERFLOW_CID):
            run.fail(f"accept {index} at cycle {cycle} for crossing {crossing} (lag {lag_lo} to {lag_hi}): {seen} "
                     f"event for crossing id {seen_cid}, the reference gives {' or '.join(sorted(wanted))}")
            previous = event[4]
            continue
        start = max(cycle, previous)
        if seen == "full":
            ends = [group[0] for group in (run.group(zone, crossing) for zone in range(8)) if group is not None]
            start = max([start] + ([min(ends)] if ends else []))
        limit = starve_limit(run.writes, cycle)
        bound = READOUT_BASE + (limit + 1) * len(event[2])
        if event[4] - start > bound:
            run.fail(f"event {index} ended {event[4] - start} cycles after its start, bound {bound}")
        previous = event[4]
    report(f"{len(run.accepts)} accepts, {len(run.events)} events: "
           + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    if len(run.events) != len(run.accepts) or not run.accepts:
        run.fail(f"{len(run.accepts)} accepts and {len(run.events)} events")


def check_lag_wrap(run, args):
    release = stall_release(run)
    stop, resume = run.marker("stop"), run.marker("resume")
    if release is None or not (stop and resume):
        run.fail("the case log lacks its stop or resume record")
        return
    stop, resume = stop[0], resume[0]
    current = run.values["current"]
    report(f"strobe stopped at crossing {current}, {run.values['behind']} crossings not closed")

    # The last crossing closes early on its link's frame end, so it also has the transport time
    gap_fixed = catch_up_gaps(run, release, current, lambda crossing: TRANSPORT_MAX if crossing == current - 1 else 0)
    caught = []
    for zone in range(8):
        closed = sum(1 for cycle, _, _ in run.groups[zone] if cycle <= resume)
        if closed < current:
            quiet = max(cycle for cycle, _, _ in run.groups[zone]) if run.groups[zone] else 0
            run.fail(f"zone {zone}: crossing {current - 1} not closed when the strobe resumed, the writer stopped "
                     f"with {current - closed} crossings not closed, last end marker at cycle {quiet} (strobe "
                     f"stopped at cycle {stop})")
        else:
            caught.append(run.groups[zone][current - 1][0])
    if len(caught) == 8:
        bound = stop + run.values["behind"] * gap_fixed + TRANSPORT_MAX
        report(f"lag back at 0 or 1 by cycle {max(caught)}, {max(caught) - stop} cycles after the strobe stopped, "
               f"bound {bound - stop}")
        if max(caught) > bound:
            run.fail(f"lag back at 0 or 1 only {max(caught) - stop} cycles after the strobe stopped, bound "
                     f"{bound - stop}")
    check_busy(run, args)

    # End-marker bound for the crossings ticked after the resume whose close cannot wait for the engine, which
    # had passed every crossing of age L + 1 or more when the strobe resumed
    last = current + DESC_ENTRIES - 1 - args.latency
    checked, worst, bound = end_bound(run, args, current + 1, last)
    report(f"after the resume: {checked} end markers of crossings {current + 1} to {last} checked, worst "
           f"{worst} cycles, bound {bound}")
    end_sequence(run)
    check_accepts(run, args)


def end_bound(run, args, first, last, steady=False, flags=False):
    """End markers of crossings first to last on every zone within (W + 1) P + 64 cycles of their strobes and,
    unless flags is set, without flags, since the only link is healthy. With steady set, P is the strobe period
    over each crossing's window, and a crossing whose window holds a change of the period is left out of the
    bound."""
    bound = (args.window + 1) * args.period + TRANSPORT_MAX
    bounds = set()
    checked, worst, late, flagged = 0, 0, [], []
    for crossing in range(first, last + 1):
        tick = run.tick(crossing)
        if steady:
            periods = run.periods(crossing, args.window)
            if len(periods) != 1:
                continue
            bound = (args.window + 1) * periods.pop() + TRANSPORT_MAX
        bounds.add(bound)
        for zone in range(8):
            group = run.group(zone, crossing)
            if group is None:
                late.append((zone, crossing, None, bound))
                continue
            checked += 1
            worst = max(worst, group[0] - tick)
            if group[0] - tick > bound:
                late.append((zone, crossing, group[0] - tick, bound))
            if (group[1] >> 22) & 0xFFFF and not flags:
                flagged.append((zone, crossing, (group[1] >> 22) & 0xFFFF))
    for zone, crossing, latency, allowed in late[:3]:
        run.fail(f"zone {zone}: end marker of crossing {crossing} "
                 + ("missing" if latency is None else f"{latency} cycles after its strobe, bound {allowed}"))
    if len(late) > 3:
        run.fail(f"{len(late)} end markers late or missing in all")
    for zone, crossing, flags in flagged[:3]:
        run.fail(f"zone {zone}: crossing {crossing} of the healthy link flagged 0x{flags:04x}")
    return checked, worst, " and ".join(str(value) for value in sorted(bounds)) or str(bound)


def writer_silence(run, release):
    """Fail every zone whose end markers stopped after the release with crossings ticked and not closed."""
    gap_fixed = CATCH_UP_FIXED + 2 * starve_limit(run.writes, release)
    last_strobe = run.strobes[-1]
    for zone in range(8):
        closed = len(run.groups[zone])
        owed = len(run.strobes) - closed
        quiet_from = max(run.groups[zone][-1][0] if closed else release, release)
        if owed > 0 and last_strobe - quiet_from > gap_fixed:
            run.fail(f"zone {zone}: no end marker from cycle {quiet_from} (crossing {closed - 1}) to the last "
                     f"strobe at cycle {last_strobe}, {last_strobe - quiet_from} cycles with every zone output ready "
                     f"and {owed} crossings ticked and not closed, gap bound {gap_fixed}")


def check_running(run, args, least=CROSSING_RANGE + 1, steady=False, accepts=True, tail_least=DESC_ENTRIES,
                  flags=False):
    """Catch-up with the strobe running: the gaps up to the return, the return within the wait, then the normal
    bound over at least tail_least crossings. With steady set, each crossing takes the strobe period over its own
    window, and with flags set a crossing after the return may carry flags (see end_bound)."""
    release = stall_release(run, least)
    if release is None:
        return
    budget = run.values.get("return_budget", 0)
    last = len(run.strobes) - 1
    released = sum(1 for strobe in run.strobes if strobe > release)

    def period(crossing):
        return max(run.periods(crossing, args.window), default=args.period) if steady else args.period

    def bound(crossing):
        if steady and len(run.periods(crossing, args.window)) != 1:
            return None
        return (args.window + 1) * period(crossing) + TRANSPORT_MAX

    # End-marker latency over the zones of every crossing that ended after the release
    latency = {}
    for crossing in range(len(run.groups[0])):
        groups = [run.group(zone, crossing) for zone in range(8)]
        if all(groups) and groups[0][0] > release and run.tick(crossing) is not None:
            latency[crossing] = max(group[0] for group in groups) - run.tick(crossing)

    # The lag is back at 0 or 1 from the first crossing whose latency is within a strobe period of the lowest
    # latency of the crossings after it, a few crossings after the latency first meets the normal bound
    ended = sorted(latency)
    lowest, floor = {}, None
    for crossing in reversed(ended):
        floor = latency[crossing] if floor is None else min(floor, latency[crossing])
        lowest[crossing] = floor
    within = next((crossing for crossing in ended
                   if bound(crossing) is not None and latency[crossing] <= bound(crossing)), None)
    back = None
    if within is not None:
        back = next((crossing for crossing in ended
                     if crossing >= within and latency[crossing] <= lowest[crossing] + period(crossing)), None)
    if back is None:
        newest = min(len(run.groups[zone]) for zone in range(8)) - 1
        run.fail(f"the lag never came back: {last - newest} crossings not closed at the end of the run, "
                 f"{released} strobes after the release against a wait of {budget}")
        stopped = run.marker("stopped")
        if stopped:
            report(f"the testbench saw the writer stopped at cycle {stopped[0]} with "
                   f"{run.values.get('stopped_behind')} crossings not closed, and "
                   f"{run.values.get('stopped_ends')} end markers came on zone 0 in the strobes after that")
        catch_up_gaps(run, release, len(run.strobes), lambda crossing: 0)
        writer_silence(run, release)
        check_busy(run, args)
        end_sequence(run)
        if accepts:
            check_accepts(run, args)
        return
    returned = max(run.group(zone, back)[0] for zone in range(8))
    after = sum(1 for strobe in run.strobes if release < strobe <= returned)
    report(f"normal end-marker bound met again from crossing {within}, {latency[within]} cycles after its strobe")
    report(f"lag back at 0 or 1 with crossing {back}, its end markers by cycle {returned}, {returned - release} "
           f"cycles and {after} strobes after the release (the run waited up to {budget} strobes)")

    # Gaps of the catch-up, then the normal bound on every crossing from the first that met it to the last
    catch_up_gaps(run, release, back, lambda crossing: 0)
    checked, worst, bounds = end_bound(run, args, within, last, steady, flags)
    report(f"{checked} end markers of crossings {within} to {last} checked against the normal bound, worst {worst} "
           f"cycles, bound {bounds}")
    report(f"after the return: worst end-marker latency {max(latency[c] for c in ended if c > back)} cycles over "
           f"crossings {back + 1} to {last}")
    if last - back < tail_least:
        run.fail(f"the run ended {last - back} crossings after the return, fewer than {tail_least}")
    check_busy(run, args)
    end_sequence(run)
    if accepts:
        check_accepts(run, args)


def check_lag_wrap_running(run, args):
    check_running(run, args)


def check_lag_stall_long(run, args):
    """As the running case, past a 16-bit count of the lag, with the strobe period changed at the release and
    after the return, and without accepts."""
    for cycle, value in ((int(fields[0]), fields[2]) for fields in run.notes["P"] if fields[1] == "period"):
        report(f"strobe period {value} from cycle {cycle}")
    if run.accepts:
        run.fail(f"{len(run.accepts)} accepts sent, the case sends none")
    check_running(run, args, least=LONG_STALL_LAG, steady=True, accepts=False)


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


def link_counters(run):
    """Per-link counters read at the end of the run, by link and offset."""
    counts = defaultdict(dict)
    with open(os.path.join(run.folder, "front.log")) as log:
        for line in log:
            fields = line.split()
            if len(fields) == 5 and fields[0] == "LINK":
                counts[int(fields[1])][int(fields[2])] = int(fields[3])
    return counts


def stall_contents(run, args):
    """Records of every crossing against the clusters that the links sent for it, through the model's
    translation. A record must match a cluster sent for its own crossing. A crossing closed without the
    incomplete flag must hold every record of every link, except a link whose frame was lost, which takes all
    of the link's records with it and flags the crossing with the link's error. Every cluster that never
    appeared must be dropped and counted, or lost with its frame."""
    sent, origin = defaultdict(list), defaultdict(set)
    for _, link, crossing, x, y, z, zone, _, cut in run.expected["sent"]:
        key = (x, y, z, zone, cut)
        sent[crossing].append((link, key))
        origin[key].add(crossing)
    ended = min(len(run.groups[zone]) for zone in range(8))
    unended = sum(len(records) for crossing, records in sent.items() if crossing >= ended)
    report(f"{sum(map(len, sent.values()))} clusters sent, {unended} of them for crossings without an end marker")

    # Each crossing on every zone
    groups, stored, extra_total = {}, 0, 0
    unflagged_missing, lost_frames, foreign, wrong_id, overlap = [], [], [], [], []
    flag_counts = Counter()
    for crossing in range(ended):
        ends = [run.group(zone, crossing) for zone in range(8)]
        flags = 0
        for _, end, _ in ends:
            flags |= (end >> 22) & 0xFFFF
        flag_counts.update(bit for bit in range(16) if (ends[0][1] >> 22) >> bit & 1)
        own, got = Counter(), {}
        for zone, (_, _, records) in enumerate(ends):
            got[zone] = Counter(record_key(beat) for beat in records)
            wanted = Counter(key for _, key in sent[crossing] if zone_members(key, zone))
            wrong_id += [(zone, crossing, (beat >> 52) & 0x3FF) for beat in records
                         if (beat >> 52) & 0x3FF != crossing % DESC_ENTRIES]
            for key, count in (got[zone] - wanted).items():
                extra_total += count
                foreign.append((zone, crossing, key, sorted(origin.get(key, ()))))
            own.update({key: count for key, count in got[zone].items() if key[3] & 7 == zone})
        for key, count in own.items():
            if key[3] & 8 and got[(key[3] + 1) & 7][key] < count:
                overlap.append(((key[3] + 1) & 7, crossing, key))
        stored += sum(own.values())

        # Each link's records, found on their own zones
        by_link = defaultdict(Counter)
        for link, key in sent[crossing]:
            by_link[link][key] += 1
        for link in sorted(by_link):
            present = by_link[link] & own
            own -= present
            count, seen = sum(by_link[link].values()), sum(present.values())
            groups[link, crossing] = (count, seen)
            if seen == count or flags & F_INCOMPLETE:
                continue
            if seen == 0 and flags & F_LINK_LOSS:
                lost_frames.append((link, crossing))
            else:
                unflagged_missing.append((crossing, link, count - seen, count, flags))

    # Records of the crossing, nothing of another crossing
    for zone, crossing, cid in wrong_id[:3]:
        run.fail(f"zone {zone}: a record in the group of crossing {crossing} names crossing id {cid}")
    for zone, crossing, key, others in foreign[:3]:
        whose = f"a cluster sent for crossing {', '.join(map(str, others[:3]))}" if others else "no cluster sent"
        run.fail(f"zone {zone} crossing {crossing}: record {key} matches no cluster sent for the crossing, but "
                 f"{whose}")
    if len(foreign) > 3:
        run.fail(f"{len(foreign)} records on the zones in all that match no cluster sent for their crossing, "
                 f"{sum(1 for *_, others in foreign if others)} of them one sent for another crossing")
    for zone, crossing, key in overlap[:3]:
        run.fail(f"zone {zone} crossing {crossing}: overlap copy of record {key} missing")

    # Every record of a link, or the incomplete flag
    affected = sorted({entry[0] for entry in unflagged_missing})
    for crossing, link, missing, count, flags in unflagged_missing[:4]:
        run.fail(f"crossing {crossing} (tick at cycle {run.tick(crossing)}) closed with flags 0x{flags:04x}, "
                 f"without the incomplete flag, and {missing} of the {count} records of link {link} missing")
    if affected:
        run.fail(f"{len(affected)} crossings closed without the incomplete flag with records missing, crossings "
                 f"{affected[0]} to {affected[-1]}")
    report(f"{ended} crossings checked on every zone: {stored} records on their own zones, {extra_total} records "
           f"not sent for their crossing, {len(lost_frames)} link frames missing whole from crossings flagged "
           f"with a link error")

    # Counters against the clusters that never appeared
    counters = run.counters
    late, full = counters.get("0x140"), counters.get("0x144")
    clusters, closed = counters.get("0x164"), counters.get("0x168")
    if None in (late, full, clusters, closed):
        run.fail("the counters of the run are missing from front.log")
        return
    total = sum(count for count, _ in groups.values())
    missing = total - sum(seen for _, seen in groups.values())
    committed = sum(count - seen for count, seen in groups.values() if seen)
    links = link_counters(run)
    could_lose = 0
    for link in range(16):
        frames = sum(links.get(link, {}).get(offset, 0) for offset in (LINK_CRC, LINK_OVERFLOW, LINK_TOO_LONG))
        whole = sorted((count for (owner, _), (count, seen) in groups.items() if owner == link and not seen),
                       reverse=True)
        could_lose += sum(whole[:frames])
    counted = late + full
    report(f"{total} clusters sent for crossings that ended, {missing} never appeared: LATE_HITS {late}, "
           f"FULL_DROPS {full}; {committed} missing from frames that reached the block, at most {could_lose} "
           f"in frames lost to link errors, so the counters must give {max(committed, missing - could_lose)} to "
           f"{missing}" + (" (exact, no frame can be lost)" if not could_lose else ""))
    if counted > missing:
        run.fail(f"LATE_HITS {late} and FULL_DROPS {full} count {counted} dropped clusters, but only {missing} "
                 f"clusters sent never appeared")
    if counted < max(committed, missing - could_lose):
        run.fail(f"LATE_HITS {late} and FULL_DROPS {full} count {counted} dropped clusters, but at least "
                 f"{max(committed, missing - could_lose)} of the {missing} that never appeared were not lost "
                 f"with a frame")
    report(f"CLUSTERS {clusters}, CLOSED {closed}; " + ", ".join(
        f"FLAG_COUNT[{bit}] {counters.get(f'flag{bit}')}" for bit in range(FLAG_COUNTED)
        if counters.get(f"flag{bit}") or flag_counts[bit]))
    if clusters != stored:
        run.fail(f"CLUSTERS {clusters}, {stored} records on the zones")
    if closed != ended:
        run.fail(f"CLOSED {closed}, {ended} crossings ended on every zone")
    for bit in range(FLAG_COUNTED):
        if counters.get(f"flag{bit}") != flag_counts[bit]:
            run.fail(f"FLAG_COUNT[{bit}] {counters.get(f'flag{bit}')}, {flag_counts[bit]} end markers carry "
                     f"flag {bit}")


def check_stall_traffic(run, args):
    """Zone stall with every link sending clusters: the catch-up and return as in the long stall, with the
    strobe period changed at the release and at a lag under 50, then the contents of every crossing."""
    for cycle, value in ((int(fields[0]), fields[2]) for fields in run.notes["P"] if fields[1] == "period"):
        report(f"strobe period {value} from cycle {cycle}")
    if run.accepts:
        run.fail(f"{len(run.accepts)} accepts sent, the case sends none")
    check_running(run, args, least=run.values.get("lag", CROSSING_RANGE + 1), steady=True, accepts=False,
                  tail_least=100, flags=True)
    stall_contents(run, args)


def swap_copies(run):
    """Copy of every cluster that reached the zones: the copy active at the request below the swap's first crossing,
    the new copy from it on."""
    swap = next(((int(fields[0]), int(fields[2])) for fields in run.notes["P"] if fields[1] == "swap"), None)
    swaps = [entry for entry in run.expected.get("swaps", []) if swap and entry[0] <= swap[0]]
    if not swap or not swaps:
        run.fail("the case log or the model lacks the swap request")
        return
    cycle, first, new_copy = swaps[-1]
    if first % CROSSING_RANGE != int(swap[1]):
        run.fail(f"the model puts the swap at crossing {first}, the testbench asked for crossing {swap[1]}")
    release = run.marker("release")
    released = release[0] if release else 0
    report(f"swap from crossing {first} to copy {new_copy} requested at cycle {cycle}, crossing "
           f"{run.crossing_at(cycle)}")

    # Records of every crossing that ended, by zone
    ended = min(len(run.groups[zone]) for zone in range(8))
    got = {}
    for crossing in range(ended):
        got[crossing] = [Counter(record_key(beat) for beat in run.group(zone, crossing)[2]) for zone in range(8)]
    counts = Counter()
    wrong = []
    for sent, copies in zip(run.expected["sent"], run.expected["sent_copies"]):
        _, link, crossing, x, y, z, zone, _, cut = sent
        copy, other_x, other_y, other_z, other_zone, _, other_cut = copies
        if crossing >= ended:
            continue
        side = "below" if crossing < first else "from"
        key, other = (x, y, z, zone, cut), (other_x, other_y, other_z, other_zone, other_cut)
        after = run.group(zone & 7, crossing)[0] > released
        if got[crossing][zone & 7][key]:
            got[crossing][zone & 7][key] -= 1
            counts[side, "right", after] += 1
        elif other != key and got[crossing][other_zone & 7][other]:
            got[crossing][other_zone & 7][other] -= 1
            counts[side, "wrong", after] += 1
            wrong.append((link, crossing, copy, key, other))
        else:
            counts[side, "missing", after] += 1
    for side, name in (("below", f"below {first}"), ("from", f"from {first} on")):
        report(f"clusters of crossings {name}: " + ", ".join(
            f"{counts[side, kind, False] + counts[side, kind, True]} {text} ({counts[side, kind, True]} in crossings "
            f"ended after the release)" for kind, text in (("right", "with the copy the reference gives"),
                                                           ("wrong", "with the other copy"),
                                                           ("missing", "missing"))))
    for link, crossing, copy, key, other in wrong[:4]:
        run.fail(f"link {link} cluster of crossing {crossing}, which copy {copy} translates to X {key[0]}, Y {key[1]}, "
                 f"Z {key[2]} on zone {key[3] & 7}, appears as X {other[0]}, Y {other[1]}, Z {other[2]} on zone "
                 f"{other[3] & 7}, its translation by copy {1 - copy}")
    if len(wrong) > 4:
        run.fail(f"{len(wrong)} clusters in all translated with the other copy, crossings {wrong[0][1]} to "
                 f"{wrong[-1][1]}")
    if not counts["below", "right", True] + counts["below", "wrong", True]:
        run.fail(f"no cluster of a crossing below {first} reached the zones after the release")
    if not counts["from", "right", False] + counts["from", "right", True] + counts["from", "wrong", True]:
        run.fail(f"no cluster of a crossing from {first} on reached the zones")

    # The swap is done by the end of the run
    if run.values.get("swap_pending") != 0:
        run.fail(f"STATUS.SWAP_PENDING reads {run.values.get('swap_pending')} at the end of the run")
    if run.values.get("swap_done_irq") != 1:
        run.fail(f"IRQ_STATUS.SWAP_DONE reads {run.values.get('swap_done_irq')} at the end of the run")


def check_stall_swap(run, args):
    """Zone stall with a translator swap requested in it: the checks of the traffic stall, then the copy of every
    cluster."""
    entries, cycles = run.values.get("rewrite_entries"), run.values.get("rewrite_cycles")
    report(f"{entries} shadow entries rewritten in {cycles} cycles")
    if not entries:
        run.fail("no shadow entry rewritten before the swap request")
    check_stall_traffic(run, args)
    swap_copies(run)


CASES = {"top_lag_wrap": check_lag_wrap, "top_lag_wrap_running": check_lag_wrap_running,
         "top_lag_stall_long": check_lag_stall_long, "top_window_lower": check_window_lower,
         "top_adopt_reject": check_adopt_reject, "top_stall_traffic": check_stall_traffic,
         "top_stall_traffic_wrap": check_stall_traffic, "top_stall_swap": check_stall_swap}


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
