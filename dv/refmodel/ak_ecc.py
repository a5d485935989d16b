"""Ackee-PDC reads of upset words, for the ECC counters"""

from ak_front import Cluster
from ak_stim import NEVER, REG_TBL_ADDR, REG_TBL_HI

REG_TBL_RDATA_LO = 0x80C
REG_TBL_RDATA_HI = 0x810
TABLE_SIZES = {0: 2048, 1: 2048, 2: 8192, 3: 8192, 4: 1024}
PAGES = 4096
TICK_DELAY = 16
OPEN = None


class Count:
    """Reads of one upset word, as a low and a high bound, with the reasons the bounds differ."""

    def __init__(self):
        self.low = 0
        self.high = 0
        self.reasons = []

    def sure(self, count=1):
        self.low += count
        self.high += count

    def maybe(self, reason, count=1):
        self.high = NEVER if count is OPEN else self.high + count
        self.reasons.append(reason)


def table_reads(stim):
    """APB table reads that reached a memory, as (cycle, table, index)."""
    releases = sorted(cycle + 1 for cycle, value in stim.resets if value == 1)
    accesses = [(cycle, 0, address, data, slverr) for cycle, address, data, _, slverr in stim.writes]
    accesses += [(cycle, 1, address, data, slverr) for cycle, address, data, slverr in stim.reads]
    accesses.sort(key=lambda entry: (entry[0], entry[1]))
    reads = []
    table_address = 0
    position = 0
    for cycle, is_read, address, data, slverr in accesses:
        while position < len(releases) and releases[position] <= cycle:
            table_address = 0
            position += 1
        if slverr:
            continue
        table, index = table_address >> 28, table_address & 0xFFFFFF
        if not is_read and address == REG_TBL_ADDR:
            table_address = data
        elif not is_read and address == REG_TBL_HI or is_read and address == REG_TBL_RDATA_HI:
            table_address = (table_address & ~0xFFFFFF) | ((index + 1) & 0xFFFFFF)
        elif is_read and address == REG_TBL_RDATA_LO and index < TABLE_SIZES.get(table, 0):
            reads.append((cycle, table, index))
    return reads


def apb_reads(reads, tables, memory, index, first, last):
    """APB reads of one word of a memory between two cycles."""
    count = 0
    for cycle, table, read_index in reads:
        if not first <= cycle < last or read_index != index:
            continue
        if memory == "desc" and table == 4 or memory == "mask" and table == 2:
            count += 1
        elif memory in ("xlt0", "xlt1") and table in (0, 1):
            active = tables.active_copy(cycle)
            copy = active if table == 1 else 1 - active
            count += int(copy == int(memory[-1]))
    return count


def predict(model):
    """Low and high bounds of ECC_CORRECTED and ECC_UNCORRECTABLE from the upsets of the log.

    Every read of an upset word counts once, until a write replaces the word. The reads follow the rules of
    the interface reference: the zone walk and every event of a crossing read each of its records once, a
    pop reads word 0 of a page, the trigger unit, a late flag and APB read a descriptor, the expiry engine
    reads it at its pass and marks it expired with a second, modifying read,
    every lookup reads a translator entry, and a pixel item reads its mask word unless it reuses the read of its
    link's previous pixel item on that word with no mask write between them.
    The zone walk is taken as done by the end-marker bound of the reference, which holds while every zone
    output is ready.
    """
    reads = table_reads(model.stim)
    end = model.timeline.end
    totals = {1: Count(), 2: Count()}
    notes = []
    model.quarantine = Quarantine()
    model.ecc_reads = []
    for cycle, memory, index, flips, data in model.stim.upsets:
        bits = bin(flips).count("1")
        count = Count()
        if bits > 1 and memory in ("store", "desc") and (bits > 2 or model.tables.scrubbed(cycle, end)):
            model.quarantine.open(f"upset of {bits} bits in {memory} word {index} is not predicted")
        if bits > 2:
            count.maybe(f"{bits} flipped bits", OPEN)
        elif model.tables.scrubbed(cycle, end):
            count.maybe("the scrubber runs after the upset", OPEN)
        elif memory == "store":
            store_reads(model, cycle, index, data, bits, count)
        elif memory == "desc":
            desc_reads(model, reads, cycle, index, bits, count)
            if bits == 2:
                desc_quarantine(model, reads, cycle, index)
        elif memory in ("xlt0", "xlt1"):
            xlt_reads(model, reads, cycle, memory, index, count)
        elif memory == "mask":
            mask_reads(model, reads, cycle, index, count)
        else:
            count.maybe(f"memory {memory} is not predicted", OPEN)
        total = totals[1 if bits == 1 else 2]
        total.low += count.low
        total.high = min(NEVER, total.high + count.high)
        text = f"{count.low}" if count.low == count.high else \
            f"{count.low} to {'any' if count.high >= NEVER else count.high} ({'; '.join(count.reasons)})"
        notes.append(f"upset of {bits} bits in {memory} word {index} at cycle {cycle}: read {text} times")
        model.ecc_reads.append({"cycle": cycle, "memory": memory, "index": index, "bits": bits,
                                "reads": [count.low, min(count.high, NEVER)]})
    return totals[1], totals[2], notes


