"""Ackee-PDC top-level checks of the front-end, counter, table and reset cases"""

import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))

from ak_hitmap import compare as compare_hit_map, idle_buffer   # noqa: E402
from ak_stim import REG_LINK_ENABLE, SWEEP_CYCLES, read_log    # noqa: E402

F_TIMESTAMP, F_RESYNC = 1 << 4, 1 << 12
COUNTER_NAMES = {0x140: "LATE_HITS", 0x144: "FULL_DROPS", 0x148: "ECC_CORRECTED", 0x14C: "ECC_UNCORRECTABLE",
                 0x150: "ACCEPTS", 0x154: "EVENTS", 0x158: "HMAP_DROPS", 0x15C: "SWEEP_DISCARDS",
                 0x160: "MASKED_HITS", 0x164: "CLUSTERS", 0x168: "CLOSED"}
LINK_FIELDS = {1: "frames", 2: "crc", 3: "align", 5: "long", 6: "malformed", 7: "timestamp"}

# Time from commit to the merger output and into the hit-map queue, and from a strobe to its tick
HIT_MAP_SLACK = 64 + 64 + 64
TICK_DELAY = 16


def read_notes(folder):
    notes = defaultdict(list)
    with open(os.path.join(folder, "front.log")) as source:
        for line in source:
            fields = line.split()
            if fields:
                notes[fields[0]].append(fields[1:])
    return notes


def hit_map(notes, expected, report):
    swaps = [(int(low), int(high)) for low, high in notes["HSWAP"]]
    if len(swaps) != 2 or not notes["HDONE"]:
        return ["hit-map phase did not finish"]
    words = {int(index): int(value, 16) for index, value in notes["HWORD"]}
    opened = (swaps[0][0] - TICK_DELAY - 4, swaps[0][1] + 4)
    closed = (swaps[1][0] - TICK_DELAY - 4, swaps[1][1] + 4)
    must, may = idle_buffer(expected["clusters"], opened, closed, HIT_MAP_SLACK)
    if not any(must.values()):
        return ["the model predicts an empty hit-map period, so the check cannot fail"]
    return compare_hit_map(words, must, may, report)


def bounded(errors, report, name, value, low, high):
    verdict = "ok" if low <= value <= high else "FAIL"
    report(f"counter {name}: {value}, model {low} to {high} ({verdict})")
    if verdict != "ok":
        errors.append(f"{name} reads {value}, model allows {low} to {high}")


def disabled_windows(stim, link, release):
    """Cycles from each write that disables the link to the write that enables it again."""
    windows, since = [], None
    for cycle, address, data, strobes, slverr in sorted(stim.writes):
        if cycle < release or address != REG_LINK_ENABLE or slverr or strobes != 0xF:
            continue
        if not data >> link & 1 and since is None:
            since = cycle
        elif data >> link & 1 and since is not None:
            windows.append((since, cycle))
            since = None
    if since is not None:
        windows.append((since, stim.end))
    return windows


