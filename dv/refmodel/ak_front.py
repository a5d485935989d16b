"""Ackee-PDC link receiver, parser and clusterizer model"""

from dataclasses import dataclass, field

import numpy as np

from ak_crc import frame_crc16
from ak_stim import NEVER, SWEEP_CYCLES

SYNC = 0x5A3C96E1
MASK32 = 0xFFFFFFFF
BODY_MAX = 62

# Receiver token causes
RX_CRC, RX_ALIGN, RX_OVERFLOW, RX_LONG = 1, 2, 4, 8

# Crossing flags
F_CRC, F_ALIGN, F_OVERFLOW, F_MALFORMED, F_TIMESTAMP = 1, 2, 4, 8, 16
F_INCOMPLETE, F_LATE, F_FULL, F_CORR, F_UNC = 32, 64, 128, 256, 512
F_TRIG_OVERFLOW, F_EXPIRED, F_RESYNC = 1 << 10, 1 << 11, 1 << 12

HUNT, CHECK, LOCKED = 0, 1, 2


@dataclass
class Frame:
    body: list
    marker: int
    cycle: int


@dataclass
class RxToken:
    causes: int
    cycle: int


@dataclass
class Cluster:
    crossing: int
    device: int
    column: int
    row: int
    pulses: list
    hitmask: int
    cut: bool
    link: int
    cycle: int
    must: int = 0
    may: int = 0


@dataclass
class Token:
    kind: str           # end, error or range
    first: int
    last: int
    flags: int
    link: int
    cycle: int


@dataclass(frozen=True)
class MaskTag:
    word: int
    cycle: int                  # commit cycle of the item that last used the word
    first_read: int             # commit cycles between which the word was last read
    last_read: int
    doubt: frozenset = frozenset()  # other words the clusterizer may hold, or any word when set


@dataclass
class LinkCounters:
    frames: int = 0
    crc: int = 0
    align: int = 0
    long: int = 0
    malformed: int = 0
    timestamp: int = 0
    masked: int = 0


def sync_table(words):
    """Lowest offset with a sync word for every raw word pair, or -1."""
    count = len(words)
    first = np.full(count, -1, dtype=np.int64)
    following = np.concatenate([words[1:], np.zeros(1, dtype=np.uint64)])
    for offset in range(32):
        if offset == 0:
            aligned = words
        else:
            aligned = ((words << np.uint64(offset)) | (following >> np.uint64(32 - offset))) \
                & np.uint64(MASK32)
        found = aligned == np.uint64(SYNC)
        if offset > 0:
            found[-1] = False
        first[(first < 0) & found] = offset
    return first


