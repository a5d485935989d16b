#!/usr/bin/env python3
"""Ackee-PDC scrubber and free-list upset checks"""

import argparse
import json
import os
import sys
from collections import Counter, defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "refmodel"))

from ak_e2e_verdict import Checks, verdict   # noqa: E402
from ak_model import translate_record   # noqa: E402

CAUSE_CORRECTED, CAUSE_UNCORRECTABLE, CAUSE_RETIRED = 8, 9, 16
SCRUB_INTERVAL = 8
F_FULL = 1 << 7
NEVER = 1 << 60

# Error-log source and words per memory (scrubber pass length)
SOURCES = {"store": 19, "desc": 18, "xlt0": 17, "xlt1": 17, "mask": 22}
WORDS = {"store": 4096, "desc": 1024, "xlt0": 2048, "xlt1": 2048, "mask": 2048}

# A pop reads the store for the writer, so either unit may log it
POP_SOURCES = (18, 19)

# Pages a list head can run ahead of another while pops take the lists in turn, with eight pages in the buffer
TURN_SPREAD = 10


def detail_of(memory, index):
    """Address an entry names: {bank, word} for the store, {copy, entry} for the translator."""
    if memory in ("xlt0", "xlt1"):
        return int(memory[-1]) * 2048 + index
    return index


def report(text):
    print(f"[ecc] {text}", flush=True)


class Run(Checks):
    def __init__(self, folder):
        self.upsets, self.entries, self.words, self.drops, self.tails = [], [], defaultdict(list), [], {}
        self.chains = []
        self.plants, self.late_drops, self.late_words = defaultdict(list), [], []
        self.values, self.phases, self.heads = {}, {}, defaultdict(dict)
        self.retire_expected = None
        super().__init__(report)
        path = os.path.join(folder, "ecc.log")
        if not os.path.exists(path):
            self.fail(f"{path} missing")
            return
        with open(path) as log:
            for line in log:
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "U":
                    self.upsets.append({"cycle": int(fields[1]), "memory": fields[2], "index": int(fields[3]),
                                        "flips": int(fields[4]), "tag": fields[5], "original": int(fields[6], 16),
                                        "flipped": int(fields[7], 16)})
                elif kind == "E":
                    self.entries.append(tuple(int(f) for f in fields[1:6]))
                elif kind == "M":
                    self.words[(fields[2], int(fields[3]), fields[4])].append((int(fields[1]), int(fields[5], 16)))
                elif kind == "D":
                    self.drops.append({"attempt": int(fields[1]), "offset": int(fields[2]), "index": int(fields[3]),
                                       "leader": int(fields[4]), "started": int(fields[5]),
                                       "written": int(fields[6], 16), "read": int(fields[7], 16),
                                       "status": int(fields[8]), "history": [int(f, 16) for f in fields[9:]]})
                elif kind == "T":
                    self.tails.setdefault(int(fields[1]), []).append(int(fields[3], 16))
                elif kind == "V":
                    self.values[fields[1]] = int(fields[2])
                elif kind == "P":
                    self.phases[fields[2]] = int(fields[1])
                elif kind == "H":
                    self.heads[fields[1]][int(fields[2])] = int(fields[3])
                elif kind == "C":
                    self.chains.append({"crossing": int(fields[1]), "head": int(fields[2]), "tail": int(fields[3]),
                                        "count": int(fields[4]), "before": int(fields[5], 16),
                                        "after": int(fields[6], 16)})
                elif kind == "R":
                    self.retire_expected = int(fields[1])
                elif kind == "L" and fields[2] == "plant":
                    self.plants[(int(fields[3]), int(fields[4]))].append((int(fields[1]), int(fields[5])))
                elif kind == "L" and fields[2] == "drop":
                    self.late_drops.append({"cycle": int(fields[1]), "bank": int(fields[3]),
                                            "address": int(fields[4]), "state": int(fields[5])})
                elif kind == "W":
                    self.late_words.append({"cycle": int(fields[1]), "bank": int(fields[2]),
                                            "address": int(fields[3]), "written": int(fields[4]),
                                            "original": int(fields[5], 16), "word": int(fields[6], 16)})
                else:
                    self.fail(f"unknown line in ecc.log: {line.strip()}")

    def value(self, name):
        if name not in self.values:
            self.fail(f"value {name} missing from ecc.log")
            return -1
        return self.values[name]

    def ecc_entries(self, memory, index, cause, sources=None):
        sources = sources or (SOURCES[memory],)
        return [e for e in self.entries
                if e[1] == cause and e[2] in sources and e[4] == detail_of(memory, index) & 0xFFFF]


