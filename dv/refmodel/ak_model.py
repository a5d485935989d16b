#!/usr/bin/env python3
"""Ackee-PDC transaction model"""

import argparse
import bisect
import heapq
import json
import sys
from dataclasses import dataclass, field, replace

import ak_ecc
from ak_front import (F_CORR, F_EXPIRED, F_FULL, F_INCOMPLETE, F_LATE, F_RESYNC, F_TRIG_OVERFLOW,
                      F_UNC, Cluster, Token, run_link)
from ak_stim import (CID_MOD, CN_MOD, DEFAULTS, NEVER, REG_CTRL, REG_HIT_MODE, REG_LATENCY,
                     REG_LINK_ENABLE, REG_LINK_FORMAT, REG_SWAP_CN, REG_TBL_ADDR, REG_TBL_HI,
                     REG_TBL_LO, REG_WINDOW, RESYNC_MAX, History, Timeline, read_log)

LINKS = 16
ZONES = 8
PAGES = 4096
FREE_LISTS = 4
QUEUE_DEPTH = 32
TICK_DELAY = 16
OVERFLOW_CID = 0x3FF
LAG_LIMIT = 1984
ANSWERED_MAX = 1023
LAG_BUSY = 992
EXPIRY_PASS_MAX = 72
DESC_FLAGS = 0x3FF
CAUSE_INCOMPLETE = 5
SOURCE_WRITER = 18

# Tokens that the grant slack covers when many links raise them at once. A longer burst drains at one token
# per merger beat, and no token goes in a tick beat.
TOKEN_BURST = 32

# Registers by access type
READ_ONLY = {0x000, 0x004, 0x00C, 0x03C, 0x048, 0x04C, 0x050, 0x054, 0x05C, 0x060, 0x064,
             0x80C, 0x810, 0x814} | set(range(0x100, 0x170, 4)) | set(range(0x200, 0x400, 4))
WRITABLE = {0x008, 0x010, 0x014, 0x018, 0x01C, 0x020, 0x024, 0x028, 0x02C, 0x030, 0x034, 0x038,
            0x040, 0x044, 0x058, 0x800, 0x804, 0x808}


@dataclass
class Options:
    slack: int = 64             # grant delay allowed between commit and the writer
    parse_slack: int = 64       # parser delay allowed after commit
    readout_factor: int = 4     # cycles per event beat allowed for a slow readout
    event_latency: int = 64     # descriptor read and first beat of an event
    zone_slack: int = 256       # time for the zone reader to finish a crossing at the end of the log
    lag_slack: int = 64         # crossings the writer can still close once a zone output stops
    catch_up: int = 16          # cycles per crossing for the writer to catch up after a stall
    drain_close: bool = False   # close crossings of a resync as if it had not come, as in the drain


# Cycles between a logged mask table write and the flush of the clusterizers' words, either way
FLUSH_MARGIN = 2

# Centroid and translation

def centroid(pulses, hitmask):
    weights = list(pulses) if any(pulses) else [hitmask >> slot & 1 for slot in range(4)]
    total = sum(weights)
    moment = weights[1] + 2 * weights[2] + 3 * weights[3]
    return (64 * moment + total) // (2 * total)


def zone_code(entry, row):
    zone = (entry >> 33) & 0x7
    boundary = (entry >> 36) & 0x1FF
    margin = (entry >> 45) & 0xF
    if row < boundary - margin:
        return zone
    if row < boundary + margin:
        return 0x8 | zone
    return (zone + 1) & 0x7


def translate(entry, cluster):
    rowpos = 32 * cluster.row + centroid(cluster.pulses, cluster.hitmask)
    x = entry & 0x7FFF
    y = (entry >> 15) & 0x7FFF
    step = -rowpos if entry >> 32 & 1 else rowpos
    if entry >> 31 & 1:
        y = (y + step) & 0x7FFF
    else:
        x = (x + step) & 0x7FFF
    pulses = sum((cluster.pulses[slot] & 0xF) << (4 * slot) for slot in range(4))
    return (x, y, entry >> 30 & 1, zone_code(entry, cluster.row), pulses, int(cluster.cut))


# Tables

class Tables:
    def __init__(self, options):
        self.options = options
        self.mask = {}
        self.xlt = [{}, {}]
        self.swaps = []             # (cycle, first crossing, new physical copy)
        self.mask_upsets = {}
        self.xlt_upsets = {}
        self.releases = []
        self.scrub = History(1)
        self.mask_writes = []       # cycles of mask table writes
        self.scrub_writes = []      # (first, last) cycles between which the scrubber may write a mask word back

    def scrubbed(self, first, last):
        """True when the scrubber may have run between two cycles."""
        return bool(self.scrub.at(first)) or any(self.scrub.at(when) for when in self.scrub.changes(first, last))

    def _value(self, table, index, cycle):
        history = table.get(index)
        return 0 if history is None else history.at(cycle)

    def write(self, table, index, cycle, value):
        table.setdefault(index, History(0)).set(cycle, value)

    def clear(self, cycle):
        for table in (self.mask, self.xlt[0], self.xlt[1]):
            for history in table.values():
                history.set(cycle, 0)

    def _upset_effect(self, upsets, table, index, cycle):
        must = may = 0
        uncorrectable = False
        for when, flips in upsets.get(index, []):
            history = table.get(index)
            rewritten = history is not None and any(when < change <= cycle for change in history.cycles)
            if cycle < when or rewritten:
                continue
            settled = cycle > when + self.options.parse_slack
            if flips == 1:
                may |= F_CORR
                if settled and not self.scrubbed(when, cycle):
                    must |= F_CORR
            elif settled:
                must |= F_UNC
                uncorrectable = True
            else:
                may |= F_UNC
        return must, may, uncorrectable

    def mask_lookup(self, device, column, row, cycle, reads=None):
        """Masked bit and flags of a hit committed at cycle, whose word was read by an item committed between
        the two cycles of reads (at cycle when not given)."""
        index = (device << 7) | (column << 2) | (row >> 6)
        first, last = reads if reads is not None else (cycle, cycle)
        must, may, uncorrectable = self._upset_effect(self.mask_upsets, self.mask, index, first)
        if last != first:
            last_must, last_may, last_uncorrectable = self._upset_effect(self.mask_upsets, self.mask, index, last)
            must, may, uncorrectable = must & last_must, may | last_may, \
                uncorrectable and last_uncorrectable
        if uncorrectable:
            return False, must, may
        return bool(self._value(self.mask, index, cycle) >> (row & 0x3F) & 1), must, may

    def mask_flush(self, first, last, drops=()):
        """Whether a mask word is surely, maybe or not written between the clusterizer's take of an item committed
        at first and one committed at last. An item is taken within the parser slack after its commit, and a
        table write drops the clusterizers' words within FLUSH_MARGIN cycles of its logged completion."""
        slack, margin = self.options.parse_slack, FLUSH_MARGIN
        low, high = first - margin, last + slack + margin
        writes = self.mask_writes
        position = bisect.bisect_left(writes, low)
        if position == len(writes) or writes[position] > high:
            possible = any(start <= high and low <= end for start, end in self.scrub_writes) \
                or any(low <= when <= high for when in drops)
            return "maybe" if possible else None
        after = bisect.bisect_right(writes, first + slack + margin)
        if after < len(writes) and writes[after] < last - margin:
            return "sure"
        return "maybe"

    def _since_release(self, cycle):
        release = max((when for when in self.releases if when <= cycle), default=-NEVER)
        return [entry for entry in self.swaps if release <= entry[0] <= cycle]

    def active_copy(self, cycle):
        swaps = self._since_release(cycle)
        return swaps[-1][2] if swaps else 0

    def xlt_copy(self, crossing, cycle):
        """Copy that a cluster of an absolute crossing selects when it was committed at cycle."""
        copy = 0
        for _, first, new_copy in self._since_release(cycle):
            copy = new_copy if crossing >= first else 1 - new_copy
        return copy

    def xlt_value(self, copy, device, column, cycle):
        return self._value(self.xlt[copy], (device << 5) | column, cycle)

    def xlt_lookup(self, crossing, device, column, cycle):
        index = (device << 5) | column
        copy = self.xlt_copy(crossing, cycle)
        must, may, uncorrectable = self._upset_effect(self.xlt_upsets.get(copy, {}), self.xlt[copy],
                                                      index, cycle)
        return self._value(self.xlt[copy], index, cycle), must, may, uncorrectable