def counters(notes, folder, expected, readout, report):
    errors = []
    read_at = int(notes["READ"][0][0])
    values = {}
    for name, value in notes["COUNTER"]:
        values[name] = int(value)
    stim = read_log(os.path.join(folder, "stim.log"), progress=lambda text: None)
    releases = [cycle + 1 for cycle, value in stim.resets if value == 1]
    release = releases[-1]
    era_crossings = [e for e in expected["crossings"] if e["tick"] is not None and e["tick"] >= release
                     or e["tick"] is None and e["lo"] >= release]
    one_era = len(releases) == 1

    # Sweep discards: every link word from the release edge to the end of the sweep, one cycle either way
    low = high = 0
    for cycles, _ in stim.links.values():
        low += int(((cycles > release) & (cycles < release + SWEEP_CYCLES - 1)).sum())
        high += int(((cycles >= release - 1) & (cycles <= release + SWEEP_CYCLES)).sum())
    bounded(errors, report, "SWEEP_DISCARDS", values["0x15c"], low, high)

    # Crossings closed, and closed with each flag
    closed_lo = [e for e in era_crossings if e["hi"] <= read_at and not e["optional"]]
    closed_hi = [e for e in era_crossings if e["lo"] <= read_at]
    bounded(errors, report, "CLOSED", values["0x168"], len(closed_lo), len(closed_hi))
    for flag in range(10):
        low = sum(1 for e in closed_lo if not e["wild"] and e["must"] >> flag & 1)
        high = sum(1 for e in closed_hi if e["wild"] or e["may"] >> flag & 1)
        bounded(errors, report, f"FLAG_COUNT[{flag}]", values[f"flag{flag}"], low, high)

    # Events as seen on the readout port
    trailers = [beat for cycle, beat, last in readout if last and cycle >= release and cycle < read_at]
    bounded(errors, report, "EVENTS", values["0x154"], len(trailers), len(trailers))
    for flag in range(10, 13):
        count = sum(1 for beat in trailers if (beat >> 32) >> flag & 1)
        bounded(errors, report, f"FLAG_COUNT[{flag}]", values[f"flag{flag}"], count, count)

    # Hits stored and dropped
    stored_lo = sum(len(e["records"]) for e in closed_lo if not e["wild"])
    stored_hi = sum(len(e["records"]) + len(e["maybe"]) for e in closed_hi) + \
        sum(1000 for e in closed_hi if e["wild"])
    bounded(errors, report, "CLUSTERS", values["0x164"], stored_lo, stored_hi)
    if not any(e["wild"] for e in era_crossings):
        bounded(errors, report, "ECC_CORRECTED", values["0x148"], 0, 0)
        bounded(errors, report, "ECC_UNCORRECTABLE", values["0x14c"], 0, 0)
    model = expected["counters"]
    if one_era:
        late_hi = sum(e["late"] + len(e["maybe"]) for e in expected["crossings"])
        bounded(errors, report, "LATE_HITS", values["0x140"], model["late_hits"], late_hi)
        bounded(errors, report, "FULL_DROPS", values["0x144"], model["full_drops"],
                model["full_drops"] + model["full_timing_dependent"])

        # Counters of the receivers and parsers, and the mask
        masked = 0
        for link, offset, value, cycle in notes["LINK"]:
            link, offset, value, cycle = int(link), int(offset), int(value), int(cycle)
            counts = expected["links"][str(link)]
            if offset == 0:
                masked += counts["masked"]

                # Whether words of the sweep, or of a disabled link, count as received is open, so both
                # counts are allowed
                words = stim.links[link][0]
                counted = (words >= release + SWEEP_CYCLES + 1) & (words < cycle - 3)
                for first, last in disabled_windows(stim, link, release):
                    counted &= (words < first - 1) | (words > last + 1)
                low = int(counted.sum())
                high = int(((words >= release - 1) & (words <= cycle)).sum())
                bounded(errors, report, f"LINK[{link}] raw words", value, low, high)
            if offset in LINK_FIELDS:
                want = counts[LINK_FIELDS[offset]]
                bounded(errors, report, f"LINK[{link}] {LINK_FIELDS[offset]}", value, want, want)
        bounded(errors, report, "MASKED_HITS", values["0x160"], masked, masked)
    else:
        report("counters: a later reset cleared the counters, so the per-link and mask counts are not compared")
    report(f"counters: HMAP_DROPS {values['0x158']}, not predicted by the model")
    return errors


def malformed(notes, folder, expected, report):
    injected = defaultdict(int)
    with open(os.path.join(folder, "intent.log")) as intent:
        for line in intent:
            fields = line.split()
            if fields and fields[0] == "X" and fields[3] == "malformed":
                injected[int(fields[1])] += 1
    errors = []
    for link, offset, value, _ in notes["LINK"]:
        link, offset, value = int(link), int(offset), int(value)
        if offset in (6, 7):
            want = expected["links"][str(link)][LINK_FIELDS[offset]]
            bounded(errors, report, f"LINK[{link}] {LINK_FIELDS[offset]}", value, want, want)
    for link in range(16):
        predicted = expected["links"][str(link)]["malformed"]
        report(f"link {link}: {injected[link]} malformed words sent, model counts {predicted} malformed sequences")
        if predicted < injected[link]:
            errors.append(f"link {link}: model counts {predicted} malformed sequences for {injected[link]} "
                          "malformed words")
    if not sum(injected.values()):
        errors.append("no malformed word sent")
    return errors


def crossing_at(expected, cycle):
    """Crossing number current at a cycle, from the model's ticks."""
    ticked = [(e["tick"], e["cn"]) for e in expected["crossings"] if e["tick"] is not None and e["tick"] <= cycle]
    return max(ticked)[1] if ticked else None


def long_frames(notes, folder, expected, report):
    """Every frame cut as too long leaves one receiver entry (cause 17, zero detail) on the crossing of the cut."""
    errors = []
    cuts = defaultdict(list)
    with open(os.path.join(folder, "intent.log")) as intent:
        for line in intent:
            fields = line.split()
            if fields and fields[0] == "X" and fields[3] == "long":
                cuts[int(fields[1])].append(int(fields[4]))
    if not cuts:
        return ["no frame sent too long"]
    if not notes["LOST"]:
        return ["the error log was not drained"]
    lost = int(notes["LOST"][0][0])
    entries = [tuple(int(v) for v in fields) for fields in notes["E"]]
    if lost:
        errors.append(f"ERRLOG_STATUS.LOST {lost}, so the receiver entries cannot be counted")
    for link in range(16):
        logged = [e for e in entries if e[1] == 17 and e[2] == link]
        predicted = expected["links"].get(str(link), {}).get("long", 0)
        # The receiver cuts the frame a few cycles after the link model sends its 63rd body word
        allowed = sorted({crossing_at(expected, cycle + delay) for cycle in cuts[link] for delay in range(0, 25)}
                         - {None})
        if cuts[link] or logged or predicted:
            report(f"link {link}: {len(cuts[link])} frames sent too long, model counts {predicted}, "
                   f"{len(logged)} log entries of cause 17 on crossings {[e[3] for e in logged]}, "
                   f"crossings of the cut {allowed}")
        if predicted != len(cuts[link]):
            errors.append(f"link {link}: model counts {predicted} frames too long for {len(cuts[link])} sent")
        if len(logged) != predicted:
            errors.append(f"link {link}: {len(logged)} log entries of a frame too long, model counts {predicted}")
        for entry in logged:
            if entry[4] != 0:
                errors.append(f"link {link}: frame-too-long entry with detail {entry[4]}")
            if entry[3] not in [cn % 4096 for cn in allowed]:
                errors.append(f"link {link}: frame-too-long entry on crossing {entry[3]}, the cut was in {allowed}")
    stray = [e for e in entries if e[1] == 17 and e[2] >= 16]
    if stray:
        errors.append(f"{len(stray)} frame-too-long entries with source {stray[0][2]}, not a link")
    return errors