def check_log_sources(run, sources=None):
    """Every ECC entry belongs to an upset of a memory whose source and address it names."""
    known = {(source, detail_of(u["memory"], u["index"]))
             for u in run.upsets for source in (sources or (SOURCES[u["memory"]],))}
    for cycle, cause, source, crossing, detail in run.entries:
        if cause in (CAUSE_CORRECTED, CAUSE_UNCORRECTABLE) and (source, detail) not in known:
            run.fail(f"error-log entry at cycle {cycle}: cause {cause}, source {source}, detail 0x{detail:04x} "
                     "matches no upset")
    others = defaultdict(int)
    for entry in run.entries:
        if entry[1] not in (CAUSE_CORRECTED, CAUSE_UNCORRECTABLE):
            others[(entry[1], entry[2])] += 1
    for (cause, source), count in sorted(others.items()):
        report(f"other error-log entries: {count} of cause {cause} from source {source}")
    return others


def check_scrub(run, args):
    check_log_sources(run)
    for tag in ("before_corrected", "before_uncorrectable"):
        if run.value(tag) != 0:
            run.fail(f"{tag.replace('_', ' ')} is {run.value(tag)} before the first upset")
    end = run.phases.get("end")
    if end is None:
        run.fail("the case did not reach its end")
        return

    drops = {d["index"]: d for d in run.drops}
    corrected = 0
    for upset in run.upsets:
        memory, index, tag = upset["memory"], upset["index"], upset["tag"]
        name = f"{upset['flips']}-bit upset in {memory} word {index} ({tag}) at cycle {upset['cycle']}"
        words = run.words.get((memory, index, tag), [])
        if not words:
            run.fail(f"{name}: word not read back through the backdoor")
            continue
        after = words[-1][1]
        if upset["flips"] == 1:
            found = run.ecc_entries(memory, index, CAUSE_CORRECTED)
            stray = run.ecc_entries(memory, index, CAUSE_UNCORRECTABLE)
            if stray:
                run.fail(f"{name}: logged uncorrectable {len(stray)} times")
            if tag == "drop":
                drop = drops.get(index)
                if drop is None:
                    run.fail(f"{name}: no record of its table write")
                    continue
                if len(found) > 1:
                    run.fail(f"{name}: logged corrected {len(found)} times")
                corrected += len(found)
                if after & ((1 << 64) - 1) != drop["written"]:
                    run.fail(f"{name}: reads 0x{after:018x} after the scrub pass, the table wrote "
                             f"0x{drop['written']:016x}")
                continue
            corrected += 1
            if len(found) != 1:
                run.fail(f"{name}: logged corrected {len(found)} times, expected once")
            if after != upset["original"]:
                run.fail(f"{name}: reads 0x{after:018x} after the scrub pass, expected the corrected word "
                         f"0x{upset['original']:018x}")
        else:
            found = run.ecc_entries(memory, index, CAUSE_UNCORRECTABLE)
            stray = run.ecc_entries(memory, index, CAUSE_CORRECTED)
            passes = (end - upset["cycle"]) // (WORDS[memory] * SCRUB_INTERVAL) + 1
            if stray:
                run.fail(f"{name}: logged corrected {len(stray)} times")
            if not 1 <= len(found) <= passes:
                run.fail(f"{name}: logged uncorrectable {len(found)} times, expected 1 to {passes} (one per pass)")
            if after != upset["flipped"]:
                run.fail(f"{name}: reads 0x{after:018x} after the scrub pass, expected it left as upset "
                         f"0x{upset['flipped']:018x}")
        report(f"{name}: logged {len(found)} times, word after the pass "
               f"{'corrected' if after == upset['original'] else 'as upset' if after == upset['flipped'] else 'changed'}")

    # Counters against the log
    uncorrectable = sum(1 for e in run.entries if e[1] == CAUSE_UNCORRECTABLE)
    logged_corrected = sum(1 for e in run.entries if e[1] == CAUSE_CORRECTED)
    report(f"ECC_CORRECTED {run.value('after_corrected')} (expected {corrected}, logged {logged_corrected}), "
           f"ECC_UNCORRECTABLE {run.value('after_uncorrectable')} (logged {uncorrectable}), "
           f"ERRLOG_STATUS.LOST {run.value('after_lost')}")
    if run.value("after_corrected") != corrected:
        run.fail(f"ECC_CORRECTED {run.value('after_corrected')}, expected one per single upset read, {corrected}")
    if run.value("after_uncorrectable") != uncorrectable:
        run.fail(f"ECC_UNCORRECTABLE {run.value('after_uncorrectable')}, the log holds {uncorrectable} "
                 "uncorrectable entries")
    if run.value("after_lost") != 0:
        run.fail(f"ERRLOG_STATUS.LOST {run.value('after_lost')}, the log was drained often enough to lose nothing")

    # Table writes between a scrub read and its write-back
    upsets = {(u["memory"], u["index"], u["tag"]): u for u in run.upsets}
    kinds = defaultdict(list)
    for drop in run.drops:
        upset = upsets.get(("mask", drop["index"], "drop"))
        if upset is None:
            run.fail(f"table write {drop['attempt']}: no upset recorded on mask word {drop['index']}")
            continue
        logged = len(run.ecc_entries("mask", drop["index"], CAUSE_CORRECTED))
        history = drop["history"]
        if drop["read"] != drop["written"] or drop["status"] != 0:
            run.fail(f"table write {drop['attempt']} to mask word {drop['index']}: table 2 reads "
                     f"0x{drop['read']:016x} with TBL_STATUS {drop['status']}, written 0x{drop['written']:016x}")
        if not history or history[-1] & ((1 << 64) - 1) != drop["written"]:
            run.fail(f"table write {drop['attempt']} to mask word {drop['index']}: the RAM ends at "
                     f"0x{history[-1] if history else 0:018x}, not the written word")
        if logged == 0:
            kind = "before the scrub read"
        elif upset["original"] in history:
            kind = "after the write-back"
        else:
            kind = "between the scrub read and the write-back"
        kinds[kind].append(drop["offset"])
    for kind, offsets in kinds.items():
        report(f"table writes {kind}: {len(offsets)}, at offsets {offsets}")
    if run.drops and not kinds["between the scrub read and the write-back"]:
        report("no table write landed between a scrub read and its write-back, so the dropped write-back "
               "was not reached")