class Quarantine:
    """Chains that upsets take out of the free lists.

    A chain quarantined with a correctable descriptor counts its pages in RETIRED, and the chain of an
    uncorrectable descriptor stays in use without a count. A walk that reads an uncorrectable record stops at
    an uncorrectable link, but the reference does not say which record of a page gives a walk its link, so
    whether such a chain is quarantined is left to the cut walk seen on the readout.
    """

    def __init__(self):
        self.retired = Count()
        self.held = Count()
        self.raised = Count()
        self.chains = []

    def chain(self, counter, crossing, reason, sure, kind):
        pages = (len(crossing.records) + 3) // 4
        pages_hi = (len(crossing.records) + len(crossing.maybe) + 3) // 4
        self.chains.append({"crossing": crossing.absolute, "cid": crossing.cn % 1024, "kind": kind,
                            "pages": [pages, pages_hi], "sure": sure and pages == pages_hi})
        if sure and kind == "descriptor":
            counter.sure(pages)
            self.raised.sure()
        else:
            counter.maybe(reason, pages)
            self.raised.maybe(reason)
        if pages_hi > pages:
            counter.maybe(f"crossing {crossing.absolute} may hold {pages_hi - pages} more pages", pages_hi - pages)

    def open(self, reason):
        self.retired.maybe(reason, OPEN)
        self.held.maybe(reason, OPEN)
        self.raised.maybe(reason)
        self.chains.append({"kind": "open", "reason": reason, "sure": False})

    def text(self, counter):
        high = "any" if counter.high >= NEVER else counter.high
        return f"{counter.low}" if counter.low == counter.high else f"{counter.low} to {high}"


def owner_of_record(model, cycle, data):
    fields = ((data >> 12) & 0x7FFF, (data >> 27) & 0x7FFF, (data >> 42) & 1, (data >> 43) & 0xF,
              (data >> 47) & 0xFFFF, (data >> 63) & 1)
    return [crossing for crossing in model.crossings.values()
            if crossing.tick <= cycle and any(tuple(record[:6]) == fields
                                              for record in crossing.records + crossing.maybe)]


def walk_done(model, crossing):
    """Cycle by which the zone reader has read every record of a crossing."""
    window = model.config["window"].at(crossing.tick)
    latest = model.timeline.tick.get(crossing.absolute + window + 1)
    return NEVER if latest is None else latest + 64


def event_windows(model, absolute):
    """Accept cycle, latest trailer and whether the event surely reads the crossing, per event naming it."""
    windows = []
    for accept, event in zip(model.accepts, model.events):
        kinds = [(alternative["kind"], alternative.get("crossing")) for alternative in event["alternatives"]]
        if ("full", absolute) not in kinds:
            continue
        departure = accept.get("departure", (NEVER, NEVER))[1]
        windows.append((accept["cycle"], departure, all(kind == ("full", absolute) for kind in kinds)))
    return windows


def expiry_tick(model, crossing):
    latency = model.config["latency"].at(crossing.tick)
    era = model.timeline.era_of.get(crossing.absolute)
    if model.timeline.era_of.get(crossing.absolute + latency + 1) is not era:
        return NEVER
    return model.timeline.tick.get(crossing.absolute + latency + 1) or NEVER


