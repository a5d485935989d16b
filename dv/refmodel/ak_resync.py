"""Ackee-PDC end markers of the crossings ticked before a resync restart"""

from collections import defaultdict

from ak_front import F_INCOMPLETE, F_RESYNC
from ak_model import DESC_FLAGS, Options, configure
from ak_stim import NEVER, Timeline

# Expected crossings searched ahead for an end marker's crossing id
SEARCH = 1024


def resync_spans(stim):
    """Every resync of the log: its write, its restart strobe, the crossings of the run it ends and those
    ticked between the write and the restart."""
    _, _, _, writes, _ = configure(stim, Options(), [])
    timeline = Timeline(stim, writes, progress=lambda text: None)
    spans = []
    for index, era in enumerate(timeline.eras):
        if era.resync_write >= NEVER:
            continue
        following = timeline.eras[index + 1] if index + 1 < len(timeline.eras) else None
        restart = following.start if following is not None and following.kind == "resync" else None
        run = sorted(absolute for absolute in timeline.era_of if timeline.era_of[absolute] is era)
        ticked = [absolute for absolute in run if absolute in timeline.dead]
        spans.append({"write": era.resync_write, "restart": restart, "run": run, "ticked": ticked,
                      "ticks": {absolute: timeline.tick[absolute] for absolute in ticked}})
    return spans, timeline


def resync_markers(expected, spans):
    """From the write to the restart every ticked crossing is closed at once with the resync flag and no
    records, so each one takes an end marker on every zone output. The crossings open at the write keep
    the model's own expectation, but their end markers are owed before the restart as well."""
    by_number = {entry["crossing"]: entry for entry in expected["crossings"]}
    required = 0
    for span in spans:
        if span["restart"] is None:
            continue
        for absolute in span["ticked"]:
            entry = by_number.get(absolute)
            if entry is None:
                continue
            entry.update(optional=False, wild=False, closing="resync", records=[], maybe=[],
                         must=(entry["must"] | F_RESYNC) & ~F_INCOMPLETE, may=F_RESYNC | DESC_FLAGS)
            entry["notes"].append("ticked during a resync, closed at once with the resync flag")
            required += 1
        for absolute in owed(span, by_number):
            if absolute not in span["ticks"]:
                by_number[absolute]["optional"] = False
    return required


def resync_switch(expected, zones, spans, report):
    """Every crossing of a resync run that may close in it closes normally up to the crossing that step 3 closes
    first, and with the resync flag from that one on. The first end marker with the resync flag on any zone
    marks the switch, and each crossing is then held to the expectation of its own side. Returns the number
    of crossings held to a normal close."""
    crossings = expected["crossings"]
    by_number = {entry["crossing"]: entry for entry in crossings}
    walks = [walk(zone_ends(zones[zone]), crossings)[0] for zone in range(8)]
    held = 0
    for number, span in enumerate(spans):
        if span["restart"] is None:
            continue
        choices = span["owed"] = owed(span, by_number)
        flagged = [absolute for absolute in choices if any(end[2] & F_RESYNC for seen in walks
                                                           for end in seen.get(absolute, [])[:1])]
        switch = flagged[0] if flagged else None
        normal = [absolute for absolute in choices if switch is None or absolute < switch]
        for absolute in choices:
            entry = by_number[absolute]
            if absolute in normal and "normal" in entry:
                entry.update(entry["normal"], optional=False, drained=entry["closing"] == "resync")
                entry["notes"].append("closed normally in the drain, ahead of the first resync close")
            elif absolute in normal:
                entry["notes"].append("closed ahead of the first resync close, but the model has no normal close")
            else:
                entry["must"] = (entry["must"] | F_RESYNC) & ~F_INCOMPLETE
        held += len(normal)
        cn = {entry["crossing"]: entry["cn"] for entry in crossings}
        report(f"resync {number}: {len(normal)} of {len(choices)} crossings that it may close held to a normal "
               + (f"close, the resync flag from crossing {cn[switch]} on" if switch is not None
                  else "close, no resync flag on any of them"))
    return held


def owed(span, by_number):
    """Crossings of the run ended by the resync whose end markers the restart still owes: those that may
    close in the resync and those ticked in it."""
    return [absolute for absolute in span["run"] if absolute in by_number
            and (absolute in span["ticks"] or by_number[absolute]["may"] & F_RESYNC)]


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