def receive(cycles, words, active, committing, hunt_back, counters):
    """Align, frame and check one link; returns frames and tokens in order."""
    raw = [int(word) for word in words]
    count = len(raw)
    first_sync = sync_table(words) if count else np.zeros(0, dtype=np.int64)
    sync_positions = np.nonzero(first_sync >= 0)[0]
    inactive_positions = np.nonzero(~active)[0]
    out = []
    state, index, offset = HUNT, 0, 0
    body = None
    bad_in_row = 0

    def aligned(k):
        if offset == 0:
            return raw[k], int(cycles[k])
        return ((raw[k] << offset) | (raw[k + 1] >> (32 - offset))) & MASK32, int(cycles[k + 1])

    def emit(item):
        if committing(item.cycle):
            out.append(item)

    def lose(k):
        nonlocal state, body, bad_in_row
        state, body, bad_in_row = HUNT, None, 0
        return k if hunt_back else k + 1

    while index < count:
        if not active[index]:
            state, body, bad_in_row = HUNT, None, 0
            index += 1
            continue

        # Hunt for the next sync word in an active run
        if state == HUNT:
            position = np.searchsorted(sync_positions, index)
            if position >= len(sync_positions):
                break
            candidate = int(sync_positions[position])
            gap = np.searchsorted(inactive_positions, index)
            if gap < len(inactive_positions) and inactive_positions[gap] <= candidate + 1:
                index = int(inactive_positions[gap])
                continue
            offset = int(first_sync[candidate])
            state, body = CHECK, []
            index = candidate + 1
            continue

        if offset and index + 1 >= count:
            break
        if offset and not active[index + 1]:
            index += 1
            continue
        word, cycle = aligned(index)

        # Sync word found at another offset: lost alignment when locked, and the frame there is checked at once
        found = int(first_sync[index])
        if found >= 0 and found != offset and word != SYNC:
            if state == LOCKED:
                counters.align += 1
                emit(RxToken(RX_ALIGN, cycle))
            state, body, bad_in_row, offset = CHECK, [], 0, found
            index += 1
            continue

        # Between frames
        if body is None:
            if word == SYNC:
                body = []
            elif word != 0:
                counters.align += 1
                emit(RxToken(RX_ALIGN, cycle))
                index = lose(index)
                continue
            index += 1
            continue

        # Sync inside a frame
        if word == SYNC:
            if state == LOCKED:
                counters.crc += 1
                bad_in_row += 1
                if bad_in_row >= 2:
                    counters.align += 1
                    emit(RxToken(RX_CRC | RX_ALIGN, cycle))
                    index = lose(index)
                    continue
                emit(RxToken(RX_CRC, cycle))
            body = []
            index += 1
            continue

        # Marker
        if word >> 28 == 0x7:
            good = frame_crc16(SYNC, body, word) == word & 0xFFFF
            if good:
                counters.frames += 1
                emit(Frame(body, word, cycle))
                state, bad_in_row = LOCKED, 0
            elif state == CHECK:
                index = lose(index)
                continue
            else:
                counters.crc += 1
                bad_in_row += 1
                if bad_in_row >= 2:
                    counters.align += 1
                    emit(RxToken(RX_CRC | RX_ALIGN, cycle))
                    index = lose(index)
                    continue
                emit(RxToken(RX_CRC, cycle))
            body = None
            index += 1
            continue

        # Body word
        body.append(word)
        if len(body) > BODY_MAX:
            if state == LOCKED:
                counters.long += 1
                counters.align += 1
                emit(RxToken(RX_LONG | RX_ALIGN, cycle))
            index = lose(index)
            continue
        index += 1
    return out