def store_reads(model, cycle, index, data, bits, count):
    owners = owner_of_record(model, cycle, data)
    if len(owners) != 1:
        count.maybe(f"the word matches {len(owners)} stored crossings", OPEN)
        if bits == 2:
            model.quarantine.open(f"store word {index} matches {len(owners)} stored crossings")
        return
    crossing = owners[0]
    if crossing.wild and crossing.double_upset != cycle:
        count.maybe("the crossing's contents are not predicted", OPEN)
        if bits == 2:
            model.quarantine.open(f"the contents of crossing {crossing.absolute} are not predicted")
        return

    # Zone walk. A walk that meets a double upset ends at the word, so it still reads it once.
    read = False
    if cycle < crossing.lo:
        count.sure()
        read = True
    elif cycle < walk_done(model, crossing):
        count.maybe("the zone walk may follow the upset")

    # Events, each reading every record of the crossing once, up to the word when it cuts the walk
    for accepted, departure, sure in event_windows(model, crossing.absolute):
        if departure <= cycle:
            continue
        if accepted > cycle and sure:
            count.sure()
            read = True
        else:
            count.maybe(f"event of the accept at cycle {accepted} may read the word before the upset")

    # A reader that found an uncorrectable link has the chain quarantined, so no pop reads the page
    quarantine = model.quarantine
    if bits == 2 and read:
        quarantine.chain(quarantine.retired, crossing, f"the walk of crossing {crossing.absolute} may follow the "
                         f"link of store word {index}", True, "walk")
        return
    if bits == 2 and count.high > count.low:
        quarantine.chain(quarantine.retired, crossing, f"a walk of crossing {crossing.absolute} may read the "
                         "uncorrectable word", False, "walk")

    # A pop reads word 0 of a page once its chain is back in a free list and reaches the list head. The
    # splice puts the chain behind every free page of its list, and the lists take pops in turn.
    if index % 4 == 0:
        freed = expiry_tick(model, crossing)
        if freed < model.timeline.end:
            taken = sum(1 for other in model.crossings.values() for stored in other.stored if stored[0] > freed)
            ahead = (PAGES - model.counters.get("store_peak_hi", PAGES)) // 4 - 8
            if taken >= ahead:
                count.maybe(f"{taken} records stored after the free may pop the page")
                if bits == 2:
                    quarantine.retired.maybe("a pop may retire the rest of a free list", OPEN)
                    quarantine.raised.maybe("a pop may retire the rest of a free list")


def desc_reads(model, reads, cycle, index, bits, count):
    owners = [crossing for crossing in model.crossings.values()
              if crossing.cn % 1024 == index and crossing.tick <= cycle]
    if not owners:
        count.maybe("no crossing owns the entry", OPEN)
        return
    crossing = max(owners, key=lambda entry: entry.absolute)
    if cycle < crossing.hi:
        count.maybe("the close may write the entry after the upset", OPEN)
        return
    expiry = expiry_tick(model, crossing)
    reuse = model.timeline.tick.get(crossing.absolute + 1024, NEVER)
    upset_until = min(reuse, model.timeline.end)

    # Reads in time order: accepts, late flags and the expiry mark. A single upset is written back
    # corrected by the first read that modifies the entry.
    accesses = []
    for accepted, departure, sure in event_windows(model, crossing.absolute):
        if departure <= cycle:
            continue
        if not sure or accepted <= cycle or departure >= expiry:
            accesses.append((accepted, "open", f"accept at cycle {accepted}"))
        else:
            accesses.append((accepted, "read", None))
    for late in crossing.late:
        if late < 0 or late + model.options.slack > cycle and late <= cycle:
            accesses.append((abs(late), "open", f"late hit at cycle {abs(late)}"))
        elif late > cycle:
            accesses.append((late, "modify", None))
    # The expiry engine reads the entry at its pass, and a crossing with records, or one whose descriptor
    # cannot tell, then gets its expiry mark, a read that modifies
    if cycle < expiry:
        mark = "modify" if crossing.records or bits == 2 else "open" if crossing.maybe else None
        if expiry + TICK_DELAY + model.options.slack <= model.timeline.end:
            accesses.append((expiry, "read", None))
        elif expiry < model.timeline.end:
            accesses.append((expiry, "open", "the expiry pass may fall after the end of the run"))
            mark = "open" if mark else None
        if mark:
            accesses.append((expiry + 1, mark, "the expiry mark is not predicted" if mark == "open" else None))
    for when, table, read_index in reads:
        if table == 4 and read_index == index and cycle < when < upset_until:
            accesses.append((when, "read", None))

    # Whether an accept that is not live reads the entry is left open by the reference
    for accept, event in zip(model.accepts, model.events):
        named = any(alternative.get("crossing") == crossing.absolute for alternative in event["alternatives"])
        if accept["cid"] == index and not named and cycle < accept["cycle"] < upset_until:
            accesses.append((accept["cycle"], "open", f"accept at cycle {accept['cycle']} that is not live"))
    accesses.sort(key=lambda entry: entry[0])
    for when, kind, reason in accesses:
        if when >= upset_until:
            break
        if kind == "open":
            count.maybe(reason)
            continue
        count.sure()
        if kind == "modify" and bits == 1:
            break
        if kind == "modify" and bits == 2 and any(later[0] > when for later in accesses):
            count.maybe("reads after an uncorrectable modify are not predicted", OPEN)
            break
    if reuse < model.timeline.end:
        count.maybe("the entry is written again by a later crossing", OPEN)


