"""Ackee-PDC stimulus log reader and timeline"""

import bisect
from dataclasses import dataclass, field

import numpy as np

SWEEP_CYCLES = 4096
RESYNC_MAX = 40000
CN_MOD = 4096
CID_MOD = 1024
NEVER = 1 << 60

# Register addresses and defaults
REG_CTRL = 0x008
REG_LINK_ENABLE = 0x010
REG_LINK_FORMAT = 0x014
REG_HIT_MODE = 0x018
REG_WINDOW = 0x01C
REG_LATENCY = 0x020
REG_SWAP_CN = 0x038
REG_TBL_ADDR = 0x800
REG_TBL_LO = 0x804
REG_TBL_HI = 0x808
DEFAULTS = {REG_LINK_ENABLE: 0xFFFF, REG_LINK_FORMAT: 0, REG_HIT_MODE: 0,
            REG_WINDOW: 8, REG_LATENCY: 1000, REG_SWAP_CN: 0}


@dataclass
class Stimulus:
    resets: list = field(default_factory=list)     # (cycle, rst_n)
    strobes: list = field(default_factory=list)    # (cycle, mark)
    accepts: list = field(default_factory=list)    # (cycle, cid)
    writes: list = field(default_factory=list)     # (cycle, addr, data, strb, slverr)
    reads: list = field(default_factory=list)      # (cycle, addr, data, slverr)
    upsets: list = field(default_factory=list)     # (cycle, memory, index, flips, data)
    links: dict = field(default_factory=dict)      # link -> ([cycles], [words])
    zone_ready: list = field(default_factory=list)  # (cycle, ready mask set by the testbench)
    wait_marks: list = field(default_factory=list)  # cycles at which STATUS.RESYNC_WAIT_MARK read 1
    caught_up: list = field(default_factory=list)   # cycles by which the writer had caught up after a stall
    end: int = 0


def read_log(path, progress=print, links=True):
    """Stimulus of a log; with links False the link words are passed over, which is much faster."""
    stim = Stimulus()
    lines = 0
    with open(path) as log:
        for line in log:
            if not links and line.startswith("L "):
                continue
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            kind, cycle = fields[0], int(fields[1])
            stim.end = max(stim.end, cycle)
            if kind == "L":
                cycles, words = stim.links.setdefault(int(fields[2]), ([], []))
                cycles.append(cycle)
                words.append(int(fields[3], 16))
            elif kind == "S":
                stim.strobes.append((cycle, int(fields[2])))
            elif kind == "A":
                stim.accepts.append((cycle, int(fields[2])))
            elif kind == "W":
                stim.writes.append((cycle, int(fields[2], 16), int(fields[3], 16),
                                    int(fields[4], 16), int(fields[5])))
            elif kind == "R":
                stim.reads.append((cycle, int(fields[2], 16), int(fields[3], 16), int(fields[4])))
            elif kind == "RST":
                stim.resets.append((cycle, int(fields[2])))
            elif kind == "U":
                stim.upsets.append((cycle, fields[2], int(fields[3]), int(fields[4], 16),
                                    int(fields[5], 16)))
            elif kind == "C":
                stim.caught_up.append(cycle)
            elif kind == "M":
                stim.wait_marks.append(cycle)
            elif kind == "Z":
                stim.zone_ready.append((cycle, int(fields[2], 16)))
            elif kind == "E":
                pass
            else:
                raise ValueError(f"{path}: unknown record {kind!r}")
            lines += 1
    for link, (cycles, words) in stim.links.items():
        stim.links[link] = (np.array(cycles, dtype=np.int64), np.array(words, dtype=np.uint64))
    progress(f"[model] read {lines} records from {path}: {len(stim.strobes)} strobes, "
             f"{len(stim.accepts)} accepts, {len(stim.writes)} APB writes, "
             f"{len(stim.links)} links, last cycle {stim.end}")
    return stim


class History:
    """Piecewise-constant value against cycle."""

    def __init__(self, value):
        self.cycles = [-NEVER]
        self.values = [value]

    def set(self, cycle, value):
        if self.cycles[-1] == cycle:
            self.values[-1] = value
        else:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def changes(self, first, last):
        lo = bisect.bisect_left(self.cycles, first)
        hi = bisect.bisect_right(self.cycles, last)
        return self.cycles[lo:hi]


@dataclass
class Era:
    start: int          # release edge or restart strobe
    ready: int          # end of the sweep, or the restart itself
    base: int           # absolute index of crossing 0
    kind: str           # reset or resync
    end: int = NEVER    # reset assertion or resync write that ends it
    resync_write: int = NEVER