def free_start(args):
    """Tick of crossing L + 1 after the last release edge, the first at which expiry can free a chain."""
    release, strobes = None, []
    with open(os.path.join(args.folder, "stim.log")) as log:
        for line in log:
            fields = line.split()
            if fields[:1] == ["RST"] and fields[2] == "1":
                release, strobes = int(fields[1]), []
            elif fields[:1] == ["S"] and release is not None:
                strobes.append(int(fields[1]))
    return strobes[args.latency + 1] if len(strobes) > args.latency + 1 else NEVER


def follow_splices(run):
    """Chains spliced onto each list, in splice order, or None when the chains were not noted.

    A head page whose first word changed after the snapshot was a list tail that took a splice, and its link
    names the next chain. The first splice onto a list writes its original tail page, whose sweep link to the
    list's first page can equal the chain's tail. An unchanged tail page therefore counts as spliced only if no
    rewritten head and no rewritten tail page of another list names the same chain.
    """
    if not run.chains:
        run.fail("no chain noted before the first free")
        return None
    by_tail = {}
    for chain in run.chains:
        if chain["tail"] in by_tail:
            run.fail(f"page {chain['tail']} is the tail of crossings {by_tail[chain['tail']]['crossing']} and "
                     f"{chain['crossing']} before the first free")
        by_tail[chain["tail"]] = chain

    # Splices onto chain heads
    following = {}
    for chain in run.chains:
        if chain["after"] == chain["before"]:
            continue
        link = chain["after"] & 0xFFF
        if link not in by_tail:
            run.fail(f"head page {chain['head']} of crossing {chain['crossing']} rewritten with link {link}, "
                     "the tail of no chain")
            continue
        following[chain["crossing"]] = by_tail[link]
    named = Counter(chain["crossing"] for chain in following.values())
    for crossing, times in sorted(named.items()):
        if times > 1:
            run.fail(f"chain of crossing {crossing} named by {times} rewritten head pages")

    # Chains named by rewritten tail pages
    tails = {}
    for lst in range(4):
        words = run.tails.get(lst, [])
        if len(words) != 2:
            run.fail(f"tail page of list {lst} not read at the start and the end")
            continue
        tails[lst] = words
    claimed = set(named)
    for words in tails.values():
        if words[0] != words[1] and (words[1] & 0xFFF) in by_tail:
            claimed.add(by_tail[words[1] & 0xFFF]["crossing"])

    # Each list from its original tail page, rewritten ones first
    spliced = {lst: [] for lst in range(4)}
    seen = set()
    for lst in sorted(tails, key=lambda lst: (tails[lst][0] == tails[lst][1], lst)):
        words = tails[lst]
        chain = by_tail.get(words[1] & 0xFFF)
        if words[0] == words[1]:
            if chain is None or chain["crossing"] in claimed:
                continue
        elif chain is None or chain["crossing"] in named:
            run.fail(f"tail page of list {lst} rewritten with link {words[1] & 0xFFF}, which names no chain "
                     "that another splice did not take")
            continue
        while chain is not None:
            if chain["crossing"] in seen:
                run.fail(f"chain of crossing {chain['crossing']} reached twice, the second time from list {lst}")
                break
            seen.add(chain["crossing"])
            spliced[lst].append(chain)
            chain = following.get(chain["crossing"])
    stranded = sorted(chain["crossing"] for chain in following.values() if chain["crossing"] not in seen)
    if stranded:
        run.fail(f"{len(stranded)} chains spliced onto head pages that no list reaches, crossings {stranded[:8]}")
    return spliced