def ts_slip(notes, expected, flagged, report):
    errors = []
    link, start, _ = (int(value) for value in notes["TS_SLIP"][0])
    entries = expected["crossings"]
    # The counter also wraps through 0 while the resync waits for its marked strobe
    restart = next((e for e in entries if e["cn"] == 0 and e["crossing"] > start and e["tick"] is not None
                    and not any(note.startswith("ticked while a resync waited") for note in e["notes"])), None)
    slipped = [e["crossing"] for e in entries if e["crossing"] >= start and e["crossing"] in flagged
               and (restart is None or e["crossing"] < restart["crossing"])
               and not e["optional"] and e["closing"] != "resync"
               and not (e["closing"] == "either" and flagged[e["crossing"]] & F_RESYNC)]
    unflagged = [number for number in slipped if not flagged[number] & F_TIMESTAMP]
    report(f"time-stamp slip of link {link} from crossing {start}: {len(slipped)} crossings closed before the "
           f"resync, {len(unflagged)} without the time-stamp flag")
    if len(slipped) < 100:
        errors.append(f"only {len(slipped)} slipped crossings closed before the resync")
    if unflagged:
        errors.append(f"{len(unflagged)} slipped crossings carry no time-stamp flag, first {unflagged[0]}")
    if restart is None:
        errors.append("no crossing after the resync restart")
        return errors
    after = [e["crossing"] for e in entries if e["crossing"] >= restart["crossing"] + 2 and not e["optional"]]
    reached = [number for number in after if number in flagged]
    stray = [number for number in reached if flagged[number] & F_TIMESTAMP]
    report(f"after the restart: {len(after)} crossings expected, {len(reached)} reached the zones, "
           f"{len(stray)} with the time-stamp flag")
    if len(reached) < len(after) or not after:
        errors.append(f"{len(reached)} of {len(after)} crossings after the restart reached the zones")
    if stray:
        errors.append(f"{len(stray)} crossings after the restart carry the time-stamp flag, first {stray[0]}")
    return errors


def splits(notes, expected, report):
    errors = []
    clusters = defaultdict(list)
    for cycle, link, crossing, device, column, row, hitmask, cut in expected["clusters"]:
        clusters[(link, crossing, device, column)].append((row, hitmask, cut))
    seen = 0
    for link, crossing, device, column, row, corrupt in ([int(v) for v in fields] for fields in notes["SPLIT"]):
        found = clusters.get((link, crossing, device, column), [])
        first = (row, 0x3, 0) in found
        second = (row + 2, 0x3, 0) in found
        if first and second == (not corrupt):
            seen += 1
        else:
            errors.append(f"link {link} crossing {crossing}: the model has halves {first} and {second} "
                          f"of the split cluster, expected True and {not corrupt}")
    report(f"split clusters: {len(notes['SPLIT'])} sent, {seen} predicted as two uncut halves"
           + (" with the second lost to the CRC error" if notes["SPLIT"] and int(notes["SPLIT"][0][5]) else ""))
    return errors


def table_swap(notes, expected, report):
    first = int(notes["SWAP"][0][0])
    after = [e for e in expected["crossings"] if e["cn"] >= first and e["cn"] < first + 20]
    stored = sum(len(e["records"]) for e in after if not e["wild"])
    report(f"translator swap from crossing {first}: {stored} records predicted in the 20 crossings from it")
    return [] if stored else ["no record predicted from the swap crossing on"]


def front_checks(folder, expected, readout, flagged, report):
    notes = read_notes(folder)
    errors = []
    if notes["HSWAP"] or notes["HDONE"]:
        errors += hit_map(notes, expected, report)
    if not notes["CASE"]:
        return errors
    case = notes["CASE"][0][0]
    if case in ("top_counters", "top_masked_links"):
        errors += counters(notes, folder, expected, readout, report)
    if case == "top_counters":
        errors += long_frames(notes, folder, expected, report)
    if case == "top_malformed":
        errors += malformed(notes, folder, expected, report)
    if case == "top_ts_slip":
        errors += ts_slip(notes, expected, flagged, report)
    if case in ("top_cut_frame_end", "top_cut_crc"):
        errors += splits(notes, expected, report)
    if case == "top_table_swap":
        errors += table_swap(notes, expected, report)
    return errors