class Timeline:
    """Crossings in absolute numbering, so the counter never wraps in the model."""

    def __init__(self, stim, resync_writes, progress=print):
        self.eras = []
        self.tick = {}          # absolute crossing -> strobe cycle
        self.cn = {}            # absolute crossing -> crossing number
        self.era_of = {}
        self.dead = set()
        self.strobe_cycles = []
        self.strobe_abs = []
        self.reset_windows = []
        self.notes = []
        self.end = stim.end

        # Reset windows from the sampled ak_rst_n
        low_since = None
        previous = 1
        for cycle, value in sorted(stim.resets):
            if value == 0 and previous == 1:
                low_since = cycle
            elif value == 1 and previous == 0:
                self.reset_windows.append((low_since if low_since is not None else -NEVER, cycle + 1))
            previous = value
        if previous == 0:
            self.reset_windows.append((low_since, NEVER))
        if not self.reset_windows:
            self.notes.append("no reset in the log, the model starts as if released at cycle 0")
            self.reset_windows.append((-NEVER, 0))

        events = [(release, 0, "release") for _, release in self.reset_windows]
        events += [(low, 1, "assert") for low, _ in self.reset_windows if low > -NEVER]
        events += [(cycle, 2, "resync") for cycle in resync_writes]
        events += [(cycle, 3, ("strobe", mark)) for cycle, mark in stim.strobes]
        events += [(cycle, 4, "waiting") for cycle in stim.wait_marks]
        events.sort(key=lambda item: (item[0], item[1]))

        current = -1
        era = None
        in_reset = True
        waiting_mark = False
        seen_waiting = False
        for cycle, _, what in events:
            if what == "assert":
                in_reset = True
                if era is not None:
                    era.end = cycle
                era = None
            elif what == "release":
                in_reset = False
                current += 1
                era = Era(cycle, cycle + SWEEP_CYCLES, current, "reset")
                self.eras.append(era)
                self._add(current, None, era)
            elif what == "waiting":
                seen_waiting = waiting_mark
            elif what == "resync":
                # A write during a resync is ignored, so the status read before it still settles the restart
                if era is not None and not waiting_mark and cycle >= era.ready:
                    era.end = cycle
                    era.resync_write = cycle
                    waiting_mark = True
                    seen_waiting = False
                    self.notes.append(f"resync written at cycle {cycle}")
            else:
                mark = what[1]
                if in_reset or era is None and not waiting_mark:
                    continue
                if waiting_mark:
                    last = self.eras[-1]
                    # A status read that showed the resync waiting for its mark settles the restart
                    if mark and (cycle > last.resync_write + RESYNC_MAX or seen_waiting):
                        current += 1
                        era = Era(cycle, cycle, current, "resync")
                        self.eras.append(era)
                        self._add(current, cycle, era)
                        waiting_mark = False
                    elif mark:
                        self.notes.append(
                            f"TIMING: marked strobe at cycle {cycle} falls within {RESYNC_MAX} cycles "
                            f"of the resync write at {last.resync_write}, so the restart is ambiguous; "
                            "the model stops predicting after it")
                        self.end = min(self.end, cycle)
                        waiting_mark = False
                        era = None
                        in_reset = True
                    else:
                        current += 1
                        self._add(current, cycle, last, dead=True)
                    continue
                current += 1
                self._add(current, cycle, era)
        progress(f"[model] timeline: {len(self.eras)} eras, {current + 1} crossings")

    def _add(self, absolute, cycle, era, dead=False):
        self.cn[absolute] = (absolute - era.base) % CN_MOD
        self.tick[absolute] = cycle
        if dead:
            self.dead.add(absolute)
        self.era_of[absolute] = era
        self.strobe_cycles.append(cycle if cycle is not None else era.start)
        self.strobe_abs.append(absolute)

    def current(self, cycle):
        """Crossing current at a cycle; a strobe counts from the cycle after it."""
        index = bisect.bisect_left(self.strobe_cycles, cycle) - 1
        return self.strobe_abs[index] if index >= 0 else -1

    def era_at(self, cycle):
        for era in reversed(self.eras):
            if era.start <= cycle:
                return era if cycle < era.end else None
        return None

    def in_reset(self, cycle):
        return any(low <= cycle < release for low, release in self.reset_windows)

    def extend(self, value, bits, cycle):
        """Latest crossing, not after the current one, whose low bits match."""
        current = self.current(cycle)
        era = self.era_at(cycle)
        cn = self.cn.get(current, 0)
        age = (cn - value) % (1 << bits)
        absolute = current - age
        valid = era is not None and absolute >= era.base
        return absolute, age, valid