def desc_quarantine(model, reads, cycle, index):
    """Chain of an uncorrectable descriptor, quarantined by the expiry engine without a count in RETIRED.

    The engine cannot tell from such a word whether the crossing stored records, so the quarantine is raised
    for a crossing without records too, and holds no page then.
    """
    quarantine = model.quarantine
    owners = [crossing for crossing in model.crossings.values()
              if crossing.cn % 1024 == index and crossing.tick <= cycle]
    if not owners:
        quarantine.open(f"no crossing owns descriptor entry {index}")
        return
    crossing = max(owners, key=lambda entry: entry.absolute)
    expiry = expiry_tick(model, crossing)
    reuse = model.timeline.tick.get(crossing.absolute + 1024, NEVER)
    if cycle < crossing.hi or reuse < expiry:
        quarantine.chain(quarantine.held, crossing, f"the upset of entry {index} may be overwritten first", False,
                         "descriptor")
    elif expiry + TICK_DELAY + model.options.slack <= model.timeline.end:
        quarantine.chain(quarantine.held, crossing, None, True, "descriptor")
    elif expiry < model.timeline.end:
        quarantine.chain(quarantine.held, crossing, f"crossing {crossing.absolute} may expire after the run", False,
                         "descriptor")


def rewrites(table_history, cycle):
    """Cycles after the upset at which APB wrote the word."""
    return [] if table_history is None else [when for when in table_history.cycles if when > cycle]


def xlt_reads(model, reads, cycle, memory, index, count):
    copy = int(memory[-1])
    written = rewrites(model.tables.xlt[copy].get(index), cycle)
    until = min(written + [model.timeline.end])
    slack = model.options.slack
    for item in model.items:
        if not isinstance(item, Cluster) or (item.device << 5 | item.column) != index:
            continue
        lookup_copy = 0
        for _, first, new_copy in model.tables._since_release(item.cycle):
            lookup_copy = new_copy if item.crossing >= first else 1 - new_copy
        swaps = [when for when, _, _ in model.tables.swaps if abs(when - item.cycle) <= slack]
        if lookup_copy != copy and not swaps:
            continue
        if item.crossing in model.wild or swaps:
            count.maybe(f"lookup of the cluster committed at cycle {item.cycle} is not predicted")
        elif cycle <= item.cycle and item.cycle + slack < until:
            count.sure()
        elif item.cycle + slack < cycle or item.cycle >= until:
            continue
        else:
            count.maybe(f"lookup of the cluster committed at cycle {item.cycle} may meet the upset or a write")
    count.sure(apb_reads(reads, model.tables, memory, index, cycle, until))


def mask_reads(model, reads, cycle, index, count):
    written = rewrites(model.tables.mask.get(index), cycle)
    until = min(written + [model.timeline.end])
    slack = model.options.slack
    for link, frames in model.mask_words.items():
        for committed, words, sure in frames:
            for word, read in words:
                if word != index or committed + slack < cycle or committed >= until:
                    continue
                if not sure or not read or committed < cycle or committed + slack >= until:
                    count.maybe(f"link {link} {'read' if read else 'possible read'} of the word in the frame "
                                f"committed at cycle {committed}")
                else:
                    count.sure()
    count.sure(apb_reads(reads, model.tables, "mask", index, cycle, until))