# Configuration

def disabled(enable, link, start):
    """First cycle after start at which the link's enable bit is clear."""
    for when, value in zip(enable.cycles, enable.values):
        if when > start and not value >> link & 1:
            return when
    return NEVER


def configure(stim, options, notes):
    config = {name: History(DEFAULTS[address]) for name, address in
              (("enable", REG_LINK_ENABLE), ("format", REG_LINK_FORMAT), ("mode", REG_HIT_MODE),
               ("window", REG_WINDOW), ("latency", REG_LATENCY))}
    tables = Tables(options)
    apb = []
    resyncs = []
    swap_requests = []
    registers = dict(DEFAULTS)
    table_address = 0
    write_low = 0
    releases = sorted(cycle + 1 for cycle, value in stim.resets if value == 1)
    tables.releases = releases
    release_index = 0

    for cycle, address, data, strobes, slverr in sorted(stim.writes, key=lambda item: item[0]):
        while release_index < len(releases) and releases[release_index] <= cycle:
            release = releases[release_index]
            registers = dict(DEFAULTS)
            table_address = write_low = 0
            for name, reg in (("enable", REG_LINK_ENABLE), ("format", REG_LINK_FORMAT),
                              ("mode", REG_HIT_MODE), ("window", REG_WINDOW), ("latency", REG_LATENCY)):
                config[name].set(release, DEFAULTS[reg])
            tables.clear(release)
            tables.scrub.set(release, 1)
            release_index += 1
        refused = strobes != 0xF or address not in WRITABLE
        window, latency = registers[REG_WINDOW], registers[REG_LATENCY]
        if not refused and address == REG_WINDOW:
            refused = not 1 <= (data & 0x1F) <= 30 or latency < (data & 0x1F) + 2
        if not refused and address == REG_LATENCY:
            refused = not window + 2 <= (data & 0x3FF) <= 1000
        if not refused and address == 0x02C:
            refused = not 1 <= (data & 0xFF) <= 255
        if not refused and address == 0x034:
            refused = not 8 <= (data >> 16) <= 65535
        if not refused and address == REG_TBL_HI:
            table, index = table_address >> 28, table_address & 0xFFFFFF
            refused = not ((table == 0 and index < 2048) or (table == 2 and index < 8192))
        expected = int(refused)
        if address == REG_CTRL and not refused and data & 2 and swap_requests:
            expected = None

        # A translator write is refused while a swap is pending, which ends with a close that only
        # the writer's timing decides, so follow the logged PSLVERR once a swap has been requested
        if address == REG_TBL_HI and not refused and table_address >> 28 == 0:
            release = max((r for r in releases if r <= cycle), default=-NEVER)
            if any(when >= release for when, _ in swap_requests):
                expected = None
        if expected is not None and expected != slverr:
            apb.append(f"APB write 0x{address:03x} = 0x{data:08x} at cycle {cycle}: "
                       f"PSLVERR {slverr}, expected {expected}")
        if refused or (expected is None and slverr):
            continue

        # Apply the write
        if address == REG_CTRL:
            if data & 1:
                resyncs.append(cycle)
            if data & 2:
                swap_requests.append((cycle, registers[REG_SWAP_CN]))
        elif address == REG_TBL_ADDR:
            table_address = data
        elif address == REG_TBL_LO:
            write_low = data
        elif address == REG_TBL_HI:
            table, index = table_address >> 28, table_address & 0xFFFFFF
            value = (data << 32) | write_low
            if table == 0:
                swaps = sum(1 for when, _ in swap_requests
                            if when >= max((r for r in releases if r <= cycle), default=-NEVER))
                shadow = 1 - swaps % 2
                tables.write(tables.xlt[shadow], index, cycle, value)
            else:
                tables.write(tables.mask, index, cycle, value)
                tables.mask_writes.append(cycle)
            table_address = (table_address & ~0xFFFFFF) | ((index + 1) & 0xFFFFFF)
        else:
            registers[address] = data
            if address == 0x034:
                tables.scrub.set(cycle, data & 1)
            for name, reg, width in (("enable", REG_LINK_ENABLE, 0xFFFF), ("format", REG_LINK_FORMAT, 0xFFFF),
                                     ("mode", REG_HIT_MODE, 0xFFFF), ("window", REG_WINDOW, 0x1F),
                                     ("latency", REG_LATENCY, 0x3FF)):
                if address == reg:
                    config[name].set(cycle, data & width)
    while release_index < len(releases):
        tables.clear(releases[release_index])
        tables.scrub.set(releases[release_index], 1)
        release_index += 1

    # Backdoor upsets of tables. The scrubber writes a corrected mask word back at a time the model does not
    # know, so from the upset to the next write of the word every pixel item may read.
    for cycle, memory, index, flips, _ in stim.upsets:
        count = bin(flips).count("1")
        if memory == "mask":
            tables.mask_upsets.setdefault(index, []).append((cycle, count))
            history = tables.mask.get(index)
            rewrite = min([when for when in (history.cycles if history else []) if when > cycle] + [NEVER])
            if count == 1 and tables.scrubbed(cycle, rewrite):
                tables.scrub_writes.append((cycle, rewrite))
        elif memory in ("xlt0", "xlt1"):
            tables.xlt_upsets.setdefault(int(memory[-1]), {}).setdefault(index, []).append((cycle, count))
    return config, tables, apb, resyncs, swap_requests


# Crossings