def check_free(run, args):
    check_log_sources(run, POP_SOURCES)
    first, second = run.phases.get("first"), run.phases.get("second")
    if first is None or second is None or "end" not in run.phases:
        run.fail("the case did not reach every phase")
        return

    # Pops read every link once, with the scrubber off
    for upset in run.upsets:
        name = f"{upset['flips']}-bit upset in the link of page {upset['index'] // 4} ({upset['tag']})"
        cause = CAUSE_CORRECTED if upset["flips"] == 1 else CAUSE_UNCORRECTABLE
        other = CAUSE_UNCORRECTABLE if upset["flips"] == 1 else CAUSE_CORRECTED
        found = run.ecc_entries("store", upset["index"], cause, POP_SOURCES)
        report(f"{name} at cycle {upset['cycle']}: logged {len(found)} times, at cycles {[e[0] for e in found]}")
        if len(found) != 1:
            run.fail(f"{name}: logged {len(found)} times with cause {cause}, the pop reads it once")
        bankless = [e for e in run.entries if e[1] == cause and e[2] in POP_SOURCES
                    and e[4] == upset["index"] % 4096 and upset["index"] >= 4096]
        if bankless:
            run.fail(f"{name}: logged with detail 0x{bankless[0][4]:04x}, the address in its bank without the bank")
        if run.ecc_entries("store", upset["index"], other, POP_SOURCES):
            run.fail(f"{name}: logged with cause {other}")
    singles = sum(1 for u in run.upsets if u["flips"] == 1)
    doubles = len(run.upsets) - singles
    if singles != 4 or doubles != 4:
        run.fail(f"{singles} single and {doubles} double upsets placed, 4 and 4 intended")
    for tag, expected in (("end_corrected", singles), ("end_uncorrectable", doubles), ("end_lost", 0),
                          ("first_lost", 0)):
        if run.value(tag) != expected:
            run.fail(f"{tag.replace('_', ' ')} is {run.value(tag)}, expected {expected}")

    # Pops take the lists in turn
    for phase, heads in sorted(run.heads.items()):
        report(f"list heads after the last written page, {phase} upsets: "
               + ", ".join(f"list {lst} at {position}" for lst, position in sorted(heads.items())))
    heads = run.heads.get("first", {})
    if len(heads) != 4:
        run.fail("list heads not found before the first upsets")
    elif max(heads.values()) - min(heads.values()) > TURN_SPREAD:
        run.fail(f"list heads at positions {[heads[lst] for lst in range(4)]} before the first upsets, more than "
                 f"{TURN_SPREAD} apart, so pops do not take the lists in turn")

    # Two lists retired: the rest of each list after the page whose link was uncorrectable
    expected = run.retire_expected
    report(f"after the first doubles: RETIRED {run.value('first_retired')} (expected {expected}), STORE_USED "
           f"{run.value('first_used')}, STATUS.RETIRED {run.value('first_status_retired')}, IRQ_STATUS.RETIRED "
           f"{run.value('first_irq_retired')}")
    if run.value("first_retired") != expected:
        run.fail(f"RETIRED {run.value('first_retired')} after two lists retired, expected {expected}")
    if run.value("first_status_retired") != 1 or run.value("first_irq_retired") != 1:
        run.fail("STATUS.RETIRED or IRQ_STATUS.RETIRED clear after a list retired")
    retired_logged = [e for e in run.entries if e[1] == CAUSE_RETIRED and first <= e[0] < second]
    if not retired_logged:
        run.fail("no retired-pages entry in the error log after a list retired")
    if run.value("second_before_retired") != expected:
        run.fail(f"RETIRED {run.value('second_before_retired')} once frees had started, expected {expected}: "
                 "frees onto the lists left are spliced, not quarantined")
    if run.value("second_before_full_drops") != 0:
        run.fail(f"FULL_DROPS {run.value('second_before_full_drops')} with two lists left")

    # Splices only onto lists not retired, followed from each original tail page
    first_free = free_start(args)
    retired_at = {}
    for upset in run.upsets:
        found = run.ecc_entries("store", upset["index"], CAUSE_UNCORRECTABLE, POP_SOURCES)
        if upset["flips"] == 2 and found:
            retired_at[int(upset["tag"][4])] = found[0][0]
    report(f"first free possible at cycle {first_free}, lists retired at cycles {dict(sorted(retired_at.items()))}")
    spliced = follow_splices(run)
    if spliced is not None:
        for lst in range(4):
            chains = spliced[lst]
            retired_early = retired_at.get(lst, NEVER) < first_free
            report(f"list {lst}: {len(chains)} splices"
                   + (f", crossings {chains[0]['crossing']} to {chains[-1]['crossing']}" if chains else "")
                   + f", {'retired before the first free' if retired_early else 'not retired before the first free'}")
            if retired_early and chains:
                run.fail(f"list {lst} took {len(chains)} splices after it was retired, the first the chain of "
                         f"crossing {chains[0]['crossing']}")
            if not retired_early and not chains:
                run.fail(f"list {lst} took no splice, while the lists not retired take splices in turn")

        # Turns: a list takes two splices in a row only once the other lists take no more
        order = sorted((chain["crossing"], lst) for lst in range(4) for chain in spliced[lst])
        last = {lst: spliced[lst][-1]["crossing"] for lst in range(4) if spliced[lst]}
        repeats = [after for before, after in zip(order, order[1:]) if before[1] == after[1]]
        report(f"{len(order)} splices in all, {len(repeats)} onto the same list as the splice before, at "
               f"crossings {[crossing for crossing, _ in repeats][:8]}")
        for crossing, lst in repeats:
            skipped = [other for other in last if other != lst and last[other] > crossing]
            if skipped:
                run.fail(f"chain of crossing {crossing} spliced onto list {lst} twice in a row, while list "
                         f"{skipped[0]} took a later splice")

    # Every list retired: the store fills, frees are quarantined, and every page ends retired
    full_markers = []
    with open(os.path.join(args.folder, "streams.log")) as log:
        for line in log:
            fields = line.split()
            if fields and fields[0] == "Z" and int(fields[4]):
                beat = int(fields[3], 16)
                if (beat >> 22) & F_FULL:
                    full_markers.append(int(fields[1]))
    early = [cycle for cycle in full_markers if cycle < second]
    report(f"end markers with store full: {len(full_markers)}, first at cycle "
           f"{min(full_markers) if full_markers else None}; FULL_DROPS {args.full_drops}, RETIRED {args.retired}, "
           f"STORE_USED {args.store_used}")
    if early:
        run.fail(f"{len(early)} end markers carry store full before the last two lists were retired")
    if not full_markers or args.full_drops <= 0:
        run.fail("no store-full drop once every list was retired")
    for name, value in (("end_retired", run.value("end_retired")), ("end_used", run.value("end_used")),
                        ("RETIRED", args.retired), ("STORE_USED", args.store_used)):
        if value != 4096:
            run.fail(f"{name.replace('_', ' ')} {value}, expected 4096: with every list retired the buffer ends "
                     "empty and every freed chain is quarantined")