def zone_ends(beats):
    """End markers of one zone in order: cycle, crossing id, flags, record count and records sent."""
    ends, records = [], 0
    for cycle, beat, last in beats:
        if last and beat >> 62 == 2:
            ends.append((cycle, (beat >> 52) & 0x3FF, (beat >> 22) & 0xFFFF, (beat >> 38) & 0x3FFF, records))
            records = 0
        else:
            records += 1
    return ends


def walk(ends, crossings):
    """End markers matched in order to the expected crossings. A marker takes the next expected crossing of
    its id, or counts as a repeat of the crossing just matched, so a gap, a repeat and a marker out of order
    each show."""
    seen, stray = defaultdict(list), []
    position = 0
    for end in ends:
        cid = end[1]
        if position < len(crossings) and crossings[position]["cid"] == cid:
            match = position
        elif position > 0 and crossings[position - 1]["cid"] == cid:
            match = position - 1
        else:
            match = next((k for k in range(position, min(position + SEARCH, len(crossings)))
                          if crossings[k]["cid"] == cid), None)
        if match is None:
            stray.append(end)
            continue
        seen[crossings[match]["crossing"]].append(end)
        position = max(position, match + 1)
    return seen, stray


def check_resync_markers(expected, zones, spans, report):
    """Every crossing that a restart owes has exactly one end marker on every zone output, in crossing
    order, and one ticked in the resync carries the resync flag and no records. Returns the failures."""
    crossings = expected["crossings"]
    by_number = {entry["crossing"]: entry for entry in crossings}
    cn = {entry["crossing"]: entry["cn"] for entry in crossings}
    walks = {zone: walk(zone_ends(zones[zone]), crossings) for zone in range(8)}
    errors = []
    for number, span in enumerate(spans):
        if span["restart"] is None:
            continue
        ticked = span["ticked"]
        needed = span["owed"] if "owed" in span else owed(span, by_number)
        report(f"resync {number}: {len(needed)} crossings owe end markers at the restart, {len(ticked)} of them "
               "ticked from the write to the restart"
               + (f" (crossings {cn.get(ticked[0])} to {cn.get(ticked[-1])})" if ticked else ""))
        worst, after = 0, 0
        for zone in range(8):
            seen = walks[zone][0]
            missing = [absolute for absolute in needed if absolute not in seen]
            repeated = [absolute for absolute in needed if len(seen.get(absolute, [])) > 1]
            wrong = []
            for absolute in ticked:
                if by_number[absolute]["closing"] != "resync":
                    continue
                for cycle, cid, flags, count, records in seen.get(absolute, [])[:1]:
                    worst = max(worst, cycle - span["ticks"][absolute])
                    after += cycle > span["restart"]
                    if not flags & F_RESYNC or count or records:
                        wrong.append((absolute, cycle, flags, count, records))
            if missing:
                names = [cn[absolute] for absolute in missing]
                last = ", the last one ticked before the marked strobe among them" \
                    if ticked and ticked[-1] in missing else ""
                errors.append(f"resync {number}, zone {zone}: no end marker for {len(missing)} of {len(needed)} "
                              f"crossings owed at the restart, {spans_text(names)}{last}")
            if repeated:
                absolute = repeated[0]
                cycles = [end[0] for end in seen[absolute]]
                errors.append(f"resync {number}, zone {zone}: {len(repeated)} crossings owed at the restart have "
                              f"more than one end marker, first crossing {cn[absolute]} at cycles "
                              f"{', '.join(map(str, cycles))}")
            if wrong:
                absolute, cycle, flags, count, records = wrong[0]
                errors.append(f"resync {number}, zone {zone}: {len(wrong)} crossings ticked in the resync end "
                              f"without the resync flag or with records, first crossing {cn[absolute]} at cycle "
                              f"{cycle}, flags 0x{flags:04x}, count {count}, {records} records")
        report(f"resync {number}: end markers of the crossings ticked in it up to {worst} cycles after their "
               f"tick, {after} of them after the restart at cycle {span['restart']}")
    for zone in range(8):
        stray = walks[zone][1]
        if stray:
            report(f"zone {zone}: {len(stray)} end markers match no expected crossing, first crossing id "
                   f"{stray[0][1]} at cycle {stray[0][0]}")
    return errors