class Parser:
    """Parser and clusterizer of one link, fed in commit order."""

    def __init__(self, link, timeline, config, tables, counters, parse_slack, notes):
        self.link = link
        self.timeline = timeline
        self.config = config
        self.tables = tables
        self.counters = counters
        self.slack = parse_slack
        self.notes = notes
        self.adopt = True
        self.expected = None
        self.pending = 0
        self.out = []
        self.wild = set()
        self.unsure = []
        self.mask_words = []        # (commit cycle, mask reads of the frame as (word, surely read), decoded surely)
        self.trace = []
        self.used = []
        self.tag = None             # MaskTag of the link's previous pixel item
        self.drops = []             # cycles at which the clusterizer may drop its word
        self.frame_counts = {}      # commit cycle -> parser counts raised by the frame
        self.waits = {}             # commit cycle -> cycles that the frame can wait in the FIFO beyond the slack

    def restart(self):
        self.adopt = True
        self.expected = None
        self.pending = 0

    # Receiver token
    def token(self, item):
        flags = rx_flags(item.causes)
        if not self.adopt:
            # A token that adds no flag to the pending state repeats the one already sent on e
            if not self.pending or flags & ~self.pending:
                self.out.append(Token("error", self.expected, self.expected, flags, self.link, item.cycle))
            self.pending |= flags

    # Committed frame
    def frame(self, item):
        counted = (self.counters.timestamp, self.counters.malformed)
        self._frame(item)
        self.frame_counts[item.cycle] = {"timestamp": self.counters.timestamp - counted[0],
                                         "malformed": self.counters.malformed - counted[1]}

    def _frame(self, item):
        before = (self.adopt, self.expected, self.pending)
        tag_before = self.tag
        self.trace, self.used = [], []
        now = self._parse(item, item.cycle)
        trace, sure, used = self.trace, True, self.used
        after = (self.adopt, self.expected, self.pending)
        tag_after = self.tag
        later_cycle = item.cycle + self.slack + self.waits.get(item.cycle, 0)
        if self.timeline.current(later_cycle) != self.timeline.current(item.cycle) \
                or self._setting(later_cycle) != self._setting(item.cycle):
            counts = (self.counters.malformed, self.counters.timestamp, self.counters.masked)
            self.adopt, self.expected, self.pending = before
            self.tag = tag_before
            self.trace, self.used = [], []
            later = self._parse(item, later_cycle)
            sure = self.trace == trace
            used = used + self.used
            if _signature(later) != _signature(now) or after != (self.adopt, self.expected, self.pending):
                crossings = {entry.crossing for entry in now + later if isinstance(entry, Cluster)}
                for entry in now + later:
                    if isinstance(entry, Token):
                        crossings.update(range(entry.first, entry.last + 1))
                self.wild.update(crossings)
                self.notes.append(f"TIMING: link {self.link} frame committed at cycle {item.cycle} "
                                  "decodes differently depending on the parser delay; "
                                  f"crossings {sorted(crossings)} are tolerated")
            self.adopt, self.expected, self.pending = after
            self.tag = tag_after
            self.counters.malformed, self.counters.timestamp, self.counters.masked = counts
        sure = sure and item.cycle not in self.unsure
        self.mask_words.append((item.cycle, trace, sure))

        # A frame whose items may differ or may never reach the clusterizer leaves its word in doubt
        if not sure and used:
            self.tag = _doubtful(tag_before, self.tag, used, item.cycle)
        if item.cycle in self.unsure:
            crossings = {entry.crossing for entry in now if isinstance(entry, Cluster)}
            for entry in now:
                if isinstance(entry, Token):
                    crossings.update(range(entry.first, entry.last + 1))
            self.wild.update(crossings)
            self.notes.append(f"TIMING: link {self.link} frame committed at cycle {item.cycle} may be emptied from "
                              f"its FIFO by the disable that follows; crossings {sorted(crossings)} are tolerated")
        self.out.extend(now)

    # Format and hit mode of the link; a write that lands while a frame waits for its parser may or may
    # not apply to it
    def _setting(self, cycle):
        return (bool(self.config["format"].at(cycle) >> self.link & 1),
                bool(self.config["mode"].at(cycle) >> self.link & 1))

    def _parse(self, item, cycle):
        out = []
        context_format, group_mode = self._setting(cycle)
        open_cluster = None
        expected = self.expected

        def close(cut=False):
            nonlocal open_cluster
            if open_cluster is not None:
                open_cluster.cut = cut
                out.append(open_cluster)
                open_cluster = None

        # A pixel item reuses the word of the link's previous pixel item when both lie in one mask word
        # and no mask word has been written since that word was read, and reads it otherwise
        def mask_read(device, column, row):
            word = (device << 7) | (column << 2) | (row >> 6)
            tag = self.tag
            if tag is None:
                kind = "read"
            elif word == tag.word or word in tag.doubt:
                flush = self.tables.mask_flush(tag.cycle, item.cycle, self.drops)
                kind = "read" if flush == "sure" else "maybe" if flush or tag.doubt else "reuse"
            else:
                kind = "read"
            if kind == "read":
                self.tag = MaskTag(word, item.cycle, item.cycle, item.cycle)
            elif kind == "maybe":
                self.tag = MaskTag(word, item.cycle, tag.first_read, item.cycle)
            else:
                self.tag = MaskTag(word, item.cycle, tag.first_read, tag.last_read)
            if kind != "reuse":
                self.trace.append((word, kind == "read"))
            self.used.append(word)
            return self.tag.first_read, self.tag.last_read

        def error(flag):
            close(cut=True)
            if not self.adopt:
                out.append(Token("error", expected, expected, flag, self.link, item.cycle))

        def malformed():
            self.counters.malformed += 1
            error(F_MALFORMED)

        def in_range(timestamp):
            crossing, age, valid = self.timeline.extend(timestamp, 8, cycle)
            difference = (expected - crossing) % 4096 if expected is not None else 0
            difference = difference - 4096 if difference >= 2048 else difference
            if self.adopt:
                good = 1 <= age <= 32 and valid
            elif self.pending:
                # Past half the crossing range e no longer bounds the hits of the frame, and it stays
                # so for the rest of the pending state
                waited = crossing + age - expected if expected is not None else 0
                stale = expected is not None and (waited % 4096 >= 2048 or waited >= 2048)
                good = age >= 1 and valid and (stale or difference <= 31)
            else:
                good = 0 <= difference <= 31
            if not good:
                self.counters.timestamp += 1
                error(F_TIMESTAMP)
            return crossing if good else None

        def single_hit(crossing, device, column, row, pulse):
            nonlocal open_cluster
            reads = mask_read(device, column, row)
            masked, must, may = self.tables.mask_lookup(device, column, row, item.cycle, reads)
            if masked:
                self.counters.masked += 1
                return
            cluster = open_cluster
            if cluster is not None and cluster.crossing == crossing and cluster.device == device \
                    and cluster.column == column and row == cluster.row + bin(cluster.hitmask).count("1") \
                    and cluster.hitmask != 0xF:
                slot = bin(cluster.hitmask).count("1")
                cluster.pulses[slot] = pulse
                cluster.hitmask |= 1 << slot
                cluster.must |= must
                cluster.may |= may

                # A cluster of four hits closes at once, so no later token cuts it
                if cluster.hitmask == 0xF:
                    close()
                return
            close()
            open_cluster = Cluster(crossing, device, column, row, [pulse, 0, 0, 0], 1, False,
                                   self.link, item.cycle, must, may)

        def group(crossing, device, column, number, word):
            close()
            pulses = [(word >> (12 - 4 * slot)) & 0xF for slot in range(4)]
            must = may = 0
            reads = mask_read(device, column, 4 * number)
            for slot in range(4):
                if pulses[slot]:
                    masked, pixel_must, pixel_may = self.tables.mask_lookup(
                        device, column, 4 * number + slot, item.cycle, reads)
                    must |= pixel_must
                    may |= pixel_may
                    if masked:
                        self.counters.masked += 1
                        pulses[slot] = 0
            hitmask = sum(1 << slot for slot in range(4) if pulses[slot])
            if hitmask:
                out.append(Cluster(crossing, device, column, 4 * number, pulses, hitmask, False,
                                   self.link, item.cycle, must, may))

        # Body
        context = None
        skipping = False
        pending_td = None
        bad_td = False
        for word in item.body:
            kind = 0x8 if word >> 31 else word >> 28
            if context_format:
                if kind == 0x6:
                    if word & 0x3FFF:
                        malformed()
                        context, skipping = None, True
                        continue
                    context = ((word >> 20) & 0xFF, (word >> 14) & 0x3F)
                    skipping = False
                    continue
                if skipping:
                    continue
                good = context is not None and (
                    (kind == 0x1 and not group_mode and not word & 0x7FF)
                    or (kind == 0x2 and group_mode and not word & 0x10000))
                if not good:
                    malformed()
                    skipping = True
                    continue
                crossing = in_range(context[0])
                if crossing is None:
                    continue
                if kind == 0x1:
                    single_hit(crossing, context[1], (word >> 23) & 0x1F, (word >> 15) & 0xFF,
                               (word >> 11) & 0xF)
                else:
                    group(crossing, context[1], (word >> 23) & 0x1F, (word >> 17) & 0x3F, word)
            elif not group_mode:
                if kind != 0x8:
                    malformed()
                    continue
                crossing = in_range((word >> 23) & 0xFF)
                if crossing is not None:
                    single_hit(crossing, (word >> 17) & 0x3F, (word >> 12) & 0x1F, (word >> 4) & 0xFF,
                               word & 0xF)
            else:
                if kind == 0x3:
                    bad_td = False
                    pending_td = None
                    if word & 0x3FFF:
                        malformed()
                        bad_td = True
                    else:
                        pending_td = word
                    continue

                # A malformed TD word is dropped with its group as one pair, and a TD word left
                # without a group is not one of the malformed cases
                if kind == 0x2 and bad_td:
                    bad_td = False
                    continue
                bad_td = False
                if kind == 0x2 and pending_td is not None and not word & 0x10000:
                    crossing = in_range((pending_td >> 20) & 0xFF)
                    if crossing is not None:
                        group(crossing, (pending_td >> 14) & 0x3F, (word >> 23) & 0x1F,
                              (word >> 17) & 0x3F, word)
                    pending_td = None
                    continue
                pending_td = None
                malformed()

        # Marker
        marker_ts = (item.marker >> 16) & 0xFF
        marker, age, valid = self.timeline.extend(marker_ts, 8, cycle)
        fresh = 1 <= age <= 32 and valid
        if item.marker & 0x0F000000:
            malformed()
        if self.adopt:
            if fresh:
                close()
                out.append(Token("end", marker, marker, 0, self.link, item.cycle))
                self.adopt, self.expected, self.pending = False, marker + 1, 0
            else:
                self.counters.timestamp += 1
                close()
            return out
        # A late marker still matches e, and a range may span any forward distance, so a
        # backlogged link is never held in the last row by its age
        past = age >= 1 and valid
        if marker == expected and past:
            close()
            out.append(Token("end", marker, marker, 0, self.link, item.cycle))
            self.expected, self.pending = marker + 1, 0
        elif self.pending and past and 1 <= (marker - expected) % 4096 <= 2047:
            close()
            last = expected + (marker - expected) % 4096 - 1
            out.append(Token("range", expected, last, self.pending, self.link, item.cycle))
            out.append(Token("end", last + 1, last + 1, 0, self.link, item.cycle))
            self.expected, self.pending = last + 2, 0
        elif self.pending and past and ((marker + age - expected) % 4096 >= 2048
                                        and (marker + age - expected) % 4096 > age
                                        or marker + age - expected >= 2048):
            # A loss of more than 2,047 frames is flagged only over the 32 crossings before m
            close()
            out.append(Token("range", marker - 32, marker - 1, self.pending, self.link, item.cycle))
            out.append(Token("end", marker, marker, 0, self.link, item.cycle))
            self.expected, self.pending = marker + 1, 0
        else:
            self.counters.timestamp += 1
            close(cut=True)
            if fresh:
                out.append(Token("error", marker, marker, F_TIMESTAMP, self.link, item.cycle))
            out.append(Token("error", expected, expected, F_TIMESTAMP, self.link, item.cycle))
            out.append(Token("end", expected, expected, 0, self.link, item.cycle))
            self.expected, self.pending = expected + 1, 0
        return out


