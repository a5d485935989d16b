#!/usr/bin/env python3
"""Ackee-PDC model run on a link self-test log, checked against the link models' intent"""

import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))

from ak_model import Options, predict   # noqa: E402
from ak_stim import read_log             # noqa: E402


def pixels(records):
    return sum(1 for record in records for slot in range(4) if (record[4] >> (4 * slot)) & 0xF)


def main(folder):
    stim = read_log(os.path.join(folder, "stim.log"))
    result = predict(stim, Options())
    on_time, late = defaultdict(int), defaultdict(int)
    faults = []
    with open(os.path.join(folder, "intent.log")) as intent:
        for line in intent:
            fields = line.split()
            if fields[0] == "H":
                _, _, at, sent_in, count = fields
                (on_time if at == sent_in else late)[int(at)] += int(count)
            elif fields[0] == "X":
                faults.append((int(fields[1]), int(fields[2]), fields[3]))
    affected = set()
    for _, crossing, _ in faults:
        affected.update(range(crossing - 1, crossing + 3))

    errors = []
    crossings = {entry["crossing"]: entry for entry in result["crossings"]}
    last = max(crossings)
    checked = 0
    for number in range(5, last - 20):
        entry = crossings.get(number)
        if entry is None or entry["optional"] or entry["wild"]:
            continue
        checked += 1
        if number in affected:
            continue
        if entry["must"]:
            errors.append(f"crossing {number}: flags 0x{entry['must']:04x} on an unaffected crossing")
        got, maybe = pixels(entry["records"]), pixels(entry["maybe"])
        if not got <= on_time[number] + late[number] or got + maybe < on_time[number]:
            errors.append(f"crossing {number}: model stores {got} to {got + maybe} pixel hits, "
                          f"links sent {on_time[number]} on time and {late[number]} late")
    for link, crossing, kind in faults:
        if not 5 <= crossing < last - 20:
            continue
        window = [crossings.get(number) for number in range(crossing - 1, crossing + 3)]
        if not any(entry and entry["must"] for entry in window):
            errors.append(f"link {link} {kind} at crossing {crossing}: no crossing flagged")
    print(f"[check] {checked} crossings checked, {len(faults)} faults injected, {len(affected)} crossings near them")
    for error in errors[:20]:
        print(f"[check] {error}")
    if errors:
        print(f"TEST FAILED: {len(errors)} mismatches between the model and the link intent")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