@dataclass
class Crossing:
    absolute: int
    cn: int
    tick: int
    lo: int = NEVER
    hi: int = NEVER
    closing: str = "open"
    optional: bool = False
    wild: bool = False
    ecc: bool = False
    must: int = 0
    may: int = 0
    records: list = field(default_factory=list)
    maybe: list = field(default_factory=list)
    stored: list = field(default_factory=list)       # (cycle, record, definite)
    late: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    double_upset: int = NEVER                        # store upset that alone made the contents wild
    mask_must: int = 0                               # links surely in the incomplete mask of the latest close
    mask_may: int = 0
    links: list = field(default_factory=list)


class Model:
    def __init__(self, stim, options, hunt_back=False, progress=print, front=None):
        self.stim = stim
        self.front_of = front
        self.options = options
        self.progress = progress
        self.notes = []
        self.config, self.tables, self.apb, resyncs, self.swap_requests = configure(stim, options, self.notes)
        self.timeline = Timeline(stim, resyncs, progress)
        self.notes += self.timeline.notes
        self.hunt_back = hunt_back
        self.strobe_cycles = [when for when, _ in stim.strobes]
        self.stalls = None
        self.counters = {}
        self.crossings = {}
        self.events = []

    def run(self):
        if self.front_of is not None:
            self.take_front(self.front_of)
        else:
            self.front_end()
        self.close_windows()
        self.swaps()
        self.write()
        self.window_changes()
        self.trigger_timing()
        self.store()
        self.trigger()
        return self

    def front_end(self):
        decoded = len(self.notes)
        self.front()
        self.token_backlog()

        # A frame that waits in its FIFO behind a token burst is decoded against a later current crossing, so
        # the frames are decoded again with those waits, and a frame whose decode can change leaves its
        # crossings open
        waits, cuts = self.fifo_waits()
        if waits:
            del self.notes[decoded:]
            self.front(waits, cuts, quiet=True)
            self.token_backlog(quiet=True)
            for link, cycles in cuts.items():
                counters = self.link_counters[link]
                counters["malformed_high"] = counters["malformed"] + len(cycles)

    # Take the front end of a model of the same log, which the later stages only read
    def take_front(self, model):
        for name in ("items", "wild", "mask_words", "link_counters", "parsers"):
            setattr(self, name, getattr(model, name))
        self.counters["token_burst"] = model.counters.get("token_burst", 0)

    # Link front ends
    def front(self, waits=None, cuts=None, quiet=False):
        self.items = []
        self.wild = set()
        self.mask_words = {}
        self.link_counters = {}
        self.parsers = {}
        for link in range(LINKS):
            parser, counters = run_link(link, self.stim, self.timeline, self.config, self.tables,
                                        self.hunt_back, self.options.parse_slack, self.notes,
                                        (waits or {}).get(link), (cuts or {}).get(link, ()))
            self.items.extend(parser.out)
            self.parsers[link] = parser
            self.wild |= parser.wild
            self.mask_words[link] = parser.mask_words
            self.link_counters[link] = counters.__dict__
            if link in self.stim.links and not quiet:
                self.progress(f"[model] link {link}: {counters.frames} good frames, {counters.crc} CRC errors, "
                              f"{counters.align} losses, {counters.malformed} malformed, "
                              f"{counters.timestamp} time-stamp errors, {counters.masked} masked hits")
        self.items.sort(key=lambda item: item.cycle)

    # Latest arrival of every item at the writer. The merger passes at most one error or range token per beat and
    # none in a tick beat, so a token may wait until every token of the burst that it joined has gone out, and
    # every later item of its link waits behind it. A frame still waiting in its FIFO at a disable of its link is
    # emptied with it, so the items of such a frame may never arrive.
    def token_backlog(self, quiet=False):
        slack = self.options.slack
        strobes = self.strobe_cycles

        def strobes_in(first, last):
            return bisect.bisect_right(strobes, last) - bisect.bisect_right(strobes, first)

        def drained(start, count):
            end = start + count
            while end - start - strobes_in(start, end) < count:
                end = start + count + strobes_in(start, end)
            return end

        tokens = [item for item in self.items if isinstance(item, Token) and item.kind in ("error", "range")]
        first, backlog, last, longest = 0, 0, None, 0
        for index, token in enumerate(tokens + [None]):
            if last is not None:
                free = NEVER if token is None else token.cycle - last - strobes_in(last, token.cycle)
                if free >= backlog:
                    end = drained(last, backlog)
                    for member in tokens[first:index]:
                        member.drain = end
                    longest = max(longest, index - first)
                    first, backlog = index, 0
                else:
                    backlog -= max(free, 0)
            if token is not None:
                backlog += 1
                last = token.cycle
        hold = [0] * LINKS
        for item in self.items:
            arrive = item.cycle + slack
            if isinstance(item, Token) and item.kind in ("error", "range"):
                arrive += max(0, item.drain - item.cycle - TOKEN_BURST)
            item.arrive = max(arrive, hold[item.link])
            hold[item.link] = item.arrive
            gone = disabled(self.config["enable"], item.link, item.cycle)
            item.flushable = item.arrive > item.cycle + slack and gone <= item.arrive
        self.counters["token_burst"] = longest

        # Parser counts of frames that a disable may have emptied from the FIFO
        flushed = {}
        for item in self.items:
            if item.flushable:
                flushed.setdefault(item.link, set()).add(item.cycle)
        for link, cycles in flushed.items():
            counts = self.parsers[link].frame_counts
            counters = self.link_counters[link]
            for name in ("timestamp", "malformed"):
                counters[f"{name}_low"] = counters[name] - sum(counts.get(cycle, {}).get(name, 0) for cycle in cycles)
        if longest > TOKEN_BURST and not quiet:
            self.progress(f"[model] merger: token bursts of up to {longest} tokens, "
                          f"{sum(len(c) for c in flushed.values())} frames that a disable may empty")

    # Cycles beyond the slack that each frame, by its commit cycle, can wait for its parser, and the disables of
    # each link that can find a frame in its parser
    def fifo_waits(self):
        waits, cuts = {}, {}
        for item in self.items:
            extra = item.arrive - item.cycle - self.options.slack
            if extra > 0:
                frames = waits.setdefault(item.link, {})
                frames[item.cycle] = max(frames.get(item.cycle, 0), extra)
            if item.flushable:
                cuts.setdefault(item.link, set()).add(disabled(self.config["enable"], item.link, item.cycle))
        return waits, {link: sorted(cycles) for link, cycles in cuts.items()}

    # Completion pointers and close windows
    def close_windows(self):
        timeline = self.timeline
        options = self.options
        complete = [dict() for _ in range(LINKS)]
        complete_hi = [dict() for _ in range(LINKS)]

        # A release or a restart sets every pointer to the crossing before the era's crossing 0, which the
        # timeline does not yet count as current at the restart strobe itself
        restarts = []
        for era in timeline.eras:
            restarts += [(era.start, link, era.base - 1) for link in range(LINKS)]
        enable = self.config["enable"]
        previous = 0xFFFF
        for when, value in zip(enable.cycles, enable.values):
            restarts += [(when, link, timeline.current(when) - 1) for link in range(LINKS)
                         if value >> link & 1 and not previous >> link & 1]
            previous = value
        events = [(cycle, 0, link, target, cycle + options.slack) for cycle, link, target in restarts]
        events += [(item.cycle, 1, item.link, item.last, item.arrive) for item in self.items
                   if not isinstance(item, Cluster) and item.kind in ("end", "range")]
        events.sort(key=lambda entry: (entry[0], entry[1]))
        pointer = [None] * LINKS
        for cycle, kind, link, target, arrive in events:
            if pointer[link] is None or target > pointer[link]:
                start = target if pointer[link] is None else pointer[link] + 1
                for crossing in range(start, target + 1):
                    complete[link].setdefault(crossing, cycle)
                    complete_hi[link].setdefault(crossing, arrive)
                pointer[link] = target
        self.complete = complete

        stalls = self.stall_windows()
        for absolute, cn in timeline.cn.items():
            era = timeline.era_of[absolute]
            tick = timeline.tick[absolute]
            crossing = Crossing(absolute, cn, tick if tick is not None else era.start)
            self.crossings[absolute] = crossing
            drained = options.drain_close and era.resync_write < NEVER
            if absolute in timeline.dead and not drained:
                crossing.optional = crossing.wild = True
                crossing.lo = crossing.hi = crossing.tick
                crossing.notes.append("ticked while a resync waited for its marked strobe")
                continue
            if tick is None:
                crossing.optional = crossing.wild = True
                crossing.notes.append("crossing 0 after reset has no tick")
            start = crossing.tick
            window = self.config["window"].at(start)
            closer = absolute + window + 1
            latest = timeline.tick.get(closer) if timeline.era_of.get(closer) is era \
                and (drained or closer not in timeline.dead) else None
            latest = NEVER if latest is None else latest
            links = [link for link in range(LINKS) if enable.at(start) >> link & 1]

            # A link disabled while the crossing is open leaves the progress and the incomplete mask
            finished = {link: min(complete[link].get(absolute, NEVER), disabled(enable, link, start))
                        for link in links}
            finished_hi = {link: min(complete_hi[link].get(absolute, NEVER),
                                     disabled(enable, link, start) + options.slack, NEVER) for link in links}
            done = max(finished.values(), default=NEVER)
            done_hi = max(finished_hi.values(), default=NEVER)
            following = timeline.tick.get(absolute + 1) or start
            lo = max(following, min(done, latest))
            hi = min(done_hi if done < NEVER else NEVER,
                     latest + TICK_DELAY if latest < NEVER else NEVER)
            crossing.latest = latest
            crossing.links = links
            if done_hi < latest:
                crossing.closing = "early"
            elif done >= latest + 2:
                crossing.closing = "latest"
            else:
                crossing.closing = "either"
            if crossing.closing != "early" and latest < NEVER:
                for link in links:
                    when = finished[link]
                    if when >= latest + 2:
                        crossing.must |= F_INCOMPLETE if crossing.closing == "latest" else 0
                        crossing.may |= F_INCOMPLETE
                        crossing.mask_must |= 1 << link if crossing.closing == "latest" else 0
                        crossing.mask_may |= 1 << link
                    elif finished_hi[link] > latest:
                        crossing.may |= F_INCOMPLETE
                        crossing.mask_may |= 1 << link

            # Resync and reset end the era
            if drained:
                pass
            elif era.resync_write < NEVER and hi > era.resync_write:
                crossing.may |= F_RESYNC | DESC_FLAGS
                if lo >= era.resync_write:
                    crossing.must |= F_RESYNC
                    crossing.must &= ~F_INCOMPLETE
                    crossing.closing = "resync"
                    lo = era.resync_write
                    hi = era.resync_write + RESYNC_MAX
                else:
                    crossing.closing = "either"
                    hi = era.resync_write + RESYNC_MAX
            elif era.end < NEVER and hi > era.end:
                crossing.optional = crossing.wild = True
                crossing.notes.append("open when reset was asserted")
            crossing.lo, crossing.hi = lo, hi
            if hi + options.zone_slack > timeline.end:
                crossing.optional = True
            if absolute in self.wild:
                crossing.wild = True

            # A stalled zone output holds the writer, which then closes late, and a link held back by it
            # loses frames to overflow, so crossings open in a stall or ticked before the writer caught up
            # are not predicted
            for begin, caught_up in stalls:
                if crossing.latest >= begin and crossing.tick <= caught_up:
                    crossing.wild = True
                    crossing.hi = max(crossing.hi, caught_up)
                    if crossing.hi + options.zone_slack > timeline.end:
                        crossing.optional = True
                    crossing.notes.append("open while a zone output was stalled")
        self.progress(f"[model] close windows: {len(self.crossings)} crossings, "
                      f"{sum(c.closing == 'early' for c in self.crossings.values())} early, "
                      f"{sum(c.closing == 'latest' for c in self.crossings.values())} at the latest, "
                      f"{sum(c.closing == 'either' for c in self.crossings.values())} timing-dependent, "
                      f"{sum(c.closing == 'resync' for c in self.crossings.values())} by resync")

    # Translator swaps
    def swaps(self):
        for cycle, first_cn in self.swap_requests:
            current = self.timeline.current(cycle)
            cn = self.timeline.cn.get(current, 0)
            ahead = (first_cn - cn) % CN_MOD
            first = current + ahead
            if ahead == 0 or ahead >= CN_MOD // 2:
                self.notes.append(f"swap at cycle {cycle} names crossing {first_cn}, which has been ticked; "
                                  "crossings near it are tolerated")
                for absolute in range(current - 2, current + 3):
                    if absolute in self.crossings:
                        self.crossings[absolute].wild = True
            pending = [entry for entry in self.tables.swaps
                       if self.crossings.get(entry[1] - 1) is not None
                       and self.crossings[entry[1] - 1].hi > cycle]
            if pending:
                self.notes.append(f"TIMING: swap request at cycle {cycle} may meet a pending swap; "
                                  "the model followed the logged PSLVERR")
            new_copy = 1 - self.tables.active_copy(cycle)
            self.tables.swaps.append((cycle, first, new_copy))

    # A link disabled while an item of its own is still on the way to the writer leaves the progress at
    # once, so the item no longer holds its crossing open
    def leaves_progress(self, item):
        return disabled(self.config["enable"], item.link, item.cycle - 1) < item.cycle + self.options.slack

    # Writer: stored, late and timing-dependent hits, token flags
    def write(self):
        options = self.options
        late = ambiguous = stored = 0
        self.token_entries = []
        for item in self.items:
            if isinstance(item, Cluster):
                crossing = self.crossings.get(item.crossing)
                if crossing is None or crossing.tick > item.cycle:
                    self.notes.append(f"link {item.link} hit for crossing {item.crossing} at cycle "
                                      f"{item.cycle} names no ticked crossing of the era")
                    continue
                completing = self.complete[item.link].get(item.crossing, NEVER) >= item.cycle \
                    and not self.leaves_progress(item)
                low = crossing.latest if completing else crossing.lo
                high = crossing.latest + 2 if completing else crossing.hi
                entry, must, may, uncorrectable = self.tables.xlt_lookup(
                    item.crossing, item.device, item.column, item.cycle)
                record = translate(entry, item)
                must |= item.must
                may |= item.may
                if uncorrectable or may & F_UNC:
                    crossing.wild = True
                if item.arrive <= low and not item.flushable:
                    crossing.stored.append((item.cycle, record, True, must, may))
                    stored += 1
                elif item.arrive <= low:
                    crossing.stored.append((item.cycle, record, False, must, may))
                    ambiguous += 1
                elif item.cycle >= high and not item.flushable:
                    crossing.late.append(item.cycle)
                    late += 1
                else:
                    crossing.stored.append((item.cycle, record, False, must, may))
                    crossing.may |= F_LATE
                    crossing.late.append(-item.cycle)
                    ambiguous += 1
                continue
            if item.kind == "end" or not item.flags:
                continue
            for absolute in range(item.first, item.last + 1):
                crossing = self.crossings.get(absolute)
                if crossing is None:
                    continue
                completing = (self.complete[item.link].get(absolute, NEVER) >= item.cycle
                              or item.kind == "range") and not self.leaves_progress(item)
                low = crossing.latest if completing else crossing.lo
                high = crossing.latest + 2 if completing else crossing.hi
                if item.arrive <= low and not item.flushable:
                    crossing.must |= item.flags
                    crossing.may |= item.flags
                elif item.cycle < high:
                    crossing.may |= item.flags

                # A token whose first crossing has closed is logged once, with its lowest cause
                if absolute == item.first:
                    if item.cycle >= high:
                        status = "maybe" if item.flushable else "must"
                    else:
                        status = "maybe" if item.arrive > low else None
                    if status:
                        self.token_entries.append({
                            "source": item.link, "cause": (item.flags & -item.flags).bit_length() - 1,
                            "cn": crossing.cn, "crossing": absolute, "detail_must": 0, "detail_may": 0,
                            "status": status, "cycle": item.cycle, "arrive": item.arrive})
        self.counters["late_hits"] = late
        self.progress(f"[model] writer: {stored} hits stored, {late} late, {ambiguous} timing-dependent")

    # The interface reference does not say from which crossing a write of WINDOW in traffic takes effect, so
    # every crossing open at such a write is left undecided. Its records are listed as the links sent them
    # up to their frame ends: a crossing that closes without the incomplete flag must hold all of them.
    def window_changes(self):
        self.window_sent = {}
        window = self.config["window"]
        timeline = self.timeline
        for index in range(1, len(window.cycles)):
            cycle = window.cycles[index]
            era = timeline.era_at(cycle)
            if window.values[index] == window.values[index - 1] or era is None \
                    or timeline.current(cycle) <= era.base:
                continue
            for absolute, crossing in self.crossings.items():
                if crossing.tick <= cycle + TICK_DELAY and crossing.hi >= cycle \
                        and timeline.era_of.get(absolute) is era:
                    crossing.wild = True
                    crossing.notes.append(f"open at the WINDOW write at cycle {cycle}")
                    self.window_sent.setdefault(absolute, [])
        for item in self.items:
            if not isinstance(item, Cluster) or item.crossing not in self.window_sent:
                continue
            if item.cycle > self.complete[item.link].get(item.crossing, NEVER):
                continue
            entry, _, _, _ = self.tables.xlt_lookup(item.crossing, item.device, item.column, item.cycle)
            self.window_sent[item.crossing].append(translate(entry, item))
        if self.window_sent:
            self.progress(f"[model] window: {len(self.window_sent)} crossings open at a WINDOW write, "
                          f"{sum(map(len, self.window_sent.values()))} records sent to them")

    # Stalls of the zone outputs, each as its start and the cycle by which the writer has caught up
    def stall_windows(self):
        if self.stalls is not None:
            return self.stalls
        strobes = self.strobe_cycles
        windows, begin = [], None
        for when, mask in sorted(self.stim.zone_ready) + [(NEVER, 0xFF)]:
            if mask != 0xFF and begin is None:
                begin = when
            elif mask == 0xFF and begin is not None:
                held = bisect.bisect_right(strobes, when) - bisect.bisect_right(strobes, begin)
                caught_up = when + self.options.catch_up * (held + 2) if when < NEVER else NEVER
                # The writer closes crossing n only once the expiry engine has passed n - 1024, and the
                # engine passes a due crossing within 72 cycles, so after a long stall it may hold the
                # writer again long after the writer itself caught up
                logged = [cycle for cycle in self.stim.caught_up if cycle >= when]
                if logged and when < NEVER:
                    caught_up = min(logged)
                    if held > 1024 - 32:
                        caught_up += EXPIRY_PASS_MAX * (held + 2)
                windows.append((begin, caught_up))
                begin = None
        self.stalls = windows
        return windows

    # Bounds of the writer lag from the stalls of the zone outputs that the testbench logged
    def writer_lag(self, cycle):
        strobes = self.strobe_cycles
        stall = None
        for when, mask in sorted(self.stim.zone_ready):
            if when > cycle:
                break
            if mask != 0xFF and (stall is None or stall[1] < NEVER):
                stall = (when, NEVER)
            elif mask == 0xFF and stall is not None:
                stall = (stall[0], when)
        if stall is None:
            return 0, 2
        start, end = stall
        held = bisect.bisect_right(strobes, min(cycle, end)) - bisect.bisect_right(strobes, start)
        if cycle <= end:
            return max(0, held - self.options.lag_slack), held + 2
        caught_up = [after for before, after in self.stall_windows() if before == start]
        if caught_up and cycle > caught_up[0]:
            return 0, 2
        return 0, held + 2 + bisect.bisect_right(strobes, cycle) - bisect.bisect_right(strobes, end)

    # Event timing bounds for the store and the queue
    def trigger_timing(self):
        timeline = self.timeline
        options = self.options
        self.accepts = []
        number = {}
        departure_lo = departure_hi = -NEVER
        queued = []         # (departure_lo, departure_hi, definite)
        for cycle, cid in sorted(self.stim.accepts):
            if timeline.in_reset(cycle):
                continue
            era = None
            for candidate in timeline.eras:
                if candidate.start <= cycle:
                    era = candidate
            if era is None:
                continue
            count = number.get(id(era), 0)
            number[id(era)] = count + 1
            entry = {"cycle": cycle, "cid": cid, "number": count & 0xFF, "alternatives": [],
                     "optional": False}
            self.accepts.append(entry)
            if cycle >= era.resync_write or cycle < era.ready - 8:
                entry["alternatives"].append(("resync", None))
            else:
                if cycle <= era.ready + 8:
                    entry["alternatives"].append(("resync", None))
                for probe in sorted({cycle, cycle + 2}):
                    current = timeline.current(probe)
                    cn = timeline.cn.get(current, 0)
                    age = (cn - cid) % CID_MOD
                    absolute = current - age
                    latency = self.config["latency"].at(cycle)
                    crossing = self.crossings.get(absolute)
                    live = age <= latency and absolute >= era.base and crossing is not None \
                        and absolute not in timeline.dead
                    alternative = ("full", absolute) if live else ("expired", None)
                    if alternative not in entry["alternatives"]:
                        entry["alternatives"].append(alternative)
                if era.resync_write < NEVER:
                    entry["alternatives"].append(("resync", None))

            # An accept at the writer lag limit takes no entry, live or not
            if not any(kind == "resync" for kind, _ in entry["alternatives"]):
                lag_lo, lag_hi = self.writer_lag(cycle + 1)
                entry["lag"] = (lag_lo, lag_hi)
                if lag_lo >= LAG_LIMIT:
                    entry["alternatives"] = [("overflow", None)]
                    continue
                if lag_hi >= LAG_LIMIT:
                    entry["alternatives"].append(("overflow", None))

            # Queue occupancy and departure bounds
            records_hi = records_lo = 0
            close_lo = close_hi = cycle
            for kind, absolute in entry["alternatives"]:
                if kind == "full":
                    crossing = self.crossings[absolute]
                    records_hi = max(records_hi, len(crossing.stored))
                    close_lo = max(close_lo, min(crossing.lo, cycle))
                    close_hi = max(close_hi, crossing.hi)
            waiting_lo = sum(1 for lo, _, definite in queued if definite and lo > cycle)
            waiting_hi = sum(1 for _, hi, _ in queued if hi > cycle)
            if waiting_lo >= QUEUE_DEPTH:
                entry["alternatives"] = [("overflow", None)]
                continue
            definite = waiting_hi < QUEUE_DEPTH
            if not definite:
                entry["alternatives"].append(("overflow", None))
            departure_lo = max(departure_lo, cycle + 1, close_lo) + 2 + records_lo
            departure_hi = max(departure_hi, cycle + options.event_latency,
                               close_hi + options.event_latency) + (2 + records_hi) * options.readout_factor
            entry["departure"] = (departure_lo, departure_hi)
            queued.append((departure_lo, departure_hi, definite))
            if departure_hi > timeline.end:
                entry["optional"] = True
        self.lost_accepts()
        self.progress(f"[model] trigger: {len(self.accepts)} accepts, "
                      f"{sum(len(entry['alternatives']) > 1 for entry in self.accepts)} timing-dependent")

    # Between two accepts that take an entry, the trigger unit answers at most ANSWERED_MAX accepts that take
    # none, and any further one gets no event. The counts run from the latest accept that surely (low) or
    # perhaps (high) took an entry.
    def lost_accepts(self):
        run_lo = run_hi = 0
        lost_lo = lost_hi = 0
        for entry in self.accepts:
            kinds = {kind for kind, _ in entry["alternatives"]}
            if "resync" in kinds:
                run_lo = 0
                continue
            takes_none = kinds == {"overflow"}
            if takes_none and run_lo >= ANSWERED_MAX:
                entry["alternatives"] = [("lost", None)]
                lost_lo += 1
                lost_hi += 1
            elif "overflow" in kinds and run_hi >= ANSWERED_MAX:
                entry["alternatives"].append(("lost", None))
                lost_hi += 1
            run_lo = run_lo + 1 if takes_none else 0
            run_hi = run_hi + 1 if "overflow" in kinds else 0
        self.counters["accepts_lost"] = [lost_lo, lost_hi]
        if lost_hi:
            self.progress(f"[model] trigger: {lost_lo} to {lost_hi} accepts get no event")

    # Store pages: full store and peak occupancy
    def store(self):
        timeline = self.timeline
        capacity = PAGES - FREE_LISTS
        frees = {}
        for absolute, crossing in self.crossings.items():
            latency = self.config["latency"].at(crossing.tick)
            era = timeline.era_of.get(absolute)
            expiry = timeline.tick.get(absolute + latency + 1)
            if era is None or timeline.era_of.get(absolute + latency + 1) is not era:
                expiry = None
            low = expiry if expiry is not None else NEVER
            high = low + self.options.slack if expiry is not None else NEVER
            for entry in self.accepts:
                if ("full", absolute) in entry["alternatives"] and "departure" in entry:
                    high = max(high, entry["departure"][1])
            frees[absolute] = (low, high)

        stores = []
        for crossing in self.crossings.values():
            crossing.stored.sort(key=lambda entry: entry[0])
            stores += [(entry[0], crossing.absolute, index) for index, entry in enumerate(crossing.stored)]
        stores.sort()
        starts = sorted(era.start for era in timeline.eras)
        used_lo = used_hi = peak_lo = peak_hi = 0
        count_lo, count_hi = {}, {}
        free_lo, free_hi = [], []
        drops = maybes = 0
        granted, dropped = [], []
        era_position = 0
        for cycle, absolute, index in stores:
            while era_position < len(starts) and starts[era_position] <= cycle:
                used_lo = used_hi = 0
                free_lo, free_hi = [], []
                era_position += 1
            while free_lo and free_lo[0][0] <= cycle:
                _, freed = heapq.heappop(free_lo)
                used_lo -= (count_lo.get(freed, 0) + 3) // 4
            while free_hi and free_hi[0][0] <= cycle:
                _, freed = heapq.heappop(free_hi)
                used_hi -= (count_hi.get(freed, 0) + 3) // 4
            crossing = self.crossings[absolute]
            _, record, definite, must, may = crossing.stored[index]
            if absolute not in count_hi:
                count_lo[absolute] = count_hi[absolute] = 0
                heapq.heappush(free_lo, (frees[absolute][0], absolute))
                heapq.heappush(free_hi, (frees[absolute][1], absolute))
            need_lo = definite and count_lo[absolute] % 4 == 0
            need_hi = count_hi[absolute] % 4 == 0
            if need_lo and used_lo + 1 > capacity:
                crossing.must |= F_FULL
                crossing.may |= F_FULL
                crossing.stored[index] = (cycle, record, None, must, may)
                dropped.append(cycle)
                drops += 1
                continue
            if need_lo:
                granted.append(cycle)
            if need_hi and used_hi + 1 > capacity:
                crossing.may |= F_FULL
                definite = False
                dropped.append(cycle)
                maybes += 1
            if definite:
                count_lo[absolute] += 1
                used_lo += int(need_lo)
                crossing.records.append(record)
                crossing.must |= must
                crossing.may |= may | must
            else:
                crossing.maybe.append(record)
                crossing.may |= must | may
            count_hi[absolute] += 1
            used_hi += int(need_hi)
            peak_lo, peak_hi = max(peak_lo, used_lo), max(peak_hi, used_hi)
        drops, maybes = self._full_edges(granted, dropped, drops, maybes)
        self.counters.update(store_peak_lo=peak_lo, store_peak_hi=peak_hi, full_drops=drops,
                             full_timing_dependent=maybes)
        self.progress(f"[model] store: peak pages in use {peak_lo} to {peak_hi} of {capacity}, "
                      f"{drops} hits dropped full, {maybes} timing-dependent")

    # The writer may take hits up to the grant slack out of commit order, so where one hit got a page
    # and another missed or may have missed one that close to it, which hits of those crossings were
    # dropped is open
    def _full_edges(self, granted, dropped, drops, maybes):
        slack = self.options.slack

        def near(cycles, cycle):
            return bisect.bisect_right(cycles, cycle + slack) > bisect.bisect_left(cycles, cycle - slack)
        edge = 0
        for crossing in self.crossings.values():
            cycles = [entry[0] for entry in crossing.stored]
            if not any(near(granted, cycle) and near(dropped, cycle) for cycle in cycles):
                continue
            lost = [entry[1] for entry in crossing.stored if entry[2] is None]
            crossing.maybe += crossing.records + lost
            crossing.records = []
            crossing.may |= F_FULL
            crossing.must &= ~F_FULL
            drops -= len(lost)
            maybes += len(lost)
            edge += 1
        if edge:
            self.notes.append(f"{edge} crossings stored where the store fills or frees pages: "
                              "which of their hits were dropped is timing-dependent")
        return drops, maybes

    # Events in accept order
    def trigger(self):
        kinds = {}
        for entry in self.accepts:
            alternatives = []
            for kind, absolute in entry["alternatives"]:
                kinds[kind] = kinds.get(kind, 0) + 1
                if kind == "full":
                    crossing = self.crossings[absolute]
                    must = crossing.must & DESC_FLAGS
                    may = (crossing.may | crossing.must) & DESC_FLAGS
                    for late in crossing.late:
                        if late > 0 and late + self.options.slack <= entry["cycle"]:
                            must |= F_LATE
                        may |= F_LATE
                    alternatives.append({"kind": "full", "crossing": absolute, "cid": crossing.cn % CID_MOD,
                                         "must": must, "may": may})
                elif kind == "overflow":
                    alternatives.append({"kind": kind, "cid": OVERFLOW_CID, "must": F_TRIG_OVERFLOW,
                                         "may": F_TRIG_OVERFLOW})
                elif kind == "lost":
                    alternatives.append({"kind": kind})
                else:
                    flag = F_EXPIRED if kind == "expired" else F_RESYNC
                    alternatives.append({"kind": kind, "cid": entry["cid"], "must": flag, "may": flag})
            self.events.append({"cycle": entry["cycle"], "number": entry["number"], "lag": entry.get("lag"),
                                "optional": entry["optional"], "alternatives": alternatives})
        self.progress("[model] events: " + ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items())))

    # Store upsets tolerated on the crossings whose records they hit
    def upsets(self):
        for cycle, memory, index, flips, data in self.stim.upsets:
            if memory not in ("store", "desc"):
                continue
            count = bin(flips).count("1")
            flag = F_CORR if count == 1 else F_UNC
            hits = []
            for crossing in self.crossings.values():
                if memory == "desc":
                    if crossing.cn % CID_MOD == index and crossing.lo <= cycle:
                        hits.append(crossing)
                    continue
                fields = translate_record(data)
                if any(record[:6] == fields for record in crossing.records + crossing.maybe) \
                        and crossing.tick <= cycle:
                    hits.append(crossing)
            if memory == "desc" and hits:
                hits = [max(hits, key=lambda crossing: crossing.absolute)]
            for crossing in hits:
                crossing.may |= flag
                crossing.ecc = True
                if count > 1:
                    if memory == "store" and len(hits) == 1 and not crossing.wild:
                        crossing.double_upset = cycle
                    crossing.wild = True

            # Events that read the word after the upset may carry its result, and must with no scrub in between
            required = not self.tables.scrubbed(cycle, self.timeline.end) and not (memory == "desc" and count > 1)
            absolutes = {crossing.absolute for crossing in hits}
            for event in self.events:
                for alternative in event["alternatives"]:
                    if alternative["kind"] != "full" or alternative["crossing"] not in absolutes:
                        continue
                    alternative["may"] |= flag
                    if required and event["cycle"] > cycle + self.options.parse_slack:
                        alternative["final"] = alternative.get("final", 0) | flag
            self.notes.append(f"upset of {count} bits in {memory} word {index} at cycle {cycle} "
                              f"is tolerated on crossings {[c.absolute for c in hits]}")

    # Expected output
    def expectation(self, sent=True):
        self.upsets()
        corrected, uncorrectable, ecc_notes = ak_ecc.predict(self)
        quarantine = self.quarantine
        self.counters.update(ecc_corrected=[corrected.low, corrected.high],
                             ecc_uncorrectable=[uncorrectable.low, uncorrectable.high],
                             retired=[quarantine.retired.low, quarantine.retired.high],
                             quarantine_held=[quarantine.held.low, quarantine.held.high],
                             quarantines_raised=[quarantine.raised.low, quarantine.raised.high])
        if self.stim.upsets:
            self.notes += ecc_notes
            self.notes += [f"quarantine: {reason}" for reason in
                           quarantine.retired.reasons + quarantine.held.reasons]
            self.progress(f"[model] ECC: {corrected.low} to {corrected.high} corrected reads, "
                          f"{uncorrectable.low} to {uncorrectable.high} uncorrectable reads of upset words")
            self.progress(f"[model] store: RETIRED {quarantine.text(quarantine.retired)} pages, "
                          f"{quarantine.text(quarantine.held)} more pages held by chains of uncorrectable "
                          "descriptors")
        crossings = []
        for absolute in sorted(self.crossings):
            crossing = self.crossings[absolute]
            if crossing.lo >= self.timeline.end and not crossing.wild:
                continue
            if crossing.closing == "open" and crossing.lo >= NEVER:
                continue
            crossings.append({
                "crossing": absolute, "cn": crossing.cn, "cid": crossing.cn % CID_MOD, "tick": crossing.tick,
                "closing": crossing.closing, "optional": crossing.optional, "wild": crossing.wild,
                "ecc": crossing.ecc, "must": crossing.must, "may": crossing.may | crossing.must,
                "records": sorted(crossing.records), "maybe": sorted(crossing.maybe),
                "late": sum(1 for late in crossing.late if late > 0), "notes": crossing.notes,
                "lo": crossing.lo, "hi": crossing.hi})
        clusters = [[item.cycle, item.link, item.crossing, item.device, item.column, item.row, item.hitmask,
                     int(item.cut)] for item in self.items if isinstance(item, Cluster)]
        errlog = self.error_log()
        ranges = [[item.cycle, item.link, item.first, item.last, item.flags] for item in self.items
                  if isinstance(item, Token) and item.kind == "range"]
        return {"notes": self.notes, "apb": self.apb, "counters": self.counters, "ranges": ranges,
                "window_sent": {absolute: sorted(records) for absolute, records in self.window_sent.items()},
                "quarantines": self.quarantine.chains, "ecc_reads": self.ecc_reads,
                "links": self.link_counters, "crossings": crossings, "events": self.events, "errlog": errlog,
                "clusters": clusters, "sent": self.sent_records() if sent else [],
                "swaps": [list(entry) for entry in self.tables.swaps], "sent_copies": self.sent_copies() if sent else []}

    # Writer entries of the error log: tokens of closed crossings and incomplete closes, each surely or perhaps
    # logged. A close with an empty mask leaves no entry, and a crossing whose contents are not predicted may
    # close with any of its links in the mask.
    def error_log(self):
        entries = list(self.token_entries)
        for absolute in sorted(self.crossings):
            crossing = self.crossings[absolute]
            if not crossing.may & F_INCOMPLETE and not crossing.wild:
                continue
            mask_may = crossing.mask_may
            if crossing.wild:
                mask_may |= sum(1 << link for link in crossing.links)
            if not mask_may:
                continue
            sure = crossing.must & F_INCOMPLETE and not crossing.wild and not crossing.optional \
                and crossing.mask_must
            entries.append({"source": SOURCE_WRITER, "cause": CAUSE_INCOMPLETE, "cn": crossing.cn,
                            "crossing": absolute, "detail_must": crossing.mask_must if sure else 0,
                            "detail_may": mask_may, "status": "must" if sure else "maybe",
                            "cycle": crossing.lo, "arrive": crossing.hi})
        return entries

    # Record of every cluster that the links sent, as the translator gives it, with its cycle, link and
    # crossing. A check of a crossing that the model leaves open compares its records with these.
    def sent_records(self):
        sent = []
        for item in self.items:
            if isinstance(item, Cluster):
                entry, _, _, _ = self.tables.xlt_lookup(item.crossing, item.device, item.column, item.cycle)
                sent.append([item.cycle, item.link, item.crossing, *translate(entry, item)])
        return sent


    # Copy of every sent cluster, parallel to sent_records, with its translation by the other copy. A check
    # of a swap can then tell a record translated with the wrong copy from a foreign one.
    def sent_copies(self):
        copies = []
        for item in self.items:
            if isinstance(item, Cluster):
                copy = self.tables.xlt_copy(item.crossing, item.cycle)
                other = self.tables.xlt_value(1 - copy, item.device, item.column, item.cycle)
                copies.append([copy, *translate(other, item)])
        return copies


