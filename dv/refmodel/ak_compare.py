#!/usr/bin/env python3
"""Ackee-PDC comparison of the DUT streams with the model"""

import argparse
import json
import statistics
import sys
from collections import Counter

from ak_crc import event_crc32
from ak_model import translate_record

FLAG_FIELD = 0xFFFF


def read_streams(path):
    zones = {zone: [] for zone in range(8)}
    readout = []
    with open(path) as log:
        for line in log:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "Z":
                zones[int(fields[2])].append((int(fields[1]), int(fields[3], 16), int(fields[4])))
            elif fields[0] == "R":
                readout.append((int(fields[1]), int(fields[2], 16), int(fields[3])))
    return zones, readout


def zone_members(record, zone):
    code = record[3]
    return code & 7 == zone or (code & 8 and (code + 1) & 7 == zone)


class Compare:
    def __init__(self, expected, limit=20):
        self.expected = expected
        self.errors = []
        self.limit = limit
        self.zone_sets = {}

    def fail(self, text):
        self.errors.append(text)
        if len(self.errors) <= self.limit:
            print(f"[compare] MISMATCH: {text}")

    def flags(self, what, got, must, may):
        if got & must != must:
            self.fail(f"{what}: flags 0x{got:04x} miss 0x{must & ~got:04x}")
        if got & ~may:
            self.fail(f"{what}: flags 0x{got:04x} carry unexpected 0x{got & ~may:04x}")

    def records(self, what, got, definite, maybe):
        got, definite, maybe = Counter(got), Counter(definite), Counter(maybe)
        missing = definite - got
        extra = got - definite - maybe
        if missing:
            self.fail(f"{what}: {sum(missing.values())} records missing, first {next(iter(missing))}")
        if extra:
            self.fail(f"{what}: {sum(extra.values())} records not expected, first {next(iter(extra))}")

    # Zone streams
    def zones(self, streams):
        crossings = self.expected["crossings"]
        latencies = []
        for zone in range(8):
            groups, records = [], []
            for cycle, beat, last in streams[zone]:
                kind = beat >> 62
                if kind == 1 and not last:
                    records.append(beat)
                elif kind == 2 and last:
                    groups.append((cycle, beat, records))
                    records = []
                else:
                    self.fail(f"zone {zone} beat 0x{beat:016x} at cycle {cycle}: type {kind} with TLAST {last}")
            position = 0
            for cycle, end, beats in groups:
                cid = (end >> 52) & 0x3FF
                while position < len(crossings) and crossings[position]["cid"] != cid \
                        and crossings[position]["optional"]:
                    position += 1
                if position >= len(crossings) or crossings[position]["cid"] != cid:
                    want = crossings[position]["cid"] if position < len(crossings) else None
                    self.fail(f"zone {zone}: end marker for crossing id {cid} at cycle {cycle}, expected {want}")
                    break
                entry = crossings[position]
                position += 1
                what = f"zone {zone} crossing {entry['cn']}"
                count = (end >> 38) & 0x3FFF
                if count != len(beats):
                    self.fail(f"{what}: end marker counts {count}, {len(beats)} records sent")
                if end & 0x3FFFFF:
                    self.fail(f"{what}: end marker low bits 0x{end & 0x3FFFFF:x} not zero")
                if not entry["wild"]:
                    self.flags(what, (end >> 22) & FLAG_FIELD, entry["must"], entry["may"])
                got = []
                for beat in beats:
                    key = ((beat >> 37) & 0x7FFF, (beat >> 22) & 0x7FFF, (beat >> 21) & 1, (beat >> 17) & 0xF,
                           (beat >> 16) & 1)
                    if (beat >> 52) & 0x3FF != cid:
                        self.fail(f"{what}: record names crossing id {(beat >> 52) & 0x3FF}")
                    if beat & 0x3FFF or (not entry["ecc"] and beat & 0xC000):
                        self.fail(f"{what}: record 0x{beat:016x} has stray low bits")
                    if not zone_members(key, zone):
                        self.fail(f"{what}: record with zone code {key[3]} sent to zone {zone}")
                    got.append(key)
                if not entry["wild"]:
                    def strip(records):
                        return [(r[0], r[1], r[2], r[3], r[5]) for r in records if zone_members(r, zone)]
                    self.records(what, got, strip(entry["records"]), strip(entry["maybe"]))
                primary = [key for key in got if key[3] & 7 == zone]
                self.zone_sets.setdefault(entry["crossing"], []).extend(primary)
                if not entry["wild"] and entry["closing"] != "resync":
                    latencies.append(cycle - entry["tick"])
            for entry in crossings[position:]:
                if not entry["optional"]:
                    self.fail(f"zone {zone}: no end marker for crossing {entry['cn']} (tick at cycle {entry['tick']})")
                    break
            print(f"[compare] zone {zone}: {len(groups)} end markers checked")
        return latencies

    # Readout stream
    def events(self, beats):
        events, current = [], []
        for cycle, beat, last in beats:
            current.append((cycle, beat))
            if last:
                events.append(current)
                current = []
        if current:
            self.fail(f"readout: {len(current)} beats after the last trailer")
        expected = self.expected["events"]
        crossings = {entry["crossing"]: entry for entry in self.expected["crossings"]}

        # An accept that the model may answer with no event is passed over when the event does not match it
        def lost(wanted, only=False):
            kinds = [alternative["kind"] for alternative in wanted["alternatives"]]
            return kinds == ["lost"] if only else "lost" in kinds

        position = passed = 0
        for index, event in enumerate(events):
            reasons = []
            while position < len(expected):
                if lost(expected[position], only=True):
                    position += 1
                    passed += 1
                    continue
                reasons = []
                for alternative in expected[position]["alternatives"]:
                    if alternative["kind"] == "lost":
                        continue
                    reason = self.event_matches(event, expected[position], alternative, crossings)
                    if reason is None:
                        reasons = []
                        break
                    reasons.append(f"{alternative['kind']}: {reason}")
                if not reasons or not lost(expected[position]):
                    break
                position += 1
                passed += 1
            if position >= len(expected):
                self.fail(f"readout: event {index} at cycle {event[0][0]} was not expected")
                break
            if reasons:
                self.fail(f"event {index} (accept at cycle {expected[position]['cycle']}): " + "; ".join(reasons))
            position += 1
        for index in range(position, len(expected)):
            if not expected[index]["optional"] and not lost(expected[index]):
                self.fail(f"event {index} (accept at cycle {expected[index]['cycle']}) never sent")
                break
        self.lost_accepts = passed
        print(f"[compare] readout: {len(events)} events checked against {len(expected)} accepts, "
              f"{passed} accepts taken as answered by no event")

    def event_matches(self, event, expected, alternative, crossings):
        header, trailer = event[0][1], event[-1][1]
        records = [beat for _, beat in event[1:-1]]
        if header >> 60 != 0xE or header & 0xFFF:
            return f"header 0x{header:016x} malformed"
        if trailer >> 62 != 3:
            return f"trailer 0x{trailer:016x} malformed"
        if (header >> 50) & 0x3FF != alternative["cid"]:
            return f"crossing id {(header >> 50) & 0x3FF}, expected {alternative['cid']}"
        if (header >> 12) & 0xFF != expected["number"]:
            return f"event number {(header >> 12) & 0xFF}, expected {expected['number']}"
        if (trailer >> 48) & 0x3FFF != len(records):
            return f"trailer counts {(trailer >> 48) & 0x3FFF}, {len(records)} records sent"
        if trailer & 0xFFFFFFFF != event_crc32([header] + records):
            return f"CRC 0x{trailer & 0xFFFFFFFF:08x}, computed 0x{event_crc32([header] + records):08x}"
        count = (header >> 36) & 0x3FFF
        head_flags = (header >> 20) & FLAG_FIELD
        final = (trailer >> 32) & FLAG_FIELD
        if head_flags & ~final:
            return f"final flags 0x{final:04x} drop header flags 0x{head_flags:04x}"
        if alternative["kind"] != "full":
            if count or records or head_flags != alternative["must"]:
                return f"empty event expected, header 0x{header:016x}"
            if final != alternative["must"]:
                return f"final flags 0x{final:04x}, expected 0x{alternative['must']:04x}"
            return None
        entry = crossings.get(alternative["crossing"])
        if entry is None:
            return "crossing not in the expectation"
        if final & alternative.get("final", 0) != alternative.get("final", 0):
            return f"final flags 0x{final:04x} miss the read upsets' 0x{alternative['final'] & ~final:04x}"
        if entry["wild"]:
            return None
        if head_flags & alternative["must"] != alternative["must"] or head_flags & ~alternative["may"]:
            return f"header flags 0x{head_flags:04x}, expected 0x{alternative['must']:04x} to 0x{alternative['may']:04x}"
        if not len(entry["records"]) <= count <= len(entry["records"]) + len(entry["maybe"]):
            return f"header count {count}, expected {len(entry['records'])} to {len(entry['records']) + len(entry['maybe'])}"
        got = Counter()
        for beat in records:
            if beat & 0xFFC or (not entry["ecc"] and beat & 3):
                return f"record 0x{beat:016x} has stray low bits"
            got[translate_record(beat & ~0xFFF)] += 1
        definite, maybe = Counter(map(tuple, entry["records"])), Counter(map(tuple, entry["maybe"]))
        if definite - got or got - definite - maybe:
            return "records differ from the stored set"
        zone_view = Counter((r[0], r[1], r[2], r[3], r[5]) for r in got.elements())
        seen = self.zone_sets.get(alternative["crossing"])
        if seen is not None and Counter(seen) != zone_view:
            return "records differ from those sent to the zones"
        if len(records) != count and not entry["ecc"]:
            return f"{len(records)} records sent, header counts {count}"
        return None


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare the DUT streams with the Ackee-PDC model")
    parser.add_argument("expected")
    parser.add_argument("streams")
    parser.add_argument("--latency", type=int, help="window W, checks end-marker latency against (W+1)P+64")
    args = parser.parse_args(argv)
    with open(args.expected) as source:
        expected = json.load(source)
    zones, readout = read_streams(args.streams)
    compare = Compare(expected)
    latencies = compare.zones(zones)
    compare.events(readout)
    if latencies:
        ticks = [entry["tick"] for entry in expected["crossings"]]
        period = statistics.median(b - a for a, b in zip(ticks, ticks[1:])) if len(ticks) > 1 else 0
        print(f"[compare] end-marker latency: max {max(latencies)} cycles, mean "
              f"{statistics.mean(latencies):.1f}, period {period}")
        if args.latency is not None and max(latencies) > (args.latency + 1) * period + 64:
            compare.fail(f"end-marker latency {max(latencies)} exceeds {(args.latency + 1) * period + 64}")
    for line in expected["apb"]:
        compare.fail(line)
    if compare.errors:
        print(f"[compare] COMPARE FAILED: {len(compare.errors)} mismatches")
        return 1
    print("[compare] COMPARE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