def _doubtful(before, after, used, cycle):
    """Word of a frame committed at cycle that may or may not have reached the clusterizer, or may have reached it
    in either of two decodings."""
    words = set(used)
    tags = [tag for tag in (before, after) if tag is not None]
    words.update(tag.word for tag in tags)
    if not tags:
        return MaskTag(-1, cycle, cycle, cycle, frozenset(words))
    held = tags[-1]
    words.discard(held.word)
    return MaskTag(held.word, held.cycle, min(tag.first_read for tag in tags), max(tag.last_read for tag in tags),
                   frozenset(words) or frozenset({-1}))


def rx_flags(causes):
    flags = 0
    if causes & RX_CRC:
        flags |= F_CRC
    if causes & RX_ALIGN:
        flags |= F_ALIGN
    if causes & (RX_OVERFLOW | RX_LONG):
        flags |= F_OVERFLOW
    return flags


def _signature(entries):
    result = []
    for entry in entries:
        if isinstance(entry, Cluster):
            result.append(("c", entry.crossing, entry.device, entry.column, entry.row,
                           tuple(entry.pulses), entry.cut))
        else:
            result.append((entry.kind, entry.first, entry.last, entry.flags))
    return result


def run_link(link, stim, timeline, config, tables, hunt_back, parse_slack, notes, waits=None, cuts=()):
    """Receiver and parser of one link over the whole log."""
    counters = LinkCounters()
    parser = Parser(link, timeline, config, tables, counters, parse_slack, notes)
    parser.waits = waits or {}
    if link not in stim.links:
        return parser, counters
    cycles, words = stim.links[link]

    # Words count only out of reset, after the sweep and while the link is enabled
    active = np.ones(len(words), dtype=bool)
    for era in timeline.eras:
        if era.kind == "reset":
            active &= ~((cycles >= era.start) & (cycles < era.start + SWEEP_CYCLES))
    for low, release in timeline.reset_windows:
        active &= ~((cycles >= low) & (cycles <= release))
    enable = config["enable"]
    disables = []
    for index, when in enumerate(enable.cycles):
        value = enable.values[index]
        until = enable.cycles[index + 1] if index + 1 < len(enable.cycles) else NEVER
        if not value >> link & 1 and (index == 0 or enable.values[index - 1] >> link & 1):
            disables.append(when)
        if not value >> link & 1:
            active &= ~((cycles >= when) & (cycles < until))

    # A disabled link is held in Hunt even when it sends no word while disabled, so a disabled word
    # is placed at every disable for the receiver to see
    if disables:
        marks = np.array([when for when in disables if when > -NEVER], dtype=np.int64)
        at = np.searchsorted(cycles, marks, side="left")
        cycles = np.insert(cycles, at, marks)
        words = np.insert(words, at, np.zeros(len(marks), dtype=np.uint64))
        active = np.insert(active, at, np.zeros(len(marks), dtype=bool))

    def committing(cycle):
        era = timeline.era_at(cycle)
        return era is not None and cycle < era.resync_write

    items = receive(cycles, words, active, committing, hunt_back, counters)

    # A disable empties the frame FIFO, so a frame committed shortly before it may never reach the parser
    for item in items:
        if isinstance(item, Frame) and any(when - parse_slack <= item.cycle < when for when in disables):
            parser.unsure.append(item.cycle)

    # A frame that the parser holds when a disable empties the FIFO can run into the first frame after the next
    # enable, whose decode is then open
    for cut in cuts:
        enabled = min((when for when, value in zip(enable.cycles, enable.values) if when > cut and value >> link & 1),
                      default=NEVER)
        following = [item.cycle for item in items if isinstance(item, Frame) and item.cycle >= enabled]
        if following:
            parser.unsure.append(following[0])

    # Restarts of the parser: eras and link enables. A reset clears the clusterizer's word, and whether a link
    # enable or disable keeps it is left open.
    restarts = [era.start for era in timeline.eras]
    resets = {era.start for era in timeline.eras if era.kind == "reset"}
    previous = 1
    for when, value in zip(enable.cycles, enable.values):
        bit = value >> link & 1
        if bit and not previous:
            restarts.append(when)
        if bit != previous and when > -NEVER:
            parser.drops.append(when)
        previous = bit
    restarts.sort()
    position = 0
    for item in items:
        while position < len(restarts) and restarts[position] <= item.cycle:
            parser.restart()
            if restarts[position] in resets:
                parser.tag = None
            position += 1
        if isinstance(item, Frame):
            parser.frame(item)
        else:
            parser.token(item)
    return parser, counters