def translate_record(word):
    return ((word >> 12) & 0x7FFF, (word >> 27) & 0x7FFF, (word >> 42) & 1, (word >> 43) & 0xF,
            (word >> 47) & 0xFFFF, (word >> 63) & 1)


# Variants of the receiver where the specification leaves a choice

def merge(first, second):
    """Tolerate every crossing and event on which two model variants disagree."""
    by_crossing = {entry["crossing"]: entry for entry in second["crossings"]}
    merged = 0
    for entry in first["crossings"]:
        other = by_crossing.get(entry["crossing"])
        if other is None:
            entry["optional"] = True
            continue
        if (entry["records"], entry["maybe"], entry["must"], entry["may"]) != \
                (other["records"], other["maybe"], other["must"], other["may"]):
            common = [record for record in entry["records"] if record in other["records"]]
            rest = [record for record in entry["records"] + entry["maybe"] + other["records"] + other["maybe"]
                    if record not in common]
            entry["records"], entry["maybe"] = common, sorted(set(map(tuple, rest)))
            entry["must"] &= other["must"]
            entry["may"] |= other["may"]
            entry["notes"].append("relock choice of the receiver changes this crossing")
            merged += 1
    for event, other in zip(first["events"], second["events"]):
        for alternative in other["alternatives"]:
            if alternative not in event["alternatives"]:
                event["alternatives"].append(alternative)
    return merged