def check_scrub_drop(run, args):
    """Store write-backs dropped for a later port write: the word holds a record the model expects."""
    with open(os.path.join(args.folder, "expected.json")) as source:
        expected = json.load(source)
    span = (args.window + 3) * args.period
    by_record = defaultdict(list)
    for entry in expected["crossings"]:
        if entry["tick"] is None or entry["optional"] or entry["wild"]:
            continue
        for record in entry["records"] + entry["maybe"]:
            by_record[tuple(record)].append(entry)

    plants = sum(len(times) for times in run.plants.values())
    report(f"store scrub: {plants} upsets placed, {run.value('late_write_backs')} written back, "
           f"{len(run.late_drops)} write-backs dropped ({run.value('late_drops_waiting')} while waiting), "
           f"{len(run.late_words)} words read after a drop")
    if plants != run.value("late_plants") or len(run.late_drops) != run.value("late_drops"):
        run.fail(f"ecc.log lists {plants} upsets and {len(run.late_drops)} drops, the testbench counted "
                 f"{run.value('late_plants')} and {run.value('late_drops')}")
    if not run.late_drops:
        run.fail("no store scrub write-back dropped by a later port write")
    if len(run.late_words) != len(run.late_drops):
        run.fail(f"{len(run.late_drops)} drops and {len(run.late_words)} words read after them")

    changed = 0
    for drop, word in zip(run.late_drops, run.late_words):
        name = f"store bank {drop['bank']} word {drop['address']}, write-back dropped at cycle {drop['cycle']}"
        if (word["bank"], word["address"]) != (drop["bank"], drop["address"]):
            run.fail(f"{name}: read back as bank {word['bank']} word {word['address']}")
            continue
        planted = [cycle for cycle, _ in run.plants.get((drop["bank"], drop["address"]), []) if cycle <= drop["cycle"]]
        if not planted:
            run.fail(f"{name}: no upset placed on the word before the drop")
            continue
        if word["written"] < planted[-1]:
            run.fail(f"{name}: no port write after the upset at cycle {planted[-1]}")
            continue

        # The port's record against the model's records of the crossings open at the write
        record = translate_record(word["word"])
        owners = [e for e in by_record.get(record, []) if e["tick"] <= word["written"] <= e["tick"] + span]
        if not owners:
            run.fail(f"{name}: holds 0x{word['word']:016x} after the port write at cycle {word['written']}, "
                     "which is no record the model expects of a crossing open then")
            continue
        if word["word"] != word["original"]:
            changed += 1
        report(f"{name}: port write at cycle {word['written']}, record of crossing "
               f"{owners[0]['cn']} kept, the write-back would have put back "
               f"0x{word['original']:016x}{'' if word['word'] != word['original'] else ' (the same word)'}")
    report(f"{changed} dropped write-backs would have changed their word")
    if run.late_drops and not changed:
        run.fail("no dropped write-back would have changed its word, so a write-back made anyway goes unseen")

    # Error log: one corrected store entry per scrub read of an upset word, nothing else
    placed = Counter()
    for (bank, address), times in run.plants.items():
        placed[(bank * 4096 + address) & 0xFFFF] += len(times)
    logged = Counter()
    for cycle, cause, source, crossing, detail in run.entries:
        if cause not in (CAUSE_CORRECTED, CAUSE_UNCORRECTABLE):
            continue
        if cause == CAUSE_CORRECTED and source == SOURCES["store"] and detail in placed:
            logged[detail] += 1
            continue
        run.fail(f"error-log entry at cycle {cycle}: cause {cause}, source {source}, crossing {crossing}, "
                 f"detail 0x{detail:04x}, which names no upset placed")
    over = [detail for detail, count in logged.items() if count > placed[detail]]
    if over:
        run.fail(f"{len(over)} store words logged corrected more often than they were upset, first 0x{over[0]:04x}")
    corrected = sum(1 for e in run.entries if e[1] == CAUSE_CORRECTED)
    uncorrectable = sum(1 for e in run.entries if e[1] == CAUSE_UNCORRECTABLE)
    report(f"error log: {corrected} corrected and {uncorrectable} uncorrectable entries, {sum(logged.values())} "
           f"of them on upset store words; ECC_CORRECTED {run.value('after_corrected')}, ECC_UNCORRECTABLE "
           f"{run.value('after_uncorrectable')}, ERRLOG_STATUS.LOST {run.value('after_lost')}")
    if run.value("after_lost") != 0:
        run.fail(f"ERRLOG_STATUS.LOST {run.value('after_lost')}, the log was drained often enough to lose nothing")
    if run.value("after_corrected") != corrected or run.value("after_uncorrectable") != uncorrectable:
        run.fail("ECC counters differ from the error log")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--case", required=True)
    parser.add_argument("--period", type=int, default=12)
    parser.add_argument("--window", type=int, default=8)
    parser.add_argument("--latency", type=int, default=1000)
    parser.add_argument("--full-drops", type=int, default=-1)
    parser.add_argument("--store-used", type=int, default=-1)
    parser.add_argument("--retired", type=int, default=-1)
    args = parser.parse_args()

    run = Run(args.folder)
    report(f"{len(run.upsets)} upsets, {len(run.entries)} error-log entries, {len(run.drops)} timed table writes")
    if args.case == "top_scrub":
        check_scrub(run, args)
    elif args.case == "top_upsets_free":
        check_free(run, args)
    elif args.case == "top_scrub_drop":
        check_scrub_drop(run, args)
    else:
        run.fail(f"unknown case {args.case}")
    if not run.upsets and not run.plants:
        run.fail("no upset placed")
    return verdict(run.errors, report)


if __name__ == "__main__":
    sys.exit(main())