def predict(stim, options, progress=print):
    """Expectation of both relock choices, merged."""
    model = Model(stim, options, progress=progress).run()
    result = model.expectation()
    progress("[model] variant: the hunt restarts on the word that failed")
    variant = Model(stim, options, hunt_back=True, progress=lambda text: None).run()
    merged = merge(result, variant.expectation())
    progress(f"[model] variant: {merged} crossings differ and are tolerated")
    if any(era.resync_write < NEVER for era in model.timeline.eras):
        drain_closes(result, model, variant, options, progress)
    return result


def drain_closes(result, model, variant, options, progress):
    """Add to every crossing that a resync can close its close during the drain, as the model gives it without
    the resync, and the error-log entries of that close."""

    # The writer closes as usual until the drain of the front end has ended, so a crossing open at the write or
    # ticked after it can still close normally
    def closes(front):
        drained = Model(model.stim, replace(options, drain_close=True), progress=lambda text: None, front=front)
        return drained.run().expectation(sent=False)
    normal = closes(model)
    merge(normal, closes(variant))
    by_crossing = {entry["crossing"]: entry for entry in normal["crossings"]}
    owned = set()
    for entry in result["crossings"]:
        other = by_crossing.get(entry["crossing"])
        if other is None or not (entry["may"] & F_RESYNC or entry["crossing"] in model.timeline.dead):
            continue
        entry["normal"] = {key: other[key] for key in ("closing", "optional", "wild", "ecc", "must", "may",
                                                      "records", "maybe", "late", "lo", "hi")}
        owned.add(entry["crossing"])

    # A normal close logs what any close logs, so its entries are possible beside those of the resync close
    logged = {(item["source"], item["cause"], item["crossing"]) for item in result["errlog"]}
    added = [dict(item, status="maybe") for item in normal["errlog"] if item["crossing"] in owned
             and (item["source"], item["cause"], item["crossing"]) not in logged]
    result["errlog"] += added
    progress(f"[model] resync: {len(owned)} crossings may also close normally in the drain, "
             f"{len(added)} error-log entries of those closes")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Ackee-PDC transaction model")
    parser.add_argument("log", help="stimulus log written by the testbench")
    parser.add_argument("-o", "--output", default="expected.json")
    parser.add_argument("--slack", type=int, default=Options.slack)
    parser.add_argument("--parse-slack", type=int, default=Options.parse_slack)
    parser.add_argument("--readout-factor", type=int, default=Options.readout_factor)
    args = parser.parse_args(argv)
    options = Options(slack=args.slack, parse_slack=args.parse_slack, readout_factor=args.readout_factor)

    stim = read_log(args.log)
    result = predict(stim, options)

    tolerant = [entry for entry in result["crossings"] if entry["maybe"] or entry["wild"] or
                entry["closing"] == "either" or entry["may"] != entry["must"]]
    print(f"[model] {len(result['crossings'])} crossings expected, {len(tolerant)} of them timing-dependent "
          "or tolerated:")
    for entry in tolerant[:40]:
        reasons = []
        if entry["maybe"]:
            reasons.append(f"{len(entry['maybe'])} records may be absent")
        if entry["wild"]:
            reasons.append("contents not predicted")
        if entry["may"] != entry["must"]:
            reasons.append(f"flags 0x{entry['may'] & ~entry['must']:04x} may be set")
        if entry["closing"] == "either":
            reasons.append("close may be early or at the latest tick")
        reasons += entry["notes"]
        print(f"[model]   crossing {entry['cn']} (tick at cycle {entry['tick']}): " + "; ".join(reasons))
    if len(tolerant) > 40:
        print(f"[model]   and {len(tolerant) - 40} more, listed in {args.output}")
    for note in result["notes"]:
        print(f"[model] note: {note}")
    for line in result["apb"]:
        print(f"[model] APB mismatch: {line}")
    with open(args.output, "w") as out:
        json.dump(result, out)
    print(f"[model] wrote {args.output}")
    return 1 if result["apb"] else 0


if __name__ == "__main__":
    sys.exit(main())
